Design review record
====================

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and the faults they could show with a concrete
case were fixed in the architecture. A second review of the plan and the
requirements added the S rows. Each row gives the failing case, its
severity, the fix and the test or run that covers it. A row whose test does
not exist yet says so, and tests that exist but fail are listed in
:doc:`known_issues`.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - At one epoch the FLL compared consecutive epoch sums. Before
       secondary sync about half the pairs are inverted, so an L5 channel
       settles 250 Hz off, E1 62.5 Hz off and GPS C/A 12.5 Hz off.
     - high
     - The banks keep a first-half prompt per component and the FLL always
       compares the two halves of the coherent interval, which never
       straddle a bit or secondary-chip edge.
     - ``tracking_fll_pullin`` (E1 and L5 pilots, secondary codes not synchronized)
   * - R2
     - The L5 handover needed the LFSR state at an arbitrary chip, and the
       hardware has no jump-ahead.
     - high
     - The handover starts the L5 channel at chip 0 on the L1 channel's next
       primary epoch plus a programmable offset. A host start at a nonzero
       chip takes firmware-computed LFSR states.
     - ``top_handover`` (L1 to L5 start against the model and the L5 track
       against the trajectory) and ``top_handover_refused``
   * - R3
     - The result of secondary-code sync could not reach the bank, so pilot
       T stayed at one epoch.
     - high
     - NCO updates and a host command carry a secondary-index correction
       applied at a known sample, and dumps carry index, bit and sync flag.
     - ``bank_sec_correct`` and ``top_sec_correct`` cover the correction path. ``lock_sec_sync`` and ``lock_sec_wait`` cover the search of the lock unit alone, from every offset of the L5 codes. Inside tracking, ``tracking_adaptive_pilot`` runs the search through the updates to the bank and then T = 20, and ``tracking_sec_sync`` starts it from every offset of the L5 pilot, E1-C and L5 data codes at 25 dB-Hz (see the known issues)
   * - R4
     - T and q_a drive each other, so a channel near a row boundary
       alternates T every interval.
     - medium
     - A row changes only when q_a passes the boundary by a programmable
       hysteresis factor.
     - ``gain_qa_rows``: at 28.5 dB-Hz under 98 m/s^3 with the Table III rows, T holds at 4 epochs with the default hysteresis and alternates between 4 and 2 without it, and a built boundary case does the same
   * - R5
     - A dump record did not fit in 64 bytes with its sample index.
     - medium
     - 128-byte records written as 16-beat bursts.
     - ``meas_records`` and ``top_dump_records`` (every field against the model)
   * - R6
     - At 1/(2T) the two-quadrant phase discriminator holds a 180 degree
       false lock that an FLL on consecutive epochs cannot see.
     - high
     - Half-interval FLL samples as in R1, under which the false lock reads
       90 degrees and is pulled out.
     - ``tracking_false_lock``
   * - R7
     - A new T taken at any interval boundary sums across a bit edge.
     - high
     - An epoch count phased to the bit or secondary edge, and a new T starts
       only where that count is a multiple of both the period and the new T.
     - ``tracking_t_change`` and ``loop_tchange``, with the no-straddle assertion
   * - R8
     - Gain sets computed before a restart or fallback landed afterwards,
       and context RAMs were read before any write.
     - high
     - Requests and sets carry generation, mode and T. Mismatches are
       dropped, and a start writes the initial contexts. A gain-unit set
       waits in the channel's pending slot with the generation and
       mode-machine state it was made for, and the loop engine takes it only
       at a boundary where its T may start and while both still match.
     - ``loop_tchange``, ``loop_restart_set`` and ``tracking_restart`` for the fixed gain sets. ``gain_restart`` covers a restart, a stop and a restart status during a solve on the gain unit alone, and ``tracking_restart_solve`` a restart during a Kalman solve inside tracking. ``tracking_adaptive`` and ``tracking_adaptive_pilot`` run the gain-unit path without checking its drops
   * - R9
     - Enabling aiding stepped the NCO by the whole Doppler until the next
       update.
     - high
     - The bank folds the aiding term into or out of the loop word on one
       sample, and updates made under the other aiding state are dropped.
     - ``top_aid_idle`` and ``top_aid_toggle`` (folds on one sample against the model, the
       stale update at a disable fold) and ``top_aid_boost`` at the top level.
       ``tracking_aiding`` covers the loop engine rebase.
       ``tracking_aid_toggle_515`` switches aiding from the source on and
       off under a 515 Hz/s ramp inside tracking, with a plant that folds as
       the bank must, and checks phase, slips, the totals at each fold and
       the dropped updates. ``tracking_aid_toggle_t20`` makes the same
       switches inside 20 ms intervals
   * - R10
     - Re-entry to the PLL at the start-up values cannot hold a weak signal.
     - medium
     - Start-up values apply only after a start or handover. Re-entry uses
       T_opt and BN_opt for the current C/N0 and its threshold.
     - ``lock_modes`` and ``lock_mode_timeout`` cover the mode machine alone (re-entry gated on ``REENTRY_CN0``, sync kept). ``tracking_reentry`` covers a re-entry with host-given gains. Inside tracking, ``tracking_cn0_dip`` runs the dip and recovery through ``Reentry``, and ``tracking_reentry_hold`` a re-entry at 40 dB-Hz that must not fall back again (see the known issues)
   * - R11
     - The jerk target and the 3% bandwidth check cannot both hold at
       BN T = 0.36.
     - high
     - The jerk target is measured at T = 1 ms with corrected gains, the
       20 ms figure is reported only, and BN T is clamped.
     - ``tracking_jerk_1ms`` (pass), ``tracking_jerk_20ms`` (reported) and ``tracking_bandwidth``
   * - R12
     - A C/N0 estimator on bit-aligned sums cannot reach 1 dB at 25 dB-Hz
       within 1 s.
     - high
     - An estimator that needs no bit sync (see also S1).
     - ``lock_cn0_stats`` and ``lock_cn0_stats_seed2`` (64 channels per kind and level, 95% within 1 dB), ``lock_cn0``, ``lock_cn0_presync`` and ``lock_cn0_step`` on the lock unit alone, in both simulators. ``tracking_cn0_target`` inside tracking, and ``top_cn0_weak`` from the front-end model to the measurement records (see the known issues)
   * - R13
     - 64 aligned dump records arrive at twice the bus rate and a small
       buffer dropped about 22 of them each epoch.
     - medium
     - A 64-record, 256-bit-wide buffer RAM and eight outstanding bursts.
     - ``meas_dump_burst`` (64 dump records in 256 cycles with memory stalled), ``compact_records`` (the compact record FIFO filled to 64 records, then overrun with the drops counted)
   * - R14
     - Cold Riccati solves for 64 channels take over a million cycles, and
       the compressed-time plant hid it.
     - medium
     - Warm start, a C/N0 change threshold, all 64 requests within one
       epoch, and the plant holds a channel's next epoch for its gain set.
     - ``gain_budget`` times 64 simultaneous requests against one epoch (cold and warm Kalman sets, PIF sets). The adaptive tracking tests hold a channel's next epoch until its requested set has landed
   * - R15
     - A write-back of an old generation overwrote the initial context of a
       restarted channel.
     - medium
     - The generation lives in every context row and travels with every
       item, and a mismatching write-back is dropped. A start that waits
       for the loop engine takes the channel's generation when it enters, so
       a later restart replaces it and a stop cancels it.
     - ``loop_restart`` (every cycle 0 to 79 after a dump), ``tracking_restart`` and ``loop_cmd_burst`` (a restart and a stop of channels whose starts still wait)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - S1
     - A 45 dB-Hz E1 channel before secondary sync: products of consecutive
       epoch prompts average to 1/25 of the signal power (zero on the L5
       pilot), so the channel never enters the PLL and is stopped as lost.
     - high
     - Where a symbol lasts one epoch, or before secondary sync, the
       estimator multiplies the two half-epoch prompts of one epoch.
     - ``tracking_cn0_target`` runs E1 data, the E1 pilot before secondary sync and the L5 pilot inside tracking. ``lock_cn0_stats``, ``lock_cn0_stats_seed2``, ``lock_cn0`` and ``lock_cn0_presync`` on the lock unit alone, and ``tracking_sec_sync`` (every offset of the three secondary codes at 25 dB-Hz) with ``tracking_sec_sync_host`` (see the known issues). The rule is in the specification
   * - S2
     - GPS C/A at T = 40 ms with a 25 Hz error: each bit is wiped by its own
       sign, the two halves of T become equal and the FLL reads zero, so
       the channel claims lock 4.8 m/s off.
     - high
     - For data components with T above one bit, cross and dot are formed
       between the halves of each bit and summed over T before ATAN2.
     - ``tracking_reentry`` (GPS C/A, T = 40 ms, 25 Hz off after bit sync)
   * - S3
     - A ring filled completely has equal pointers, which also mean empty,
       so delivery stops or unread records are overwritten.
     - high
     - The ring is full when the next record would make the pointers
       equal, so one record slot always stays free.
     - ``meas_ring_full`` (31 of 32 slots used, then delivery resumes) and ``top_ring_full``
   * - S4
     - Enabling aiding at 515 Hz/s doubles the NCO rate, because only the
       frequency is folded, and a 3-state loop slips within 31 ms.
     - high
     - The aiding rate is folded into or out of the loop rate word on the
       same sample, carried in the dumps, and the loop rebases its rate
       state.
     - ``top_aid_toggle`` (aiding on and off on a 515 Hz/s ramp with the PLL at 1,000 Hz,
       no NCO step at either fold, no slip) at the top level.
       ``tracking_aid_rate_only`` (a pure rate term on a 515 Hz/s ramp) and
       ``tracking_aid_toggle_515`` check the rate rebase inside tracking,
       and ``tracking_aid_boost`` aided tracking under 98 m/s^3 with q_a
       from the aided jerk. ``tracking_aid_open_loop`` checks the rate word
       followed through switches while the loop is open
   * - S5
     - Zero aided jerk gives q_a = 0, the third Kalman gain decays to zero
       and a later rate error leaves a 20 degree standing phase error.
     - medium
     - q_a is clamped to a programmable nonzero minimum.
     - ``gain_qa_rows`` (q_a at the floor with zero jerk, and a floor below 2^-24 used as 2^-24)
   * - S6
     - With a nonzero L1 IF the acquisition resampler attenuates or cancels
       the carrier before the snapshot.
     - high
     - A mixer at the programmed L1 IF ahead of the resampler.
     - ``top_acq_if0``, ``top_acq_if1m`` and ``top_acq_if2m`` (a GPS C/A
       satellite acquired at an L1 IF of 0, 1 MHz and 2.046 MHz), and
       ``acq_capture`` (snapshot words at the same IFs against the model)

