Known issues
============

This list holds the features that are not built yet, the targets that are
not met or not measured, the tests that fail, and the weaknesses found by
reasoning or probing. A test named here as ``test:NAME`` still runs in CI
and is reported, but its failure does not fail the run.

Features not built yet
----------------------

* ``make formal`` proves the FIFO, the
  aiding receiver, the dump arbiter, the record FIFO, the DMA ring writer,
  the code RAM arbiter and the register sequencer with both slaves (see the
  formal proofs in ``verification.rst``). The slot isolation job of a
  correlator bank (``lgn_corr_bank``, tasks ``full``, ``cut`` and
  ``stores``) is written but left out of ``make formal`` by
  ``dv/formal/open.txt``, because none of its tasks closed within its time
  limit. After two attempts (PDR and
  k-induction) PDR proved the write-back slot relation, the per-slot flags
  and the pending store one property at a time, but not the context, code
  generator state, code step, configuration or code frequency slot. A
  smaller model of each array's write logic on its own was not built. The
  checker holds in the bank unit tests. ``make formal`` proves the generation
  checkers of the loop engine, gain and lock units at 64 channels
  (k-induction, depth 2), with their arithmetic, RAMs, register blocks and
  the lock unit's presence and margin blocks cut out as free outputs. Not
  proved: the 24-channel units of the compact build, the generation field
  of the sums' row data (``a_write_carried``, simulation only), the drop
  of queued sync events in tracking, and that the lock unit sends false-lock
  steps for adaptive channels only and never keeps a strong false lock on
  one (``p_step_adaptive`` and ``p_strong_host``, simulation only). No
  property covers the waiting steps in ``lgn_track_sync``.
* The bank's slot isolation proof trusts the code RAM response tag. Which
  slot a refill is requested for, and that the response names that slot, is
  not proved, so a refill is taken to belong to the slot in its tag. The
  proof covers which entries change, not the values written.
* The proofs run close to their time-out on a busy machine. With a load
  average near 50 on eight cores, ``make formal`` took 1,795 s with
  ``JOBS=2``, and its slowest tasks took up to 792 s of their 900 s. The
  dump arbiter's ``order`` and ``overflow`` tasks now close at induction
  depth 3 in 346 s and 206 s (load near 10) since the FIFOs moved into
  register files. In a ``make ci`` run beside every other step (load near
  60), ``order`` was still in its induction step at 900 s, so the time-out
  of every task is now 1,800 s and the slowest jobs start first. A time-out
  fails the step.
* ``make pnr`` lays out the core unit by unit (see the layout section of
  ``verification.rst``), and the full build is not laid out as one block.
  The core's own logic between the units (reset synchronizer, sample bus,
  code RAM, dump arbiter with its register-file FIFOs, aiding receiver and
  the per-bank copies of the broadcasts) is in no layout unit, and neither
  is the compact build. Only bank 0 is laid out, as the eight banks differ
  by their number alone. In the synthesized ``lgn_dump_arb`` the dump FIFO
  macros' write-enable and write-address nets (17 pins, about 85 fF per
  bank) exceed the 46 fF maximum load of their driving cells, so placement
  repair must buffer them, and hold at those macro pins is unchecked.
* Every unit of ``make pnr`` meets the 50 ps hold margin at both corners
  (``make pnr UNIT=name``), and every routed netlist is proved (``make
  equiv-routed UNIT=name``). The units were laid out from three commits:
  ``tracking`` from the RTL of e5804e4, ``input_cond`` from b3a767f and the
  other five from 19de92b, and the RTL of those six has not changed since.
* The 50 ps hold margin is a flat clock uncertainty, not an on-chip
  variation derate, and is taken to cover the variation at both corners
  and the skew between the reference registers of two units. It is not
  derived from a variation model of the process.
* After the clock tree the bank's hold repair warned that switching
  neighbours could move one net ahead of set or reset pins by 0.62 of the
  supply. No crosstalk or noise analysis of the routed units is run, so
  this is unchecked.
* ``make equiv`` proves unit netlists, and ``make equiv-routed`` the routed
  netlists of the layout units. The netlist of a full top is not proved
  (see ``tools/README.rst``).
* ``lgn_tracking`` at 24 channels, a row of the compact build in ``make
  equiv``, was proved in 789 s on the RTL before the last lock and notch
  timing commits, on a machine with a load average near 20. On older RTL
  and a busier machine it had no answer after 2,340 s, so its proof may run
  out of the 3,600 s budget where the machine is loaded.
