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
     - Not covered: the handover is not built yet
   * - R3
     - The result of secondary-code sync could not reach the bank, so pilot
       T stayed at one epoch.
     - high
     - NCO updates and a host command carry a secondary-index correction
       applied at a known sample, and dumps carry index, bit and sync flag.
     - ``bank_sec_correct`` and ``top_sec_correct`` cover the correction path. The sync search of the lock unit is not built yet
   * - R4
     - T and q_a drive each other, so a channel near a row boundary
       alternates T every interval.
     - medium
     - A row changes only when q_a passes the boundary by a programmable
       hysteresis factor.
     - Not covered: the gain unit is not built yet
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
       dropped, and a start writes the initial contexts.
     - ``loop_tchange``, ``loop_restart_set`` and ``tracking_restart`` for the fixed gain sets. The gain unit is not built yet
   * - R9
     - Enabling aiding stepped the NCO by the whole Doppler until the next
       update.
     - high
     - The bank folds the aiding term into or out of the loop word on one
       sample, and updates made under the other aiding state are dropped.
     - Not covered: the bank side of aiding is not built yet. ``tracking_aiding`` covers the loop engine rebase
   * - R10
     - Re-entry to the PLL at the start-up values cannot hold a weak signal.
     - medium
     - Start-up values apply only after a start or handover. Re-entry uses
       T_opt and BN_opt for the current C/N0 and its threshold.
     - Not covered: the mode machine is not built yet. ``tracking_reentry`` covers a re-entry with host-given gains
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
     - Not covered: the C/N0 estimator is not built yet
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
     - Not covered: the gain unit is not built yet
   * - R15
     - A write-back of an old generation overwrote the initial context of a
       restarted channel.
     - medium
     - The generation lives in every context row and travels with every
       item, and a mismatching write-back is dropped.
     - ``loop_restart`` (every cycle 0 to 79 after a dump) and ``tracking_restart``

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
     - Not covered: the C/N0 estimator is not built yet. The rule is in the specification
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
     - Not covered: the aiding unit is not built yet. The rule is in the specification
   * - S5
     - Zero aided jerk gives q_a = 0, the third Kalman gain decays to zero
       and a later rate error leaves a 20 degree standing phase error.
     - medium
     - q_a is clamped to a programmable nonzero minimum.
     - Not covered: the gain unit is not built yet. The rule is in the specification
   * - S6
     - With a nonzero L1 IF the acquisition resampler attenuates or cancels
       the carrier before the snapshot.
     - high
     - A mixer at the programmed L1 IF ahead of the resampler.
     - ``top_acq_if0``, ``top_acq_if1m`` and ``top_acq_if2m`` (a GPS C/A
       satellite acquired at an L1 IF of 0, 1 MHz and 2.046 MHz), and
       ``acq_capture`` (snapshot words at the same IFs against the model)
