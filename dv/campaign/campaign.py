#!/usr/bin/env python3
"""Runs the Monte Carlo campaigns of the adaptive channel model and tabulates them.

Usage: campaign.py BINARY OUTDIR [CAMPAIGN ...] [--jobs N] [--seeds N] [--summary]
Every option of a campaign runs on the same seeds, so the options see the same noise.
An option is a list of model parameters, key=value separated by semicolons.
"""
import argparse
import csv
import math
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

COLUMNS = ["scenario", "option", "kind", "cn0", "err", "seed", "osc", "t", "offset",
           "t_bit", "t_sec", "t_claim", "t_adaptive", "t_raised", "t_lost", "mode",
           "fallbacks", "reentries", "claims", "intervals", "claim_intervals", "max_t",
           "t_drop", "t_back", "t_refuse", "cn0_refuse", "ferr", "tail_deg", "ferr_dip",
           "held", "max_phase", "hold_bn", "hold_valid", "t_end", "cn0_after", "sync",
           "step_mode", "t_fixed", "cn0_end", "t_step", "event_s"]

KINDS = {0: "GPS C/A", 1: "E1 pilot", 2: "L5 pilot"}


def clopper_pearson(k, n, alpha=0.05):
    """Exact two-sided 95% interval of a binomial rate k / n."""
    def cdf(k, p):
        if k < 0:
            return 0.0
        if p <= 0.0:
            return 1.0
        if p >= 1.0:
            return 1.0 if k >= n else 0.0
        return min(1.0, sum(math.exp(math.lgamma(n + 1) - math.lgamma(i + 1) - math.lgamma(n - i + 1)
                                     + i * math.log(p) + (n - i) * math.log1p(-p))
                            for i in range(k + 1)))

    def rising(g, target):
        low, high = 0.0, 1.0
        for _ in range(60):
            mid = (low + high) / 2
            if g(mid) < target:
                low = mid
            else:
                high = mid
        return (low + high) / 2

    lower = 0.0 if k == 0 else rising(lambda p: 1.0 - cdf(k - 1, p), alpha / 2)
    upper = 1.0 if k == n else rising(lambda p: 1.0 - cdf(k, p), 1.0 - alpha / 2)
    return lower, upper


# Campaigns: name -> (runs, options[, least seeds]). A run is a dict of plusargs, and every
# option runs every run. Rates claimed at 1% or below take at least 300 seeds.
# The model parameters that differ from the specification's reset values
SPEC_OPTION = "margin=2.5;half_min=0.002"

# The forced assist's FLL test on the set's own halves, as before the false-lock campaigns
OWN_HALVES = ";force_half=0"

# The flag rules were weighed against the assist widened whenever false lock is set
# (force_half=1), before the strong flag
FL_RULES = ("", OWN_HALVES, ";force_half=1", ";force_half=2", ";force_half=3",
            OWN_HALVES + ";force_floor=0.5", ";fl_meter=1", ";fl_meter=4", ";fl_meter=2",
            ";fl_meter=3", ";force_half=1;fl_thr=8192;fl_hysteresis=2", ";force_half=1;fl_shift=6")

START_OPTS = ["", "fll_fraction=0.3", "pullin_before_valid=1"]


def falselock_runs(kind, cn0):
    """A step of exactly 1/(2T) in Adaptive at 4 s, with the carrier phase a quarter cycle back so
    that the loop sees no phase step, and every coefficient row asking for that T. Sync is given
    at the start."""
    return [dict(SCENARIO="flstep", KIND=kind, CN0=cn0, ERR=1, SECONDS=9, EVENT=4, SYNC=1,
                 QUARTER=1, ROWS_T=t) for t in (1, 4, 20)]