* Every row of ``make equiv`` was proved on the RTL before the last lock and
  notch timing commits (the C/N0 terms' partial products on the written-out
  multiplier, the notch filter's shifted powers and pole shift). After them
  ``lgn_lock`` and ``lgn_notch_pair`` were proved again, but the rows that
  hold them (``lgn_input_cond``, ``lgn_tracking`` and the compact build's
  tracking) were not. No row of ``make equiv`` was run on the RTL of the
  later gain, lock, mode and input conditioning repairs. The routed
  netlists of ``tracking`` (RTL of e5804e4) and ``input_cond`` are proved
  by ``make equiv-routed``, but not the 24-channel units of the compact
  build.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - State
   * - CI in about 30 minutes on eight cores
     - Missed. A clean ``.ci/run`` (fresh clone, empty home folder) took
       53 min 29 s on this release, with one more run of
       ``top_adaptive_modes`` beside it for its first 30 minutes; the
       release before took 42 min 44 s with nothing else running. Every
       step runs side by side, and the long top-level rows of the
       four-state simulator then take several times their time alone
       (``top_adaptive_modes`` 1,804 s in this run). The rows were not
       reordered or split.
   * - C/N0 within 1 dB from 25 to 45 dB-Hz after 1 s
     - Missed at 25 dB-Hz in one or two of 25 cells, by one or two
       channels. On the lock unit alone (``lock_cn0_stats`` and
       ``lock_cn0_stats_seed2``, 64 channels per cell in adaptive operation
       with sync as it happens and both components) 23 of 25 cells have 95%
       or more of their estimates within 1 dB after 1 s with either seed set
       in ``make test-sim``, and 24 and 25 of 25 in ``make test-verilator``.
       The cells that miss are GPS C/A, E1-B, the L5 pilot and L5 data at
       25 dB-Hz, with 59 or 60 of 64. Inside tracking
       (``tracking_cn0_target``, ``LOCK_CFG`` at its reset value, so E1 and
       L5 channels use both components) all 25 figures are within 1 dB, the
       worst being the E1 pilot before secondary sync and the L5 pilot at
       25 dB-Hz (-0.94 dB each).
       From the front-end model (``top_cn0_weak``) the records of a C/A and
       an E1 channel at 25 dB-Hz read -1.50 and -0.25 dB after 1 s.
       The meter's study in the design notes expects 92 to 97% of the
       estimates at 25 dB-Hz within 1 dB before sync, depending on the kind
   * - 1-sigma phase jitter at 30 dB-Hz within 0.5 degrees of the
       floating-point model
     - Met, with a host set (6.1054 degrees against 6.1057,
       ``tracking_jitter_30dbhz``) and with a gain-unit set (5.7178 degrees
       against 5.7181, ``tracking_jitter_gain``), ``make test``
   * - 384 MHz at the ASAP7 slow corner
     - Met after synthesis of both builds on the final RTL. The full build
       (``make synth``, 1,612,404 cells, every per-bank copy kept) has
       +21.5 ps on input conditioning, +22.9 ps on the gain sequencer's
       arithmetic and +23.1 ps on the epoch sums. The compact build
       (``make synth TOP=compact``, 975,994 cells) has +36.6 ps on the gain
       sequencer, and the lock unit's mode machine +113.6 ps. The compact
       build had missed by 162.2 ps in the mode machine's ``t_on y``
       products, which ran from the register block's ``PLD_ON`` bits
       through a whole multiplier in one stage. They now take two stages
       from a local copy of the register, and the claim margin's ``k Nn``
       product, which a build of the half-search RTL left 46.5 ps short,
       takes a local copy of ``PLD_SIGMA``. Builds of nearly the same RTL
       move unchanged paths by about 50 ps, so the smallest margins above
       are no sure margin for a later build. Tracking, which holds the
       changed units, meets 384 MHz after layout (``make pnr``)
   * - 90% of the lines and 90% of the branches of the RTL in Verilator
     - Met with 98.4% of the lines and 95.7% of the branches, and 37 of 37
       cover points hit with nothing excluded, over the 253 databases of
       the Verilator rows of a clean ``.ci/run`` (``make coverage``)

Failing tests
-------------

* ``test:lock_cn0_stats`` and ``test:sim/lock_cn0_stats_seed2`` run 64
  channels per kind and level in adaptive operation (sync as it happens,
  both components, a loop's phase error) and need 95% of each cell within
  1 dB after 1 s. In the last ``make ci`` seed set 11 had GPS C/A (60 of 64,
  RMS 0.52 dB, worst 1.50 dB) and the L5 pilot (60 of 64, RMS 0.55 dB,
  worst 1.56 dB) at 25 dB-Hz below 95% in the four-state simulator and E1-B
  (60 of 64, RMS 0.48 dB) in Verilator, and seed set 29 had GPS C/A (60) and
  L5 data (59) at 25 dB-Hz below it in the four-state simulator and every
  cell at 95% or more in Verilator. Every cell from 30 dB-Hz up has all 64
  estimates within 1 dB. GPS C/A has no bit sync within the second, and for
  it the review of the criterion expected about 7.6% of the channels
  outside 1 dB even with a perfect noise estimate.
* ``test:top_cn0_weak`` reads the measurement records of a C/A channel and
  an E1 channel at 25 dB-Hz from the front-end model after 1 s of the meter
  and compares them with the C/N0 after the quantizer (24.91 dB-Hz, the
  truth that the lock unit's specification now names). The E1 record, on
  both components as from reset, reads 24.75 dB-Hz (-0.16 dB). The C/A
  record reads 23.50 dB-Hz (-1.41 dB), and the test also fails its check
  against the meter's sums computed by the testbench from the same run's
  dumps (24.03 dB-Hz by consecutive products, 23.92 by half products), so
  the lock unit reads about 0.5 dB below its own inputs here. The Verilator
  run, on other noise, shows the same gap (24.25 against 24.76). The
  record's quarter-dB step and the logarithm table account for at most
  0.375 dB. A probe that never takes the in-phase term gave the same C/A
  record, so that term is not the cause, which was not found. On top of
  that, an exact meter meets 1 dB at 25 dB-Hz after 1 s in only about 92%
  of seeds (``dv/top/cn0_spread.py``, 300 seeds, 0.56 dB rms), and in this
  run's noise the sums alone sit 0.88 dB low, so one run cannot show the
  requirement. The DLL plays no part, because the channel runs open loop.
* The adaptive tracking tests below fail on this release's RTL, which now
  carries the hold test, the entry search, the FLL and assist tests, the
  false-lock step, the presence test, the hold state and the claim margin.
  Every adaptive tracking test also checks the RTL in lock step against the
  reference model's channel (``dv/tracking/trk_lockstep_pkg.sv``, tolerances
  in the tracking test plan), and most of the failures below are that
  check's: a mode transition, a set or an NCO word of the RTL outside the
  tolerance of the model's, seen in the log as "lock-step mismatches with
  the adaptive channel model". The first mismatch of each test named in
  the tracking test plan ("First mismatches and their causes") was
  analysed, and the others were not analysed one by one. Where a line
  below names another message, it is the test's own check.

  * ``test:tracking_weak_adaptive``: lock-step mismatches.
  * ``test:tracking_gain_limit_normal``: 84 lock-step mismatches on 18 of
    its 54 compared channels (3 mode, 10 set and 71 NCO, in 109,453
    intervals), where there were 25 to 39 per channel before the
    corrections of the test plan. The first ones, near epoch 116, are set
    and mode differences in which the RTL runs the previous set, or stays
    in Fallback, longer than the model. With 64 channels the gain unit's
    solves span many epochs of this testbench, and the model takes its hold
    state from its own solve at once, because the check has no probe of
    the hold results. That is a likely cause in the check, not confirmed,
    and the NCO mismatches were not analysed. With the false-lock step
    ``make test-sim`` gives 42 on 8 channels (2 set, 39 NCO and 1 flag, in
    106,010 intervals), none of them a step, and these were not analysed.
  * ``test:tracking_scen_events_s1`` and ``test:tracking_scen_events_s2``:
    every outcome is met, the ramp from 6 s included (back in Adaptive at
    8.1 s), except "ramp 515 Hz/s from the start, Adaptive" at 7.10 s and
    7.16 s against its bound of 5.0 s. The channel enters PllStart at
    1.74 s and stays there 3.6 s, the ``W_start`` of its entry set's
    settling time, before it reaches Adaptive through Fallback and
    Reentry. The model, fed the same dumps, agrees (no lock-step mismatch),
    while every trial of the bounds campaign's case reaches Adaptive by
    4.1 s, where the entry set times out after 1.0 s. What makes the row's
    channel differ from the campaign's trial was not traced.
    ``test:tracking_scen_events_s3``: every outcome is met (the ramp from
    the start in Adaptive at 2.19 s), and the row fails on 6 lock-step NCO
    mismatches of channel 1 (re-entry at 30 dB-Hz, 0.04 to 0.14 Hz, epochs
    11,140 to 12,695), not analysed.
  * ``test:tracking_scen_weak_ca_s1``, ``test:tracking_scen_weak_ca_s2``,
    ``test:tracking_scen_weak_ca_s3``, ``test:tracking_scen_weak_pilot_s1``,
    ``test:tracking_scen_weak_pilot_s2``: weak starts from the reset values
    (GPS C/A at 25, 27 and 30 dB-Hz, E1 and L5 pilots at 25 and
    27 dB-Hz) that miss a bound of the table "Bounds of adaptive operation"
    or the lock-step check.
  * ``test:tracking_lost_stop``: lock-step mismatches only in ``make
    test-sim``. The channel is lost at 4,501 ms and sends no update in its
    last 500 epochs.
  * ``test:tracking_cn0_dip`` and ``test:tracking_aid_boost``: lock-step
    mismatches only. Their own checks pass on the present rules.
  * ``test:tracking_scen_false_lock_t1_s1``, ``test:tracking_scen_false_lock_t1_s3``,
    ``test:tracking_scen_false_lock_t4_s3``, ``test:tracking_scen_false_lock_t20_s1``,
    ``test:tracking_scen_false_lock_t20_s3``, ``test:tracking_scen_false_lock_t1_s2``
    and ``test:tracking_scen_false_lock_t4_s2``: on seeds 1 and 3 (and on
    seed 2 since the pull-in half search, where the channel enters PllStart
    at 1.78 s and is Lost at 5.60 s and 7.64 s) the
    channel is still in PllStart at ``T`` = 20 when the step comes at 4 s,
    so the step does not invite a false lock at the row's ``T`` and none is
    flagged after it. At ``T`` = 1 the channel is Lost 5 s after the step,
    369 Hz (seed 1) and 314 Hz (seed 3) off, and at ``T`` = 4 it is in
    Reentry 108 Hz off, with one lock-step NCO mismatch (9.5 Hz at epoch
    5,890, not traced). The other rows have no lock-step mismatch, so the
    model, fed the same dumps, gives the same ends. The false-lock rows
    here and below give the same figures in ``make test-sim`` and ``make
    test-verilator``. With the false-lock step, ``_t1_s1`` gave the same
    figures in both, and ``_t1_s3`` in ``make test-sim``.
  * ``test:tracking_scen_false_lock_t4_s1``: the channel is still in
    PllStart at ``T`` = 20 when the step comes and is in Reentry 85 Hz off
    5 s after it. The lock-step check finds the RTL's set at epoch 7,096
    without PLL states where the model's has three, and two NCO words after
    it 2.5 and 1.5 Hz off, not traced. After the interval to epoch 8,236
    (Reentry, ``T`` = 20) the RTL has false lock set where the model's
    ``|F >>> Cf|`` reads 3,945 against the threshold of 4,096, not traced
    to a side. With the false-lock step, ``make test-sim`` gives Reentry
    105.79 Hz off 5 s after the step and no lock-step mismatch.
  * ``test:tracking_scen_false_lock_t20_s2``: no false lock is flagged after
    the step at ``T`` = 20, with no lock-step mismatch.
  * ``test:tracking_scen_weak_pilot_s3``: the L5 pilot at 25 dB-Hz started
    10 Hz off never claims phase lock and is lost at 7,672 ms, so four of
    its outcomes are unmet, and all eight channels have lock-step
    mismatches (4 to 155).
  * ``test:tracking_sec_sync`` starts every offset of the L5 pilot, E1-C and
    L5 data codes at 25 dB-Hz. Every offset declares secondary sync,
    aligned and within its bound (latest at 683, 812 and 683 ms), but 20
    of the 55 channels have lock-step mismatches (1 to 16), and the run
    stops at the runner's limit of 20 errors while it reports them.
  * ``test:tracking_reentry_hold``: lock-step mismatches only.
  * ``test:tracking_weak_start``: the channel at 25 dB-Hz enters PllStart at
    6,076 ms and is still there at the end, with phase lock in 11% of the
    last 2 s. The channels at 27 and 30 dB-Hz reach Adaptive and meet
    their checks. All three have lock-step mismatches (25, 18 and 11).
  * ``test:tracking_ramp_515_pilot``: the L5 pilot that falls back under a
    30 Hz step and 515 Hz/s for 2 s falls back at 3.07 s on 10 ms halves
    (``T`` = 20), re-enters at 4.18 s, falls back again at 6.44 s and is
    Lost at 7.40 s. The row's ``GAIN_CTRL`` is the testbench's 0x1 (a
    three-state entry set without an entry assist), not the reset value of
    the campaigns, where the L5 pilot under the ramp from 6 s ends in
    Adaptive in 100 of 100 trials. Why its fallback takes the longest
    half was not traced, and one lock-step flag mismatch (false lock at the
    interval to epoch 5,633) was not analysed.
  * ``test:tracking_gain_bandwidth``: every loop is within 3% of its
    ``BN``, and the row fails on one lock-step set mismatch. Its control
    words include a one-state fallback FLL, whose rule bandwidth is the
    Appendix A bandwidth, which the channel model does not have (it takes
    the two-state row's). Since the needed bandwidth of the half search
    follows the rule's, the model takes a longer half (``T`` 5, 10 or 20
    against the unit's 4 and 10 on GPS C/A at 33 dB-Hz).
  * ``test:tracking_sec_wrong_offset``: the row meets its own checks and
    fails on one lock-step set mismatch (at the interval to epoch 3,114 the
    unit's set has a three-state PLL where the model's has none), which
    appeared with the half search and the claim block and was not traced.
  * ``test:tracking_false_lock_step_l5_pilot``: the L5 pilot meets all ten
    outcomes of the false-lock step, and the lock unit's step and the
    update that takes it agree with the model. The row fails on 18
    lock-step NCO mismatches. The six that the log shows are in Adaptive
    at epochs 274 to 284, long before the step at epoch 1,050, and 0.012
    to 0.067 Hz off the model's. The log does not show the other twelve,
    and none was analysed. ``make test-sim`` and ``make test-verilator``
    give the same figures.
  * ``test:tracking_false_lock_step_t1_1s``: the step 1 s after Adaptive
    meets all ten outcomes, and the step and the update that takes it
    agree with the model. The row fails on one lock-step NCO mismatch at
    epoch 1,538, about 0.5 s after the step: the design's carrier word is
    0.0251 Hz from the model's, where the tolerance of that update is
    about 0.02 Hz and the update moved the word by 0.144 Hz. The rows
    beside it with the step at other times have none, and the mismatch
    was not analysed.

* The top-level false-lock rows run the filed case on 150-sample epochs
  that the lock and gain units count as 1 ms (see the false-lock step test
  in ``verification.rst``). In every row false lock is flagged, the NCO
  steps back by half a cycle per epoch (0.499995/T to 0.499999/T, within
  the specification's 2^-17) and the channel is first corrected 22 or 23
  epochs after the signal's step where it is in Adaptive at the step. The
  C/N0 stays between 47 and 61 dB-Hz and no fallback set is empty. The
  rows below fail on the state at epoch 5,000, because on these epochs the
  channel does not hold Adaptive for long with or without a step. The gain
  unit's loops are designed for 48,000-sample epochs, and here the NCO sits
  0.0004/T to 0.0010/T (130 to 320 Hz) off the carrier after pull-in and
  after the step alike, which the loops do not pull in. The claim is then
  lost every few hundred epochs, and the channel cycles through Fallback,
  Reentry and Adaptive. The ``_300`` row leaves Adaptive before its step.

  * ``test:sim/top_false_lock_step_300``: the channel leaves Adaptive 294
    epochs after reaching it, before the step (down), on the 0.0007/T left
    by pull-in. The false lock is flagged 388 epochs after the step, once
    the PLL runs again, and at epoch 5,000 the channel is in Fallback.
  * ``test:sim/top_false_lock_step_1000``: corrected 22 epochs after the
    step, the claim is lost 6 epochs later, and at epoch 5,000 the channel
    is in Reentry, 0.0008/T off.
  * ``test:sim/top_false_lock_step_reset_modes``: with the mode registers
    at reset, corrected 23 epochs after the step, and at epoch 5,000 in
    Fallback, 0.0008/T off, after losing the claim nine times.
  * ``test:sim/top_false_lock_step_values``: with the reference model
    following the channel, the dump of epoch 12 (sample 7,949, in PllStart
    before any step) differs in its full-epoch taps by a few LSB while its
    half-epoch prompt matches, and from sample 8,099 the dumps' sample
    indices fall one sample off the model's. No update was late
    (``UPDATE_LATE_COUNT`` 0, 118 cycles at most). The rate words at these
    epochs are about 10^5 times those of 1 ms epochs, and whether the
    model or the bank departs from the NCO specification was not found.

Weaknesses
----------

* ``top_false_lock_step_early`` passes because its channel happens to be
  in Adaptive at epoch 5,000 after losing the claim five times. The state
  at one epoch decides the row, as in the specification's campaign, so
  other noise can fail it without a fault.

* ``input_cond_dc_random`` never draws two gaps of one cycle in a row, so
  runs of three or more strobes in consecutive cycles are not checked.
* The input conditioning testbench drives one block, the same module
  that both bands use, so no test strobes the L5 chain in consecutive
  cycles.
* ``tracking_data_one_epoch_pb0`` and ``_pb1`` check that the gain unit
  sends pull-in sets with a running FLL, and that the channel leaves
  PullIn, which needs running FLL time, but not the FLL words of each set
  taken.
* With the ``FALSE_LOCK`` filter shift at 8 (not its reset value) the L5
  pilot at ``T`` = 1 and the E1 pilot at one 4 ms epoch, at 38 dB-Hz, are
  lost in 100 of 100 model trials after a 180-degree step, under the step
  and the earlier rules alike (``make campaign CAMPAIGNS=flfixlate
  SEEDS=100``). The presence test reads them absent before the strong flag
  comes, about 177 intervals after the step. At the reset shift both are
  corrected in every trial. GPS C/A at 33 dB-Hz with every coefficient row
  asking for ``T`` = 1 reaches Adaptive at that ``T`` in 28 of 100 trials,
  and the step corrects 11 of those (none under the earlier rule). The
  causes were not traced.
* The lock-step check predicts that a false-lock step is taken by the
  update after the interval that asked for it. In this testbench a
  channel's next dump comes at least 120 cycles after the last, later than
  the lock unit's step, so no row sends a step that arrives after the
  estimator has read the waiting step and must wait one more update. No
  row has an open-loop interval between a step and its update, a start or
  stop that drops a waiting step, a second step before the update, or a
  step of an old generation, so those rules of the loop engine are not
  exercised. The check does not look for steps of host channels.
* A step that the design and the model do not both make is paired over
  two intervals, and one of the design alone is then given to the model,
  so the NCO words of the update that took it can differ once more before
  the model follows.
* The lock-step check admits, for the first gain result after a status,
  the set of the whole status before, because the solve may have started
  before that status arrived. It does not check that the status then
  triggered a further solve. The strong false-lock flag, which no lock
  status word carries, is compared only where the last gain status agrees
  with the lock status word on ``false_lock``.
* The weak-start table of "Bounds of adaptive operation" was set on the
  model before the false-lock step and was not regenerated. The present
  model's bounds campaign (``make campaign CAMPAIGNS=bounds SEEDS=100``)
  reads GPS C/A at 25 dB-Hz in Adaptive at a raised ``T`` in 94% and 81%
  of trials against the table's 85% and 83%, the E1 pilot at 25 dB-Hz 91%
  and 89% against 98% and 92%, and some bounds differ by 0.5 to 1.5 s. The
  claim block and the half search leave every weak-start trial's outcome
  as the rules before them on the same seeds, but one E1 pilot trial at
  25 dB-Hz (``CAMPAIGNS=rulewide``).
* The open loop off the carrier claims phase lock in at most 0.33% of the
  intervals of a cell (``make campaign CAMPAIGNS=ruleclaim``, 300 trials),
  but single trials can claim more: at ``T`` = 1 ms, 30 dB-Hz and half of
  ``1/T`` 23 of 300 trials claim 1% or more of their own intervals, and up
  to 13 of 300 in other cells at ``T`` = 1 ms. The false-lock detector
  reads a loop half of ``1/T`` off only slowly there, because the
  discriminator's halves of 0.5 ms hold a power SNR of 0.5. The scenario
  rows meet the bound on their three seeds.
* ``adaptive_init`` of the tracking testbench writes ``GAIN_CTRL`` as 0x1,
  which sets ``enable`` but leaves ``start_pll`` at 3 and ``entry_fll`` at
  0 rather than their reset values of 2 and 2. Adaptive tests of tracking
  that do not write ``GAIN_CTRL`` themselves therefore run a three-state
  entry set without an entry assist. ``tracking_ramp_515`` writes the reset
  value with ``enable``. ``tracking_mode_sequence`` keeps 0x1 and runs 6 s,
  because the three-state entry set of its E1 pilot settles in 1.79 s and
  PllStart holds the channel that long.
* In a probe of ``tracking_mode_sequence`` with ``GAIN_CTRL`` at its reset
  value, the E1 pilot at 40 dB-Hz sat 36 to 54 degrees off the carrier for
  1 s in PllStart under the two-state entry set at ``T`` = 5 (20 ms) with
  its frequency error below 1 Hz. It claimed no lock within ``W_start``,
  fell back once and reached Adaptive through Reentry at 2.85 s. The
  lock-step check agreed with the model on every mode and NCO word of that
  channel, so the offset follows the model's loop. Its cause was not
  analysed.
* The gain unit ignores ``GAIN_CTRL.start_kalman``: the entry search is
  built for PIF sets only, and the specification says so. A one-state PLL
  is hold-tested as a two-state one with the floor ``F2``.
* Entry searches of 64 channels at once take up to 1.8 epochs at the reset
  values and up to 5.3 epochs when every candidate is tried
  (``gain_checks_hold``, ``gain_checks_budget``), past the one-epoch budget
  of the other solves.
* Some gain-unit checks were relaxed when the hold rules came in:
  ``gain_checks_hysteresis`` compares set counts with the model and checks
  ``T`` on every other trigger, ``gain_kalman`` reads iterations back for
  three states on the low-quality row only and accepts 0 or the limit in
  its limit case, ``gain_interval`` needs ``T`` of 100 rather than 200,
  ``gain_checks_limit`` runs at 45 dB-Hz with a limit of 8,
  ``gain_checks_startup`` lost its Kalman variants, ``gain_checks_sweep``
  no longer confirms the 15, 21 and 38 steps, and ``tb_gain`` does not
  check ``hold_o``.
* The presence level shares the meter's logarithm path, so it can be 2/16
  dB-Hz off, and it is clamped at 0 dB-Hz.
* ``lock_false_lock_step`` clears the claim hold of a false-lock step with a
  transition into PllStart only. The clear by a transition into Reentry is
  not driven in the lock unit's testbench.
* ``loop_false_lock_step`` forces its steps onto the nets from the lock unit
  to the waiting flops of ``lgn_track_sync``, and forces the flops'
  adaptive input for a channel that the loop engine and the lock unit see
  in host operation, so that the model can predict every update. The lock
  unit's own steps reach the loop engine only in the tracking tests. The
  cycle of the estimator's read is taken from ``step_take_o`` rather than
  from a figure of the specification, so the test checks that each step is
  applied exactly once on either side of that cycle, not which stage reads
  it.
* The lock-step check leaves out E1 and L5 data channels and does not judge
  the helper channel of ``tracking_jitter_gain``. Its tolerances are in the
  tracking test plan. A few code-word jumps of 0.4 to 0.8 chip/s and the
  model's C/N0 reading up to 1.4 dB-Hz below the RTL's on E1 pilots near
  24 dB-Hz were seen and not analysed. The scenario rows run the RTL and
  the model on the same signal but not on the same noise.
* The largest start error per C/N0 of the scenario rows (10 Hz at
  25 dB-Hz, 25 Hz at 27 and 30 dB-Hz) is the largest at which the model
  reaches a raised ``T`` in 90% of trials. The specification names no such
  figure of its own.
* Under the present rules the reference model keeps the ramp cases (100 of
  100 in Adaptive at 12 s for GPS C/A and the L5 pilot, ramp from 6 s and
  from the start) and re-enters at 30 dB-Hz in 99 of 100 (``make campaign
  CAMPAIGNS=rulewide``). The pull-in and fallback half search that does
  this has costs of its own on the same seeds:

  * Dip to 15 dB-Hz for 0.7 s, then 30 dB-Hz: 92 of 100 in Adaptive at
    15 s against 97 under the rules before (4 lost against 3). The
    fallback is solved while the meter still reads the signal before the
    dip, takes 5 ms halves, and they run on noise until the presence test
    reads the signal absent (22 Hz off after 100 ms in the trace of seed
    11).
  * Strong GPS C/A starts at 35 dB-Hz, 5 and 25 Hz off: 98 and 97 of 100 in
    Adaptive at 6 s against 100 and 100. The trials that miss are in
    Fallback at 6 s and were not traced. From 100 Hz off the same cell
    rises from 6 to 92.
  * With ``GAIN_CTRL.fallback_fll`` at 1 (not the reset value) the needed
    bandwidth follows the tiny Appendix A bandwidth of the one-state rule,
    so such a fallback takes 2 ms halves at nearly every C/N0. This was
    not run in a campaign.
  * A ``GAIN_FALLBACK_MIN`` with ``Hmin`` of 0 and ``GAIN_FALLBACK_HALF``
    above 0 leaves the search at a half of 0 for ever, which stops the gain
    unit for every channel. The specification gives no result for it, and
    nothing guards it (found by reasoning, as before the pull-in search).

  The rules traced before the half search, kept for the jerk case:

  * Jerk case: at 30 dB-Hz the FLL test with the jerk's stress term leaves
    no bandwidth on any half, so the pull-in coasts, its FLL time never
    grows and the channel is lost before the step. At 40 dB-Hz the
    two-state entry PLL of re-entry has no rate state and no assist (the
    stress term fails the assist test), and its rate error grows with the
    jerk until every re-entry fails. A three-state entry PLL
    (``start_pll`` = 3) keeps all 20 channels of a screen, though none is
    back in Adaptive at 12 s. No rule for 30 dB-Hz was tried.
* The notch filters' and FLL sums' products are written out as gates
  (``lgn_multiplier``). In a timing run of the unit netlists inside a
  wrapper of about the full build's size, outside the project, other notch
  paths (all from ``cfg_q``) went negative by up to 103 ps, which the full
  build did not show. Synthesis also reshaped a written-out Brent-Kung
  adder where its estimate left time.
* A one-state Kalman set is hold-tested at ``K1 / (4 Ti)``, as specified,
  and that bandwidth is so narrow that the oscillator terms of the reset
  words fail it at every C/N0. Every one of the 275 one-state Kalman hold
  tests of ``gain_checks_sweep`` failed, so with the reset words such a
  channel never runs its Kalman set in Adaptive and takes the entry
  search's or the fallback set instead. Only ``gain_checks_kalman``, with
  ``h0`` at 2^-113 and ``h-2`` at zero, reaches a one-state set that holds.
* Three of the mutant table's equivalence proofs hold for one set of
  parameters only: M85 (``lgn_lock`` at 64 channels, where the mutant's
  generate condition changes nothing, while at 24 channels it reads past
  the channel array) and M93 and M95 (``lgn_multiplier`` at its default
  16 by 16 bits, not at the widths of the notch filter and the FLL sums).
  ``make mutants-equiv`` was not run as one target on this release's RTL,
  and twelve of its fifteen rows were not proved again on it.
* The Verilator runs still compile the full top twice (``tb_top`` and
  ``tb_top_host``). A shared model of both benches, as the compact top now
  has, came to 184 MB of C++ with the top kept out of inlining, against
  117 MB for ``tb_top`` alone. Its compile with ``JOBS=2`` was killed for
  lack of memory on the loaded machine, so it was not measured or run. The
  compact top's shared model runs ``compact_records`` about 3% slower than
  the bench's own model, because its top is not inlined.
* ``times.txt`` holds times taken under load on a slower machine, so the
  runner's order of rows is not tuned to the present times. The known
  failure ``tracking_gain_limit_normal`` runs to its end before it
  reports.

* Continuity of the carrier at each change of mode, ``T`` or gain is
  asserted in the RTL, not checked against the reference model. The banks
  assert that a running slot's phase advances by exactly the frequency word
  of each pass and that frequency and rate integrate across aiding folds,
  and the loop engine asserts that no take of a gain set and no change of
  ``T`` or mode writes the estimator's phase, frequency or rate. Both hold
  in every test. The adaptive runs of tracking still bound consecutive NCO
  frequency words by 100 Hz, and the lock-step check of the RTL against the
  adaptive channel model is not built.
* Channel control and the measurement unit are laid out on dies sized for
  their 19,000 and 17,000 ports, with cells on 13% and 10% of the core. In
  the core these ports are wires between units, so the unit layouts of
  these two say nothing about their area.
* The port delays of a layout unit are budgets against the clock at one of
  its registers (20% of the period, and minimum delays of 20 ps at inputs
  and -70 ps at outputs), not delays taken from the neighbouring units'
  layouts.
* The capture gives the source's epoch start to one sample, which is 0.21
  L5 chip, and the offset is a whole number of samples, so a handover
  starts the target up to 0.32 chip off the L5 code. ``top_handover``
  started 0.15 chip off, and its 20 Hz DLL had pulled in only to 0.10 chip
  after 6 ms.
* The sync view gives the bit phase against the epoch field as it stands
  after the wraps that the loop engine has counted, and can be one wrap
  behind when the field reads 0 or 1. Channel control never starts a
  handover from a capture at those epochs and captures the next epoch
  instead (``a_start_after_wrap``, ``chan_handover_wrap``). The top-level
  handover tests do not reach an epoch wrap.
* The estimator's aiding rebase is exact only when aiding changes at most
  once per interval and its terms hold from the previous interval's last
  dump to the interval's last dump. Other changes leave a frequency error
  that the loop removes.
* The gain unit takes an aided jerk when it arrives, which is before the
  first dump with ``aid_on`` reaches the lock unit's status word, so the
  level check that the jerk starts still uses ``GAIN_JERK``. The aided jerk
  counts only from the level check that the status word with the new
  ``aid_on`` queues, up to about one epoch after the switch.
* A clean run of ``.ci/run`` (a fresh clone, an empty home folder, eight
  cores, nothing else running) took 20 min 28 s on this release, within
  the aim of about half an hour. The longest rows were ``top_adaptive_modes``
  (506 s) and ``top_cn0_weak`` (442 s) in the four-state simulator and
  ``top_cn0_weak`` (792 s) in Verilator. A profile of the top-level runs
  puts about 90% of their time in the design's own evaluation, so a faster
  front-end model would save under 1% and was not built.
* Re-entry at 30 dB-Hz is slow. In ``tracking_cn0_dip`` the channel falls
  back 0.28 s into the dip, enters Reentry 0.1 s after it and reaches
  Adaptive 2.84 s later. Its re-entry set is a three-state PLL at ``T`` =
  20 whose settling time is 1.79 s, so the re-entry hold is 448 ms. A
  floating-point model of the loop equations settled a Kalman re-entry loop
  within 21 ms at 40 dB-Hz where the 18 Hz PIF loop took 314 to 492 ms (the
  lock unit's design notes). The slow pole pair of the three-state PIF loop
  (damping 0.22) rings for most of a time constant, and at 30 dB-Hz the
  phase swings past the lock threshold. A hold of one settling time was
  tried first and failed the same test in the same way.
* ``top_adaptive_modes`` now runs 190 epochs, and its pass on this
  release's RTL comes from one run of the simulator started by hand, which
  took 29 minutes on a loaded machine. The run under the test runner
  restarted itself after an internal fault of the simulator and could not
  end within its 3,600 s limit, so it was stopped. The last CI run took
  2,782 s for 160 epochs, so under that load the row can reach its limit.
* ``tracking_adaptive_data`` and ``tracking_adaptive_pilot`` pass on the
  noise of their own channels. The other seeds that failed before the FLL
  assist and the false-lock exit (channels 9 and 11 for the data test, 7
  and 9 for the pilot test) were not run again.
* The channel model now holds the noise power between the meter's epoch
  counts, scores secondary offsets with the noise exponent, runs the
  secondary watch, sets secondary sync with the last slip, starts a new set
  only after the last epoch of a period and clamps the bandwidth of an
  FLL-only set, as the lock and gain units' specifications say. The bounds
  of adaptive operation in the lock unit's specification come from the
  campaigns of the model before these changes, and the campaigns were not
  run again beyond a build and a five-seed run of ``strong``.
* The specification leaves three points open that the lock-step check
  admits either way: whether a bit-sync declaration or watch clear changes
  the meter's bias in its own epoch (the RTL's C/N0 keeps the old bias
  there), which ``bn`` a Kalman set carries (the RTL sends 0, and the check
  does not compare it), and, for a lock unit declaration seen first in the
  dumps, when the model's sync settles (the model takes the first corrected
  dump, up to ``o - 1`` epochs before the RTL sets sync).
* In ``tracking_sec_wrong_offset`` the RTL's secondary watch cleared the
  moved offset one watch check (32 pairs) after the model's, and declared
  again 41 statuses after the model once the model waited for its slips.
  That is inside the check's lag of 40 statuses after the model's
  correction, and the cause of the later clear was not found.
* The lock-step check sees no hold results of the gain unit, so the model's
  hold state follows its own solve and can lead the RTL's by the solve
  time, which in the 64-channel tests spans many epochs.
* Adaptive operation is tested inside tracking on the correlation-domain
  plant with one fixed noise seed, mostly one or two channels per test,
  while the reference model's campaigns run 100 to 300 seeds per cell
  (``make campaign``, outside CI). The pending-set drops of adaptive
  operation are asserted in the loop engine (``a_take_generation``,
  ``a_take_mode``, ``a_take_t``). The adaptive tests run in the four-state
  simulator only.
* The jerk target is met at ``T`` = 1 ms only. At ``T`` = 20 ms
  (``BN T`` = 0.36) the host set whose noise bandwidth is on target
  (18.29 Hz, +1.59%) has a design bandwidth near 10.5 Hz, and so a ``Gr``
  that leaves a steady-state error of 78 degrees under 98 m/s³ in the linear
  loop. In ``tracking_jerk_20ms`` (``make test``) its phase error passes 90
  degrees at epoch 252 and the loop loses lock, so that row is reported only
  and gives no steady-state figure. A set with the 15.35 degrees at this
  ``T`` would need a noise bandwidth near 70 Hz and fail the 3% check.
* Under 98 m/s³ jerk with aiding off, the reference model loses every GPS
  C/A channel after a phase step at 30 and 40 dB-Hz under the present rules
  (``make campaign CAMPAIGNS=rulewide``). A looser FLL test saves 99% at
  40 dB-Hz but loses 8 to 49% of the weak starts. At 30 dB-Hz the channel
  never leaves PullIn, because the FLL test leaves no bandwidth, and at
  40 dB-Hz the two-state entry PLL cannot follow the growing rate (causes
  in the entry above).
* The adaptive paper's printed h-parameters of the high-quality oscillator
  give more phase noise than those of the low-quality one (h0 is 64 times
  larger). The campaigns use them as printed, and with them the hold test
  refuses the PLL at 26 dB-Hz on E1 and 23 dB-Hz on L5.
* The three-state start-up PLL at 50 Hz rings for about 100 ms on the
  frequency and rate errors that the pull-in FLL hands over, because the
  loop's slow pole pair has a damping of 0.22. With a two-state pull-in FLL
  the rate state can be 1,000 Hz/s off at 45 dB-Hz, and a one-state pull-in
  FLL at 10 Hz handed over 13 to 37 Hz of frequency error in
  ``top_adaptive_modes``. The reset ``GAIN_CTRL`` keeps the two-state
  pull-in, because ``tracking_ramp_515`` needs the rate that the pull-in
  loop learns (it failed with a one-state pull-in FLL in every probe), and
  starts with a two-state PLL without an assist. ``top_adaptive_modes``
  runs the reset control word with ``enable``.
* The start-up and re-entry loop was chosen on a scratch merge of the mode
  machine's re-entry state with the gain unit, with probe runs of four
  adaptive tests of tracking under several control words (the lock unit's
  design notes give the table). No control word passed
  ``tracking_cn0_dip``, whose channel re-enters at 30 dB-Hz and falls back
  again, and with Kalman entry sets one run ended 1,516 Hz off after a
  fallback at ``T`` = 20 (see the entry on fallback halves).
* In the same scratch merge ``tracking_gain_bandwidth`` failed its noise
  bandwidth check on two fallback sets at ``T`` = 20 near the low clamp of
  ``BN T`` (0.0012 and 0.0011, measured 5.08% and 3.19% above ``BN``). The
  fallback sets ran at one epoch before the fallback interval was fitted to
  sync, where the check passed. On this release all 29 loops of
  ``tracking_gain_bandwidth`` are within 3% (``make test-sim``), the nearest to the clamp being
  a two-state FLL at ``BN T`` = 0.0016 (+2.08%). No set at ``BN T`` =
  2^-10 was measured.
* A pull-in or fallback set after sync runs FLL halves of up to
  ``GAIN_FALLBACK_HALF`` (10 ms). The discriminator on halves of ``h``
  seconds is unambiguous only within 1/(2 h), 50 Hz at 10 ms. The half
  search takes shorter halves only where their FLL is as quiet as on the
  longest (from about 33 dB-Hz on GPS C/A at the q_a floor), so a weaker
  channel that falls back with a larger frequency error can still settle
  on an alias. Before sync, and with ``GAIN_FALLBACK_HALF`` at 0, the
  halves stay at half an epoch.
* The coefficient rows reset to Tables III and V, so a test that programs
  one row and means constant ``T`` and bandwidths must write the slope words
  too, as the tests of ``tb_tracking.sv`` that enable the gain unit do.
* The settling time of a Kalman set is taken at the PIF bandwidth of its
  row with the two-state constant. The Kalman loop's own poles were not
  computed.
* The C/N0 noise term assumes a small residual frequency error (0.1 dB low
  at 2.5 Hz on 4 ms epochs at 45 dB-Hz).
* The phase-lock detector's noise term is tested in the lock unit at one
  C/N0 and ``T`` (``lock_pld_noise``, four-state simulator only, because
  Verilator cannot force an input port). With the noise
  taken off, the filtered detector of a channel at a C/N0 T of 1 (30 dB-Hz
  at 1 ms) sits only 1.8 of its standard deviations below ``PLD_ON`` of
  0.3 when unlocked, so brief false claims are likely there. The holds of
  PllStart and Reentry cover them, which has been reasoned, not measured.
* Once the noise is taken off, the phase-lock detector has no margin where
  C/N0 T is small. In ``tracking_weak_slip`` on an earlier release a
  channel in Fallback at 20 dB-Hz that slipped 39 half cycles still claimed
  phase lock in 0.39 of the last 1.5 s, because its C/N0 sat at
  ``LOST_CN0``, the level that gates a claim. On this release
  (``make test-sim``) it slips 50 half cycles and claims no lock in that
  window, which does not show that the margin is there. A margin of part of
  the noise in the threshold was considered and not built.
* The failed re-entry count and its sync clear request are tested in the
  lock unit only (``lock_mode_timeout``), with no settling time on the
  intervals. ``lock_mode_settle`` checks the settle-scaled waits with a
  fixed settling time of 600 ms.
* Bit sync on a data component with a secondary code is declared only when
  the bit period equals the code length.
* A host ``CmdSecCorrect`` after a pilot's ``SyncClear`` does not lift the
  clear in tracking, because the lock unit sends no event for it, so the
  loop ignores the bank's flag until the next declaration. In host
  operation a pilot ``SyncClear`` under ``T`` above one epoch keeps the
  host's set running. No test covers either case.
* The mode machine's request to clear every sync (``sync_reset``, after
  ``REENTRY_FAILS`` failed re-entries) is checked in the lock unit only as
  the request (``lock_mode_timeout``). The epoch pipeline's answer to it (a
  ``SyncClear``, the cleared histogram and search) has not been run.
  Tracking takes ``SyncClear`` from the watches, which
  ``tracking_sec_wrong_offset`` and ``tracking_bit_wrong_phase`` run.
* Every Kalman set is solved by the doubling recursion from zero, in at
  most 15 steps for three states, 21 for two and 38 for one over the range
  that ``gain_checks_sweep`` covers. Two- and one-state solves at a C/N0
  near 0 with ``T`` of one epoch take the most steps, and 64 of them at once
  would take about 480,000 and 850,000 cycles by the cycles per step, over
  the one-epoch budget. That was not measured. With ``GAIN_QA_FLOOR`` at
  its smallest value (2^-24) a one-state solve can take 47 steps in real
  arithmetic, one short of the limit, and the unit was not run there.
* The gain unit computes q_a with the T of the last set it sent. A set that
  the pending slot drops leaves that T in use until the next set.
* A level check that moves every channel's q_a level in one epoch could
  exceed the one-epoch budget of the gain unit. It has not been measured.
* Every unit must answer a register access within 64 cycles. The sequencer
  and both slaves are proved to answer every access within 64 cycles when
  the units keep that bound, but the units' own bound is asserted in
  simulation only, and there is no time-out, so a unit that broke the bound
  would still hold the register slave.
* ``NOTCH_FREQ`` is one snapshot of the filter's zero and carries its
  jitter. Software should average several reads.
* ``notch_jump`` and ``notch_close`` run with pole and step settings of 6,
  because at the reset settings of 8 they drift further from the model.
* Only the L1 instance of input conditioning is tested at unit level. The L5
  instance is the same module at another register base.
* The code RAM grants in the cycle of the request, so request to grant is a
  combinational path through the arbiter.
* The macro simulation models corrupt the array on an unknown address or
  write enable, and no test drives that case.
* A memory-code start that waits for its code words is tested with one
  channel whose words arrive one sample late (``top_mem_start_late``). A
  start that waits many samples, as when several banks start at once, is
  not tested.
* Channel control counts a channel as idle only when the bank shows the idle
  state and the generation of the last command it issued. The handover's
  start writes its new generation into channel control's record, so the rule
  holds for it too.
* Aiding records and handover commands leave channel control only in cycles
  without a register access in progress, and hold off the next access. The
  bound of 15 cycles per record under register traffic is measured in
  channel control's own testbench (``chan_aid_timing``), not at the top
  level.
* A late handover start begins at chip 0 on a later sample, so its code is
  off the signal by the lateness. The specification gives the minimum
  offset that avoids it (128 samples for targets that read the code RAM).
  The target's code also starts up to one sample late against the source's
  epoch boundary, because ``s`` and ``HANDOVER_OFFSET`` are whole samples.
* The four constant scalers of channel control (two for aiding records, two
  for the handover) are separate, about 3,400 flops together. They met the
  clock in a synthesis of ``lgn_chan_ctrl`` alone. The full top has not been
  synthesized with them.
* The estimator leaves out the change of NCO rate over the 80 samples
  between the dump and the apply sample (below 10^-3 Hz at the specified
  dynamics).
* A closed loop is specified for intervals, and so epochs, of at least 80
  samples only. Shorter epochs are legal (a ``CODE_LEN`` of 8 at 0.25
  chips/sample gives 32 samples), but an update can then be replaced by the
  next one before its apply sample and never reach the NCO. No test runs a
  closed loop on such epochs.
* The banks must present their measurement shadows within 32 cycles of the
  measurement sample. Only the top-level record tests run the measurement
  unit against the bank RTL.
* The drop counters at saturation and ``READ_PTR`` writes while the ring is
  wrapped are tested in the measurement unit's own testbench only.
  ``MEAS_OVERRUN_COUNT`` is not driven to saturation, which takes 65,535
  measurement periods, and no test clears a counter in the cycle of an
  event.
* ``top_cmd_epoch_edge`` lands starts, stops and host corrections on
  epoch ends of one channel. It finds the sample a command lands on from the
  command on the core's command stream and the bank's command timing in the
  design description. Its commands all arrive at one phase of the slot
  count, which never puts the pass of the last sample of an epoch among the
  passes a stop discards. The other top-level tests keep commands 40 samples
  from epoch ends.
* No test checks that the command of a ``COMMAND`` write is on the bank's
  port in the cycle in which the write's answer is given, as the channel
  registers state for both builds.
* ``top_notch_sweep_off`` checks the slip and the loss of phase lock in
  ``LOCK_EVENTS`` and in the records' lock status word, but not the mode
  machine's fall back to Fallback. Its channel runs on host gain sets, as
  ``top_notch_sweep`` does, and the lock unit runs the mode machine only
  for channels in adaptive operation. An adaptive sweep needs the 1 ms
  epochs of ``top_adaptive_modes`` and 400 of them, 16 times the run of the
  63-chip scenario, so no test sweeps a tone across an adaptive channel.
* The coverage harness has run the discriminator testbench, the lock
  testbench (where the known failing ``lock_cn0`` wrote its database,
  reported ``TEST FAILED`` and exited with 1) and the top-level Verilator
  rows ``top_acq_memory``, ``top_acq_memory_weak`` and
  ``top_acq_no_signal``, which passed. The other rows of the Verilator
  lists have not run under it yet.
* ``top_acq_if0``, the full 20 ms capture and search at the top level, takes
  about five minutes and runs only in ``make test-long``, outside CI. The
  21-bin C/A budget is measured at unit level by ``acq_full_ca``.
* The formal proofs leave out the following, which only simulation checks:
  the units at their built sizes (the FIFO proof has ``Depth`` 4, the aiding
  receiver ``Depth`` 2, the dump arbiter two banks of depth 2), the dump
  fields the arbiter proof holds at zero, the aiding receiver's
  ``AID_ACCEPT_COUNT``, ``AID_IDLE_COUNT`` and ``AID_STATUS`` registers, the
  units' own concurrent assertions, which the proofs compile out, and the
  asynchronous timing of reset, which the proofs model as taking effect
  within the cycle. The arbiter's progress bound holds for cycles in which
  tracking takes a dump when offered. A dump held back by tracking
  indefinitely is not covered.
* The newer proofs leave out the following. The record FIFO is proved with
  two records and the ring writer with rings of two to four records at a
  fixed base and size. Neither proof checks the record data, only the slots
  and lines it goes to, and the ring writer's data channel is left free, so
  the burst length and ``wlast`` rest on the FIFO proof and the unit tests.
  The register proofs take the units as free inputs that keep the answer
  bound. The code RAM proof cuts the RAM out and bounds one port's wait, not
  a channel's refill through its bank (see the code RAM proof in
  ``verification.rst``). The APB slave's checker is bound in no testbench.
* In Verilator, two calls of the lock testbench's command task in
  successive cycles lost the second command, which the four-state simulator
  took. ``lock_gen_flight`` waits a cycle between them, and ``stop_all`` of
  the C/N0 tests still issues commands back to back.
