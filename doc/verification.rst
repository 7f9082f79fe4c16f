Verification
============

The block is verified at two levels. Unit testbenches exercise the
correlator bank, the infrastructure units, the discriminators and the
tracking unit on their own. The top-level testbench drives ``lgn_gnss_top``
from its ports, the way firmware and a front end would, and checks every
epoch dump against a reference model written from this specification. This
page describes the top-level testbench and its tests.

The top-level tests run in the four-state simulator with assertions on, and
a subset of them runs in Verilator as well. The Verilator runs also count
line, branch and cover point coverage, which ``make coverage`` merges.
Seeds are fixed. A test passes only when the simulator exits cleanly and
the log ends with ``TEST PASSED checks=N`` for a nonzero ``N``. Every
testbench has a cycle watchdog that ends a hung run with a fatal error.

Top-level testbench
-------------------

``dv/top/tb_top.sv`` holds the block, a 384 MHz clock, the reset, the
sample strobe and these models from ``dv/common``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Model
     - What it does
   * - Front end
     - Two bands of 4-bit I/Q, one sample per strobe. Each signal has its
       own code, carrier Doppler and rate, code Doppler tied to the carrier
       by the band's code-to-carrier ratio, carrier phase, amplitude, data
       bits and a data and pilot component (pilot in quadrature on L5).
       Thermal noise is Gaussian and set from C/N0. CW tones, pulses, a DC
       offset and 4-bit quantization with a programmable scale are added
       per band. Every sample driven is kept for the models.
   * - Codes
     - GPS C/A style codes from G1 and a phase-selected G2 (the register
       settings for a channel, with ``INIT_B`` derived from the phase
       selector, are computed beside them), E1 style memory codes with
       random chips, BOC(1,1) and a 25-chip secondary code, and L5 style
       codes from two 13-stage registers with A cut short. Short code
       lengths (63 to 255 chips) keep the runs short.
   * - Input conditioning
     - DC removal, pulse blanking and re-quantization exactly as the input
       conditioning section gives them.
   * - Channel reference model
     - The arithmetic of the tracking channel section (NCOs, code
       generators, wipe-off, taps, epochs, secondary codes, NCO updates,
       aiding folds, the update drop by aiding state and the handover
       capture), one sample at a time, producing the expected dumps and the
       channel state of chosen samples. A handover object beside it turns
       the source's capture into the target's start parameters.
   * - Trajectory
     - Closing distance along the line of sight with piecewise constant
       jerk. A signal bound to it takes its carrier phase, Doppler and code
       phase from it, scaled to its band (L5 at 115/154 of L1) and delayed
       by an inter-band delay, so both bands of one satellite keep their
       code epochs aligned.
   * - Receiver oscillator
     - Two-state clock with white and random-walk frequency noise, with the
       h-parameters of the low- and high-quality oscillators of
       "Generalized Carrier Tracking, Part II: Optimization and
       Implementation", section V. It moves the carrier of both bands
       together. The model self-test checks the spread of its clock error
       and frequency against the h-parameters, and no top-level test turns
       it on yet.
   * - Inertial aiding source
     - Samples the trajectory's L1 Doppler, rate and jerk every record
       period, adds white noise to Doppler and rate, and delivers each
       record a programmed latency after its measurement, in the beat
       format of the aiding stream. It needs nothing else from the
       testbench, so the tracking testbench uses it too.
   * - AXI4-Stream master
     - Drives ``s_axis_aid``, holds each beat until it is taken, leaves
       random gaps between beats, makes multi-beat and reserved-bit records,
       and counts cycles with ``tready`` not low during reset and stalled
       cycles.
   * - AXI4-Lite master
     - One read and one write in flight, AW and W sent with their own
       random delays, random B and R ready delays, response checking.
   * - AXI4 memory
     - Write slave with random AW and W ready, in-order responses after a
       random latency, SLVERR or DECERR on chosen 128-byte records, and
       checks of burst type, size, ``WLAST`` and 4 KB crossings.

The testbench watches the dump stream into tracking
(``u_core.dump_valid``, ``u_core.dump_ready`` and ``u_core.dump``), the NCO
update stream and the channel command stream by hierarchical reference. Each
transferred dump is queued per channel and compared in order with the model's
next expected dump. NCO updates seen on the update stream are handed to the
model, which applies them at their ``apply_index``. Commands are compared
with the start parameters and generations that the testbench wrote.

The model runs 256 samples behind the front end, so that an update reaches
it before its apply sample. Starts and stops are given to the model at the
sample index on which their register write completed, and so are host
secondary corrections. Most tests place these commands only in mid-epoch,
because the interface does not give the number of cycles from a register
write to the bank. Where a test cannot avoid that (a start whose index has
passed), several model runs with every possible start sample are compared,
and one of them must match every dump.

Two tests need the exact sample. They watch the command stream and the
sample bus and its slot count (``u_core.sample_bus``, ``u_core.slot`` and
``u_core.slot_valid``) and apply the bank's command timing. A command on the
stream in cycle ``t`` reaches the banks in ``t + 1``, so a start or stop
stops the channel before the first sample whose slot the bus shows in
``t - 3`` or later. A secondary correction is seen by the pass of the first
sample whose slot the bus shows in ``t + 1`` or later and is applied from the
next sample, like the correction of an NCO update taken in that pass. The
model takes the command on that sample.

Reference model arithmetic and tolerances
-----------------------------------------

The specification defines the channel arithmetic exactly, so the model
predicts every defined dump field exactly and the comparison has no
tolerance. The NCO phases and words are kept as the specification's
integer words (a 58-bit frequency word with a rate term does not fit a
double), the wipe-off table is computed in double precision and rounded
half away from zero, and the accumulators saturate at 24 bits as the bank
does. The front end and the checks of signal power use double precision.

.. list-table::
   :header-rows: 1
   :widths: 35 20 45

   * - Dump field
     - Tolerance
     - Note
   * - ``chan``, ``gen``, ``index``, ``epoch``, ``partial``
     - exact
     -
   * - Secondary index, bit and sync flag of data and pilot
     - exact
     -
   * - ``aid_on``, ``aid_freq``, ``aid_rate``
     - exact
     -
   * - Twelve accumulators
     - exact
     - not compared in a partial dump, whose values are not defined, nor for
       a tap that used a replica position behind the start position
   * - Accumulators while the code RAM words of the channel are rewritten
     - header only
     - from one epoch before the write to two epochs after it, because the
       channel may see old or new words, word by word

A measurement record is compared with the model state at the start of the
measurement sample. Its lock status word is expected as 0x0100 (open-loop
gain set, ``T`` of one epoch, no sync), because the record tests load no
gain set.

The first dump after a start is taken as partial unless the prompt of the
start sample lies on eighth-chip 0 of an epoch. Tests that check the flag
start either inside an epoch or exactly on such a position.