Code review
-----------

A read of the landed RTL and testbench found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - C1
     - Channel control held the configuration of all 64 channels in flops
       and sent it whole to the eight banks, which multiplexed it again by
       slot in every stage, and to tracking. With the start parameters that
       was about 45,000 bits, and channel control alone synthesized to
       about 174,000 cells (``make synth``). The bus crossed the chip and
       ruled out a unit-by-unit layout.
     - medium
     - Each bank keeps its channels' configuration (``lgn_bank_cfg``),
       written and read back by channel control one register word at a
       time over a configuration port. A pass reads it once and carries it
       down the pipeline. Dumps carry the record enable and measurement
       shadows the very-early spacing. Channel control keeps per channel
       the start parameters and the fields a start sends to tracking. The
       configuration bits moved rather than went away, and the pass
       registers add about 2,000, so the full build is not smaller:
       1,064,866 cells, 282,243 of them registers, against 1,056,647 and
       276,880 before (``make synth``). Tracking keeps the band and the two secondary lengths that a start
       carries in its own per-channel rows.
     - Every bank test writes and reads back the configuration over the
       port, ``chan_regs``, ``chan_lock``, the top-level list, and every tracking test
   * - C2
     - 64 start commands in a burst overflowed the loop engine's start
       queue, and stops of lost channels and handover restarts can meet
       host commands at any rate.
     - high
     - Tracking takes a command every cycle. A start sets per-channel
       pending bits and keeps its values in a per-channel store, and
       round-robin pickers hand the starts to the sum and estimator rows.
     - ``tracking_command_burst`` and ``loop_cmd_burst`` (commands on consecutive cycles), with an assertion that every pending start enters within 4 N + 8 cycles
   * - C3
     - A host ``SEC_CORRECT`` within the last 70 samples of an epoch left
       that epoch's dump with the secondary bit of the old index, because
       the word of the new index had not been read by the dump.
     - high
     - The bank keeps a host correction in the context and adds it at the
       next prompt epoch boundary, with the increment, so the word of the
       new index has a whole epoch to arrive.
     - ``bank_sec_correct_edge`` (a correction on each of the last 80
       samples, with a slow code RAM, fails on the previous RTL),
       ``top_cmd_epoch_edge``
   * - C4
     - A ``START`` of a channel whose ``CFG`` or ``CODE_LEN`` still held its
       reset value was accepted, and the channel then ran with spacings or
       a code length outside the specification.
     - medium
     - Channel control keeps a written flag for ``CFG`` and ``CODE_LEN`` and
       refuses such a ``START`` with SLVERR. It issues no command and keeps
       the generation.
     - ``chan_start_refused``
   * - C5
     - A register access to a unit that never raises ``rsp.ready`` holds the
       AXI4-Lite slave, and every later access, forever.
     - high
     - Every unit must answer within 64 cycles of its request, as the
       interface specification states. The shared register sequencer and
       each bus slave (AXI4-Lite and APB) carry a concurrent assertion on
       that bound. Tracking passes each of its six regions to its own unit, and an
       address outside them answers SLVERR in the next cycle.
     - ``regs_random`` (some unit answers come exactly at the bound; a run
       with answers one cycle late was seen to fail both assertions) and
       every test with a register access, and ``loop_regs``
   * - C6
     - ``lgn_epoch_sum`` had about 720 lines of logic and ``lgn_corr_bank``
       about 660, past the limit of about 600, and both grow with every
       feature.
     - low
     - Stages 1 and 2 of the pass are modules of their own
       (``lgn_bank_stage1``, ``lgn_bank_stage2``), with packed pass
       registers between them. ``lgn_corr_bank`` keeps 450 lines of logic. The FLL stages of the epoch sums are ``lgn_sum_fll``.
     - The bank, host and top-level lists give the same checks before and
       after the split. The tracking and loop lists are unchanged, and the equivalence
       proof of the ``lgn_epoch_sum`` netlist passes
   * - C7
     - CI ran past its ten-minute aim, because the Verilator build of the
       top-level testbench spent over ten minutes in one C++ compile on
       one core. Every test task was inlined into one function of about
       69,000 lines.
     - medium
     - Every top-level test runs in a process of its own, so it becomes a
       function of its own, and the test runner has Verilator split long
       model functions over many C++ files that compile on all test jobs.
       The C++ compiler options are unchanged. Built alone with ``time``,
       the model took 13 min 58 s (726 s of CPU, four jobs) before and
       3 min 30 s (258 s of CPU, two jobs) after, on a shared machine. The
       tracking testbench got the same process per test, and its model
       build fell from over 11 minutes to 1 min 20 s. A clean run of the
       whole CI took 16 min 42 s on eight cores, with the acquisition
       engine, gain and lock units and their tests added, so the
       ten-minute aim is still missed.
     - ``make test-verilator`` (top, bank and host lists pass)
   * - C8
     - The bit count was stepped by the epoch difference of consecutive
       dumps, so a loss of a bit period or more of dumps shifted the bit
       edges for good.
     - high
     - The count is the remainder of each dump's epoch field, extended past
       its wrap, by the bit period.
     - ``loop_gap_long`` (losses of 20, 25 and 47 epochs and a wrap of the epoch field)

