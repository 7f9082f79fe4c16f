#!/usr/bin/env python3
"""Tables of the campaign results with 95% Clopper-Pearson intervals.

Usage: summarize.py RESULTDIR [CAMPAIGN ...]
Reads RESULTDIR/CAMPAIGN.csv as written by campaign.py and prints one reStructuredText
list-table per campaign.
"""
import csv
import math
import os
import statistics
import sys
from collections import OrderedDict

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from campaign import KINDS, clopper_pearson  # noqa: E402


def rate(k, n):
    low, high = clopper_pearson(k, n)
    return f"{k}/{n} [{100.0 * low:.0f}, {100.0 * high:.0f}]"


def median(values):
    return f"{statistics.median(values):.2f}" if values else "-"


def quantile(values, q):
    if not values:
        return "-"
    values = sorted(values)
    return f"{values[min(len(values) - 1, int(q * len(values)))]:.2f}"


def table(title, header, rows):
    print(f".. list-table:: {title}")
    print("   :header-rows: 1")
    print()
    for row in [header] + rows:
        print(f"   * - {row[0]}")
        for cell in row[1:]:
            print(f"     - {cell}")
    print()


def groups(rows, keys):
    out = OrderedDict()
    for r in rows:
        out.setdefault(tuple(r[k] for k in keys), []).append(r)
    return out


def option(text):
    return text.replace(";", ", ") if text else "model defaults"


def f(r, key):
    return float(r[key])


def bound_of(values, trials, limit):
    """95th percentile over every trial (a miss counts as never), or over the trials that got
    there when fewer than 95% did, times 1.25, rounded up to 0.5 s and at most the trial length."""
    if not values:
        return "-", "-"
    ordered = sorted(values)
    if len(values) >= 0.95 * trials:
        p95 = ordered[min(len(ordered) - 1, int(0.95 * trials))] if len(values) > int(0.95 * trials) else ordered[-1]
    else:
        p95 = ordered[min(len(ordered) - 1, int(0.95 * len(ordered)))]
    return f"{p95:.2f}", f"{min(limit, math.ceil(2.5 * p95) / 2.0):.1f}"


def runs_of(rows):
    """Rows of one campaign split into its runs, each a block of consecutive seeds."""
    blocks = []
    for r in rows:
        if not blocks or int(r["seed"]) <= int(blocks[-1][-1]["seed"]):
            blocks.append([])
        blocks[-1].append(r)
    return blocks


def bounds(rows, suffix=""):
    starts = []
    events = []
    for g in runs_of(rows):
        r0 = g[0]
        n = len(g)
        scenario = r0["scenario"]
        if scenario == "start":
            sync = "t_sec" if r0["kind"] != "0" else "t_bit"
            row = [KINDS[int(r0["kind"])], f"{float(r0['cn0']):.0f}", f"{float(r0['err']):.0f}",
                   rate(sum(1 for r in g if f(r, "t_raised") >= 0), n)]
            for key in (sync, "t_claim", "t_adaptive", "t_raised"):
                p95, bound = bound_of([f(r, key) for r in g if f(r, key) >= 0], n, 12.0)
                row.append(f"{bound} ({p95})")
            starts.append(row)
            continue
        if scenario == "reentry":
            case = f"Phase and 40 Hz step at 40 dB-Hz, then {float(r0['cn0_after']):.0f} dB-Hz"
            back = [f(r, "t_back") - f(r, "t_drop") for r in g if f(r, "t_back") >= 0 and f(r, "t_drop") >= 0]
            p95, bound = bound_of(back, n, 9.0)
            events.append([case, "Back in Adaptive after the fallback", rate(len(back), n), f"{bound} ({p95})"])
            events.append([case, "One fallback in the whole run",
                           rate(sum(1 for r in g if int(r["fallbacks"]) == 1), n), "-"])
        elif scenario == "ramp":
            start = f(r0, "t_drop") < 5.0
            case = "515 Hz/s from the start" if start else "515 Hz/s from 6 s"
            reached = [f(r, "t_adaptive") for r in g if f(r, "t_adaptive") >= 0]
            if start:
                p95, bound = bound_of(reached, n, 12.0)
                events.append([case, "Adaptive", rate(len(reached), n), f"{bound} ({p95})"])
            events.append([case, "Adaptive at 12 s", rate(sum(1 for r in g if r["mode"] == "AdAdaptive"), n), "-"])
            events.append([case, "Lost", rate(sum(1 for r in g if r["mode"] == "AdLost"), n), "-"])
        elif scenario == "flstep":
            corrected = sum(1 for r in g if r["mode"] == "AdAdaptive" and abs(f(r, "ferr")) < 250.0 / int(r0["t"]))
            events.append([f"180-degree false lock at T = {r0['t']} ms, {float(r0['cn0']):.0f} dB-Hz",
                           "Adaptive, within 1/(4T) of the carrier at 5 s", rate(corrected, n), "5.0"])
        elif scenario == "dip":
            lost = [f(r, "t_lost") - 6.0 for r in g if f(r, "t_lost") >= 6.0]
            p95, bound = bound_of(lost, n, 6.0)
            events.append(["Signal lost at 6 s from 40 dB-Hz", "Lost", rate(len(lost), n), f"{bound} ({p95})"])
    table("Weak starts on the reset values, model trials, bound (95th percentile) in s" + suffix,
          ["Signal", "C/N0 (dB-Hz)", "Start error (Hz)", "Adaptive at raised T", "Sync", "Phase lock", "Adaptive",
           "Raised T"], starts)
    table("Events on the reset values, model trials, bound (95th percentile) in s from the event" + suffix,
          ["Case", "Event", "Trials", "Bound"], events)