Signal checks (mean prompt magnitude at least half of the ideal value for the
signal's C/N0 and the quantizer scale) confirm that the testbench aligned
the channel with its signal. They do not replace the model comparison.

Tests
-----

The test lists are ``dv/tests/top.list`` for the four-state simulator and
``dv/tests/top.vlist`` for Verilator, which runs a subset of the same tests.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it checks
     - Against
   * - ``top_model_selftest``
     - C/A codes (first chips of satellites 1 to 4, register form equal to
       the phase selector), the L5 short cycle, LFSR start states, the
       conditioning model (pass-through of every value, gain, blanking with
       hold-off, DC estimate), and that the model on a clean signal gives
       the ideal prompt, equal early and late, and a half prompt of half the
       prompt. Aiding folds that keep the total frequency and rate, the L5
       scaling and the handover example of the interface, the two bands on
       one trajectory, the aiding source's records and the oscillator's
       noise
     - published chips, independent code generator, correlation theory,
       the interface's worked examples, clock noise theory
   * - ``top_open_loop``
     - One channel on a C/A style signal with host-set frequencies and the
       loop off. Every dump, STATUS armed and running, no NCO update,
       ``SAMPLE_INDEX``, and two STATUS snapshots, each of which must equal
       the model state of one sample near the read
     - reference model
   * - ``top_64_channels``
     - All 64 channels at once on both bands, LFSR and memory codes, BOC,
       secondary codes, different spacings, starts and secondary indices,
       and a signal that is absent
     - reference model
   * - ``top_start_chip``
     - Starts at chip 613 of an L5 style code with a short cycle and at chip
       77 of a C/A style code, with register states computed by stepping the
       generator, and an aligned start whose first dump is whole
     - reference model
   * - ``top_stop_restart``
     - Stop in mid-epoch (no dump of the interrupted epoch), restart, start
       while running, start and stop in one write, stop of an idle channel.
       Generation in STATUS and in every dump, ``STALE_DUMP_COUNT`` against
       the dumps that reached tracking with an old generation, SLVERR for a
       configuration write while running
     - reference model, generation count of the testbench
   * - ``top_cram_write``
     - Host rewrites of code RAM words that two channels are reading, with
       the same words (dumps stay exact) and with a new code (old code
       before, new code two epochs after the write), read-back of the window
     - reference model
   * - ``top_cram_stress``
     - 64 channels reading memory codes on both components at the L5 chip
       rate, with secondary codes, while the host writes another region of
       the code RAM back to back
     - reference model
   * - ``top_chan_random``
     - Eight channels (three in one bank) each run twelve random commands:
       start from idle, start with stop, start while armed or running, stop.
       Every command lands at least 40 samples away from an epoch end or a
       start of its channel. Dumps, generations in STATUS, commands, and
       ``STALE_DUMP_COUNT``
     - reference model
   * - ``top_blank_dc``
     - DC offset and pulses on both bands with DC removal, magnitude
       blanking on L1 and power blanking on L5. Dumps, ``BLANK_COUNT``,
       ``DC_EST_I`` and ``DC_EST_Q``, and the clear of ``BLANK_COUNT``
     - conditioning and reference models
   * - ``top_start_late``
     - A start whose index has passed: running state with ``START_LATE``
       in STATUS, the interrupt bit and ``irq_o``. The start sample is left
       open by the specification, so the dumps must equal those of one of
       the model runs started on each sample from 8 before to 24 after the
       command write
     - reference model (candidate starts)
   * - ``top_mem_start_late``
     - Eight channels of one bank on memory codes with secondary codes on
       both components. Seven are started 40 samples ahead of their
       ``START_INDEX``. The eighth is started right after them, with its
       command in the bank one cycle before the bus shows its slot of
       ``START_INDEX - 1``, so only its code RAM words can make it late.
       Each start sample is read from the first (partial) dump, which comes
       a few samples after the start. The test checks that no channel starts
       before ``START_INDEX``, that the eighth starts late, ``START_LATE`` in
       every STATUS against the start sample, the interrupt bit and
       ``irq_o``, and every dump against the model started on that sample
     - reference model, specification
   * - ``top_cmd_epoch_edge``
     - One channel with an epoch of exactly 128 samples (8-chip memory codes
       at 1/16 chip per sample) takes four ``SEC_CORRECT`` commands on both
       components, four starts while running and four stops, each set
       landing on the sample before the last of an epoch, the last, the
       first of the next epoch and the one after. The test checks every
       dump (a stop after the last sample keeps that epoch's dump, a host
       correction is added at the next epoch boundary), STATUS state and
       generation after each start and stop, the commands, and that each of
       the twelve commands landed where it was aimed. The secondary codes
       are the L5 codes, so a dump whose bit is not that of its index fails
     - reference model, specification
   * - ``top_sec_correct``
     - ``SEC_CORRECT`` commands on the data, the pilot and both, in
       mid-epoch: secondary index, bit and sync flag of every later dump
     - reference model
   * - ``top_dump_records``
     - Dump records of six of eight channels and one measurement record per
       running channel in a 4 KB ring that wraps, with AXI backpressure and
       software moving ``READ_PTR``. Every field of every record,
       ``MEAS_RECORD`` event, no drop
     - reference model (dumps and channel state on the measurement sample)
   * - ``top_dma_error``
     - SLVERR on the sixth slot: DMA stops, ``ERROR``, ``ERROR_RESP``,
       ``ENABLE`` cleared, ``WRITE_PTR`` on the failed slot, ``DMA_ERROR``
       interrupt, records before the slot intact. A restart writes again from
       that slot
     - reference model, specification
   * - ``top_dma_decerr``
     - As ``top_dma_error`` with DECERR, stored as 3 in ``ERROR_RESP``
     - reference model, specification
   * - ``top_dma_disable``
     - ``DMA_CTRL`` disable while bursts are outstanding: STATE reads
       stopping and then idle, no burst left, records before ``WRITE_PTR``
       intact, nothing written while disabled, writing resumes at
       ``WRITE_PTR`` on a new enable
     - reference model, specification
   * - ``top_meas_overrun``
     - Two measurements 48,000 samples apart with the AXI bus stalled
       through the first walk: one ``MEAS_OVERRUN`` event and count, then
       every record of the second walk once the bus moves, each checked
     - reference model (channel state on both measurement samples)
   * - ``top_ring_full``
     - A measurement of 64 running channels into a 4 KB ring that is not
       read: channels 0 to 30 in slots 0 to 30 with every field checked,
       ``WRITE_PTR`` at 0xF80, 33 records in ``RING_DROP_COUNT``,
       ``RING_OVERRUN`` and ``RING_THRESHOLD`` events, and the ``READ_PTR``
       writes that must answer SLVERR
     - reference model, specification example
   * - ``top_closed_loop``
     - One C/A style channel closes its own loops on a signal with data
       bits and a Doppler ramp, first with the FLL alone and then with the
       FLL-assisted PLL (see `Closed-loop test`_). Every dump with the
       updates applied, frequency and phase of the loop against the signal,
       prompt energy in I, gain-set counters, ``TRACK_STATUS`` and
       ``LOCK_STATUS``, no late update, and every field of every
       measurement record, with its carrier count against the signal's
       accumulated phase
     - reference model, front-end signal, bounds from ``loop_budget.py``
   * - ``top_adaptive_modes``
     - A GPS C/A channel (LFSR code, data bits) and an E1 style channel
       (1,023-chip BOC memory codes for data and pilot, 25-chip secondary
       code on the tracked pilot, epochs of 1 ms) at 45 dB-Hz, both started
       in adaptive operation with the gain and lock units enabled and no
       host gain set. ``GAIN_CTRL`` has its reset value with ``enable``.
       The lock unit's waits are cut: ``SETTLE_SCALE`` has ``k_pull`` and
       ``k_hold`` at 0, so the waits are ``PULLIN_TIME`` (75 ms) and
       ``START_HOLD`` (30 ms), ``PLD_CFG`` has ``NL`` = 4, and ``CN0_CFG``
       has ``A`` = 7 and ``NS`` = 16 ms. Records are read every 16 ms until
       epoch 190 has passed. Each measurement record must give the mode
       sequence PullIn, PllStart, Adaptive, with no change before C/N0 has
       been valid for ``PULLIN_TIME`` (the pull-in FLL runs no loop before)
       and no Adaptive before ``START_HOLD`` has passed as well, phase lock
       and no false lock in Adaptive, and the loop mode and ``T`` of each
       state. ``T`` is one epoch before sync. After it PullIn must run the
       pull-in ``T`` of the 10 ms half fitted to the period (20 for C/A, 5
       for the 25-chip pilot), PllStart a fitted ``T`` of at most 20 ms and
       Adaptive any fitted ``T``. A new state's set is judged once the
       interval in flight at the change has ended.
       C/N0 is checked from epoch 64 in the records and in ``LOCK_STATE`` at
       the end. NCO words of every record are compared with the reference
       model, and in Adaptive the carrier count and frequency with the signal,
       using the bounds of ``top_closed_loop`` scaled to the epoch
     - reference model, front-end signal, specification
   * - ``top_false_lock_step_early``, ``_300``, ``_1000``,
       ``_reset_modes``, ``_values``
     - One adaptive L1 channel at T = 1 on a clean 20-chip data code of
       150-sample epochs, stepped into a 180-degree false lock 20, 300 or
       1,000 epochs after it reaches Adaptive (see `False-lock step
       test`_). Adaptive with phase lock before the step, ``LOCK_EVENTS[2]``
       after it, the NCO's jump against the step ``S`` of the loop
       specification, Adaptive with phase lock, false lock clear and the
       NCO within 1/(4T) of the carrier within 5,000 epochs and again at
       epoch 5,000, and never Fallback with a C/N0 of 0 or Lost
     - front-end signal, specification
   * - ``top_loop_updates``
     - 64 channels on aligned epochs with a host gain set (1-state FLL,
       1-state DLL, loop on) and a 25 Hz carrier error: every dump with the
       updates applied at their ``apply_index``, every update 80 samples
       after a dump of its channel and generation, ``TRACK_STATUS``,
       ``LOCK_STATUS``, no late or stale update, and the time from the last
       sample of an epoch to its update
     - reference model, specification target
   * - ``top_saturation``
     - Full-scale constant input with a code of all zeros on the data and
       all ones on the pilot over an epoch of 180,000 samples: accumulators
       held at -2^23 and 2^23 - 1
     - reference model
   * - ``top_agc``
     - AGC statistics of both bands with different windows and thresholds,
       a CW tone on L1 and an offset on L5: ``AGC_SEQ``, ``AGC_ABOVE`` and
       the eight histogram bins after several windows
     - conditioning model
   * - ``top_strobe_timing``
     - Early and late strobes: ``SAMPLE_TIMING`` status bit, counter,
       ``IRQ_RAW``, ``irq_o`` with the source enabled and disabled, W1C and
       counter clear, no error on the first strobe
     - specification
   * - ``top_reset``
     - Reset in mid-traffic with a channel running, its dump records going
       to memory and register accesses in flight. No port accepts or offers
       a transfer during reset. A read and a write presented in the first
       cycle after reset complete. Registers, counters, channel state and
       sample index are back at their reset values, and a channel started
       afresh matches the model
     - specification, reference model
   * - ``top_reg_random``
     - A writer and a reader at once with random delays on all five AXI4-Lite
       channels: read-back of RW registers of the global, input conditioning,
       tracking and channel blocks, SLVERR on unmapped and unaligned
       addresses, on writes to read-only registers and on reserved or
       out-of-range channel configuration values
     - shadow register model
   * - ``top_start_unconfigured``
     - ``START`` while ``CFG``, ``CODE_LEN`` or both still hold their reset
       values answers SLVERR, issues no command and leaves the channel
       idle. The channel then starts normally once both are written, and a
       reset brings the refusal back
     - specification
   * - ``top_sec_correct_edge``
     - Host ``SEC_CORRECT`` commands on the data, the pilot or both, one per
       epoch, landing so that each of the last 80 samples of an epoch is
       the first to see one exactly once (8-chip memory codes, 128-sample
       epochs, secondary codes of 40 and 100 bits). Every dump, and the
       secondary bit of every dump against the code bit of the index it
       reports
     - reference model, secondary codes
   * - ``top_acq_if0``
     - A GPS C/A satellite (1023 chips, 45 dB-Hz) at an L1 IF of zero.
       Capture of the full 20 ms snapshot and a search of all of it (21
       bins would not fit the run time, so 9 bins of 500 Hz, ``C`` = 2,046,
       ``K`` = 20). Every snapshot word read back, every result register,
       ``STATUS``, ``SEARCH_CYCLES``, ``ACQ_DONE`` and ``irq_o``, and the
       peak within half a chip and one bin of the signal. It takes about
       four minutes, so it runs from ``dv/tests/long/top.list`` with ``make
       test-long``, outside CI
     - acquisition model on the conditioned samples, front-end signal
   * - ``top_acq_if1m``, ``top_acq_if2m``
     - As ``top_acq_if0`` at an L1 IF of 1 MHz and of 2.046 MHz (a null of
       the resampler), with an 8 ms capture and ``K`` = 4
     - acquisition model, front-end signal
   * - ``top_acq_memory``
     - An E1-like 1024-chip memory code with BOC(1,1) read from the code
       RAM, 4 ms capture, five bins, ``K`` = 4, at 55 dB-Hz, 3 dB above the
       level that the ratio test needs (see below). The engine's results
       equal the model's, the model detects, and its peak lies within half a
       chip and one bin of the signal
     - acquisition model, front-end signal
   * - ``top_acq_memory_weak``
     - The same search at 39 dB-Hz, where the mean peak lies below half of
       the smallest likely second peak. The engine's results equal the
       model's, and the ratio test fails in both
     - acquisition model, front-end signal
   * - ``top_acq_no_signal``
     - Noise alone: the results equal the model and the ratio test fails
     - acquisition model
   * - ``top_acq_track``
     - A 63-chip C/A style signal is acquired, the host starts a channel
       from ``PEAK_CELL`` and ``PEAK_FREQ`` alone, and the gain sets of
       ``top_closed_loop`` take it to phase lock. Every dump, and the phase
       error and prompt energy in I over 60 epochs after the PLL settles
     - acquisition and reference models, front-end signal
   * - ``top_notch_sweep``
     - ``top_closed_loop`` without the ramp, then, once the PLL holds, the
       first L1 notch filter on and a CW tone of 3 LSB swept from 100 kHz
       below to 100 kHz above the carrier. Filter lock through the sweep,
       the ``NOTCH`` event, phase error and prompt energy in I with the
       bounds of ``top_closed_loop``, and every measurement record's carrier
       count and frequency against the signal. Dump values are compared
       header only from the filter enable, because the model has no notch
     - reference model (headers, NCO state), front-end signal
   * - ``top_notch_sweep_off``
     - The same sweep with the filters off. The tone pulls the carrier off
       the signal, and the run checks that it moved the carrier count in the
       records by half a cycle or more, that the lock unit flags a cycle slip
       and a loss of phase lock in ``LOCK_EVENTS`` (cleared when the sweep
       starts, with phase lock claimed), and that the lock status word of the
       records shows phase lock before the sweep and its loss in at least one
       record of the sweep. Both sweep tests also check that the mode field
       of every record is Idle, because the channel runs on host gain sets,
       and ``top_notch_sweep`` that no slip, loss of lock or false lock is
       flagged
     - lock unit rules of the specification, front-end signal

Every top-level test also asserts that the block answers each AXI4-Lite
request within 64 cycles of taking its address (and, for a write, its
data), and prints the longest answer it saw.

``top_acq_memory``, ``top_acq_memory_weak`` and ``top_acq_no_signal`` also
run in Verilator (``top.vlist``).

The specification gives no sensitivity figure for the acquisition engine,
so the signal levels of the memory code searches follow from the ratio
test. With ``RATIO`` = 32 a search passes when the peak is more than twice
the second peak. Of the 2,043 noise cells of one bin the largest stays
below 22 times the noise power of one coherent sum in 999 of 1,000 searches
(``K`` = 4), so the peak needs a coherent SNR of about 20 (13 dB) to clear
44 with three standard deviations to spare. The BOC(1,1) peak lies 0.2 chip
from its nearest cell, which costs 8 dB, the bin lies 100 Hz off the
Doppler (0.1 dB), and the resampler and the 4-bit quantizer cost about
1 dB. Detection therefore needs about 52 dB-Hz. ``top_acq_memory`` adds
3 dB to that, and ``top_acq_memory_weak`` is placed where the mean peak of
about 8 noise powers cannot reach twice the second peak.

The ``top_acq`` tests take the conditioned L1 samples from the conditioning
model from ``CAP_INDEX`` on, run the capture arithmetic of the acquisition
section on them and compare the snapshot word by word before they compare
the search results.

Acquisition engine tests
------------------------

The acquisition engine has its own testbench (``dv/acq/tb_acq.sv``, list
``dv/tests/acq.list``). It drives the conditioned sample input, the
register bus and the code RAM port, which grants after a random wait of up
to nine cycles and answers three cycles after the grant. Most tests load
the snapshot through ``SNAP_DATA`` with samples made up at two samples per
chip, so that a search of any size starts at once.

The reference model (``dv/acq/lgn_dv_acq_pkg.sv``) implements the capture,
the replica, the peak and second-peak rules and the ratio test as the
specification states them. The noncoherent sums of every cell of every bin
are computed cell by cell in C (``dv/acq/lgn_acq_grid.c``, called through
DPI), because the full GPS C/A grid is 880 million multiplications. All
results are exact.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it checks
     - Against
   * - ``acq_lanes``
     - All 512 ``LANE_DATA`` values after searches of 510 and 512 cells
       (lanes past ``N`` read cell ``c mod N``), the read after lane 511,
       ``SQ_SHIFT``
     - acquisition model
   * - ``acq_bins``
     - Eleven bins with a signal on the edge between two of them, a second
       signal in another bin, a negative step, a frequency word that wraps,
       21 bins, and a 300-chip code whose 600 cells take two blocks in
       every bin
     - acquisition model
   * - ``acq_wrap``
     - The second-peak rule at the code wrap: a copy two cells from the
       peak across the wrap (excluded) stands above a copy three cells away
       (the second peak), for peaks at cells 0, 1, N-2 and N-1
     - acquisition model
   * - ``acq_ratio``
     - ``RATIO`` one below and at the smallest failing threshold
       ``ceil(16 PEAK / SECOND)``, and a snapshot of zeros (cell 0, cell 3,
       no pass)
     - acquisition model, specification example
   * - ``acq_memory``
     - Memory codes with and without BOC(1,1), a 240-chip code (``L mod 32``
       of 16) and one in the last words of the code RAM
     - acquisition model
   * - ``acq_capture``
     - Capture and search in one command at an IF of 0 and 2.046 MHz, and a
       capture alone followed by a search at 1 MHz:
       ``CAP_INDEX``, every snapshot word, the results, and the peak within
       half a chip of the signal
     - acquisition model on the driven samples
   * - ``acq_abort``
     - ``ABORT`` in a search (results, ``SNAP_VALID`` and configuration
       kept, no ``done``), in a capture (snapshot invalid, ``SEARCH``
       refused) and while idle, SLVERR for writes, ``SNAP_DATA`` and
       ``LANE_DATA`` during a search, a search in the first cycle after an
       abort's answer, and a reset in a search (every register at its reset
       value)
     - acquisition model, specification
   * - ``acq_errors``
     - Every out-of-range write and refused command of the register table,
       the accepted edges (``C K = 4 CAP_LEN``, ``L mod 32`` of 16), and a
       capture alone that sets ``SNAP_VALID`` for a search alone
     - specification, acquisition model
   * - ``acq_back_to_back``
     - Four searches back to back with LFSR and memory codes and changing
       bins, ``C``, ``K`` and ``SQ_SHIFT``
     - acquisition model
   * - ``acq_full_ca``
     - The full GPS C/A search of 2,046 cells, 21 bins and ten 1 ms sums,
       with its ``SEARCH_CYCLES``
     - acquisition model, specification budget
   * - ``acq_saturation``
     - A strong C/A signal over the full snapshot in twenty 1 ms sums, five
       bins: the peak cell's sum passes 2^32 - 1 and reads 2^32 - 1, with
       its cell, bin and ``PASS``, while every other cell stays below
     - acquisition model

``dv/tests/acq.vlist`` runs eight of these tests in Verilator as well,
named with a ``_vl`` suffix.

Every search also checks ``SEARCH_CYCLES`` against ``B Q K C`` plus at
most 1,200 cycles, one ``done`` pulse per finished command, and that each
register access is answered within 64 cycles.

Compact build tests
-------------------