Aiding and handover review
--------------------------

The specification of the aiding port and the handover was reviewed against
the requirements and the plan by a reviewer who had no part in it and read
no RTL. The rows below are the faults it showed with a worked case.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - A1
     - An aided channel at the lowest q_a level takes a record with ON
       clear while ``GAIN_JERK`` holds 98 m/s^3. No trigger queues a solve,
       so it keeps its narrow loop (BN = 6 Hz) and the ignition jerk gives
       about 414 degrees of steady-state error.
     - high
     - A change of ``aid_on`` between consecutive status words of a channel
       queues a level check, in both directions.
     - ``gain_aid_switch``
   * - A2
     - A record moves the aiding rate inside the interval of an aiding
       switch at ``T`` = 20 ms. The estimator rebases with the terms of the
       previous interval's last dump, so the NCO rate steps by the record's
       change (51.5 Hz/s at 10 Hz records in boost, a 55 degree transient
       at BN = 10 Hz).
     - medium
     - Not fixed. A per-channel fold accumulator in the bank, reported in
       every dump, would make the rebase exact. Listed in
       :doc:`known_issues`
     - ``tracking_aid_toggle_t20`` runs switches inside 20 ms intervals
       without a record between them
   * - A3
     - A handover during the secondary search takes the epoch phase from
       the bank's sync flag, which the first slip sets, or from host bit
       sync with a period of one epoch, and starts the L5 secondary code up
       to 24 epochs off.
     - medium
     - The phase comes from a secondary index only when the sync view shows
       the lock unit's declaration, and from bit sync only with a period
       of two epochs or more. Otherwise the target's own ``SEC_INDEX`` is
       used.
     - ``chan_handover``, ``tracking_sync_view``, ``top_handover``
   * - A4
     - A source in PullIn or Lost is running but not tracking, and its
       handover starts the target up to 5 L5 chips off.
     - medium
     - A handover is refused at the capture unless the sync view shows
       phase lock without false lock.
     - ``chan_handover_refused``, ``tracking_sync_view``,
       ``top_handover_refused``
   * - A5
     - The specification promised an on-time start for any offset of 32
       samples, but a target with secondary codes waits for its code RAM
       words, up to about 600 cycles under load.
     - medium
     - The minimum offset is stated as 128 samples for targets that read
       the code RAM.
     - Not covered: no test runs a handover at the minimum offset under
       full code RAM load (listed)
   * - A6
     - Aiding switched in the 80 samples before an update that carries a
       secondary-sync declaration drops the update, and with it the
       declaration, for good.
     - medium
     - An update dropped for its aiding state drops only its loop terms and
       code word. Its secondary corrections still apply.
     - ``bank_aid_update_drop``
   * - A7
     - The capture gives the source's epoch start to one sample, so the
       target starts up to 0.21 L5 chip off the code.
     - low
     - Not fixed. The DLL pulls it in. Listed in :doc:`known_issues`
     - ``top_handover`` (0.15 chip at the start)
   * - A8
     - Software that polls a channel's ``STATUS`` could hold off aiding
       decisions of every channel and backpressure the aiding stream.
     - low
     - A waiting record goes before the next channel-block access, so it
       is decided within 15 cycles of its beat under any register traffic.
     - ``chan_aid_timing``
   * - A9
     - Cases left open: a record for a target between the handover write
       and its start, a source ``START`` after the capture, the L5 epoch
       that the secondary skip counts from, the range of the aiding term,
       and which sync flag allows pilot ``T`` above one epoch.
     - low
     - Each is stated in the specification (aiding, channel and tracking
       sections).
     - ``chan_handover_cancel``, ``chan_aid``