DETAIL = ("", "margin=2.5")


def start_compact(rows):
    body = []
    for key, g in groups([r for r in rows if r["option"] in DETAIL], ["kind", "cn0", "err", "option"]).items():
        n = len(g)
        claimed = sum(1 for r in g if f(r, "t_claim") >= 0)
        adaptive = [f(r, "t_adaptive") for r in g if f(r, "t_adaptive") >= 0]
        raised = sum(1 for r in g if f(r, "t_raised") >= 0)
        end = sum(1 for r in g if r["mode"] == "AdAdaptive")
        lost = sum(1 for r in g if r["mode"] == "AdLost")
        body.append([KINDS[int(key[0])], f"{float(key[1]):.0f}", f"{float(key[2]):.0f}",
                     option(key[3]), short(claimed, n), short(len(adaptive), n), short(raised, n),
                     short(end, n), short(lost, n), f"{median(adaptive)} / {quantile(adaptive, 0.9)}"])
    body.sort(key=lambda r: (list(KINDS.values()).index(r[0]), float(r[1]), float(r[2])))
    table("Weak starts, % of 100 channels [95% interval]",
          ["Signal", "C/N0", "Start error (Hz)", "Option", "Claimed lock", "Reached Adaptive",
           "Adaptive at T above one epoch", "Adaptive at 12 s", "Lost",
           "Time to Adaptive (s), median / 90%"], body)
    options = list(OrderedDict.fromkeys(r["option"] for r in rows))
    body = []
    for key, g in groups(rows, ["kind", "cn0", "err"]).items():
        cells = []
        for o in options:
            h = [r for r in g if r["option"] == o]
            lost = sum(1 for r in h if r["mode"] == "AdLost")
            cells.append(f"{short(sum(1 for r in h if r['mode'] == 'AdAdaptive'), len(h))}, {lost} lost")
        body.append([KINDS[int(key[0])], f"{float(key[1]):.0f}", f"{float(key[2]):.0f}"] + cells)
    body.sort(key=lambda r: (list(KINDS.values()).index(r[0]), float(r[1]), float(r[2])))
    table("Weak starts in Adaptive at 12 s by option, % of 100 channels [95% interval], and "
          "channels lost",
          ["Signal", "C/N0", "Start error (Hz)"] + [option(o) for o in options], body)


def start(rows):
    body = []
    for key, g in groups(rows, ["kind", "cn0", "err", "option"]).items():
        n = len(g)
        sync = sum(1 for r in g if f(r, "t_bit") >= 0 or f(r, "t_sec") >= 0)
        adaptive = [f(r, "t_adaptive") for r in g if f(r, "t_adaptive") >= 0]
        raised = sum(1 for r in g if f(r, "t_raised") >= 0)
        end = sum(1 for r in g if r["mode"] == "AdAdaptive")
        lost = sum(1 for r in g if r["mode"] == "AdLost")
        if sync != n:
            raise SystemExit(f"start {key}: {n - sync} channels without sync, add a column")
        body.append([KINDS[int(key[0])], f"{float(key[1]):.0f}", f"{float(key[2]):.0f}",
                     option(key[3]), rate(len(adaptive), n), rate(raised, n),
                     rate(end, n), rate(lost, n),
                     f"{median(adaptive)} / {quantile(adaptive, 0.9)}"])
    body.sort(key=lambda r: (list(KINDS.values()).index(r[0]), float(r[1]), float(r[2])))
    table("Weak starts, channels of 100 [95% interval]",
          ["Signal", "C/N0", "Start error (Hz)", "Option", "Reached Adaptive",
           "Adaptive at T above one epoch", "Adaptive at 12 s", "Lost",
           "Time to Adaptive (s), median / 90%"], body)