``dv/compact/tb_compact_build.sv`` drives ``lgn_gnss_compact_top`` through
an APB4 master with random gaps between accesses (lists
``dv/tests/compact_top.list`` and, for the first three tests,
``compact_top.vlist``). It checks on every access that ``pready``
rises within 66 cycles of the setup cycle and that ``prdata`` is zero on
writes and on errors. Records read from ``FIFO_DATA`` are compared with
the channel reference model (every field of a dump record, and all of a
measurement record but its lock status word).

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it checks
     - Against
   * - ``compact_apb``
     - ``ID``, ``VERSION``, ``BUILD``, the answer in exactly two cycles for
       the global block and three for input conditioning, read-back,
       ``pslverr`` for partial strobes, read-only and unmapped addresses, L5
       conditioning, notch offsets, DMA registers, the aiding region,
       channels 24 to 63, and ``FIFO_DATA`` while empty, and 300 random
       reads
     - specification
   * - ``compact_records``
     - One channel with dump and measurement records. A reader that keeps
       up, ``FIFO_STATUS.WORD`` inside a record, then a reader that stops
       until the FIFO holds 64 records and overruns: ``OVERRUN``,
       ``FIFO_DROP_COUNT``, the ``RECORD_FIFO`` interrupt, the 64 stored
       records in order, and a gap after them of exactly the dropped count
     - reference model, specification
   * - ``compact_reset``
     - Reset in mid-traffic with records and APB accesses in flight, a read
       whose setup cycle falls in reset (answered after it), an access in
       the next cycle, the reset values of the FIFO registers, and records
       again after a new set-up
     - specification, reference model
   * - ``compact_closed_loop``
     - The closed-loop scenario of ``top_closed_loop`` without the ramp on
       channel 9 of the compact build, followed only through the FIFO: the
       prompt energy in I of every dump record and the carrier count and
       frequency of every measurement record after the PLL settles, no late
       update and no FIFO drop
     - front-end signal, bounds of ``top_closed_loop``

Measurement unit tests
----------------------

The measurement unit has its own testbench (``dv/meas/tb_meas.sv``, lists
``dv/tests/meas.list`` and ``meas.vlist``), built with a period floor of
256 samples, so that counters and rings can be driven far in a short run. A
model of the banks gives new random shadows after every measurement sample
and a model of the host reads the ring and compares every record.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it checks
     - Against
   * - ``meas_drop_saturate``
     - Dump records sent at the peak rate to a full dump record buffer
       (AXI bus stalled), and then with gaps to a full 4 KB ring, so that
       65,835 are dropped at each. ``DUMP_DROP_COUNT`` and
       ``RING_DROP_COUNT`` read 65,000, then 0xFFFF, and still 0xFFFF 300
       drops later, while every drop raises its event. A write clears each
       counter, which then counts from zero, and the records that were kept
       are delivered intact
     - specification, record model
   * - ``meas_read_ptr_wrapped``
     - A 4 KB ring whose unread records run from 0xC00 round to 0x200.
       ``READ_PTR`` writes past ``WRITE_PTR``, behind ``READ_PTR``,
       unaligned, equal to ``RING_SIZE`` or above it answer SLVERR and leave
       both pointers as they were. The ring then still fills up against
       0xC00 (two drops after 19 more records). Writes forward across the
       wrap to 0x000 and on to ``WRITE_PTR`` are taken
     - specification, record model

The other rows of the list cover measurement records, ring wrap and full
ring, dump bursts, write errors, DMA disable and enable, reset in a burst,
the interrupt events, the timebase and the registers.

Closed-loop test
----------------

``top_closed_loop`` lets tracking steer one channel with fixed gain sets,
the way the host runs the block until the mode and lock units exist. We
scale the scenario to the epoch, because a 1023-chip code has an epoch of
48,000 samples and the simulator manages about 7,000 samples a second on the
whole block, so the few hundred epochs that a loop needs would take over
half an hour. The test therefore uses a 63-chip C/A style code (satellite
5, truncated) with an epoch of 2,956 samples (61.6 us), and sets every
loop bandwidth so that ``B T`` is close to that of the usual loops at 1 ms.
The run is 290 epochs (17.9 ms of signal, about 6.9 million cycles) and
takes about 2.2 minutes of CPU time in the four-state simulator.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Value
   * - Signal
     - C/N0 58 dB-Hz (the epoch SNR of 46 dB-Hz at 1 ms), 20-epoch data
       bits, Doppler 1,200 Hz with a ramp of 5,000 Hz/s
   * - Channel start
     - Code phase exact, carrier 80 Hz below the signal, no rate
   * - Pull-in gain set
     - FLL only, 1-state FLL at 250 Hz (time constant 1 ms, 16 epochs),
       1-state DLL at 20 Hz, ``T`` of one epoch
   * - Tracking gain set
     - Loaded after 49 epochs (three FLL time constants) with
       ``TRACK_CFG`` mode 1: 3-state PLL at ``BN`` = 1,000 Hz
       (``BN T`` = 0.062), 1-state FLL assist at 20 Hz, the same DLL
   * - Measurements
     - ``TB_PERIOD`` at its floor of 48,000 samples from 1,000 samples
       after the start, into a 4 KB ring

The gains follow the formulas of the loop page, with the FLL half spacing
of half an epoch. The host makes the handover that the mode machine will
make later. After the run the test reads ``GAIN_TAKE_COUNT`` (2),
``GAIN_DROP_COUNT`` (0), ``GAIN_EVENTS``, ``TRACK_STATUS`` and
``LOCK_STATUS`` (0x0121) to confirm that the mode 1 set was taken.

The loop checks are made on the window that starts 120 epochs after the
handover, when the third-order loop has settled. The carrier phase error is
the signal's true phase minus the model's NCO phase, sampled every 250
samples and taken modulo half a cycle, because the phase discriminator is
two-quadrant. The frequency error is the ``carr_freq`` of each update
minus the signal's frequency at the update's ``apply_index``. Each bound lies
1.8 to 4.5 times above the worst of eight seeds of
``dv/top/loop_budget.py``, an epoch-level floating-point model of the same
loop equations with Gaussian noise (``python3 dv/top/loop_budget.py 8``):

.. list-table::
   :header-rows: 1
   :widths: 36 12 18 17 17

   * - Check
     - Bound
     - Model, 8 seeds
     - Four-state simulator
     - Verilator
   * - Mean frequency error, last 16 updates of the FLL stage
     - 750 Hz
     - -79 to 335 Hz
     - -41.3 Hz
     - -99.5 Hz
   * - Mean frequency error, PLL window
     - 15 Hz
     - -3.3 to 0.4 Hz
     - -5.8 Hz
     - -4.2 Hz
   * - RMS frequency error, PLL window
     - 120 Hz
     - 56 to 65 Hz
     - 54.8 Hz
     - 58.0 Hz
   * - RMS phase error, PLL window
     - 15 deg
     - 3.7 to 6.3 deg
     - 3.6 deg
     - 4.7 deg
   * - Largest phase error, PLL window
     - 45 deg
     - 8.8 to 13.7 deg
     - 10.8 deg
     - 11.8 deg
   * - Prompt sum of ``|Q|`` over sum of ``|I|``, noise included
     - 0.25
     - 0.097 to 0.123
     - 0.094
     - 0.111

Both runs use seed 1, but the two simulators are not required to draw the
same random sequence from it, and the figures differ. The Verilator run
takes about 4.7 minutes once the model is built, so ``make test`` runs the
test in the four-state simulator only. The Verilator column was measured
with the same row in ``dv/tests/top.vlist`` before it was taken out of the
list.

The pull-in bound is wide because an FLL with half-epoch spacing sees a
frequency noise of several hundred hertz at this C/N0, which the short
epoch makes far larger in hertz than at 1 ms. The 15 degree phase bound is
the usual one-sigma rule of thumb for a PLL. The noise part of the
quadrature ratio alone is about 0.09 here.

Every measurement record is compared exactly with the model state on its
sample, with the lock status word 0x0101 before the handover and 0x0121
after it (either one within two epochs of it). In the PLL window the
record's carrier count plus phase must also stay within 0.125 cycle of the
signal's accumulated phase, relative to the first record in the window,
which rules out a cycle slip, and its frequency within 300 Hz of the
signal's. ``UPDATE_LATE_COUNT`` and the ``UPDATE_LATE`` status bit must stay
zero, and every update must reach the update stream less than 640 cycles
(80 samples) after the last sample of its epoch.

Adaptive-mode test
------------------

``top_adaptive_modes`` leaves both loops to the gain unit and the mode
machine. Unlike ``top_closed_loop`` it cannot scale the scenario to a short
epoch, because the gain unit designs its loops for an epoch of whole
milliseconds (``GAIN_CHAN_CFG``) at 48 MHz. On a 63-chip epoch its gains
would close each loop 16 times too slowly, and the rate state 260 times. The codes therefore
have their full 1,023 chips, each epoch is 48,000 samples, and the run has to
be short in epochs: the lock unit's timers are cut instead. The E1 style
channel uses 1,023-chip memory codes with 1 ms epochs (``LOCK_CFG`` code 0)
for the same reason, so the 4 ms epoch of a real E1 channel is not covered.

The two signals share the L1 band. Their codes cross-correlate at about
1/1,023 in power, which at 45 dB-Hz adds up to 0.25 dB of noise to each
channel, and the model's C/N0 leaves that out. The E1 data code is the pilot
code multiplied chip by chip with +1, -1, +1, and so on, so that data and
pilot cancel in each half epoch and the data symbols do not show up as noise
in the pilot's C/N0.

The model's C/N0 is that of the tracked component in the front-end model,
with the quantizer's 1/12 LSB^2 added to the noise of each rail. It is 44.91
dB-Hz for both channels. The specification's target is 1 dB after 1 s, with
the meter summing 1,024 epochs. The checks of this run see 64 to 190
epochs, where the noise sum alone spreads by 4.34/sqrt(n) dB (one sigma),
so the check uses the larger of 1 dB and three times that spread at the
record's epoch: 1.63 dB at epoch 64, 1.33 dB at epoch 96 and 1 dB from
epoch 170, plus one quarter-dB step for the lock status word. With ``A`` =
7 the sums hold at most 128 epochs, so from epoch 128 the bound is tighter
than three spreads of the sums. The 1 dB target itself is therefore not
measured here.

The test passes on this release's RTL. The GPS C/A channel enters
PllStart at epoch 92 and Adaptive at epoch 125, at ``T`` = 1, since its bit
sync is not declared within the run. The E1 style channel declares its
secondary sync in PullIn and runs the pull-in FLL at ``T`` = 5 from then
on, enters PllStart at epoch 95 at ``T`` = 5 and Adaptive at epoch 140. In
Adaptive the carrier counts hold within 0.060 and 0.017 cycle of their
first value. Both read C/N0 within 0.3 dB of the model (45.06 and
44.63 dB-Hz against 44.91 dB-Hz in ``LOCK_STATE``). The run of 10,713
checks took 29 minutes in the four-state simulator on a loaded machine,
started by hand with the row's options (see :doc:`known_issues`).

False-lock step test
--------------------

``top_false_lock_step`` runs the filed false-lock case through the whole
block. One adaptive L1 channel tracks a clean data code of 20 chips without
bit transitions, with the chip rate set so that each epoch lasts exactly 150
samples. ``LOCK_CFG`` and ``GAIN_CHAN_CFG`` stay at reset, so the lock and
gain units count every epoch as 1 ms, and a run of 5,000 of their
milliseconds costs 750,000 samples. ``GAIN_CTRL`` is 0x8200_2001,
``CN0_CFG`` is 0x0000_000A and ``TRACK_CFG`` is 0x0014_1000. The signal
reads about 60.4 dB-Hz in the meter, against 61.0 dB-Hz from the
testbench's model of the quantizer's noise, which leaves out clipping. The channel starts on the carrier. To reach Adaptive
early, ``SETTLE_SCALE``, ``PULLIN_TIME``, ``START_HOLD`` and ``PLD_CFG`` are
0, 10, 5 and 0x0206 until the channel is in Adaptive and are then written
back to their reset values. The ``_reset_modes`` row leaves them at reset
throughout.

The step is made by the front-end model on the first sample after an epoch
boundary of the signal. The carrier rises (falls in the ``_300`` row) by
exactly 1/(2T), and its phase goes back by a quarter cycle less the part of
the step already accumulated, so that the mean phase of each epoch is
unchanged and the two-quadrant PLL sees no phase step. The testbench reads
``LOCK_STATE``, ``LOCK_EVENTS``, ``TRACK_STATUS``, ``GAIN_CHAN_STATUS`` and
the channel's ``CARR_FREQ_NOW`` once per epoch and compares the NCO
frequency with the signal's. When the NCO comes back within 1/(4T), its
jump must match the step of the loop specification, half a cycle over an
interval within one sample of the epoch's length, to 0.0005/T. The rows stop the
channel at the end and do not compare dumps with the reference model,
because at these epochs the dumps part from it (see :doc:`known_issues`).
The ``_values`` row keeps the model and stops 300 epochs after the step.
The Verilator rows watch 300 epochs after the step and do not judge the
state at epoch 5,000.

Note that these epochs leave the gain unit's loops 320 times too narrow,
because their gains are designed for epochs of 48,000 samples. The loops
hold a constant phase, but they do not pull in a residual frequency error
within a run, and the phase then walks until the claim is lost. The
results of ``make test-sim`` with the rows named in ``TESTS`` are these.

.. list-table::
   :header-rows: 1

   * - Row
     - Adaptive after start (epochs)
     - False lock, NCO back, first corrected (epochs after the step)
     - Claim lost after the correction
     - State at epoch 5,000
     - Result
   * - ``_early``
     - 244
     - 9, 23, 23
     - 9 times in all
     - Adaptive, phase lock
     - passes
   * - ``_300`` (step down)
     - 244, left at 294
     - 388, 401, never
     - \-
     - Reentry, 0.0032/T
     - fails
   * - ``_1000``
     - 244, left at 294, back before 1,000
     - 8, 22, 22
     - 6 epochs later, 10 times in all
     - Reentry, no phase lock, 0.0009/T
     - fails
   * - ``_reset_modes``
     - 478
     - 9, 23, 23
     - 10 times in all
     - Fallback, 0.0007/T
     - fails

