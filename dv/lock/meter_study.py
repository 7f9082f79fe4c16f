#!/usr/bin/env python3
"""Monte Carlo study of the C/N0 meter's candidates after 1 s, and of the time
to secondary sync of the correlation search, on the correlation-domain model
of the lock unit's testbench (noise power 1 per prompt)."""

import argparse

import numpy as np

DB = 10.0 / np.log(10.0)
CODES = {
    "L5 pilot": "00000100110101001110",
    "E1-C": "0011100000001010110110010",
    "L5 data": "0000110101",
}


def noise(rng, shape):
    return (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2.0)


def halves(rng, signal, shape):
    h = signal / 2 + noise(rng, shape) * np.sqrt(0.5)
    g = signal / 2 + noise(rng, shape) * np.sqrt(0.5)
    return h, g


def meter(rng, cn0, code, trials, two, kind, extra=0):
    period = 1e-3 * 2**code
    epochs = int(round(1.0 / period))
    snr = 10 ** (cn0 / 10) * period
    amp = np.sqrt(snr)
    phase = rng.uniform(0, 2 * np.pi, (trials, 1)) if kind != "inphase" else 0.0
    sign = np.where(rng.random((trials, epochs)) < 0.5, -1.0, 1.0)
    h, g = halves(rng, amp * sign * np.exp(1j * phase), (trials, epochs))
    p = h + g
    xn = np.abs(h - g) ** 2
    half = 4 * np.real(h * np.conj(g))
    if two:
        other_sign = np.where(rng.random((trials, epochs)) < 0.5, -1.0, 1.0)
        ho, go = halves(rng, amp * other_sign * np.exp(1j * (phase + np.pi / 2)), (trials, epochs))
        xn_other = np.abs(ho - go) ** 2
        half_other = 4 * np.real(ho * np.conj(go))
    if kind == "half":
        term = half
    elif kind == "inphase":
        term = np.real(p) ** 2 - xn / 2
    else:
        # consecutive products of wiped prompts, as after bit or secondary sync
        wiped = p * sign
        term = np.concatenate([half[:, :1], np.real(wiped[:, 1:] * np.conj(wiped[:, :-1]))], axis=1)
    if two:
        term = (term + half_other) / 2
        xn = (xn + xn_other) / 2
    if extra:
        xe = np.mean(np.abs(noise(rng, (trials, epochs, extra))) ** 2, axis=2)
        weight = 2 if two else 1
        xn = (weight * xn + extra * xe) / (weight + extra)
    error = DB * np.log(np.maximum(term.sum(axis=1), 1e-12) / xn.sum(axis=1)) - DB * np.log(snr)
    return np.mean(np.abs(error) <= 1.0), error.mean(), np.sqrt(np.mean(error**2)), np.max(np.abs(error))


def search(rng, chips, period, cn0, window, margin, data, epochs):
    code = np.array([1 if c == "1" else 0 for c in chips])
    length = len(code)
    snr = 10 ** (cn0 / 10) * period
    true, bank = rng.integers(length), rng.integers(length)
    k = np.arange(epochs + 1)
    sign = np.where(code[(k + true) % length] == 1, -1.0, 1.0)
    if data:
        bits = np.where(rng.random(epochs // length + 2) < 0.5, -1.0, 1.0)
        sign = sign * bits[(k + true) // length]
    p = np.sqrt(snr) * sign * np.exp(1j * rng.uniform(0, 2 * np.pi)) + noise(rng, epochs + 1)
    # soft products in steps of about a quarter of the noise power, clamped
    soft = np.clip(np.floor(np.real(p[1:] * np.conj(p[:-1])) * 6.0), -15, 15)
    flips = np.array([code[j] ^ code[j - 1] for j in range(length)])
    scores = np.zeros(length)
    pairs = 0
    for n in range(length, epochs):
        index = (n + 1 + bank) % length
        for offset in range(length):
            j = (index + offset) % length
            if not (data and j == 0):
                scores[offset] += -soft[n] if flips[j] else soft[n]
        if np.max(np.abs(scores)) >= 1024:
            scores = np.floor(scores / 2)
        pairs += 1
        if pairs == window:
            pairs = 0
            order = np.argsort(-scores, kind="stable")
            if scores[order[0]] - scores[order[1]] >= margin:
                return (n + 1) * period, order[0] == (true - bank) % length
    return None, None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--trials", type=int, default=4000)
    parser.add_argument("--searches", type=int, default=100)
    args = parser.parse_args()
    rng = np.random.default_rng(1)

    print("C/N0 after 1 s at 25 dB-Hz: share within 1 dB, mean, RMS and worst error in dB")
    candidates = [
        ("half product, tracked component only", dict(two=False, kind="half")),
        ("consecutive products, tracked component only", dict(two=False, kind="cons")),
        ("half products of both components", dict(two=True, kind="half")),
        ("both, with 8 more noise-only taps", dict(two=True, kind="half", extra=8)),
        ("both, in-phase term while phase lock holds", dict(two=True, kind="inphase")),
        ("both, consecutive products after sync", dict(two=True, kind="cons")),
    ]
    for label, code, two in (("GPS C/A", 0, False), ("E1", 2, True), ("L5", 0, True)):
        for name, options in candidates:
            if options["two"] != two and (options["two"] or options["kind"] != "half"):
                continue
            share, mean, rms, worst = meter(rng, 25.0, code, args.trials, **options)
            print(f"  {label:8s} {name:44s} {100 * share:5.1f}% {mean:6.2f} {rms:5.2f} {worst:5.2f}")

    print("Secondary search, W = 32 pairs, margin 200: median and 95th percentile of the time to declare")
    for name, period, data in (("L5 pilot", 1e-3, False), ("E1-C", 4e-3, False), ("L5 data", 1e-3, True)):
        for cn0 in (25.0, 30.0):
            times, wrong = [], 0
            for _ in range(args.searches):
                found, right = search(rng, CODES[name], period, cn0, 32, 200, data, int(2.0 / period))
                if found is not None:
                    times.append(found)
                    wrong += not right
            times = np.array(times) * 1e3
            print(f"  {name:8s} {cn0:4.0f} dB-Hz: {len(times)} of {args.searches} within 2 s, median "
                  f"{np.median(times):4.0f} ms, 95% {np.percentile(times, 95):4.0f} ms, {wrong} wrong")


if __name__ == "__main__":
    main()
