#!/usr/bin/env python3
"""Closed-loop noise bandwidth of each programmed tracking gain set.

Input lines, as the testbench writes them: test, channel, mode, PLL states,
FLL states, DLL states, interval (s), FLL half spacing (s), PLL BN, FLL BW,
DLL BN (Hz), T (epochs), code slope, and the mantissa and exponent of Gc,
Gf, Gr, Hf, Hr, Dp and Di. Every loop of every set is held to the 3% limit.
"""

import sys
import warnings

import numpy as np
import scipy.linalg

# An ill-conditioned solve must fail the check rather than print a warning
warnings.simplefilter("error", scipy.linalg.LinAlgWarning)

SAMPLE_RATE = 48.0e6
UPDATE_DELAY = 80
TOLERANCE = 0.03
FIELDS = 27
# The impulse response summed over its span must agree with the Lyapunov solution
AGREEMENT = 0.001


def gain(mantissa, exponent):
    return mantissa * 2.0 ** (-(16 + exponent))


def prefix1(n):
    return n * (n - 1) / 2.0


def prefix2(n):
    return n * (n - 1) * (n - 2) / 6.0


class Piece:
    """NCO phase over samples start..: psi0 + i f0 + rate i (i - 1) / 2."""

    def __init__(self, start, psi0, f0, rate):
        self.start = start
        self.psi0 = psi0
        self.f0 = f0
        self.rate = rate

    def sum(self, first, stop):
        i0 = first - self.start
        i1 = stop - self.start
        count = i1 - i0
        return (count * self.psi0 + self.f0 * (prefix1(i1) - prefix1(i0))
                + self.rate * (prefix2(i1) - prefix2(i0)))

    def at(self, index):
        i = index - self.start
        return self.psi0 + i * self.f0 + self.rate * i * (i - 1) / 2.0

    def freq(self, index):
        return self.f0 + (index - self.start) * self.rate


def interval_pieces(samples, psi, freq, rate, new_freq, new_rate):
    """Pieces of one interval: old words up to the apply sample, then new."""
    apply = UPDATE_DELAY - 1
    old = Piece(0, psi, freq, rate)
    new = Piece(apply, old.at(apply), new_freq, new_rate)
    return ([(0, apply, old), (apply, samples, new)], new.at(samples),
            new.freq(samples))


def mean_over(pieces, first, stop):
    total = 0.0
    for lo, hi, piece in pieces:
        a = max(lo, first)
        b = min(hi, stop)
        if b > a:
            total += piece.sum(a, b)
    return total / (stop - first)