The step itself does what the specification says in every row. False lock
is flagged 8 or 9 epochs after the step of the signal (in the ``_300`` row
only once the channel runs its PLL again, because the detector skips FLL
intervals), and about 14 epochs later the NCO jumps by 0.499995/T to
0.499999/T toward the signal, half a cycle per epoch within the
specification's 2^-17. The C/N0 never reads 0, no fallback set is empty and
the channel is never Lost. The misses come from the loops on these epochs.
With or without a step the NCO sits 0.0004/T to 0.0010/T off the carrier,
which the loops designed for 1 ms at 48 MHz do not pull in, so the claim is
lost every few hundred epochs and the channel cycles through Fallback,
Reentry and Adaptive. At epoch 5,000 it may sit in any of them. The
``_300`` row leaves Adaptive before the step, at 0.0004/T. The ``_values`` row
shows the dumps parting from the reference model from epoch 12. Runs took
131 to 184 s each in the four-state simulator. In Verilator (``make
test-verilator``), on other noise, ``_early`` and ``_reset_modes`` are
corrected 22 and 23 epochs after the step with jumps of 0.500002/T and
0.499999/T (the jump also holds that update's loop terms), lose the claim
once in the 300 epochs watched and pass, in 126 and 167 s.

Notch filter unit tests
-----------------------

The notch filter pair of one band has its own testbench
(``dv/notch/tb_notch.sv``, lists ``dv/tests/notch.list`` and
``notch.vlist``). It drives ``lgn_notch_pair`` with blanked samples every
eighth cycle, made of Gaussian noise (sigma 32 in units of ``d``, that is two
raw LSB), tones and rounding, and runs the same samples through a model of
the specification's arithmetic in real numbers (``dv/notch/notch_model.svh``).
The model has no rounding or truncation, so the output is compared with a
tolerance: the rms difference must stay below 8 LSB, and a sample that the
model passes unchanged must come out unchanged in at least 99.5% of cases
(the two can lock a few samples apart). The frequency report must be within
100 LSB (4.6 kHz) of the model's zero and the model's zero within 256 LSB of
the tone, and the output power over the last 2,000 samples of a locked
phase must be below twice the noise power. The tests run with the reset
``K = M = 8`` unless the table says otherwise. With that narrower, slower
notch the jump and close-sample cases drift further from the model (more
lock chatter near the threshold, and a larger output difference after each
skipped sample), so those two run with ``K = M = 6``. Every test reads all registers
in the first cycle after reset, and every restart of the filters checks the
zero state of a disabled filter and of one that has taken one sample.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - What it checks
     - Against
   * - ``notch_offsets``
     - Tones of amplitude 100, 60, 40 and 128 at 0.01, -0.07, 0.23 and
       -0.31 cycles/sample, one at a time, alternately with ``K = M = 6``
       and the reset ``K = M = 8``: the first filter locks, the second does
       not, the tone is removed
     - model, tone frequency
   * - ``notch_two_tones``
     - Tones of amplitude 100 and 50 at once: the first filter takes the
       stronger, the second the other, both are removed
     - model, tone frequencies
   * - ``notch_below``
     - A tone of amplitude 16 (power 256, a quarter of the threshold): no
       lock, no event, every output equal to its input
     - model, specification
   * - ``notch_jump``
     - A locked tone that jumps from 0.05 to -0.12 cycles/sample
       (``K = M = 6``): the filter follows, with the same number of lock and
       loss events as the model
     - model, tone frequency
   * - ``notch_close``
     - Samples 3 to 7 cycles after the one before, 200 times while locked
       (``K = M = 6``): each passes unchanged and leaves the state alone
     - model, specification
   * - ``notch_reset``
     - Reset in the middle of a sample's steps while locked: reset values of
       every register, a disabled pass, then lock again
     - model, specification
   * - ``notch_registers``
     - Read-only and unassigned offsets refused, threshold width, ``EVENT``
       set by a lock and cleared only by writing one, ``NOTCH_ZERO`` while
       locked
     - specification

Input conditioning unit tests
-----------------------------

``dv/infra/tb_input_cond.sv`` (lists ``dv/tests/infra.list`` and
``infra.vlist``) drives one ``lgn_input_cond`` with its notch filters built
and disabled, and compares every output sample and every register read with
a sample-by-sample model of the input conditioning rules. The bench has one
block, so the L5 chain is exercised only by the top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it drives
     - What it checks
   * - ``input_cond``
     - Reset values, register map, DC steps at two corners, blanking by
       magnitude and by window power, gain sweep with saturation, AGC
       windows, irregular strobes with pairs in consecutive cycles, reset
       in mid-traffic and at a strobe
     - Every output and read against the model
   * - ``input_cond_dc_close``
     - ``CTRL`` = 1, ``DC_SHIFT`` = 0, four spaced strobes at ``I = Q =
       -8``, then two at +7 in consecutive cycles, then samples alternating
       between -8 and +7 at ``GAIN`` = 1, and the mirrored pair
     - ``DC_EST_I`` and ``DC_EST_Q`` equal ``E0 + ((x << 16) - E0) >>> k``
       of the pair and stay within -8 x 2^16 to 7 x 2^16, and the later
       outputs match the model, whose ``d`` stays within -240 to 240
   * - ``input_cond_dc_random``
     - 80 bursts of 40 strobes, each 1 to 12 cycles after the last (no
       three in consecutive cycles), at a random ``DC_SHIFT``, DC level and
       now and then ``GAIN``
     - Every output, and both estimates after each burst, against the
       model and the range

Compact build smoke tests
-------------------------

``dv/top/tb_compact.sv`` (lists ``dv/tests/compact.list`` and
``compact.vlist``) drives ``lgn_gnss_compact_top`` through its APB port with
noise-only samples. ``compact_regs`` reads the identification and build
words, checks ``pslverr`` on every refused region (L5, notch filters, DMA
registers, aiding, channel 24, unmapped addresses), on writes to read-only
registers and on partial strobes, takes an access whose setup cycle falls in
reset in the first cycle after reset, and resets the block during an access.
``compact_fifo`` runs one open-loop channel on a 64-chip code with dump
records and a measurement every 48,000 samples, reads records through
``FIFO_DATA`` more slowly than they come, then stops reading until the FIFO
overruns, and finally reads back every record held. Each record is checked
for its kind, channel, word position and sample index (measurement indices
from the timebase settings, dump indices one code period apart), and the
overrun flag, drop count and ``RECORD_FIFO`` interrupt are checked. The
top-level tests of the compact build written from the specification
(closed loops, reset in mid-traffic with records in flight) are separate.

``record_fifo`` (``dv/meas/tb_record_fifo.sv``, in the same lists) drives
``lgn_record_fifo`` alone. A model of the record builder offers random
records, a quarter of them measurement records, and streams each taken
record with random gaps between beats. The reader reads at a random pace,
slower than the records come until 20 of them have been dropped, then
drains the FIFO while records still trickle in. Every record read must
equal the oldest record taken, word by word, and ``COUNT``, ``OVERRUN``,
``FIFO_DROP_COUNT`` and the overrun and measurement-record events must
match the records taken and dropped. The test also clears ``EN`` while a
record is coming in (the record completes and stays readable), resets the
FIFO with a record streaming in and another half read, and checks the
empty, refused and reset cases of the registers.

Aiding and handover tests
-------------------------

These tests drive the aiding stream from the AXI4-Stream master and check
every epoch dump against the channel model, which now carries the bank's
aiding state. The model learns on which sample an aiding or capture command
lands from the command stream and the sample bus, as for host corrections:
with the command on the core's command stream in cycle ``t``, the pass of
the first sample ``n`` whose slot the bus shows from ``t + 1`` on takes it,
an aiding command folds into the state of ``n + 1``, and a capture answers
at the first prompt epoch that ends on ``n`` or later. The command itself
(scaled terms, generation, the handover's start) is compared with the model
and never taken from the block. Each test also reads the three aiding
counters and expects the numbers of records it sent to running channels,
to idle or armed ones and malformed ones. Each test takes 10 s to about 3
minutes of wall time in the four-state simulator with two tests running side
by side.

The closed-loop tests use the 63-chip C/A style code of ``top_closed_loop``
(epoch 2,956 samples), the same PLL gain set (3-state PLL at ``BN`` = 1,000
Hz with a 20 Hz FLL assist and a 20 Hz DLL) at 58 dB-Hz, and a signal on a
trajectory. The L1 channel starts on the signal's exact carrier, rate, phase
and code, so it is in lock from the first epoch. The phase error is the
signal's phase minus the model's NCO phase every 250 samples, modulo half a
cycle. A cycle slip shows as a move of the unwrapped difference of more
than a quarter cycle from its first value. The bounds are those of
``top_closed_loop``: 15 degrees rms and 45 degrees largest, well inside the
90 degree pull-out of the two-quadrant discriminator, and 15 Hz of mean
frequency error.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - Test
     - What it drives and checks
     - Measured (``make test-sim``)
   * - ``top_aid_idle``
     - Records for an idle channel, an armed one (start far ahead) and a
       stopped one are dropped, counted in ``AID_IDLE_COUNT`` and raise
       ``AID_DROP`` and ``irq_o``. Records for running L1 and L5 channels
       in open loop are sent as ``CmdAid`` with the terms scaled to the
       band, turn on ``STATUS`` bit 10, and fold on, move and fold off the
       aiding in every dump, whose aiding fields and taps must match
       exactly. A record written together with a ``STOP`` of its channel
       may go out with the old generation before the stop or be dropped,
       and the counters must agree with what came
     - the record against the ``STOP`` was dropped
   * - ``top_aid_malformed``
     - 24 records with random gaps, of which two-beat, three-beat, bit 7
       and bits [127:96] records are dropped and counted once each, and a
       record whose first beat lacks ``tlast``. The good ones reach the
       channel in order
     - \-
   * - ``top_aid_backpressure``
     - 160 back-to-back records to an L1 and an L5 channel while the host
       polls ``AID_STATUS``. ``tready`` must be low only with at least
       eight records held (stream in minus commands out) and high with at
       most ten, ``AID_STATUS`` full exactly at level 8, and every record
       must come out once, in order per channel
     - ``tready`` low 1,256 cycles, full in 50 level reads
   * - ``top_aid_reset``
     - Reset in mid-stream with records waiting: ``tready`` low in every
       reset cycle, a record offered in the first cycle after reset is
       taken on the fourth edge after the release, and the counters count
       only the records taken after reset
     - taken on edge 4
   * - ``top_aid_boost``
     - Aided tracking through 98 m/s^2 (515 Hz/s) and 98 m/s^3, the jerk
       reversing after 5 ms, with the inertial source (0.5 ms records,
       0.1 ms latency, 0.5 Hz and 2 Hz/s noise) on from 2.5 ms. Phase error,
       no slip, aiding on in ``STATUS``, phase lock in ``LOCK_STATUS``
     - 2.9 deg rms, 7.1 deg largest, 0.03 cycle carrier move, -0.5 Hz
   * - ``top_aid_toggle``
     - Review row S4: aiding turned on and off on a 515 Hz/s ramp. The
       off record is sent as an epoch's dump leaves the bank, so the fold
       lands before that epoch's update, which must be dropped as stale
       (``STALE_UPDATE_COUNT`` against the model). A ``STATUS`` snapshot
       after each fold must match the model's ``CARR_FREQ_NOW`` and phase.
       Phase error and slips before, during and after aiding
     - before 1.8 deg rms, aided 2.4 deg, after 5.5 deg (13.2 deg
       largest), no slip, one stale update
   * - ``top_handover``
     - An L1 channel with data secondary sync (host correction of 0) hands
       over to an L5 channel (data and pilot LFSR codes with their
       secondary codes). The start on the command stream must equal the
       model's (start index, carrier frequency and rate, code word, start
       states, secondary indices), the target must claim phase lock, its
       prompt must be within 0.35 chip of the L5 code at its start and 0.2
       chip at the end, and its secondary index must be that of the signal's
       epoch. Phase error and slips of both channels, with a 25 Hz bound on the
       target's mean frequency error over its 60-epoch window
     - start 0.15 chip off the code, 0.10 chip at the end; target 3.3 deg
       rms, 11.1 deg largest, 9.3 Hz mean; source 3.2 deg rms
   * - ``top_handover_refused``
     - Refusals at once (idle source, L5 source, L1 target), SLVERR for an
       unconfigured target and for the handover bit with a start, a second
       handover while one is in flight (SLVERR, the first completes without
       an epoch phase and clears the refused flag), a handover whose epoch
       phase comes from the bit sync that ``TRACK_CFG`` gives the loop
       (period 20, phase 7, skip 2), an E1 style source (four L5 epochs) on
       no signal, which claims no phase lock and is refused at the capture,
       a host start of the target while its handover waits for the capture
       (the start goes ahead, the handover neither starts nor refuses the
       target), and a source stopped before the epoch the capture waits
       for. The handovers that must go ahead come from the closed-loop L1
       channel of ``top_handover`` once ``LOCK_STATUS`` shows its phase
       lock. A refusal must leave the target idle in its generation, set
       ``STATUS`` bit 9 and the ``HANDOVER_REFUSED`` status bit, and send no
       start
     - \-

The handover offset puts the target's prompt on the L5 code at its start.
The L5 epoch starts one inter-band delay (1.5 us, 72 samples) after the
source's prompt epoch starts at the captured sample, and the target's VE
at chip 0 is one chip ahead of its prompt. The test adds one whole epoch,
so that the offset stays above the 128-sample minimum of a target with
secondary codes, which puts the start
sample in the L5 prompt epoch that starts nearest to the capture. The
secondary skip is therefore 0.

The capture resolves the source's epoch start to one sample, 0.21 L5
chip, and the offset is rounded to a whole sample, so the target can start
up to 0.32 chip off the L5 code. The 20 Hz DLL then takes about 12 ms per
time constant, longer than the run, so the end bound is 0.2 chip.

Channel control asks for a second capture when the first has an epoch
count of 0 or 1, and the model does the same. ``top_handover_refused``
starts its handover in epoch 1 and so checks that second capture.

Not covered at the top level
----------------------------

These parts of the specification have no top-level test yet: dump FIFO
overflow after a restart close to an epoch end, counter saturation, events
that meet a clearing write, and start and stop commands that meet an epoch
end. Of aiding and the handover these are not covered: the jerk sent to
tracking with each record, a record that meets a host ``START`` of its
channel (and the sent outcome of one that meets a ``STOP``), the cancel of a handover by a host stop of its target, a handover
whose epoch phase comes from the lock unit's bit sync or from a pilot's
secondary sync, a tracking source of four L5 epochs (E1), and the aiding
counters' saturation. No top-level test turns the oscillator model on yet.

Tracking arithmetic is checked by the tracking unit testbench, not here. The
top-level tests take the NCO updates that tracking sends as given and check
how the banks apply them, except ``top_closed_loop`` and the closed-loop
aiding and handover tests, which also check the loop's phase and frequency
against the signal.

Measured targets
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 15 20 25

   * - Target
     - Limit
     - Measured
     - Where
   * - 64 channels dumping on the same sample: time from the last sample
       of the epoch to the NCO update on the update stream
     - 768 cycles (2 us)
     - 358 cycles (0.93 us)
     - ``top_loop_updates`` in ``make test-sim``
   * - One channel closing its loops: time from the last sample of the
       epoch to the NCO update on the update stream
     - 768 cycles (2 us)
     - 110 cycles (0.29 us)
     - ``top_closed_loop`` in ``make test-sim``

Formal proofs
-------------

``make formal`` runs the SymbiYosys jobs in ``dv/formal``, two tasks at a
time (``JOBS`` sets the number), and fails unless every task ends in a pass,
so an error, a counterexample, an undecided induction or a time-out (1,800 s
per task) fails it. The slowest jobs start first. Every proof is unbounded: PDR, or k-induction of the
depth given in the job's ``.sby`` file. Each job proves an instance of one
unit, small where the unit's size is a parameter, through a wrapper module
(``lgn_<unit>_formal``) that drives the unit from free inputs, holds reset
low in the first cycle and constrains the inputs with assumptions. The RTL is read with ``SYNTHESIS`` defined, so the
units' own concurrent assertions are left out of the proofs.

The first three jobs state their properties in the wrapper and again as
concurrent assertions in ``lgn_<unit>_sva.sv``. The newer jobs keep them once,
in a checker ``lgn_<unit>_props.sv`` that the wrapper instantiates and that
the testbench binds into the unit. The macro ``LGN_PROP`` of
``dv/formal/lgn_prop.svh`` makes each property an immediate assertion when
``FORMAL`` is defined, as the proof needs, and a concurrent assertion with
``disable iff`` on reset otherwise. ``LGN_ASSUME`` marks what a proof takes
from the rest of the chip, and simulation checks it like a property.

The wrappers check data movement with one tracked entry. At a free cycle
the wrapper marks one accepted entry, keeps its value and counts the entries
ahead of it, and asserts that the entry is at the head when that count is
zero. Since the choice of cycle and value is free, this covers every entry,
and together with a level kept from the ports alone it shows that the order
is kept and that nothing is lost or duplicated. The record FIFO and the ring
writer are checked by the slots their records go to instead, which the
checkers count from the ports.

.. list-table::
   :header-rows: 1
   :widths: 18 22 40 20

   * - Job and task
     - Instance
     - Properties
     - Proof and time
   * - ``lgn_fifo``
     - ``Width`` 4, ``Depth`` 4
     - Count, empty and full flags against the level, overflow exactly on a
       refused push (a push into a full FIFO is taken only with a pop in
       the same cycle), order of the tracked entry
     - PDR, 12 s
   * - ``lgn_aid_rx``
     - ``Depth`` 2
     - tready low in reset and while the FIFO is full, ``aid_valid_o``
       against the level, every well-formed record delivered once and in
       order with its fields from the record layout, every malformed record
       (several beats, bit 7 or bits 127:96 set) left out of the FIFO and
       counted once in ``AID_MALFORMED_COUNT``, including a clear and
       saturation
     - PDR, 435 s
   * - ``lgn_dump_arb`` ``control``
     - 16 channels (2 banks), ``FifoDepth`` 2 (the FIFO RAMs are flops)
     - Loads only from a bank with dumps, ``rec_valid_o``, and progress: a
       bank with dumps is loaded within ``NumBanks * 5`` cycles in which
       tracking does not hold a dump back
     - PDR, 7 s
   * - ``lgn_dump_arb`` ``order``
     - as above
     - Every dump taken into a bank FIFO reaches ``dump_o`` once and in
       its bank's order, with the FIFO head (stage register, its copy or
       read data) equal to the entry at the read pointer, where a slot
       whose RAM write is under way holds the stage register
     - k-induction, depth 3, 346 s
   * - ``lgn_dump_arb`` ``overflow``
     - as above
     - One ``overflow_o`` pulse per refused dump, the backlog saturating at
       65,535
     - k-induction, depth 3, 206 s
   * - ``lgn_record_fifo``
     - ``Records`` 2 (eight RAM lines)
     - A record is taken only into a free slot and dropped only when both
       slots are held, so an overrun is reached, and only after every line
       of the record before it was written. Each line goes to the next line
       of the newest record's slot, which holds no unread line. The host's
       reads fetch the head slot line by line, and only lines written. No
       ``FIFO_DATA`` word is answered without a record held.
     - PDR, 664 s
   * - ``lgn_dma_ring``
     - Ring of 2 to 4 records, 32-bit pointers
     - A record is taken only into a slot that holds no unread record and
       leaves the write pointer short of the read pointer, and dropped only
       when no such slot is left. One burst per record taken, to its own
       slot and in the order taken, never into an unread slot. The write
       pointer moves only on an OKAY response, by one slot and past the
       record answered, or on a pointer clear.
     - k-induction, depth 4, 28 s
   * - ``lgn_code_ram``
     - 8 banks, as built
     - One grant per cycle, to a port that asks. Read data exactly three
       cycles after the grant. A bank refill port or the acquisition port
       that keeps asking waits at most 9 cycles (``NumBanks + 1``), also
       when every port asks at once.
     - PDR, 69 s
   * - ``lgn_regs`` ``axil``
     - AXI4-Lite slave of the full build, units free
     - One access at a time, at most one unit asked, a unit's request held
       until it answers, ``done`` only in an access, and every access
       answered within ``RegAnswerCycles`` (64) cycles of its start
     - PDR, 714 s
   * - ``lgn_regs`` ``apb``
     - APB slave of the compact build, units free
     - as above
     - PDR, 348 s
   * - ``lgn_corr_bank`` ``full``
     - One bank as built (eight slots), every input free, one watched slot
     - The watched slot's context, code step, code generator state,
       secondary bits and loaded-word flags change only when their own slot
       writes them (see below), and the write-back and code frequency slots
       are the slots read three and seven cycles earlier
     - Not closed, PDR time-out, left out of ``make formal``
   * - ``lgn_corr_bank`` ``cut``
     - as above, with stages 1 and 2, the NCO and the accumulators cut out
     - The same entries, with the two slot relations taken as assumptions
     - Not closed, PDR time-out, left out of ``make formal``
   * - ``lgn_corr_bank`` ``stores``
     - as ``cut``
     - The watched slot's pending update, corrections, aiding terms and
       configuration change only when their own slot writes them
     - Not closed, PDR time-out, left out of ``make formal``
   * - ``lgn_loop_gen``
     - Loop engine at 64 channels, as built, with the discriminators and
       every RAM cut out
     - NCO updates, epoch observations and interval observations leave only
       for a running channel of their own generation and never in the cycle
       of a start or stop of that channel. A row of either context RAM is
       written back, and an estimator row loaded with start values, only for
       the channel's generation. A pending gain set is taken only into the
       channel whose row was read for it, and only when the generation in
       the row is the channel's. A false-lock step is taken only for a
       channel that runs after the command of the cycle.
     - k-induction, depth 2, 30 s
   * - ``lgn_gain_gen``
     - Gain unit at 64 channels, with the sequencer and the register block
       cut out
     - A result is offered only for a running channel of the generation
       checked in the cycle before. A result that waits or transfers is of
       the current generation unless a start or stop of its channel came
       since that check.
     - k-induction, depth 2, 14 s
   * - ``lgn_lock_gen``
     - Lock unit at 64 channels, with the RAMs, the input holds, the meters,
       the window, the histogram, the peak search and the registers cut out
     - Row writes of both pipelines and secondary requests only for the
       current generation, both rows marked fresh after a start or stop, no
       result or event taken for a channel that a command of the cycle ends,
       sync requests queued with the current generation, gain statuses and
       mode events with the generation of the cycle before, and a
       false-lock step exactly in the cycle after the interval result that
       asks for it, with that result's channel, generation and direction
     - k-induction, depth 2, 60 s

