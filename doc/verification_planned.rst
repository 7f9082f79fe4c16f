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
   * - ``top_aiding_rate_fold``
     - A 3-state loop at 18 Hz tracking 515 Hz/s. Aiding is enabled with the
       correct Doppler and rate, then disabled. Carrier phase and frequency
       stay continuous, the NCO rate stays 515 Hz/s on both sample
       boundaries and no cycle slips.
     - The front end's true phase

The planned C/N0, q_a floor and acquisition IF tests were replaced by the
tests of the built units: ``tracking_cn0_target``, ``lock_cn0``,
``lock_cn0_presync`` and ``lock_cn0_stats`` for the C/N0 rules,
``gain_qa_rows`` for the q_a floor, and ``top_acq_if1m``, ``top_acq_if2m``
and ``top_acq_if0`` for the acquisition IF mixer.
