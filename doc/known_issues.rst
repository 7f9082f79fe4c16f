Known issues
============

This list holds the features that are not built yet, the targets that are
not met or not measured, the tests that fail, and the weaknesses found by
reasoning or probing. A test named here as ``test:NAME`` still runs in CI
and is reported, but its failure does not fail the run.

Features not built yet
----------------------

* Every unit now runs at the top level, so coverage, formal proofs and the
  full mutant set are due in CI. None of them is in ``make ci`` yet.
* ``make coverage`` is built but is not part of ``make ci``. Its last run
  met the 90% target on lines and branches, but the step exits with 1,
  because the three known failing C/N0 tests of the lock unit end in
  ``$stop`` and write no coverage database.
* ``make formal`` is not part of ``make ci`` yet. It proves the FIFO, the
  aiding receiver, the dump arbiter, the record FIFO, the DMA ring writer,
  the code RAM arbiter and the register sequencer with both slaves (see the
  formal proofs in ``verification.rst``). The slot isolation job of a
  correlator bank (``lgn_corr_bank``, tasks ``full``, ``cut`` and
  ``stores``) is in ``make formal``, but none of its tasks closed within
  its time limit, so the step fails. After two attempts (PDR and
  k-induction) PDR proved the write-back slot relation, the per-slot flags
  and the pending store one property at a time, but not the context, code
  generator state, code step, configuration or code frequency slot. A
  smaller model of each array's write logic on its own was not built. The
  checker holds in the bank unit tests. One property has no proof: that a
  write-back, gain set or update of an old generation never lands in a
  restarted channel (the rows of the loop engine, the lock rows and the
  gain unit's pending slot). The generation checks were written for the
  loop engine's outputs only (``lgn_loop_gen_props``), and they hold in the loop
  unit tests but have no proof. A PDR proof of the loop engine at two
  channels, with every input free, was stopped by its 900 s time-out after
  six minutes of search at frame 89, the rest having gone to building the
  model on a loaded machine, and it is not in ``make formal``. The lock and
  gain units have no generation checker.
* The bank's slot isolation proof trusts the code RAM response tag. Which
  slot a refill is requested for, and that the response names that slot, is
  not proved, so a refill is taken to belong to the slot in its tag. The
  proof covers which entries change, not the values written.
* The proofs run close to their time-out on a busy machine. With a load
  average near 50 on eight cores, ``make formal`` took 1,795 s with
  ``JOBS=2``, and its slowest tasks took up to 792 s of their 900 s. A time-out
  fails the step.
* The mutant run (``make mutants``) is not in ``make ci`` yet. It runs every
  row of the table, the notch unit included.
* Place and route (``make pnr``) has not been run. The acquisition engine in
  particular has not been placed: the tail of its noncoherent ring runs from
  lane 0 to lane 511 and needs the lanes folded in placement.
* ``make eqcheck`` was run on the merged RTL and proves unit netlists only.
  The compact build's units with 24 channels and its input conditioning
  without notch filters are not in its list, and the netlist of a full top
  is not proved (see ``tools/README.rst``).

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - State
   * - C/N0 within 1 dB from 25 to 45 dB-Hz after 1 s
     - Missed after two attempts. On the lock unit alone
       (``lock_cn0_stats``, ``make test``) every estimate from 35 to
       45 dB-Hz is within 1 dB on GPS C/A, E1-B, E1-C, the L5 pilot and L5
       data. At 30 dB-Hz one channel of 20 is 1.06 dB off on E1-C and on
       the L5 pilot. At 25 dB-Hz the RMS errors are 0.37 dB (GPS C/A),
       0.63 dB (E1-B), 0.59 dB (E1-C), 0.84 dB (L5 pilot) and 0.68 dB (L5
       data), with 15 to 18 of 20 channels within 1 dB on all but GPS C/A.
       Inside tracking (``tracking_cn0_target``) 23 of 25 figures are within
       1 dB, and the E1 pilot before secondary sync (-1.63 dB) and the L5
       pilot (-1.19 dB) at 25 dB-Hz miss. The half product used without
       secondary sync is within 0.08 dB of the Cramer-Rao bound of its
       inputs, which is itself 0.56 dB (E1) and 0.77 dB (L5) at 25 dB-Hz, so
       no estimator of that kind meets the target there in every channel
       while the sign can change every epoch (E1-B, and the pilots and L5
       data before secondary sync). The derivation is in the lock unit's
       design notes
   * - 1-sigma phase jitter at 30 dB-Hz within 0.5 degrees of the
       floating-point model
     - Met, with a host set (6.1054 degrees against 6.1057,
       ``tracking_jitter_30dbhz``) and with a gain-unit set (5.7178 degrees
       against 5.7181, ``tracking_jitter_gain``), ``make test``
   * - 384 MHz at the ASAP7 slow corner
     - Missed by 23.7 ps after synthesis of the full build with the aiding
       and handover logic (``make synth``), with 15 failing endpoints, all
       in a multiplier stage of the L5 band's notch filter pair
       (``step_q`` to ``prod_q``). Every other unit has +55.6 ps or more.
       The first synthesis of this RTL missed by 42.7 ps in stage 2 of the
       gain unit's floating-point pipeline and by 18.8 ps in the lock
       unit's epoch pipeline. Both stages were restructured (+120.7 ps and
       +62.5 ps after the change), and the notch path, whose RTL did not
       change, then came out at -23.7 ps where it had +37.9 ps before. The
       slack of unchanged paths moves by up to about 60 ps between builds
       of nearly the same RTL (earlier builds gave +97.1, +66.7, +42.5 and
       +14.9 ps). One bank on its own meets the clock with +44.1 ps
       (``make synth TOP=bank``). Place and route has not been run, so the
       figures leave out real wires and the clock tree, and hold has not
       been timed
   * - 90% of the lines and 90% of the branches of the RTL in Verilator
     - Met with 98.5% of the lines and 95.2% of the branches, and 32 of 34
       cover points hit (``make coverage``, all 178 rows of the Verilator
       lists, nothing excluded). ``lock_cn0``, ``lock_cn0_presync`` and
       ``lock_cn0_stats`` stop with an error, so Verilator writes no
       database for them and their hits are not counted. Counting them can
       only raise the figures. The ten least covered files are listed in
       the verification notes

