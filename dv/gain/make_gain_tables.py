#!/usr/bin/env python3
"""Writes rtl/lgn_gain_table_pkg.sv and dv/gain/pif_table.csv.

The PIF correction of each loop form is the factor on the design bandwidth
that puts the discrete closed loop's noise bandwidth at AIM times the target.
The loop is the loop engine's interval update with the 80-sample apply delay,
as dv/tracking/check_bandwidth.py simulates it, reduced to its one-interval
linear map so that the bandwidth follows from a Lyapunov sum. The function
tables (log2, exp2, reciprocal and reciprocal root) and the float constants
of the micro-program are written to the same package. Needs NumPy and SciPy,
and is run from the repository root.
"""

import math
import sys

import numpy as np
from scipy.linalg import solve_discrete_lyapunov

SAMPLE_RATE = 48.0e6
SAMPLE_PERIOD = 1.0 / SAMPLE_RATE
UPDATE_DELAY = 80
INTERVAL = 1.0e-3
AIM = 1.02
X_FIRST = -10.0
X_STEP = 0.125
X_COUNT = 61
FORMS = ["pll1", "pll2", "pll3", "fll1", "fll2"]
UNUSED = {"pll1": [2, 3, 4, 6, 8], "pll2": [2, 4, 6, 8], "pll3": [], "fll1": [0, 2, 4, 6, 8], "fll2": [0]}
CORR_FRAC = 15
MATH_ENTRIES = 64
MATH_FRAC = 24


def prefix1(n):
    return n * (n - 1) / 2.0


def prefix2(n):
    return n * (n - 1) * (n - 2) / 6.0


def piece_sum(psi0, f0, rate, i0, i1):
    return (i1 - i0) * psi0 + f0 * (prefix1(i1) - prefix1(i0)) + rate * (prefix2(i1) - prefix2(i0))


def mean_over(samples, psi, f_old, r_old, f_new, r_new, first, stop):
    apply = UPDATE_DELAY - 1
    psi_apply = psi + apply * f_old + r_old * apply * (apply - 1) / 2.0
    total = 0.0
    if first < apply:
        total += piece_sum(psi, f_old, r_old, first, min(stop, apply))
    if stop > apply:
        a = max(first, apply)
        total += piece_sum(psi_apply, f_new, r_new, a - apply, stop - apply)
    return total / (stop - first)


def gains(form, bn, ti):
    ts = SAMPLE_PERIOD
    g = dict(gc=0.0, gf=0.0, gr=0.0, hf=0.0, hr=0.0)
    if form == "pll3":
        w0 = bn / 0.7845
        g.update(gc=2.4 * w0 * ts, gf=1.1 * w0 * w0 * ti * ts, gr=w0 ** 3 * ti * ts * ts)
    elif form == "pll2":
        w0 = bn / 0.53
        g.update(gc=1.414 * w0 * ts, gf=w0 * w0 * ti * ts)
    elif form == "pll1":
        g.update(gc=4.0 * bn * ts)
    elif form == "fll2":
        wf = bn / 0.53
        tau = ti / 2.0
        g.update(hf=1.414 * wf * ti * ts / tau, hr=wf * wf * ti * ts * ts / tau)
    else:
        wf = 4.0 * bn
        g.update(hf=wf * ti * ts / (ti / 2.0))
    return g


def step(form, g, x, u, samples):
    """One interval. x: psi, nco_f, nco_r, f, r, p, rate_word, new_f, new_r."""
    psi, nco_f, nco_r, f, r, p, rate_word, new_f, new_r = x
    pll = form.startswith("pll")
    states = int(form[-1])
    apply = UPDATE_DELAY - 1
    psi_apply = psi + apply * nco_f + nco_r * apply * (apply - 1) / 2.0
    rest = samples - apply
    psi_end = psi_apply + rest * new_f + new_r * rest * (rest - 1) / 2.0
    f_end = new_f + rest * new_r
    if pll:
        a = mean_over(samples, psi, nco_f, nco_r, new_f, new_r, 0, samples)
        theta = -a + u
        nu = 0.0
        y = a
    else:
        half = samples // 2
        e1 = -mean_over(samples, psi, nco_f, nco_r, new_f, new_r, 0, half)
        e2 = -mean_over(samples, psi, nco_f, nco_r, new_f, new_r, half, samples)
        nu = (e2 - e1) + u * (INTERVAL / 2.0) * SAMPLE_RATE
        theta = 0.0
        y = (psi_end - psi) / samples * SAMPLE_RATE
        psi_end = 0.0
        psi = 0.0
    nco_r = new_r
    nco_f = f_end
    f_minus = f + rate_word * samples
    if pll:
        delta = g["gf"] * theta if states >= 2 else 0.0
        r = r + (g["gr"] * theta if states >= 3 else 0.0)
    else:
        delta = g["hf"] * nu
        r = r + (g["hr"] * nu if states >= 2 else 0.0)
    f = f_minus + delta
    eps = theta + UPDATE_DELAY * (delta - p)
    p = g["gc"] * eps if pll else 0.0
    rate_word = r
    return [psi_end, nco_f, nco_r, f, r, p, rate_word, f + p, r], y


