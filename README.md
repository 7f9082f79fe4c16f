# Lourdes-GNSS

Lourdes-GNSS is a 64-channel, dual-band (L1/E1 and L5/E5a) GNSS acquisition
and tracking baseband in SystemVerilog, for one 384 MHz clock at eight times
the 48 Msps front-end sample rate. Eight correlator banks share their
hardware over the eight cycles of a sample, one pipelined tracking datapath
closes the carrier and code loops of every channel, and a gain unit and a
lock unit retune each channel's integration time and gains from its own
C/N0 and dynamics. A 512-lane engine acquires L1 signals. A full build and a
compact build (24 channels, L1 only, APB) come from one core.

```
 L1 I/Q -> input cond (DC, AGC, blanking, 2 notch filters) -+-> acquisition (mixer, resampler,
 L5 I/Q -> input cond (DC, AGC, blanking, 2 notch filters) -+   20 ms snapshot, 512 lanes, peak test)
                                                            v
                     sample bus (index, slots) -> 8 correlator banks (own configuration, NCOs,
                     code RAM (16K x 32) <------>   code generators, 5 taps x data/pilot, aiding fold)
                                                     | epoch dumps            ^ NCO updates (n_e + 80)
                                                     v                        |
                         dump FIFOs -> dump arbiter -> tracking: epoch sums -> CORDIC discriminators
                                                     |            -> estimator ----------------+
                                                     |   lock unit (C/N0, lock, bit and        |
                                                     |   secondary sync, mode machine)         |
                                                     |   -> gain unit (T, PIF and Kalman gains)+
                                                     v
     timebase (measurement latch) -> record builder -> DMA ring writer (AXI4)   [full build]
                                                     -> record FIFO (APB)      [compact build]
     AXI4-Lite or APB -> register block, channel control (start, stop, corrections, handover)
     AXI4-Stream aiding -> aiding receiver (FIFO) -> channel control -> banks, gain unit   [full build]
```

## Features

What the RTL does today:

- Input conditioning per band: DC removal, AGC statistics, pulse blanking
  with hold-off and count, two cascaded complex adaptive notch filters that
  lock onto CW tones and report their frequency and lock state (full build),
  re-quantization to 4-bit I/Q.
- Acquisition engine on L1: an IF mixer and accumulate-and-dump resampler to
  2.046 Msps, a snapshot of up to 20 ms (40,960 4-bit samples) behind the
  RAM wrapper, 512 lanes behind a registered broadcast tree, programmable
  coherent length, noncoherent count, Doppler bins and code source (LFSR or
  code RAM, BOC(1,1), through the tracking code generator), peak and
  cyclic second peak with a ratio test, and an `ACQ_DONE` interrupt.
- 64 channels in eight banks, each bank holding its own channels'
  configuration: 48-bit carrier NCO with a 32-bit whole-cycle count,
  frequency rate at 0.008 Hz/s resolution, 48-bit code NCO with
  carrier-to-code aiding, programmable LFSR pairs of up to 16 stages with
  short cycles, memory codes from a shared 512 Kbit code RAM, BOC(1,1),
  secondary codes up to 1,024 bits, VE/E/P/L/VL taps at programmable
  spacings, half-epoch prompts, 24-bit saturating accumulators.
- Epoch dumps with generation tags through per-bank FIFOs in 1R1W register
  files and a round-robin arbiter at one dump per four cycles.
- Tracking: coherent sums over T epochs with secondary-code and data-bit
  wipe-off, half-interval FLL samples, a pipelined CORDIC and divider for
  the discriminators, and a state-space estimator in physical units (1-, 2-
  and 3-state PLL, 1- and 2-state FLL, FLL-only and FLL-assisted PLL,
  carrier-aided DLL), with NCO updates at sample n_e + 80 and commands taken
  on every cycle. Each channel takes its gain sets from the host
  (fixed-gain operation) or from the gain and lock units (adaptive
  operation). Every output of the loop engine carries the generation of
  the cycle it leaves in, and the estimator's carrier state is never
  written by a change of gain set, T or mode.