The times are those of one ``make formal`` run with ``JOBS=2``, 1,795 s in
all, on a machine loaded by other runs (a load average near 50 on eight
cores), except for ``lgn_loop_gen`` and ``lgn_lock_gen``. Those two were run
again on their own with ``sby`` once the false-lock step was added, at a
load near 10, and ``make formal`` has not been run as a whole since. An earlier ``make formal`` run of the first five tasks alone, on a
lighter load, took 6 s, 25 s, 9 s, 110 s and 82 s for them. The slowest
tasks here (``order``, ``axil`` and the record FIFO) came within 240 s of
the 900 s time-out. The three generation tasks took 46 s, 14 s and 57 s
run one at a time through ``run_formal.sh`` at a load near 15, model
building included. The three dump arbiter times are from ``sby`` runs of
their tasks after the FIFO writes were staged, two tasks at a time, on a
machine with a load average near 10. The induction of ``order`` and
``overflow`` closes at depth 3 and fails at depth 2 (on the bank levels
that the environment keeps a cycle behind), so their depth is 3. At depth
4 they took 377 s and 237 s. At depth 8, before the writes were staged,
they took 637 s and 789 s under a load near 20, and an ``order`` run under
a load near 30 reached the 900 s time-out. The environment assumes a
stream source that holds a beat until it is taken, channel control that
never accepts and drops in one cycle, and banks that push only dumps of their own channels. In
the dump arbiter the fields other than the bank bits of the channel, the
record enable and one epoch bit are held at zero, to keep the proof small.
The FIFOs copy a dump whole, and the FIFO proof covers the copy. The
k-induction tasks also assert invariants on the unit's own state (FIFO
pointers and levels, the pending RAM write of each dump FIFO and the source
of its head, the channel of every held dump, the place of the
tracked dump, and in the ring writer the slots in flight between the
answered and the issued slot), which are needed for the induction step and
are proved with the rest.

The record FIFO and the ring writer see a record builder
(``lgn_builder_formal``) that offers one record at a time and sends sixteen
beats after each take, the last one marked. The ring writer's host keeps
the base and size of the ring, moves the read pointer one written record at
a time and clears the pointers of an idle ring only, with the read pointer.
Its memory answers only bursts whose address it took, and the data channel
is left free. The register slaves see units that answer only their own
request and within ``RegAnswerCycles`` cycles of it. The code RAM's RAM is
cut out: no property depends on the data.

The code RAM proof bounds the wait of a bank's refill port. A bank puts the
refills of its eight channels through that one port, and its own queue
(``lgn_bank_fetch``) is not in the proof, so the bound of a channel's
refill when every channel asks at once (about 600 cycles in the design
description) is not proved.

The bank proof shows that no channel slot touches another slot's
context. The checker (``lgn_corr_bank_props``, with ``lgn_bank_pending_props``
and ``lgn_bank_cfg_props`` bound into the pending store and the
configuration) watches one slot, which the proof leaves free and constant
after the first cycle, so one pass covers all eight. It keeps the value of
each of that slot's entries from the cycle before and asserts that an entry
changed only if one of its writers named the watched slot in that cycle.
The writers are the slot read by stage 0 three cycles earlier (write-back),
the slot read seven cycles earlier (code frequency and the primed flag), the
slot of a start or stop, the slot tagged on a code RAM response, the stage 1
slot (taking a pending update, correction or aiding term), the slot of an
update or command, and the slot of a configuration write. The reference
slots come from the checker's own copy of the bank's slot register, not from
the stage registers.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Entries
     - Writers allowed
   * - Context (``ctx_q``, the NCO state included) without the primed flag
     - Write-back, start or stop
   * - Primed flag
     - Code frequency, write-back, start or stop
   * - Code step (``code_step_q``)
     - Code frequency
   * - Code generator state (``code_q``)
     - Write-back, start, code RAM response
   * - Secondary bit (``sec_bit_q``)
     - Code RAM response
   * - Loaded words (``have_q`` of the fetch unit)
     - Write-back, start or stop, code RAM response
   * - Pending update flag
     - Stage 1, command, update
   * - Pending update words
     - Update
   * - Host corrections, aiding flag
     - Stage 1, command
   * - Aiding terms
     - Command
   * - Configuration
     - Configuration write

The ``full`` task reads the whole bank and also proves that the write-back
slot equals the slot read three cycles earlier and the code frequency slot
the one read seven cycles earlier. The ``cut`` and ``stores`` tasks leave
out stages 1 and 2, the NCO and the accumulators, whose outputs become
free, and ``cut`` takes those two slot relations as assumptions, which the
``full`` task and the bank testbench check. The context and the two stores
are proved in tasks of their own to keep each model small. The proof does
not cover the request side of the fetch unit (which slot a code RAM read is
issued for) nor that the response tag names the slot that asked, so a
refill is trusted to carry its own slot's tag. It says nothing about the values written, which the unit tests compare
with the channel model.