def hold(rows):
    body = []
    for key, g in groups(rows, ["option", "cn0", "t"]).items():
        n = len(g)
        held = sum(int(r["held"]) for r in g)
        cn0t = 10 ** (float(key[1]) / 10) * int(key[2]) * 1e-3
        body.append([option(key[0]), f"{float(key[1]):.0f}", key[2], f"{cn0t:.2f}",
                     f"{statistics.median(f(r, 'hold_bn') for r in g):.1f}",
                     "yes" if g[0]["hold_valid"] == "1" else "no", rate(held, n)])
    table("Entry loops held for 5 s from the exact frequency and phase (GPS C/A, low-quality "
          "oscillator)",
          ["Loop", "C/N0", "T (ms)", "C/N0 T", "BN (Hz)", "Rule of thumb passes", "Held"], body)


def short(k, n):
    low, high = clopper_pearson(k, n)
    return f"{100.0 * k / n:.0f} [{100.0 * low:.0f}, {100.0 * high:.0f}]"


def hold_matrix(rows):
    ts = sorted({int(r["t"]) for r in rows})
    body = []
    for key, g in groups(rows, ["option", "cn0"]).items():
        cells = []
        for t in ts:
            h = [r for r in g if int(r["t"]) == t]
            bn = statistics.median(f(r, "hold_bn") for r in h)
            cells.append(f"{short(sum(int(r['held']) for r in h), len(h))} at {bn:.0f} Hz")
        body.append([option(key[0]), f"{float(key[1]):.0f}"] + cells)
    table("Held for 5 s, % of 100 seeds [95% interval], at the loop's BN",
          ["Loop", "C/N0"] + [f"T = {t} ms" for t in ts], body)


def claim_compact(rows):
    body = []
    for key, g in groups(rows, ["option", "t", "cn0"]).items():
        on = [r for r in g if float(r["offset"]) == 0.0]
        off = groups([r for r in g if float(r["offset"]) > 0.0], ["offset"])
        worst = max(off.values(), key=lambda h: sum(1 for r in h if int(r["claims"]) > 0))
        frac = float(worst[0]["offset"]) * int(key[1]) * 1e-3
        n_off = sum(len(h) for h in off.values())
        intervals = sum(int(r["intervals"]) for h in off.values() for r in h)
        claimed = sum(int(r["claim_intervals"]) for h in off.values() for r in h)
        body.append([option(key[0]), key[1], f"{float(key[2]):.0f}",
                     short(sum(1 for r in on if int(r["claims"]) > 0), len(on)),
                     f"{short(sum(1 for r in worst if int(r['claims']) > 0), len(worst))} at {frac:.3f}/T",
                     f"{100.0 * claimed / max(1, intervals):.2f}% of {intervals}"])
    table("Claims of an open loop, % of 300 trials [95% interval]",
          ["Claim margin", "T (ms)", "C/N0", "On the carrier", "Worst offset off the carrier",
           "Intervals claimed off the carrier"], body)


def claim(rows):
    body = []
    for key, g in groups(rows, ["option", "t", "cn0", "offset"]).items():
        n = len(g)
        any_claim = sum(1 for r in g if int(r["claims"]) > 0)
        intervals = sum(int(r["intervals"]) for r in g)
        claimed = sum(int(r["claim_intervals"]) for r in g)
        frac = float(key[3]) * int(key[1]) * 1e-3
        body.append([option(key[0]), key[1], f"{float(key[2]):.0f}", f"{frac:.3f}",
                     rate(any_claim, n), f"{100.0 * claimed / max(1, intervals):.2f}%"])
    table("Phase-lock claims of an open loop held off the carrier, trials of 300",
          ["Option", "T (ms)", "C/N0", "Offset (1/T)", "Trials with a claim",
           "Intervals claimed"], body)