Lock and mode rework
--------------------

After the first implementation of adaptive operation failed at weak signals
and on re-entry, the lock and mode part of the plan was rewritten and
reviewed again against the requirements. These rows are the faults that
review showed.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - L1
     - One phase-lock threshold cannot serve every C/N0·T. A 30 dB-Hz
       start at ``T`` = 1 ms and 50 Hz reads 0.43 in perfect lock, a
       27 dB-Hz start 0.22, and a slipping 25 dB-Hz loop at 20 ms reads
       0.50, and a weak start could stay in start-up.
     - high
     - The detector subtracts the meter's noise from its power term and so
       measures cos 2 phi. Start-up has its own time-out into Fallback, and
       below ``GAIN_START_CN0`` it runs the gain unit's ``T`` and ``BN``.
     - ``lock_pld_noise``, ``lock_mode_timeout``, ``tracking_weak_start``
       (25, 27 and 30 dB-Hz), ``tracking_weak_slip``,
       ``tracking_weak_adaptive`` (the last four fail, see the known issues)
   * - L2
     - Fallback's FLL on the longest halves that sync allows aliases. With
       100 ms halves the FLL sees only ±5 Hz, while a 515 Hz/s ramp moves
       51 Hz per half after a loss of lock.
     - high
     - Fallback halves are capped by ``GAIN_FALLBACK_HALF`` (10 ms), and
       the meter uses per-epoch terms in FLL modes.
     - ``tracking_ramp_515_pilot`` (fails, see the known issues),
       ``loop_fll_long``, ``tracking_ramp_515``
   * - L3
     - "Every channel within 1 dB" at 25 dB-Hz cannot be met by any
       estimator: even with a perfect noise estimate some channels in a
       hundred miss 1 dB.
     - high
     - The 1 dB figure is tested as a confidence level: 95% of 64 channels
       per kind and level, with mean, RMS and worst error reported. The
       meter uses both components and the in-phase prompt under lock.
     - ``lock_cn0_stats``, ``lock_cn0_stats_seed2`` (both miss at 25 dB-Hz,
       see the known issues), ``tracking_cn0_target``, ``top_cn0_weak``
   * - L4
     - The closed-form one-state FLL bandwidth of the adaptive paper's
       Appendix A has a sign error (0.83 against the true 0.52 at b = 1,
       unstable above b = 5.9), and the true optimum is far too narrow for
       pull-in.
     - high
     - Ferrari's root of the corrected quartic, and a pull-in bandwidth
       table indexed by C/N0.
     - ``gain_checks_alpha`` (501 values of b against a bisection root),
       ``tracking_weak_start``
   * - L5
     - A wrong secondary offset or bit phase was kept for ever, so the
       channel cycled through Fallback or was lost until the host
       restarted it.
     - medium
     - Both syncs stay under watch and are cleared (``SyncClear``) when
       another offset or bin wins or after ``REENTRY_FAILS`` failed
       re-entries.
     - ``tracking_sec_wrong_offset``, ``tracking_bit_wrong_phase``,
       ``lock_bit_watch``