- Lock and quality unit: a C/N0 meter that needs no bit sync, uses both
  components of a channel started with both (unless `LOCK_CFG.ONE` is set), the in-phase prompt under phase
  lock and consecutive products once sync is known, and forgets a step of
  C/N0 within 2^A ms; a phase-lock detector that subtracts the meter's
  noise and so measures cos 2φ at every C/N0·T; false-lock and cycle-slip
  detectors, where a false lock, or a start, blocks claims for 2^Cf
  intervals and a strong false lock steps the NCO by half a cycle per
  interval toward the signal (and ends a host channel's claim); a
  claim margin of `PLD_SIGMA` standard deviations of the detector, known
  from the meter's noise; a signal-presence test over 100 ms windows that
  makes the loops coast while the signal is absent; bit sync by histogram;
  secondary-code sync by a correlation
  of soft prompt products against every offset of the code, applied
  through the NCO update in host and adaptive operation alike; watches that clear a bit or secondary sync that
  stops winning; and the per-channel mode machine (pull-in, PLL start,
  adaptive, fallback, re-entry, lost) whose waits follow each gain set's
  settling time and which starts the PLL only where the gain unit's hold
  test passes.
- Gain unit: per-channel T and loop gains from C/N0, mode and q_a (PIF
  gains with a bandwidth correction table, Kalman gains by the doubling
  recursion in at most 15 steps, the one-state FLL bandwidth by Ferrari's root
  of the corrected quartic of the adaptive paper's Appendix A), a hold test
  that predicts each PLL's error from C/N0, T, BN, the oscillator and the
  jerk by the rule-of-thumb formulas and a C/N0·T floor, an entry search for
  PLL start and re-entry over T and BN together, FLL and assist tests that
  give a loop only the bandwidth it can hold (coasting otherwise), a forced
  assist under false lock kept behind `GAIN_ASSIST_TEST.fl_assist` (off at
  reset), pull-in and fallback FLL halves searched from 2 ms up for the
  range a dynamic fallback needs at the noise the long halves allow, and
  the settling time of every set, on one shared micro-sequenced
  datapath, with a per-channel host override. The rules and reset values
  were chosen on the reference model's paired-seed campaigns.
- Measurement latch of all channels on one sample, 128-byte measurement and
  dump records, and an AXI4 DMA ring writer with eight outstanding bursts
  (full build) or a 64-record FIFO read through APB (compact build).
- AXI4-Lite (full) or APB (compact) register slave over one shared
  sequencer, every unit answering within 64 cycles, one level interrupt,
  and C register headers in `sw/` (`lgn_regs_compact.h` for the compact
  build).
- Aiding port (full build): AXI4-Stream records of line-of-sight Doppler,
  Doppler rate and jerk through an eight-record FIFO, dropped and counted
  when malformed or for a channel that is not running. The bank folds the
  aiding frequency and rate into or out of the loop words on one sample,
  so the NCO stays continuous, L5 channels take the terms scaled by
  115/154, the loop engine rebases its frequency and rate states, and the
  jerk sets the gain unit's q_a.
- L1 to L5 handover: the L5 channel starts at chip 0 on the source's next
  primary epoch (never one whose 16-bit epoch field reads 0 or 1) plus a
  programmed offset, with the scaled carrier
  frequency and rate and its secondary index from the source's declared
  bit or secondary sync. A source that is not phase-locked is refused.
- Compact build `lgn_gnss_compact_top`: 24 channels in three banks, L1/E1
  only, acquisition, no notch filters or aiding port, APB registers and a
  64-record FIFO read through APB.

## Layout of the repository

| Folder | Contents |
| --- | --- |
| `rtl/` | The RTL, one module per file, the core's file list (`lgn_core.f`) and one per build (`lgn_gnss_top.f`, `lgn_gnss_compact_top.f`) |
| `dv/` | Unit, tracking and top-level testbenches, models, the mutant table and the test lists in `dv/tests/` |
| `doc/` | The interface specification (`interface.rst`), design notes, the test plans, the design review record and the known issues |
| `syn/` | Timing constraints, the layout configuration and the check of the layout reports |
| `sw/` | Register headers |
| `tools/` | Everything that names the simulator and synthesis tools, see `tools/README.rst` |

## Running

The test command is `make ci`, which runs lint (Verilator and slang) and
the elaboration check on both builds, the tests in both simulators,
line, branch and cover-point coverage from the Verilator runs, the formal
proofs of `dv/formal` and every row of the mutant table, all side by side
and the longest tests first. `.ci/run` installs what it needs and calls
it. The time of a clean run is given under the measured results.

Outside CI, `make campaign` runs the reference model's adaptive channel
on the correlation-domain plant over paired seeds and writes the rate
tables of the mode rules with their confidence intervals (the lock unit's
design notes hold the results), `make test-long` runs `top_acq_if0`, the full 20 ms capture and
search at the top level (about five minutes), `make mutants-equiv` proves
the equivalence rows of the mutant table, `make synth` synthesizes the
full top (`TOP=compact` the compact one, `TOP=notch` one notch filter
pair, `TOP=bank` one correlator bank, `TOP=lgn_NAME` one unit), `make pnr`
lays out the units of `syn/units.txt` one by one (`UNIT=name` one of them)
with `syn/config.mk` and `syn/constraints.sdc`, `make equiv` and
`make equiv-routed` prove unit netlists and routed netlists equivalent to
their RTL, and `make gates` runs the compact build's netlist in the
four-state simulator (see `tools/README.rst`). The full build is synthesized
and timed whole, and laid out unit by unit, because it is far past the
size that one layout run takes. Every layout is a full run from the RTL. The
tree holds no ECO or metal-change scripts, because no layout has needed
one.

## Measured results

Each figure names the make target that measured it. The full list of
measured and unmeasured targets is in
[doc/verification_tracking.rst](doc/verification_tracking.rst),
[doc/verification.rst](doc/verification.rst) and
[doc/known_issues.rst](doc/known_issues.rst).

| Target | Limit | Measured | Where |
| --- | --- | --- | --- |
| Phase error of a 3rd-order PLL at BN = 18 Hz, T = 1 ms, 98 m/s³ jerk at L1, host gain set | 13.82° to 16.89° (15.35° ± 10%) | 16.47°, on a set whose noise bandwidth is 18.36 Hz (+2.00%) | `tracking_jerk_1ms`, `make test` |
| The same with the gain unit's set | 13.82° to 16.89° | 16.07°, with the jerk started once the channel is in Adaptive, and no lock-step mismatch with the reference model | `tracking_jerk_gain`, `make test` |
| The same at T = 20 ms, reported only | none | no steady state: the set made as the others are (18.29 Hz, +1.59%) loses lock under the jerk, its phase error passing 90° at epoch 252 (see the known issues) | `tracking_jerk_20ms`, `make test` |
| 64 channels dumping on one sample: last sample of the epoch to the NCO update at its bank | 768 cycles (2 µs) | 366 cycles (0.95 µs) | `top_loop_updates`, `make test` |
| Update rate of the tracking datapath, 64 channels on aligned epochs | one per 4 cycles | one per 4.00 cycles, worst latency 88 cycles | `tracking_throughput`, `make test` |
| Closed-loop noise bandwidth of every host gain set (SciPy state-space model, impulse-response sum as a second check) | within 3% of BN | +1.59% to +2.30%, 83 loops, every programmed set checked | `tracking_bandwidth`, `make test` |
| Closed-loop noise bandwidth of the gain unit's own sets | within 3% of BN | +1.95% to +2.02%, 114 loops on the unit; inside tracking all 29 loops within 3%, with no lock-step mismatch | `gain_checks_bandwidth`, `tracking_gain_bandwidth`, `make test` |
| Gain unit, all 64 channels asking at once | 384,000 cycles (one epoch) | Kalman solves 303,553 cycles at 40 dB-Hz; entry searches missed: 689,666 cycles (1.8 epochs) for the longest solves of the sweep at reset values, and up to 2,033,857 cycles (5.3 epochs) when every candidate is tried | `gain_checks_budget`, `gain_checks_hold`, `make test` |
| Kalman solves within the iteration limit of 48, 720 solves over 1 to 3 states, both oscillator rows, every q_a level, 0 to 63.9 dB-Hz | no solve at the limit | at most 15, 21 and 38 steps for three, two and one states; no limit in 64 adaptive channels over 330 repeated solves inside tracking | `gain_checks_sweep`, `tracking_gain_limit_normal` (fails on another check, see the known issues), `make test` |
| One-state FLL bandwidth (Ferrari's root of the corrected quartic) against a bisection root, b from 2^-87.5 to 2^164.5 | 2^-14 relative | 3.9 × 10^-6 worst | `gain_checks_alpha`, `make test` |
| C/N0 within 1 dB after 1 s, 95% of 64 channels per kind and level, GPS C/A, E1-B, E1-C, L5 pilot, L5 data at 25 to 45 dB-Hz | 1 dB | missed in 2 of 25 cells at 25 dB-Hz with each seed set (59 or 60 of 64 within 1 dB, RMS 0.52 to 0.59 dB); every cell from 30 dB-Hz up 64 of 64 | `lock_cn0_stats`, `lock_cn0_stats_seed2`, `make test` |
| The same inside tracking, one channel per kind and level, `LOCK_CFG` at its reset value | 1 dB | 25 of 25 within 1 dB, worst -0.94 dB | `tracking_cn0_target`, `make test` |
| The same from the front-end model at the top level, a C/A and an E1 channel at 25 dB-Hz, measurement records after 1 s, against the C/N0 after the quantizer (24.91 dB-Hz) | 1 dB | missed: C/A -1.41 dB (0.5 dB below the meter's sums of its own dumps, cause not found), E1 -0.16 dB | `top_cn0_weak`, `make test` |
| C/N0 step 40 to 30 dB-Hz and back | within 1 dB after 2^A ms + 100 ms (1,124 ms) | 840 ms down, 656 ms up | `lock_cn0_step`, `make test` |
| Secondary sync at 25 dB-Hz, every offset of the L5 pilot code and offsets of the E1-C and L5 data codes, lock unit | well inside the first second | declared at the true offset within 0.8 s | `lock_sec_sync_weak`, `make test` |
| 1-sigma phase jitter at 30 dB-Hz against the floating-point model, 3-state PLL at BN = 10 Hz, T = 20 ms | 0.5° | 6.1054° against 6.1057° | `tracking_jitter_30dbhz`, `make test` |
| The same on a gain-unit set (T = 20 ms) | 0.5° | 5.7178° against 5.7181° | `tracking_jitter_gain`, `make test` |
| One C/A channel closing its own loops (FLL, then FLL-assisted PLL) on a Doppler ramp | rms phase below 15° | 3.57° | `top_closed_loop`, `make test` |
| Re-entry from Fallback at 40 dB-Hz through the re-entry stage | no repeated fallback | held; the test still fails its lock-step check against the reference model (see the known issues) | `tracking_reentry_hold`, `make test` |
| A C/A and an E1 style channel started in adaptive operation at 45 dB-Hz with the reset GAIN_CTRL and enable | PullIn, PllStart, Adaptive under phase lock, carrier within 0.125 cycles | passes (10,492 checks), its checks following the hold-test rules and the pull-in half search; both channels reach Adaptive within the 190 ms run | `top_adaptive_modes`, `make test` |
| Adaptive operation from the reset values in the RTL: weak starts (GPS C/A at 25, 27 and 30 dB-Hz, E1 and L5 pilots at 25 and 27 dB-Hz), re-entry, the 515 Hz/s ramp, false lock at T = 1, 4 and 20 ms, loss of signal and claims off the carrier, three seeds each, checked in lock step against the reference model | the bounds of the lock unit's specification, no lock-step mismatch | claims, re-entry, the ramp from 6 s and loss of signal met on every seed; the ramp from the start met on one seed of three (7.1 s against 5.0 s on the other two); weak starts met on most seeds, with lock-step mismatches; false lock missed, the channel still in PllStart when the step comes (see the known issues) | `tracking_scen_*`, `tracking_weak_*`, `tracking_cn0_dip`, `tracking_ramp_515*`, `make test` |
| Reference model's adaptive channel with the specified reset values, 100 seeds a cell | none set | GPS C/A started 1, 10 and 25 Hz off in Adaptive at 12 s: 89, 76 and 55% at 25 dB-Hz, 96, 98 and 95% at 27, 100% at 30; E1 pilot 91 and 94%, L5 pilot 98 and 100% at 25 and 27 dB-Hz from 1 Hz off; strong GPS C/A starts at 35 dB-Hz 98, 97 and 92% from 5, 25 and 100 Hz off, and 100% at 40 and 45 dB-Hz; the 515 Hz/s ramp from 6 s and from the start 100% on GPS C/A and the L5 pilot; re-entry at 30 dB-Hz 99%; a dip to 15 dB-Hz 92% (97% under the rules before the half search) | `make campaign CAMPAIGNS=rulewide` (outside CI) |
| The same: phase lock claimed off the carrier, offset swept from 0 to 1/T at T = 1, 4 and 20 ms, host operation, 300 trials a cell | under 1% of intervals | met: at most 0.33% (T = 1 ms, 30 dB-Hz, half of 1/T), where the rules before the false-lock block read 1.46%; single trials there can exceed 1% (see the known issues) | `make campaign CAMPAIGNS=ruleclaim` |
| The same: 180° false lock, a step of exactly 1/(2T) in Adaptive at 38 dB-Hz, corrected at T = 1, 4 and 20 ms | corrected within 5.0 s | met by the false-lock step: 100% at 1, 4 and 20 ms in the bounds campaign; GPS C/A with bit sync 99 of 99 and L5 pilot 100 of 100 at T = 1 (76 and 77 under the earlier forced assist), E1 pilot 98 of 98, data without bit sync at 38 and 59 dB-Hz 100% with the step at 1.06 to 4.1 s. With the `FALSE_LOCK` shift at 8 the data channel at 1.06 s is corrected in 99 of 99 (49 under the forced assist), and the L5 and E1 pilots at one epoch are lost (see the known issues) | `make campaign CAMPAIGNS="bounds flfix flfixlate"` |
| The filed 180° false lock in the RTL: a GPS C/A data channel without bit sync at 59 dB-Hz, T = 1, stepped by exactly 1/(2T) in Adaptive 50 ms, 300 ms, about 1 s and 2.3 s after reaching it, with the fast-start registers and with the mode registers at reset, with the slow flag (`FALSE_LOCK` shift 8), at T = 4 and 20 ms, and an L5 pilot; checked in lock step against the model | corrected within 5.0 s, never in Fallback with no loop at a C/N0 of 0 | met in every row: one false-lock step on the update the model predicts, in Adaptive within 1/(4T) from 23 ms after the step (180 ms with the slow flag), phase lock claimed again, C/N0 48.8 dB-Hz or more after the step. Two rows fail their lock-step check elsewhere (the 1 s row by one NCO word 0.025 Hz off, the L5 pilot before its step), see the known issues | `tracking_false_lock_step_*`, `make test` |
| The same case at the top level on 20-chip codes of 150 samples, which the lock and gain units count as 1 ms | as above | the step is half a cycle per epoch within 0.000005/T, first correction 22 or 23 epochs after the step, C/N0 never 0; at epoch 5,000 one row of four is in Adaptive, because on these epochs the loops leave 0.0004/T to 0.0010/T and the channel falls back with or without a step (see the known issues) | `top_false_lock_step_*`, `make test` |
| Aided tracking of a C/A channel through boost (98 m/s² and 98 m/s³) with the inertial source's records | no cycle slip | 2.87° rms, 7.05° largest, no slip | `top_aid_boost`, `make test` |
| Aiding switched on and off at 515 Hz/s, 3-state PLL at BN = 18 Hz (review row S4) | no slip, phase within 45°, NCO frequency and rate unchanged at each fold | 6.33° worst, no slip, every fold exact | `tracking_aid_toggle_515`, `make test` |
| L1 to L5 handover from a tracking C/A channel | L5 start as specified, phase lock | start sample, frequency and secondary index as the model gives; L5 phase lock at 3.30° rms, 0.10 chip off the code at the end | `top_handover`, `make test` |
| CW jammer swept ±100 kHz across a tracked C/A channel | lock held with the notch filters on, slip and loss of lock reported without them | on: 7.64° rms, 17.98° peak, no lock event; off: 34.4° rms, slip and loss of lock in `LOCK_EVENTS` and in the records | `top_notch_sweep`, `top_notch_sweep_off`, `make test` |
| Full GPS C/A search (2,046 cells, 21 bins, ten 1 ms sums) | about 1.7 million cycles (4.5 ms) | 1,719,679 cycles (4.48 ms) | `acq_full_ca`, `make test` |
| GPS C/A acquired at an L1 IF of 0, 1 MHz and 2.046 MHz | half a chip, one bin | exact cell, Doppler 120 to 240 Hz off in 500 Hz bins | `top_acq_if0` (`make test-long`), `top_acq_if1m`, `top_acq_if2m` (`make test`) |
| BOC(1,1) memory-code search, engine against the model | detection at 55 dB-Hz, none at 39 dB-Hz, peak and decision equal to the model's | equal, detected and not detected | `top_acq_memory`, `top_acq_memory_weak`, `make test` |
| Planted faults (deliberate test bugs), every row of the table in CI | every row closed, at most two waived | 94 rows: 77 killed by their tests, 15 proved equivalent outside CI, 2 waived with reasons, 0 open | `make mutants`, `make mutants-equiv` |
| Line and branch coverage of `rtl/` over the Verilator runs of `make test` | 90% each, every cover point | 98.4% of lines, 95.7% of branches, 37 of 37 cover points, nothing excluded, 255 databases | `make coverage` |
| Formal proofs at small sizes: FIFO, aiding receiver, dump arbiter, record FIFO, DMA ring writer, code RAM arbiter, register answer bound through both slaves, and the generation checkers of the loop engine, gain and lock units at 64 channels | every task proved | 13 tasks, each unbounded (PDR or k-induction; the generation proofs at depth 2 with the datapaths cut out), all proved in the last `.ci/run` (the dump arbiter's order task in 165 s of its 1,800 s). The slot isolation of a correlator bank has no closed proof | `make formal` |
| Worst setup slack at 384 MHz (2,604 ps, 50 ps uncertainty), ASAP7 RVT slow corner, after synthesis of the full build | 0 ps or more | met: input conditioning +21.5 ps, gain sequencer +22.9 ps, epoch sums +23.1 ps, lock unit's mode machine +81.5 ps. Builds of nearly the same RTL move unchanged paths by about 50 ps, so the layout has no sure margin | `make synth` |
| The same for the compact build | 0 ps or more | met: gain sequencer +36.6 ps, lock unit's epoch pipeline +65.1 ps, mode machine +113.6 ps (it missed by 162.2 ps before its threshold products took two stages); 975,994 cells, 236,618 of them registers | `make synth TOP=compact` |
| Size of the full build after synthesis | none | 1,612,404 cells, 397,117 of them registers, 338,944 µm² | `make synth` |
| Dump arbiter with its eight dump FIFOs, flops against 1R1W register files | none | 26,692 µm² and 49,972 registers before, 17,599 µm² (136 macros) and 13,168 registers after | `make synth TOP=lgn_dump_arb` |
| Layout of seven units (a bank, tracking, acquisition, input conditioning with the notch filters, registers as the full build sets them, channel control, measurement and DMA) at 384 MHz, WC and BC corners, 50 ps of hold uncertainty and every output held 70 ps past its edge | every net routed, no DRC violation, setup and hold slack ≥ 0 | met by all seven. Tracking, which holds the changed lock and gain units, was laid out again on the final RTL: WC setup +229.9 ps, WC hold +39.7 ps, BC setup +925.3 ps, BC hold +6.5 ps, 0 DRC, 637,560 nets routed, 610,458 cells. The other six were laid out on the RTL of an earlier release, which this release leaves unchanged for them; worst setup of the seven +148.6 ps (channel control, WC), worst hold +6.5 ps at BC (tracking). The hold repair of the 50 ps margin takes the bank from 92,050 cells after synthesis to 178,266 | `make pnr` |
| Routed netlists equal to their RTL | every unit proved | 7 of 7 proved on the layouts above (tracking on its new layout in 223 s) | `make equiv-routed` |
| Compact netlist: one top-level test, and reset from unknown state with every control output known | pass | both pass on this release's RTL (697 and 2,016 checks) | `make gates` |
| Clean `.ci/run` on eight cores, empty home folder | about 30 minutes | missed: 53 min 29 s on this release, with one other test running beside it for its first 30 minutes (rc 0: 290 four-state and 232 Verilator passes, 38 and 23 listed failures, 13 proofs, 94 mutant rows closed) | `.ci/run` |
