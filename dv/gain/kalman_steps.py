#!/usr/bin/env python3
"""Steps of the Kalman solve over the range the gain unit meets.

For each PLL state count, prints the most doubling steps that the stop rule
of the specification takes over C/N0, interval, q_a and band, with the
reset floor of q_a and with the smallest one, and for comparison the
iterations that the plain recursion took from the steady state of a
neighbouring C/N0 (the warm start the unit no longer uses). Real arithmetic,
NumPy only, run from the repository root.
"""

import math

import numpy as np

WAVELENGTH = {"L1": 0.190293673, "L5": 0.254828049}
TOL = 2.0 ** -10
LIMIT = 48
CN0_CODES = range(0, 1024, 32)
INTERVALS_MS = (1, 2, 3, 5, 10, 20, 40, 80, 120, 200)
QA_LEVELS = (0.1, 1.0, 10.0, 100.0, 1.0e3, 1.0e4, 1.0e5)
QA_FLOORS = (0.01, 2.0 ** -24)


def model(n, ti, qa, cn0_code, band):
    c = 10.0 ** (cn0_code / 160.0)
    r = (1.0 + 1.0 / (2.0 * ti * c)) / (2.0 * ti * c) / (4.0 * math.pi ** 2)
    a3 = np.array([[1.0, ti, ti * ti / 2.0], [0.0, 1.0, ti], [0.0, 0.0, 1.0]])
    q3 = qa / WAVELENGTH[band] ** 2 * np.array(
        [[ti ** 5 / 20.0, ti ** 4 / 8.0, ti ** 3 / 6.0],
         [ti ** 4 / 8.0, ti ** 3 / 3.0, ti ** 2 / 2.0],
         [ti ** 3 / 6.0, ti ** 2 / 2.0, ti]])
    a = np.eye(3)
    q = np.zeros((3, 3))
    a[:n, :n] = a3[:n, :n]
    q[:n, :n] = q3[:n, :n]
    return a, q, r


def settled(k, k_prev):
    return all(abs(k[j] - k_prev[j]) <= TOL * abs(k[j]) for j in range(3))


def doubling(a, q, r, tol_stop=True, steps=200):
    ak = a.T.copy()
    g = np.zeros((3, 3))
    g[0, 0] = 1.0 / r
    h = q.copy()
    k_prev = np.zeros(3)
    for step in range(1, steps + 1):
        w = np.linalg.inv(np.eye(3) + g @ h)
        ak, g, h = ak @ w @ ak, g + ak @ w @ g @ ak.T, h + ak.T @ h @ w @ ak
        k = h[:, 0] / (h[0, 0] + r)
        if tol_stop and step >= 2 and settled(k, k_prev):
            return step, h
        k_prev = k
    return None, h


def plain(a, q, r, m, limit=500):
    p = m - np.outer(m[:, 0] / (m[0, 0] + r), m[0, :])
    k_prev = np.zeros(3)
    for iteration in range(1, limit + 1):
        m = a @ p @ a.T + q
        k = m[:, 0] / (m[0, 0] + r)
        p = m - np.outer(k, m[0, :])
        if iteration >= 2 and settled(k, k_prev):
            return iteration
        k_prev = k
    return limit


def most_steps(n, floor):
    worst = (0, None)
    for band in WAVELENGTH:
        for code in CN0_CODES:
            for ti_ms in INTERVALS_MS:
                for qa in (floor,) + QA_LEVELS:
                    steps, _ = doubling(*model(n, ti_ms * 1.0e-3, qa, code, band))
                    steps = steps or 999
                    if steps > worst[0]:
                        worst = (steps, (band, code / 16.0, ti_ms, qa))
    return worst


def main():
    for n in (3, 2, 1):
        for floor in QA_FLOORS:
            steps, where = most_steps(n, floor)
            print(f"{n} states, floor {floor:.3g}: doubling at most {steps} steps {where}")
    for n in (3, 2, 1):
        warm_worst = (0, None)
        warm_at_limit = 0
        warm_count = 0
        for band in WAVELENGTH:
            for code in CN0_CODES:
                for ti_ms in INTERVALS_MS:
                    for qa in (QA_FLOORS[0],) + QA_LEVELS:
                        if code < 16:
                            continue
                        a, q, r = model(n, ti_ms * 1.0e-3, qa, code, band)
                        # Warm start from the prior covariance one 1 dB-Hz step lower
                        a0, q0, r0 = model(n, ti_ms * 1.0e-3, qa, code - 16, band)
                        _, m0 = doubling(a0, q0, r0, tol_stop=False, steps=60)
                        iterations = plain(a, q, r, m0)
                        warm_count += 1
                        warm_at_limit += iterations >= LIMIT
                        if iterations > warm_worst[0]:
                            warm_worst = (iterations, (band, code / 16.0, ti_ms, qa))
        print(f"{n} states: plain recursion after 1 dB-Hz at most {warm_worst[0]} iterations "
              f"{warm_worst[1]}, {warm_at_limit} of {warm_count} at {LIMIT} or more")


if __name__ == "__main__":
    main()
