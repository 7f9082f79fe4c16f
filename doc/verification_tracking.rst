Tracking verification
=====================

``lgn_tracking`` has a testbench of its own, because a closed carrier loop
cannot be judged one update at a time against a sample-level front end in
reasonable time. We drive it from a correlation-domain plant that makes the
epoch dumps directly, and we check every NCO update it returns against a
reference model written from :doc:`interface/tracking`,
:doc:`tracking/loop` and :doc:`tracking/discrim`. The testbench files are in
``dv/tracking`` and the tests in ``dv/tests/tracking.list`` (simulator) and
``dv/tests/tracking.vlist`` (Verilator).

Testbench
---------

The testbench (``tb_tracking.sv``) instantiates ``lgn_tracking`` with 64
channels. It programs gain sets and ``TRACK_CFG`` over the register bus,
issues start and stop commands on ``cmd_i``, offers dumps on the dump input
at the arbiter's pace (at most one transfer every four cycles, the dump held
stable) and monitors every update, event pulse and lock status word. A cycle
watchdog ends every run with ``$fatal``. A test prints ``TEST PASSED
checks=N`` only when every check passed.

Plant
~~~~~

The plant (``trk_plant_pkg.sv``) holds, per channel, the true carrier as a
trajectory of phase, frequency, rate and piecewise constant jerk, the code
phase, the C/N0, the data bits and the secondary codes. It runs the bank's
carrier and code NCOs in double precision and applies each update at its
``apply_index`` exactly as :doc:`interface/channel` states: one pending update
per channel, replaced by a later one, dropped for another generation. Each
dump is then computed from the phase error between the trajectory and the
NCO, summed in eight blocks per half epoch (each block exact for a linear
phase), times the code correlation of each tap (triangle for BPSK, the
BOC(1,1) shape for E1), the data bit and the true secondary chip. The first
half prompt is the first ``floor(CODE_LEN/2)`` chips of the epoch, and the
prompt is that half plus the second, noise included.

Noise is Gaussian at the scale the bank gives: a 4-bit sample with a standard
deviation of 3 LSB per component, wiped by the 7-level table, is 21 per
component and sample, so an epoch of ``N`` samples has ``21 sqrt(N)`` per
accumulator component. The carrier amplitude per sample follows from C/N0
as ``21 sqrt(2 C/N0 / 48e6)``, and each component gets that C/N0. A
component whose source is off dumps zero on every tap, noise included,
because the bank's replica is 0 there.

The plant also holds the bank's aiding state as :doc:`interface/channel`
gives it: ``ON``, the aiding term ``A`` at 2^-58 cycles/sample and the
aiding rate ``Ra``. The testbench schedules aiding commands at the sample on
which the bank takes them, anywhere in an epoch. An enable or a disable
folds the term into or out of the loop frequency and rate on that sample,
so the total frequency and rate do not move, and a command that finds
aiding on only replaces ``A`` and ``Ra``. Updates are applied or dropped in
sample order with the commands, an update whose ``aid_on`` differs from
``ON`` at its sample being dropped. Every dump carries ``ON``, ``A >>> 10``
and ``Ra`` at its last sample. The plant logs every fold with the totals on
both sides and every update with the step it made in the totals, and the
aiding tests check those logs.

Aiding records come from the inertial aiding source of the top-level
testbench (``dv/common/lgn_dv_aiding.svh``), which samples the line-of-sight
Doppler, rate and jerk of the plant's trajectory every 20 ms, with a latency
and white noise of its own. A record measured at ``t`` reaches the bank at
``t`` plus the latency.

The secondary index in a dump is the bank's, which starts at the command's
``SEC_INDEX`` and can differ from the true phase of the signal, so an
unsynchronized code can be modelled. The plant simplifies in four places:

* The early, late and very-early taps get independent noise.
* Saturation is applied to the epoch total rather than sample by sample.
* Epochs have a fixed sample count, because code Doppler moves the epoch
  edge by far less than a sample over the runs.
* The partial first epoch is eight samples long and holds random values.

Compressed time and holding an epoch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The plant makes a channel's next dump as soon as the stream allows, so a
second of tracking costs about 256,000 cycles at 64 channels. A dump that the
model says closes an interval holds the channel's next dump until its update
has come back (and fails the run if it does not come within 300 cycles),
because the next dump depends on the NCO words of that update. Gain sets are
written by the testbench as host, between two dumps of the channel and only
while the channel has nothing in the loop engine, so a set has always landed
in the pending slot before the channel's next epoch. No gain unit is built,
so no other gain request exists.

Reference model
~~~~~~~~~~~~~~~

The model (``trk_model_pkg.sv``) follows the specification, not the RTL. The
discriminators are real-valued functions (``atan2``, ``sqrt``) with the
specified reflection, saturation and zero-power rules, and the code error is
computed exactly in integers from the magnitudes. The loop engine's sums,
FLL halves, boundary rule, gain-set checks and the estimator are integer
arithmetic as :doc:`tracking/loop` gives it, on 128-bit values.

The discriminators are specified to within one LSB of the real value, so
the model cannot know the rounded outputs exactly. For each update it
therefore tries every phase, frequency and code output inside that window
(at most a few dozen combinations) and requires that one of them gives exactly the
update's ``carr_freq``, ``carr_rate`` and ``code_freq``. That combination is
then committed to the model's estimator row, so the model and the RTL never
drift apart. Every other field (channel, generation, ``apply_index = n_e +
80``, ``aid_on``, zero secondary corrections) is compared exactly, and the
lock status word of every channel is compared before each of its dumps.

When a closing dump shows another aiding state than the row's, the model
moves the aiding terms into or out of the frequency state, the rate state
and the rate word as :doc:`interface/tracking` gives it. On an enable it
takes the dump's own terms and propagates the interval at the old rate
word. On a disable the dump's terms are zero, so it takes those of the
previous interval's last dump and propagates at the rebased rate word.

With ``+MODEL_LOOP`` the plant takes the model's own words in place of the
RTL's, so the loop closes through the model alone. We use that to check the
plant, the model and a test's bounds apart from the RTL, and no test in the
lists runs with it.

Floating-point loop
~~~~~~~~~~~~~~~~~~~

The jitter target compares the RTL with an ideal loop, so the model package
also holds a loop in double precision (``trk_float_loop``). It has no
register widths, rounding or saturation anywhere. It sums the real
accumulator values of each epoch, which the plant keeps before it rounds
and saturates them into the dump. The phase discriminator is ``atan2`` of
the prompt sum reflected for ``ip < 0``, the frequency discriminator is
``atan2`` of the cross and dot products of the two half sums, and the code
error is early minus late over early plus late. The estimator is the
interval update of :doc:`tracking/loop` written in real numbers, including
the 80-sample prediction of the proportional term. Its gains are the real
values of the same design that the host programs, before they are turned
into mantissa and exponent.

The floating-point loop closes on a second plant whose NCO takes real
frequency, rate and code words. That plant has the same trajectory, channel
number and seed as the RTL channel's, so it draws the same noise, data bits
and partial-epoch values in the same order, and the two loops differ only
in their arithmetic. The test checks this by comparing the generator states
of the two plants after the run. The loop takes its gain set at the first
bit end after the start, as the loop engine does with a set loaded while
the channel runs open loop. It handles intervals of at most one bit without
lost epochs, which is all the jitter test needs.

Host gains
~~~~~~~~~~

The testbench computes gains from the standard continuous-loop formulas of
:doc:`tracking/loop`. The discrete loop's noise bandwidth departs from the
design value as ``BN T`` grows, which the fixed-gain host must allow for. The
testbench therefore scales each design bandwidth until the discrete loop
lands 2% above its target (``correct_design`` in the model package, which
evaluates the closed loop's impulse response with the estimator arithmetic).
Every set that the tests program is made this way. Each step
multiplies the design bandwidth by the ratio of the aim to the measured
bandwidth. After six steps the scaling stops once the loop is within 0.5% of
its aim, so the loops at ``BN T`` = 0.2 keep the +2.3% they reach there. At
``BN T`` = 0.36 (the 18 Hz set at ``T`` = 20 ms) the bandwidth rises so
steeply with the design value that each step overshoots, and the set needs
many more steps. It ends at a design bandwidth near 10.5 Hz.

``check_bandwidth.py`` recomputes, independently and with SciPy, the closed
loop noise bandwidth of every gain set the tests program, from the register
mantissas and exponents. It models each loop of a set alone (PLL with the
FLL gains zero, FLL alone, DLL) as one linear step per interval, with the
words applied 80 samples after the interval and the estimator's prediction
of the proportional term. ``BN = sum(g^2) / (2 T)`` for the impulse
response ``g`` normalized to unit DC gain. The script reads the state-space
matrices ``A``, ``B``, ``C`` and ``D`` off the step, keeps the states that
the noise reaches and that reach the output, and takes ``sum(g^2) = D^2 +
C P C'`` with ``P`` from ``scipy.linalg.solve_discrete_lyapunov`` and the DC
gain from ``(I - A)^-1``. A loop with a pole on or outside the unit circle
fails. As a second check the impulse response is also summed over a span
of at least 200 time constants, which must have settled and must agree
with the Lyapunov figure within 0.1%. For a first-order PLL this gives ``K
/ (2 T (2 - K))``, the known result for the discrete loop. The test
``tracking_bandwidth`` writes all sets, runs the script and counts each
loop line as a check. It fails on a loop outside 3% of its ``BN``, on a
line it cannot parse and on a missing summary line, and no set is exempt.

Test plan
---------

All figures below were measured with ``make test-sim`` (the simulator, fixed
seed). ``make test-verilator`` runs the tests of ``tracking.vlist`` and gave
the same figures for them. Every run takes seconds in the simulator, and
the longest (``tracking_t_change``) takes about 13 s. The plant runs
noise-free where the table says so, else at the C/N0 given.

.. list-table::
   :header-rows: 1
   :widths: 16 28 20 16 20

   * - Test
     - What it checks
     - Against
     - Tolerance
     - Result
   * - ``tracking_plant``
     - Plant correlation with a locked carrier, with 180 Hz, 515 Hz/s and
       98 m/s^3 dynamics, NCO update timing, stale updates, noise scale,
       zero pilot taps with the pilot off
     - Per-sample sums, closed forms, sample statistics
     - Prompt within 0.2% of N, noise variance 7%, C/N0 0.3 dB
     - Pass (18 checks)
   * - ``tracking_discrim``
     - ``lgn_discrim`` alone: 20,000 updates over the whole 32-bit range,
       axes, -2^31, zero power, saturated angles, latency of 63 cycles
     - Real-arithmetic model
     - 1 LSB angles and magnitudes, code exact
     - Pass. Worst errors 0.579 (phase), 0.576 (frequency), 0.581
       (magnitude) LSB, 4,137 saturated phases
   * - ``tracking_loop_forms``
     - Loop closure of the 1-, 2- and 3-state PLL, the 1- and 2-state FLL
       (FLL-only) and a 3-state PLL with 2-state FLL assist, 1,500 epochs at
       65 dB-Hz, a zero-power and a saturated channel
     - Model for every update, plant truth for lock
     - Updates exact, PLL rms phase below 15 deg, mean frequency error
       below 1 Hz
     - Pass. 9,392 updates exact. RMS phase 6.00, 0.09, 0.41 and 4.01 deg
       (1-, 2-, 3-state, assisted), FLL mean error -0.19 and 0.36 Hz, the
       zero-power channel coasts at its start frequency
   * - ``tracking_jerk_1ms``
     - 3rd-order PLL, BN = 18 Hz, T = 1 ms, 98 m/s^3 at L1, noise off,
       host gains (noise bandwidth 18.36 Hz)
     - 15.35 deg from the FLL-assisted-PLL paper, section "Tracking Loop
       Design"
     - 10% (13.82 to 16.89 deg), and the phase error within 90 deg over
       the whole run
     - Pass, 16.47 deg, worst 17.95 deg over the last 300 epochs
   * - ``tracking_jerk_20ms``
     - The same at T = 20 ms, host gains (noise bandwidth 18.29 Hz)
     - Reported only
     - None
     - Lock lost. The phase error passes 90 deg at epoch 252, so the
       printed mean (-1.78 deg) is no steady-state error (see the known
       issues)
   * - ``tracking_false_lock``
     - 180-degree false lock: GPS C/A, bit sync, T = 20 ms, started 25 Hz
       (1/(2T)) off at 45 dB-Hz, FLL-assisted PLL and a PLL-alone control
     - Plant truth, model for every update, one mode change per channel
     - End within 1 Hz, rms phase below 15 deg
     - Pass. FLL assist ends 0.26 Hz off with 5.87 deg rms, the PLL alone
       stays 25.0 Hz off
   * - ``tracking_fll_pullin``
     - FLL-only pull-in from 1 Hz, pilot tracked with its secondary code
       unsynchronized: E1 (25-chip, 4 ms) and L5 (20-chip, 1 ms), 55 dB-Hz
     - Plant truth, model
     - Mean frequency error below 2 Hz over the second half (a false lock
       sits at 62.5 or 250 Hz, and the FLL jitter at a 0.5 ms half spacing
       is about 2 Hz)
     - Pass. E1 +0.09 Hz, L5 +0.77 Hz
   * - ``tracking_t_change``
     - Bit sync at T = 1, then T = 20, 4, 40, 5 and 10 loaded on 20
       channels at every bit phase, then T = 8 (must be dropped)
     - Bit edges of the plant, model
     - No interval straddles an edge
     - Pass. 2,114 intervals, none straddled, 3,694 updates exact
   * - ``tracking_lost_epochs``
     - Four dumps lost per channel (early in an interval, at its last
       epoch, two in a row) at T = 4 and T = 20 with bit sync, 10 channels
     - Model (abandoned interval, wait for the period end), bit edges
     - Updates exact, no straddle, rms phase below 15 deg at the end
     - Pass. 40 dumps lost, 666 intervals, none straddled, end rms 0.97 to
       9.44 deg
   * - ``tracking_restart``
     - Restart 0 to 90 cycles after a dump (every stage of the 88-cycle
       pipeline) with a second channel busy, stale dumps every tenth restart
     - Model from the fresh context, generation rules
     - Updates exact, no old generation after the command edge, one
       ``stale_dump_o`` pulse per stale dump
     - Pass. 91 restarts, 493 updates exact, 10 stale pulses
   * - ``tracking_registers``
     - Gain sets taken at a start or dropped by generation, mode and T,
       ``GAIN_EVENTS``, ``TRACK_STATUS``, ``LOCK_STATUS``, the take and drop
       counters and their clearing, SLVERR on RO and unassigned offsets, a
       dump for an idle channel, a stop
     - Model
     - Exact
     - Pass, every drop reason reached
   * - ``tracking_random_mix``
     - 16 channels of GPS C/A and L5 style with random C/N0, Doppler, bit
       phase, tracked component and sync, six rounds of random gain loads
       (one in ten for a wrong generation), restarts, stops and lost dumps
     - Model
     - Updates exact, generation rules, no straddle
     - Pass. 8,653 updates exact, 96 loads, 50 takes, 62 drops, 17
       restarts, 37 dumps lost
   * - ``tracking_aiding``
     - GPS C/A at 320 Hz and 30 Hz/s with aiding of 300 Hz and 30 Hz/s
       switched on at the first sample of epoch 200 and off at that of
       epoch 400
     - Model (rebase of the frequency and rate states), plant truth
     - Updates exact, rms phase below 15 deg in each window, exactly one
       update dropped per switch
     - Pass. RMS phase 2.64, 3.26 and 1.53 deg, 2 updates dropped, 600
       updates exact
   * - ``tracking_aid_toggle_515``
     - 3-state PLL at BN = 18 Hz on a 515 Hz/s ramp, aiding from the
       source switched on and off (`Aiding`_)
     - Model, plant truth and logs
     - Updates exact, the aiding checks
     - Pass. 2,100 updates exact, worst phase 3.49, 4.05, 6.33, 1.74 and
       4.75 deg (before, enable, aided, disable, after), no slip, 1 update
       dropped, worst update step 6.05 Hz and 2.53 Hz/s
   * - ``tracking_aid_rate_only``
     - The same loop and ramp, aiding switched on with a pure rate term
       (`Aiding`_)
     - Model, plant truth and logs
     - Updates exact, the aiding checks, no rise of the worst phase
     - Pass. 1,500 updates exact, worst phase 3.49 deg before and 2.86 deg
       after the enable, no slip, 1 update dropped, worst update step
       6.01 Hz and 0.84 Hz/s
   * - ``tracking_aid_toggle_t20``
     - The switches of ``tracking_aid_toggle_515`` inside 20 ms intervals
       of a bit-synchronized loop, and a second channel switched on and
       off inside one interval (`Aiding`_)
     - Model, plant truth and logs
     - Updates exact, the aiding checks
     - Pass. 208 updates exact, worst phase 12.23, 5.29, 14.01, 8.05 and
       14.01 deg (channel 1 15.74 deg), no slip, no update dropped, worst
       update step 0.83 Hz and 3.21 Hz/s
   * - ``tracking_aid_open_loop``
     - Aiding switched on (one channel) and on and off (another) while the
       loop is open, then a closed-loop set loaded (`Aiding`_)
     - Model, plant truth and logs
     - Updates exact, the aiding checks after the loop closes
     - Pass. 1,198 updates exact, worst phase 4.46 and 2.65 deg over the
       last 300 epochs, no slip
   * - ``tracking_throughput``
     - 64 channels with aligned epochs, T = 1, 39 intervals each, mixed
       GPS C/A and L5, starts eight cycles apart
     - Model, 300-cycle budget
     - Every update within 300 cycles, one update per interval
     - Pass. 2,496 updates, worst 88 cycles, 4.00 cycles per dump
   * - ``tracking_command_burst``
     - 64 start commands two cycles apart, then four epochs on every channel
     - Model, 300-cycle budget
     - Every start taken, one update per interval
     - Pass. 192 updates, worst 88 cycles
   * - ``tracking_adaptive``
     - GPS C/A in adaptive operation at 45 dB-Hz, 3 Hz off, gain unit on
       with a 15 Hz PLL row, 3,000 epochs, one dump every 320 cycles
     - Plant truth, register reads
     - A gain-unit set taken, mode machine in PllStart or Adaptive, bit sync
       and bit phase from the lock unit, C/N0 within 3 dB, mean frequency
       error of the last 100 epochs within 2 Hz
     - Pass. Adaptive, 44.75 dB-Hz, bit phase 13, -0.048 Hz
   * - ``tracking_adaptive_pilot``
     - L5 pilot in adaptive operation at 45 dB-Hz with its secondary code
       7 chips off, gain unit asking for T = 20 ms, 4,000 epochs
     - Plant truth, register reads
     - Secondary sync declared by the lock unit, corrections carried by the
       updates into the plant's bank, T = 20 active, mean frequency error
       within 2 Hz
     - Pass. 8 corrections, T = 20, -0.046 Hz
   * - ``tracking_adaptive_data``
     - L5 data component in adaptive operation at 45 dB-Hz, its 10-chip
       secondary code 3 chips off and the symbols starting with it, gain
       unit asking for T = 20 ms, 4,000 epochs
     - Plant truth, register reads
     - Secondary and bit sync from the lock unit, corrections in
       ``data_corr``, T = 20 active, mean frequency error within 2 Hz
     - Fails (known issue). Sync, corrections and T = 20 arrive, but the
       T = 20 set is taken about 45 Hz off and the loop ends 25.9 Hz off
   * - ``tracking_reentry``
     - GPS C/A re-entering the PLL at T = 40 ms (per-bit wipe-off) with
       25 Hz error after bit sync, 45 dB-Hz
     - Plant truth, model
     - End within 1 Hz of the truth
     - Pass. 0.11 Hz, worst phase 15.3 deg over the last 400 epochs
   * - ``tracking_l5_data_host``
     - L5 data component in host operation at 45 dB-Hz, its 10-chip
       secondary code wiped per epoch, bit sync, T = 1 and then T = 20 ms
       with per-bit wipe-off (PLL 5 Hz, FLL 2 Hz at a 5 ms half spacing),
       2,240 epochs in batches of 97 whose first dump is offered 4 cycles
       after the channel's previous one
     - Model for every update, bit edges, plant truth
     - Updates exact, no straddle, at least 10 offers held off, mean
       absolute frequency error of the last 200 epochs within 2 Hz
     - Pass. 396 updates exact, 96 intervals, none straddled, 18 offers
       held off, 0.135 Hz
   * - ``tracking_bandwidth``
     - Noise bandwidth of every gain set the tests program
     - ``check_bandwidth.py``
     - 3% of the set's BN
     - Pass. 83 loops, +1.59% to +2.30%
   * - ``tracking_jitter_30dbhz``
     - 1-sigma phase jitter at 30 dB-Hz with 16 channels of GPS C/A and bit
       sync, 3-state PLL at T = 20 ms and BN = 10 Hz (host gains), Doppler
       ramps of -0.6 to +0.6 Hz/s, 20 s per channel from a 0.5 Hz error
     - Floating-point loop on the same noise
     - 0.5 deg between the two jitter figures
     - Pass. 6.1054 deg against 6.1057 deg, a difference of -0.0004 deg
       over 303,984 samples

Not covered yet
---------------

The aiding tests drive the plant's bank
directly, so the aiding receiver, channel control and the L5 scaling are
left to the top-level tests. Two switches in one interval are run only
as an enable and a disable, and only at T = 20 ms. The adaptive tests check the lock and gain units only through the
plant's truth and the registers, with no model of either unit, and most of
them run one channel. No planted-fault (mutant) runs have been made against
these tests yet.

Notes on the setups
-------------------

A channel in adaptive operation is not predicted by the loop model. The
testbench runs it from the plant alone and offers its next dump only 320
cycles after the last one, so every update has reached the plant's bank
before the next epoch, as the compressed-time plant needs.

The E1 plant uses 1/8-chip early spacing, because at half a
chip the early and late magnitudes of BOC(1,1) also balance a quarter chip
off the peak.

The FLL-assisted PLL at T = 1 ms takes about a second to settle from a 20 Hz
error in ``tracking_loop_forms``, with the rate state swinging to about
150 Hz/s. That is the specified loop's behaviour and is noted, not checked.
Likewise the ``tracking_t_change`` gain sets at T = 20 and 40 ms (PLL 5 Hz,
FLL 2 Hz) are checked for interval placement and exact updates only, not for
phase lock.

In ``tracking_jitter_30dbhz`` the phase error of every epoch is the plant's
true carrier phase minus the NCO phase at the middle of the epoch, taken
modulo half a cycle. The first second after the start is left out, which is
more than ten time constants of the loop. The jitter is the rms about each
channel's mean, pooled over the channels. Because both loops see the same
noise, their figures move together and the difference is resolved far below
the statistical error of either figure. The test prints the scatter of the
per-channel difference (0.0002 deg) and the rms of the sample-by-sample
difference of the two phase errors (0.0029 deg), which is about half the
RTL's phase discriminator LSB of 2^-16 cycle. The PLL runs without FLL assist, because in a
trial run at 30 dB-Hz the frequency noise of a 2 Hz assist with 10 ms half
spacing raised the jitter of both loops far beyond that of the PLL alone.

Aiding
------

The aiding tests run a GPS C/A channel at 45 dB-Hz on a 515 Hz/s ramp
(98 m/s^2 at L1) or a boost profile. In host operation every update is
checked against the model as in the other tests, and the physical checks
below come from the plant's truth and its logs. They are the same in every
aiding test:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Check
     - Bound and reason
   * - Worst phase error
     - Below 45 deg in every epoch of each window, taken modulo half a cycle.
       The phase discriminator pulls in from +-90 deg, and 45 deg is the
       3-sigma rule-of-thumb threshold of a PLL in "Performance Comparisons
       Between FLL, PLL and a Novel FLL-Assisted-PLL Carrier Tracking Loop
       Under RF Interference Conditions" ("Rule-of-thumb PLL analysis"), so
       a single epoch at that bound is well inside the pull-out. A missing
       rate rebase leaves the loop a 515 Hz/s step, which at BN = 18 Hz
       (wn = 22.9 rad/s) costs about Ra / wn^2, nearly a cycle, and slips
       at once
   * - Slips
     - None. The phase error must stay within a quarter cycle of the half
       cycle it held at the start of the check window
   * - Folds
     - An enable or a disable leaves the total frequency and rate of the
       plant's NCO exactly as they were
   * - Update steps
     - Every applied update moves the total frequency by less than 15 Hz
       and the total rate by less than 50 Hz/s. At 45 dB-Hz and BN = 18 Hz
       the proportional term alone moves the frequency by up to about 6 Hz
       per update, and the rate moves by below 3 Hz/s. A rebase that is
       missing steps the totals by the whole aiding term and rate
   * - Dropped updates
     - Updates are dropped only as the rule gives them: those whose
       ``aid_on`` differs from the state at their apply sample. The count
       is given in advance by where the test puts each switch, and it is
       recounted from the fold and update logs

``tracking_aid_toggle_515`` closes a 3-state PLL at BN = 18 Hz (host gains)
on the ramp and lets it settle for 500 epochs. Aiding from the source (20 ms
records, 5 ms latency, noise of 0.2 Hz and 2 Hz/s, the receiver's 200 Hz
left to the loop) is switched on 39 samples after a dump, inside the 80
samples before that interval's update is applied, so that update is the one
dropped. Fifty records later the aiding is switched off in the middle of an
epoch, where no update of the other state is in flight, and the loop runs
600 more epochs. The phase windows are before the enable, the 50 epochs
after each switch, the aided run and the run after the disable.

``tracking_aid_rate_only`` enables aiding on the same ramp with a single
record whose frequency is zero and whose rate is the ramp's. The fold moves
the whole rate from the loop into the aiding term and leaves the frequency
where it was, so only the rate rebase keeps the loop from seeing the ramp
twice. Besides the common checks, the worst phase error in the 200 epochs
after the enable must stay within 5 deg of the worst in the 200 epochs
before it, and one update is dropped.

``tracking_aid_toggle_t20`` runs the switches of
``tracking_aid_toggle_515`` with bit sync and a 3-state PLL at BN = 10 Hz
with a 2-state FLL assist at T = 20 ms. Aiding goes on five epochs into an
interval and off seven epochs into one, so no update is dropped, and a
record lands in every interval. The move back at the disable then uses
terms that a record has changed since the previous interval's last dump,
so the rule is off by that record's change, a fraction of a hertz, and the
model follows the same rule. A second channel takes one record and a disable ten
epochs later, inside the same interval. Its last dump shows aiding off, as
the row does, so nothing is rebased, and the bank's two folds cancel in
the loop words.

``tracking_aid_open_loop`` switches aiding while no gain set is active,
so the estimator must follow the bank's fold of the rate word on its own,
with no update to correct it. One channel takes a record 50 epochs after
its start, the other the same record and a disable 50 epochs later, and
after 200 open epochs both take the 18 Hz set of ``tracking_aid_toggle_515``.
The first updates then show the estimator's state, and every one of them
must match the model. A model that leaves the rate word alone in an open
interval mismatches all 1,198 of them.

The figures of the aiding tests in the tables were measured with ``make
test-sim``, run for the aiding rows alone on the merge that brought in the
rate rebase. Against the earlier loop engine, which rebased the frequency
state only, both tests fail as they should. In ``tracking_aid_rate_only`` the first
update after the enable steps the total rate by 515 Hz/s, the phase error
reaches 90 deg and the loop slips 453 half cycles in the following second.

``tracking_aid_boost`` runs the channel in adaptive operation (gain and
lock units in the loop, ``tb_tracking_units.f``), started 1 Hz off, with
aiding from the source (10 ms latency, the same noise) switched on at
epoch 10. At 3 s, when the channel must be in Adaptive, 98 m/s^2 builds up
within 10 ms and 98 m/s^3 follows along the line of sight. ``GAIN_JERK`` is
set to 10 m/s^3, so q_a shows which jerk the gain unit used. The test
drives tracking's aided-jerk input with every record and tells the gain
model, which keeps its prediction of the unit's solves in step. It checks
the mode sequence (adaptive, never fallback or lost), the rms phase over
the second half of the boost below 15 deg (the 1-sigma threshold of the same rule),
the worst phase and slips from the adaptive state on, one aided jerk per
record taken, and ``GAIN_CHAN_QA``: the q_a of the last set must be the
aided jerk's 98^2 T_prev E for a whole ``T_prev`` and equal the gain
model's within the register's 16-bit mantissa. Because the enable falls in
the pull-in, this test does not depend on the rate rebase, which the two
host tests cover.

Gain unit testbench
-------------------

A gain set that is wrong by a few percent still closes a loop, so the
tracking tests would not notice it. The gain unit therefore has a testbench
of its own (``dv/gain/tb_gain.sv``, tests in ``dv/tests/gain.list``) that
drives ``lgn_gain`` alone: status words at most one every four cycles,
channel commands (also on consecutive cycles), aided jerks, register
accesses and a result ready with backpressure. Every result is compared with
a real-arithmetic model (``dv/gain/gain_model_pkg.sv``) written from the
gain unit section of :doc:`interface`.

The model keeps each channel's state as the specification does (generation,
mode, band, the last status word, ``T`` and ``cn0`` of the last set, q_a
level and aided jerk) and decides for every status word, jerk,
command and ``GAIN_CHAN_CFG`` write whether it asks for a solve. The
testbench keeps at most one request outstanding per channel, so the state
that a solve reads is known without modelling the round-robin order. The
arithmetic runs in double precision: the power laws in the log domain with
the Table III and Table V rows, ``T`` fitted to the period, PIF gains with
the correction table ``dv/gain/pif_table.csv`` (which is part of the
specification), Kalman gains by the doubling recursion with its stopping rule,
the Appendix A bandwidth and q_a with its floor and hysteresis. Table V has
no rows for q_a of 0 and 100 or for the high-quality oscillator at 1000, so
those rows repeat the next lower row that it has.

