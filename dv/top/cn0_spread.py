#!/usr/bin/env python3
"""Spread of the 1 s C/N0 estimate of top_cn0_weak's C/A channel over noise seeds.

Usage: cn0_spread.py [SEEDS] [--no-quantizer]
"""
import sys

import numpy as np

SAMPLE_RATE = 48e6
CHIP_RATE = 1.023e6
NOISE_SIGMA = 1.0
QUANT_SCALE = 2.0
CHIPS = 16
BIT_EPOCHS = 20
EPOCHS = 1000
CN0_METER = 25.0
CARRIER_CPS = 0.25 + 1500.0 / SAMPLE_RATE


def ca_code(prn, length):
    select_a = [2, 3, 4, 5, 1, 2, 1, 2, 3, 2, 3, 5, 6, 7, 8, 9,
                1, 2, 3, 4, 5, 6, 1, 4, 5, 6, 7, 8, 1, 2, 3, 4]
    select_b = [6, 7, 8, 9, 9, 10, 8, 9, 10, 3, 4, 6, 7, 8, 9, 10,
                4, 5, 6, 7, 8, 9, 3, 6, 7, 8, 9, 10, 6, 7, 8, 9]
    g1 = [1] * 11
    g2 = [1] * 11
    chips = []
    for _ in range(length):
        chips.append(g1[10] ^ g2[select_a[prn - 1]] ^ g2[select_b[prn - 1]])
        f1 = g1[3] ^ g1[10]
        f2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10]
        g1 = [0, f1] + g1[1:10]
        g2 = [0, f2] + g2[1:10]
    return np.array(chips)


def round_away(x):
    return np.where(x >= 0, np.floor(x + 0.5), -np.floor(-x + 0.5))


# Carrier table of the channel model, 32 phases of amplitude 7
PHASES = np.arange(32)
COS_TABLE = round_away(7 * np.cos(2 * np.pi * (PHASES + 0.5) / 32))
SIN_TABLE = round_away(7 * np.sin(2 * np.pi * (PHASES + 0.5) / 32))


def one_run(seed, quantizer):
    rng = np.random.default_rng(seed)
    epoch_len = CHIPS * SAMPLE_RATE / CHIP_RATE
    # signal C/N0 at which a 1 ms epoch would have the SNR of this short epoch
    cn0_signal = CN0_METER + 10 * np.log10(1e-3 * SAMPLE_RATE / epoch_len)
    amplitude = NOISE_SIGMA * np.sqrt(2 * 10 ** (cn0_signal / 10) / SAMPLE_RATE)
    n = np.arange(int(epoch_len * (EPOCHS + 2)))
    chip = np.floor(n * CHIP_RATE / SAMPLE_RATE).astype(np.int64)
    epoch = chip // CHIPS
    code = 1 - 2 * ca_code(5, CHIPS)[chip % CHIPS]
    bits = 1 - 2 * rng.integers(0, 2, size=EPOCHS // BIT_EPOCHS + 2)
    phase = rng.uniform() + n * CARRIER_CPS
    x = amplitude * bits[epoch // BIT_EPOCHS] * code * np.exp(2j * np.pi * phase)
    x = x + NOISE_SIGMA * (rng.normal(size=n.size) + 1j * rng.normal(size=n.size))
    x = x * QUANT_SCALE
    if quantizer:
        x = np.clip(round_away(x.real), -8, 7) + 1j * np.clip(round_away(x.imag), -8, 7)
    k = np.floor((phase - np.floor(phase)) * 32).astype(int) % 32
    wiped = x * (COS_TABLE[k] - 1j * SIN_TABLE[k]) * code
    first_half = (chip % CHIPS) < CHIPS // 2
    prompt = np.bincount(epoch, weights=wiped.real) + 1j * np.bincount(epoch, weights=wiped.imag)
    half = (np.bincount(epoch, weights=(wiped * first_half).real)
            + 1j * np.bincount(epoch, weights=(wiped * first_half).imag))
    # whole epochs only
    prompt = prompt[1:EPOCHS + 1]
    half = half[1:EPOCHS + 1]
    second = prompt - half
    noise = np.abs(half - second) ** 2
    signal = np.real(prompt[1:] * np.conj(prompt[:-1]))
    bias = 10 * np.log10(BIT_EPOCHS / (BIT_EPOCHS - 1))
    return 10 * np.log10(signal.sum() / noise[1:].sum()) + 30 + bias


def main():
    seeds = int(sys.argv[1]) if len(sys.argv) > 1 and sys.argv[1].isdigit() else 100
    quantizer = "--no-quantizer" not in sys.argv
    estimates = np.array([one_run(seed, quantizer) for seed in range(seeds)])
    truth = CN0_METER + 10 * np.log10(1 / (1 + 1 / (12 * (NOISE_SIGMA * QUANT_SCALE) ** 2))) \
        if quantizer else CN0_METER
    print(f"{seeds} seeds, quantizer {'on' if quantizer else 'off'}: truth {truth:.3f} dB-Hz, "
          f"mean {estimates.mean():.3f}, rms spread {estimates.std():.3f} dB, "
          f"{np.mean(np.abs(estimates - truth) <= 1.0) * 100:.1f}% within 1 dB")


if __name__ == "__main__":
    main()
