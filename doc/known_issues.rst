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
  checker holds in the bank unit tests. One property has no proof: that a
  write-back, gain set or update of an old generation never lands in a
  restarted channel. The loop engine, the lock unit and the gain unit each
  have a generation checker (``lgn_loop_gen_props``, ``lgn_lock_gen_props``
  and ``lgn_gain_gen_props``), bound in their own testbenches in both
  simulators, and the loop engine's is also bound in the tracking
  testbench. None has a proof. A PDR proof of the loop engine at two
  channels, with every input free, was stopped by its 900 s time-out after
  six minutes of search at frame 89 on a loaded machine, and it is not in
  ``make formal``.
* The bank's slot isolation proof trusts the code RAM response tag. Which
  slot a refill is requested for, and that the response names that slot, is
  not proved, so a refill is taken to belong to the slot in its tag. The
  proof covers which entries change, not the values written.
* The proofs run close to their time-out on a busy machine. With a load
  average near 50 on eight cores, ``make formal`` took 1,795 s with
  ``JOBS=2``, and its slowest tasks took up to 792 s of their 900 s. The
  dump arbiter's ``order`` and ``overflow`` tasks now close at induction
  depth 3 in 346 s and 206 s (load near 10) since the FIFOs moved into
  register files. A time-out fails the step.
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
* The tracking unit of ``make pnr`` (with the gain and lock units) was laid
  out and its routed netlist checked on the RTL before the lock, mode and
  gain changes of the last two releases, and channel control was laid out
  before its split into the record store, access decoder and command issue.
  Neither has been laid out again (tracking takes about 80 minutes). The
  unit netlists of ``make equiv`` for the gain, lock, mode, loop, channel
  control and dump arbiter units were not proved again on the present RTL
  either, and the ``lgn_dump_arb`` row of ``tools/README.rst`` is from the
  flop FIFOs.
* ``make equiv`` proves unit netlists, and ``make equiv-routed`` the routed
  netlists of the layout units. The netlist of a full top is not proved
  (see ``tools/README.rst``). Six of the seven routed netlists are proved.
  That of ``tracking`` (404,438 cells) had no answer within a budget of 1,200 s
  with one thread (118,653 compare points undecided) and is not proved. It
  has not been run with a larger budget.