def bandwidth(form, bn, ti):
    samples = int(round(ti * SAMPLE_RATE))
    g = gains(form, bn, ti)
    n = 9
    zero, y_d = step(form, g, [0.0] * n, 1.0, samples)
    m = np.zeros((n, n))
    c = np.zeros(n)
    for i in range(n):
        e = [0.0] * n
        e[i] = 1.0
        col, yi = step(form, g, e, 0.0, samples)
        m[:, i] = col
        c[i] = yi
    b = np.array(zero)
    # Unexcited states sit at an eigenvalue of one, so they are left out
    keep = [i for i in range(n) if i not in UNUSED[form]]
    m = m[np.ix_(keep, keep)]
    b = b[keep]
    c = c[keep]
    if np.max(np.abs(np.linalg.eigvals(m))) >= 1.0:
        return None
    dc = y_d + c @ np.linalg.solve(np.eye(len(b)) - m, b)
    w = solve_discrete_lyapunov(m, np.outer(b, b))
    energy = y_d * y_d + c @ w @ c
    return float(energy / (dc * dc) / (2.0 * ti))


def correction(form, bnt):
    bn = bnt / INTERVAL
    scale = 1.0
    for _ in range(12):
        measured = bandwidth(form, bn * scale, INTERVAL)
        if measured is None:
            return None
        scale *= AIM * bn / measured
    measured = bandwidth(form, bn * scale, INTERVAL)
    if measured is None or abs(measured / (AIM * bn) - 1.0) > 1e-4:
        return None
    return scale


TS = 1.0 / 48.0e6

# Settling time in ms times the loop bandwidth in Hz: three time constants of the slowest pole.
# One state: pole at 4 BN. Two states: damping 0.707 at w0 = BN / 0.53. Three states (PIF
# 1.1 and 2.4): the slow pair of s^3 + 2.4 s^2 + 1.1 s + 1 has a real part of -0.14847 w0,
# with w0 = BN / 0.7845. The unit writes settle / 256 to its Hz word, which rounds it to 1 ms.
SETTLE_ONE = 3000.0 / 4.0
SETTLE_TWO = 3000.0 * 0.53 / 0.707
SETTLE_THREE = 3000.0 * 0.7845 / 0.14847

# Reset values of the coefficient rows, after Tables III and V of "Generalized GNSS Signal
# Carrier Tracking, Part II" (row 2 level + osc). Table V has no q_a = 0 or 100 rows and no
# high-quality 1000 row, and those rows repeat the row of the next lower q_a that it has.
COEF_ROWS = [
    # b1 PIF, mu1 PIF, b1 Kalman, mu1 Kalman, b2, e2, b3, e3
    (0.257, 0.559, 0.272, 0.567, 1.191, 0.288, 0.133, 0.314),
    (0.700, 0.583, 0.719, 0.588, 0.313, 0.258, 0.167, 0.264),
    (0.166, 0.527, 0.247, 0.555, 1.677, 0.278, 0.133, 0.314),
    (0.190, 0.487, 0.279, 0.526, 1.981, 0.179, 0.167, 0.264),
    (0.140, 0.501, 0.211, 0.537, 2.212, 0.251, 0.246, 0.279),
    (0.140, 0.473, 0.213, 0.514, 2.858, 0.181, 0.263, 0.264),
    (0.103, 0.467, 0.163, 0.511, 3.597, 0.213, 0.420, 0.264),
    (0.104, 0.459, 0.163, 0.502, 4.110, 0.183, 0.659, 0.265),
    (0.076, 0.448, 0.121, 0.492, 5.662, 0.193, 0.420, 0.264),
    (0.074, 0.438, 0.124, 0.493, 5.910, 0.184, 0.659, 0.265),
    (0.052, 0.416, 0.092, 0.482, 8.271, 0.191, 1.049, 0.264),
    (0.052, 0.415, 0.090, 0.473, 8.433, 0.187, 1.049, 0.264),
]