Entry-loop rule review
----------------------

The lock and mode part of the plan was rewritten once more around one test
that sizes every loop from its predicted error, after the first rework
still failed weak starts, re-entry at 30 dB-Hz and the top-level adaptive
run. One reviewer worked cases through the rewrite with a small Monte Carlo
model of its own. The rules below are now chosen on the reference model's
campaigns (``make campaign``, tables in the lock unit's design notes). The
RTL carries them since this release: the gain unit's hold test, entry
search, FLL and assist tests and forced assist, and the lock unit's hold
state, presence test and claim margin. Every adaptive tracking test checks
the RTL in lock step against the model, and the RTL tests that still fail
are in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - L6
     - The rule-of-thumb jitter test admits one-epoch PLLs that cannot hold.
       GPS C/A at 25, 27 and 30 dB-Hz before bit sync gets third-order
       loops of 8.4, 17.2 and 45.7 Hz, which held 5 s in almost no seed
       even when started on the exact frequency, so a 27 dB-Hz channel
       cycles between entry and Fallback.
     - critical
     - The hold test also needs C/N0·T above a floor per loop order. Weak
       starts stay FLL-only, coasting where the one-epoch FLL fails, until
       bit or secondary sync allows a longer ``T``.
     - Start and entry-loop campaigns of ``make campaign`` (100 seeds a
       cell). In the RTL ``gain_checks_hold`` and ``lock_hold_gate`` for
       the rule, and ``tracking_scen_weak_ca_s1`` to ``_s3``,
       ``tracking_scen_weak_pilot_s1`` to ``_s3``, ``tracking_weak_start``,
       ``tracking_sec_sync`` and ``tracking_weak_adaptive`` for the
       scenarios (see the known issues)
   * - L7
     - A 180° false lock at one epoch is never corrected. The two-quadrant
       PLL 500 Hz off held for 5 s in almost every seed at 35 and 38 dB-Hz,
       the noise-corrected detector read about 0.94 and the assist rule
       kept the FLL at zero.
     - critical
     - A false lock, and a start, block phase-lock claims for ``2^Cf``
       intervals, and strong false lock ends a host channel's claim. Under
       strong false lock an adaptive channel steps its frequency by
       ``1/(2T)`` toward the signal (C25). The forced assist of the first
       fix is kept behind ``fl_assist``, off at reset.
     - ``make campaign CAMPAIGNS="flfix flfixlate" SEEDS=100`` and
       ``CAMPAIGNS=ruleclaim`` (300 trials for the claim rate). In the RTL
       ``lock_false_lock``, ``lock_detectors``, ``lock_claim_margin`` and
       ``gain_checks_presence`` for the rule, and
       ``tracking_scen_false_lock_t1_s1`` to ``_t20_s3``,
       ``tracking_scen_claims_s1`` to ``_s3``, ``tracking_false_lock_mode``
       and ``tracking_weak_slip`` for the scenarios (see the known issues)
   * - L8
     - A 0.7 s fade to 15 dB-Hz lost a third of the channels, because the
       Fallback FLL ran on noise while the meter lagged, and re-entries in
       the fade counted toward clearing a good sync.
     - high
     - A fast signal-presence test drives coasting and re-entry, the FLL
       gain is zero while the signal is absent, and failed re-entries count
       toward the sync clear only while it is present.
     - Re-entry and dip campaigns of ``make campaign``. In the RTL
       ``lock_presence``, ``lock_presence_modes`` and
       ``gain_checks_presence`` for the rule, and ``tracking_cn0_dip`` and
       ``tracking_scen_events_s1`` to ``_s3`` for the scenarios (see the
       known issues)
   * - L9
     - Under boost-phase jerk no entry set passes at the ``T`` that sync
       allows (about 15° from the jerk alone at 20 ms), so the channel
       would stay in Fallback for the whole boost.
     - high
     - The entry set takes ``T`` and ``BN`` together, the longest
       sync-legal ``T`` with a passing ``BN``, searched again whenever q_a
       changes.
     - Jerk campaign of ``make campaign``, in which the reference model
       still loses every channel (see the known issues). The entry search
       over ``T`` and q_a in ``gain_checks_hold``. No RTL scenario test
   * - L10
     - Twenty seeds cannot choose between rules, and a model that adopts
       the RTL's choice near a threshold takes an expected value from the
       design.
     - high
     - Options are compared on paired seeds, screened on 20 and decided on
       at least 100 per level, with 300 trials for any rate at 1% or below
       and Clopper-Pearson intervals. Near a threshold the model accepts
       either admissible outcome of the RTL and follows it.
     - ``make campaign`` and the campaign tables of the lock unit's design
       notes. The lock-step check (``dv/tracking/trk_lockstep_pkg.sv``) in
       every adaptive tracking test

Review of the closure landing
-----------------------------

A read of the RTL, the tests and the known issues after the closure
landing found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - C9
     - The loop engine sent an interval observation a cycle after it
       checked the channel's generation, so a stop or start in that cycle
       let an observation of the ended generation leave, and only the lock
       unit's own check dropped it.
     - medium
     - Every output of the loop engine is checked against the generation
       of the cycle it leaves in, and a start or stop of its channel in
       that cycle withholds it. The lock and gain units have generation
       checkers of their own, bound in their testbenches.
     - ``loop_send_cycle``, ``lock_gen_flight``,
       ``gain_checks_restart_points``, with ``lgn_loop_gen_props``,
       ``lgn_lock_gen_props`` and ``lgn_gain_gen_props`` in simulation
   * - C10
     - The sync view can be one epoch-field wrap behind when the captured
       epoch field reads 0 or 1, which puts a handover's bit phase off by
       ``65536 mod Pb`` (16 epochs for GPS C/A). Only a rule in the known
       issues kept channel control from it.
     - medium
     - Channel control never starts a handover from a capture at epoch 0
       or 1 and captures the next epoch instead, as the specification now
       says, with the assertion ``a_start_after_wrap``.
     - ``chan_handover_wrap`` (epochs 65,534 to 2 with bit and secondary
       sync)
   * - C11
     - A pilot in host operation never applied the secondary offset that
       the lock unit found, and its search ran until the host corrected the
       code.
     - medium
     - The sync events act in host operation as in adaptive operation, and
       the sync view's secondary sync is the lock unit's declaration in
       both.
     - ``lock_sec_host_declare``, ``tracking_host_sec_sync``,
       ``tracking_sync_view``
   * - C12
     - Warm Kalman solves of quiet channels at high C/N0 took up to the
       iteration limit, so ``GAIN_LIMIT`` fired in normal operation.
     - medium
     - Every Kalman set is solved by the doubling recursion from zero,
       which takes at most 15 steps for three states, and the covariance
       RAM is gone.
     - ``gain_checks_sweep``, ``gain_checks_budget``,
       ``tracking_gain_limit_normal``
   * - C13
     - ``LOCK_CFG.BOTH`` reset to the one-component meter, while the C/N0
       figures were measured with both components.
     - low
     - The meter uses both components of a channel started with both
       sources on, unless ``LOCK_CFG.ONE`` is set.
     - ``lock_cn0_components``, ``tracking_cn0_target`` from the reset
       value
   * - C14
     - Each bank's dump FIFO held eight dumps in flops, about 47,000
       registers over the eight banks.
     - low
     - The FIFOs sit in 1R1W register files behind the RAM wrapper, with a
       one-dump bypass so the arbiter sees the same head in the same cycle.
     - ``ram_1r1w``, the dump arbiter tests and proofs, ``make synth
       TOP=lgn_dump_arb`` for the area
   * - C15
     - Two cover points of the test plan were excluded because no test
       reached them.
     - low
     - Tests were written and the exclusions removed.
     - ``acq_saturation``, ``loop_all_pending``
   * - C16
     - ``lgn_lock_epoch.sv`` and ``lgn_chan_ctrl.sv`` were past the split
       at about 600 lines of logic.
     - low
     - Both are split along their functions (C/N0 terms, window sums,
       bit-sync histogram and secondary search; record store, access
       decoder and command issue).
     - The lock, host and aiding unit lists, unchanged
   * - C17
     - ``top_cn0_weak`` read the C/A record 1.5 dB low after 1 s, and the
       cause was not known.
     - medium
     - The truth is now the C/N0 after the quantizer (0.09 dB below the
       input). A 300-seed study of the same signal chain puts an exact
       meter within 1 dB in about 92% of seeds, and in the test's own noise
       the sums read 0.88 dB low. The remaining 0.5 dB, between the
       record and the meter's own inputs, is not explained (see the known
       issues).
     - ``top_cn0_weak`` with its check against the sums of its own dumps
       (fails), ``dv/top/cn0_spread.py``