def campaigns(seeds):
    c = {}
    # Bounds of adaptive operation on the reset values of the specification, the model's
    # defaults with the hold margin and the shortest fallback half that the registers reset to
    runs = []
    for kind, levels in ((0, (25, 27, 30)), (1, (25, 27)), (2, (25, 27))):
        for cn0 in levels:
            for err in (1, 10, 25):
                runs.append(dict(SCENARIO="start", KIND=kind, CN0=cn0, ERR=err, SECONDS=12))
    for after in (40, 30):
        runs.append(dict(SCENARIO="reentry", KIND=0, CN0=40, ERR=1, SECONDS=15, EVENT=6,
                         VALUE=0.25, FSTEP=40, AFTER=after))
    # The ramp from the start finds its own sync, as an adaptive channel of the RTL must
    runs.append(dict(SCENARIO="ramp", KIND=0, CN0=40, ERR=1, SECONDS=12, EVENT=0.001, VALUE=515,
                     FINDSYNC=1))
    runs.append(dict(SCENARIO="ramp", KIND=0, CN0=40, ERR=1, SECONDS=12, EVENT=6, VALUE=515))
    runs += falselock_runs(0, 38)
    runs.append(dict(SCENARIO="dip", KIND=0, CN0=40, ERR=1, SECONDS=12, EVENT=6, DIP=100,
                     DIPCN0=-30, AFTER=40))
    c["bounds"] = (runs, [SPEC_OPTION])

    runs = []
    for cn0 in (25, 27, 30):
        for err in (1, 10, 25):
            runs.append(dict(SCENARIO="start", KIND=0, CN0=cn0, ERR=err, SECONDS=12))
    for kind in (1, 2):
        for cn0 in (25, 27):
            runs.append(dict(SCENARIO="start", KIND=kind, CN0=cn0, ERR=1, SECONDS=12))
    c["start"] = (runs, ["", "floor2=0;floor3=0", "floor2=5;floor3=5",
                         "floor2=5;floor3=5;adaptive_floor=0", "margin=5", "margin=2.5",
                         "fll_fraction=1;fll_sigma=50"])

    runs = []
    for cn0 in (25, 27, 30, 33, 36):
        for t in (1, 2, 4, 5, 10, 20):
            runs.append(dict(SCENARIO="hold", KIND=0, CN0=cn0, T=t, SECONDS=5, ERR=0))
    c["hold"] = (runs, ["order=2", "order=3", "order=2;kalman=1;entry_qa=3621",
                        "order=3;kalman=1;entry_qa=3621", "order=2;margin=5",
                        "order=2;margin=2.5"])

    runs = []
    for after in (40, 30):
        runs.append(dict(SCENARIO="reentry", KIND=0, CN0=40, ERR=1, SECONDS=15, EVENT=6,
                         VALUE=0.25, FSTEP=40, AFTER=after))
    runs.append(dict(SCENARIO="dip", KIND=0, CN0=40, ERR=1, SECONDS=15, EVENT=6, DIP=0.7,
                     DIPCN0=15, AFTER=30))
    c["reentry"] = (runs, ["", "coast=0", "floor2=5;floor3=5", "half=0.002",
                           "half=0.002;floor2=5;floor3=5", "half_min=0.002"])

    runs = []
    for t in (1, 4, 20):
        for cn0 in (20, 30, 45):
            for frac in (0.0, 0.125, 0.25, 0.5, 0.75):
                runs.append(dict(SCENARIO="claim", KIND=0, CN0=cn0, T=t, ERR=0,
                                 SECONDS=max(2, 0.2 * t), OFFSET=frac / (t * 1e-3)))
    c["claim"] = (runs, ["ksigma=0", "ksigma=3"], 300)

    c["falselock"] = (falselock_runs(0, 38), [SPEC_OPTION, SPEC_OPTION + ";force_assist=0"])

    runs = [dict(SCENARIO="ramp", KIND=0, CN0=40, ERR=1, SECONDS=15, EVENT=6, VALUE=515),
            dict(SCENARIO="ramp", KIND=2, CN0=40, ERR=1, SECONDS=15, EVENT=6, VALUE=515)]
    c["ramp"] = (runs, ["", "half=0.002", "half=0.001", "half_min=0.002"])

    runs = [dict(SCENARIO="weakhold", KIND=k, CN0=40, ERR=1, SECONDS=15, EVENT=3, FALL=3,
                 AFTER=20, OSC=osc) for k in (1, 2) for osc in (1, 2)]
    c["weakhold"] = (runs, [""])

    runs = [dict(SCENARIO="jerk", KIND=0, CN0=c0, ERR=1, SECONDS=12, EVENT=6, VALUE=0.25,
                 FSTEP=40, AFTER=c0, JERK=515.0) for c0 in (30, 40)]
    c["jerk"] = (runs, ["", "fll_sigma=50", "half=0.002", "half=0.002;floor2=5;floor3=5",
                        "half_min=0.002", "fll_fraction=1;fll_sigma=50"])

    # Strong starts against the cap of the FLL test, and the weak starts, re-entry and ramp
    # again on the same options
    cap_options = ["", "fll_sigma=15", "fll_sigma=50", "pullin_before_valid=1",
                   "fll_sigma=15;force_sigma=5"]
    runs = [dict(SCENARIO="start", KIND=0, CN0=cn0, ERR=err, SECONDS=6)
            for cn0 in (35, 40, 45) for err in (5, 25, 100)]
    runs += [dict(SCENARIO="start", KIND=kind, CN0=40, ERR=25, SECONDS=6) for kind in (1, 2)]
    c["strong"] = (runs, cap_options)
    c["capweak"] = (c["start"][0], cap_options)
    c["capreentry"] = (c["reentry"][0], cap_options)
    c["capramp"] = (c["ramp"][0], cap_options)
    c["capjerk"] = (c["jerk"][0] + c["weakhold"][0], ["", "fll_sigma=15", "fll_sigma=15;force_sigma=5"])

    # Proposed fallback half searches: the rule's bandwidth where it is below Bneed, and with 2 a
    # short half only where it meets the FLL test of the longest half
    half_options = ["", "need_rule=1", "need_rule=2"]
    c["halframp"] = (c["ramp"][0], half_options)
    c["halfstart"] = ([dict(SCENARIO="ramp", KIND=kind, CN0=40, ERR=1, SECONDS=12, EVENT=0.001,
                            VALUE=515) for kind in (0, 2)], half_options)
    c["halfweak"] = (c["start"][0] + c["reentry"][0], half_options)
    c["halfstrong"] = (c["strong"][0] + c["falselock"][0], ["", "need_rule=2"])
    c["halfjerk"] = (c["jerk"][0] + c["weakhold"][0], half_options + ["order=3"])

    # False lock on every component: data with bit sync, the L5 and E1 pilots with secondary
    # sync (E1 at one and five epochs of 4 ms), and data without bit transitions and so without
    # bit sync (one epoch only), there also at the 59 dB-Hz of 28 to 30 dB per epoch. Beside the
    # reset and the rule before it, the options weigh meter rules (fl_meter), other
    # forced-assist tests, a flag with hysteresis or a longer filter, and the proposed fallback
    # half search.
    runs = falselock_runs(0, 38) + falselock_runs(2, 38)
    runs += [dict(SCENARIO="flstep", KIND=1, CN0=38, ERR=1, SECONDS=9, EVENT=4, SYNC=1,
                  QUARTER=1, ROWS_T=t) for t in (1, 5)]
    for cn0 in (38, 59):
        runs.append(dict(SCENARIO="flstep", KIND=0, CN0=cn0, ERR=1, SECONDS=9, EVENT=4,
                         NOBITS=1, QUARTER=1, ROWS_T=1))
    c["flstep"] = (runs, [SPEC_OPTION + o for o in FL_RULES + (";need_rule=2",)])

    # Claims off the carrier under the meter and flag rules weighed. The forced assist does not
    # act on the open loop, so its options are left out.
    c["flclaim"] = (c["claim"][0], ["ksigma=3" + o for o in
                                    ("", ";fl_meter=1", ";fl_meter=4", ";fl_meter=2", ";fl_meter=3",
                                     ";fl_thr=8192;fl_hysteresis=2", ";fl_shift=6")], 300)

    # The bounds before and after the false-lock rules, on the same seeds
    c["flbounds"] = (c["bounds"][0], [SPEC_OPTION, SPEC_OPTION + OWN_HALVES])

    # The filed data case with the flag slowed to about 80 epochs after the step, by which
    # time the meter has fallen far
    c["fllate"] = ([dict(SCENARIO="flstep", KIND=0, CN0=59, ERR=1, SECONDS=9, EVENT=4, NOBITS=1,
                         QUARTER=1, ROWS_T=1)],
                   [SPEC_OPTION + ";fl_shift=8", SPEC_OPTION + ";fl_shift=8" + OWN_HALVES])

    # The same case with the step at other times. The meter's sums drop a block of 256 epochs
    # at every block edge, and the step at 4 s comes 96 epochs before one.
    c["flphase"] = ([dict(SCENARIO="flstep", KIND=0, CN0=59, ERR=1, SECONDS=event + 5, EVENT=event,
                          NOBITS=1, QUARTER=1, ROWS_T=1) for event in (1.06, 1.2, 2.0, 4.0, 4.1)],
                    [SPEC_OPTION + ";fl_shift=8"])

    # The other campaigns' runs before and after, where a transient may raise the flag
    c["flwide"] = (c["strong"][0] + c["reentry"][0] + c["ramp"][0] + c["weakhold"][0]
                   + c["jerk"][0], ["", "force_half=0", "force_half=1"])

    # The false-lock step against the forced assist, on every component, at the reset filter
    # shift and at a shift of 8, with the step at several times. Each campaign weighs the rule
    # before the step, the step with the forced assist kept, and the reset (step alone).
    fix_rules = [";fl_step=0;force_assist=1", ";fl_step=1;force_assist=1", ""]
    fix_options = [SPEC_OPTION + o for o in fix_rules]
    runs = c["flstep"][0] + [r for r in c["flphase"][0] if r not in c["flstep"][0]]
    for cn0 in (30, 33):
        runs.append(dict(SCENARIO="flstep", KIND=0, CN0=cn0, ERR=1, SECONDS=9, EVENT=4, SYNC=1,
                         QUARTER=1, ROWS_T=1))
    c["flfix"] = (runs, fix_options)
    c["flfixlate"] = (runs, [o + ";fl_shift=8" for o in fix_options])

    # The other campaigns' runs, where noise or a transient may raise the strong flag, and the
    # claims off the carrier
    c["flfixwide"] = (c["strong"][0] + c["reentry"][0] + c["ramp"][0] + c["weakhold"][0]
                      + c["jerk"][0] + c["start"][0], [o.lstrip(";") for o in fix_rules])
    c["flfixclaim"] = (c["claim"][0], ["ksigma=3" + o for o in fix_rules], 300)

    # Claim rules against the bound of 1% off the carrier: a wider margin, a longer settle
    # count, a longer filter and a higher claim threshold
    claim_rules = ["ksigma=3", "ksigma=4", "ksigma=5", "ksigma=3;fl_block=1", "ksigma=3;fl_block=2",
                   "ksigma=4;fl_block=1", "ksigma=4;fl_block=2", "ksigma=3;pld_settle=32;fl_block=2"]
    c["claimfix"] = (c["claim"][0], claim_rules, 300)
    c["claimfix2"] = (c["claim"][0], ["ksigma=3", "ksigma=3;fl_block=1", "ksigma=3;fl_block=1;fl_drops=2",
                                      "ksigma=3;fl_drops=2"], 300)
    c["claimstart"] = (c["start"][0] + c["reentry"][0] + c["falselock"][0],
                       ["", "ksigma=4", "ksigma=5", "fl_block=1", "ksigma=4;fl_block=1", "ksigma=4;fl_block=2"])

    # Fallback and pull-in half rules against the ramp from 6 s, on every case that a rule of
    # the FLL halves can move: the ramps, re-entry and the dip, weak and strong starts and the
    # false lock
    ramp_rules = ["", "need_rule=2", "pullin_search=1", "need_rule=2;pullin_search=1",
                  "need_rule=1;pullin_search=1"]
    ramp_rules2 = ["", "pullin_search=1", "need_rule=2;pullin_search=2", "need_rule=3;pullin_search=2",
                   "need_rule=3;pullin_search=1"]
    c["rampfix"] = (c["ramp"][0] + c["halfstart"][0] + c["reentry"][0] + c["start"][0]
                    + c["strong"][0] + c["falselock"][0], ramp_rules)
    c["rampfix2"] = (c["rampfix"][0] + c["jerk"][0] + c["weakhold"][0], ramp_rules2)

    # The claim and half rules against the rules before them, on the same seeds
    before = "fl_block=0;fl_drops=0;fl_start=0;need_rule=0;pullin_search=0"
    c["rulewide"] = (c["rampfix"][0] + c["jerk"][0] + c["weakhold"][0]
                     + [r for r in c["bounds"][0] if r["SCENARIO"] == "dip"], ["", before])
    c["ruleclaim"] = (c["claim"][0], ["ksigma=3", "ksigma=3;" + before], 300)

    # The ramp from the start of the bounds on the rules before and after
    c["rampfind"] = ([r for r in c["bounds"][0] if r.get("FINDSYNC")], ["", before])
    c["claimdrop"] = (c["claim"][0], ["ksigma=3", "ksigma=3;fl_drops=1"], 300)
    c["dropwide"] = (c["start"][0] + c["reentry"][0] + c["falselock"][0] + c["ramp"][0]
                     + c["strong"][0], ["", "fl_drops=1"])
    c["claimstart2"] = (c["claim"][0], ["ksigma=3", "ksigma=3;fl_start=1"], 300)
    c["startwide"] = (c["start"][0] + c["reentry"][0] + c["falselock"][0] + c["ramp"][0]
                      + c["strong"][0], ["", "fl_start=1"])
    c["claimsettle"] = (c["claim"][0], ["ksigma=3", "ksigma=3;fl_block=3", "ksigma=3;fl_block=3;fl_drops=1"], 300)
    c["settlewide"] = (c["start"][0] + c["reentry"][0] + c["falselock"][0] + c["ramp"][0]
                       + c["strong"][0], ["", "fl_block=3", "fl_block=3;fl_drops=1"])

    # Short screen of the model defaults: weak C/A and pilot starts, re-entry and the dip
    runs = [dict(SCENARIO="start", KIND=0, CN0=cn0, ERR=1, SECONDS=12) for cn0 in (25, 30)]
    runs += [dict(SCENARIO="start", KIND=kind, CN0=27, ERR=1, SECONDS=12) for kind in (1, 2)]
    runs += c["reentry"][0]
    c["screen"] = (runs, ["", "pullin_half=0"])
    return c