def real_register(value):
    """Register real {e[7:0], m[15:0]} with the largest mantissa that holds the value."""
    expo = math.floor(math.log2(value)) - 15
    mant = round(value / 2.0 ** expo)
    if mant > 65535:
        expo += 1
        mant = round(value / 2.0 ** expo)
    return ((expo & 0xFF) << 16) | mant


def slope_register(value):
    return round(value * 4096.0) & 0xFFFF
CONSTANTS = [
    ("Zero", 0.0), ("One", 1.0), ("Half", 0.5), ("Two", 2.0), ("OneHalf", 1.5), ("Four", 4.0),
    ("Eight", 8.0), ("Sixteen", 16.0), ("Quarter", 0.25), ("Milli", 1.0e-3),
    ("Log10Per160", math.log2(10.0) / 160.0), ("FloorMin", 2.0 ** -24), ("BntMin", 2.0 ** X_FIRST),
    ("BntMax", 2.0 ** (X_FIRST + (X_COUNT - 1) * X_STEP)), ("InvPll3", 1.0 / 0.7845),
    ("InvPll2", 1.0 / 0.53), ("Gc3", 2.4 * TS), ("Gf3", 1.1 * TS), ("TsSquared", TS * TS),
    ("Gc2", 1.414 * TS), ("Ts", TS), ("Gc1", 4.0 * TS), ("FourPiSquared", 4.0 * math.pi ** 2), ("InvFourPiSquared", 1.0 / (4.0 * math.pi ** 2)),
    ("Sixth", 1.0 / 6.0), ("Third", 1.0 / 3.0), ("Eighth", 0.125), ("Twentieth", 0.05),
    ("Settle1", SETTLE_ONE / 256.0), ("Settle2", SETTLE_TWO / 256.0), ("Settle3", SETTLE_THREE / 256.0),
    # Hold test and FLL test
    ("Fifteen", 15.0), ("RadSquared", (180.0 / math.pi) ** 2), ("OscK2", 144.0 ** 2),
    ("OscK3", 160.0 ** 2), ("TwoPiSquaredThird", 2.0 * math.pi ** 2 / 3.0),
    ("Stress2", 120.0 * 0.53 ** 3), ("Stress3", 120.0 * 0.7845 ** 3), ("BnStep", 0.917),
    ("BnStepInv", 1.0 / 0.917), ("EntrySpan", 0.020), ("FllStep", 0.8), ("Twelfth", 1.0 / 12.0),
    ("FllStress", 0.53 ** 2 / 3.0), ("Pll3", 0.7845), ("Pll2", 0.53),
]
CONST_SLOTS = 64
WAVELENGTHS = [("WaveInv2L1", 299792458.0 / 1575.42e6), ("WaveInv2L5", 299792458.0 / 1176.45e6)]
CARRIERS = [("L1", 1575.42e6), ("L5", 1176.45e6)]
FLOAT_EXP_W = 10


def float_word(value):
    """Datapath float {sign, expo, mant} with a normalized 24-bit mantissa."""
    if value == 0.0:
        return 0
    sign = 1 if value < 0 else 0
    mag = abs(value)
    expo = math.floor(math.log2(mag)) - 23
    mant = round(mag / 2.0 ** expo)
    if mant >= 2 ** 24:
        mant //= 2
        expo += 1
    return (sign << 34) | ((expo & (2 ** FLOAT_EXP_W - 1)) << 24) | mant


def sv_rom(name, width, values):
    lines = [f"  localparam logic [{len(values) - 1}:0][{width - 1}:0] {name} = {{"]
    body = [f"    {width}'d{v}" for v in reversed(values)]
    lines.append(",\n".join(body))
    lines.append("  };")
    return "\n".join(lines)


STEP_W = 20


def write_split(out, name, width, values):
    # Padded to a power of two with the last entry, so that no index reads past the end
    while (len(values) - 1) & (len(values) - 2):
        values = values + [values[-1]]
    steps = [values[i + 1] - values[i] for i in range(len(values) - 1)]
    assert all(-2 ** (STEP_W - 1) <= v < 2 ** (STEP_W - 1) for v in steps)
    out.write(sv_rom(name + "Base", width, values[:-1]) + "\n")
    out.write(sv_rom(name + "Step", STEP_W, [v & (2 ** STEP_W - 1) for v in steps]) + "\n\n")