Review of the laid-out release
------------------------------

A read of the RTL, the constraints and the tests after the units were laid
out found the faults below. Each RTL fault has a test that fails on the
RTL before its fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - C18
     - A write of 0xFFFF_FFFF to a slope word of ``GAIN_COEF`` read back
       0x00FF_FFFF, where the field is [15:0]. The sequencer used only
       [15:0], so the values in use were right.
     - low
     - Slope words keep [15:0] and read the rest as zero.
     - ``top_host_gain_coef``
   * - C19
     - Two strobes in consecutive cycles added both samples' updates to
       the DC estimate, so it left the range of ``x * 2^16`` (22 x 2^16
       after -8 and two samples of +7) and ``a_dc_range`` fired.
     - medium
     - The update of the second sample replaces that of the first. The
       rule is stated in the DC removal paragraph.
     - ``input_cond_dc_close``, ``input_cond_dc_random``, ``input_cond``
   * - C20
     - An adaptive channel on a data component with one-epoch symbols
       (``Pb`` of 0 or 1) never left PullIn. The gain unit asked for
       ``T`` = 20 and tracking dropped every such set, because the
       component never has bit sync.
     - high
     - The gain unit fits ``T`` to one epoch on a data component whose bit
       period is below 2. A pilot of period 1 keeps the requested ``T``.
     - ``tracking_data_one_epoch_pb0``, ``tracking_data_one_epoch_pb1``,
       ``gain_modes``, ``gain_random``
   * - C21
     - Under a 180-degree false lock at ``T`` = 1 the halves of each epoch
       are 90 degrees apart and consecutive prompts alternate in sign, so
       the C/N0 meter collapsed and took every loop with it, and the forced
       assist's FLL test on half-epoch spacing gave no bandwidth below
       about 43 dB-Hz. The channel ended Lost with a strong signal.
     - high
     - Under strong false lock the forced assist's FLL test spaced its
       halves by at least the fallback half. That assist is now off at
       reset and the false-lock step of C25 ends the lock instead, so the
       meter is left as it is under false lock.
     - ``tracking_false_lock_step_t1``, ``tracking_false_lock_step_t1_late``,
       ``tracking_false_lock_step_t4``, ``tracking_false_lock_step_t20``,
       ``make campaign CAMPAIGNS=flfix SEEDS=100``
   * - C22
     - The layout's hold margin was 20 ps with no derate, and every output
       had a minimum delay of +20 ps, a hold credit, so a wire between two
       units was signed off with no margin at all.
     - medium
     - 50 ps of hold uncertainty, and every output held 70 ps past its
       edge (the margin plus the neighbour's 20 ps input budget).
     - ``make pnr``, ``make equiv-routed``
   * - C23
     - The register slave was laid out and proved with ``HasAcq`` = 0,
       while the full build sets 1, so its paths to the acquisition engine
       were in no layout.
     - medium
     - The layout unit and the equivalence proof take ``HasAcq`` = 1.
     - ``make pnr UNIT=regs``, ``make equiv-routed UNIT=regs``
   * - C24
     - The two host sets behind the jerk figure were exempt from the
       bandwidth check and measured +3.75% (1 ms) and +287% (20 ms).
     - medium
     - Every programmed set is checked. The jerk sets are designed as the
       other host sets are, and the bandwidth correction runs until each
       loop is within 0.5% of its aim.
     - ``tracking_bandwidth``, ``tracking_jerk_1ms``, ``tracking_jerk_20ms``
   * - C25
     - At ``T`` = 1 a strong GPS C/A data channel without bit sync in a
       180-degree false lock ended in Fallback with no loop and C/N0 0, then
       Lost. The meter collapses under such a lock, the forced assist moved
       the NCO too little before the channel fell back (on 150-sample epochs
       it hardly moved it at all, and with the ``FALSE_LOCK`` filter shift
       of 8 it lost the claim before the strong flag came), and the fallback
       FLL test then passed no bandwidth. In the model 50 of 99 such
       channels were lost with the lock starting at 1.06 s and a shift of 8.
     - high
     - The interval that sets strong false lock in an adaptive channel
       asks the loop engine for a frequency step of half a cycle per
       interval toward the signal, restarts the false-lock filter and
       blocks claims for ``2^Cf`` intervals. The step is within ``2^-17``
       of half a cycle over the interval's samples, so it leaves no
       residual on short epochs. The forced assist
       (``GAIN_ASSIST_TEST.fl_assist``) is off at reset. Chosen on
       paired-seed campaigns of the model against the forced assist with
       and without the step.
     - ``tracking_false_lock_step_t1``, ``_t1_late``, ``_t4``, ``_t20``,
       ``_t1_50ms``, ``_t1_300ms``, ``_t1_1s``, ``_t1_2300ms``,
       ``_t1_reset`` and ``_l5_pilot``; ``top_false_lock_step_early``,
       ``_300``, ``_1000``, ``_reset_modes`` and ``_values`` (see the known
       issues); ``lock_false_lock_step`` and ``loop_false_lock_step`` for
       the unit rules. ``make campaign CAMPAIGNS="flfix flfixlate
       flfixwide" SEEDS=100`` and ``CAMPAIGNS=flfixclaim`` (300 seeds).