* ``lgn_tracking`` at 24 channels, a row of the compact build in ``make
  equiv``, had no answer after 2,340 s of its 3,600 s budget and was
  stopped, so it is not proved.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - State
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
     - Missed after synthesis of the full build on this release's RTL
       (``make synth``, 1,541,702 cells, every per-bank copy kept) by
       40.5 ps on the gain unit's request pick (``last_q`` to ``pick_q`` in
       ``lgn_gain.sv``), 36.6 ps on a product register of the L5 band's first
       notch filter (``mul_a_q`` to ``prod_q``, a multiply from registered
       operands) and 6.3 ps on an FLL product of the loop engine's epoch sums
       (``scaled2_q`` to ``part_iq_q`` in ``lgn_sum_fll.sv``). The lock unit's
       epoch pipeline follows at +16.8 ps and its mode machine at +38.5 ps.
       The RTL before this release met the clock with +17.9 ps, and none of
       the three paths was mended: the full build was synthesized once, at
       the end. Synthesized alone, the lock unit gives +46.5 ps, the gain
       unit +54.6 ps, the dump arbiter +227.4 ps and the notch pair
       +98.5 ps, and the compact build (by ``make gates``) +28.7 ps, so
       builds of nearly the same RTL still move the slack of unchanged paths
       by up to about 60 ps. After routing, the seven layout units of
       ``make pnr`` met the clock at both corners, but on older RTL (see the
       layout section of the verification notes), and the full build is not
       laid out as one block
   * - 90% of the lines and 90% of the branches of the RTL in Verilator
     - Met with 98.4% of the lines and 95.6% of the branches, and 37 of 37
       cover points hit with nothing excluded, over the 205 databases of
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
* ``test:tracking_sec_sync`` starts every offset of the L5 pilot, E1-C and
  L5 data codes at 25 dB-Hz in adaptive operation from reset values. The
  channels stay in PullIn (``PLL_CN0`` resets to 31 dB-Hz), and in the last
  ``make ci`` none of the 20 L5 pilot offsets and three of the E1-C offsets
  had declared secondary sync after 1 s, when the run stopped at its error
  limit. On the lock unit alone, with a steady carrier,
  ``lock_sec_sync_weak`` declares every offset of these codes within 0.8 s,
  so the pull-in loop's frequency noise is the likely cause. The host
  correction case (``tracking_sec_sync_host``) passes.
  The rules of the entry-loop review that this scenario needs (the hold
  test with its C/N0·T floors, coasting, signal presence, the forced
  assist under false lock and the detector's margin) were chosen on the
  reference model's campaigns (``make campaign``, tables in the lock
  unit's design notes) but are not yet in the specification or the RTL.
* ``test:tracking_weak_start`` starts GPS C/A 1 Hz off at 25, 27 and
  30 dB-Hz. The 25 and 27 dB-Hz channels are lost after 1.26 and 1.37 s
  in PullIn and then run 12 and 34 kHz off, and the 30 dB-Hz channel never
  leaves PullIn and ends 67 Hz off. While the carrier is over 50 Hz off the
  lock status word still claims phase lock in 10% of the epochs at
  30 dB-Hz (0% and 1% at 25 and 27 dB-Hz, where C/N0 falls below
  ``LOST_CN0``). With the noise term subtracted, the power term of a prompt
  without signal has a mean near zero, so ``D_on`` takes a random sign
  whenever C/N0 still reads above ``LOST_CN0``.
  The rules of the entry-loop review that this scenario needs (the hold
  test with its C/N0·T floors, coasting, signal presence, the forced
  assist under false lock and the detector's margin) were chosen on the
  reference model's campaigns (``make campaign``, tables in the lock
  unit's design notes) but are not yet in the specification or the RTL.
* ``test:tracking_weak_slip`` drops a channel in Adaptive at 40 dB-Hz to
  20 dB-Hz. The loop slips 39 half cycles in the last 1.5 s and the channel
  is in Fallback, but phase lock is claimed in 39% of those epochs, for the
  same reason.
  The rules of the entry-loop review that this scenario needs (the hold
  test with its C/N0·T floors, coasting, signal presence, the forced
  assist under false lock and the detector's margin) were chosen on the
  reference model's campaigns (``make campaign``, tables in the lock
  unit's design notes) but are not yet in the specification or the RTL.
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
* ``test:top_adaptive_modes`` passed before this release, with its own
  ``GAIN_CTRL`` (a one-state pull-in FLL and a two-state start-up PLL) and
  the single pull-in wait of ``PULLIN_TIME``, and now fails. It runs a C/A
  and an E1 channel at 45 dB-Hz for 175 ms with the reset ``GAIN_CTRL`` and
  the enable. Both channels read C/N0 within 0.2 dB but stay in PullIn for
  the whole run, because the pull-in wait now follows the settling time of
  the reset two-state pull-in FLL at the 12 Hz of the pull-in table (about
  190 ms), which is longer than the run. The test was not run again with a
  longer scenario or a one-state pull-in FLL, because one run takes about
  37 minutes of the four-state simulator.
  Under the present specification its waits add up to at least about
  232 ms (the pull-in wait of about 187 ms and the start-up hold of about
  45 ms), past the 160 epochs in which the test expects Adaptive.
* ``test:tracking_weak_adaptive`` (30 dB-Hz falling to 25 dB-Hz over 12 s)
  stays in PullIn until it is lost at 3.56 s, because ``PLL_CN0``
  (31 dB-Hz) is above its C/N0, so ``T`` never rises. A probe with ``PLL_CN0`` at 26 dB-Hz entered PllStart at
  257 ms, claimed no lock within the 1 s start-up time-out and was lost at
  2.02 s, so the reset value was not changed.
  The rules of the entry-loop review that this scenario needs (the hold
  test with its C/N0·T floors, coasting, signal presence, the forced
  assist under false lock and the detector's margin) were chosen on the
  reference model's campaigns (``make campaign``, tables in the lock
  unit's design notes) but are not yet in the specification or the RTL.
* ``test:tracking_cn0_dip`` (GPS C/A at 40 dB-Hz, 0.7 s at 15 dB-Hz, then
  30 dB-Hz) enters Reentry 1.9 s after the dip and is still there at the end
  of the run, 4 s later, 2.0 Hz off with ``T`` of 5, so it neither claims
  lock nor times out into Fallback. The probes of the start-up and re-entry
  loop in the lock unit's design notes found no control word under which
  this test passes.
  The rules of the entry-loop review that this scenario needs (the hold
  test with its C/N0·T floors, coasting, signal presence, the forced
  assist under false lock and the detector's margin) were chosen on the
  reference model's campaigns (``make campaign``, tables in the lock
  unit's design notes) but are not yet in the specification or the RTL.
* ``test:tracking_ramp_515_pilot`` runs an L5 pilot in Adaptive at
  40 dB-Hz into a 30 Hz step and 515 Hz/s for 2 s. It falls back at 3.11 s,
  runs the Fallback FLL at up to 20 epochs, and is lost at 5.34 s, 1,262 Hz
  off at the end.
  The rules of the entry-loop review that this scenario needs (the hold
  test with its C/N0·T floors, coasting, signal presence, the forced
  assist under false lock and the detector's margin) were chosen on the
  reference model's campaigns (``make campaign``, tables in the lock
  unit's design notes) but are not yet in the specification or the RTL.
* ``test:tracking_gain_bandwidth`` failed before the re-entry state on its
  update-step check. All 22 loops that it measured were within 3% of their
  ``BN``, but the NCO frequency of channel 2 (GPS C/A at 39 dB-Hz) stepped
  by 100.93 Hz between two updates, over the 100 Hz bound of the adaptive
  checks, and that channel ended lost. A probe of that channel found its
  start-up PLL (three states, 50 Hz, two-state FLL assist) with phase
  outputs of about +70 and -70 degrees on successive 1 ms updates, near the
  90-degree null of the two-quadrant discriminator, so the proportional
  term flips by 50 to 75 Hz at every update. Under the second control word
  of the test (``GAIN_CTRL`` = 0x1121) the channel then cycled between
  Adaptive and Fallback, showed FLL outputs of 0.2 to 0.28 cycle per half,
  several times their noise, and was lost at 39 dB-Hz. The cause is the
  start-up FLL assist that the test's first two control words select
  (``start_fll`` of 2 and 1) on the 0.5 ms halves of a one-epoch set, whose
  frequency noise holds the 50 Hz PLL near 90 degrees (the lock unit's
  design notes give the model and the probe). With ``start_fll`` of 0 in
  those words the test passed in a probe (25 loops within 3%, largest step
  69.5 Hz). The one-epoch start-up set still accepts that assist. With the
  gain unit's start-up and re-entry sets at the adaptive ``T`` and ``BN``
  the largest step is 88.5 Hz and no channel is lost, and the test now
  fails only on two Fallback FLL sets at ``T`` = 20 whose measured noise
  bandwidth is 4.1% and 3.1% above their ``BN`` of 0.066 and 0.059 Hz
  (43 of 45 loops within 3%). In the last run of the present RTL it failed
  on one such set (``BN`` 0.059 Hz, 5.08% above), with 42 loops within 3%.
* ``test:tracking_gain_limit_normal`` runs all 64 channels in adaptive
  operation on Kalman gains (GPS C/A, E1 pilot, L5 pilot and L5 data at 25
  to 50 dB-Hz, each C/N0 moved by 4 dB and back) and checks that no solve
  stops at its iteration limit. In the four-state simulator the run ends
  with ``GAIN_LIMIT_COUNT`` at 0, no limit pulse and no limit flag over 330
  repeated Kalman sets on 37 adaptive channels, but fails one check of the
  adaptive runs: the NCO frequency of channel 8 (an L5 pilot at
  28.2 dB-Hz, which enters PllStart at 2.67 s and is lost at 4.61 s) steps
  by 181.65 Hz between two updates, over the 100 Hz bound. Verilator stops
  at that check, before the limit checks. It is the weak-signal start of
  the failing adaptive tests above.

Weaknesses
----------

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
* The port delays of a layout unit are budgets (20% of the period, 20 ps
  hold) against the clock at one of its registers, not delays taken from
  the neighbouring units' layouts.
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
* CI misses its aim of about half an hour. A clean run of ``.ci/run``
  (``env -i PATH="$PATH" HOME=<empty folder> CI=true TERM=dumb bash
  .ci/run`` on a fresh clone, eight cores, nothing else running) with all
  six steps took 34 min 51 s, against 44 min 24 s before the runner gave
  the long rows priority and every row a time. The four-state runs of
  ``top_adaptive_modes`` (1,170 s) and ``top_cn0_weak`` (997 s) set the
  floor. A profile of the top-level runs puts about 90% of their time in
  the design's own evaluation (the six idle correlator banks alone make 38%
  of the value changes), so a faster front-end model would save under 1%
  and was not built.
* Re-entry at 40 dB-Hz now holds (``tracking_reentry_hold`` passes), but
  re-entry at 30 dB-Hz after a dip does not complete. In
  ``tracking_cn0_dip`` the channel enters Reentry at 4.98 s, runs the gain
  unit's re-entry set at ``T`` = 4 to 5 whose settling time is about 1.9 s,
  claims lock only in stretches shorter than the re-entry hold (a quarter
  of that), and ends in Reentry 2.03 Hz off against the 2 Hz limit. A
  floating-point model of the loop equations settled a Kalman re-entry loop
  within 21 ms at 40 dB-Hz where the 18 Hz PIF loop took 314 to 492 ms (the
  lock unit's design notes). The slow pole pair of the three-state PIF loop
  (damping 0.22) rings for most of a time constant, and at 30 dB-Hz the
  phase swings past the lock threshold. A hold of one settling time was
  tried first and failed the same test in the same way.
* ``top_adaptive_modes`` was not run to its end on the merged design. Two
  runs were started on a loaded machine and had reached 31 ms of simulated
  time after 30 minutes, so they were stopped.
* ``tracking_adaptive_data`` and ``tracking_adaptive_pilot`` pass on the
  noise of their own channels. The other seeds that failed before the FLL
  assist and the false-lock exit (channels 9 and 11 for the data test, 7
  and 9 for the pilot test) were not run again.
* Adaptive operation is tested inside tracking on the correlation-domain
  plant with one fixed noise seed, mostly one or two channels per test,
  while the reference model's campaigns run 100 to 300 seeds per cell
  (``make campaign``, outside CI). The pending-set drops of adaptive
  operation are asserted in the loop engine (``a_take_generation``,
  ``a_take_mode``, ``a_take_t``). The adaptive tests run in the four-state
  simulator only.
* The reference model's campaigns propose the mode rules of the entry-loop
  review (``HOLD_MARGIN``, ``HOLD_FLOOR``, ``PLD_SIGMA``, the forced
  assist under false lock, ``FALLBACK_HALF_MIN``, signal presence and the
  FLL and assist tests, with false lock taken on filtered half products).
  None of them is in the specification or the RTL yet, and the RTL has no
  lock-step check against the model.
* Under 98 m/s³ jerk with aiding off, the reference model loses every GPS
  C/A channel after a phase step at 30 and 40 dB-Hz with the proposed rules
  (``make campaign``, the jerk campaign). A looser FLL test saves 99% at
  40 dB-Hz but loses 8 to 49% of the weak starts.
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
  programs its own control word and was not run with the reset one.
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
  sync, where the check passed. The PIF correction of the FLL forms near
  ``BN T`` = 2^-10 has not been measured again.
* A fallback set after sync runs FLL halves of up to ``GAIN_FALLBACK_HALF``
  (10 ms). The discriminator on halves of ``h`` seconds is unambiguous only
  within 1/(2 h), 50 Hz at 10 ms, so a channel that falls back with a larger
  frequency error can settle on an alias. Before sync, and with
  ``GAIN_FALLBACK_HALF`` at 0, the halves stay at half an epoch.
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
  C/N0 T is small. In ``tracking_weak_slip`` a channel in Fallback at
  20 dB-Hz that slipped 39 half cycles still claimed phase lock in 0.39 of
  the last 1.5 s, because its C/N0 sat at ``LOST_CN0``, the level that gates
  a claim. A margin of part of the noise in the threshold was considered
  and not built.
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
* The compact build's elaboration check reports reads of 24-entry
  per-channel arrays with 5-bit channel indices (SV-276 warnings) in the
  lock unit's wrapper (``lgn_lock.sv``) and its interval pipeline
  (``lgn_mode.sv``). Channel control, the dump arbiter, the gain unit, the
  lock unit's epoch pipeline and registers, the loop engine, the tracking
  registers and sync, and the record builder read through views of 2^n
  entries that are zero past the last channel. Channel numbers of 24 and
  above never reach the two remaining reads, because the register block
  refuses those channels, but the netlist would give any value there.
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
* The per-bank copies of the sample bus and of the command and update
  broadcasts are equivalent registers that synthesis must not merge. This
  has not been checked in the netlist.
* The estimator leaves out the change of NCO rate over the 80 samples
  between the dump and the apply sample (below 10^-3 Hz at the specified
  dynamics).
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
  bank's command timing in the design description, because the interface
  does not give the cycles from a register write to the bank. Its commands all
  arrive at one phase of the slot count, which never puts the pass of the
  last sample of an epoch among the passes a stop discards. The other
  top-level tests keep commands 40 samples from epoch ends.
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