The tolerances follow from the number formats of the specification, never
from a run:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Field
     - Tolerance
   * - PIF and FLL gains
     - 2^-10 relative, plus half an LSB of a mantissa of at least 2^15
       (2^-15). Below 2^-64 the exponent is capped at 63, so 2^-80 absolute
       is added there.
   * - Kalman gains
     - 4 ``GAIN_KF_TOL`` + 2^-10 relative, plus the same word rounding
   * - ``bn``
     - 2^-10 relative plus one LSB (2^-8 Hz)
   * - ``T`` and level
     - Exact, except that either neighbour is accepted where ``t`` is within
       2^-12 of a whole number or log2 q_a within 2^-10 of a decision point
   * - Limit flag
     - Exact where the model stops two or more iterations away from the
       limit, otherwise not compared
   * - Mode, loop mode, PLL and FLL states, enable, DLL words, generation
     - Exact

As the specification states, only adaptive and fallback sets move the q_a
level, and an adaptive set whose T differs from the previous one asks for a
level check, which sends a further set only when the level moves. The model
expects that set from the result that caused it.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Test
     - What it runs
     - Result
   * - ``gain_regs``
     - Reset values, read-back of every RW field, errors for RO writes,
       unassigned offsets and channel 64, counters cleared by a write, and a
       reset in the middle of the test followed by an access
     - Pass
   * - ``top_host_gain_coef``
     - After reset, through the AXI4-Lite port of ``lgn_gnss_top``, a write
       of 0xFFFF_FFFF to every ``GAIN_COEF`` word (``tb_top_host``), which
       must be answered OKAY and read back as 0x0000_FFFF for the slope
       words (w = 1, 3, 5, 7) and 0x00FF_FFFF for the level words
     - Pass
   * - ``gain_modes``
     - 40 channels through pull-in, PLL start-up, adaptive and fallback at
       C/N0 25 to 45 dB-Hz, every PLL form as PIF and Kalman, one- and
       two-state FLLs, the adaptive FLL assist, L1 and L5, 1 and 4 ms
       epochs, both oscillator rows, result ready 80% of cycles
     - Pass: 2,750 sets, worst 1.3e-4 (PIF) and 1.8e-5 (Kalman) relative
   * - ``gain_interval``
     - ``T`` from 1 to 200 epochs and the clamps, fitted to periods 1, 2,
       4, 10, 20 and 25, synchronized or not, 0.25 dB steps, zero and large
       coefficients and the low clamp of BN T
     - Pass. 3,312 sets, every ``T`` from 1 to 200 reached
   * - ``gain_qa_rows``
     - q_a at the floor and below 2^-24, the register jerk swept up and down
       through every row on L1 and L5, k clamped to 0.5 and 1, the aided
       jerk, a built boundary case, and 28.5 dB-Hz under 98 m/s^3 with the
       Table III rows, with and without hysteresis
     - Pass. With the default hysteresis T holds at 4 epochs. Without it a
       status word gives 2 sets (T 4 and 2), the second from the level check
       that a change of T asks for
   * - ``gain_kalman``
     - 1, 2 and 3 states on 24 channels, each after C/N0 steps, the
       iteration limit at 3 and at 0 (read as 2), ``limit_o``, the flags and
       ``GAIN_LIMIT_COUNT``
     - Pass. 8 to 26 doubling steps, none at the default limit of 48
   * - ``gain_restart``
     - A restart, a stop and a restart status while a solve is in flight, a
       finished result that waits at the output when the restart comes, a
       status, jerk and start of one channel in the same cycle, and bursts
       of starts and stops on consecutive cycles
     - Pass. 4 results dropped, one waiting result left with its old
       generation
   * - ``gain_budget``
     - All 64 channels ask at once, Kalman sets at 30 dB-Hz and then after a
       0.6 dB step, then PIF sets, against one epoch (384,000 cycles)
     - Pass. 251,011 cycles for each Kalman burst and 30,787 for the PIF
       burst, each to the last set. ``GAIN_BUSY_CYCLES`` reads 257,152 for
       the second burst, which includes the level checks after the last set
   * - ``gain_random``
     - 32 channels in four rounds of random statuses, jerks, restarts,
       register settings and host bits, result ready 60% of cycles
     - Pass

The figures were measured with ``make test-sim`` against gain ``94bfe21``,
merged with tracking ``bd5222d`` and lock ``d9bac50``. The gain
testbench runs in the simulator only, because its Verilator build had not
finished after 15 minutes, when it was stopped. Each run takes 1 to 20 s.

Adaptive operation
------------------

The tests of adaptive operation run ``lgn_tracking`` with the gain and lock
units in the loop, from ``dv/tracking/tb_tracking_units.f``, which binds
probes into both units (``trk_unit_probes.sv``). The probes hand the gain
unit's status words and results and the lock unit's mode and sync events to
the testbench through ``trk_probe_pkg``. The loop model is not used, because
the gain sets come from the unit, so these tests judge the plant's truth,
the lock status word of every epoch and the registers, and every adaptive
channel also runs beside the channel model (`Lock-step check against the
channel model`_).

The plant offers a channel's next dump 120 cycles after the previous one
(``+ADAPTIVE_GAP``), after its update has landed. When the gain model
(``dv/gain/gain_model_pkg.sv``) says that a start, a status word, a jerk or
a change of ``T`` asked for a solve, the next dump also waits for the
result, because in silicon that dump comes an epoch later and one solve
takes at most a few tens of thousands of cycles. The wait ends after one
epoch of the 384 MHz clock (384,000 cycles on 1 ms epochs) even without a
result, as the real channel's next dump would not wait either, and the
report counts such timeouts. The model follows the unit's events in the
order the unit sees them. A solve takes the channel's state from the cycle
in which it starts, which the testbench reads from the unit's dispatch
(``start`` and ``pick_q`` of ``lgn_gain``), and a trigger that arrives
during a solve keeps the dump waiting for the next result. The order
matters, because a model that takes a result's C/N0 from the newest status
word drifts away from the unit's C/N0 of the last set and then waits, epoch
after epoch, for sets that the unit rightly never sends. No wait timed out
in the adaptive tests of ``make test-sim`` on this release. Two checks run
on every update: consecutive NCO frequency words of a channel never differ
by more than 100 Hz, once the false-lock step that the channel model says
the update takes is removed (see `Lock-step check against the channel
model`_), and once the lock status word
shows bit sync no interval of a data channel straddles a bit edge.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - What it runs
     - Result
   * - ``tracking_cn0_target``
     - GPS C/A, E1 data, E1 pilot before and after secondary sync and L5
       pilot at 25, 30, 35, 40 and 45 dB-Hz, host operation with a fixed
       5 Hz PLL, ``LOCK_CFG`` at its reset value (both components on E1 and
       L5), ``LOCK_STATE`` read after 1 s of signal
     - See `C/N0 acceptance and the review rows`_
   * - ``tracking_bit_sync_25``
     - GPS C/A at 25 dB-Hz with bit phases 0, 7, 13 and 19, fixed 5 Hz PLL,
       8 s
     - Pass. Every bit phase correct
   * - ``tracking_mode_sequence``
     - GPS C/A, E1 pilot and L5 pilot at 40 dB-Hz from a start 3 to 5 Hz off,
       6 s. PullIn must last until C/N0 is valid (256 ms) and 75 ms of
       running FLL after it
     - Own checks pass, lock-step mismatches fail (known issue). Every
       channel goes PullIn, PllStart, Adaptive. PllStart at 1,376, 456 and
       532 ms, Adaptive at 1,739, 3,428 and 2,632 ms, and 0.7 to 1.6 Hz off
       at the end
   * - ``tracking_sec_sync``
     - Every offset of the L5 pilot, E1-C and L5 data codes at 25 dB-Hz
     - See `C/N0 acceptance and the review rows`_
   * - ``tracking_cn0_dip``
     - GPS C/A at 40 dB-Hz, 0.7 s at 15 dB-Hz, then 30 dB-Hz
     - See `C/N0 acceptance and the review rows`_
   * - ``tracking_lost_stop``
     - GPS C/A at 40 dB-Hz, then 10 dB-Hz for 6.8 s, then a stop. The meter
       averages over about 2^A epochs, so it falls below ``LOST_CN0`` about
       4.7 s after the drop
     - Pass. Lost, no update in the last 500 epochs, loop disabled in the
       lock status word, LOCK_STATE cleared by the stop
   * - ``tracking_data_one_epoch_pb0``, ``tracking_data_one_epoch_pb1``
     - A data component whose symbols last one epoch (GPS C/A code with
       ``TRACK_CFG`` = 0x0000_1000 or 0x0001_1000, pilot off) at 56 dB-Hz
       started 5 Hz off, 600 epochs. ``GAIN_CTRL`` = 0x8200_2001,
       ``CN0_CFG`` = 4, ``SETTLE_SCALE`` = 0, ``PULLIN_TIME`` = 10,
       ``START_HOLD`` = 5, ``PLD_CFG`` = 0x0206, the other registers at
       reset. The lock-step model takes the period as 1
     - Pass. Checks: no set dropped
       by ``T``, pull-in sets with a running FLL, PllStart by epoch 50 (two
       meter windows of 16 epochs, 10 ms of FLL time and 8 epochs for the
       sets) and Adaptive by epoch 121 (``NL``, the detector's time
       constant of 64 intervals and the 5 ms hold), no Fallback or Lost,
       every interval one epoch long, and no lock-step mismatch
   * - ``tracking_t_before_bit_sync``
     - GPS C/A at 40 dB-Hz with rows that ask for T = 20 ms at any C/N0,
       4,000 epochs
     - Own checks pass, lock-step mismatches fail (known issue). T stays at
       one epoch until bit sync at epoch 1,830, then 20
   * - ``tracking_weak_adaptive``
     - GPS C/A with C/N0 falling from 30 to 25 dB-Hz over 12 s, register
       reset values
     - See `C/N0 acceptance and the review rows`_
   * - ``tracking_ramp_515``
     - The ramp case of the bounds of adaptive operation on two channels:
       GPS C/A at 40 dB-Hz started 1 Hz off, +515 and -515 Hz/s reached
       10 ms after the start, ``GAIN_CTRL`` at reset, 12 s
     - See `C/N0 acceptance and the review rows`_
   * - ``tracking_boost``
     - GPS C/A at 45 dB-Hz started 1 Hz off, 98 m/s^3 from 3 s, when the
       channel must be in Adaptive, for 4 s. q_a from ``GAIN_JERK``
     - Own checks pass, lock-step mismatches fail (known issue). Adaptive
       from 957 ms, no fallback, 3.62 deg rms and 1.57 Hz over the last
       second
   * - ``tracking_restart_solve``
     - A restart while a Kalman solve of the channel is in flight
     - Pass. The first 60 epochs after the restart run pull-in at one epoch
       with the new generation, so no set of the old generation landed
   * - ``tracking_jerk_gain``
     - 3-state PLL at BN = 18 Hz and T = 1 ms from the gain unit's own set,
       started 1 Hz off, 98 m/s^3 from 2 s, when the channel must be in
       Adaptive, noise off
     - Own checks pass, lock-step mismatches fail (known issue). Adaptive
       from 781 ms, 16.07 deg (13.82 to 16.89 deg)
   * - ``tracking_gain_bandwidth``
     - Noise bandwidth of the PIF sets that the unit produced in three loop
       setups, each with a dip to fallback (at most four sets of each form
       and T)
     - Pass. 25 loops, +1.95% to +2.04% of their BN
   * - ``tracking_false_lock_mode``
     - GPS C/A at 45 dB-Hz at T = 20 ms in the adaptive state, then a 25 Hz
       step
     - Pass. Ends 0.053 Hz off
   * - ``tracking_false_lock_step_t1``, ``_t4``, ``_t20``,
       ``_t1_late``, ``_t1_50ms``, ``_t1_300ms``, ``_t1_1s``,
       ``_t1_2300ms``, ``_t1_reset``, ``_l5_pilot``
     - 180-degree false lock of a strong GPS C/A data channel at ``T`` of
       1, 4 and 20 ms, a step of ``1/(2T)`` in Adaptive, at 1 ms with
       a later false-lock flag, at 1 ms at several times after Adaptive,
       at 1 ms with the mode registers at reset throughout, and on an L5
       pilot at 1 ms (`False lock of a strong data channel`_)
     - See that section
   * - ``tracking_aid_boost``
     - GPS C/A at 45 dB-Hz started 1 Hz off, aiding from the source from
       epoch 10, 98 m/s^2 and 98 m/s^3 from 3 s, ``GAIN_JERK`` at
       10 m/s^3 (`Aiding`_)
     - Own checks pass, lock-step mismatches fail (known issue). Pull-in,
       PLL start, adaptive from epoch 896, 2.21 deg rms and 8.32 deg worst
       over the second half of the boost, no slip, 350 aided jerks.
       ``GAIN_CHAN_QA`` 9.6038 m^2/s^5 (98^2 x 1 ms, the model 9.6040),
       where ``GAIN_JERK`` would give 0.1
   * - ``tracking_jitter_gain``
     - The 30 dB-Hz jitter run of ``tracking_jitter_30dbhz`` on a set that
       the gain unit made for a helper channel (3-state PIF, T = 20 ms, BN
       asked at 10 Hz and clamped by BN T to 8.84 Hz), loaded by the host,
       against the floating-point loop on the model's real gains for the
       same set
     - Pass. 5.7178 deg against 5.7181 deg, a difference of -0.0003 deg
   * - ``tracking_gain_limit_normal``
     - All 64 channels in adaptive operation on Kalman gains, GPS C/A, E1
       pilot, L5 pilot and L5 data at 25 to 50 dB-Hz with the registers at
       their reset values. After 2 s every C/N0 moves 4 dB towards
       37.5 dB-Hz for 1.5 s and then back for 1.5 s. No solve may stop at
       the iteration limit (``GAIN_LIMIT_COUNT``, ``gain_limit_o``,
       ``GAIN_CHAN_FLAGS[0]`` and bit 19 of the lock status word), and at
       least 16 adaptive channels must get two or more warm Kalman sets
     - Fails (known issue). On the RTL of ``bc77334``, 145 of the solves
       stopped at the limit of 48 on 23 channels from 33.7 dB-Hz up (GPS
       C/A and L5, and two of the E1 channels), with 347 warm Kalman sets
       in all. The gain model stops 124 of those sets at the limit as well,
       so the warm recursion of the specification itself does not converge
       within 48 iterations there

These figures were measured with ``make test-sim`` on the same merge
(tracking ``bd5222d``, gain ``94bfe21``, lock ``d9bac50``). Each test takes 10 to 45 s in the
simulator, and ``tracking_gain_bandwidth`` about a minute with its script.
The adaptive tests run in the simulator only, except
``tracking_gain_limit_normal`` and the ``tracking_false_lock_step`` rows,
which also run in Verilator.

Most failures share one cause: channels that reach the adaptive state lose
phase lock again and cycle between adaptive and fallback, and a weak channel
ends lost. The default pull-in set (a two-state FLL at 10 Hz on half-epoch
samples) leaves about 20 Hz rms of frequency noise and a rate state of a few
hundred Hz/s at 40 dB-Hz, and the PLL start-up and adaptive sets inherit
that rate state. In the L5 trace of ``tracking_mode_sequence`` the rate
state is 400 Hz/s when the adaptive state is entered and 340 Hz/s fifty
epochs later, when a 25 Hz frequency jump drops phase lock.


Lock-step check against the channel model
-----------------------------------------

Every adaptive channel of the tracking testbench also runs through the
adaptive channel model (``dv/tracking/trk_adaptive_pkg.sv``, the same model
that the campaigns of :doc:`design/lock` use). The check lives in
``dv/tracking/trk_lockstep_pkg.sv`` with its glue in
``dv/tracking/tb_tracking_lockstep.svh``. It keeps one model channel per
channel under test and feeds it exactly what ``lgn_tracking`` received: the
dumps that the testbench's ``offer_dump`` transferred on the dump input
(partial dumps and dumps of another generation left out), and every
register write to the gain and lock global blocks, which it turns into
model parameters. The model never drives the plant. It is compared with the
design at these points:

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Point
     - Design side
     - Model side and tolerance
   * - Interval
     - An NCO update closes the interval whose last dump has sample index
       ``apply_index - 80``. Its length is the number of dumps since the
       last update. An interval of the open-loop set (bit 0 of the lock
       status word clear at its dumps, as after a start before the first
       gain set and in Lost) sends no update and closes after the word's
       ``T`` dumps
     - The model's own ``T`` and loop mode for that interval, or its choice
       before the last change (the solve and the pending slot lag the
       model's instant choice) during the first three intervals after it,
       and with the gain probe until a result of the new mode has arrived
       before the interval began. The model runs an open-loop interval on
       a set with every gain zero. The first interval of a generation is
       not compared
   * - NCO words
     - ``carr_freq``, ``carr_rate`` and ``code_freq`` of the update
     - The model closes the interval on the sets that may have run it,
       newest first (the last four distinct gain results with that ``T``
       taken before the interval began, then its own), and goes on with
       the first whose words are within the tolerance, or else the
       closest. An interval that does not follow the last epoch of a
       period (the boundary rule of the loop, with the loop's sync from
       bits 3 and 4 of the lock status word) can only have run the set of
       the interval before it, so that set is the only result tried. Each word must be within its tolerance of the
       design's: 0.02 Hz, 0.05 Hz/s and 0.01 chip/s, plus 2^-6 of the
       word's step from the previous update, plus two discriminator LSBs
       (2^-15 cycle) through each gain, plus, for the FLL terms, the angle
       that the rounding of the FLL halves to 2^-(6 + log2 T) can move.
       Intervals that ran a set no result carries, the first two intervals
       of a generation and aided updates are counted but not compared.
       After every update the model's estimator takes the design's words
   * - Mode
     - ``LOCK_STATE`` mode field of the lock status word at the dump after
       the interval
     - The model's mode after the same interval. A difference is admissible
       when a decision of that interval was near a threshold (see below).
       Either way the model closes the interval again from its state before
       it with the design's mode imposed, so both go on from the same
       branch
   * - Phase lock and false lock
     - Bits 1 and 2 of the same lock status word
     - The model's claim and flag. A claim is admissible within the margin
       below, but never while the model holds claims after a false-lock
       step (``2^Cf`` intervals, the interval of the step included). The
       model then takes the design's flags
   * - False-lock step
     - Every ``freq_step_t`` of the channel's generation at the lock unit's
       ``step_o`` (probe ``trk_lock_probe``)
     - The model's steps in order, with the same ``down``. The model asks
       for a step after the interval that would set strong false lock,
       and its estimator adds ``S`` to ``f+`` at the next interval whose
       set has the loop enabled (an open-loop interval keeps the step
       waiting). A step of one side that the other has not matched within
       two intervals is a mismatch, and one of the design alone then goes
       to the model. The NCO words of the update that takes the step are
       compared like any other, with the tolerance's part for the word's
       step taken without ``S``
   * - Gain result
     - Every result of the channel's generation at the gain unit's output
       (probe ``trk_gain_probe``)
     - The model's set for the result's mode at the C/N0, ``false_lock``
       and ``fl_strong`` of the last gain status, on a copy of the model:
       enable, ``T``, loop mode, PLL and
       FLL states exactly, ``bn``, ``gc``, ``gf``, ``gr``, ``hf``, ``hr``
       within 2^-6 relative (``bn`` plus 1/256 Hz), ``settle`` within 1 ms
       plus 2^-6. ``Dp`` and ``Di`` are copied from registers and not
       compared, and neither is the ``bn`` of a Kalman set, which the
       specification does not define. The model's copy takes ``synced``
       from the status. A set that matches at the C/N0 of the status
       before, or of any status since the channel's last result (the solve
       reads the C/N0 when it starts), at C/N0 1/32 dB-Hz either side, with
       the hold margin 1/8 degree either side, or with ``T`` rounded down
       where the rule's ``T`` lies within 2^-12 of a whole number (the
       model rounds up there) is admissible. The first result after a
       status may come from a solve that started before that status
       arrived, because a solve reads the channel's state when it starts,
       so for that result the set at the whole status before (C/N0 and
       both false-lock flags) is admissible too
   * - C/N0
     - ``cn0`` of every gain status (without the probes, bits 31:24 of the
       lock status word)
     - The model's own meter within 0.25 dB-Hz (0.375 dB-Hz against the
       quarter-dB status word). The specification does not say whether a
       bit-sync declaration or watch clear changes the bias term of its own
       epoch, so the model's estimate with the bit sync that the epoch
       started with is admissible too. The model's gain rules and mode
       machine then take the design's C/N0, so a meter difference is
       reported once and does not spread. A status C/N0 of 0 leaves the
       model's validity as its own epoch count gives it, because a valid
       estimate reads 0 when ``S <= 0``
   * - Sync, presence
     - ``synced`` and ``absent`` of every gain status
     - The model's sync may trail or lead by 40 statuses. Past that it is a
       mismatch and the model takes the design's sync (the bit phase or
       secondary offset of its own scores, and a dropped bit sync keeps its
       histogram as the watch does). A pilot's secondary offset is set to
       zero when the design's declaration first shows, in the dumps' flag
       or the status, because its corrections then move the bank's index,
       and from then the model wipes with the dumps' chips as the loop
       does. A host ``CmdSecCorrect`` reaches the model as it reaches the
       lock unit. ``absent`` must agree with the model's state before or
       after the epoch of the status, because the status of an epoch that
       fills a window can leave before the presence state is written, and
       it is admissible within 2/16 dB-Hz of the presence level in force.
       The model then takes the design's state
   * - Gain status false lock
     - ``false_lock`` and ``fl_strong`` of the status
     - ``false_lock`` is compared through the lock status word above.
       ``fl_strong`` is in no lock status word, so at the dump after each
       interval the model's strong flag is compared with that of the last
       gain status, when that status agrees with the lock status word on
       ``false_lock``, and the model then takes the design's flag

A decision is near a threshold, and either outcome admissible, when the
specification says so or the arithmetic cannot settle it: a presence level
within 2/16 dB-Hz of the present or absent level (the two steps of the
logarithm that the lock unit's specification allows, where this plan gave
1/16 before), a claim with ``D_on^2``
within 2^-4 of ``k^2 V``, a hold test (entry search) whose outcome changes
with the 15-degree limit 1/8 degree either side or C/N0 1/32 dB-Hz either
side, and a wait (``W_pull``, ``W_hold``, ``W_rehold``, ``W_start``,
``W_re``, ``LOCK_TIMEOUT`` in Adaptive, ``LOST_TIME``) that lies within one
interval of the time it bounds. The lock unit counts whole milliseconds of
a settling time that the model keeps in full, so a transition decided by a
wait may come one interval early or late. In a test without the gain probe
the check cannot see which set ran an interval, and the model's own set
leads the design's by up to three intervals, so the FLL time behind
``W_pull`` is admissible three intervals further on either side.