def run_one(binary, outdir, name, index, run, option, seeds, seed0):
    out = os.path.join(outdir, f"{name}_{index}_{abs(hash(option)) % 10**8}.csv")
    if os.path.exists(out):
        os.remove(out)
    args = [binary, f"+OUT={out}", f"+OPTION={option}", f"+SEEDS={seeds}", f"+SEED0={seed0}"]
    flags = ("SYNC", "NOBITS", "QUARTER", "FINDSYNC")
    args += [f"+{k}={v}" for k, v in run.items() if k not in flags]
    args += [f"+{k}" for k in flags if run.get(k)]
    result = subprocess.run(args, capture_output=True, text=True)
    if "TEST PASSED" not in result.stdout:
        raise RuntimeError(f"{' '.join(args)} failed:\n{result.stdout}\n{result.stderr}")
    with open(out) as f:
        rows = list(csv.reader(f))
    os.remove(out)
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("binary")
    parser.add_argument("outdir")
    parser.add_argument("names", nargs="*")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seeds", type=int, default=20)
    parser.add_argument("--seed0", type=int, default=1)
    parser.add_argument("--only", action="append",
                        help="run only this option, and add its rows to the campaign's file")
    args = parser.parse_args()
    os.makedirs(args.outdir, exist_ok=True)
    plan = campaigns(args.seeds)
    names = args.names or list(plan)
    for name in names:
        runs, options = plan[name][:2]
        seeds = max(args.seeds, plan[name][2]) if len(plan[name]) > 2 else args.seeds
        if args.only:
            options = [o for o in options if o in args.only]
        work = [(i, run, opt) for i, run in enumerate(runs) for opt in options]
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(lambda w: run_one(args.binary, args.outdir, name, w[0], w[1],
                                                      w[2], seeds, args.seed0), work))
        path = os.path.join(args.outdir, f"{name}.csv")
        append = bool(args.only) and os.path.exists(path)
        with open(path, "a" if append else "w", newline="") as f:
            writer = csv.writer(f)
            if not append:
                writer.writerow(COLUMNS)
            for rows in results:
                writer.writerows(rows)
        print(f"{name}: {sum(len(r) for r in results)} trials in {path}")


if __name__ == "__main__":
    sys.exit(main())
