#!/usr/bin/env python3
"""Epoch-level model of the top_closed_loop scenario, used to size its pass bounds.

The loop equations follow doc/tracking/loop.rst in floating point, and the
prompt and half prompt are formed from the signal sample by sample with
Gaussian noise, without quantization. Run it with a seed count and compare the
spread it prints with the bounds in dv/top/top_loop_tests.svh.
"""
import sys

import numpy as np

FS = 48e6
TS = 1.0 / FS
CHIPS = 63
NS = int(round(CHIPS * FS / 1.023e6))
HALF = NS * (CHIPS // 2) // CHIPS
TI = NS / FS
TAU = TI / 2.0

CN0 = 58.0
DOPPLER = 1200.0
START_ERROR = -80.0
RAMP = 5000.0
PULL_IN_BW = 250.0
PLL_BN = 1000.0
ASSIST_BW = 20.0
PULL_IN_EPOCHS = 49
EPOCHS = 290
SETTLE_EPOCHS = 120
DELAY = 80


def fll1(bw):
    return 4.0 * bw * TI * TS / TAU


def pll3(bn):
    w0 = bn / 0.7845
    return 2.4 * w0 * TS, 1.1 * w0**2 * TI * TS, w0**3 * TI * TS**2


def run(seed):
    rng = np.random.default_rng(seed)
    amplitude = np.sqrt(2.0 * 10.0 ** (CN0 / 10.0) / FS)
    freq0 = DOPPLER / FS
    rate = RAMP / FS**2
    phase0 = rng.uniform()

    # estimator row and NCO
    f = (DOPPLER + START_ERROR) / FS
    r = p = rate_word = 0.0
    n0 = -DELAY
    theta = 0.0
    nco_freq, nco_rate = f, 0.0
    pending = None
    mode = 0
    hf, gc, gf, gr = fll1(PULL_IN_BW), 0.0, 0.0, 0.0

    freq_error, phase_error, quadrature = [], [], []
    n = 0
    for epoch in range(EPOCHS):
        if epoch == PULL_IN_EPOCHS:
            mode = 1
            hf = fll1(ASSIST_BW)
            gc, gf, gr = pll3(PLL_BN)
        index = np.arange(n, n + NS)
        nco = np.empty(NS)
        for k in range(NS):
            if pending is not None and index[k] >= pending[0]:
                _, nco_freq, nco_rate = pending
                pending = None
            nco[k] = theta
            theta += nco_freq
            nco_freq += nco_rate
        true = phase0 + freq0 * index + 0.5 * rate * index * (index - 1)
        x = amplitude * np.exp(2j * np.pi * (true - nco))
        x += rng.normal(size=NS) + 1j * rng.normal(size=NS)
        prompt = x.sum()
        a1 = x[:HALF].sum()
        a2 = prompt - a1
        phase_error.append((true[0] - nco[0] + 0.25) % 0.5 - 0.25)
        quadrature.append((abs(prompt.imag), abs(prompt.real)))

        # discriminators
        cross = a1.real * a2.imag - a1.imag * a2.real
        dot = a1.real * a2.real + a1.imag * a2.imag
        nu = np.arctan2(cross, dot) / (2 * np.pi)
        s = -1.0 if prompt.real < 0 else 1.0
        phase = np.arctan2(s * prompt.imag, s * prompt.real) / (2 * np.pi) if mode else 0.0

        # interval update
        end = n + NS - 1
        f_minus = f + rate_word * (end - n0)
        delta = gf * phase + hf * nu
        f_plus = f_minus + delta
        r_plus = r + gr * phase
        eps = phase + DELAY * (delta - p)
        p_plus = gc * eps if mode else 0.0
        f, r, p, rate_word, n0 = f_plus, r_plus, p_plus, r_plus, end
        pending = (end + DELAY, f_plus + p_plus, r_plus)
        freq_error.append((f_plus + p_plus - freq0 - rate * (end + DELAY)) * FS)
        n += NS

    freq_error = np.array(freq_error)
    phase_error = 360.0 * np.array(phase_error)
    quadrature = np.array(quadrature)
    locked = PULL_IN_EPOCHS + SETTLE_EPOCHS
    return (freq_error[PULL_IN_EPOCHS - 16:PULL_IN_EPOCHS].mean(),
            freq_error[locked:].mean(), np.sqrt((freq_error[locked:] ** 2).mean()),
            np.sqrt((phase_error[locked:] ** 2).mean()), np.abs(phase_error[locked:]).max(),
            quadrature[locked:, 0].sum() / quadrature[locked:, 1].sum())


def main():
    seeds = int(sys.argv[1]) if len(sys.argv) > 1 else 5
    print("seed  pull-in mean Hz  PLL mean Hz  PLL rms Hz  phase rms deg  phase max deg  |Q|/|I|")
    for seed in range(1, seeds + 1):
        print("%4d %16.1f %12.2f %11.1f %14.2f %14.2f %8.3f" % ((seed,) + run(seed)))


if __name__ == "__main__":
    main()