def main():
    table = []
    for k in range(X_COUNT):
        x = X_FIRST + k * X_STEP
        row = [correction(form, 2.0 ** x) for form in FORMS]
        if any(v is None for v in row):
            print(f"no correction at log2(BN T) = {x}", file=sys.stderr)
            return 1
        table.append(row)

    with open("dv/gain/pif_table.csv", "w") as out:
        out.write("# Generated by dv/gain/make_gain_tables.py: PIF bandwidth correction over log2(BN T)\n")
        out.write("log2_bnt," + ",".join(FORMS) + "\n")
        for k, row in enumerate(table):
            words = [round(v * 2 ** CORR_FRAC) / 2 ** CORR_FRAC for v in row]
            out.write(f"{X_FIRST + k * X_STEP}," + ",".join(f"{w:.8f}" for w in words) + "\n")

    log_values = [round(math.log2(1.0 + i / MATH_ENTRIES) * 2 ** MATH_FRAC) for i in range(MATH_ENTRIES + 1)]
    exp_values = [round(2.0 ** (i / MATH_ENTRIES) * 2 ** (MATH_FRAC - 1)) for i in range(MATH_ENTRIES + 1)]
    rcp_values = [round(2 ** 24 / (1.0 + i / MATH_ENTRIES)) for i in range(MATH_ENTRIES + 1)]
    rsq_even = [round(2 ** 24 / math.sqrt(1.0 + i / MATH_ENTRIES)) for i in range(MATH_ENTRIES + 1)]
    rsq_odd = [round(2 ** 24 / math.sqrt(2.0 * (1.0 + i / MATH_ENTRIES))) for i in range(MATH_ENTRIES + 1)]
    with open("rtl/lgn_gain_table_pkg.sv", "w") as out:
        out.write("// Generated by dv/gain/make_gain_tables.py, do not edit\n")
        out.write("package lgn_gain_table_pkg;\n\n")
        out.write(f"  localparam int unsigned CorrEntries = {X_COUNT};\n")
        out.write(f"  localparam int unsigned CorrFrac = {CORR_FRAC};\n")
        out.write(f"  localparam int unsigned StepW = {STEP_W};\n\n")
        # Each table is split into its entries and the steps to the next entry
        out.write(f"  // PIF correction, entry k at log2(BN T) = {X_FIRST} + k/{int(1 / X_STEP)}, LSB 2^-15\n")
        for f, form in enumerate(FORMS):
            words = [round(row[f] * 2 ** CORR_FRAC) for row in table]
            name = "Corr" + form[:3].capitalize() + form[3]
            write_split(out, name, 16, words)
        out.write("  // log2(1 + i/64), LSB 2^-24\n")
        write_split(out, "Log2", 25, log_values)
        out.write("  // 2^(i/64), LSB 2^-23\n")
        write_split(out, "Exp2", 25, exp_values)
        out.write("  // 1/(1 + i/64), LSB 2^-24\n")
        write_split(out, "Rcp", 25, rcp_values)
        out.write("  // 1/sqrt(1 + i/64) and 1/sqrt(2 (1 + i/64)), LSB 2^-24\n")
        write_split(out, "RsqEven", 25, rsq_even)
        write_split(out, "RsqOdd", 25, rsq_odd)
        out.write("  // Constants of the micro-program, floats {sign, expo[9:0], mant[23:0]}\n")
        for i, (name, value) in enumerate(CONSTANTS):
            out.write(f"  localparam int unsigned Const{name} = {i};  // {value:.9g}\n")
        words = [float_word(v) for _, v in CONSTANTS]
        assert len(words) <= CONST_SLOTS
        words += [0] * (CONST_SLOTS - len(words))
        out.write("\n" + sv_rom("ConstTable", 35, words) + "\n\n")
        out.write("  // Reset values of the coefficient rows, words 0 to 7 of each row\n")
        coef = []
        for row in COEF_ROWS:
            coef += [real_register(v) if w % 2 == 0 else slope_register(v) for w, v in enumerate(row)]
        out.write(sv_rom("CoefReset", 24, coef) + "\n\n")
        out.write("  // 1/lambda^2 of the bands in 1/m^2\n")
        for name, wave in WAVELENGTHS:
            out.write(f"  localparam logic [34:0] {name} = 35'd{float_word(1.0 / wave ** 2)};  // {1.0 / wave ** 2:.9g}\n")
        out.write("  // 1/lambda in 1/m and the carrier squared in Hz^2 of the bands\n")
        for name, wave in WAVELENGTHS:
            band = name[-2:]
            out.write(f"  localparam logic [34:0] WaveInv{band} = 35'd{float_word(1.0 / wave)};  // {1.0 / wave:.9g}\n")
        for band, carrier in CARRIERS:
            out.write(f"  localparam logic [34:0] Carrier2{band} = 35'd{float_word(carrier ** 2)};  // {carrier ** 2:.9g}\n")
        out.write("\nendpackage\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
