Known issues
============

This list holds the features that are not built yet, the targets that are
not met or not measured, the tests that fail, and the weaknesses found by
reasoning or probing. A test named here as ``test:NAME`` still runs in CI
and is reported, but its failure does not fail the run.

Features not built yet
----------------------

* The acquisition engine. Its register region answers SLVERR and its code
  RAM port is reserved.
* The two adaptive notch filters of input conditioning. Their place in the
  chain is a pass-through stage.
* The gain unit (T_opt and BN_opt power laws, PIF mapping with its
  correction table, Riccati recursion, FLL alpha_opt, q_a from the aided
  jerk). Gain sets are programmed by the host in the fixed-gain mode.
* The lock and quality unit (C/N0 estimator, phase-lock, false-lock and
  cycle-slip detectors, bit and secondary-code sync, the mode state
  machine). Bit sync is given by a register, and mode changes are made by the
  host loading a new gain set.
* The aiding port. ``s_axis_aid_tready`` is held low and records are
  ignored. The aiding term of the carrier NCO exists and stays zero.
* The L1 to L5 handover.
* The compact build (24 channels, L1 only, APB registers, record FIFO). The
  core is parameterized for it, but the APB slave, the record FIFO and its
  top are not written.
* Line and branch coverage, formal proofs and the full mutant set, which
  join CI once every unit runs at the top level.
* Place and route (``make pnr``) has not been run.
* ``make eqcheck`` proves 14 units, each synthesized as its own top,
  equivalent to their RTL, all eight correlator banks among them. The
  netlist of the full top from ``make synth`` is not proved, and neither is
  the logic of the core, the tracking unit and the top outside these units
  (the reset synchronizer and the per-bank copies of the broadcasts, for
  example).

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Target
     - State
   * - C/N0 within 1 dB from 25 to 45 dB-Hz after 1 s
     - Missed after two attempts on the lock unit alone
       (``lock_cn0_stats``, ``make test-sim``). At 25 dB-Hz the RMS errors
       are 0.37 dB (GPS C/A), 0.63 dB (E1-B), 0.59 dB (E1-C), 0.84 dB (L5
       pilot) and 0.68 dB (L5 data), with 15 to 18 of 20 channels within
       1 dB on all but GPS C/A. At 30 dB-Hz one E1-C and one L5 pilot
       channel of 20 are 1.06 dB off. With the noise of
       ``make test-verilator`` GPS C/A misses too (0.53 dB, 18 of 20). The
       half product used without secondary sync is within 0.08 dB of the
       Cramer-Rao bound of its inputs, which is itself 0.56 dB (E1) and
       0.77 dB (L5) at 25 dB-Hz, so no estimator of that kind meets the
       target there in every channel while the sign can change every epoch
       (E1-B, and the pilots and L5 data before secondary sync). The issue
       is closed as a miss
   * - 1-sigma phase jitter at 30 dB-Hz within 0.5 degrees of the
       floating-point model
     - Met with a 3-state PLL at T = 20 ms and BN = 10 Hz. The RTL loop
       gives 6.1054 degrees and the floating-point loop 6.1057 degrees on
       the same noise, a difference of -0.0004 degrees
       (``tracking_jitter_30dbhz``, ``make test``)
   * - 384 MHz at the ASAP7 slow corner
     - Met after synthesis with +97.1 ps of setup slack (``make synth``).
       Place and route has not been run, so the figure leaves out real
       wires and the clock tree, and hold has not been timed. The slack
       moves between builds of nearly the same RTL: two earlier builds
       gave +29.6 ps and +139.1 ps

Failing tests
-------------

* ``test:lock_cn0_stats`` requires every one of 20 estimates per kind and
  level to be within 1 dB after 1 s, and fails at 25 dB-Hz (and in one
  channel of E1-C and of the L5 pilot at 30 dB-Hz), as given under Targets.
* ``test:lock_cn0`` and ``test:lock_cn0_presync`` check one estimate per
  signal kind and level against the same 1 dB. Both pass in
  ``make test-sim``. In ``make test-verilator``, whose random sequence
  differs, the L5 data estimate at 25 dB-Hz is off by -2.25 dB and -1.06 dB.
  That is the spread given under Targets.
* ``test:tracking_command_burst`` drives 64 start commands on consecutive
  cycles into ``lgn_tracking``, which trips the loop engine's start-overflow
  assertion. The tracking interface now requires starts at least four
  cycles apart, and channel control issues at most one command per register
  access, so the block never sees such a burst. The test is kept as written.