No task has closed yet, so ``make formal`` fails on them. Building the
model of the bank takes two to five minutes of the task's time on a loaded
machine. PDR works on all properties of a task at once and proves them one
by one, and the narrow flags and the stores close first. The properties that PDR proved
within runs that then ended in a time-out are listed below. None of them
counts as a pass of ``make formal``. The context, code generator state,
code step and configuration and the code frequency slot (``p_step_slot``)
are not proved.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Task
     - Limit
     - Properties proved before the time-out
   * - ``full``
     - 600 s
     - ``p_s1_slot``, ``p_wb_slot``, ``p_sec_bit``, ``p_pend_valid``,
       ``p_aid_valid`` (5 of 15)
   * - ``cut``, with the stores in the same task
     - 900 s
     - ``p_s1_slot``, ``p_primed``, ``p_have``, ``p_sec_bit``,
       ``p_pend_valid``, ``p_aid_valid``, ``p_host_corr`` (7 of 13)
   * - ``stores``
     - 900 s
     - ``p_pend_valid``, ``p_aid_valid``, ``p_host_corr``, ``p_aid``,
       ``p_pend`` (5 of 6)

K-induction of depth 8 with yices was tried on ``cut`` and ``full`` with a
600 s limit, and was still in its base case at step 3 when it was stopped.
The checker holds in all 27 bank unit tests in the four-state simulator
(``make test-sim``, ``dv/tests/bank.list``), where it watches every slot.

The same properties run as concurrent assertions in the four-state
simulator. ``tb_aid_rx`` (FIFO and aiding receiver, eight-record FIFO) and
``tb_dump_arb`` (64 channels, eight-entry FIFOs) bind the ``_sva`` checkers,
in both simulators, and there every entry becomes the tracked one in turn. A
reset that is low from time zero has no falling edge in simulation, so the
simulation checker takes tready low from the second clock edge of a reset.
``tb_record_fifo`` (64 records), ``tb_meas`` (the ring writer), ``tb_code_ram``,
``tb_regs_axil`` and ``tb_regs_axil_compact`` (the sequencer), ``tb_loop``
and ``tb_tracking`` (the loop engine, the latter also in its 8-channel
build) and ``tb_corr_bank`` (the bank, every slot watched) bind
the ``_props`` checkers at the built sizes. The APB
slave is proved but runs in no unit testbench, so its checker is not bound
in simulation. The gain unit's checker is bound in ``tb_gain`` and
``tb_gain_checks``, and the lock unit's (``lgn_lock_gen_props``, in
``dv/lock``) in ``tb_lock``, where ``lock_gen_flight`` drives the stops and
restarts around observations of the old generation that it watches.

Generation proofs
~~~~~~~~~~~~~~~~~

A channel that is stopped and started again gets a new generation, and every
unit that keeps results of a channel must drop those of the old one. The
loop engine, the gain unit and the lock unit each keep their own table of
the generation and running bit of every channel, and they check an item
against that table in the cycle it is written or leaves, not when it enters
the pipeline. The three checkers (``lgn_loop_gen_props``,
``lgn_gain_gen_props`` and ``lgn_lock_gen_props``) keep a copy of the table
from the commands alone and assert the properties listed above against it.

The proofs run at the built size of 64 channels, where every channel number
is a valid channel, so the range checks of the checkers hold by their width.
We keep the proofs small by cutting out the parts that carry data but no
generation. A cut module becomes a black box whose outputs are free in every
cycle, which lets the proof consider any value they could take, so a proof
with a cut holds for the real module too. What is cut is the arithmetic: the
discriminators in the loop engine, the micro-sequenced solver in the gain
unit, the meters, window, histogram, peak search, presence test and claim
margin in the lock unit, the written-out multipliers of the FLL sums, and
every context RAM and register block. The pipelines that carry the channel
and generation, the tables and every check against them are proved as built.

Each checker also asserts that the unit's own table equals its copy
(``p_table``). The gain checker adds that a result that waits keeps its
generation until a command ends it (``p_held_gen``), and the loop checker
that a start is pending only for a running channel (``p_init_pending``) and
that the estimator's head row waits with its channel's generation
(``p_init_head``). These invariants make every other property inductive over
two cycles, so each job proves them together by k-induction of depth 2 with
yices. The same properties run as concurrent assertions in simulation.
Two properties of the lock checker run in simulation only: a false-lock
step leaves only for a channel that the unit's table marks adaptive
(``p_step_adaptive``), and no adaptive channel keeps a strong false lock
(``p_strong_host``). Each passed the base case and failed its induction
step at depth 2, the adaptive check also with ``p_step_result`` beside it,
because the proof would need invariants of the interval results in flight.
``p_fresh`` of the lock checker is written against the command of the cycle
before rather than with ``|=>``, because the proofs take immediate
assertions only. On a copy of the RTL, each of these changes made the proof
fail: the loop engine's NCO update sent without the same-cycle command
check, the estimator's update sent without its generation check, the sums
taking a pending set without the generation check of its row, the sums
writing back a row without the generation check of its item, the gain unit's
result register loaded without the generation check, and the lock unit's
epoch row written without its generation check.

A proof could also hold because the checked items never come. Cover runs of
the loop and lock harnesses, with cover statements added outside the
repository and at two and four channels, reached every kind of item within
18 cycles: NCO updates, both kinds of observation, a taken set and writes of
both context RAMs, and row writes, taken results, sync pushes, gain statuses
and mode events. The gain unit's planted fault above gave a counterexample
from reset within three cycles.

The sums write a row back when the item that closes it is of the channel's
generation, and the proof checks that item and the row address. That the
generation field in the row data equals the item's is the RTL's own
assertion (``a_write_carried``), checked in simulation only, because the row
travels through eight pipeline stages and the proof would need an invariant
for each.

The proofs do not cover the compact build, where the loop engine, gain and
lock units have 24 channels and a channel number past the last channel would
alias onto a real one. The inputs carry only valid channel numbers there,
but this is not proved. The pending slot in ``lgn_track_regs`` is not in the
proofs. Its read data is a free input of the loop engine's proof, so the
take check holds whatever the slot holds. Sync events that wait in the lock
unit's queue across a command keep their old generation, and their drop in
tracking is checked in simulation only.

Planted faults
--------------

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs,
each one changed line of the RTL that is applied to a copy of the tree
under ``build/`` only. ``dv/mutants/README.rst`` describes how the rows were
drawn and how each was closed. ``make mutants`` first runs every test of the
table on the unmutated tree, and a row whose test fails there is open. It
then runs every row: a test row is killed when its test fails on the copy,
an ``eqy:`` row only has its line checked (``make mutants-equiv`` runs its
equivalence proof), and at most two rows may be waived. On this release's
RTL, outside CI, ``make mutants JOBS=2`` ended the 94 rows with
``mutants: 77 killed, 17 not killed (15 eqy rows not run here, proved by
make mutants-equiv; 2 waived; 0 open)``.

Rows M83 to M95 were drawn over the lines that this release changed. Two of
them, M88 in the claim margin and M92 in the gain unit's micro-program,
survived every unit test of their lists and are killed since
``lock_claim_margin`` and ``gain_checks_kalman`` gained a case each. Three
are proved equivalent with ``prove_equiv.sh``: M93 and M95 in
``lgn_multiplier`` at its default widths, and M85, whose generate condition
holds either way at 64 channels, by the two netlists being the same after
elaboration.

.. list-table::
   :header-rows: 1
   :widths: 16 14 14 22 14 20

   * - Unit
     - Rows
     - Killed
     - Equivalence rows
     - Waived
     - Open
   * - ``acq``
     - 6
     - 6
     - 0
     - 0
     - 0
   * - ``aid``
     - 6
     - 5
     - 1
     - 0
     - 0
   * - ``bank``
     - 10
     - 9
     - 0
     - 1
     - 0
   * - ``compact``
     - 6
     - 4
     - 2
     - 0
     - 0
   * - ``discrim``
     - 5
     - 3
     - 2
     - 0
     - 0
   * - ``gain``
     - 10
     - 10
     - 0
     - 0
     - 0
   * - ``host``
     - 7
     - 7
     - 0
     - 0
     - 0
   * - ``infra``
     - 7
     - 6
     - 1
     - 0
     - 0
   * - ``lock``
     - 16
     - 14
     - 2
     - 0
     - 0
   * - ``loop``
     - 8
     - 5
     - 3
     - 0
     - 0
   * - ``meas``
     - 4
     - 3
     - 0
     - 1
     - 0
   * - ``notch``
     - 9
     - 5
     - 4
     - 0
     - 0
   * - All
     - 94
     - 77
     - 15
     - 2
     - 0

The proofs of the ``eqy:`` rows are listed in ``dv/mutants/README.rst``.
``make mutants-equiv`` was not run as one target on this RTL. For the rows
drawn on it, ``prove_equiv.sh`` proved M93 and M95 (about 2 and 3 minutes)
and M85 (12 s). A first eqy run of M85 was stopped by the system after
11 minutes while it split ``lgn_lock`` into partitions, which led to the
netlist comparison. Earlier, ``prove_equiv.sh`` proved M58, M59, M62 and
M66 again, one at a time on the loaded machine, in 74 s, 133 s, 543 s and
218 s (M66 with the multipliers cut out of its proof from reset). The other
six were not run again. Once the notch filter's products were written out
as gates, there were no multiplier cells left to cut, and M66 had no answer
after 1,722 s. Its proof now cuts the product registers instead, and proves
it in seconds, while the reset fault of M65 is still
refused. M62 was proved again on that RTL too.

Continuous integration
----------------------

``make ci``, which ``.ci/run`` calls after it has installed what the run
needs, starts seven steps at once with ``make -k -j8``: lint, the
elaboration check, the tests in the four-state simulator
(``test-sim``), the tests in Verilator (``test-verilator``), coverage, the
formal proofs and the mutants. Coverage starts when the Verilator runs have
ended, because it merges their databases, and it runs no simulation of its
own. ``-k`` lets every step finish and report even when another fails. The
test steps run their rows longest first, by the times in
``dv/tests/times.txt``, so the long top-level runs start at once and the
short ones fill the cores around them. A row without a time starts right
behind the rows of 300 s or more. ``make test-long`` keeps only
``top_acq_if0``, the full 20 ms acquisition, outside CI.

The aim is about 30 minutes on eight cores. On this release a clean run
of ``.ci/run`` (a fresh clone, an empty home folder, nothing else running)
took 42 min 44 s, with ``top_adaptive_modes`` in the four-state simulator
(1,296 s) the longest row, which misses the aim (see the known issues). The
previous release took 20 min 28 s. On a slower machine an earlier release took 44 min 24 s with a
synthesis run of three threads beside it, and ``top_adaptive_modes``
(2,252 s in the four-state simulator) set its floor. The table gives the work of
each step as the last CI run recorded it (the times of ``times.txt``, which
were taken with every step running side by side, so they overstate the CPU
time) and the budgets given for the steps that were not in CI then.

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Step
     - Work
     - Note
   * - ``test-sim``
     - 7,891 s over the 207 rows timed then (241 rows now)
     - ``top_adaptive_modes`` alone took about 32 minutes under CI load,
       and ``top_notch_sweep_off``, ``top_notch_sweep``, ``top_acq_track``
       and ``gain_checks_bandwidth`` take 9 to 16 minutes each
   * - ``test-verilator``
     - 1,311 s of runs (179 rows now), plus the model builds
     - The model of ``tb_top`` is about 65 MB of C++, and its build is the
       longest step of the Verilator runs
   * - ``coverage``
     - about a minute
     - merge and report only
   * - ``formal``
     - up to 10 minutes on two cores
     - budget
   * - ``mutants``
     - about 470 s of test runs for 81 rows, not timed again at 94
     - the rows of the units in ``dv/mutants/ci_units.txt``, after one run
       of each of the table's 45 tests on the unmutated tree
   * - ``lint``, ``elab``
     - a few minutes
     -

The floor is ``top_adaptive_modes`` in the four-state simulator, then 160
epochs of 48,000 samples, about 62 million cycles of the full top. It now
runs 190 epochs, about 73 million cycles, and the times in this section
were taken before that. We timed where
the run goes on the shared machine at loads of 15 to 30, so the figures
below are rough, and we compared runs side by side where we could:

* the first 600,000 samples took 110 s of CPU time, and 105 s with the
  channel models switched off. The first 300,000 samples took 84 s with
  noise on both bands and 86 s with the idle L5 band held at zero;
* the front-end model alone, with a C/A and an E1 signal and noise on both
  bands, gives 6 million samples in 2.2 s, against 1,175 s for the
  7.7 million samples of the whole test on the quiet machine. The channel models and
  the conditioning models of two channels take 0.3 s for 600,000 samples;
* with the design replaced by a stub that only answers the register bus,
  the whole testbench (front end, models, bus models, monitors and the
  strobe loop) runs 100,000 samples in about 2 s of wall time, against
  12 to 20 s with the design. Almost all of that is the per-cycle work of
  the bus models and monitors;
* the four-state simulator on one thread or on four stayed within the
  noise of the machine, and a Verilator model of ``tb_top`` built with ``-O2`` instead of the default ``-Os`` took
  145 s of CPU time for 1.5 million cycles of the same test, against 144 s.

* the simulator's profile of value changes over the first 2 million
  cycles counts 320 changes per cycle in the design and 3.4 in the
  testbench. The six correlator banks without a running channel make 38%
  of the design's changes, 20 per cycle each, and the two bands' input
  conditioning another 12%, whatever the input.