def falselock(rows):
    body = []
    for key, g in groups(rows, ["t", "option"]).items():
        n = len(g)
        on_signal = [r for r in g if r["mode"] == "AdAdaptive" and abs(f(r, "ferr")) < 250.0 / int(key[0])]
        corrected = len(on_signal)
        direct = sum(1 for r in on_signal if f(r, "t_drop") < 0)
        times = [f(r, "t_fixed") for r in g if f(r, "t_fixed") >= 0]
        body.append([key[0], option(key[1]), rate(corrected, n), rate(direct, n), median(times)])
    table("180-degree false lock at 38 dB-Hz [95% interval]",
          ["T (ms)", "Option", "In Adaptive on the signal at 5 s", "Without a fallback",
           "Time to correction (s), median"], body)


def flstep(rows):
    body = []
    components = {("0", "1"): "GPS C/A, bit sync", ("2", "1"): "L5 pilot, secondary sync",
                  ("1", "1"): "E1 pilot, secondary sync", ("0", "0"): "GPS C/A data, no bit sync"}
    for key, g in groups(rows, ["kind", "sync", "cn0", "t", "event_s", "option"]).items():
        n = len(g)
        t = int(key[3])
        epoch_ms = 4 if key[0] == "1" else 1
        stepped = [r for r in g if r["step_mode"] == "AdAdaptive" and int(r["t_step"]) * epoch_ms == t]
        corrected = sum(1 for r in stepped if 0.0 <= f(r, "t_fixed") <= 5.0)
        at_end = sum(1 for r in stepped if r["mode"] == "AdAdaptive" and abs(f(r, "ferr")) < 250.0 / t)
        lost = sum(1 for r in stepped if r["mode"] == "AdLost")
        times = [f(r, "t_fixed") for r in stepped if f(r, "t_fixed") >= 0]
        body.append([components[(key[0], key[1])], f"{float(key[2]):.0f}", key[3],
                     f"{float(key[4]):.2f}", option(key[5]), f"{len(stepped)}/{n}",
                     rate(corrected, len(stepped)), rate(at_end, len(stepped)), str(lost),
                     median(times)])
    table("Step of exactly 1/(2T) in Adaptive, phase a quarter cycle back [95% interval]",
          ["Component", "C/N0", "T (ms)", "Step (s)", "Option", "In Adaptive at T at the step",
           "Corrected within 5.0 s", "In Adaptive on the signal at 5 s", "Lost",
           "Time to correction (s), median"], body)


def flphase(rows):
    body = []
    for key, g in groups(rows, ["event_s", "option"]).items():
        stepped = [r for r in g if r["step_mode"] == "AdAdaptive"]
        corrected = sum(1 for r in stepped if 0.0 <= f(r, "t_fixed") <= 5.0)
        lost = sum(1 for r in stepped if r["mode"] == "AdLost")
        drops = [f(r, "t_drop") - f(r, "event_s") for r in stepped if f(r, "t_drop") >= 0]
        body.append([f"{float(key[0]):.2f}", f"{round(float(key[0]) * 1000) % 256}", option(key[1]),
                     f"{len(stepped)}/{len(g)}", rate(corrected, len(stepped)), str(lost),
                     median(drops)])
    table("Step of exactly 1/(2T) at other times, GPS C/A data without bit sync at 59 dB-Hz, "
          "T = 1 [95% interval]",
          ["Step (s)", "Epochs into the meter's block", "Option", "In Adaptive at the step",
           "Corrected within 5.0 s", "Lost", "Fallback after the step (s), median"], body)


def paired(rows):
    keys = ["scenario", "kind", "cn0", "err", "cn0_after", "osc"]
    options = list(groups(rows, ["option"]))
    body = []
    for key, g in groups(rows, keys).items():
        detail = "-"
        if key[0] in ("reentry", "dip"):
            detail = f"then {float(key[4]):.0f} dB-Hz"
        elif key[0] == "weakhold":
            detail = {"0": "no", "1": "low", "2": "high"}[key[5]] + " oscillator"
        row = [key[0], KINDS[int(key[1])], f"{float(key[2]):.0f}", f"{float(key[3]):.0f}", detail]
        for (opt,) in options:
            h = [r for r in g if r["option"] == opt]
            row.append(f"{rate(sum(1 for r in h if r['mode'] == 'AdAdaptive'), len(h))}, "
                       f"{sum(1 for r in h if r['mode'] == 'AdLost')} lost")
        body.append(row)
    table("In Adaptive at the end of the run by option, channels [95% interval] and channels lost",
          ["Scenario", "Signal", "C/N0", "Error (Hz)", "Case"] + [option(o) for (o,) in options], body)