Each compared channel prints one line at the end of the test with the
intervals and transitions seen and, for every point above, the checks, the
mismatches and the admissible differences (``checked/mismatched/admissible``),
and the first six mismatches of each kind are logged as they happen. A
mode or set mismatch that persists over consecutive intervals counts once.
The line is also printed when the test stops at an earlier failed check. A
channel with any mismatch fails one check of the test. The model has
parameters for GPS C/A data, the E1 pilot and the L5 pilot (a test may
change the model's bit period after the start). Channels of
another component (E1 and L5 data) are named in the log and left out, and
register writes the model does not read are listed. ``+NO_LOCKSTEP`` turns
the check off, and no test in the lists uses it.

Every channel started by ``adaptive_start`` is compared. A test that starts
an adaptive channel another way calls ``lockstep_start(c, kind, pilot)``
right after the start command, and ``lockstep_report()`` at its end
(``adaptive_report`` calls it).


First mismatches and their causes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We went through the adaptive tests that failed on lock-step mismatches
alone, took the first mismatch of each and judged it against the
specification. Most of them were the check's or the model's, and each
correction brought the next mismatch to the front. The table gives the
first mismatch of every test on the check and model as they were, with the
channel, the interval (by its last epoch), the field and both values.
``tracking_adaptive``, ``tracking_scen_events_s1`` and
``tracking_scen_events_s3`` were first run after the open-loop correction,
so their rows give the first mismatch on that check.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - First mismatch
     - Cause
   * - ``tracking_adaptive_pilot``
     - Channel 3, interval to epoch 15, phase lock: RTL 1, model 0
     - Check. The first interval after a start runs the open-loop set and
       sends no update, and the check merged it into the next one, so the
       model's detector counted one interval fewer and reached ``NL`` one
       interval late
   * - ``tracking_bit_wrong_phase``, ``tracking_restart_solve``
     - Channel 0, update at epoch 3, code word 0.29 chip/s off
     - Check, the same merged interval (its DLL closed on two epochs)
   * - ``tracking_adaptive``
     - Channel 0, interval to epoch 550, mode: RTL PullIn, model PllStart
     - Check. Without the gain probe the model's own pull-in set starts its
       FLL time up to three intervals ahead of the design's
   * - ``tracking_false_lock_mode``
     - Channel 0, update at epoch 3, code word 0.19 chip/s off. Once the
       check was corrected, interval to epoch 1799: RTL ``T`` = 20, model
       ``T`` = 1
     - Check, then model. The model solved its adaptive set again only on
       a C/N0 step, while the gain unit solves again when ``synced``
       changes
   * - ``tracking_sec_wrong_offset``
     - Channel 0, pull-in result at 39.4 dB-Hz: RTL ``bn`` 8.840 Hz and
       ``settle`` 254 ms, model 12.0 Hz and 187 ms
     - Model. The ``bn`` and ``settle`` of an FLL-only set belong to the
       clamped design product ``x / Ti``
   * - ``tracking_sec_sync_host``
     - Channel 0, status of epoch 99, ``absent``: RTL 0, model 1
     - Check. The status of the epoch that fills a presence window can
       leave before the presence state is written
   * - ``tracking_gain_limit_normal``
     - Channel 22, interval to epoch 15, phase lock, as above
     - Check
   * - ``tracking_scen_events_s2``
     - Channels 0 to 4, interval to epoch 15, phase lock, as above
     - Check
   * - ``tracking_scen_events_s1``
     - Channel 2, pull-in result at 36.7 dB-Hz: RTL ``bn`` 0.977 Hz and
       ``settle`` 2,303 ms, model 0.825 Hz and 2,727 ms
     - Model, the clamp of ``x / Ti`` as in ``tracking_sec_wrong_offset``
   * - ``tracking_scen_events_s3``
     - Channel 2, interval to epoch 1654: RTL FLL-only, model PLL of three
       states
     - Check. A replay onto the design's mode had left the set check on
       the model's own earlier choice

The corrections that followed, in the order the mismatches showed them:

* Check. An interval that does not follow the last epoch of a period can
  only have run the set of the interval before it. Without that rule the
  check chose a newer set that fitted the words as well, and the split of
  the estimator between its state and its proportional term went wrong at
  the next interval (``tracking_bit_wrong_phase``, 0.053 Hz at epoch 9,790).
* Check. A replay onto the design's mode moves the model's set choice, and
  the set check now follows it.
* Check. The duplicate test of the candidate sets compared with results
  that arrived too late to run the interval, and so dropped the one that ran
  (``tracking_sec_sync_host``, code word 0.12 chip/s off at epoch 126).
* Check. After a mode change the design runs the old set until the gain
  unit answers. With five channels the solves take longer than three
  intervals of this testbench, so with the probe the check waits for a
  result of the new mode.
* Check. A solve reads the C/N0 when it starts, which the probe does not
  show, so a result may match the C/N0 of any status since the channel's
  last result (``tracking_scen_events_s2``, a fallback set 2.7% wider in
  the RTL).
* Check. ``GAIN_CHAN_CFG.kalman`` of the channel, the loop's sync from the
  lock status word (the loop ignores the bank's flag after a clear), a
  forced bit-sync clear that keeps the histogram, a status C/N0 of 0 that
  no longer makes the model's estimate invalid, the expected set fitted to
  the status's ``synced``, and ``start_kalman``, which the unit ignores.
* Model. The noise power of the phase-lock detector, the presence test and
  the secondary scores is held between the epoch counts 1, 2, 4 and so on
  and then between block ends. The model used a running mean.
* Model. Bit sync is declared or cleared only after a count. The model
  declared again in the epoch after a watch clear.
* Model. The secondary score ``q`` follows the noise exponent exactly, and
  the secondary watch runs after a declaration. Sync is set with the last
  of the ``o`` slips, and a host correction settles 63 epochs later, which
  also delays the meter's consecutive products. The model had no watch.
* Model. An entry set with ``entry_fll`` at 0 takes the adaptive rule's
  assist, and a Kalman set settles as a two-state loop at its row's
  bandwidth.
* Model. Once synchronized, a new set starts only after the last epoch of
  a period, and the active set runs on until then. The model started the
  new set at one epoch instead.
* Check and plan. The specification leaves open whether a bit-sync
  declaration changes the bias of the meter's own epoch, and allows the
  presence level two logarithm steps, so those are admissible now.

No first mismatch was the RTL's. After the corrections,
``make test-sim TESTS="..."`` on these tests gave:

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Test
     - Outcome
     - Lock-step mismatches
   * - ``tracking_adaptive``, ``tracking_adaptive_pilot``,
       ``tracking_bit_wrong_phase``, ``tracking_false_lock_mode``,
       ``tracking_restart_solve``, ``tracking_sec_sync_host``,
       ``tracking_sec_wrong_offset``
     - Pass
     - None
   * - ``tracking_gain_limit_normal``
     - Fail
     - 84 on 18 of 54 channels (3 mode, 10 set, 71 NCO)
   * - ``tracking_scen_events_s1``, ``tracking_scen_events_s3``
     - Fail
     - None. The test's outcome "ramp 515 Hz/s from 6 s, Adaptive at 12 s"
       is unmet, and the model loses that channel too
   * - ``tracking_scen_events_s2``
     - Fail
     - 5 NCO on two channels, and the same unmet outcome

The mismatches that remain are listed in the known issues.


Results on this release
~~~~~~~~~~~~~~~~~~~~~~~

The table below was taken on the RTL before the hold test, the entry
search, the presence test, the claim margin and the new false-lock rule,
and on the check and model before the corrections of the previous section,
so the outcomes given there replace its rows of those tests. The other
rows were not run again. It gives the mismatches of every adaptive test in
``make test-sim``, with the admissible differences in parentheses. ``make test-verilator`` ran
``tracking_adaptive``, ``tracking_adaptive_pilot``,
``tracking_adaptive_data``, ``tracking_gain_limit_normal``,
``tracking_mode_sequence``, ``tracking_reentry_hold``,
``tracking_false_lock_mode``, ``tracking_weak_start``,
``tracking_ramp_515`` and ``tracking_cn0_dip`` on the model before its
pull-in set was moved to one epoch, and each gave the counts that the
simulator gave on that model. Those runs were not repeated on the final
model. ``tracking_adaptive_data`` and the host
tests ``tracking_cn0_target``, ``tracking_bit_sync_25`` and
``tracking_host_sec_sync`` compare no channel and pass.
``tracking_sec_sync`` and ``tracking_gain_limit_normal`` stop at the
simulator's error limit, so their rows cover the channels reported by then.
In Verilator ``tracking_gain_limit_normal`` ran to its end (368 s) and
compared 54 channels: 70 mode, 97 set, 1,502 result and 121 NCO mismatches
in 141,787 compared updates. ``tracking_jitter_gain`` prints its helper channel's line
but does not judge it, because the host takes the channel over once its
set is captured.

.. list-table:: Lock-step mismatches on the RTL of this release, ``make test-sim``
   :header-rows: 1
   :widths: 26 8 14 8 8 8 8 8 8 10

   * - Test
     - Channels
     - Intervals, NCO compared
     - Mode
     - Set
     - Gain result
     - NCO
     - C/N0
     - Flags
     - Presence, sync
   * - ``tracking_adaptive``
     - 1
     - 2997, 0
     - 3 (3)
     - 0 (0)
     - 0
     - 0
     - 0
     - 5
     - 0, 0
   * - ``tracking_adaptive_pilot``
     - 1
     - 762, 0
     - 2 (0)
     - 0 (15)
     - 0
     - 0
     - 0
     - 4
     - 0, 0
   * - ``tracking_aid_boost``
     - 1
     - 6998, 7
     - 0 (0)
     - 0 (2)
     - 4
     - 1
     - 0
     - 1
     - 0, 0
   * - ``tracking_bit_wrong_phase``
     - 1
     - 9998, 9996
     - 1 (1)
     - 1 (0)
     - 2
     - 0
     - 19
     - 3
     - 0, 2
   * - ``tracking_boost``
     - 1
     - 6998, 6996
     - 0 (0)
     - 0 (2)
     - 0
     - 1
     - 1
     - 1
     - 0, 0
   * - ``tracking_cn0_dip``
     - 1
     - 4755, 4752
     - 1 (0)
     - 3 (7)
     - 1
     - 13
     - 1
     - 9
     - 3, 0
   * - ``tracking_false_lock_mode``
     - 1
     - 2189, 2187
     - 1 (2)
     - 2 (2)
     - 5
     - 0
     - 0
     - 5
     - 0, 0
   * - ``tracking_gain_bandwidth``
     - 4
     - 7013, 7004
     - 7 (5)
     - 8 (94)
     - 336
     - 5
     - 1
     - 51
     - 34, 0
   * - ``tracking_gain_limit_normal``
     - 18
     - 39902, 39848
     - 20 (2)
     - 20 (364)
     - 700
     - 70
     - 1628
     - 1997
     - 174, 2
   * - ``tracking_jerk_gain``
     - 1
     - 3498, 3496
     - 0 (0)
     - 0 (2)
     - 0
     - 0
     - 0
     - 1
     - 0, 0
   * - ``tracking_jitter_gain``
     - 1
     - 1800, 1798
     - 2 (1)
     - 1 (0)
     - 2
     - 0
     - 0
     - 5
     - 0, 0
   * - ``tracking_lost_stop``
     - 1
     - 2109, 2107
     - 2 (1)
     - 2 (1)
     - 12
     - 1
     - 0
     - 6
     - 49, 0
   * - ``tracking_mode_sequence``
     - 3
     - 10671, 10665
     - 0 (0)
     - 1 (15)
     - 5
     - 2
     - 2
     - 6
     - 0, 0
   * - ``tracking_ramp_515``
     - 2
     - 21678, 21674
     - 0 (1)
     - 1 (4)
     - 1
     - 1
     - 0
     - 3
     - 0, 0
   * - ``tracking_ramp_515_pilot``
     - 1
     - 3225, 3223
     - 1 (1)
     - 2 (36)
     - 82
     - 0
     - 0
     - 3
     - 48, 0
   * - ``tracking_reentry_hold``
     - 1
     - 8329, 8327
     - 2 (2)
     - 3 (13)
     - 4
     - 0
     - 0
     - 3
     - 2, 0
   * - ``tracking_restart_solve``
     - 1
     - 298, 296
     - 1 (0)
     - 1 (0)
     - 2
     - 1
     - 0
     - 3
     - 0, 0
   * - ``tracking_sec_sync``
     - 45
     - 26160, 26059
     - 24 (9)
     - 0 (0)
     - 965
     - 35
     - 426
     - 704
     - 109, 2
   * - ``tracking_sec_sync_host``
     - 2
     - 1309, 1304
     - 3 (2)
     - 0 (0)
     - 35
     - 1
     - 386
     - 94
     - 10, 0
   * - ``tracking_sec_wrong_offset``
     - 1
     - 7998, 7996
     - 1 (1)
     - 1 (15)
     - 3
     - 0
     - 0
     - 2
     - 0, 1
   * - ``tracking_t_before_bit_sync``
     - 1
     - 1955, 1953
     - 0 (1)
     - 2 (0)
     - 0
     - 1
     - 0
     - 1
     - 0, 0
   * - ``tracking_weak_adaptive``
     - 1
     - 3568, 3565
     - 1 (0)
     - 0 (0)
     - 62
     - 2
     - 229
     - 48
     - 74, 0
   * - ``tracking_weak_slip``
     - 1
     - 3199, 3197
     - 2 (1)
     - 2 (0)
     - 21
     - 0
     - 0
     - 27
     - 8, 0
   * - ``tracking_weak_start``
     - 3
     - 10618, 10609
     - 3 (0)
     - 0 (0)
     - 346
     - 5
     - 0
     - 89
     - 123, 0

Every difference seen follows from the rules that the RTL does not have
yet. ``tracking_mode_sequence`` shows them all on its E1 pilot (channel
1, 40 dB-Hz):

* Before C/N0 is valid the gain unit sends a two-state pull-in FLL at
  10 Hz (``settle`` 225 ms), where the specification's set runs no loop.
* The lock unit claims phase lock in PullIn at epoch 25, where the claim
  margin of three standard deviations keeps the model's ``D_on`` below its
  bound.
* The channel enters PllStart at epoch 63, and the gain unit's start-up
  set is a three-state PLL at ``T`` = 1 and 44.2 Hz, where the entry search
  gives ``T`` = 5 (20 ms) at 8.84 Hz.

The NCO words agree on all but a few intervals of a test, mostly within a
hundredth of a hertz. The exceptions are code words that moved by 0.4 to
0.8 chip/s with no DLL gain in the set, and pairs of frequency gaps of
about 60 Hz in ``tracking_gain_limit_normal``, where the set that ran was
not among the check's candidates. Neither was analysed further. The C/N0
of the model's meter is within 0.25 dB-Hz of the lock unit's on GPS C/A
and most pilots, but reads up to 1.4 dB-Hz low on E1 pilots near
24 dB-Hz (``tracking_sec_sync_host``) and 0.35 dB-Hz low near 13 dB-Hz
(``tracking_weak_adaptive``). Which side departs from the specification
there was not settled.


C/N0 acceptance and the review rows
-----------------------------------

The C/N0 figures are judged on the lock unit alone (``tb_lock``) and inside
tracking, and once at the top level. The truth of a channel is the C/N0
that the plant or the lock testbench was programmed with, per component: a
prompt amplitude ``A`` on noise of variance ``sigma^2`` per rail and epoch
``T`` is ``10 log10(A^2 / (2 sigma^2 T))`` dB-Hz, and each component of a
two-component channel carries that C/N0 on its own.

The lock unit's acceptance tests are in ``dv/lock/tb_lock_cn0_tests.svh``.
``lock_cn0_stats`` runs each of the 25 cells (GPS C/A, E1-B, E1-C, the L5
pilot and L5 data at 25, 30, 35, 40 and 45 dB-Hz) on all 64 channels of the
unit, each channel with its own noise, and reads the estimate after 1 s of
epochs. The channels meet their signal as in operation:

* the channels run in adaptive operation with the registers at their reset
  values, so bit and secondary sync are found, or not, by the unit itself. The bank starts the secondary index at
  0 while the true offset is random, and the testbench applies the unit's
  slips as the bank would;
* an interval observation (``T`` = 1, FLL-assisted PLL) goes with every
  epoch, so the phase-lock detector runs;
* the carrier phase wanders like that of a 5 Hz PLL, a first-order process
  with the loop's correlation time and the rule-of-thumb thermal jitter
  (about 12 degrees at 25 dB-Hz on 1 ms epochs);
* E1-B, E1-C, the L5 pilot and L5 data are started with both components
  and carry the other one in ``other_prompt`` and ``other_half``, at the
  same C/N0 with its own symbols, in phase on E1 and 90 degrees off on L5,
  so the meter takes both by default (``+ONE_COMPONENT`` starts them with
  one component and no other taps).

A cell passes when at least 95% of its 64 estimates are within 1 dB. Each
cell prints that fraction with the mean, RMS and worst error.
``lock_cn0_stats`` and ``lock_cn0_stats_seed2`` differ only in the seed set
(``+SEED``). ``lock_cn0_step`` runs eight channels of each kind at 40 dB-Hz
for 3 s, then 30 dB-Hz for 3 s, then 40 dB-Hz again, and measures for each
step the time after which the estimate stays within 1 dB of the new level.
By the specification the sums hold only epochs after the step once 2^A ms
(1,024 ms) have passed, so each step must be followed within 1,124 ms,
which leaves 100 ms for the spread of a fresh estimate. ``lock_cn0`` and ``lock_cn0_presync`` read one
channel per cell, as before.

At the top level the truth is the C/N0 after the front end's 4-bit
quantizer (see the lock interface), which the model gives from the signal
amplitude and the noise: 24.91 dB-Hz for a 25 dB-Hz input at a noise of
2 LSB rms. We split the C/A error of ``top_cn0_weak`` into its parts:

* the quantizer takes 0.09 dB, which is now part of the truth;
* the estimate spreads. ``dv/top/cn0_spread.py`` runs the same signal,
  noise, quantizer and carrier table through the meter's sums, with
  consecutive products and the bias term of ``Pb = 20``, for 300 noise
  seeds. A 1-second estimate at 25 dB-Hz has a mean 0.03 dB below the
  truth and an RMS spread of 0.56 dB, and 91.7% of the seeds are within
  1 dB (92.7% without the quantizer). The requirement's 1 dB at 25 dB-Hz
  after 1 s is therefore met by about nine runs in ten of an exact meter,
  and a single run cannot show it;
* in the run of ``top_cn0_weak`` (seed 1) the meter's sums taken by the
  testbench from the dumps up to the checked record give 24.03 dB-Hz, so
  the noise of this seed takes 0.88 dB;
* the record reads 23.50 dB-Hz, 0.53 dB below those sums. The record's
  quarter-dB step and the log table explain at most 0.375 dB of that. The
  value lies between the consecutive products (24.03) and the in-phase
  term ``Re(p)^2 - |h - g|^2 / 2`` of the same dumps (22.34), as if the
  in-phase term had been taken in about a quarter to a third of the epochs.
  The channel runs open loop, so its carrier phase is not that of the
  signal and the in-phase term loses power. The Verilator run draws other
  noise and shows the same gap: its sums give 24.76 dB-Hz (in-phase
  24.26) and its record reads 24.25 dB-Hz, 0.51 dB below;
* the code is not tracked in host operation, so no DLL error enters.

Inside tracking, every adaptive test starts from the register reset values
of the lock unit, and ``adaptive_init`` writes ``GAIN_CTRL`` as 0x1 before
what the test itself is about. That value sets ``enable`` but also leaves
``start_pll`` at 3 and ``entry_fll`` at 0, so those tests run a
three-state entry set without an entry assist. ``tracking_ramp_515``
writes the reset value with ``enable`` (0x8200_2001), as its case of the
bounds needs. ``tracking_weak_adaptive`` no longer lowers ``PLL_CN0`` and
``REENTRY_CN0``, and ``tracking_ramp_515`` no longer writes ``START_HOLD``.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Tests
     - What they run and ask
   * - R10
     - ``tracking_cn0_dip``, ``tracking_reentry_hold``
     - GPS C/A at 40 dB-Hz. The dip runs 0.7 s at 15 dB-Hz and then
       30 dB-Hz. The presence test must mark the channel absent in the dip
       (``LOCK_STATE`` read every 50 epochs), so that it coasts. A fallback
       is allowed, and from Fallback the channel must go to ``Reentry``
       (never PllStart). It must not be lost, must be in Adaptive 9.5 s
       after the dip (the 9 s bound of the step case) with bit sync and
       within 2 Hz. ``tracking_reentry_hold``
       fades to 10 dB-Hz for 300 ms and asks that no re-entry at 40 dB-Hz
       times out into Fallback, before or after the fade
   * - R12, S1, L3
     - ``lock_cn0_stats``, ``lock_cn0_stats_seed2``, ``lock_cn0``,
       ``lock_cn0_presync``, ``lock_cn0_step`` (both simulators),
       ``tracking_cn0_target``, ``top_cn0_weak``
     - As above. ``top_cn0_weak`` runs one C/A channel and one E1 channel
       (tracked on its pilot, 4 ms epochs in the meter, both components as
       from reset) at 25 dB-Hz from the front-end model, in host operation
       with the open-loop set on the signal's own carrier and code. It
       compares the C/N0 of the first measurement record after 1 s of the
       meter's epochs with the truth after the quantizer (24.91 dB-Hz), and
       the C/A record with the meter's sums taken by the testbench from the
       dumps of the same run, within 0.5 dB. Codes of 16 chips keep that
       second to 0.75M samples
   * - L1
     - ``tracking_weak_start``, ``tracking_weak_slip``,
       ``tracking_weak_adaptive``
     - Starts at 25, 27 and 30 dB-Hz, 1 Hz off, must hold phase lock over
       their last 2 s of 8 s and end in Adaptive. A channel in Adaptive at
       40 dB-Hz that drops to 20 dB-Hz must slip (counted from the plant's
       phase error), must not claim lock while it slips, and must leave
       Adaptive
   * - L2
     - ``tracking_ramp_515_pilot``, ``tracking_ramp_515``
     - An L5 pilot in Adaptive at 40 dB-Hz meets a 30 Hz step and 515 Hz/s
       for 2 s. It must lose lock, run the Fallback FLL with ``T`` above one
       epoch and at most 20 epochs (10 ms halves), and end in Adaptive
       within 2 Hz. ``tracking_ramp_515`` runs the ramp case of the bounds
       (1 Hz off, 515 Hz/s from 1 ms to 11 ms). Each channel must reach
       Adaptive within the 9.5 s bound, be in Adaptive at 12 s within
       2 Hz, never be lost and hold Adaptive over its last 2 s
   * - L5
     - ``tracking_sec_wrong_offset``, ``tracking_bit_wrong_phase``
     - After sync, the plant moves the pilot's secondary code by 7 chips or
       the data bits by 7 epochs. The unit must send ``SyncClear``, run
       ``T`` = 1 again, and find the new offset or bit phase without the
       host
   * - S1, L5
     - ``tracking_sec_sync``, ``tracking_sec_sync_host``
     - Every offset of the 20-chip L5 pilot code, the 25-chip E1-C code and
       the 10-chip L5 data code at 25 dB-Hz in adaptive operation, with
       sync declared within 1,000 ms and the bank's index right at the end.
       In the second test a host ``SEC_CORRECT`` with the right amount
       50 ms after the start must end the search (no slip after it)

The figures below were measured with ``make test-sim`` on this branch with
the work of the gain, mode and meter branches merged (``075df5a``),
one or two tests at a time on a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``lock_cn0_stats``
     - Fails. 23 of 25 cells pass. GPS C/A at 25 dB-Hz has 60 of 64 within
       1 dB (mean -0.05 dB, RMS 0.52 dB, worst 1.50 dB, no bit sync within
       the second) and the L5 pilot at 25 dB-Hz 60 of 64 (RMS 0.55 dB, worst
       1.56 dB). Every pilot and L5 data channel has secondary sync after
       1 s. From 30 to 45 dB-Hz every cell has 64 of 64, with RMS errors of
       0.10 to 0.31 dB. 178 s
   * - ``lock_cn0_stats_seed2``
     - Fails. 23 of 25 cells pass. GPS C/A at 25 dB-Hz has 60 of 64 within
       1 dB (mean +0.04 dB, RMS 0.59 dB, worst 1.56 dB) and L5 data at
       25 dB-Hz 59 of 64 (mean -0.20 dB, RMS 0.57 dB, worst 1.38 dB). From
       30 to 45 dB-Hz every cell has 64 of 64. 165 s
   * - ``lock_cn0_step``
     - Pass. The slowest channel of each kind is within 1 dB of 30 dB-Hz
       840 ms after the step down and of 40 dB-Hz 656 ms after the step up
   * - ``lock_cn0``, ``lock_cn0_presync``
     - Pass (four-state simulator)
   * - Verilator rows of the five lock tests (``make test-verilator``)
     - ``lock_cn0``, ``lock_cn0_presync``, ``lock_cn0_step`` and
       ``lock_cn0_stats_seed2`` pass. ``lock_cn0_stats`` fails in one cell,
       E1-B at 25 dB-Hz with 60 of 64 (RMS 0.48 dB). The step test gives the
       same 840 and 656 ms. ``lock_cn0_stats`` took 45 s and
       ``lock_cn0_stats_seed2`` 50 s, against 61 to 178 s in the four-state
       simulator
   * - ``tracking_cn0_target``
     - Pass. All 25 figures within 1 dB. The worst is the E1 pilot before
       secondary sync at 25 dB-Hz (24.00, -1.00 dB), then the L5 pilot at
       25 dB-Hz (-0.81 dB). GPS C/A is within 0.13 dB at every level
   * - ``top_cn0_weak``
     - Fails. The C/A record after 1 s reads 23.50 dB-Hz (-1.41 dB), and
       the meter's sums over the same run's dumps give 24.03 dB-Hz with the
       consecutive products, 23.92 with the half products and 22.34 with the
       in-phase term. The E1 record reads 25.25 dB-Hz (+0.34 dB) with the
       lock unit of this RTL, which still reads bit 4 of ``LOCK_CFG`` as
       ``BOTH`` and so uses the pilot alone. 174 to 247 s in the four-state
       simulator on the shared machine. In Verilator the C/A record reads
       24.25 dB-Hz against 24.76 from its dumps, and the E1 record
       23.50 dB-Hz (-1.41 dB), in 723 s
   * - ``tracking_sec_sync``
     - Fails. The channels stay in PullIn, and 17 of 20 L5 pilot offsets
       and E1-C offsets 1, 12 and 21 are not declared within 1 s when the
       run stops at 20 failed checks
   * - ``tracking_sec_sync_host``
     - Pass. Secondary sync set and the index right on all three channels,
       no slip after the host correction
   * - ``tracking_weak_start``
     - Fails. 25 and 27 dB-Hz are lost in PullIn after 1.26 and 1.37 s,
       30 dB-Hz stays in PullIn, 67 Hz off. Phase lock is claimed in 0%, 1%
       and 10% of the epochs in which the carrier is over 50 Hz off
   * - ``tracking_weak_slip``
     - Fails. 39 half cycles slipped in the last 1.5 s at 20 dB-Hz, in
       Fallback, with phase lock claimed in 39% of those epochs
   * - ``tracking_weak_adaptive``
     - Fails. The channel stays in PullIn and is lost at 3.56 s
   * - ``tracking_reentry_hold``
     - Pass. PullIn, PllStart, Adaptive, Fallback in the fade, Reentry and
       Adaptive. No re-entry falls back at 40 dB-Hz
   * - ``tracking_cn0_dip``
     - Own checks pass, lock-step mismatches fail. Absent in 6 of 14 reads
       in the dip, Fallback 0.28 s into it, Reentry 0.1 s after it and
       Adaptive 2.84 s later, 1.15 Hz off with ``T`` of 5 at the end
   * - ``tracking_ramp_515``
     - Own checks pass, lock-step mismatches fail. Adaptive at 4.20 s after
       a fallback from PllStart and at 1.75 s, 1.56 and 1.58 Hz off with
       2.6 and 2.3 degrees rms at the end
   * - ``tracking_ramp_515_pilot``
     - Fails. Fallback at 3.11 s with ``T`` up to 20 epochs, lost at
       5.34 s, 1,262 Hz off at the end
   * - ``tracking_sec_wrong_offset``
     - Pass. One ``SyncClear``, the new offset found and the index right
   * - ``tracking_bit_wrong_phase``
     - Pass. One ``SyncClear``, bit phase 10 found again (truth 10)
   * - ``tracking_mode_sequence``
     - Own checks pass, lock-step mismatches fail

Continuity of the carrier phase and frequency at a change of mode, ``T`` or
gain is checked only by the 100 Hz bound on consecutive NCO frequency words,
not against the reference model, because the reference model is not driven
with the gain unit's sets.


Sync view
---------

Channel control reads the sync view (``sync_chan_i``, ``sync_view_o``) for
the L1 to L5 handover, so ``tracking_sync_view`` checks it from outside, as
channel control sees it. A monitor puts one channel on ``sync_chan_i`` in
every cycle, in turn, and judges the answer in the next cycle. The expected
view is built from what the testbench knows without the view:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Expected from
   * - ``tracking``
     - Bits 1 and 2 of the lock status word in the cycle of the question
   * - ``sec_sync``
     - ``LOCK_STATE[19]`` as read over the register bus, in host and
       adaptive operation alike (see below)
   * - ``bit_sync``
     - ``TRACK_CFG`` bit 8 as written in host operation, bit 3 of the lock
       status word in adaptive operation
   * - ``bit_period``
     - ``TRACK_CFG`` as written, 0 read as 1
   * - ``bit_phase``
     - ``TRACK_CFG`` or ``LOCK_STATE[28:24]``, less the wrap offset. The
       monitor counts the wraps itself from the epoch fields of the dumps
       it sees transfer, and a start clears the count

An answer that only matches the lock status word of the cycle before or
after the question, or the offset before a wrap within 150 cycles of it, is
counted as an edge. Right after putting a question, the monitor also checks
that the answer on ``sync_view_o`` does not move, so a view that follows
``sync_chan_i`` without a register fails.

``LOCK_STATE`` cannot be read in every cycle, so ``sec_sync`` is judged at
the end of the run. A poller reads ``LOCK_STATE`` of the four running
channels back to back, and every read must find an answer with the same
secondary sync bit within the cycles the read took, widened by one round of
questions. The adaptive pilot's answers must also rise once, at the
declaration, and fall once, at the restart.

The test runs four channels in the 64-channel build for about 2,300
epochs, with channel 0 idle and asked as well:

* channel 3, an L5 pilot in adaptive operation at 45 dB-Hz, with its
  secondary code two chips off, so that the search slips before it
  declares;
* channel 5, GPS C/A in host operation with a fixed 5 Hz PLL and bit sync,
  ``Pb = 20`` and ``Bp = 9`` in ``TRACK_CFG``;
* channel 7, GPS C/A in adaptive operation. ``BIT_SYNC`` is lowered to
  ``NB = 16`` and ``MB = 8`` so that its bit sync comes within the first
  second;
* channel 9, an L5 pilot in host operation with a fixed 5 Hz PLL. Its
  ``sec_sync`` must be 0 while ``LOCK_STATE`` shows no secondary sync and
  rise once, with the lock unit's declaration. Channel 5, which has no
  secondary code, must never show it.

After 1,600 epochs the ``FALSE_LOCK`` threshold is set to 0 for 600 epochs,
so false lock is set after every interval that runs the PLL. A claim already
made stands under false lock, so channel 7 must show phase lock and false
lock together. The adaptive channels do not have to fall back, because a
false lock alone takes no channel out of Adaptive. Then the pilot is
restarted and channel 7 stopped.

Reaching a wrap of the 16-bit epoch field takes 65,536 epochs, far too long
for this test. We therefore move the plant's epoch count of channel 5 (at
epoch 400) and of channel 7 (after its bit sync) on by 65,000 epochs, a
multiple of every bit period and secondary length, and the field wraps
about 130 dumps later. Tracking sees the jump as lost dumps. Every dump of a
channel whose last answer has ``bit_sync`` set is also checked against the
plant: an epoch with field ``e`` must start a bit exactly when ``(e -
bit_phase) mod Pb = 0``. Fields 0 and 1 are left out, as the interface
allows.

``chan_t`` has six bits and the testbench builds 64 channels, so no channel
number of ``NumChannels`` or more can be asked there. The test therefore
adds a second ``lgn_tracking`` with 8 channels, whose clock runs in this test
only. It asks every number from 0 to 63, each followed by channel 7, which
is started in host operation with bit sync, ``Pb = 20`` and ``Bp = 5``.
Numbers 8 to 63 must answer all zeros.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Result
   * - Answers judged in the 64-channel build
     - 842,326, no mismatch. 2 matched at an edge, and 3 were judged
       without the bit phase because the poller had not read it yet
   * - Registered answer
     - It never moved within its cycle
   * - Pilot
     - Phase lock claimed, 2 slips, the first at cycle 94,644 and the
       declaration read by cycle 95,229. ``sec_sync`` was 0 in 69 answers
       while the lock status word showed the bank's sync flag. All 52,644
       ``LOCK_STATE`` reads agreed, ``LOCK_EVENTS`` 0x067
   * - Host channel
     - One wrap, view phase 9 before and 13 after it. ``sec_sync`` 0
       throughout, all 52,644 ``LOCK_STATE`` reads agreed
   * - Adaptive C/A channel
     - Lock unit's bit phase 13 as in the plant, one wrap. Phase lock and
       false lock together in 38,880 answers, never in Fallback
   * - Host pilot
     - ``sec_sync`` rose once, with the declaration. All 52,644
       ``LOCK_STATE`` reads agreed, 5,876 of them before the declaration
   * - Bit starts against the plant
     - 4,559 dumps, none wrong
   * - 8-channel build
     - 128 answers, 56 of them for channels 8 to 63, none wrong

These figures were measured with ``make test-sim`` for this row alone on
the present false-lock rule. ``make test-verilator`` gave the same figures
under the earlier rule and was not run again. The run takes about 20 to 45 s
in the simulator. To see that the checks can fail, we ran the test twice on a copy
with a deliberately wrong expectation, once with ``tracking`` taken as
phase lock alone and once with ``sec_sync`` following the bank's flag, and
both runs failed. That was before ``sec_sync`` became the declaration in
host operation too, and it was not repeated since. The bit phase of a stopped adaptive channel is not
judged, because the interface does not say whether a stop clears it. E1
pilots (25-chip code, 4 ms epochs) are not run here.

Scenarios of adaptive operation
-------------------------------

The scenario tests (``dv/tracking/tb_tracking_scenarios.svh``) hold
adaptive operation to the bounds of :doc:`interface/lock` ("Bounds of
adaptive operation"), with every mode and gain register at its reset value
and only the gain unit's enable written. Each row runs one seed
(``+SEED=n``) in the correlation-domain testbench with the probes bound, and
every case runs on seeds 1, 2 and 3 in both simulators. A channel starts
as the bounds campaign (``make campaign CAMPAIGNS=bounds``) starts its trial
with the same seed: the plant's noise, the Doppler, the carrier phase, the
bit phase and the secondary offset come from the seed, and the plant adds
the low-quality oscillator of the model's runs. The RTL and the model thus
meet the same signal, though not the same noise draws, since the RTL's
loop moves the NCO differently. Times are taken from the lock status word
of every epoch and the mode events, as the model takes them: phase lock
counts only outside PullIn and Fallback, and a raised ``T`` is Adaptive at
``T`` above one epoch.

Two cases program registers, and only the values under test. The false-lock
case sets the ``b1`` word of every coefficient row to ``T`` (and ``mu1`` to
0), so that the channel runs Adaptive at ``T`` = 1, 4 or 20 ms at 38 dB-Hz,
and then steps the carrier by ``1/(2T)``. The model's case starts its entry
loop exactly ``1/(2T)`` off instead, which the RTL cannot do from the
registers. The case therefore also needs the false-lock flag in the lock
status word after the step, so that a step which the loop pulls through
without a false lock does not count as a correction. The claim case runs host open-loop sets (``T`` of 1, 4 and
20 ms, every gain 0) ``1/(8T)`` and ``1/(2T)`` off at 20 and 30 dB-Hz with
constant data bits, as the model's claim campaign holds its loop, and
counts the intervals with phase lock in the lock status word. A set above
one epoch needs bit sync and may not be pending at a start, so each loop
starts on one epoch with bit sync given and takes its set at the first
bit start, one epoch later.

A miss is printed as a ``scenario`` line with ``NOT MET`` and counted as an
error without ``$error``, because the four-state simulator stops at its
error limit and would hide the lines after it. The lock-step check against
the channel model runs on the adaptive channels of these rows, and the host
loops of the claim case are not compared.

.. list-table::
   :header-rows: 1
   :widths: 28 34 38

   * - Test (seeds 1 to 3)
     - What it runs
     - Bounds and the model on the same seeds
   * - ``tracking_scen_weak_ca_s1`` to ``_s3``
     - GPS C/A at 25, 27 and 30 dB-Hz, 1 Hz off and at the largest start
       error (10, 25 and 25 Hz), 12 s
     - Bit sync, phase lock, Adaptive and raised ``T`` within the weak
       start table, never Lost. The model meets all of them on every seed
       and case
   * - ``tracking_scen_weak_pilot_s1`` to ``_s3``
     - E1 pilot and L5 pilot at 25 and 27 dB-Hz, 1 Hz off and at the
       largest start error (10 and 25 Hz), 12 s
     - Secondary sync, phase lock, Adaptive and raised ``T`` within the
       weak start table, never Lost. The model meets all of them except on
       seed 3 of the L5 pilot at 27 dB-Hz and 25 Hz, which claims lock at
       10.91 s and reaches Adaptive at 10.97 s, past 7.5 and 8.0 s
   * - ``tracking_scen_events_s1`` to ``_s3``
     - GPS C/A at 40 dB-Hz, five channels, 15 s: a quarter-cycle and 40 Hz
       step at 6 s then 40 or 30 dB-Hz, the 515 Hz/s ramp from the start
       and from 6 s, and the signal lost at 6 s
     - Back in Adaptive within 2.0 s (40 dB-Hz) and 6.5 s (30 dB-Hz) of
       the fallback and no fallback after that, Adaptive within 4.0 s of a
       ramp from the start, in Adaptive at 12 s under both ramps, Lost
       within 2.5 s of the loss. In the bounds campaign of the present
       model the ramp from 6 s ends in Adaptive in 100 of 100 trials
   * - ``tracking_scen_false_lock_t1_s1`` to ``_t20_s3``
     - GPS C/A at 38 dB-Hz, Adaptive at ``T`` of 1, 4 or 20 ms, a step of
       ``1/(2T)`` at 4 s
     - False lock flagged after the step, and in Adaptive within
       ``1/(4T)`` of the carrier 5 s after it. The model corrects its own
       case on every seed
   * - ``tracking_scen_claims_s1`` to ``_s3``
     - Twelve open loops off the carrier, 2 s (4 s at 20 ms)
     - Phase lock in under 1% of the intervals of each loop. The model's
       claim campaign claims in at most 0.33% of the intervals of a cell,
       and 23 of its 300 trials at ``T`` = 1 ms, 30 dB-Hz and half of
       ``1/T`` claim 1% or more of their own

Present outcomes
~~~~~~~~~~~~~~~~

Each cell gives the seeds 1, 2 and 3 and names the events missed. The
four-state column is from ``make test-sim`` and the Verilator column from
``make test-verilator``, both on the RTL of e5804e4, and the two give the
same outcome in every cell. A row can meet every outcome and still fail on
its lock-step check (see the known issues).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Case
     - Four-state simulator
     - Verilator
   * - Claims T 1 ms 20 dB-Hz 0.125/T off
     - met; met; met
     - met; met; met
   * - Claims T 1 ms 20 dB-Hz 0.500/T off
     - met; met; met
     - met; met; met
   * - Claims T 1 ms 30 dB-Hz 0.125/T off
     - met; met; met
     - met; met; met
   * - Claims T 1 ms 30 dB-Hz 0.500/T off
     - met; met; met
     - met; met; met
   * - Claims T 4 ms 20 dB-Hz 0.125/T off
     - met; met; met
     - met; met; met
   * - Claims T 4 ms 20 dB-Hz 0.500/T off
     - met; met; met
     - met; met; met
   * - Claims T 4 ms 30 dB-Hz 0.125/T off
     - met; met; met
     - met; met; met
   * - Claims T 4 ms 30 dB-Hz 0.500/T off
     - met; met; met
     - met; met; met
   * - Claims T 20 ms 20 dB-Hz 0.125/T off
     - met; met; met
     - met; met; met
   * - Claims T 20 ms 20 dB-Hz 0.500/T off
     - met; met; met
     - met; met; met
   * - Claims T 20 ms 30 dB-Hz 0.125/T off
     - met; met; met
     - met; met; met
   * - Claims T 20 ms 30 dB-Hz 0.500/T off
     - met; met; met
     - met; met; met
   * - Re-entry at 40 dB-Hz
     - met; met; met
     - met; met; met
   * - Re-entry at 30 dB-Hz
     - met; met; met
     - met; met; met
   * - Ramp 515 Hz/s from the start
     - misses Adaptive; misses Adaptive; met
     - misses Adaptive; misses Adaptive; met
   * - Ramp 515 Hz/s from 6 s
     - met; met; met
     - met; met; met
   * - Loss of signal
     - met; met; met
     - met; met; met
   * - False lock T 1 ms
     - misses T before the step, flagged, corrected; misses T before the step, flagged, corrected; misses T before the step, flagged, corrected
     - misses T before the step, flagged, corrected; misses T before the step, flagged, corrected; misses T before the step, flagged, corrected
   * - False lock T 20 ms
     - misses T before the step, flagged; misses T before the step, flagged; misses T before the step, flagged
     - misses T before the step, flagged; misses T before the step, flagged; misses T before the step, flagged
   * - False lock T 4 ms
     - misses T before the step, corrected; misses T before the step, flagged, corrected; misses T before the step, flagged
     - misses T before the step, corrected; misses T before the step, flagged, corrected; misses T before the step, flagged
   * - Weak start GPS C/A 25 dB-Hz 1 Hz
     - met; misses Adaptive, raised T; met
     - met; misses Adaptive, raised T; met
   * - Weak start GPS C/A 27 dB-Hz 1 Hz
     - met; met; met
     - met; met; met
   * - Weak start GPS C/A 30 dB-Hz 1 Hz
     - met; met; met
     - met; met; met
   * - Weak start GPS C/A 25 dB-Hz 10 Hz
     - met; met; met
     - met; met; met
   * - Weak start GPS C/A 27 dB-Hz 25 Hz
     - met; met; met
     - met; met; met
   * - Weak start GPS C/A 30 dB-Hz 25 Hz
     - misses phase lock; met; met
     - misses phase lock; met; met
   * - Weak start E1 pilot 25 dB-Hz 1 Hz
     - misses Adaptive, raised T; met; met
     - misses Adaptive, raised T; met; met
   * - Weak start E1 pilot 27 dB-Hz 1 Hz
     - misses Adaptive, raised T; met; met
     - misses Adaptive, raised T; met; met
   * - Weak start E1 pilot 25 dB-Hz 10 Hz
     - misses Adaptive, raised T; met; met
     - misses Adaptive, raised T; met; met
   * - Weak start E1 pilot 27 dB-Hz 25 Hz
     - met; met; met
     - met; met; met
   * - Weak start L5 pilot 25 dB-Hz 1 Hz
     - met; met; met
     - met; met; met
   * - Weak start L5 pilot 27 dB-Hz 1 Hz
     - met; met; met
     - met; met; met
   * - Weak start L5 pilot 25 dB-Hz 10 Hz
     - met; met; misses phase lock, Adaptive, raised T, never lost
     - met; met; misses phase lock, Adaptive, raised T, never lost
   * - Weak start L5 pilot 27 dB-Hz 25 Hz
     - met; met; met
     - met; met; met

False lock of a strong data channel`_)
     - See that section
   * - ``tracking_aid_boost``
     - GPS C/A at 45 dB-Hz started 1 Hz off, aiding from the source from
       epoch 10, 98 m/s^2 and 98 m/s^3 from 3 s, ``GAIN_JERK`` at
       10 m/s^3 (`Aiding`_)
     - Own checks pass, lock-step mismatches fail (known issue). Pull-in,
       PLL start, adaptive from epoch 896, 2.21 deg rms and 8.32 deg worst
       over the second half of the boost, no slip, 350 aided jerks.
       ``GAIN_CHAN_QA`` 9.6038 m^2/s^5 (98^2 x 1 ms, the model 9.6040),
       where ``GAIN_JERK`` would give 0.1
   * - ``tracking_jitter_gain``
     - The 30 dB-Hz jitter run of ``tracking_jitter_30dbhz`` on a set that
       the gain unit made for a helper channel (3-state PIF, T = 20 ms, BN
       asked at 10 Hz and clamped by BN T to 8.84 Hz), loaded by the host,
       against the floating-point loop on the model's real gains for the
       same set
     - Pass. 5.7178 deg against 5.7181 deg, a difference of -0.0003 deg
   * - ``tracking_gain_limit_normal``
     - All 64 channels in adaptive operation on Kalman gains, GPS C/A, E1
       pilot, L5 pilot and L5 data at 25 to 50 dB-Hz with the registers at
       their reset values. After 2 s every C/N0 moves 4 dB towards
       37.5 dB-Hz for 1.5 s and then back for 1.5 s. No solve may stop at
       the iteration limit (``GAIN_LIMIT_COUNT``, ``gain_limit_o``,
       ``GAIN_CHAN_FLAGS[0]`` and bit 19 of the lock status word), and at
       least 16 adaptive channels must get two or more warm Kalman sets
     - Fails (known issue). On the RTL of ``bc77334``, 145 of the solves
       stopped at the limit of 48 on 23 channels from 33.7 dB-Hz up (GPS
       C/A and L5, and two of the E1 channels), with 347 warm Kalman sets
       in all. The gain model stops 124 of those sets at the limit as well,
       so the warm recursion of the specification itself does not converge
       within 48 iterations there

These figures were measured with ``make test-sim`` on the same merge
(tracking ``bd5222d``, gain ``94bfe21``, lock ``d9bac50``). Each test takes 10 to 45 s in the
simulator, and ``tracking_gain_bandwidth`` about a minute with its script.
The adaptive tests run in the simulator only, except
``tracking_gain_limit_normal`` and the ``tracking_false_lock_step`` rows,
which also run in Verilator.

Most failures share one cause: channels that reach the adaptive state lose
phase lock again and cycle between adaptive and fallback, and a weak channel
ends lost. The default pull-in set (a two-state FLL at 10 Hz on half-epoch
samples) leaves about 20 Hz rms of frequency noise and a rate state of a few
hundred Hz/s at 40 dB-Hz, and the PLL start-up and adaptive sets inherit
that rate state. In the L5 trace of ``tracking_mode_sequence`` the rate
state is 400 Hz/s when the adaptive state is entered and 340 Hz/s fifty
epochs later, when a 25 Hz frequency jump drops phase lock.


Lock-step check against the channel model
-----------------------------------------

Every adaptive channel of the tracking testbench also runs through the
adaptive channel model (``dv/tracking/trk_adaptive_pkg.sv``, the same model
that the campaigns of :doc:`design/lock` use). The check lives in
``dv/tracking/trk_lockstep_pkg.sv`` with its glue in
``dv/tracking/tb_tracking_lockstep.svh``. It keeps one model channel per
channel under test and feeds it exactly what ``lgn_tracking`` received: the
dumps that the testbench's ``offer_dump`` transferred on the dump input
(partial dumps and dumps of another generation left out), and every
register write to the gain and lock global blocks, which it turns into
model parameters. The model never drives the plant. It is compared with the
design at these points:

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Point
     - Design side
     - Model side and tolerance
   * - Interval
     - An NCO update closes the interval whose last dump has sample index
       ``apply_index - 80``. Its length is the number of dumps since the
       last update. An interval of the open-loop set (bit 0 of the lock
       status word clear at its dumps, as after a start before the first
       gain set and in Lost) sends no update and closes after the word's
       ``T`` dumps
     - The model's own ``T`` and loop mode for that interval, or its choice
       before the last change (the solve and the pending slot lag the
       model's instant choice) during the first three intervals after it,
       and with the gain probe until a result of the new mode has arrived
       before the interval began. The model runs an open-loop interval on
       a set with every gain zero. The first interval of a generation is
       not compared
   * - NCO words
     - ``carr_freq``, ``carr_rate`` and ``code_freq`` of the update
     - The model closes the interval on the sets that may have run it,
       newest first (the last four distinct gain results with that ``T``
       taken before the interval began, then its own), and goes on with
       the first whose words are within the tolerance, or else the
       closest. An interval that does not follow the last epoch of a
       period (the boundary rule of the loop, with the loop's sync from
       bits 3 and 4 of the lock status word) can only have run the set of
       the interval before it, so that set is the only result tried. Each word must be within its tolerance of the
       design's: 0.02 Hz, 0.05 Hz/s and 0.01 chip/s, plus 2^-6 of the
       word's step from the previous update, plus two discriminator LSBs
       (2^-15 cycle) through each gain, plus, for the FLL terms, the angle
       that the rounding of the FLL halves to 2^-(6 + log2 T) can move.
       Intervals that ran a set no result carries, the first two intervals
       of a generation and aided updates are counted but not compared.
       After every update the model's estimator takes the design's words
   * - Mode
     - ``LOCK_STATE`` mode field of the lock status word at the dump after
       the interval
     - The model's mode after the same interval. A difference is admissible
       when a decision of that interval was near a threshold (see below).
       Either way the model closes the interval again from its state before
       it with the design's mode imposed, so both go on from the same
       branch
   * - Phase lock and false lock
     - Bits 1 and 2 of the same lock status word
     - The model's claim and flag. A claim is admissible within the margin
       below, but never while the model holds claims after a false-lock
       step (``2^Cf`` intervals, the interval of the step included). The
       model then takes the design's flags
   * - False-lock step
     - Every ``freq_step_t`` of the channel's generation at the lock unit's
       ``step_o`` (probe ``trk_lock_probe``)
     - The model's steps in order, with the same ``down``. The model asks
       for a step after the interval that would set strong false lock,
       and its estimator adds ``S`` to ``f+`` at the next interval whose
       set has the loop enabled (an open-loop interval keeps the step
       waiting). A step of one side that the other has not matched within
       two intervals is a mismatch, and one of the design alone then goes
       to the model. The NCO words of the update that takes the step are
       compared like any other, with the tolerance's part for the word's
       step taken without ``S``
   * - Gain result
     - Every result of the channel's generation at the gain unit's output
       (probe ``trk_gain_probe``)
     - The model's set for the result's mode at the C/N0, ``false_lock``
       and ``fl_strong`` of the last gain status, on a copy of the model:
       enable, ``T``, loop mode, PLL and
       FLL states exactly, ``bn``, ``gc``, ``gf``, ``gr``, ``hf``, ``hr``
       within 2^-6 relative (``bn`` plus 1/256 Hz), ``settle`` within 1 ms
       plus 2^-6. ``Dp`` and ``Di`` are copied from registers and not
       compared, and neither is the ``bn`` of a Kalman set, which the
       specification does not define. The model's copy takes ``synced``
       from the status. A set that matches at the C/N0 of the status
       before, or of any status since the channel's last result (the solve
       reads the C/N0 when it starts), at C/N0 1/32 dB-Hz either side, with
       the hold margin 1/8 degree either side, or with ``T`` rounded down
       where the rule's ``T`` lies within 2^-12 of a whole number (the
       model rounds up there) is admissible. The first result after a
       status may come from a solve that started before that status
       arrived, because a solve reads the channel's state when it starts,
       so for that result the set at the whole status before (C/N0 and
       both false-lock flags) is admissible too
   * - C/N0
     - ``cn0`` of every gain status (without the probes, bits 31:24 of the
       lock status word)
     - The model's own meter within 0.25 dB-Hz (0.375 dB-Hz against the
       quarter-dB status word). The specification does not say whether a
       bit-sync declaration or watch clear changes the bias term of its own
       epoch, so the model's estimate with the bit sync that the epoch
       started with is admissible too. The model's gain rules and mode
       machine then take the design's C/N0, so a meter difference is
       reported once and does not spread. A status C/N0 of 0 leaves the
       model's validity as its own epoch count gives it, because a valid
       estimate reads 0 when ``S <= 0``
   * - Sync, presence
     - ``synced`` and ``absent`` of every gain status
     - The model's sync may trail or lead by 40 statuses. Past that it is a
       mismatch and the model takes the design's sync (the bit phase or
       secondary offset of its own scores, and a dropped bit sync keeps its
       histogram as the watch does). A pilot's secondary offset is set to
       zero when the design's declaration first shows, in the dumps' flag
       or the status, because its corrections then move the bank's index,
       and from then the model wipes with the dumps' chips as the loop
       does. A host ``CmdSecCorrect`` reaches the model as it reaches the
       lock unit. ``absent`` must agree with the model's state before or
       after the epoch of the status, because the status of an epoch that
       fills a window can leave before the presence state is written, and
       it is admissible within 2/16 dB-Hz of the presence level in force.
       The model then takes the design's state
   * - Gain status false lock
     - ``false_lock`` and ``fl_strong`` of the status
     - ``false_lock`` is compared through the lock status word above.
       ``fl_strong`` is in no lock status word, so at the dump after each
       interval the model's strong flag is compared with that of the last
       gain status, when that status agrees with the lock status word on
       ``false_lock``, and the model then takes the design's flag

A decision is near a threshold, and either outcome admissible, when the
specification says so or the arithmetic cannot settle it: a presence level
within 2/16 dB-Hz of the present or absent level (the two steps of the
logarithm that the lock unit's specification allows, where this plan gave
1/16 before), a claim with ``D_on^2``
within 2^-4 of ``k^2 V``, a hold test (entry search) whose outcome changes
with the 15-degree limit 1/8 degree either side or C/N0 1/32 dB-Hz either
side, and a wait (``W_pull``, ``W_hold``, ``W_rehold``, ``W_start``,
``W_re``, ``LOCK_TIMEOUT`` in Adaptive, ``LOST_TIME``) that lies within one
interval of the time it bounds. The lock unit counts whole milliseconds of
a settling time that the model keeps in full, so a transition decided by a
wait may come one interval early or late. In a test without the gain probe
the check cannot see which set ran an interval, and the model's own set
leads the design's by up to three intervals, so the FLL time behind
``W_pull`` is admissible three intervals further on either side.

Each compared channel prints one line at the end of the test with the
intervals and transitions seen and, for every point above, the checks, the
mismatches and the admissible differences (``checked/mismatched/admissible``),
and the first six mismatches of each kind are logged as they happen. A
mode or set mismatch that persists over consecutive intervals counts once.
The line is also printed when the test stops at an earlier failed check. A
channel with any mismatch fails one check of the test. The model has
parameters for GPS C/A data, the E1 pilot and the L5 pilot (a test may
change the model's bit period after the start). Channels of
another component (E1 and L5 data) are named in the log and left out, and
register writes the model does not read are listed. ``+NO_LOCKSTEP`` turns
the check off, and no test in the lists uses it.

Every channel started by ``adaptive_start`` is compared. A test that starts
an adaptive channel another way calls ``lockstep_start(c, kind, pilot)``
right after the start command, and ``lockstep_report()`` at its end
(``adaptive_report`` calls it).


First mismatches and their causes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We went through the adaptive tests that failed on lock-step mismatches
alone, took the first mismatch of each and judged it against the
specification. Most of them were the check's or the model's, and each
correction brought the next mismatch to the front. The table gives the
first mismatch of every test on the check and model as they were, with the
channel, the interval (by its last epoch), the field and both values.
``tracking_adaptive``, ``tracking_scen_events_s1`` and
``tracking_scen_events_s3`` were first run after the open-loop correction,
so their rows give the first mismatch on that check.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - First mismatch
     - Cause
   * - ``tracking_adaptive_pilot``
     - Channel 3, interval to epoch 15, phase lock: RTL 1, model 0
     - Check. The first interval after a start runs the open-loop set and
       sends no update, and the check merged it into the next one, so the
       model's detector counted one interval fewer and reached ``NL`` one
       interval late
   * - ``tracking_bit_wrong_phase``, ``tracking_restart_solve``
     - Channel 0, update at epoch 3, code word 0.29 chip/s off
     - Check, the same merged interval (its DLL closed on two epochs)
   * - ``tracking_adaptive``
     - Channel 0, interval to epoch 550, mode: RTL PullIn, model PllStart
     - Check. Without the gain probe the model's own pull-in set starts its
       FLL time up to three intervals ahead of the design's
   * - ``tracking_false_lock_mode``
     - Channel 0, update at epoch 3, code word 0.19 chip/s off. Once the
       check was corrected, interval to epoch 1799: RTL ``T`` = 20, model
       ``T`` = 1
     - Check, then model. The model solved its adaptive set again only on
       a C/N0 step, while the gain unit solves again when ``synced``
       changes
   * - ``tracking_sec_wrong_offset``
     - Channel 0, pull-in result at 39.4 dB-Hz: RTL ``bn`` 8.840 Hz and
       ``settle`` 254 ms, model 12.0 Hz and 187 ms
     - Model. The ``bn`` and ``settle`` of an FLL-only set belong to the
       clamped design product ``x / Ti``
   * - ``tracking_sec_sync_host``
     - Channel 0, status of epoch 99, ``absent``: RTL 0, model 1
     - Check. The status of the epoch that fills a presence window can
       leave before the presence state is written
   * - ``tracking_gain_limit_normal``
     - Channel 22, interval to epoch 15, phase lock, as above
     - Check
   * - ``tracking_scen_events_s2``
     - Channels 0 to 4, interval to epoch 15, phase lock, as above
     - Check
   * - ``tracking_scen_events_s1``
     - Channel 2, pull-in result at 36.7 dB-Hz: RTL ``bn`` 0.977 Hz and
       ``settle`` 2,303 ms, model 0.825 Hz and 2,727 ms
     - Model, the clamp of ``x / Ti`` as in ``tracking_sec_wrong_offset``
   * - ``tracking_scen_events_s3``
     - Channel 2, interval to epoch 1654: RTL FLL-only, model PLL of three
       states
     - Check. A replay onto the design's mode had left the set check on
       the model's own earlier choice

The corrections that followed, in the order the mismatches showed them:

* Check. An interval that does not follow the last epoch of a period can
  only have run the set of the interval before it. Without that rule the
  check chose a newer set that fitted the words as well, and the split of
  the estimator between its state and its proportional term went wrong at
  the next interval (``tracking_bit_wrong_phase``, 0.053 Hz at epoch 9,790).
* Check. A replay onto the design's mode moves the model's set choice, and
  the set check now follows it.
* Check. The duplicate test of the candidate sets compared with results
  that arrived too late to run the interval, and so dropped the one that ran
  (``tracking_sec_sync_host``, code word 0.12 chip/s off at epoch 126).
* Check. After a mode change the design runs the old set until the gain
  unit answers. With five channels the solves take longer than three
  intervals of this testbench, so with the probe the check waits for a
  result of the new mode.
* Check. A solve reads the C/N0 when it starts, which the probe does not
  show, so a result may match the C/N0 of any status since the channel's
  last result (``tracking_scen_events_s2``, a fallback set 2.7% wider in
  the RTL).
* Check. ``GAIN_CHAN_CFG.kalman`` of the channel, the loop's sync from the
  lock status word (the loop ignores the bank's flag after a clear), a
  forced bit-sync clear that keeps the histogram, a status C/N0 of 0 that
  no longer makes the model's estimate invalid, the expected set fitted to
  the status's ``synced``, and ``start_kalman``, which the unit ignores.
* Model. The noise power of the phase-lock detector, the presence test and
  the secondary scores is held between the epoch counts 1, 2, 4 and so on
  and then between block ends. The model used a running mean.
* Model. Bit sync is declared or cleared only after a count. The model
  declared again in the epoch after a watch clear.
* Model. The secondary score ``q`` follows the noise exponent exactly, and
  the secondary watch runs after a declaration. Sync is set with the last
  of the ``o`` slips, and a host correction settles 63 epochs later, which
  also delays the meter's consecutive products. The model had no watch.
* Model. An entry set with ``entry_fll`` at 0 takes the adaptive rule's
  assist, and a Kalman set settles as a two-state loop at its row's
  bandwidth.
* Model. Once synchronized, a new set starts only after the last epoch of
  a period, and the active set runs on until then. The model started the
  new set at one epoch instead.
* Check and plan. The specification leaves open whether a bit-sync
  declaration changes the bias of the meter's own epoch, and allows the
  presence level two logarithm steps, so those are admissible now.

No first mismatch was the RTL's. After the corrections,
``make test-sim TESTS="..."`` on these tests gave:

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Test
     - Outcome
     - Lock-step mismatches
   * - ``tracking_adaptive``, ``tracking_adaptive_pilot``,
       ``tracking_bit_wrong_phase``, ``tracking_false_lock_mode``,
       ``tracking_restart_solve``, ``tracking_sec_sync_host``,
       ``tracking_sec_wrong_offset``
     - Pass
     - None
   * - ``tracking_gain_limit_normal``
     - Fail
     - 84 on 18 of 54 channels (3 mode, 10 set, 71 NCO)
   * - ``tracking_scen_events_s1``, ``tracking_scen_events_s3``
     - Fail
     - None. The test's outcome "ramp 515 Hz/s from 6 s, Adaptive at 12 s"
       is unmet, and the model loses that channel too
   * - ``tracking_scen_events_s2``
     - Fail
     - 5 NCO on two channels, and the same unmet outcome

The mismatches that remain are listed in the known issues.


Results on this release
~~~~~~~~~~~~~~~~~~~~~~~

The table below was taken on the RTL before the hold test, the entry
search, the presence test, the claim margin and the new false-lock rule,
and on the check and model before the corrections of the previous section,
so the outcomes given there replace its rows of those tests. The other
rows were not run again. It gives the mismatches of every adaptive test in
``make test-sim``, with the admissible differences in parentheses. ``make test-verilator`` ran
``tracking_adaptive``, ``tracking_adaptive_pilot``,
``tracking_adaptive_data``, ``tracking_gain_limit_normal``,
``tracking_mode_sequence``, ``tracking_reentry_hold``,
``tracking_false_lock_mode``, ``tracking_weak_start``,
``tracking_ramp_515`` and ``tracking_cn0_dip`` on the model before its
pull-in set was moved to one epoch, and each gave the counts that the
simulator gave on that model. Those runs were not repeated on the final
model. ``tracking_adaptive_data`` and the host
tests ``tracking_cn0_target``, ``tracking_bit_sync_25`` and
``tracking_host_sec_sync`` compare no channel and pass.
``tracking_sec_sync`` and ``tracking_gain_limit_normal`` stop at the
simulator's error limit, so their rows cover the channels reported by then.
In Verilator ``tracking_gain_limit_normal`` ran to its end (368 s) and
compared 54 channels: 70 mode, 97 set, 1,502 result and 121 NCO mismatches
in 141,787 compared updates. ``tracking_jitter_gain`` prints its helper channel's line
but does not judge it, because the host takes the channel over once its
set is captured.

.. list-table:: Lock-step mismatches on the RTL of this release, ``make test-sim``
   :header-rows: 1
   :widths: 26 8 14 8 8 8 8 8 8 10

   * - Test
     - Channels
     - Intervals, NCO compared
     - Mode
     - Set
     - Gain result
     - NCO
     - C/N0
     - Flags
     - Presence, sync
   * - ``tracking_adaptive``
     - 1
     - 2997, 0
     - 3 (3)
     - 0 (0)
     - 0
     - 0
     - 0
     - 5
     - 0, 0
   * - ``tracking_adaptive_pilot``
     - 1
     - 762, 0
     - 2 (0)
     - 0 (15)
     - 0
     - 0
     - 0
     - 4
     - 0, 0
   * - ``tracking_aid_boost``
     - 1
     - 6998, 7
     - 0 (0)
     - 0 (2)
     - 4
     - 1
     - 0
     - 1
     - 0, 0
   * - ``tracking_bit_wrong_phase``
     - 1
     - 9998, 9996
     - 1 (1)
     - 1 (0)
     - 2
     - 0
     - 19
     - 3
     - 0, 2
   * - ``tracking_boost``
     - 1
     - 6998, 6996
     - 0 (0)
     - 0 (2)
     - 0
     - 1
     - 1
     - 1
     - 0, 0
   * - ``tracking_cn0_dip``
     - 1
     - 4755, 4752
     - 1 (0)
     - 3 (7)
     - 1
     - 13
     - 1
     - 9
     - 3, 0
   * - ``tracking_false_lock_mode``
     - 1
     - 2189, 2187
     - 1 (2)
     - 2 (2)
     - 5
     - 0
     - 0
     - 5
     - 0, 0
   * - ``tracking_gain_bandwidth``
     - 4
     - 7013, 7004
     - 7 (5)
     - 8 (94)
     - 336
     - 5
     - 1
     - 51
     - 34, 0
   * - ``tracking_gain_limit_normal``
     - 18
     - 39902, 39848
     - 20 (2)
     - 20 (364)
     - 700
     - 70
     - 1628
     - 1997
     - 174, 2
   * - ``tracking_jerk_gain``
     - 1
     - 3498, 3496
     - 0 (0)
     - 0 (2)
     - 0
     - 0
     - 0
     - 1
     - 0, 0
   * - ``tracking_jitter_gain``
     - 1
     - 1800, 1798
     - 2 (1)
     - 1 (0)
     - 2
     - 0
     - 0
     - 5
     - 0, 0
   * - ``tracking_lost_stop``
     - 1
     - 2109, 2107
     - 2 (1)
     - 2 (1)
     - 12
     - 1
     - 0
     - 6
     - 49, 0
   * - ``tracking_mode_sequence``
     - 3
     - 10671, 10665
     - 0 (0)
     - 1 (15)
     - 5
     - 2
     - 2
     - 6
     - 0, 0
   * - ``tracking_ramp_515``
     - 2
     - 21678, 21674
     - 0 (1)
     - 1 (4)
     - 1
     - 1
     - 0
     - 3
     - 0, 0
   * - ``tracking_ramp_515_pilot``
     - 1
     - 3225, 3223
     - 1 (1)
     - 2 (36)
     - 82
     - 0
     - 0
     - 3
     - 48, 0
   * - ``tracking_reentry_hold``
     - 1
     - 8329, 8327
     - 2 (2)
     - 3 (13)
     - 4
     - 0
     - 0
     - 3
     - 2, 0
   * - ``tracking_restart_solve``
     - 1
     - 298, 296
     - 1 (0)
     - 1 (0)
     - 2
     - 1
     - 0
     - 3
     - 0, 0
   * - ``tracking_sec_sync``
     - 45
     - 26160, 26059
     - 24 (9)
     - 0 (0)
     - 965
     - 35
     - 426
     - 704
     - 109, 2
   * - ``tracking_sec_sync_host``
     - 2
     - 1309, 1304
     - 3 (2)
     - 0 (0)
     - 35
     - 1
     - 386
     - 94
     - 10, 0
   * - ``tracking_sec_wrong_offset``
     - 1
     - 7998, 7996
     - 1 (1)
     - 1 (15)
     - 3
     - 0
     - 0
     - 2
     - 0, 1
   * - ``tracking_t_before_bit_sync``
     - 1
     - 1955, 1953
     - 0 (1)
     - 2 (0)
     - 0
     - 1
     - 0
     - 1
     - 0, 0
   * - ``tracking_weak_adaptive``
     - 1
     - 3568, 3565
     - 1 (0)
     - 0 (0)
     - 62
     - 2
     - 229
     - 48
     - 74, 0
   * - ``tracking_weak_slip``
     - 1
     - 3199, 3197
     - 2 (1)
     - 2 (0)
     - 21
     - 0
     - 0
     - 27
     - 8, 0
   * - ``tracking_weak_start``
     - 3
     - 10618, 10609
     - 3 (0)
     - 0 (0)
     - 346
     - 5
     - 0
     - 89
     - 123, 0

Every difference seen follows from the rules that the RTL does not have
yet. ``tracking_mode_sequence`` shows them all on its E1 pilot (channel
1, 40 dB-Hz):

* Before C/N0 is valid the gain unit sends a two-state pull-in FLL at
  10 Hz (``settle`` 225 ms), where the specification's set runs no loop.
* The lock unit claims phase lock in PullIn at epoch 25, where the claim
  margin of three standard deviations keeps the model's ``D_on`` below its
  bound.
* The channel enters PllStart at epoch 63, and the gain unit's start-up
  set is a three-state PLL at ``T`` = 1 and 44.2 Hz, where the entry search
  gives ``T`` = 5 (20 ms) at 8.84 Hz.

The NCO words agree on all but a few intervals of a test, mostly within a
hundredth of a hertz. The exceptions are code words that moved by 0.4 to
0.8 chip/s with no DLL gain in the set, and pairs of frequency gaps of
about 60 Hz in ``tracking_gain_limit_normal``, where the set that ran was
not among the check's candidates. Neither was analysed further. The C/N0
of the model's meter is within 0.25 dB-Hz of the lock unit's on GPS C/A
and most pilots, but reads up to 1.4 dB-Hz low on E1 pilots near
24 dB-Hz (``tracking_sec_sync_host``) and 0.35 dB-Hz low near 13 dB-Hz
(``tracking_weak_adaptive``). Which side departs from the specification
there was not settled.


C/N0 acceptance and the review rows
-----------------------------------

The C/N0 figures are judged on the lock unit alone (``tb_lock``) and inside
tracking, and once at the top level. The truth of a channel is the C/N0
that the plant or the lock testbench was programmed with, per component: a
prompt amplitude ``A`` on noise of variance ``sigma^2`` per rail and epoch
``T`` is ``10 log10(A^2 / (2 sigma^2 T))`` dB-Hz, and each component of a
two-component channel carries that C/N0 on its own.

The lock unit's acceptance tests are in ``dv/lock/tb_lock_cn0_tests.svh``.
``lock_cn0_stats`` runs each of the 25 cells (GPS C/A, E1-B, E1-C, the L5
pilot and L5 data at 25, 30, 35, 40 and 45 dB-Hz) on all 64 channels of the
unit, each channel with its own noise, and reads the estimate after 1 s of
epochs. The channels meet their signal as in operation:

* the channels run in adaptive operation with the registers at their reset
  values, so bit and secondary sync are found, or not, by the unit itself. The bank starts the secondary index at
  0 while the true offset is random, and the testbench applies the unit's
  slips as the bank would;
* an interval observation (``T`` = 1, FLL-assisted PLL) goes with every
  epoch, so the phase-lock detector runs;
* the carrier phase wanders like that of a 5 Hz PLL, a first-order process
  with the loop's correlation time and the rule-of-thumb thermal jitter
  (about 12 degrees at 25 dB-Hz on 1 ms epochs);
* E1-B, E1-C, the L5 pilot and L5 data are started with both components
  and carry the other one in ``other_prompt`` and ``other_half``, at the
  same C/N0 with its own symbols, in phase on E1 and 90 degrees off on L5,
  so the meter takes both by default (``+ONE_COMPONENT`` starts them with
  one component and no other taps).

A cell passes when at least 95% of its 64 estimates are within 1 dB. Each
cell prints that fraction with the mean, RMS and worst error.
``lock_cn0_stats`` and ``lock_cn0_stats_seed2`` differ only in the seed set
(``+SEED``). ``lock_cn0_step`` runs eight channels of each kind at 40 dB-Hz
for 3 s, then 30 dB-Hz for 3 s, then 40 dB-Hz again, and measures for each
step the time after which the estimate stays within 1 dB of the new level.
By the specification the sums hold only epochs after the step once 2^A ms
(1,024 ms) have passed, so each step must be followed within 1,124 ms,
which leaves 100 ms for the spread of a fresh estimate. ``lock_cn0`` and ``lock_cn0_presync`` read one
channel per cell, as before.

At the top level the truth is the C/N0 after the front end's 4-bit
quantizer (see the lock interface), which the model gives from the signal
amplitude and the noise: 24.91 dB-Hz for a 25 dB-Hz input at a noise of
2 LSB rms. We split the C/A error of ``top_cn0_weak`` into its parts:

* the quantizer takes 0.09 dB, which is now part of the truth;
* the estimate spreads. ``dv/top/cn0_spread.py`` runs the same signal,
  noise, quantizer and carrier table through the meter's sums, with
  consecutive products and the bias term of ``Pb = 20``, for 300 noise
  seeds. A 1-second estimate at 25 dB-Hz has a mean 0.03 dB below the
  truth and an RMS spread of 0.56 dB, and 91.7% of the seeds are within
  1 dB (92.7% without the quantizer). The requirement's 1 dB at 25 dB-Hz
  after 1 s is therefore met by about nine runs in ten of an exact meter,
  and a single run cannot show it;
* in the run of ``top_cn0_weak`` (seed 1) the meter's sums taken by the
  testbench from the dumps up to the checked record give 24.03 dB-Hz, so
  the noise of this seed takes 0.88 dB;
* the record reads 23.50 dB-Hz, 0.53 dB below those sums. The record's
  quarter-dB step and the log table explain at most 0.375 dB of that. The
  value lies between the consecutive products (24.03) and the in-phase
  term ``Re(p)^2 - |h - g|^2 / 2`` of the same dumps (22.34), as if the
  in-phase term had been taken in about a quarter to a third of the epochs.
  The channel runs open loop, so its carrier phase is not that of the
  signal and the in-phase term loses power. The Verilator run draws other
  noise and shows the same gap: its sums give 24.76 dB-Hz (in-phase
  24.26) and its record reads 24.25 dB-Hz, 0.51 dB below;
* the code is not tracked in host operation, so no DLL error enters.

Inside tracking, every adaptive test starts from the register reset values
of the lock unit, and ``adaptive_init`` writes ``GAIN_CTRL`` as 0x1 before
what the test itself is about. That value sets ``enable`` but also leaves
``start_pll`` at 3 and ``entry_fll`` at 0, so those tests run a
three-state entry set without an entry assist. ``tracking_ramp_515``
writes the reset value with ``enable`` (0x8200_2001), as its case of the
bounds needs. ``tracking_weak_adaptive`` no longer lowers ``PLL_CN0`` and
``REENTRY_CN0``, and ``tracking_ramp_515`` no longer writes ``START_HOLD``.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Tests
     - What they run and ask
   * - R10
     - ``tracking_cn0_dip``, ``tracking_reentry_hold``
     - GPS C/A at 40 dB-Hz. The dip runs 0.7 s at 15 dB-Hz and then
       30 dB-Hz. The presence test must mark the channel absent in the dip
       (``LOCK_STATE`` read every 50 epochs), so that it coasts. A fallback
       is allowed, and from Fallback the channel must go to ``Reentry``
       (never PllStart). It must not be lost, must be in Adaptive 9.5 s
       after the dip (the 9 s bound of the step case) with bit sync and
       within 2 Hz. ``tracking_reentry_hold``
       fades to 10 dB-Hz for 300 ms and asks that no re-entry at 40 dB-Hz
       times out into Fallback, before or after the fade
   * - R12, S1, L3
     - ``lock_cn0_stats``, ``lock_cn0_stats_seed2``, ``lock_cn0``,
       ``lock_cn0_presync``, ``lock_cn0_step`` (both simulators),
       ``tracking_cn0_target``, ``top_cn0_weak``
     - As above. ``top_cn0_weak`` runs one C/A channel and one E1 channel
       (tracked on its pilot, 4 ms epochs in the meter, both components as
       from reset) at 25 dB-Hz from the front-end model, in host operation
       with the open-loop set on the signal's own carrier and code. It
       compares the C/N0 of the first measurement record after 1 s of the
       meter's epochs with the truth after the quantizer (24.91 dB-Hz), and
       the C/A record with the meter's sums taken by the testbench from the
       dumps of the same run, within 0.5 dB. Codes of 16 chips keep that
       second to 0.75M samples
   * - L1
     - ``tracking_weak_start``, ``tracking_weak_slip``,
       ``tracking_weak_adaptive``
     - Starts at 25, 27 and 30 dB-Hz, 1 Hz off, must hold phase lock over
       their last 2 s of 8 s and end in Adaptive. A channel in Adaptive at
       40 dB-Hz that drops to 20 dB-Hz must slip (counted from the plant's
       phase error), must not claim lock while it slips, and must leave
       Adaptive
   * - L2
     - ``tracking_ramp_515_pilot``, ``tracking_ramp_515``
     - An L5 pilot in Adaptive at 40 dB-Hz meets a 30 Hz step and 515 Hz/s
       for 2 s. It must lose lock, run the Fallback FLL with ``T`` above one
       epoch and at most 20 epochs (10 ms halves), and end in Adaptive
       within 2 Hz. ``tracking_ramp_515`` runs the ramp case of the bounds
       (1 Hz off, 515 Hz/s from 1 ms to 11 ms). Each channel must reach
       Adaptive within the 9.5 s bound, be in Adaptive at 12 s within
       2 Hz, never be lost and hold Adaptive over its last 2 s
   * - L5
     - ``tracking_sec_wrong_offset``, ``tracking_bit_wrong_phase``
     - After sync, the plant moves the pilot's secondary code by 7 chips or
       the data bits by 7 epochs. The unit must send ``SyncClear``, run
       ``T`` = 1 again, and find the new offset or bit phase without the
       host
   * - S1, L5
     - ``tracking_sec_sync``, ``tracking_sec_sync_host``
     - Every offset of the 20-chip L5 pilot code, the 25-chip E1-C code and
       the 10-chip L5 data code at 25 dB-Hz in adaptive operation, with
       sync declared within 1,000 ms and the bank's index right at the end.
       In the second test a host ``SEC_CORRECT`` with the right amount
       50 ms after the start must end the search (no slip after it)

The figures below were measured with ``make test-sim`` on this branch with
the work of the gain, mode and meter branches merged (``075df5a``),
one or two tests at a time on a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``lock_cn0_stats``
     - Fails. 23 of 25 cells pass. GPS C/A at 25 dB-Hz has 60 of 64 within
       1 dB (mean -0.05 dB, RMS 0.52 dB, worst 1.50 dB, no bit sync within
       the second) and the L5 pilot at 25 dB-Hz 60 of 64 (RMS 0.55 dB, worst
       1.56 dB). Every pilot and L5 data channel has secondary sync after
       1 s. From 30 to 45 dB-Hz every cell has 64 of 64, with RMS errors of
       0.10 to 0.31 dB. 178 s
   * - ``lock_cn0_stats_seed2``
     - Fails. 23 of 25 cells pass. GPS C/A at 25 dB-Hz has 60 of 64 within
       1 dB (mean +0.04 dB, RMS 0.59 dB, worst 1.56 dB) and L5 data at
       25 dB-Hz 59 of 64 (mean -0.20 dB, RMS 0.57 dB, worst 1.38 dB). From
       30 to 45 dB-Hz every cell has 64 of 64. 165 s
   * - ``lock_cn0_step``
     - Pass. The slowest channel of each kind is within 1 dB of 30 dB-Hz
       840 ms after the step down and of 40 dB-Hz 656 ms after the step up
   * - ``lock_cn0``, ``lock_cn0_presync``
     - Pass (four-state simulator)
   * - Verilator rows of the five lock tests (``make test-verilator``)
     - ``lock_cn0``, ``lock_cn0_presync``, ``lock_cn0_step`` and
       ``lock_cn0_stats_seed2`` pass. ``lock_cn0_stats`` fails in one cell,
       E1-B at 25 dB-Hz with 60 of 64 (RMS 0.48 dB). The step test gives the
       same 840 and 656 ms. ``lock_cn0_stats`` took 45 s and
       ``lock_cn0_stats_seed2`` 50 s, against 61 to 178 s in the four-state
       simulator
   * - ``tracking_cn0_target``
     - Pass. All 25 figures within 1 dB. The worst is the E1 pilot before
       secondary sync at 25 dB-Hz (24.00, -1.00 dB), then the L5 pilot at
       25 dB-Hz (-0.81 dB). GPS C/A is within 0.13 dB at every level
   * - ``top_cn0_weak``
     - Fails. The C/A record after 1 s reads 23.50 dB-Hz (-1.41 dB), and
       the meter's sums over the same run's dumps give 24.03 dB-Hz with the
       consecutive products, 23.92 with the half products and 22.34 with the
       in-phase term. The E1 record reads 25.25 dB-Hz (+0.34 dB) with the
       lock unit of this RTL, which still reads bit 4 of ``LOCK_CFG`` as
       ``BOTH`` and so uses the pilot alone. 174 to 247 s in the four-state
       simulator on the shared machine. In Verilator the C/A record reads
       24.25 dB-Hz against 24.76 from its dumps, and the E1 record
       23.50 dB-Hz (-1.41 dB), in 723 s
   * - ``tracking_sec_sync``
     - Fails. The channels stay in PullIn, and 17 of 20 L5 pilot offsets
       and E1-C offsets 1, 12 and 21 are not declared within 1 s when the
       run stops at 20 failed checks
   * - ``tracking_sec_sync_host``
     - Pass. Secondary sync set and the index right on all three channels,
       no slip after the host correction
   * - ``tracking_weak_start``
     - Fails. 25 and 27 dB-Hz are lost in PullIn after 1.26 and 1.37 s,
       30 dB-Hz stays in PullIn, 67 Hz off. Phase lock is claimed in 0%, 1%
       and 10% of the epochs in which the carrier is over 50 Hz off
   * - ``tracking_weak_slip``
     - Fails. 39 half cycles slipped in the last 1.5 s at 20 dB-Hz, in
       Fallback, with phase lock claimed in 39% of those epochs
   * - ``tracking_weak_adaptive``
     - Fails. The channel stays in PullIn and is lost at 3.56 s
   * - ``tracking_reentry_hold``
     - Pass. PullIn, PllStart, Adaptive, Fallback in the fade, Reentry and
       Adaptive. No re-entry falls back at 40 dB-Hz
   * - ``tracking_cn0_dip``
     - Own checks pass, lock-step mismatches fail. Absent in 6 of 14 reads
       in the dip, Fallback 0.28 s into it, Reentry 0.1 s after it and
       Adaptive 2.84 s later, 1.15 Hz off with ``T`` of 5 at the end
   * - ``tracking_ramp_515``
     - Own checks pass, lock-step mismatches fail. Adaptive at 4.20 s after
       a fallback from PllStart and at 1.75 s, 1.56 and 1.58 Hz off with
       2.6 and 2.3 degrees rms at the end
   * - ``tracking_ramp_515_pilot``
     - Fails. Fallback at 3.11 s with ``T`` up to 20 epochs, lost at
       5.34 s, 1,262 Hz off at the end
   * - ``tracking_sec_wrong_offset``
     - Pass. One ``SyncClear``, the new offset found and the index right
   * - ``tracking_bit_wrong_phase``
     - Pass. One ``SyncClear``, bit phase 10 found again (truth 10)
   * - ``tracking_mode_sequence``
     - Own checks pass, lock-step mismatches fail

Continuity of the carrier phase and frequency at a change of mode, ``T`` or
gain is checked only by the 100 Hz bound on consecutive NCO frequency words,
not against the reference model, because the reference model is not driven
with the gain unit's sets.


Sync view
---------

Channel control reads the sync view (``sync_chan_i``, ``sync_view_o``) for
the L1 to L5 handover, so ``tracking_sync_view`` checks it from outside, as
channel control sees it. A monitor puts one channel on ``sync_chan_i`` in
every cycle, in turn, and judges the answer in the next cycle. The expected
view is built from what the testbench knows without the view:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Expected from
   * - ``tracking``
     - Bits 1 and 2 of the lock status word in the cycle of the question
   * - ``sec_sync``
     - ``LOCK_STATE[19]`` as read over the register bus, in host and
       adaptive operation alike (see below)
   * - ``bit_sync``
     - ``TRACK_CFG`` bit 8 as written in host operation, bit 3 of the lock
       status word in adaptive operation
   * - ``bit_period``
     - ``TRACK_CFG`` as written, 0 read as 1
   * - ``bit_phase``
     - ``TRACK_CFG`` or ``LOCK_STATE[28:24]``, less the wrap offset. The
       monitor counts the wraps itself from the epoch fields of the dumps
       it sees transfer, and a start clears the count

An answer that only matches the lock status word of the cycle before or
after the question, or the offset before a wrap within 150 cycles of it, is
counted as an edge. Right after putting a question, the monitor also checks
that the answer on ``sync_view_o`` does not move, so a view that follows
``sync_chan_i`` without a register fails.

``LOCK_STATE`` cannot be read in every cycle, so ``sec_sync`` is judged at
the end of the run. A poller reads ``LOCK_STATE`` of the four running
channels back to back, and every read must find an answer with the same
secondary sync bit within the cycles the read took, widened by one round of
questions. The adaptive pilot's answers must also rise once, at the
declaration, and fall once, at the restart.

The test runs four channels in the 64-channel build for about 2,300
epochs, with channel 0 idle and asked as well:

* channel 3, an L5 pilot in adaptive operation at 45 dB-Hz, with its
  secondary code two chips off, so that the search slips before it
  declares;
* channel 5, GPS C/A in host operation with a fixed 5 Hz PLL and bit sync,
  ``Pb = 20`` and ``Bp = 9`` in ``TRACK_CFG``;
* channel 7, GPS C/A in adaptive operation. ``BIT_SYNC`` is lowered to
  ``NB = 16`` and ``MB = 8`` so that its bit sync comes within the first
  second;
* channel 9, an L5 pilot in host operation with a fixed 5 Hz PLL. Its
  ``sec_sync`` must be 0 while ``LOCK_STATE`` shows no secondary sync and
  rise once, with the lock unit's declaration. Channel 5, which has no
  secondary code, must never show it.

After 1,600 epochs the ``FALSE_LOCK`` threshold is set to 0 for 600 epochs,
so false lock is set after every interval that runs the PLL. A claim already
made stands under false lock, so channel 7 must show phase lock and false
lock together. The adaptive channels do not have to fall back, because a
false lock alone takes no channel out of Adaptive. Then the pilot is
restarted and channel 7 stopped.

Reaching a wrap of the 16-bit epoch field takes 65,536 epochs, far too long
for this test. We therefore move the plant's epoch count of channel 5 (at
epoch 400) and of channel 7 (after its bit sync) on by 65,000 epochs, a
multiple of every bit period and secondary length, and the field wraps
about 130 dumps later. Tracking sees the jump as lost dumps. Every dump of a
channel whose last answer has ``bit_sync`` set is also checked against the
plant: an epoch with field ``e`` must start a bit exactly when ``(e -
bit_phase) mod Pb = 0``. Fields 0 and 1 are left out, as the interface
allows.

``chan_t`` has six bits and the testbench builds 64 channels, so no channel
number of ``NumChannels`` or more can be asked there. The test therefore
adds a second ``lgn_tracking`` with 8 channels, whose clock runs in this test
only. It asks every number from 0 to 63, each followed by channel 7, which
is started in host operation with bit sync, ``Pb = 20`` and ``Bp = 5``.
Numbers 8 to 63 must answer all zeros.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Result
   * - Answers judged in the 64-channel build
     - 842,326, no mismatch. 2 matched at an edge, and 3 were judged
       without the bit phase because the poller had not read it yet
   * - Registered answer
     - It never moved within its cycle
   * - Pilot
     - Phase lock claimed, 2 slips, the first at cycle 94,644 and the
       declaration read by cycle 95,229. ``sec_sync`` was 0 in 69 answers
       while the lock status word showed the bank's sync flag. All 52,644
       ``LOCK_STATE`` reads agreed, ``LOCK_EVENTS`` 0x067
   * - Host channel
     - One wrap, view phase 9 before and 13 after it. ``sec_sync`` 0
       throughout, all 52,644 ``LOCK_STATE`` reads agreed
   * - Adaptive C/A channel
     - Lock unit's bit phase 13 as in the plant, one wrap. Phase lock and
       false lock together in 38,880 answers, never in Fallback
   * - Host pilot
     - ``sec_sync`` rose once, with the declaration. All 52,644
       ``LOCK_STATE`` reads agreed, 5,876 of them before the declaration
   * - Bit starts against the plant
     - 4,559 dumps, none wrong
   * - 8-channel build
     - 128 answers, 56 of them for channels 8 to 63, none wrong

These figures were measured with ``make test-sim`` for this row alone on
the present false-lock rule. ``make test-verilator`` gave the same figures
under the earlier rule and was not run again. The run takes about 20 to 45 s
in the simulator. To see that the checks can fail, we ran the test twice on a copy
with a deliberately wrong expectation, once with ``tracking`` taken as
phase lock alone and once with ``sec_sync`` following the bank's flag, and
both runs failed. That was before ``sec_sync`` became the declaration in
host operation too, and it was not repeated since. The bit phase of a stopped adaptive channel is not
judged, because the interface does not say whether a stop clears it. E1
pilots (25-chip code, 4 ms epochs) are not run here.

Scenarios of adaptive operation
-------------------------------

The scenario tests (``dv/tracking/tb_tracking_scenarios.svh``) hold
adaptive operation to the bounds of :doc:`interface/lock` ("Bounds of
adaptive operation"), with every mode and gain register at its reset value
and only the gain unit's enable written. Each row runs one seed
(``+SEED=n``) in the correlation-domain testbench with the probes bound, and
every case runs on seeds 1, 2 and 3 in both simulators. A channel starts
as the bounds campaign (``make campaign CAMPAIGNS=bounds``) starts its trial
with the same seed: the plant's noise, the Doppler, the carrier phase, the
bit phase and the secondary offset come from the seed, and the plant adds
the low-quality oscillator of the model's runs. The RTL and the model thus
meet the same signal, though not the same noise draws, since the RTL's
loop moves the NCO differently. Times are taken from the lock status word
of every epoch and the mode events, as the model takes them: phase lock
counts only outside PullIn and Fallback, and a raised ``T`` is Adaptive at
``T`` above one epoch.

Two cases program registers, and only the values under test. The false-lock
case sets the ``b1`` word of every coefficient row to ``T`` (and ``mu1`` to
0), so that the channel runs Adaptive at ``T`` = 1, 4 or 20 ms at 38 dB-Hz,
and then steps the carrier by ``1/(2T)``. The model's case starts its entry
loop exactly ``1/(2T)`` off instead, which the RTL cannot do from the
registers. The case therefore also needs the false-lock flag in the lock
status word after the step, so that a step which the loop pulls through
without a false lock does not count as a correction. The claim case runs host open-loop sets (``T`` of 1, 4 and
20 ms, every gain 0) ``1/(8T)`` and ``1/(2T)`` off at 20 and 30 dB-Hz with
constant data bits, as the model's claim campaign holds its loop, and
counts the intervals with phase lock in the lock status word. A set above
one epoch needs bit sync and may not be pending at a start, so each loop
starts on one epoch with bit sync given and takes its set at the first
bit start, one epoch later.

A miss is printed as a ``scenario`` line with ``NOT MET`` and counted as an
error without ``$error``, because the four-state simulator stops at its
error limit and would hide the lines after it. The lock-step check against
the channel model runs on the adaptive channels of these rows, and the host
loops of the claim case are not compared.

.. list-table::
   :header-rows: 1
   :widths: 28 34 38

   * - Test (seeds 1 to 3)
     - What it runs
     - Bounds and the model on the same seeds
   * - ``tracking_scen_weak_ca_s1`` to ``_s3``
     - GPS C/A at 25, 27 and 30 dB-Hz, 1 Hz off and at the largest start
       error (10, 25 and 25 Hz), 12 s
     - Bit sync, phase lock, Adaptive and raised ``T`` within the weak
       start table, never Lost. The model meets all of them on every seed
       and case
   * - ``tracking_scen_weak_pilot_s1`` to ``_s3``
     - E1 pilot and L5 pilot at 25 and 27 dB-Hz, 1 Hz off and at the
       largest start error (10 and 25 Hz), 12 s
     - Secondary sync, phase lock, Adaptive and raised ``T`` within the
       weak start table, never Lost. The model meets all of them except on
       seed 3 of the L5 pilot at 27 dB-Hz and 25 Hz, which claims lock at
       10.91 s and reaches Adaptive at 10.97 s, past 7.5 and 8.0 s
   * - ``tracking_scen_events_s1`` to ``_s3``
     - GPS C/A at 40 dB-Hz, five channels, 15 s: a quarter-cycle and 40 Hz
       step at 6 s then 40 or 30 dB-Hz, the 515 Hz/s ramp from the start
       and from 6 s, and the signal lost at 6 s
     - Back in Adaptive within 2.0 s (40 dB-Hz) and 6.5 s (30 dB-Hz) of
       the fallback and no fallback after that, Adaptive within 4.0 s of a
       ramp from the start, in Adaptive at 12 s under both ramps, Lost
       within 2.5 s of the loss. In the bounds campaign of the present
       model the ramp from 6 s ends in Adaptive in 100 of 100 trials
   * - ``tracking_scen_false_lock_t1_s1`` to ``_t20_s3``
     - GPS C/A at 38 dB-Hz, Adaptive at ``T`` of 1, 4 or 20 ms, a step of
       ``1/(2T)`` at 4 s
     - False lock flagged after the step, and in Adaptive within
       ``1/(4T)`` of the carrier 5 s after it. The model corrects its own
       case on every seed
   * - ``tracking_scen_claims_s1`` to ``_s3``
     - Twelve open loops off the carrier, 2 s (4 s at 20 ms)
     - Phase lock in under 1% of the intervals of each loop. The model's
       claim campaign claims in at most 0.33% of the intervals of a cell,
       and 23 of its 300 trials at ``T`` = 1 ms, 30 dB-Hz and half of
       ``1/T`` claim 1% or more of their own

Present outcomes
~~~~~~~~~~~~~~~~

Each cell gives the seeds 1, 2 and 3 and names the events missed. The
four-state column is from ``make test-sim`` and the Verilator column from
``make test-verilator``, both on the RTL of e5804e4, and the two give the
same outcome in every cell. A row can meet every outcome and still fail on
its lock-step check (see the known issues).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Case
     - Four-state simulator
     - Verilator
   * - Claims T 1 ms 20 dB-Hz 0.125/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 1 ms 20 dB-Hz 0.500/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 1 ms 30 dB-Hz 0.125/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 1 ms 30 dB-Hz 0.500/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 4 ms 20 dB-Hz 0.125/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 4 ms 20 dB-Hz 0.500/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 4 ms 30 dB-Hz 0.125/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 4 ms 30 dB-Hz 0.500/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 20 ms 20 dB-Hz 0.125/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 20 ms 20 dB-Hz 0.500/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 20 ms 30 dB-Hz 0.125/T off
     - met; met; met
     - not run; not run; not run
   * - Claims T 20 ms 30 dB-Hz 0.500/T off
     - met; met; met
     - not run; not run; not run
   * - Re-entry at 40 dB-Hz
     - met; met; met
     - not run; not run; not run
   * - Re-entry at 30 dB-Hz
     - met; met; met
     - not run; not run; not run
   * - Ramp 515 Hz/s from the start
     - misses Adaptive; misses Adaptive; met
     - not run; not run; not run
   * - Ramp 515 Hz/s from 6 s
     - met; met; met
     - not run; not run; not run
   * - Loss of signal
     - met; met; met
     - not run; not run; not run
   * - False lock T 1 ms
     - misses T before the step, flagged, corrected; misses T before the step, flagged, corrected; misses T before the step, flagged, corrected
     - not run; not run; not run
   * - False lock T 20 ms
     - misses T before the step, flagged; misses T before the step, flagged; misses T before the step, flagged
     - not run; not run; not run
   * - False lock T 4 ms
     - misses T before the step, corrected; misses T before the step, flagged, corrected; misses T before the step, flagged
     - not run; not run; not run
   * - Weak start GPS C/A 25 dB-Hz 1 Hz
     - met; misses Adaptive, raised T; met
     - not run; not run; not run
   * - Weak start GPS C/A 27 dB-Hz 1 Hz
     - met; met; met
     - not run; not run; not run
   * - Weak start GPS C/A 30 dB-Hz 1 Hz
     - met; met; met
     - not run; not run; not run
   * - Weak start GPS C/A 25 dB-Hz 10 Hz
     - met; met; met
     - not run; not run; not run
   * - Weak start GPS C/A 27 dB-Hz 25 Hz
     - met; met; met
     - not run; not run; not run
   * - Weak start GPS C/A 30 dB-Hz 25 Hz
     - misses phase lock; met; met
     - not run; not run; not run
   * - Weak start E1 pilot 25 dB-Hz 1 Hz
     - misses Adaptive, raised T; met; met
     - not run; not run; not run
   * - Weak start E1 pilot 27 dB-Hz 1 Hz
     - misses Adaptive, raised T; met; met
     - not run; not run; not run
   * - Weak start E1 pilot 25 dB-Hz 10 Hz
     - misses Adaptive, raised T; met; met
     - not run; not run; not run
   * - Weak start E1 pilot 27 dB-Hz 25 Hz
     - met; met; met
     - not run; not run; not run
   * - Weak start L5 pilot 25 dB-Hz 1 Hz
     - met; met; met
     - not run; not run; not run
   * - Weak start L5 pilot 27 dB-Hz 1 Hz
     - met; met; met
     - not run; not run; not run
   * - Weak start L5 pilot 25 dB-Hz 10 Hz
     - met; met; misses phase lock, Adaptive, raised T, never lost
     - not run; not run; not run
   * - Weak start L5 pilot 27 dB-Hz 25 Hz
     - met; met; met
     - not run; not run; not run

False lock of a strong data channel`_)
     - See that section
   * - ``tracking_aid_boost``
     - GPS C/A at 45 dB-Hz started 1 Hz off, aiding from the source from
       epoch 10, 98 m/s^2 and 98 m/s^3 from 3 s, ``GAIN_JERK`` at
       10 m/s^3 (`Aiding`_)
     - Own checks pass, lock-step mismatches fail (known issue). Pull-in,
       PLL start, adaptive from epoch 896, 2.21 deg rms and 8.32 deg worst
       over the second half of the boost, no slip, 350 aided jerks.
       ``GAIN_CHAN_QA`` 9.6038 m^2/s^5 (98^2 x 1 ms, the model 9.6040),
       where ``GAIN_JERK`` would give 0.1
   * - ``tracking_jitter_gain``
     - The 30 dB-Hz jitter run of ``tracking_jitter_30dbhz`` on a set that
       the gain unit made for a helper channel (3-state PIF, T = 20 ms, BN
       asked at 10 Hz and clamped by BN T to 8.84 Hz), loaded by the host,
       against the floating-point loop on the model's real gains for the
       same set
     - Pass. 5.7178 deg against 5.7181 deg, a difference of -0.0003 deg
   * - ``tracking_gain_limit_normal``
     - All 64 channels in adaptive operation on Kalman gains, GPS C/A, E1
       pilot, L5 pilot and L5 data at 25 to 50 dB-Hz with the registers at
       their reset values. After 2 s every C/N0 moves 4 dB towards
       37.5 dB-Hz for 1.5 s and then back for 1.5 s. No solve may stop at
       the iteration limit (``GAIN_LIMIT_COUNT``, ``gain_limit_o``,
       ``GAIN_CHAN_FLAGS[0]`` and bit 19 of the lock status word), and at
       least 16 adaptive channels must get two or more warm Kalman sets
     - Fails (known issue). On the RTL of ``bc77334``, 145 of the solves
       stopped at the limit of 48 on 23 channels from 33.7 dB-Hz up (GPS
       C/A and L5, and two of the E1 channels), with 347 warm Kalman sets
       in all. The gain model stops 124 of those sets at the limit as well,
       so the warm recursion of the specification itself does not converge
       within 48 iterations there

These figures were measured with ``make test-sim`` on the same merge
(tracking ``bd5222d``, gain ``94bfe21``, lock ``d9bac50``). Each test takes 10 to 45 s in the
simulator, and ``tracking_gain_bandwidth`` about a minute with its script.
The adaptive tests run in the simulator only, except
``tracking_gain_limit_normal`` and the ``tracking_false_lock_step`` rows,
which also run in Verilator.

Most failures share one cause: channels that reach the adaptive state lose
phase lock again and cycle between adaptive and fallback, and a weak channel
ends lost. The default pull-in set (a two-state FLL at 10 Hz on half-epoch
samples) leaves about 20 Hz rms of frequency noise and a rate state of a few
hundred Hz/s at 40 dB-Hz, and the PLL start-up and adaptive sets inherit
that rate state. In the L5 trace of ``tracking_mode_sequence`` the rate
state is 400 Hz/s when the adaptive state is entered and 340 Hz/s fifty
epochs later, when a 25 Hz frequency jump drops phase lock.


Lock-step check against the channel model
-----------------------------------------

Every adaptive channel of the tracking testbench also runs through the
adaptive channel model (``dv/tracking/trk_adaptive_pkg.sv``, the same model
that the campaigns of :doc:`design/lock` use). The check lives in
``dv/tracking/trk_lockstep_pkg.sv`` with its glue in
``dv/tracking/tb_tracking_lockstep.svh``. It keeps one model channel per
channel under test and feeds it exactly what ``lgn_tracking`` received: the
dumps that the testbench's ``offer_dump`` transferred on the dump input
(partial dumps and dumps of another generation left out), and every
register write to the gain and lock global blocks, which it turns into
model parameters. The model never drives the plant. It is compared with the
design at these points:

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Point
     - Design side
     - Model side and tolerance
   * - Interval
     - An NCO update closes the interval whose last dump has sample index
       ``apply_index - 80``. Its length is the number of dumps since the
       last update. An interval of the open-loop set (bit 0 of the lock
       status word clear at its dumps, as after a start before the first
       gain set and in Lost) sends no update and closes after the word's
       ``T`` dumps
     - The model's own ``T`` and loop mode for that interval, or its choice
       before the last change (the solve and the pending slot lag the
       model's instant choice) during the first three intervals after it,
       and with the gain probe until a result of the new mode has arrived
       before the interval began. The model runs an open-loop interval on
       a set with every gain zero. The first interval of a generation is
       not compared
   * - NCO words
     - ``carr_freq``, ``carr_rate`` and ``code_freq`` of the update
     - The model closes the interval on the sets that may have run it,
       newest first (the last four distinct gain results with that ``T``
       taken before the interval began, then its own), and goes on with
       the first whose words are within the tolerance, or else the
       closest. An interval that does not follow the last epoch of a
       period (the boundary rule of the loop, with the loop's sync from
       bits 3 and 4 of the lock status word) can only have run the set of
       the interval before it, so that set is the only result tried. Each word must be within its tolerance of the
       design's: 0.02 Hz, 0.05 Hz/s and 0.01 chip/s, plus 2^-6 of the
       word's step from the previous update, plus two discriminator LSBs
       (2^-15 cycle) through each gain, plus, for the FLL terms, the angle
       that the rounding of the FLL halves to 2^-(6 + log2 T) can move.
       Intervals that ran a set no result carries, the first two intervals
       of a generation and aided updates are counted but not compared.
       After every update the model's estimator takes the design's words
   * - Mode
     - ``LOCK_STATE`` mode field of the lock status word at the dump after
       the interval
     - The model's mode after the same interval. A difference is admissible
       when a decision of that interval was near a threshold (see below).
       Either way the model closes the interval again from its state before
       it with the design's mode imposed, so both go on from the same
       branch
   * - Phase lock and false lock
     - Bits 1 and 2 of the same lock status word
     - The model's claim and flag. A claim is admissible within the margin
       below, but never while the model holds claims after a false-lock
       step (``2^Cf`` intervals, the interval of the step included). The
       model then takes the design's flags
   * - False-lock step
     - Every ``freq_step_t`` of the channel's generation at the lock unit's
       ``step_o`` (probe ``trk_lock_probe``)
     - The model's steps in order, with the same ``down``. The model asks
       for a step after the interval that would set strong false lock,
       and its estimator adds ``S`` to ``f+`` at the next interval whose
       set has the loop enabled (an open-loop interval keeps the step
       waiting). A step of one side that the other has not matched within
       two intervals is a mismatch, and one of the design alone then goes
       to the model. The NCO words of the update that takes the step are
       compared like any other, with the tolerance's part for the word's
       step taken without ``S``
   * - Gain result
     - Every result of the channel's generation at the gain unit's output
       (probe ``trk_gain_probe``)
     - The model's set for the result's mode at the C/N0, ``false_lock``
       and ``fl_strong`` of the last gain status, on a copy of the model:
       enable, ``T``, loop mode, PLL and
       FLL states exactly, ``bn``, ``gc``, ``gf``, ``gr``, ``hf``, ``hr``
       within 2^-6 relative (``bn`` plus 1/256 Hz), ``settle`` within 1 ms
       plus 2^-6. ``Dp`` and ``Di`` are copied from registers and not
       compared, and neither is the ``bn`` of a Kalman set, which the
       specification does not define. The model's copy takes ``synced``
       from the status. A set that matches at the C/N0 of the status
       before, or of any status since the channel's last result (the solve
       reads the C/N0 when it starts), at C/N0 1/32 dB-Hz either side, with
       the hold margin 1/8 degree either side, or with ``T`` rounded down
       where the rule's ``T`` lies within 2^-12 of a whole number (the
       model rounds up there) is admissible. The first result after a
       status may come from a solve that started before that status
       arrived, because a solve reads the channel's state when it starts,
       so for that result the set at the whole status before (C/N0 and
       both false-lock flags) is admissible too
   * - C/N0
     - ``cn0`` of every gain status (without the probes, bits 31:24 of the
       lock status word)
     - The model's own meter within 0.25 dB-Hz (0.375 dB-Hz against the
       quarter-dB status word). The specification does not say whether a
       bit-sync declaration or watch clear changes the bias term of its own
       epoch, so the model's estimate with the bit sync that the epoch
       started with is admissible too. The model's gain rules and mode
       machine then take the design's C/N0, so a meter difference is
       reported once and does not spread. A status C/N0 of 0 leaves the
       model's validity as its own epoch count gives it, because a valid
       estimate reads 0 when ``S <= 0``
   * - Sync, presence
     - ``synced`` and ``absent`` of every gain status
     - The model's sync may trail or lead by 40 statuses. Past that it is a
       mismatch and the model takes the design's sync (the bit phase or
       secondary offset of its own scores, and a dropped bit sync keeps its
       histogram as the watch does). A pilot's secondary offset is set to
       zero when the design's declaration first shows, in the dumps' flag
       or the status, because its corrections then move the bank's index,
       and from then the model wipes with the dumps' chips as the loop
       does. A host ``CmdSecCorrect`` reaches the model as it reaches the
       lock unit. ``absent`` must agree with the model's state before or
       after the epoch of the status, because the status of an epoch that
       fills a window can leave before the presence state is written, and
       it is admissible within 2/16 dB-Hz of the presence level in force.
       The model then takes the design's state
   * - Gain status false lock
     - ``false_lock`` and ``fl_strong`` of the status
     - ``false_lock`` is compared through the lock status word above.
       ``fl_strong`` is in no lock status word, so at the dump after each
       interval the model's strong flag is compared with that of the last
       gain status, when that status agrees with the lock status word on
       ``false_lock``, and the model then takes the design's flag