* ``test:tracking_ramp_515`` fails on one of its two channels (GPS C/A at
  40 dB-Hz on a 515 Hz/s ramp). The rate state of the start-up PLL (``T`` =
  1 ms, ``BN`` = 50 Hz) still swings by 100 to 250 Hz/s around the true
  rate after ``PULLIN_TIME`` of lock, as a probe that printed the NCO rate
  showed, and the one-epoch adaptive PLL (16 to 24 Hz of ``BN`` in
  ``tracking_gain_bandwidth``) takes it over with a rate error near
  120 Hz/s. The phase then drifts to
  about 50 degrees, ``PLD_OFF`` ends the lock claim and the channel falls
  back, and the re-entries that follow cycle (see the weakness on re-entry
  below). The channel ends 2.1 Hz off with 33.6 degrees rms phase. A probe
  with ``PLD_OFF`` at 0 passed this test but failed ``tracking_cn0_dip``, so
  it was not taken.
* ``test:tracking_weak_adaptive`` starts a channel at 30 dB-Hz. The pull-in
  FLL at one epoch (0.5 ms halves, 10 Hz) is below its threshold there: in
  the failing run it ran 174 Hz off with a rate of -1,950 Hz/s within
  240 ms, PllStart never claimed lock, and the channel went to Fallback and
  was lost, so ``T`` never rose. A pull-in with longer FLL halves at low
  C/N0 is not specified.

* ``test:top_adaptive_modes`` fails on its GPS C/A channel at 45 dB-Hz.
  After 30 ms of PullIn at 25 Hz the start-up PLL (3 states, ``BN`` =
  50 Hz) lets the carrier phase wander from 54 up to 78 degrees off the
  signal, through 0 and on to -27 degrees over the next 80 ms, so phase lock
  is not claimed by epoch 112 and the channel never reaches Adaptive. A
  50 Hz loop would hold within a few degrees at this C/N0. The E1 style
  channel of the same run claims lock at epoch 80 and reaches Adaptive at
  epoch 109. A probe with the reset values of ``GAIN_PULLIN_BW`` and
  ``PULLIN_TIME`` (10 Hz, 75 ms) showed the same wander on both channels,
  up to 48 and 54 degrees within 20 ms of entering PllStart.

Weaknesses
----------

* Re-entry from Fallback is weak. The Fallback FLL runs at the adaptive
  row's Table V bandwidth (0.24 to 2.3 Hz in ``tracking_gain_bandwidth``),
  which does not settle in the ``PULLIN_TIME`` of 75 ms that re-entry waits,
  so the one-epoch PLL often re-enters 10 to 35 Hz off, claims no lock and
  falls back at ``LOCK_TIMEOUT``. ``tracking_cn0_dip`` passes, but its
  channel cycles between Adaptive and Fallback about every 0.5 s before
  the dip, which the test does not check.
* ``tracking_adaptive_data`` and ``tracking_adaptive_pilot`` pass on the
  noise of their own channels. The other seeds that failed before the FLL
  assist and the false-lock exit (channels 9 and 11 for the data test, 7
  and 9 for the pilot test) were not run again.
* The epoch dump FIFOs are flops, eight banks of eight dumps of 724 bits
  (about 47,000 registers), as the architecture asks. A shared RAM would be
  far smaller but needs staging for up to eight pushes per cycle.
* The channel configuration registers of 64 channels are flops (about
  45,000 bits).
* The code RAM grants in the cycle of the request, so request to grant is a
  combinational path through the arbiter.
* The macro simulation models corrupt the array on an unknown address or
  write enable, and no test drives that case.
* Only the L1 instance of input conditioning is tested at unit level. The L5
  instance is the same module at another register base.
* A memory-code start that waits for its code words is tested with one
  channel whose words arrive one sample late (``top_mem_start_late``). A
  start that waits many samples, as when several banks start at once, is
  not tested.
* A host ``SEC_CORRECT`` within the last 70 samples of an epoch can leave
  that epoch's dump with the secondary bit of the old index. An assertion
  reports it. Corrections carried by NCO updates are not affected.
* Channel control counts a channel as idle only when the bank shows the idle
  state and the generation of the last command it issued. A future handover
  that changes the generation must also go through channel control.
* The per-bank copies of the sample bus and of the command and update
  broadcasts are equivalent registers that synthesis must not merge. This
  has not been checked in the netlist.
* A register access to a unit that never answers holds the AXI4-Lite slave
  forever. There is no time-out.
* The loop engine steps its bit count by the epoch difference of
  consecutive dumps. A loss of ``Pb`` or more epochs in a row leaves the bit
  phase wrong until the channel is restarted.
* The estimator leaves out the change of NCO rate over the 80 samples
  between the dump and the apply sample (below 10^-3 Hz at the specified
  dynamics).
* On an aiding enable or disable only the frequency state of the loop is
  rebased, because the dumps do not carry the aiding rate yet. The planned
  aiding rule asks for both.
* The aiding frequency word (32 bits at 2^-48 cycles/sample) reaches only
  about 366 Hz. It must be widened when the aiding unit is built.
* The measurement unit takes each channel's very-early spacing on its own
  port from the configuration, because ``meas_shadow_t`` has no field for
  it.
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
* No test starts a channel with the reset ``CFG``, so the taps and epochs
  that the channel interface gives for spacings of zero are not simulated.