def reentry(rows):
    body = []
    for key, g in groups(rows, ["scenario", "option"]).items():
        for sub, h in groups(g, ["cn0_after"]).items():
            n = len(h)
            dropped = sum(1 for r in h if f(r, "t_drop") >= 0)
            back = [f(r, "t_back") - f(r, "t_drop") for r in h if f(r, "t_back") >= 0]
            end = sum(1 for r in h if r["mode"] == "AdAdaptive")
            lost = sum(1 for r in h if r["mode"] == "AdLost")
            far = sum(1 for r in h if abs(f(r, "ferr_dip")) > 50.0)
            body.append([f"{key[0]}, then {float(sub[0]):.0f} dB-Hz", option(key[1]), rate(dropped, n), rate(len(back), n),
                         f"{median(back)} / {quantile(back, 0.9)}", rate(end, n), rate(lost, n),
                         rate(far, n) if key[0] == "dip" else "-"])
    table("Re-entry and the C/N0 dip, channels [95% interval]",
          ["Case", "Option", "Fell back", "Back in Adaptive", "Re-entry time (s), median / 90%",
           "Adaptive at the end", "Lost", "More than 50 Hz off after the dip"], body)


def simple(rows, title):
    body = []
    for key, g in groups(rows, ["kind", "scenario", "option", "osc", "cn0_after"]).items():
        n = len(g)
        end = sum(1 for r in g if r["mode"] == "AdAdaptive")
        lost = sum(1 for r in g if r["mode"] == "AdLost")
        dropped = sum(1 for r in g if f(r, "t_drop") >= 0)
        refuse = [f(r, "cn0_refuse") for r in g if f(r, "cn0_refuse") >= 0]
        t_max = [1000.0 * f(r, "max_t") for r in g]
        body.append([KINDS[int(key[0])], key[1], option(key[2]),
                     {"0": "none", "1": "low", "2": "high"}[key[3]], rate(dropped, n),
                     rate(end, n), rate(lost, n), median(refuse), median(t_max)])
    table(title, ["Signal", "Case", "Option", "Oscillator", "Left Adaptive", "Adaptive at the end",
                  "Lost", "C/N0 on leaving Adaptive, median", "Longest T (ms), median"],
          body)


def screen(rows):
    body = []
    starts = [r for r in rows if r["scenario"] == "start"]
    for key, g in groups(starts, ["kind", "cn0", "err", "option"]).items():
        n = len(g)
        claimed = sum(1 for r in g if f(r, "t_claim") >= 0)
        adaptive = [f(r, "t_adaptive") for r in g if f(r, "t_adaptive") >= 0]
        end = sum(1 for r in g if r["mode"] == "AdAdaptive")
        lost = sum(1 for r in g if r["mode"] == "AdLost")
        body.append([KINDS[int(key[0])], f"{float(key[1]):.0f}", f"{float(key[2]):.0f}",
                     option(key[3]), rate(claimed, n), rate(len(adaptive), n), rate(end, n), rate(lost, n),
                     f"{median(adaptive)} / {quantile(adaptive, 0.9)}"])
    table("Weak starts of the screen, channels [95% interval]",
          ["Signal", "C/N0", "Start error (Hz)", "Option", "Claimed lock", "Reached Adaptive",
           "Adaptive at 12 s", "Lost", "Time to Adaptive (s), median / 90%"], body)
    reentry([r for r in rows if r["scenario"] != "start"])


CAP_DETAIL = ("", "fll_sigma=15;force_sigma=5")


def cap(rows, title):
    body = []
    for key, g in groups([r for r in rows if r["option"] in CAP_DETAIL],
                         ["kind", "cn0", "err", "option"]).items():
        n = len(g)
        claims = [f(r, "t_claim") for r in g if f(r, "t_claim") >= 0]
        adaptive = [f(r, "t_adaptive") for r in g if f(r, "t_adaptive") >= 0]
        end = sum(1 for r in g if r["mode"] == "AdAdaptive")
        lost = sum(1 for r in g if r["mode"] == "AdLost")
        ferr = [abs(f(r, "ferr")) for r in g]
        body.append([KINDS[int(key[0])], f"{float(key[1]):.0f}", f"{float(key[2]):.0f}",
                     option(key[3]), rate(len(claims), n),
                     f"{median(claims)} / {quantile(claims, 0.9)}", rate(len(adaptive), n),
                     f"{median(adaptive)} / {quantile(adaptive, 0.9)}", rate(end, n),
                     rate(lost, n), f"{median(ferr)} / {quantile(ferr, 0.9)}"])
    body.sort(key=lambda r: (list(KINDS.values()).index(r[0]), float(r[1]), float(r[2])))
    table(title, ["Signal", "C/N0", "Start error (Hz)", "Option", "Claimed lock",
                  "Time to lock (s), median / 90%", "Reached Adaptive",
                  "Time to Adaptive (s), median / 90%", "Adaptive at the end", "Lost",
                  "Final frequency error (Hz), median / 90%"], body)