The design's own evaluation therefore takes about 90% of the run in the
four-state simulator. Verilator does about 10,000 cycles of the full top a
second here, against about 40,000 in the four-state simulator, because it
evaluates the whole design every cycle, and its profile gives about 75% to
the design and 7% to the run-time checks of the assertions. No testbench
change can make the long runs much shorter, and the scenario and checks of
every test stay as they were.

What CI can change is who waits. Run two at a time on the same machine
once it was quiet (load 1 to 10), the long four-state rows took far less
than in the last CI run:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Row
     - Last CI run (s)
     - Two at a time (s)
   * - ``top_adaptive_modes``
     - 2,782
     - 1,175 (160 epochs)
   * - ``top_notch_sweep``
     - 1,781
     - 195
   * - ``top_notch_sweep_off``
     - 1,011
     - 224
   * - ``top_acq_track``
     - 641
     - 108
   * - ``top_acq_memory``
     - 527
     - 40
   * - ``top_acq_memory_weak``
     - 511
     - 29
   * - ``top_closed_loop``
     - 261
     - 128
   * - ``top_cn0_weak``
     - about 1,000
     - 174

The code of these rows is the same in both columns, so the CI run's times
were set by the sharing of the cores. ``make ci`` runs the three runners
side by side with eight jobs each, and every Verilator model is built with
eight compile jobs, so a long row had a small share of a core for much of
the run. The runner now starts every row of 300 s or more, and every row
without a time, at the normal priority, builds the Verilator models at
``nice 5`` and runs the short rows at ``nice 10``, so the long rows keep
their cores and the short rows fill the rest. The
floor is then ``top_adaptive_modes`` at about 20 minutes, and the Verilator
rows of ``tb_top`` come next behind a model build of about 7 minutes:
``top_cn0_weak`` took 723 s, and ``top_acq_memory``,
``top_acq_memory_weak`` and ``top_acq_no_signal`` took 220, 225 and 223 s
two at a time, against 645, 632 and 632 s in the CI run before. A clean
``.ci/run`` with these priorities, on a fresh clone with an empty home
folder and nothing else running, then took 34 min 51 s, with
``top_adaptive_modes`` at 1,170 s and ``top_cn0_weak`` at 997 s in the
four-state simulator.

The CPU time of a CI run is spent mostly on the long simulations and on
compiling the Verilator models, whose build time grows with the size of the
generated C++. We measured the options below on single models and rows, at
loads of 10 to 22 on the shared machine, and none of them gave a saving worth
its change, so the runner stays as it is.

.. list-table::
   :header-rows: 1
   :widths: 34 42 24

   * - Change tried
     - Measured
     - Result
   * - Four-state simulator on one simulation thread and one build thread
       instead of its default
     - ``top_closed_loop`` run alternately, twice each way: 211 and 209 s of
       CPU time with the default, 184 and 227 s on one thread, wall times
       following the load. ``gain_modes``: 9 to 12 s either way.
     - No saving, default kept
   * - Verilator coverage switched off for ``dv/``, which ``make coverage``
       does not count
     - C++ of ``tb_top`` 65.4 MB against 64.2 MB, of ``tb_tracking`` 38.5 MB
       against 37.2 MB. ``tracking_sync_view`` 2 to 3% faster (two runs side
       by side), the same 3,443 ``rtl/`` points in its database.
     - Too small, not adopted
   * - ``OPT_FAST=-O1`` instead of Verilator's ``-Os``
     - ``tb_tracking`` built on one job in 355 s of CPU time against 334 s,
       ``tracking_sync_view`` 67 to 69 s against 61 to 65 s
     - Slower both ways, ``-Os`` kept

The three generation proofs add about two minutes of CPU time to ``make
formal``.

We estimated ``make ci`` from the times of ``times.txt`` and the runners'
order, with every job sharing the eight cores by its priority, 120 s of
CPU time for each unit bench's model build, the larger builds from their
size, and 60 s for each row still without a time. The run comes to about
18,100 s of CPU time, or 38 minutes (18,600 s and 39 minutes before the
shared models below), against the 34 min 51 s measured, because
``times.txt`` holds times taken under load. It is bound by its CPU time
rather than by one row. ``top_adaptive_modes`` (1,175 s) ends about six
minutes before the last row, and ``top_cn0_weak`` in Verilator, behind the
build of ``tb_top``, about nine minutes before it.

``times.txt`` had no time for 44 rows, those added since the last ``make
test-times``. Sixteen four-state rows now have theirs (0 to 21 s, from
``make test-sim`` two at a time at loads of 50 to 80), and so have six
Verilator rows of ``tb_tracking`` (``make test-verilator`` two at a time at
loads of 15 to 50). Four four-state rows (``gain_checks_sweep``,
``gain_checks_hold``, ``ram_1r1w`` and ``tracking_gain_limit_normal``) and
18 Verilator rows still have none. They start right behind the long rows,
so they cannot hold back ``top_adaptive_modes`` or ``top_cn0_weak``. In the
estimate the order alone moves the end by less than a minute.

One of the six is the longest Verilator row: ``tracking_gain_limit_normal``
took 1,361 s, and it is a known failure that reports its lock-step
mismatches only at the end of the run. Behind the build of
``tb_tracking``, it is probably the longest chain of the Verilator step,
longer than ``top_cn0_weak`` behind ``tb_top``. The estimate above predates
its time.

The aim of 30 minutes therefore needs about 2,300 s less CPU time than the
last clean run. The shared models below save about 480 s. The largest
further savings that keep every row are these, none of them made:

* the runs of the known failures that end at the cycle watchdog, about
  460 s (319 s in the four-state simulator, 141 s in Verilator);
* one compile of the bench for all rows of the four-state simulator, which
  compiles each row's bench anew (about 2 s of the 6.3 s of CPU time of
  ``top_host``), a few hundred seconds over the 305 rows;
* a shared model of the full top's two benches, at most about 15% of their
  two builds (see below).

Shared Verilator models
~~~~~~~~~~~~~~~~~~~~~~~

Both benches of the compact top run on one Verilator model.
``dv/top/tb_compact_benches.sv`` instantiates ``tb_compact`` and
``tb_compact_build``, and each row of ``compact.vlist`` and
``compact_top.vlist`` names its bench with ``+BENCH=NAME``. The other bench
keeps its clock stopped and starts no test, so its copy of the top stays in
reset and adds only unhit points to the row's coverage database, which
``make coverage`` counts per source point. The model stops at once when
``+BENCH`` is missing or names no bench of it. A bench without the plusarg
runs as it always did, so the four-state simulator still runs each bench
from its own file list. ``compact_records`` wrote the same log on the
shared model as on its own (7,214 checks), apart from the run times.

Verilator inlines every instance of the top into its bench, so a shared
model with both tops inlined is as large as the two models together
(85 MB of C++ against 42 MB for ``tb_compact`` and 40 MB for
``tb_compact_build``, counted over the ``.cpp`` and ``.h`` files of each
model). ``tb_compact_benches.vlt`` therefore keeps ``lgn_gnss_compact_top``
out of inlining, and its one class serves both instances. That class is
larger than the inlined top (60 MB against 37 MB), but the model is still
the smaller build:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measured with ``JOBS=2``, no ccache, load 45 to 85
     - Own models
     - Shared model
   * - C++ of the compact top's benches
     - 81 MB (42 and 40 MB)
     - 64 MB
   * - Compile, CPU time
     - 235 s for ``tb_compact_build``, ``tb_compact`` not compiled
     - 334 s
   * - ``compact_records`` run side by side, CPU time
     - 269 s
     - 278 s

With ``tb_compact`` taken at the 245 s that its size gives, the shared
model saves about 145 s of CPU time per CI run, and in the one run side by
side it cost about 3% on the run of a row.

The full top keeps its two models. ``tb_top`` comes to 117 MB of C++ by the
same count, and a shared model of both benches to 184 MB with the top kept
out of inlining and 232 MB with it inlined. ``tb_top_host`` was not counted.
At 54 against 65 MB, the older count's ratio, it would come to about 97 MB,
so the shared model could save at most about 15% of the two builds. Its
compile with ``JOBS=2`` was killed for lack of memory at 2 GB per compiler
on the loaded machine, so it was neither measured nor run.

The rows of ``tb_tracking`` without the gain and lock unit probes run on
the model of ``tb_tracking_units.f`` with ``+NO_UNIT_PROBES``. The probes
stay bound there, but they neither mark themselves bound nor queue events,
so those rows see exactly the bench of ``tb_tracking.f``. This drops one
build of ``tb_tracking``, 334 s of CPU time on one job (see the table
above). The four-state lists keep both file lists, because there each row
compiles its own bench.

On the shared models, ``make test-verilator`` with ``JOBS=2`` passed the six
rows of ``compact.vlist`` and ``compact_top.vlist`` and the rows of
``tb_tracking.f`` that moved, apart from ``tracking_adaptive``,
``tracking_adaptive_pilot`` and ``tracking_sync_view``, which fail as the
known issues describe. ``tracking_scen_claims_s1`` passed with the probes
bound. Each row left its coverage database, and ``run_coverage.sh`` merged
them.

Coverage
--------