Failing tests
-------------

* ``test:lock_cn0_stats`` requires every one of 20 estimates per kind and
  level to be within 1 dB after 1 s, and fails at 25 dB-Hz and in one
  channel of E1-C and of the L5 pilot at 30 dB-Hz, as given under Targets.
* ``test:lock_cn0`` and ``test:lock_cn0_presync`` check one estimate per
  signal kind and level against the same 1 dB. Both pass in the four-state
  simulator. In Verilator, whose random sequence differs, the L5 data
  estimate at 25 dB-Hz is off by -2.25 dB and -1.06 dB, within the spread
  given under Targets.
* ``test:tracking_cn0_target`` misses 1 dB at 25 dB-Hz where the half
  product is used (E1 pilot before secondary sync -1.63 dB, L5 pilot
  -1.19 dB). The other 23 figures are within 0.75 dB.
* ``test:top_notch_sweep_off`` is the comparison run of ``top_notch_sweep``
  with the notch filters off. The swept tone breaks phase lock (40.5 degrees
  rms, the carrier count 1.2 cycles off), which is the outcome the run
  reports, so its lock checks fail by design of the comparison.
* ``test:tracking_weak_adaptive`` starts a channel at 30 dB-Hz. The pull-in
  FLL at one epoch (0.5 ms halves, 10 Hz) is below its threshold there.
  With ``sigma2`` of the gain unit's one-state FLL at 30 dB-Hz (about
  4 x 10^5 Hz^2) a 10 Hz loop updated every 1 ms carries about 90 Hz rms of
  frequency noise. In the failing run it ran 174 Hz off with a rate of
  -1,950 Hz/s within 240 ms, PllStart never claimed lock, and the channel
  went to Fallback and was lost, so ``T`` never rose. Probes with a
  pull-in bandwidth of 2 or 3 Hz passed the test, but only through
  Fallback, because the start-up PLL at 30 dB-Hz sits at the 0.30
  threshold of ``PLD_ON`` and never claimed lock. At 3 Hz ``tracking_boost``
  and ``tracking_jerk_gain`` failed, because the pull-in loop no longer
  follows their dynamics, and ``tracking_cn0_dip`` failed as well. A pull-in bandwidth that follows
  C/N0, or a longer FLL segment at low C/N0, is not specified. With a
  one-state pull-in FLL and a two-state start-up PLL (see Weaknesses) the
  test passed in a probe, again through Fallback.