def cap_matrix(rows, title):
    options = list(OrderedDict.fromkeys(r["option"] for r in rows))
    body = []
    for key, g in groups(rows, ["kind", "cn0", "err"]).items():
        cells = []
        for o in options:
            h = [r for r in g if r["option"] == o]
            end = sum(1 for r in h if r["mode"] == "AdAdaptive")
            lost = sum(1 for r in h if r["mode"] == "AdLost")
            claims = [f(r, "t_claim") for r in h if f(r, "t_claim") >= 0]
            locked = f"{median(claims)} s" if claims else "no lock"
            cells.append(f"{short(end, len(h))}, {lost} lost, {locked}")
        body.append([KINDS[int(key[0])], f"{float(key[1]):.0f}", f"{float(key[2]):.0f}"] + cells)
    body.sort(key=lambda r: (list(KINDS.values()).index(r[0]), float(r[1]), float(r[2])))
    table(title, ["Signal", "C/N0", "Start error (Hz)"] + [option(o) for o in options], body)


def main():
    resultdir = sys.argv[1]
    names = [a for a in sys.argv[2:] if not a.startswith("--")] or ["start", "hold", "claim", "falselock", "reentry", "ramp",
                             "weakhold", "jerk"]
    for name in names:
        path = os.path.join(resultdir, f"{name}.csv")
        if not os.path.exists(path):
            print(f"{name}: not run\n")
            continue
        with open(path) as fd:
            rows = list(csv.DictReader(fd))
        if name == "bounds":
            bounds(rows)
            continue
        if name == "start":
            start(rows) if "--long" in sys.argv else start_compact(rows)
        elif name == "hold":
            hold_matrix(rows) if "--long" not in sys.argv else hold(rows)
        elif name == "claim":
            claim(rows) if "--long" in sys.argv else claim_compact(rows)
        elif name == "falselock":
            falselock(rows)
        elif name == "reentry":
            reentry(rows)
        elif name in ("flwide", "flfixwide"):
            paired(rows)
        elif name in ("flclaim", "flfixclaim"):
            claim_compact(rows)
        elif name in ("flstep", "fllate", "flfix", "flfixlate"):
            flstep(rows)
        elif name == "flphase":
            flphase(rows)
        elif name == "flbounds":
            for key in groups(rows, ["option"]):
                bounds([r for r in rows if r["option"] == key[0]], f", {option(key[0])}")
        elif name in ("screen", "halfweak"):
            screen(rows)
        elif name == "strong":
            cap_matrix(rows, "Strong starts in Adaptive at 6 s, % of 100 channels [95% interval], "
                       "channels lost and median time to lock")
            cap(rows, "Strong starts over 6 s on the reset and the proposed cap, channels of 100 "
                "[95% interval]")
        elif name == "halfstrong":
            cap_matrix([r for r in rows if r["scenario"] == "start"],
                       "Strong starts in Adaptive at 6 s by fallback half rule, % of 100 channels "
                       "[95% interval], channels lost and median time to lock")
            falselock([r for r in rows if r["scenario"] == "flstep"])
        elif name == "capweak":
            cap_matrix(rows, "Weak starts in Adaptive at 12 s by FLL cap, % of 100 channels "
                       "[95% interval], channels lost and median time to lock")
        elif name == "capreentry":
            reentry(rows)
        else:
            simple(rows, {"ramp": "515 Hz/s ramp at 40 dB-Hz, channels of 100 [95% interval]",
                          "weakhold": "Weak hold, channels of 100 [95% interval]",
                          "jerk": "Steps under 98 m/s^3 of jerk, channels of 100 [95% interval]",
                          "capramp": "515 Hz/s ramp at 40 dB-Hz by FLL cap, channels [95% interval]",
                          "capjerk": "Jerk and weak hold by FLL cap, channels of 100 [95% interval]",
                          "halframp": "515 Hz/s ramp at 6 s by fallback half rule, channels [95% interval]",
                          "halfstart": "515 Hz/s ramp from the start by fallback half rule, channels [95% interval]",
                          "halfjerk": "Jerk and weak hold by fallback half rule, channels [95% interval]"}[name])


if __name__ == "__main__":
    sys.exit(main())