A decision is near a threshold, and either outcome admissible, when the
specification says so or the arithmetic cannot settle it: a presence level
within 2/16 dB-Hz of the present or absent level (the two steps of the
logarithm that the lock unit's specification allows, where this plan gave
1/16 before), a claim with ``D_on^2``
within 2^-4 of ``k^2 V``, a hold test (entry search) whose outcome changes
with the 15-degree limit 1/8 degree either side or C/N0 1/32 dB-Hz either
side, and a wait (``W_pull``, ``W_hold``, ``W_rehold``, ``W_start``,
``W_re``, ``LOCK_TIMEOUT`` in Adaptive, ``LOST_TIME``) that lies within one
interval of the time it bounds. The lock unit counts whole milliseconds of
a settling time that the model keeps in full, so a transition decided by a
wait may come one interval early or late. In a test without the gain probe
the check cannot see which set ran an interval, and the model's own set
leads the design's by up to three intervals, so the FLL time behind
``W_pull`` is admissible three intervals further on either side.

Each compared channel prints one line at the end of the test with the
intervals and transitions seen and, for every point above, the checks, the
mismatches and the admissible differences (``checked/mismatched/admissible``),
and the first six mismatches of each kind are logged as they happen. A
mode or set mismatch that persists over consecutive intervals counts once.
The line is also printed when the test stops at an earlier failed check. A
channel with any mismatch fails one check of the test. The model has
parameters for GPS C/A data, the E1 pilot and the L5 pilot (a test may
change the model's bit period after the start). Channels of
another component (E1 and L5 data) are named in the log and left out, and
register writes the model does not read are listed. ``+NO_LOCKSTEP`` turns
the check off, and no test in the lists uses it.

Every channel started by ``adaptive_start`` is compared. A test that starts
an adaptive channel another way calls ``lockstep_start(c, kind, pilot)``
right after the start command, and ``lockstep_report()`` at its end
(``adaptive_report`` calls it).


First mismatches and their causes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We went through the adaptive tests that failed on lock-step mismatches
alone, took the first mismatch of each and judged it against the
specification. Most of them were the check's or the model's, and each
correction brought the next mismatch to the front. The table gives the
first mismatch of every test on the check and model as they were, with the
channel, the interval (by its last epoch), the field and both values.
``tracking_adaptive``, ``tracking_scen_events_s1`` and
``tracking_scen_events_s3`` were first run after the open-loop correction,
so their rows give the first mismatch on that check.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Test
     - First mismatch
     - Cause
   * - ``tracking_adaptive_pilot``
     - Channel 3, interval to epoch 15, phase lock: RTL 1, model 0
     - Check. The first interval after a start runs the open-loop set and
       sends no update, and the check merged it into the next one, so the
       model's detector counted one interval fewer and reached ``NL`` one
       interval late
   * - ``tracking_bit_wrong_phase``, ``tracking_restart_solve``
     - Channel 0, update at epoch 3, code word 0.29 chip/s off
     - Check, the same merged interval (its DLL closed on two epochs)
   * - ``tracking_adaptive``
     - Channel 0, interval to epoch 550, mode: RTL PullIn, model PllStart
     - Check. Without the gain probe the model's own pull-in set starts its
       FLL time up to three intervals ahead of the design's
   * - ``tracking_false_lock_mode``
     - Channel 0, update at epoch 3, code word 0.19 chip/s off. Once the
       check was corrected, interval to epoch 1799: RTL ``T`` = 20, model
       ``T`` = 1
     - Check, then model. The model solved its adaptive set again only on
       a C/N0 step, while the gain unit solves again when ``synced``
       changes
   * - ``tracking_sec_wrong_offset``
     - Channel 0, pull-in result at 39.4 dB-Hz: RTL ``bn`` 8.840 Hz and
       ``settle`` 254 ms, model 12.0 Hz and 187 ms
     - Model. The ``bn`` and ``settle`` of an FLL-only set belong to the
       clamped design product ``x / Ti``
   * - ``tracking_sec_sync_host``
     - Channel 0, status of epoch 99, ``absent``: RTL 0, model 1
     - Check. The status of the epoch that fills a presence window can
       leave before the presence state is written
   * - ``tracking_gain_limit_normal``
     - Channel 22, interval to epoch 15, phase lock, as above
     - Check
   * - ``tracking_scen_events_s2``
     - Channels 0 to 4, interval to epoch 15, phase lock, as above
     - Check
   * - ``tracking_scen_events_s1``
     - Channel 2, pull-in result at 36.7 dB-Hz: RTL ``bn`` 0.977 Hz and
       ``settle`` 2,303 ms, model 0.825 Hz and 2,727 ms
     - Model, the clamp of ``x / Ti`` as in ``tracking_sec_wrong_offset``
   * - ``tracking_scen_events_s3``
     - Channel 2, interval to epoch 1654: RTL FLL-only, model PLL of three
       states
     - Check. A replay onto the design's mode had left the set check on
       the model's own earlier choice

The corrections that followed, in the order the mismatches showed them:

* Check. An interval that does not follow the last epoch of a period can
  only have run the set of the interval before it. Without that rule the
  check chose a newer set that fitted the words as well, and the split of
  the estimator between its state and its proportional term went wrong at
  the next interval (``tracking_bit_wrong_phase``, 0.053 Hz at epoch 9,790).
* Check. A replay onto the design's mode moves the model's set choice, and
  the set check now follows it.
* Check. The duplicate test of the candidate sets compared with results
  that arrived too late to run the interval, and so dropped the one that ran
  (``tracking_sec_sync_host``, code word 0.12 chip/s off at epoch 126).
* Check. After a mode change the design runs the old set until the gain
  unit answers. With five channels the solves take longer than three
  intervals of this testbench, so with the probe the check waits for a
  result of the new mode.
* Check. A solve reads the C/N0 when it starts, which the probe does not
  show, so a result may match the C/N0 of any status since the channel's
  last result (``tracking_scen_events_s2``, a fallback set 2.7% wider in
  the RTL).
* Check. ``GAIN_CHAN_CFG.kalman`` of the channel, the loop's sync from the
  lock status word (the loop ignores the bank's flag after a clear), a
  forced bit-sync clear that keeps the histogram, a status C/N0 of 0 that
  no longer makes the model's estimate invalid, the expected set fitted to
  the status's ``synced``, and ``start_kalman``, which the unit ignores.
* Model. The noise power of the phase-lock detector, the presence test and
  the secondary scores is held between the epoch counts 1, 2, 4 and so on
  and then between block ends. The model used a running mean.
* Model. Bit sync is declared or cleared only after a count. The model
  declared again in the epoch after a watch clear.
* Model. The secondary score ``q`` follows the noise exponent exactly, and
  the secondary watch runs after a declaration. Sync is set with the last
  of the ``o`` slips, and a host correction settles 63 epochs later, which
  also delays the meter's consecutive products. The model had no watch.
* Model. An entry set with ``entry_fll`` at 0 takes the adaptive rule's
  assist, and a Kalman set settles as a two-state loop at its row's
  bandwidth.
* Model. Once synchronized, a new set starts only after the last epoch of
  a period, and the active set runs on until then. The model started the
  new set at one epoch instead.
* Check and plan. The specification leaves open whether a bit-sync
  declaration changes the bias of the meter's own epoch, and allows the
  presence level two logarithm steps, so those are admissible now.

No first mismatch was the RTL's. After the corrections,
``make test-sim TESTS="..."`` on these tests gave:

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Test
     - Outcome
     - Lock-step mismatches
   * - ``tracking_adaptive``, ``tracking_adaptive_pilot``,
       ``tracking_bit_wrong_phase``, ``tracking_false_lock_mode``,
       ``tracking_restart_solve``, ``tracking_sec_sync_host``,
       ``tracking_sec_wrong_offset``
     - Pass
     - None
   * - ``tracking_gain_limit_normal``
     - Fail
     - 84 on 18 of 54 channels (3 mode, 10 set, 71 NCO)
   * - ``tracking_scen_events_s1``, ``tracking_scen_events_s3``
     - Fail
     - None. The test's outcome "ramp 515 Hz/s from 6 s, Adaptive at 12 s"
       is unmet, and the model loses that channel too
   * - ``tracking_scen_events_s2``
     - Fail
     - 5 NCO on two channels, and the same unmet outcome

The mismatches that remain are listed in the known issues.


Results on this release
~~~~~~~~~~~~~~~~~~~~~~~

The table below was taken on the RTL before the hold test, the entry
search, the presence test, the claim margin and the new false-lock rule,
and on the check and model before the corrections of the previous section,
so the outcomes given there replace its rows of those tests. The other
rows were not run again. It gives the mismatches of every adaptive test in
``make test-sim``, with the admissible differences in parentheses. ``make test-verilator`` ran
``tracking_adaptive``, ``tracking_adaptive_pilot``,
``tracking_adaptive_data``, ``tracking_gain_limit_normal``,
``tracking_mode_sequence``, ``tracking_reentry_hold``,
``tracking_false_lock_mode``, ``tracking_weak_start``,
``tracking_ramp_515`` and ``tracking_cn0_dip`` on the model before its
pull-in set was moved to one epoch, and each gave the counts that the
simulator gave on that model. Those runs were not repeated on the final
model. ``tracking_adaptive_data`` and the host
tests ``tracking_cn0_target``, ``tracking_bit_sync_25`` and
``tracking_host_sec_sync`` compare no channel and pass.
``tracking_sec_sync`` and ``tracking_gain_limit_normal`` stop at the
simulator's error limit, so their rows cover the channels reported by then.
In Verilator ``tracking_gain_limit_normal`` ran to its end (368 s) and
compared 54 channels: 70 mode, 97 set, 1,502 result and 121 NCO mismatches
in 141,787 compared updates. ``tracking_jitter_gain`` prints its helper channel's line
but does not judge it, because the host takes the channel over once its
set is captured.

.. list-table:: Lock-step mismatches on the RTL of this release, ``make test-sim``
   :header-rows: 1
   :widths: 26 8 14 8 8 8 8 8 8 10

   * - Test
     - Channels
     - Intervals, NCO compared
     - Mode
     - Set
     - Gain result
     - NCO
     - C/N0
     - Flags
     - Presence, sync
   * - ``tracking_adaptive``
     - 1
     - 2997, 0
     - 3 (3)
     - 0 (0)
     - 0
     - 0
     - 0
     - 5
     - 0, 0
   * - ``tracking_adaptive_pilot``
     - 1
     - 762, 0
     - 2 (0)
     - 0 (15)
     - 0
     - 0
     - 0
     - 4
     - 0, 0
   * - ``tracking_aid_boost``
     - 1
     - 6998, 7
     - 0 (0)
     - 0 (2)
     - 4
     - 1
     - 0
     - 1
     - 0, 0
   * - ``tracking_bit_wrong_phase``
     - 1
     - 9998, 9996
     - 1 (1)
     - 1 (0)
     - 2
     - 0
     - 19
     - 3
     - 0, 2
   * - ``tracking_boost``
     - 1
     - 6998, 6996
     - 0 (0)
     - 0 (2)
     - 0
     - 1
     - 1
     - 1
     - 0, 0
   * - ``tracking_cn0_dip``
     - 1
     - 4755, 4752
     - 1 (0)
     - 3 (7)
     - 1
     - 13
     - 1
     - 9
     - 3, 0
   * - ``tracking_false_lock_mode``
     - 1
     - 2189, 2187
     - 1 (2)
     - 2 (2)
     - 5
     - 0
     - 0
     - 5
     - 0, 0
   * - ``tracking_gain_bandwidth``
     - 4
     - 7013, 7004
     - 7 (5)
     - 8 (94)
     - 336
     - 5
     - 1
     - 51
     - 34, 0
   * - ``tracking_gain_limit_normal``
     - 18
     - 39902, 39848
     - 20 (2)
     - 20 (364)
     - 700
     - 70
     - 1628
     - 1997
     - 174, 2
   * - ``tracking_jerk_gain``
     - 1
     - 3498, 3496
     - 0 (0)
     - 0 (2)
     - 0
     - 0
     - 0
     - 1
     - 0, 0
   * - ``tracking_jitter_gain``
     - 1
     - 1800, 1798
     - 2 (1)
     - 1 (0)
     - 2
     - 0
     - 0
     - 5
     - 0, 0
   * - ``tracking_lost_stop``
     - 1
     - 2109, 2107
     - 2 (1)
     - 2 (1)
     - 12
     - 1
     - 0
     - 6
     - 49, 0
   * - ``tracking_mode_sequence``
     - 3
     - 10671, 10665
     - 0 (0)
     - 1 (15)
     - 5
     - 2
     - 2
     - 6
     - 0, 0
   * - ``tracking_ramp_515``
     - 2
     - 21678, 21674
     - 0 (1)
     - 1 (4)
     - 1
     - 1
     - 0
     - 3
     - 0, 0
   * - ``tracking_ramp_515_pilot``
     - 1
     - 3225, 3223
     - 1 (1)
     - 2 (36)
     - 82
     - 0
     - 0
     - 3
     - 48, 0
   * - ``tracking_reentry_hold``
     - 1
     - 8329, 8327
     - 2 (2)
     - 3 (13)
     - 4
     - 0
     - 0
     - 3
     - 2, 0
   * - ``tracking_restart_solve``
     - 1
     - 298, 296
     - 1 (0)
     - 1 (0)
     - 2
     - 1
     - 0
     - 3
     - 0, 0
   * - ``tracking_sec_sync``
     - 45
     - 26160, 26059
     - 24 (9)
     - 0 (0)
     - 965
     - 35
     - 426
     - 704
     - 109, 2
   * - ``tracking_sec_sync_host``
     - 2
     - 1309, 1304
     - 3 (2)
     - 0 (0)
     - 35
     - 1
     - 386
     - 94
     - 10, 0
   * - ``tracking_sec_wrong_offset``
     - 1
     - 7998, 7996
     - 1 (1)
     - 1 (15)
     - 3
     - 0
     - 0
     - 2
     - 0, 1
   * - ``tracking_t_before_bit_sync``
     - 1
     - 1955, 1953
     - 0 (1)
     - 2 (0)
     - 0
     - 1
     - 0
     - 1
     - 0, 0
   * - ``tracking_weak_adaptive``
     - 1
     - 3568, 3565
     - 1 (0)
     - 0 (0)
     - 62
     - 2
     - 229
     - 48
     - 74, 0
   * - ``tracking_weak_slip``
     - 1
     - 3199, 3197
     - 2 (1)
     - 2 (0)
     - 21
     - 0
     - 0
     - 27
     - 8, 0
   * - ``tracking_weak_start``
     - 3
     - 10618, 10609
     - 3 (0)
     - 0 (0)
     - 346
     - 5
     - 0
     - 89
     - 123, 0

Every difference seen follows from the rules that the RTL does not have
yet. ``tracking_mode_sequence`` shows them all on its E1 pilot (channel
1, 40 dB-Hz):

* Before C/N0 is valid the gain unit sends a two-state pull-in FLL at
  10 Hz (``settle`` 225 ms), where the specification's set runs no loop.
* The lock unit claims phase lock in PullIn at epoch 25, where the claim
  margin of three standard deviations keeps the model's ``D_on`` below its
  bound.
* The channel enters PllStart at epoch 63, and the gain unit's start-up
  set is a three-state PLL at ``T`` = 1 and 44.2 Hz, where the entry search
  gives ``T`` = 5 (20 ms) at 8.84 Hz.

The NCO words agree on all but a few intervals of a test, mostly within a
hundredth of a hertz. The exceptions are code words that moved by 0.4 to
0.8 chip/s with no DLL gain in the set, and pairs of frequency gaps of
about 60 Hz in ``tracking_gain_limit_normal``, where the set that ran was
not among the check's candidates. Neither was analysed further. The C/N0
of the model's meter is within 0.25 dB-Hz of the lock unit's on GPS C/A
and most pilots, but reads up to 1.4 dB-Hz low on E1 pilots near
24 dB-Hz (``tracking_sec_sync_host``) and 0.35 dB-Hz low near 13 dB-Hz
(``tracking_weak_adaptive``). Which side departs from the specification
there was not settled.


C/N0 acceptance and the review rows
-----------------------------------

The C/N0 figures are judged on the lock unit alone (``tb_lock``) and inside
tracking, and once at the top level. The truth of a channel is the C/N0
that the plant or the lock testbench was programmed with, per component: a
prompt amplitude ``A`` on noise of variance ``sigma^2`` per rail and epoch
``T`` is ``10 log10(A^2 / (2 sigma^2 T))`` dB-Hz, and each component of a
two-component channel carries that C/N0 on its own.

The lock unit's acceptance tests are in ``dv/lock/tb_lock_cn0_tests.svh``.
``lock_cn0_stats`` runs each of the 25 cells (GPS C/A, E1-B, E1-C, the L5
pilot and L5 data at 25, 30, 35, 40 and 45 dB-Hz) on all 64 channels of the
unit, each channel with its own noise, and reads the estimate after 1 s of
epochs. The channels meet their signal as in operation:

* the channels run in adaptive operation with the registers at their reset
  values, so bit and secondary sync are found, or not, by the unit itself. The bank starts the secondary index at
  0 while the true offset is random, and the testbench applies the unit's
  slips as the bank would;
* an interval observation (``T`` = 1, FLL-assisted PLL) goes with every
  epoch, so the phase-lock detector runs;
* the carrier phase wanders like that of a 5 Hz PLL, a first-order process
  with the loop's correlation time and the rule-of-thumb thermal jitter
  (about 12 degrees at 25 dB-Hz on 1 ms epochs);
* E1-B, E1-C, the L5 pilot and L5 data are started with both components
  and carry the other one in ``other_prompt`` and ``other_half``, at the
  same C/N0 with its own symbols, in phase on E1 and 90 degrees off on L5,
  so the meter takes both by default (``+ONE_COMPONENT`` starts them with
  one component and no other taps).

A cell passes when at least 95% of its 64 estimates are within 1 dB. Each
cell prints that fraction with the mean, RMS and worst error.
``lock_cn0_stats`` and ``lock_cn0_stats_seed2`` differ only in the seed set
(``+SEED``). ``lock_cn0_step`` runs eight channels of each kind at 40 dB-Hz
for 3 s, then 30 dB-Hz for 3 s, then 40 dB-Hz again, and measures for each
step the time after which the estimate stays within 1 dB of the new level.
By the specification the sums hold only epochs after the step once 2^A ms
(1,024 ms) have passed, so each step must be followed within 1,124 ms,
which leaves 100 ms for the spread of a fresh estimate. ``lock_cn0`` and ``lock_cn0_presync`` read one
channel per cell, as before.

At the top level the truth is the C/N0 after the front end's 4-bit
quantizer (see the lock interface), which the model gives from the signal
amplitude and the noise: 24.91 dB-Hz for a 25 dB-Hz input at a noise of
2 LSB rms. We split the C/A error of ``top_cn0_weak`` into its parts:

* the quantizer takes 0.09 dB, which is now part of the truth;
* the estimate spreads. ``dv/top/cn0_spread.py`` runs the same signal,
  noise, quantizer and carrier table through the meter's sums, with
  consecutive products and the bias term of ``Pb = 20``, for 300 noise
  seeds. A 1-second estimate at 25 dB-Hz has a mean 0.03 dB below the
  truth and an RMS spread of 0.56 dB, and 91.7% of the seeds are within
  1 dB (92.7% without the quantizer). The requirement's 1 dB at 25 dB-Hz
  after 1 s is therefore met by about nine runs in ten of an exact meter,
  and a single run cannot show it;
* in the run of ``top_cn0_weak`` (seed 1) the meter's sums taken by the
  testbench from the dumps up to the checked record give 24.03 dB-Hz, so
  the noise of this seed takes 0.88 dB;
* the record reads 23.50 dB-Hz, 0.53 dB below those sums. The record's
  quarter-dB step and the log table explain at most 0.375 dB of that. The
  value lies between the consecutive products (24.03) and the in-phase
  term ``Re(p)^2 - |h - g|^2 / 2`` of the same dumps (22.34), as if the
  in-phase term had been taken in about a quarter to a third of the epochs.
  The channel runs open loop, so its carrier phase is not that of the
  signal and the in-phase term loses power. The Verilator run draws other
  noise and shows the same gap: its sums give 24.76 dB-Hz (in-phase
  24.26) and its record reads 24.25 dB-Hz, 0.51 dB below;
* the code is not tracked in host operation, so no DLL error enters.

Inside tracking, every adaptive test starts from the register reset values
of the lock unit, and ``adaptive_init`` writes ``GAIN_CTRL`` as 0x1 before
what the test itself is about. That value sets ``enable`` but also leaves
``start_pll`` at 3 and ``entry_fll`` at 0, so those tests run a
three-state entry set without an entry assist. ``tracking_ramp_515``
writes the reset value with ``enable`` (0x8200_2001), as its case of the
bounds needs. ``tracking_weak_adaptive`` no longer lowers ``PLL_CN0`` and
``REENTRY_CN0``, and ``tracking_ramp_515`` no longer writes ``START_HOLD``.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Tests
     - What they run and ask
   * - R10
     - ``tracking_cn0_dip``, ``tracking_reentry_hold``
     - GPS C/A at 40 dB-Hz. The dip runs 0.7 s at 15 dB-Hz and then
       30 dB-Hz. The presence test must mark the channel absent in the dip
       (``LOCK_STATE`` read every 50 epochs), so that it coasts. A fallback
       is allowed, and from Fallback the channel must go to ``Reentry``
       (never PllStart). It must not be lost, must be in Adaptive 9.5 s
       after the dip (the 9 s bound of the step case) with bit sync and
       within 2 Hz. ``tracking_reentry_hold``
       fades to 10 dB-Hz for 300 ms and asks that no re-entry at 40 dB-Hz
       times out into Fallback, before or after the fade
   * - R12, S1, L3
     - ``lock_cn0_stats``, ``lock_cn0_stats_seed2``, ``lock_cn0``,
       ``lock_cn0_presync``, ``lock_cn0_step`` (both simulators),
       ``tracking_cn0_target``, ``top_cn0_weak``
     - As above. ``top_cn0_weak`` runs one C/A channel and one E1 channel
       (tracked on its pilot, 4 ms epochs in the meter, both components as
       from reset) at 25 dB-Hz from the front-end model, in host operation
       with the open-loop set on the signal's own carrier and code. It
       compares the C/N0 of the first measurement record after 1 s of the
       meter's epochs with the truth after the quantizer (24.91 dB-Hz), and
       the C/A record with the meter's sums taken by the testbench from the
       dumps of the same run, within 0.5 dB. Codes of 16 chips keep that
       second to 0.75M samples
   * - L1
     - ``tracking_weak_start``, ``tracking_weak_slip``,
       ``tracking_weak_adaptive``
     - Starts at 25, 27 and 30 dB-Hz, 1 Hz off, must hold phase lock over
       their last 2 s of 8 s and end in Adaptive. A channel in Adaptive at
       40 dB-Hz that drops to 20 dB-Hz must slip (counted from the plant's
       phase error), must not claim lock while it slips, and must leave
       Adaptive
   * - L2
     - ``tracking_ramp_515_pilot``, ``tracking_ramp_515``
     - An L5 pilot in Adaptive at 40 dB-Hz meets a 30 Hz step and 515 Hz/s
       for 2 s. It must lose lock, run the Fallback FLL with ``T`` above one
       epoch and at most 20 epochs (10 ms halves), and end in Adaptive
       within 2 Hz. ``tracking_ramp_515`` runs the ramp case of the bounds
       (1 Hz off, 515 Hz/s from 1 ms to 11 ms). Each channel must reach
       Adaptive within the 9.5 s bound, be in Adaptive at 12 s within
       2 Hz, never be lost and hold Adaptive over its last 2 s
   * - L5
     - ``tracking_sec_wrong_offset``, ``tracking_bit_wrong_phase``
     - After sync, the plant moves the pilot's secondary code by 7 chips or
       the data bits by 7 epochs. The unit must send ``SyncClear``, run
       ``T`` = 1 again, and find the new offset or bit phase without the
       host
   * - S1, L5
     - ``tracking_sec_sync``, ``tracking_sec_sync_host``
     - Every offset of the 20-chip L5 pilot code, the 25-chip E1-C code and
       the 10-chip L5 data code at 25 dB-Hz in adaptive operation, with
       sync declared within 1,000 ms and the bank's index right at the end.
       In the second test a host ``SEC_CORRECT`` with the right amount
       50 ms after the start must end the search (no slip after it)

The figures below were measured with ``make test-sim`` on this branch with
the work of the gain, mode and meter branches merged (``075df5a``),
one or two tests at a time on a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Result
   * - ``lock_cn0_stats``
     - Fails. 23 of 25 cells pass. GPS C/A at 25 dB-Hz has 60 of 64 within
       1 dB (mean -0.05 dB, RMS 0.52 dB, worst 1.50 dB, no bit sync within
       the second) and the L5 pilot at 25 dB-Hz 60 of 64 (RMS 0.55 dB, worst
       1.56 dB). Every pilot and L5 data channel has secondary sync after
       1 s. From 30 to 45 dB-Hz every cell has 64 of 64, with RMS errors of
       0.10 to 0.31 dB. 178 s
   * - ``lock_cn0_stats_seed2``
     - Fails. 23 of 25 cells pass. GPS C/A at 25 dB-Hz has 60 of 64 within
       1 dB (mean +0.04 dB, RMS 0.59 dB, worst 1.56 dB) and L5 data at
       25 dB-Hz 59 of 64 (mean -0.20 dB, RMS 0.57 dB, worst 1.38 dB). From
       30 to 45 dB-Hz every cell has 64 of 64. 165 s
   * - ``lock_cn0_step``
     - Pass. The slowest channel of each kind is within 1 dB of 30 dB-Hz
       840 ms after the step down and of 40 dB-Hz 656 ms after the step up
   * - ``lock_cn0``, ``lock_cn0_presync``
     - Pass (four-state simulator)
   * - Verilator rows of the five lock tests (``make test-verilator``)
     - ``lock_cn0``, ``lock_cn0_presync``, ``lock_cn0_step`` and
       ``lock_cn0_stats_seed2`` pass. ``lock_cn0_stats`` fails in one cell,
       E1-B at 25 dB-Hz with 60 of 64 (RMS 0.48 dB). The step test gives the
       same 840 and 656 ms. ``lock_cn0_stats`` took 45 s and
       ``lock_cn0_stats_seed2`` 50 s, against 61 to 178 s in the four-state
       simulator
   * - ``tracking_cn0_target``
     - Pass. All 25 figures within 1 dB. The worst is the E1 pilot before
       secondary sync at 25 dB-Hz (24.00, -1.00 dB), then the L5 pilot at
       25 dB-Hz (-0.81 dB). GPS C/A is within 0.13 dB at every level
   * - ``top_cn0_weak``
     - Fails. The C/A record after 1 s reads 23.50 dB-Hz (-1.41 dB), and
       the meter's sums over the same run's dumps give 24.03 dB-Hz with the
       consecutive products, 23.92 with the half products and 22.34 with the
       in-phase term. The E1 record reads 25.25 dB-Hz (+0.34 dB) with the
       lock unit of this RTL, which still reads bit 4 of ``LOCK_CFG`` as
       ``BOTH`` and so uses the pilot alone. 174 to 247 s in the four-state
       simulator on the shared machine. In Verilator the C/A record reads
       24.25 dB-Hz against 24.76 from its dumps, and the E1 record
       23.50 dB-Hz (-1.41 dB), in 723 s
   * - ``tracking_sec_sync``
     - Fails. The channels stay in PullIn, and 17 of 20 L5 pilot offsets
       and E1-C offsets 1, 12 and 21 are not declared within 1 s when the
       run stops at 20 failed checks
   * - ``tracking_sec_sync_host``
     - Pass. Secondary sync set and the index right on all three channels,
       no slip after the host correction
   * - ``tracking_weak_start``
     - Fails. 25 and 27 dB-Hz are lost in PullIn after 1.26 and 1.37 s,
       30 dB-Hz stays in PullIn, 67 Hz off. Phase lock is claimed in 0%, 1%
       and 10% of the epochs in which the carrier is over 50 Hz off
   * - ``tracking_weak_slip``
     - Fails. 39 half cycles slipped in the last 1.5 s at 20 dB-Hz, in
       Fallback, with phase lock claimed in 39% of those epochs
   * - ``tracking_weak_adaptive``
     - Fails. The channel stays in PullIn and is lost at 3.56 s
   * - ``tracking_reentry_hold``
     - Pass. PullIn, PllStart, Adaptive, Fallback in the fade, Reentry and
       Adaptive. No re-entry falls back at 40 dB-Hz
   * - ``tracking_cn0_dip``
     - Own checks pass, lock-step mismatches fail. Absent in 6 of 14 reads
       in the dip, Fallback 0.28 s into it, Reentry 0.1 s after it and
       Adaptive 2.84 s later, 1.15 Hz off with ``T`` of 5 at the end
   * - ``tracking_ramp_515``
     - Own checks pass, lock-step mismatches fail. Adaptive at 4.20 s after
       a fallback from PllStart and at 1.75 s, 1.56 and 1.58 Hz off with
       2.6 and 2.3 degrees rms at the end
   * - ``tracking_ramp_515_pilot``
     - Fails. Fallback at 3.11 s with ``T`` up to 20 epochs, lost at
       5.34 s, 1,262 Hz off at the end
   * - ``tracking_sec_wrong_offset``
     - Pass. One ``SyncClear``, the new offset found and the index right
   * - ``tracking_bit_wrong_phase``
     - Pass. One ``SyncClear``, bit phase 10 found again (truth 10)
   * - ``tracking_mode_sequence``
     - Own checks pass, lock-step mismatches fail

Continuity of the carrier phase and frequency at a change of mode, ``T`` or
gain is checked only by the 100 Hz bound on consecutive NCO frequency words,
not against the reference model, because the reference model is not driven
with the gain unit's sets.


Sync view
---------

Channel control reads the sync view (``sync_chan_i``, ``sync_view_o``) for
the L1 to L5 handover, so ``tracking_sync_view`` checks it from outside, as
channel control sees it. A monitor puts one channel on ``sync_chan_i`` in
every cycle, in turn, and judges the answer in the next cycle. The expected
view is built from what the testbench knows without the view:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Expected from
   * - ``tracking``
     - Bits 1 and 2 of the lock status word in the cycle of the question
   * - ``sec_sync``
     - ``LOCK_STATE[19]`` as read over the register bus, in host and
       adaptive operation alike (see below)
   * - ``bit_sync``
     - ``TRACK_CFG`` bit 8 as written in host operation, bit 3 of the lock
       status word in adaptive operation
   * - ``bit_period``
     - ``TRACK_CFG`` as written, 0 read as 1
   * - ``bit_phase``
     - ``TRACK_CFG`` or ``LOCK_STATE[28:24]``, less the wrap offset. The
       monitor counts the wraps itself from the epoch fields of the dumps
       it sees transfer, and a start clears the count

An answer that only matches the lock status word of the cycle before or
after the question, or the offset before a wrap within 150 cycles of it, is
counted as an edge. Right after putting a question, the monitor also checks
that the answer on ``sync_view_o`` does not move, so a view that follows
``sync_chan_i`` without a register fails.

``LOCK_STATE`` cannot be read in every cycle, so ``sec_sync`` is judged at
the end of the run. A poller reads ``LOCK_STATE`` of the four running
channels back to back, and every read must find an answer with the same
secondary sync bit within the cycles the read took, widened by one round of
questions. The adaptive pilot's answers must also rise once, at the
declaration, and fall once, at the restart.

The test runs four channels in the 64-channel build for about 2,300
epochs, with channel 0 idle and asked as well:

* channel 3, an L5 pilot in adaptive operation at 45 dB-Hz, with its
  secondary code two chips off, so that the search slips before it
  declares;
* channel 5, GPS C/A in host operation with a fixed 5 Hz PLL and bit sync,
  ``Pb = 20`` and ``Bp = 9`` in ``TRACK_CFG``;
* channel 7, GPS C/A in adaptive operation. ``BIT_SYNC`` is lowered to
  ``NB = 16`` and ``MB = 8`` so that its bit sync comes within the first
  second;
* channel 9, an L5 pilot in host operation with a fixed 5 Hz PLL. Its
  ``sec_sync`` must be 0 while ``LOCK_STATE`` shows no secondary sync and
  rise once, with the lock unit's declaration. Channel 5, which has no
  secondary code, must never show it.

After 1,600 epochs the ``FALSE_LOCK`` threshold is set to 0 for 600 epochs,
so false lock is set after every interval that runs the PLL. A claim already
made stands under false lock, so channel 7 must show phase lock and false
lock together. The adaptive channels do not have to fall back, because a
false lock alone takes no channel out of Adaptive. Then the pilot is
restarted and channel 7 stopped.

Reaching a wrap of the 16-bit epoch field takes 65,536 epochs, far too long
for this test. We therefore move the plant's epoch count of channel 5 (at
epoch 400) and of channel 7 (after its bit sync) on by 65,000 epochs, a
multiple of every bit period and secondary length, and the field wraps
about 130 dumps later. Tracking sees the jump as lost dumps. Every dump of a
channel whose last answer has ``bit_sync`` set is also checked against the
plant: an epoch with field ``e`` must start a bit exactly when ``(e -
bit_phase) mod Pb = 0``. Fields 0 and 1 are left out, as the interface
allows.

``chan_t`` has six bits and the testbench builds 64 channels, so no channel
number of ``NumChannels`` or more can be asked there. The test therefore
adds a second ``lgn_tracking`` with 8 channels, whose clock runs in this test
only. It asks every number from 0 to 63, each followed by channel 7, which
is started in host operation with bit sync, ``Pb = 20`` and ``Bp = 5``.
Numbers 8 to 63 must answer all zeros.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Result
   * - Answers judged in the 64-channel build
     - 842,326, no mismatch. 2 matched at an edge, and 3 were judged
       without the bit phase because the poller had not read it yet
   * - Registered answer
     - It never moved within its cycle
   * - Pilot
     - Phase lock claimed, 2 slips, the first at cycle 94,644 and the
       declaration read by cycle 95,229. ``sec_sync`` was 0 in 69 answers
       while the lock status word showed the bank's sync flag. All 52,644
       ``LOCK_STATE`` reads agreed, ``LOCK_EVENTS`` 0x067
   * - Host channel
     - One wrap, view phase 9 before and 13 after it. ``sec_sync`` 0
       throughout, all 52,644 ``LOCK_STATE`` reads agreed
   * - Adaptive C/A channel
     - Lock unit's bit phase 13 as in the plant, one wrap. Phase lock and
       false lock together in 38,880 answers, never in Fallback
   * - Host pilot
     - ``sec_sync`` rose once, with the declaration. All 52,644
       ``LOCK_STATE`` reads agreed, 5,876 of them before the declaration
   * - Bit starts against the plant
     - 4,559 dumps, none wrong
   * - 8-channel build
     - 128 answers, 56 of them for channels 8 to 63, none wrong

These figures were measured with ``make test-sim`` for this row alone on
the present false-lock rule. ``make test-verilator`` gave the same figures
under the earlier rule and was not run again. The run takes about 20 to 45 s
in the simulator. To see that the checks can fail, we ran the test twice on a copy
with a deliberately wrong expectation, once with ``tracking`` taken as
phase lock alone and once with ``sec_sync`` following the bank's flag, and
both runs failed. That was before ``sec_sync`` became the declaration in
host operation too, and it was not repeated since. The bit phase of a stopped adaptive channel is not
judged, because the interface does not say whether a stop clears it. E1
pilots (25-chip code, 4 ms epochs) are not run here.

Scenarios of adaptive operation
-------------------------------

The scenario tests (``dv/tracking/tb_tracking_scenarios.svh``) hold
adaptive operation to the bounds of :doc:`interface/lock` ("Bounds of
adaptive operation"), with every mode and gain register at its reset value
and only the gain unit's enable written. Each row runs one seed
(``+SEED=n``) in the correlation-domain testbench with the probes bound, and
every case runs on seeds 1, 2 and 3 in both simulators. A channel starts
as the bounds campaign (``make campaign CAMPAIGNS=bounds``) starts its trial
with the same seed: the plant's noise, the Doppler, the carrier phase, the
bit phase and the secondary offset come from the seed, and the plant adds
the low-quality oscillator of the model's runs. The RTL and the model thus
meet the same signal, though not the same noise draws, since the RTL's
loop moves the NCO differently. Times are taken from the lock status word
of every epoch and the mode events, as the model takes them: phase lock
counts only outside PullIn and Fallback, and a raised ``T`` is Adaptive at
``T`` above one epoch.

Two cases program registers, and only the values under test. The false-lock
case sets the ``b1`` word of every coefficient row to ``T`` (and ``mu1`` to
0), so that the channel runs Adaptive at ``T`` = 1, 4 or 20 ms at 38 dB-Hz,
and then steps the carrier by ``1/(2T)``. The model's case starts its entry
loop exactly ``1/(2T)`` off instead, which the RTL cannot do from the
registers. The case therefore also needs the false-lock flag in the lock
status word after the step, so that a step which the loop pulls through
without a false lock does not count as a correction. The claim case runs host open-loop sets (``T`` of 1, 4 and
20 ms, every gain 0) ``1/(8T)`` and ``1/(2T)`` off at 20 and 30 dB-Hz with
constant data bits, as the model's claim campaign holds its loop, and
counts the intervals with phase lock in the lock status word. A set above
one epoch needs bit sync and may not be pending at a start, so each loop
starts on one epoch with bit sync given and takes its set at the first
bit start, one epoch later.

A miss is printed as a ``scenario`` line with ``NOT MET`` and counted as an
error without ``$error``, because the four-state simulator stops at its
error limit and would hide the lines after it. The lock-step check against
the channel model runs on the adaptive channels of these rows, and the host
loops of the claim case are not compared.

.. list-table::
   :header-rows: 1
   :widths: 28 34 38

   * - Test (seeds 1 to 3)
     - What it runs
     - Bounds and the model on the same seeds
   * - ``tracking_scen_weak_ca_s1`` to ``_s3``
     - GPS C/A at 25, 27 and 30 dB-Hz, 1 Hz off and at the largest start
       error (10, 25 and 25 Hz), 12 s
     - Bit sync, phase lock, Adaptive and raised ``T`` within the weak
       start table, never Lost. The model meets all of them on every seed
       and case
   * - ``tracking_scen_weak_pilot_s1`` to ``_s3``
     - E1 pilot and L5 pilot at 25 and 27 dB-Hz, 1 Hz off and at the
       largest start error (10 and 25 Hz), 12 s
     - Secondary sync, phase lock, Adaptive and raised ``T`` within the
       weak start table, never Lost. The model meets all of them except on
       seed 3 of the L5 pilot at 27 dB-Hz and 25 Hz, which claims lock at
       10.91 s and reaches Adaptive at 10.97 s, past 7.5 and 8.0 s
   * - ``tracking_scen_events_s1`` to ``_s3``
     - GPS C/A at 40 dB-Hz, five channels, 15 s: a quarter-cycle and 40 Hz
       step at 6 s then 40 or 30 dB-Hz, the 515 Hz/s ramp from the start
       and from 6 s, and the signal lost at 6 s
     - Back in Adaptive within 2.0 s (40 dB-Hz) and 6.5 s (30 dB-Hz) of
       the fallback and no fallback after that, Adaptive within 4.0 s of a
       ramp from the start, in Adaptive at 12 s under both ramps, Lost
       within 2.5 s of the loss. In the bounds campaign of the present
       model the ramp from 6 s ends in Adaptive in 100 of 100 trials
   * - ``tracking_scen_false_lock_t1_s1`` to ``_t20_s3``
     - GPS C/A at 38 dB-Hz, Adaptive at ``T`` of 1, 4 or 20 ms, a step of
       ``1/(2T)`` at 4 s
     - False lock flagged after the step, and in Adaptive within
       ``1/(4T)`` of the carrier 5 s after it. The model corrects its own
       case on every seed
   * - ``tracking_scen_claims_s1`` to ``_s3``
     - Twelve open loops off the carrier, 2 s (4 s at 20 ms)
     - Phase lock in under 1% of the intervals of each loop. The model's
       claim campaign claims in at most 0.33% of the intervals of a cell,
       and 23 of its 300 trials at ``T`` = 1 ms, 30 dB-Hz and half of
       ``1/T`` claim 1% or more of their own

Present outcomes
~~~~~~~~~~~~~~~~

On this release's RTL the gain and lock units do not yet have the hold
test, the entry search, signal presence, the forced assist or the claim
margin, so most cases miss. Each cell gives the seeds 1, 2 and 3, and
names the events missed: sync, phase lock (lock), Adaptive, raised ``T``,
lost (the channel was lost), back (not back in Adaptive within the bound)
again (a further fallback), flagged (no false lock shown after the step)
and corrected (not corrected 5 s after it). The claim rows give the loops of the four
that claimed in under 1% of their intervals. Both simulators give the same
outcome on every row.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Case
     - Four-state simulator
     - Verilator
   * - Weak start GPS C/A 25 dB-Hz 1 Hz
     - misses lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
     - misses lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
   * - Weak start GPS C/A 27 dB-Hz 1 Hz
     - misses lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses lock, Adaptive, raised T
     - misses lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses lock, Adaptive, raised T
   * - Weak start GPS C/A 30 dB-Hz 1 Hz
     - misses lock, Adaptive, raised T; misses lock, Adaptive, raised T; misses lock, Adaptive, raised T
     - misses lock, Adaptive, raised T; misses lock, Adaptive, raised T; misses lock, Adaptive, raised T
   * - Weak start GPS C/A 25 dB-Hz 10 Hz
     - misses lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
     - misses lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
   * - Weak start GPS C/A 27 dB-Hz 25 Hz
     - misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T; misses sync, lock, Adaptive, raised T
     - misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T; misses sync, lock, Adaptive, raised T
   * - Weak start GPS C/A 30 dB-Hz 25 Hz
     - misses lock, Adaptive, raised T; misses lock, Adaptive, raised T; misses lock, Adaptive, raised T
     - misses lock, Adaptive, raised T; misses lock, Adaptive, raised T; misses lock, Adaptive, raised T
   * - Weak start E1 pilot 25 dB-Hz 1 Hz
     - misses sync, lock, Adaptive, raised T; misses sync, lock, Adaptive, raised T; misses lock, Adaptive, raised T
     - misses sync, lock, Adaptive, raised T; misses sync, lock, Adaptive, raised T; misses lock, Adaptive, raised T
   * - Weak start E1 pilot 27 dB-Hz 1 Hz
     - misses lock, Adaptive, raised T; misses lock, Adaptive, raised T, lost; misses lock, Adaptive, raised T
     - misses lock, Adaptive, raised T; misses lock, Adaptive, raised T, lost; misses lock, Adaptive, raised T
   * - Weak start E1 pilot 25 dB-Hz 10 Hz
     - misses sync, lock, Adaptive, raised T; misses sync, lock, Adaptive, raised T; misses lock, Adaptive, raised T
     - misses sync, lock, Adaptive, raised T; misses sync, lock, Adaptive, raised T; misses lock, Adaptive, raised T
   * - Weak start E1 pilot 27 dB-Hz 25 Hz
     - misses lock, Adaptive, raised T; misses lock, Adaptive, raised T; misses lock, Adaptive, raised T
     - misses lock, Adaptive, raised T; misses lock, Adaptive, raised T; misses lock, Adaptive, raised T
   * - Weak start L5 pilot 25 dB-Hz 1 Hz
     - misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
     - misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
   * - Weak start L5 pilot 27 dB-Hz 1 Hz
     - misses lock, Adaptive, raised T, lost; misses sync, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
     - misses lock, Adaptive, raised T, lost; misses sync, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
   * - Weak start L5 pilot 25 dB-Hz 10 Hz
     - misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses lock, Adaptive, raised T, lost
     - misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses lock, Adaptive, raised T, lost
   * - Weak start L5 pilot 27 dB-Hz 25 Hz
     - misses lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
     - misses lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost; misses sync, lock, Adaptive, raised T, lost
   * - Re-entry at 40 dB-Hz
     - met; met; met
     - met; met; met
   * - Re-entry at 30 dB-Hz
     - misses back, again; misses back, again; misses again
     - misses back, again; misses back, again; misses again
   * - Ramp 515 Hz/s from the start
     - met; met; met
     - met; met; met
   * - Ramp 515 Hz/s from 6 s
     - not Adaptive at 12 s; not Adaptive at 12 s; not Adaptive at 12 s
     - not Adaptive at 12 s; not Adaptive at 12 s; not Adaptive at 12 s
   * - Loss of signal
     - met; met; met
     - met; met; met
   * - False lock at T = 1 ms
     - misses corrected; misses corrected; misses corrected
     - misses corrected; misses corrected; misses corrected
   * - False lock at T = 4 ms
     - met; met; met
     - met; met; met
   * - False lock at T = 20 ms
     - misses flagged; misses flagged; misses flagged
     - misses flagged; misses flagged; misses flagged
   * - Claims at T = 1 ms
     - 3 of 4 under 1%; 1 of 4 under 1%; 0 of 4 under 1%
     - 3 of 4 under 1%; 1 of 4 under 1%; 0 of 4 under 1%
   * - Claims at T = 4 ms
     - 2 of 4 under 1%; 0 of 4 under 1%; 0 of 4 under 1%
     - 2 of 4 under 1%; 0 of 4 under 1%; 0 of 4 under 1%
   * - Claims at T = 20 ms
     - 0 of 4 under 1%; 0 of 4 under 1%; 0 of 4 under 1%
     - 0 of 4 under 1%; 0 of 4 under 1%; 0 of 4 under 1%

False lock of a strong data channel
-----------------------------------

These rows (``dv/tracking/tb_tracking_false_lock.svh``) run one adaptive
GPS C/A channel on its data component, ``TRACK_CFG`` adaptive with ``Pb`` =
20 and the epoch length registers at 1 ms, at 59 dB-Hz, which is 29 dB of
S/N per epoch. ``GAIN_CTRL`` is 0x8200_2001 and ``CN0_CFG`` 0x0000_000A
(``A`` = 10, ``NS`` = 0). To reach Adaptive quickly ``SETTLE_SCALE`` is 0,
``PULLIN_TIME`` 10, ``START_HOLD`` 5 and ``PLD_CFG`` 0x0206, and all four
are written back to their reset values as soon as the lock status word
shows Adaptive. Once the channel runs Adaptive at the ``T`` of the row, we
give the meter one more second and wait for a bit edge. The ``_t1_50ms``,
``_t1_300ms``, ``_t1_1s`` and ``_t1_2300ms`` rows wait 50, 300, 1,013 and
2,300 ms from the mode event of Adaptive instead (``+STEP_AFTER``), so that
the meter's sums hold few or many epochs of the new mode and the step meets
other phases of its blocks. The ``_t1_reset`` row leaves the four mode
registers at their reset values throughout (``+NO_FAST_START``). The
``_l5_pilot`` row runs the ``_t1`` case on an L5 pilot (``+PILOT_L5``),
whose secondary sync the lock unit finds, with the coefficient rows and
``GAIN_ASSIST_TEST`` written as for ``_t4`` so that the gain unit keeps
``T`` = 1. The carrier then
steps by exactly ``1/(2T)`` at the start of the next epoch, with its phase
taken a quarter cycle back, so that the first interval after the step has
no mean phase error and the two-quadrant PLL sees no phase step.

At ``T`` = 1 the data bits never change, so no bit sync is declared and the
gain unit keeps one epoch. The gain unit does not choose a longer ``T`` for a data component without bit sync, so
the ``_t4`` and ``_t20`` rows let the data carry bits, which gives bit sync,
and write the ``b1`` word of every coefficient row as ``T`` + 0.5 ms (with
``mu1`` at 0). At those ``T`` the adaptive set carries its own assist, which
pulls a ``1/(2T)`` step through before any false lock shows, so these two
rows also write the cap ``sa`` of ``GAIN_ASSIST_TEST`` as 0 (0x5010_0026).
The adaptive sets then run their PLL alone, and the forced assist of a
false lock stays off as at reset, so the false-lock step is what corrects
the frequency.

.. list-table:: Outcomes of each row
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Rule
   * - Adaptive at ``T`` before the step
     - Mode Adaptive, the row's ``T`` and phase lock in the last lock
       status word before the step
   * - C/N0 before the step
     - ``LOCK_STATE`` valid and within 1 dB of 59 dB-Hz
   * - False lock flagged
     - False lock in the lock status word of at least one epoch within
       5.0 s of the step. Without it the row has not tested a false lock
   * - Corrected within 5.0 s
     - Mode Adaptive 5.0 s after the step, and the mean carrier error of
       the plant over the last 100 epochs of those 5.0 s below ``1/(4T)``
   * - Phase lock claimed again
     - Phase lock set and false lock clear 5.0 s after the step
   * - False-lock steps as the model's
     - The lock unit sends as many steps as the channel model asks for,
       at ``T`` = 1 at least one, and ``LOCK_EVENTS[2]`` (cleared just
       before the step) is set exactly when the model asked for a step or
       the lock status word showed false lock after the step
   * - Never Fallback without a loop at a C/N0 of 0
     - No epoch up to 5.0 s after the step has mode Fallback, a C/N0 of 0
       in the lock status word and a set in force without a loop
   * - A loop in every set
     - The gain set in force at the step and every set sent within 5.0 s
       after it have the loop enable, the PLL or FLL states of their loop
       mode, a nonzero gain and a nonzero ``bn``
   * - C/N0 after the step
     - ``LOCK_STATE``, read every 50 ms for 5.0 s, always valid, never
       below 25 dB-Hz and never more than 1 dB above 59 dB-Hz
   * - C/N0 6.1 s after the step
     - ``LOCK_STATE`` valid and within 1 dB of 59 dB-Hz

The C/N0 tolerances come from the C/N0 target of 1 dB from 25 to 45 dB-Hz
after 1 s. We hold the meter to 1 dB in steady tracking, also at 59 dB-Hz,
since none of its terms loses accuracy with the level. Under the false lock
the meter's noise term takes in the carrier error, as the lock interface
notes for a residual frequency error. At ``1/(2T)`` with ``T`` = 1 ms the
two halves of an epoch are 90 degrees apart, so ``|h - g|^2`` holds about
0.4 of the prompt power of a locked epoch, and an exact meter reads about
27 to 34 dB-Hz there. We therefore ask only that the estimate stays valid
and at or above 25 dB-Hz, the bottom of the range of the target, until the
meter holds epochs after the correction again. The reading 6.1 s after the step is
taken 1.1 s after the bound, past the 1,024 ms of the meter's window.

The ``_t1_late`` row is the ``_t1`` row with ``FALSE_LOCK`` at 0x0008_1000
(filter shift ``Cf`` of 8 in place of 5, the threshold at reset), written
with the other registers before the start. With the reset value the flag
comes 10 ms after the step in this plant, while the meter still reads about
52 dB-Hz. The shift of 8 delays the flag to 74 ms and lets the meter fall
first, as a slower detector or a weaker FLL reading would. With the forced
assist on, as in earlier releases, this row fell back and was lost.

Every row also runs the lock-step check against the channel model, which
compares each false-lock step and the claim hold after it, and the NCO step
and bit-edge checks of the adaptive tests. The log prints the mode,
``T``, phase lock, false lock, C/N0, carrier error and ``GAIN_CHAN_BN``
every 250 ms after the step.

On the RTL of this release every outcome of every row is met. The figures
below are from ``make test-verilator``, and ``make test-sim`` gave the same
outcomes (see the known issues for the rows that fail on the lock-step
check). Each row takes about a minute in Verilator.

.. list-table:: Results of ``make test-verilator``
   :header-rows: 1
   :widths: 16 84

   * - Row
     - Outcome
   * - ``_t1``
     - Step at epoch 1,060. False lock flagged 10 ms after the step, for 12
       epochs, and the lock unit sends one false-lock step, as the model
       does. The channel stays in Adaptive, is within ``1/(4T)`` of the
       carrier from 23 ms after the step and 0.48 Hz off at the end, and
       the C/N0 stays between 48.81 and 59.38 dB-Hz. Passes
   * - ``_t1_late``
     - As ``_t1`` with the flag from 74 ms (105 epochs), one step,
       within ``1/(4T)`` from 180 ms, 0.49 Hz off at the end, C/N0 38.56
       to 58.94 dB-Hz. Passes
   * - ``_t1_50ms``, ``_t1_300ms``, ``_t1_1s``, ``_t1_2300ms``
     - Steps at epochs 80, 320, 1,040 and 2,320 (Adaptive from epoch 20).
       Each has one step, stays in Adaptive, is within ``1/(4T)`` from
       23 ms and ends 0.53 to 0.60 Hz off, with the C/N0 at or above
       40.38 dB-Hz. The C/N0 before the step is not checked for the first
       two, whose steps come before the 1 s of the C/N0 target. Pass
   * - ``_t1_reset``
     - Adaptive from epoch 281 with the mode registers at reset, step at
       epoch 1,300, one step, within ``1/(4T)`` from 23 ms, 0.61 Hz off at
       the end, C/N0 at or above 48.69 dB-Hz. Passes
   * - ``_l5_pilot``
     - Secondary sync declared, step at epoch 1,050, one step, within
       ``1/(4T)`` from 23 ms, 0.58 Hz off at the end, C/N0 48.25 to
       58.31 dB-Hz (``make test-sim``). Meets every outcome and fails on
       lock-step NCO mismatches before the step (known issue)
   * - ``_t4``
     - False lock flagged 40 ms after the step (48 epochs), one step,
       within ``1/(4T)`` from 92 ms without leaving Adaptive, 0.21 Hz off
       at the end, C/N0 52.31 to 59.19 dB-Hz. Passes
   * - ``_t20``
     - False lock flagged 200 ms after the step (240 epochs), one step,
       within ``1/(4T)`` from 460 ms without leaving Adaptive, 0.01 Hz off
       at the end, C/N0 56.62 to 59.19 dB-Hz. Passes

With ``GAIN_ASSIST_TEST`` written as in earlier releases (bit 16 set) the
``_t4`` and ``_t20`` rows were corrected by the forced assist before the
strong flag, and neither the design nor the model made a step.

The update after the interval of the step carries ``S``, which at ``T`` = 1
(``N`` = 48,000) is 500.00 Hz less at most 2^-17 of it. In every row the
lock-step check found it on the update that the model predicted, with no
NCO mismatch.

Loop engine unit tests
----------------------

``dv/loop/tb_loop.sv`` runs ``lgn_tracking`` with a model of the loop
engine section alone: the sums, the pending-set decisions and the estimator,
bit for bit, with no plant. Its tests are in ``dv/tests/loop.list`` and
``loop.vlist``. Besides the model it checks every item that reaches the lock
and gain units. An epoch observation, an interval observation or an update
must carry the channel's generation of the cycle it arrives in, and must not
arrive in the cycle of a start or stop of its channel. The lock unit's gain
status must carry the generation of its cycle. The checker
``lgn_loop_gen_props`` holds the same rules for the loop engine's outputs,
bound in ``tb_loop`` and in ``tb_tracking``, so in every loop and tracking
test.

``loop_send_cycle`` measures the send cycle of each stream on a reference
dump, then stops or restarts the channel in every cycle from three before to
three after it, and in the cycle of the dump itself. A channel in host
operation gives the epoch observation (one cycle after the dump), the
interval observation (77 cycles) and the update (88 cycles). A channel in
adaptive operation, which the model does not predict, gives the lock unit's
gain status (18 cycles). An item of the loop engine must arrive exactly when
the command came after its send cycle, and in its send cycle then. On the
RTL before the send-cycle check, the same test failed 19 checks, each an
observation of the old generation at the lock unit's input.

``loop_all_pending`` puts a start on every channel at once. It sends one
start a cycle, each for a channel whose last start has already entered, so
the starts arrive four times as fast as the loop engine takes them. All 64
were pending after 84 starts, which hits the cover point ``c_all_pending``
of ``lgn_loop_starts.sv``, and the last of them entered 253 cycles later,
within the bound of ``4 N + 8 = 264`` cycles. Every channel must then show
its last generation in ``TRACK_STATUS`` and run with the values of its last
start, which the model checks on 64 updates.

``tracking_host_sec_sync`` (in ``tracking.list``, with the unit probes)
starts two L5 pilots and two E1 pilots in host operation at 40 dB-Hz with a
fixed 5 Hz PLL at ``T = 1``, their secondary codes 13, 4, 17 and 7 chips
off, and never sends a ``CmdSecCorrect``. After 1 s of signal each channel
must show ``sec sync`` in ``LOCK_STATE``, ``LOCK_EVENTS[5]``, ``sec_sync``
in the sync view and bit 4 of the lock status word, the bank's index must
follow the code, and the lock unit must have sent one slip per chip of the
offset and no clear. The test needs the lock unit to declare a winning
offset other than 0 in host operation. The lock unit of this branch does
not, so the test fails here. In one run with that condition of the lock
unit's epoch pipeline removed, which was not kept, it passed, with the
declarations at epochs 304, 295, 116 and 106.

Two groups of assertions in the RTL run in every loop and tracking test:

* the estimator row of a channel keeps its ``f``, ``r``, ``p`` and ``R`` over
  the cycle of every take of a gain set and every change of ``T`` or mode
  (``a_set_change_keeps_carrier``, ``a_set_change_writes_nothing`` in
  ``lgn_loop_engine.sv``, with the cover point ``c_set_change``). Only an
  interval's own update and a start write the row;
* a pending set is taken only while its generation is the channel's, its
  mode matches ``TRACK_CFG`` (host operation) or the latest mode-machine
  state (adaptive operation), and its ``T`` passes the T rule
  (``a_take_generation``, ``a_take_mode``, ``a_take_t`` in
  ``lgn_epoch_sum.sv``, with ``c_take_adaptive`` for a take in adaptive
  operation).

To see that these can fail, we ran the tests on a copy of the RTL with a
planted fault. With the generation drop removed, ``loop_restart_set``
failed ``a_take_generation``. With an extra estimator write at every take,
``loop_tchange`` failed ``a_set_change_writes_nothing``.