The Verilator models of every testbench of the Verilator lists
(``dv/tests/*.vlist``) are built once, with line, branch and user coverage,
and each row of ``make test-verilator`` writes its own database beside its
log. ``make coverage`` follows ``make test-verilator`` and merges the
databases of all rows, so the same runs give the test results and the
coverage. A test that fails still writes its database: the Verilator
harness ends a run on ``$stop``, ``$fatal``, the cycle watchdog or the error
limit as it would on ``$finish`` and then exits with 1. Only ``rtl/`` is
counted. The simulation model of the RAM macros
(``rtl/macros/fakeram_model.sv``) is counted like the RTL. A point is
counted once per place in the source, so a branch is hit when any instance
took it in any test. A line is hit when a block or branch that spans it was
hit. The ``LGN_COVER`` properties of the units are the cover points of the
test plan.

The target is 90% of the lines and 90% of the branches, and every cover
point hit. Points can be excluded only through
``dv/tests/coverage_exclusions.txt``, one line each with its reason, and the
report lists every exclusion. Nothing is excluded now: ``acq_saturation``
hits ``c_ring_saturates`` in ``lgn_acq_power.sv`` and ``loop_all_pending``
hits ``c_all_pending`` in ``lgn_loop_starts.sv``. The step fails below the
target, on a cover point that was never hit, on an exclusion that matches
no point, and when a row leaves no database.

The figures below are from the coverage step of the last clean
``.ci/run``, over the databases of all 205 Verilator rows (the known
failures write theirs too).

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Scope
     - Lines
     - Branches
     - Cover points
   * - ``rtl/``
     - 7,382 of 7,497 (98.5%)
     - 2,297 of 2,400 (95.7%)
     - 37 of 37

The ten files with the lowest share of lines and branches together are
these:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``lgn_ram_sp.sv``
     - 19 of 25 (76.0%)
     - 11 of 22 (50.0%)
   * - ``macros/fakeregfile_model.sv``
     - 8 of 12 (66.7%)
     - 2 of 2
   * - ``macros/fakeram_model.sv``
     - 9 of 12 (75.0%)
     - 2 of 2
   * - ``lgn_lock_cn0.sv``
     - 59 of 67 (88.1%)
     - 19 of 20 (95.0%)
   * - ``lgn_gain_fpu.sv``
     - 330 of 358 (92.2%)
     - 78 of 86 (90.7%)
   * - ``lgn_lock_margin.sv``
     - 93 of 102 (91.2%)
     - 32 of 32
   * - ``lgn_acq_power.sv``
     - 25 of 25
     - 8 of 10 (80.0%)
   * - ``lgn_gain.sv``
     - 235 of 243 (96.7%)
     - 80 of 90 (88.9%)
   * - ``lgn_corr_acc.sv``
     - 38 of 38
     - 15 of 18 (83.3%)
   * - ``lgn_track_sync.sv``
     - 37 of 39 (94.9%)
     - 21 of 22 (95.5%)

The packages, the two tops (``lgn_gnss_top.sv``
and ``lgn_gnss_compact_top.sv``, which only connect the core),
``lgn_ram_macro.sv``, which picks its macro when it is elaborated, and the
constant table ``lgn_wipe_table.sv`` hold no coverage points and are left
out of the totals. The per-file report is written to
``build/verilator/coverage_report.txt``.

Gate-level simulation
---------------------

``make gates`` (outside CI) synthesizes the compact build as ``make synth
TOP=compact`` does and runs its netlist in the four-state simulator, with
the ASAP7 cell models and without timing. The packages and the simulation
models of the RAM macros are taken from ``rtl/``, and no other RTL module
is compiled. Two rows run on the netlist:

* ``compact_apb`` of ``dv/tests/compact_top.list``, the top-level APB test
  of the compact build, unchanged.
* ``compact_reset_x`` (``dv/compact/tb_compact_reset_x.sv``), which also
  runs on the RTL in ``compact_top.list``. Every register starts unknown.
  The test holds reset for 16 cycles with the inputs idle, and from the
  third cycle on requires ``s_apb_pready_o``, ``s_apb_pslverr_o`` and
  ``irq_o`` to be known and ``pready`` and ``irq_o`` low. After the release
  it requires the three to stay known for 2,000 cycles, then reads address 0
  and requires ``pready`` and a known ``prdata``.

These three are the control outputs of the compact build. It has no aiding
port, no AXI master and no acquisition port at its boundary, and the record
FIFO is read through APB, so its handshakes are inside the netlist.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Row
     - Checks
     - Time (s)
     - Result
   * - ``compact_apb`` on the netlist
     - 697
     - 13
     - passed
   * - ``compact_reset_x`` on the netlist
     - 2,016
     - 3
     - passed
   * - ``compact_reset_x`` on the RTL (``make test-sim``)
     - 2,016
     - under 1
     - passed

The netlist rows are from the RTL of commit e5804e4, with ``make gates``
and its own synthesis of the compact build, and the RTL row from ``make
test-sim`` on the same RTL.

The netlist has 975,994 cells, 236,618 of them registers, and an area of
229,633.6 um2, with a worst slack after synthesis of +36.6 ps (the gain
unit's arithmetic), so the compact build meets the 384 MHz clock. The lock
unit's epoch pipeline follows at +65.1 ps and its mode machine at
+113.6 ps. The build before missed by 162.2 ps in the mode machine's
``t_on y`` products, which ran from the register block's ``PLD_ON`` bits
through a whole 16 by 18 multiplier in one stage, and a build of the
half-search RTL missed by 46.5 ps in the claim margin's ``k Nn`` product
from ``PLD_SIGMA``. Both now take their factor from a local copy, and the
threshold products are split into byte products over two stages. The
gate-level rows run without timing.

Synthesis of single units
-------------------------

``make synth TOP=name`` synthesizes one unit of the core as its own top,
with the constraints and the synthesis target of the full build. A path
there usually has more slack than in the full build, where the same RTL
gave the three paths below negative slack (``make synth``, commit 1da3951).
They were mended in the RTL, with written-out products in the notch filters
and the FLL sums and a tree in place of the scan of the gain unit's request
pick. The table gives their slack in the unit synthesis, read with
``SYNTH_PATHS`` on their registers, on the RTL before (commit 1da3951) and
after (commit f26a8e2). On the final RTL of this release the full build
meets the clock (``make synth``, see the README), after two more builds
had missed it in the notch filters' averaging and pole shifts and in the
lock unit's C/N0 terms.

.. list-table::
   :header-rows: 1
   :widths: 22 26 13 13 13 13

   * - Target
     - Path
     - Full build before (ps)
     - Unit before (ps)
     - Unit after (ps)
     - Unit worst after (ps)
   * - ``make synth TOP=notch``
     - ``mul_a_q`` to ``prod_q`` in ``lgn_notch``
     - -36.6
     - +98.5
     - +530.4
     - +124.4
   * - ``make synth TOP=lgn_gain``
     - ``last_q`` to ``pick_q`` in ``lgn_gain``
     - -40.5
     - +564.9
     - +1,228.5
     - +89.9
   * - ``make synth TOP=lgn_epoch_sum``
     - ``scaled2_q`` to ``part_*_q`` in ``lgn_sum_fll``
     - -6.3
     - +208.6
     - +762.8
     - +51.4

The worst path of the notch pair after the change runs from the second
filter's pole shift through the tone into ``a``. That of the gain unit lies
in ``lgn_gain_fpu``, which did not change (+54.6 ps before), so its slack
moves with the choices of synthesis elsewhere. That of the epoch sums runs
from the input ``start_valid_i``, whose budget of 20% of the period stands
in for the loop engine in front of it (+76.1 ps before, from ``dump_i``).
The written-out products cost area. The notch pair grew from 18,507 to
24,807 cells (2,613.7 to 3,275.5 um2) and the epoch sums from 55,111 to
57,161 cells (12,697.0 to 12,905.2 um2), while the gain unit went from
82,741 to 83,353 cells (13,021.6 to 13,034.1 um2).

Layout
------

Layout runs outside CI (``make pnr``). The full build has about 1.76 million
cells after synthesis, far past what one run of the flow should take, so we
lay it out unit by unit, every unit from the same flow settings
(``syn/config.mk``) and the same constraints (``syn/constraints.sdc``, which
synthesis reads too). The units are listed in ``syn/units.txt``, and ``make
pnr UNIT=tracking`` lays out one of them again with one command.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Unit
     - Top
     - Contents
   * - ``bank``
     - ``lgn_corr_bank``
     - one correlator bank (``BankIndex`` 0) of eight channels
   * - ``tracking``
     - ``lgn_tracking``
     - loop engine, gain unit, lock and mode units, tracking registers and
       sync view, 64 channels
   * - ``acq``
     - ``lgn_acq``
     - acquisition engine with its 512 lanes and five snapshot macros
   * - ``regs``
     - ``lgn_regs_axil``
     - AXI4-Lite register slave with the global registers, with ``HasAcq``
       1 as in the full build
   * - ``chan_ctrl``
     - ``lgn_chan_ctrl``
     - channel control with the aiding commands and the handover
   * - ``meas``
     - ``lgn_meas``
     - timebase, record builder and the DMA ring writer
   * - ``input_cond``
     - ``lgn_input_cond``
     - input conditioning of one band with its notch filter pair

Each unit is synthesized on its own as ``make synth`` would, and the flow
takes that netlist from floorplan to GDS on the ASAP7 platform with RVT
cells. The settings are these:

* Two timing corners in every step, WC (slow cells, 0.63 V, 100 C) and BC
  (fast cells, 0.77 V, 25 C), with WC as the corner of the cell choice. The
  RAM macros have one Liberty view, which serves both corners.
* Core utilization 55%, aspect ratio 1, a 2 um core margin, a placement
  density 0.10 above the flow's lower bound, and a 2 um halo around macros.
  Channel control and the measurement unit are the exception. They take the
  words of every channel as ports (about 19,000 and 17,000 pins), which fit
  only on a square die of 280 um and 260 um with pins on M4 and M6 and on M5
  and M7.
* A clock of 2,604 ps with 50 ps of setup and 50 ps of hold uncertainty.
  The hold uncertainty is the hold margin, and nothing else covers on-chip
  variation: the constraints carry no derate, extraction runs at one RC
  corner and the RAM macros have one Liberty view for both corners.
* Every input and output has a maximum delay of 20% of the period. Inputs
  have a minimum delay of 20 ps and outputs one of -70 ps, so an output must
  hold its old value for 70 ps after the edge. We need that much because the
  neighbouring unit's input check takes its data to change 20 ps after the
  edge, and the two units' reference registers can see the edge up to the
  hold margin apart, which no unit layout sees. The hold uncertainty is
  added to the output check as to any other, and covers the variation
  inside the driving unit. For example, an output driven straight from a
  register whose clock-to-output delay is 47 ps at BC, clocked with the
  reference register, needs about 73 ps of delay in front of the port
  (70 ps and the 50 ps uncertainty, less 47 ps).
* Hold repair aims 15 ps past the margin (``HOLD_SLACK_MARGIN``), because it
  times the wires of the global route, and at the bank's output ports the
  extracted wires of the finished layout gave about 10 ps less. The repair
  after the clock tree stops at a cap of new buffers (20% of the cells),
  which the bank reached with 28,247 endpoints missing hold. The flow has no
  variable for that cap, so a hook after the clock tree
  (``syn/repair_hold.tcl``) runs the hold repair again with a cap of 60%.
* The port delays count from the clock's arrival at one register of the
  unit. Before the clock tree that is the ideal edge. Behind the tree it is
  the insertion delay of each corner, so a port is timed as if a register on
  the same tree drove or sampled it. Timed from the ideal edge, the inputs
  of the bank missed hold by up to the insertion delay of about 290 ps.
* The reset port is a false path until the clock tree is built, because its
  net has no buffers before placement. From the clock tree on, recovery and
  removal at every register with an asynchronous reset are timed like any
  input.

A unit passes when every net with two or more pins is routed, the router's
DRC report holds no violation, and the worst setup and hold slacks are zero
or more at both corners. The slacks include the clock uncertainty, so a hold
slack of zero keeps the 50 ps margin. ``syn/check_layout.py`` reads the
flow's final report and the router's DRC report, prints the figures and
fails on anything missing or unparsed.

The figures below are those of ``make pnr UNIT=name``. Slacks
are worst slack and total negative slack in ps, after extraction of the
routed wires. Cells are the logic cells of the routed unit, without fill,
tap and tie cells. The times are wall-clock seconds of synthesis and of the
flow on a shared machine, with two threads (four for ``tracking``). The
second column gives the commit whose RTL the unit was laid out from and the
hold margin of its constraints.

.. list-table::
   :header-rows: 1
   :widths: 10 11 9 8 10 9 10 9 5 9 10

   * - Unit
     - RTL, hold margin
     - Cells
     - Area (um2)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Nets routed
     - Time (s)
   * - ``bank``
     - 19de92b, 50 ps
     - 178,266
     - 22,055
     - +429.5 / 0
     - +57.1 / 0
     - +1,485.7 / 0
     - +6.3 / 0
     - 0
     - 183,243
     - 7 + 148
   * - ``tracking``
     - e5804e4, 50 ps
     - 610,458
     - 100,426
     - +229.9 / 0
     - +39.7 / 0
     - +925.3 / 0
     - +6.5 / 0
     - 0
     - 637,560
     - 87 + 512
   * - ``acq``
     - 19de92b, 50 ps
     - 423,618
     - 75,433
     - +491.1 / 0
     - +29.2 / 0
     - +1,319.8 / 0
     - +8.3 / 0
     - 0
     - 469,917
     - 27 + 239
   * - ``regs``
     - 19de92b, 50 ps
     - 4,577
     - 525
     - +1,047.2 / 0
     - +69.2 / 0
     - +1,559.6 / 0
     - +14.2 / 0
     - 0
     - 5,112
     - 1 + 15
   * - ``chan_ctrl``
     - 19de92b, 50 ps
     - 63,543
     - 11,209
     - +148.6 / 0
     - +56.3 / 0
     - +1,118.6 / 0
     - +7.2 / 0
     - 0
     - 80,209
     - 4 + 72
   * - ``meas``
     - 19de92b, 50 ps
     - 35,687
     - 6,766
     - +784.4 / 0
     - +45.2 / 0
     - +1,168.7 / 0
     - +11.3 / 0
     - 0
     - 52,230
     - 1 + 51
   * - ``input_cond``
     - b3a767f, 50 ps
     - 34,846
     - 4,593
     - +368.9 / 0
     - +73.7 / 0
     - +1,307.3 / 0
     - +13.6 / 0
     - 0
     - 40,083
     - 3 + 32

The ``regs`` row is the register slave as the full build sets it, with
``HasAcq`` 1, so the request and answer ports of the acquisition engine are
laid out. The ``input_cond`` row is from the RTL of commit b3a767f, which
changes the DC update on consecutive strobes. The ``chan_ctrl`` row is the
split channel control (record store, access decoder and command issue).

The hold margin costs area. The bank's hold repair inserted 73,085 buffers
(21,933 and 48,605 in the two repairs after the clock tree, 2,547 after the
global route), so the bank grew from 92,050 cells after synthesis to
178,266 after routing, at 82% of its core. In the acquisition engine the
repair inserted 112,672 buffers (64,307 and 45,757 after the clock tree,
2,608 after the global route), which took it from 296,635 cells after
synthesis to 423,618, at 64% of its core. Tracking took the most, 155,747
buffers (93,835 and 55,165 after the clock tree, 6,747 after the global
route), and grew from 413,392 cells after synthesis to 603,361, at 66% of
its core. The register slave is at 90% of its core. The RTL of channel
control has not changed since its layout with the older constraints, and
against that layout it lost 240 ps of WC setup slack. Setup still has 148 ps or more to spare in every unit.

Each unit met the margin at the first or second attempt. At the first,
``regs`` and ``meas`` were laid out with the hold repair aimed at the margin
itself and without the second repair. The first repair of ``regs`` stopped
at its buffer cap, and after routing the two missed BC hold by 0.2 ps and
0.7 ps. The ``bank`` and ``chan_ctrl`` were first laid out with the second
repair and 5 ps of aim. ``chan_ctrl`` met (BC hold +1.0 ps), and the bank
met hold after the global route but missed BC hold by 4.5 ps (6.6 ps in
all) once the routed wires were extracted, at output ports such as
``status_o[803]``. Every row above is from the settings listed here, 15 ps
of aim and the second repair, and ``acq`` and ``tracking`` met with them at
their first attempt.

The acquisition engine holds five snapshot macros and the 512 lanes. The
noncoherent ring runs from lane 511 down to lane 0 and from the squarer at
lane 0 back into lane 511, so a placement in a line would stretch that last
step across the die. The placer folded the ring by itself: in the routed
layout the ring registers of lane 0 and lane 511 lie 6.1 um apart
(Manhattan distance of the centres of their 32 registers), while lane 255
lies 141.3 um from lane 0 on a die of 347 um. The RTL was not changed for
it. The distances were read from the placement of the routed design
(``6_final.def``). The clock tree of this unit reported 246 ps of skew
after it was built, and the unit met setup and hold with it after routing.

Equivalence of routed netlists
------------------------------

``make equiv-routed`` proves the netlist that the flow writes after routing
(``6_final.v``) equal to the RTL of its unit, as ``make equiv`` does for the
synthesized netlists. The figures are those of ``make equiv-routed
UNIT=name`` on the same layouts as above, with one or two threads a proof
on a shared machine (three for ``tracking``, with a budget of 2,400 s), and
``regs`` is proved with ``HasAcq`` 1. The cell counts include the tie cells.

.. list-table::
   :header-rows: 1
   :widths: 18 22 20 15 25

   * - Unit
     - RTL, hold margin
     - Cells in the netlist
     - Proof (s)
     - Result
   * - ``bank``
     - 19de92b, 50 ps
     - 179,732
     - 36
     - proved
   * - ``tracking``
     - e5804e4, 50 ps
     - 616,485
     - 223
     - proved
   * - ``acq``
     - 19de92b, 50 ps
     - 424,662
     - 57
     - proved
   * - ``regs``
     - 19de92b, 50 ps
     - 4,640
     - 0
     - proved
   * - ``chan_ctrl``
     - 19de92b, 50 ps
     - 64,968
     - 17
     - proved
   * - ``input_cond``
     - b3a767f, 50 ps
     - 35,090
     - 7
     - proved
   * - ``meas``
     - 19de92b, 50 ps
     - 36,153
     - 21
     - proved
