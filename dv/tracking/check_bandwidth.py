#!/usr/bin/env python3
"""Closed-loop noise bandwidth of each programmed tracking gain set.

Input lines, as the testbench writes them: test, channel, mode, PLL states,
FLL states, DLL states, interval (s), FLL half spacing (s), PLL BN, FLL BW,
DLL BN (Hz), T (epochs), code slope, mantissa and exponent of Gc, Gf, Gr,
Hf, Hr, Dp and Di, and 1 when the set is held to the 3% limit (0: reported).
"""

import sys

import numpy as np

SAMPLE_RATE = 48.0e6
UPDATE_DELAY = 80
TOLERANCE = 0.03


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
    if new_freq is None:
        return [(0, samples, old)], old.at(samples), old.freq(samples)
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


def carrier_response(s, loop, intervals):
    """Impulse response of the carrier loop, PLL or FLL alone."""
    samples = int(round(s["interval"] * SAMPLE_RATE))
    segment = int(round(2.0 * s["spacing"] * SAMPLE_RATE)) if s["spacing"] > 0 else samples
    segments = max(1, samples // segment)
    pll = loop == "pll"
    states = max(1, s["pll_states"])
    gc, gf, gr = s["gc"], s["gf"], s["gr"]
    hf, hr = s["hf"], s["hr"]
    if pll:
        hf = hr = 0.0
    else:
        gc = gf = gr = 0.0

    f = r = p = 0.0
    rate_word = 0.0
    psi = 0.0
    nco_freq = 0.0
    nco_rate = 0.0
    pending = None
    out = np.zeros(intervals)
    for k in range(intervals):
        new_freq, new_rate = pending if pending else (None, None)
        pieces, psi_end, freq_end = interval_pieces(samples, psi, nco_freq, nco_rate,
                                                    new_freq, new_rate)
        if pending:
            nco_rate = new_rate
        noise = 1.0 if k == 0 else 0.0
        if pll:
            theta = -mean_over(pieces, 0, samples) + noise
            nu = 0.0
            out[k] = mean_over(pieces, 0, samples)
        else:
            theta = 0.0
            nu = 0.0
            for g in range(segments):
                first = g * segment
                half = segment // 2
                e1 = -mean_over(pieces, first, first + half)
                e2 = -mean_over(pieces, first + half, first + segment)
                nu += (e2 - e1) / segments
            nu += noise * s["spacing"] * SAMPLE_RATE
            out[k] = (psi_end - psi) / samples * SAMPLE_RATE
        psi = psi_end
        nco_freq = freq_end

        f_minus = f + rate_word * samples
        tf = gf * theta if states >= 2 else 0.0
        tr = gr * theta if states >= 3 else 0.0
        uf = hf * nu if s["fll_states"] >= 1 else 0.0
        ur = hr * nu if s["fll_states"] >= 2 else 0.0
        delta = tf + uf
        f = f_minus + delta
        r = r + tr + ur
        eps = theta + UPDATE_DELAY * (delta - p)
        p = gc * eps if s["mode"] == 1 else 0.0
        rate_word = r
        pending = (f + p, r)
        if not np.isfinite(out[k]) or abs(out[k]) > 1e12:
            return None
    return out


def code_response(s, intervals):
    """Impulse response of the carrier-aided DLL in chips."""
    samples = int(round(s["interval"] * SAMPLE_RATE))
    dp = s["dp"] / 2.0 / s["slope"]
    di = s["di"] / 2.0 / s["slope"]
    w = 0.0
    pos = 0.0
    word = 0.0
    pending = None
    out = np.zeros(intervals)
    for k in range(intervals):
        pieces, pos_end, _ = interval_pieces(samples, pos, word, 0.0,
                                             pending, 0.0 if pending is not None else None)
        if pending is not None:
            word = pending
        noise = 1.0 if k == 0 else 0.0
        mean = mean_over(pieces, 0, samples)
        out[k] = mean
        error = -mean + noise
        pos = pos_end
        w = w + di * error
        pending = w + dp * error
        if abs(out[k]) > 1e12:
            return None
    return out


def bandwidth(response, interval):
    if response is None:
        return None
    dc = response.sum()
    tail = np.abs(response[-len(response) // 10:]).max()
    if abs(dc) < 1e-9 or tail > 1e-4 * np.abs(response).max():
        return None
    g = response / dc
    return float((g * g).sum() / (2.0 * interval))


def parse(line):
    words = line.split()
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
    s["checked"] = int(words[27]) == 1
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
        s = parse(line)
        loops = []
        if s["mode"] == 1 and s["pll_bn"] > 0:
            loops.append(("pll", s["pll_bn"]))
        if s["fll_states"] > 0 and s["fll_bw"] > 0:
            loops.append(("fll", s["fll_bw"]))
        if s["dll_states"] > 0 and s["dll_bn"] > 0:
            loops.append(("dll", s["dll_bn"]))
        for loop, target in loops:
            span = min(400000, max(4000, int(200.0 / (target * s["interval"]))))
            if loop == "dll":
                response = code_response(s, span)
            else:
                response = carrier_response(s, loop, span)
            measured = bandwidth(response, s["interval"])
            if s["checked"]:
                checked += 1
            if measured is None:
                verdict = "FAIL" if s["checked"] else "REPORT"
                failed += s["checked"]
                print(f"{verdict} {s['name']} {loop} T={s['t']} BN={target:.3f} Hz: unstable or not settled")
                continue
            error = measured / target - 1.0
            verdict = "PASS" if abs(error) <= TOLERANCE else "FAIL"
            if not s["checked"]:
                verdict = "REPORT"
            elif verdict == "FAIL":
                failed += 1
            print(f"{verdict} {s['name']} {loop} T={s['t']} BN={target:.3f} Hz "
                  f"BN*T={target * s['interval']:.4f}: measured {measured:.3f} Hz ({100 * error:+.2f}%)")
    print(f"bandwidth: {checked} loops checked, {failed} outside 3%")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
