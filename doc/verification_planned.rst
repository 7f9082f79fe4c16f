Planned tests
=============

These tests belong to units that are not built yet. Each settles a case of
the design review, and its rule is already in the specification (see "Rules
for units not built yet" in the interface specification).

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus and check
     - Against
   * - ``tracking_cn0_e1_unsync``
     - A 45 dB-Hz E1 channel from acquisition with no secondary sync, E1-B
       symbols changing every epoch. The C/N0 estimate is within 1 dB of
       truth after 1 s and the channel enters the PLL. Repeated for the L5
       pilot before sync and for GPS C/A before bit sync.
     - The plant's C/N0
   * - ``tracking_cn0_range``
     - Data-only channels at 25, 30, 35, 40 and 45 dB-Hz with no bit sync
       given. Estimate within 1 dB after 1 s.
     - The plant's C/N0
   * - ``top_aiding_rate_fold``
     - A 3-state loop at 18 Hz tracking 515 Hz/s. Aiding is enabled with the
       correct Doppler and rate, then disabled. Carrier phase and frequency
       stay continuous, the NCO rate stays 515 Hz/s on both sample
       boundaries and no cycle slips.
     - The front end's true phase
   * - ``tracking_qa_floor``
     - Aiding on with a reported jerk of zero for 10 s, then an aided rate
       wrong by 5 Hz/s. The third Kalman gain stays above the floor set by
       the programmed minimum q_a and the standing phase error decays.
     - The reference model's Riccati recursion
   * - ``acq_nonzero_if``
     - L1 at an IF of 1.0, 2.046 and 4.092 MHz with the IF programmed. The
       peak is found at the true code phase and Doppler with the same
       peak-to-second ratio as at zero IF.
     - The front end's code phase and Doppler