def carrier_setup(s, loop):
    """Gains and sizes of the carrier loop, PLL or FLL alone."""
    samples = int(round(s["interval"] * SAMPLE_RATE))
    segment = int(round(2.0 * s["spacing"] * SAMPLE_RATE)) if s["spacing"] > 0 else samples
    loop_gains = {
        "samples": samples,
        "segment": segment,
        "segments": max(1, samples // segment),
        "pll": loop == "pll",
        "states": max(1, s["pll_states"]),
        "gc": s["gc"], "gf": s["gf"], "gr": s["gr"], "hf": s["hf"], "hr": s["hr"],
    }
    if loop == "pll":
        loop_gains["hf"] = loop_gains["hr"] = 0.0
    else:
        loop_gains["gc"] = loop_gains["gf"] = loop_gains["gr"] = 0.0
    return loop_gains


# State of the carrier loop: NCO phase, frequency and rate, the pending update's
# frequency and rate, the filter's f, r and p, and the rate word
CARRIER_STATES = 9


def carrier_step(s, g, state, noise):
    """One interval of the carrier loop. Returns the next state and the output:
    NCO phase for the PLL, NCO frequency in Hz for the FLL."""
    psi, nco_freq, nco_rate, pend_freq, pend_rate, f, r, p, rate_word = state
    samples = g["samples"]
    pieces, psi_end, freq_end = interval_pieces(samples, psi, nco_freq, nco_rate,
                                                pend_freq, pend_rate)
    nco_rate = pend_rate
    if g["pll"]:
        theta = -mean_over(pieces, 0, samples) + noise
        nu = 0.0
        out = mean_over(pieces, 0, samples)
    else:
        theta = 0.0
        nu = 0.0
        segment = g["segment"]
        for k in range(g["segments"]):
            first = k * segment
            half = segment // 2
            e1 = -mean_over(pieces, first, first + half)
            e2 = -mean_over(pieces, first + half, first + segment)
            nu += (e2 - e1) / g["segments"]
        nu += noise * s["spacing"] * SAMPLE_RATE
        out = (psi_end - psi) / samples * SAMPLE_RATE

    f_minus = f + rate_word * samples
    tf = g["gf"] * theta if g["states"] >= 2 else 0.0
    tr = g["gr"] * theta if g["states"] >= 3 else 0.0
    uf = g["hf"] * nu if s["fll_states"] >= 1 else 0.0
    ur = g["hr"] * nu if s["fll_states"] >= 2 else 0.0
    delta = tf + uf
    f = f_minus + delta
    r = r + tr + ur
    eps = theta + UPDATE_DELAY * (delta - p)
    p = g["gc"] * eps if s["mode"] == 1 else 0.0
    return (psi_end, freq_end, nco_rate, f + p, r, f, r, p, r), out


# State of the carrier-aided DLL: code position, code word, pending word, integrator
CODE_STATES = 4


def code_setup(s):
    return {
        "samples": int(round(s["interval"] * SAMPLE_RATE)),
        "dp": s["dp"] / 2.0 / s["slope"],
        "di": s["di"] / 2.0 / s["slope"],
    }


def code_step(s, g, state, noise):
    """One interval of the DLL. Returns the next state and the mean code position."""
    pos, word, pending, w = state
    samples = g["samples"]
    pieces, pos_end, _ = interval_pieces(samples, pos, word, 0.0, pending, 0.0)
    mean = mean_over(pieces, 0, samples)
    error = -mean + noise
    w = w + g["di"] * error
    return (pos_end, pending, w + g["dp"] * error, w), mean


def impulse_response(step, states, intervals):
    """Output of the loop for a unit noise input in its first interval, from rest."""
    state = (0.0,) * states
    out = np.zeros(intervals)
    for k in range(intervals):
        state, out[k] = step(state, 1.0 if k == 0 else 0.0)
        if not np.isfinite(out[k]) or abs(out[k]) > 1e12:
            return None
    return out


def impulse_bandwidth(response, interval):
    """Noise bandwidth from the response summed over its span, which must have settled."""
    if response is None:
        return None
    dc = response.sum()
    tail = np.abs(response[-len(response) // 10:]).max()
    if abs(dc) < 1e-9 or tail > 1e-4 * np.abs(response).max():
        return None
    g = response / dc
    return float((g * g).sum() / (2.0 * interval))


def state_space(step, states):
    """A, B, C and D of the loop, read off its interval step, which is linear."""
    a = np.zeros((states, states))
    c = np.zeros(states)
    for j in range(states):
        unit = tuple(1.0 if i == j else 0.0 for i in range(states))
        column, c[j] = step(unit, 0.0)
        a[:, j] = column
    b, d = step((0.0,) * states, 1.0)
    return a, np.array(b), c, d


def minimal(a, b, c):
    """States that the noise reaches and that reach the output. A state outside
    them, such as the FLL's phase or a rate word of a loop without a rate state,
    holds a pole at 1 that the Lyapunov equation cannot take."""
    links = a != 0.0
    reached = b != 0.0
    while True:
        grown = reached | links[:, reached].any(axis=1)
        if (grown == reached).all():
            break
        reached = grown
    seen = c != 0.0
    while True:
        grown = seen | links[seen, :].any(axis=0)
        if (grown == seen).all():
            break
        seen = grown
    keep = np.flatnonzero(reached & seen)
    return a[np.ix_(keep, keep)], b[keep], c[keep]


def lyapunov_bandwidth(step, states, interval):
    """Noise bandwidth from the closed loop's state-space model: the sum of the squared
    impulse response is D^2 + C P C', with P from A P A' - P + B B' = 0."""
    a, b, c, d = state_space(step, states)
    a, b, c = minimal(a, b, c)
    if len(b) == 0 or np.abs(scipy.linalg.eigvals(a)).max() >= 1.0:
        return None
    # Phases in cycles and rates in cycles per sample squared lie some 10^20 apart, so
    # the states are scaled to balance A first. The sum below does not change with it.
    a, (scale, _) = scipy.linalg.matrix_balance(a, permute=False, separate=True)
    b = b / scale
    c = c * scale
    dc = d + c @ scipy.linalg.solve(np.eye(len(b)) - a, b)
    if abs(dc) < 1e-9:
        return None
    gram = scipy.linalg.solve_discrete_lyapunov(a, np.outer(b, b))
    return float((d * d + c @ gram @ c) / (dc * dc) / (2.0 * interval))


def parse(line):
    words = line.split()
    if len(words) != FIELDS:
        raise ValueError(f"{len(words)} fields, not {FIELDS}")
    values = [float(v) for v in words[2:13]]
    gains = [int(v) for v in words[13:27]]
    s = {
        "name": f"{words[0]}/{words[1]}",
        "mode": int(values[0]),
        "pll_states": int(values[1]),
        "fll_states": int(values[2]),
        "dll_states": int(values[3]),
        "interval": values[4],
        "spacing": values[5],
        "pll_bn": values[6],
        "fll_bw": values[7],
        "dll_bn": values[8],
        "t": int(values[9]),
        "slope": values[10],
    }
    names = ["gc", "gf", "gr", "hf", "hr", "dp", "di"]
    for i, name in enumerate(names):
        s[name] = gain(gains[2 * i], gains[2 * i + 1])
    return s


def main():
    if len(sys.argv) != 2:
        print("usage: check_bandwidth.py GAIN_SET_FILE")
        return 2
    with open(sys.argv[1]) as handle:
        lines = [line for line in handle if line.strip() and not line.startswith("#")]
    if not lines:
        print("bandwidth: no gain sets in the file")
        return 1
    checked = 0
    failed = 0
    for line in lines:
        try:
            s = parse(line)
        except ValueError as error:
            failed += 1
            print(f"FAIL unparsed gain set ({error}): {line.strip()}")
            continue
        loops = []
        if s["mode"] == 1 and s["pll_bn"] > 0:
            loops.append(("pll", s["pll_bn"]))
        if s["fll_states"] > 0 and s["fll_bw"] > 0:
            loops.append(("fll", s["fll_bw"]))
        if s["dll_states"] > 0 and s["dll_bn"] > 0:
            loops.append(("dll", s["dll_bn"]))
        for loop, target in loops:
            if loop == "dll":
                g = code_setup(s)
                step, states = (lambda x, u, g=g: code_step(s, g, x, u)), CODE_STATES
            else:
                g = carrier_setup(s, loop)
                step, states = (lambda x, u, g=g: carrier_step(s, g, x, u)), CARRIER_STATES
            measured = lyapunov_bandwidth(step, states, s["interval"])
            span = min(400000, max(4000, int(200.0 / (target * s["interval"]))))
            summed = impulse_bandwidth(impulse_response(step, states, span), s["interval"])
            checked += 1
            if measured is None or summed is None:
                failed += 1
                print(f"FAIL {s['name']} {loop} T={s['t']} BN={target:.3f} Hz: unstable or not settled")
                continue
            error = measured / target - 1.0
            agree = abs(summed / measured - 1.0) <= AGREEMENT
            verdict = "PASS" if abs(error) <= TOLERANCE and agree else "FAIL"
            if verdict == "FAIL":
                failed += 1
            print(f"{verdict} {s['name']} {loop} T={s['t']} BN={target:.3f} Hz "
                  f"BN*T={target * s['interval']:.4f}: measured {measured:.3f} Hz ({100 * error:+.2f}%), "
                  f"impulse sum {summed:.3f} Hz")
    print(f"bandwidth: {checked} loops checked, {failed} outside 3% or with the two sums apart")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