* ``test:tracking_gain_bandwidth`` fails in ``make test-sim`` on its
  update-step check. All 22 loops that it measures are within 3% of their
  ``BN``, but the NCO frequency of channel 2 (GPS C/A at 39 dB-Hz) steps by
  100.93 Hz between two updates, over the 100 Hz bound of the adaptive
  checks, and that channel ends lost. A probe of that channel found its
  start-up PLL (three states, 50 Hz, two-state FLL assist) with phase
  outputs of about +70 and -70 degrees on successive 1 ms updates, near the
  90-degree null of the two-quadrant discriminator, so the proportional
  term flips by 50 to 75 Hz at every update. Under the second control word
  of the test (``GAIN_CTRL`` = 0x1121) the channel then cycled between
  Adaptive and Fallback, showed FLL outputs of 0.2 to 0.28 cycle per half,
  several times their noise, and was lost at 39 dB-Hz. The cause of the
  hang near 90 degrees has not been found. With a one-state pull-in FLL and
  a two-state start-up PLL (see Weaknesses) the test passed in a probe,
  with 35 loops within 3% and a largest step of 75.9 Hz.

* ``test:verilator/top_acq_memory`` fails in Verilator only, where the
  front-end noise differs. The engine's peak and second peak agree with the
  reference model, but on this noise the model's own ratio test fails too
  (peak 27,052,258 against a second peak of 14,688,774), so the scenario's
  signal is too weak for the programmed ratio on that noise. The test
  passes in the four-state simulator.

Weaknesses
----------

* The capture gives the source's epoch start to one sample, which is 0.21
  L5 chip, and the offset is a whole number of samples, so a handover
  starts the target up to 0.32 chip off the L5 code. ``top_handover``
  started 0.15 chip off, and its 20 Hz DLL had pulled in only to 0.10 chip
  after 6 ms.
* The sync view gives the bit phase against the epoch field as it stands
  after the wraps that the loop engine has counted, and the loop engine
  counts a wrap only when the first dump after it arrives. An epoch field
  of 0 or 1 can therefore be one wrap ahead of the view, which puts the bit
  phase off by ``65536 mod Pb`` (16 epochs for GPS C/A). Channel control
  must not use the view with such an epoch.
* The estimator's aiding rebase is exact only when aiding changes at most
  once per interval and its terms hold from the previous interval's last
  dump to the interval's last dump. Other changes leave a frequency error
  that the loop removes.
* The gain unit takes an aided jerk when it arrives, which is before the
  first dump with ``aid_on`` reaches the lock unit's status word, so the
  level check that the jerk starts still uses ``GAIN_JERK``. The aided jerk
  counts only from the level check that the status word with the new
  ``aid_on`` queues, up to about one epoch after the switch.
* A clean run of ``.ci/run`` (``env -i PATH="$PATH" HOME=<empty folder>
  CI=true TERM=dumb bash .ci/run`` on a fresh clone) took 34 min 7 s on
  eight cores, past the ten-minute aim of CI. ``make ci`` runs its steps
  side by side and starts the longest tests first, and all other tests
  and steps had finished after about 21 minutes. The four-state run of
  ``top_adaptive_modes`` took about 32 minutes under that load (about
  20 minutes on a quieter machine), so it alone sets the floor. Its row
  has a wall-clock limit of 3,600 s. In Verilator the same test ran about
  ten times slower, so moving it there does not help.
* Re-entry from Fallback is weak. After a re-entry the adaptive PLL often
  claims no lock before ``LOCK_TIMEOUT`` and falls back again, about every
  0.5 s, even at 40 dB-Hz (``tracking_lost_stop`` and ``tracking_cn0_dip``
  before their drops). At 40 dB-Hz with the ``q_a`` floor the adaptive set
  is a three-state loop at ``T`` = 1 and about 17 Hz, and the one-epoch
  Fallback FLL at the Table V bandwidth (about 2.4 Hz) leaves about 10 Hz
  of frequency noise. The slow pole pair of that loop decays with a time
  constant of about 300 ms, so the phase swings past the lock threshold
  for most of the 500 ms. ``tracking_cn0_dip`` passes only by the end of
  its trace (it ends in Adaptive 1.88 Hz off against the 2 Hz limit).
  Running the two-state Fallback FLL at the fitted ``T`` of the adaptive
  row was tried: after bit sync it ran at ``T`` = 2 to 5, and re-entry
  still failed in the same way, and ``tracking_cn0_dip`` then ended 8.9 Hz
  off, so the change was not kept. A re-entry through a two-state PLL or a
  damped third-order design is not specified.
* ``tracking_adaptive_data`` and ``tracking_adaptive_pilot`` pass on the
  noise of their own channels. The other seeds that failed before the FLL
  assist and the false-lock exit (channels 9 and 11 for the data test, 7
  and 9 for the pilot test) were not run again.
