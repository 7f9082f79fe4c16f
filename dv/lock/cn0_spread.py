#!/usr/bin/env python3
"""Spread of the C/N0 estimate after 1 s, to first order, and the Cramer-Rao
bound for an estimator that sees only |p|^2 and |h - g|^2 of each epoch."""

import numpy as np

DB = 10.0 / np.log(10.0)


def weights(epochs, shift, grow):
    age = np.arange(epochs)[::-1].astype(float)
    if grow:
        # The oldest 2^shift epochs were added without a leak
        age[: 2**shift] = max(epochs - 2**shift, 0)
    return (1.0 - 2.0**-shift) ** age


def effective(w):
    return w.sum() ** 2 / (w**2).sum()


def relative_variance(snr, consecutive):
    # Per-epoch variance of S / N over R^2, split into signal and noise sums
    if consecutive:
        signal = (2.0 * snr + 0.5) / snr**2
        noise = 1.0
    else:
        signal = (2.0 * snr + 1.0) / snr**2
        noise = (1.0 + snr) ** 2 / snr**2
    return signal, noise


def bound(snr):
    # Fisher information of (S, N = 1) from |p|^2 (Rician power) and |d|^2
    u = np.linspace(1e-9, 80.0, 400001)
    du = u[1] - u[0]

    def log_pdf(s, n):
        return -np.log(n) - (u + s) / n + np.log(np.i0(2.0 * np.sqrt(u * s) / n))

    step = 1e-5
    pdf = np.exp(log_pdf(snr, 1.0))
    ds = (log_pdf(snr + step, 1.0) - log_pdf(snr - step, 1.0)) / (2 * step)
    dn = (log_pdf(snr, 1.0 + step) - log_pdf(snr, 1.0 - step)) / (2 * step)
    info = np.array([[np.sum(pdf * ds * ds), np.sum(pdf * ds * dn)],
                     [np.sum(pdf * ds * dn), np.sum(pdf * dn * dn)]]) * du
    # |h - g|^2 is exponential with mean N
    info[1, 1] += 1.0
    grad = np.array([1.0, -snr])
    return grad @ np.linalg.inv(info) @ grad / snr**2


kinds = [
    ("GPS C/A, consecutive", 0, True),
    ("E1-B or E1-C, half", 2, False),
    ("L5 pilot or data, half", 0, False),
]

print(f"{'kind':26s} {'dB-Hz':>5s} {'M leaky':>8s} {'M grow':>7s} {'signal':>7s} {'noise':>7s}"
      f" {'leaky dB':>9s} {'grow dB':>8s} {'bound dB':>9s}")
for cn0 in (25.0, 30.0):
    for name, code, consecutive in kinds:
        epochs = 1000 // 2**code
        shift = 10 - code
        snr = 10 ** (cn0 / 10) * 1e-3 * 2**code
        leaky = effective(weights(epochs, shift, False))
        grow = effective(weights(epochs, shift, True))
        signal, noise = relative_variance(snr, consecutive)
        total = signal + noise
        limit = "" if consecutive else f"{DB * np.sqrt(bound(snr) / epochs):9.2f}"
        print(f"{name:26s} {cn0:5.0f} {leaky:8.0f} {grow:7.0f} {signal:7.1f} {noise:7.1f}"
              f" {DB * np.sqrt(total / leaky):9.2f} {DB * np.sqrt(total / grow):8.2f} {limit}")