* Adaptive operation is tested inside tracking on the correlation-domain
  plant with one fixed noise seed, mostly one or two channels per test. The
  pending-set drops of adaptive operation are not checked. The continuity
  check of those runs is a bound of 100 Hz between consecutive NCO updates,
  not a check at each change of T or gain, and there is no separate
  carrier-phase check. The adaptive tests run in the four-state simulator
  only.
* The lock unit's secondary search decides on hard sign changes and runs
  only from ``SEC_CN0`` (28 dB-Hz). Near 30 dB-Hz on 1 ms epochs a failed
  first window can cost a full turn of the code before it declares.
* After a sudden loss of signal the C/N0 meter takes about 4.7 s to fall from
  40 dB-Hz below ``LOST_CN0``, so Lost comes about 5.7 s after the loss
  (``tracking_lost_stop`` is lost 5.69 s after its drop to 10 dB-Hz).
* The three-state start-up PLL at 50 Hz rings for about 100 ms on the
  frequency and rate errors that the pull-in FLL hands over, because the
  loop's slow pole pair has a damping of 0.22. With the reset values (a
  two-state pull-in FLL) the rate state can be 1,000 Hz/s off at 45 dB-Hz,
  and even a one-state pull-in FLL at 10 Hz handed over 13 to 37 Hz of
  frequency error in ``top_adaptive_modes``. ``GAIN_CTRL.pullin_fll`` and
  ``GAIN_CTRL.start_pll`` select a one-state pull-in FLL and a two-state
  start-up PLL, and ``top_adaptive_modes`` passes with both. The reset
  values keep the two-state pull-in and the three-state start. A probe ran
  twelve adaptive tests of tracking with both settings. Ten passed,
  ``tracking_weak_adaptive`` and ``tracking_gain_bandwidth`` among them, and
  ``tracking_cn0_dip`` held its first Adaptive until the dip, but
  ``tracking_ramp_515`` and ``tracking_cn0_dip`` failed. Neither loop learns
  a rate with these settings, so the narrow adaptive PLL must take up all
  515 Hz/s of the ramp and falls back, and after the dip
  ``tracking_cn0_dip`` still cycles through Fallback as the re-entry entry
  above describes. The defaults were therefore not changed.
* ``tracking_ramp_515`` passes with a ``START_HOLD`` of 250 ms, which it
  programs. At the reset value of 75 ms both channels fall back within
  120 ms of first entering Adaptive and then cycle between Adaptive and
  Fallback.
* The C/N0 noise term assumes a small residual frequency error (0.1 dB low
  at 2.5 Hz on 4 ms epochs at 45 dB-Hz).
* The lock unit ignores a host ``SEC_CORRECT``, so in adaptive operation a
  host correction does not end the secondary search.
* Bit sync on a data component with a secondary code is declared only when
  the bit period equals the code length.
* Warm Kalman solves of quiet channels at high C/N0 take 36 to 48
  iterations, and some stop at the limit of 48, so the limit flag and
  ``GAIN_LIMIT`` fire in normal operation. The next solve continues from
  the stored covariance.
* The gain unit computes q_a with the T of the last set it sent. A set that
  the pending slot drops leaves that T in use until the next set.
* A level check that moves every channel's q_a level in one epoch could
  exceed the one-epoch budget of the gain unit. It has not been measured.
* Channel control keeps the start parameters, correction amounts,
  generations and start fields of 64 channels in flops (25,792 register
  bits after synthesis). Moving the configuration into the banks did not
  make the block smaller, because the configuration bits moved rather than
  went away.
* The start picker of tracking holds the start values of every channel in
  about 10,900 flops. A RAM version was not tried.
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
  per-channel arrays with 5-bit channel indices (SV-276 warnings) in channel
  control, the lock and gain units and the lock units' flop-built RAM, and a
  read of the three dump FIFOs with a 2-bit bank index in the dump arbiter.
  Channel numbers of 24 and above never reach them, because the register
  block refuses those channels, but the netlist would give any value there.
  The loop engine, the tracking registers and sync, and the record builder
  read through views of 2^n entries that are zero past the last channel.
* The epoch dump FIFOs are flops, eight banks of eight dumps of 725 bits
  (about 47,000 registers), as the architecture asks. A shared RAM would be
  far smaller but needs staging for up to eight pushes per cycle.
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
* The loop engine sends an interval observation a cycle after it checked
  its generation, so an observation can leave carrying the generation that a
  stop or start of that cycle ended. The loop unit tests showed it
  (``lgn_loop_gen_props`` checks the observation against the generation of
  the cycle before). The lock unit must drop such an observation by its own
  generation check, which no proof or checker here covers.
