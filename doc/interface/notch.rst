Notch filters
~~~~~~~~~~~~~

Each band of the full build has two cascaded complex adaptive notch filters
between pulse blanking and re-quantization. Each filter is a two-pole notch
whose zero ``z`` is adapted by a normalized LMS step, so that the zero moves
onto the strongest narrow-band component of its input. The filter estimates
the tone that it would remove, ``t``, and the power of that estimate,
``P_t``. When ``P_t`` rises above a programmable threshold the filter locks,
and from then on the tone estimate is subtracted from the sample stream. The
frequency of the zero is reported in a register, and every lock and loss
raises the ``NOTCH`` interrupt source. The compact build has no notch
filters.

Arithmetic
^^^^^^^^^^

The input of the first filter is the blanked sample ``d`` of the chain
above (``dI`` and ``dQ``, LSB 1/16 of a raw LSB), taken as the complex value
``x = dI + j dQ``. All products below are exact and every shift is
arithmetic (``>>>`` rounds towards minus infinity). ``sat_w(v)`` clamps each
component of ``v`` to the ``w``-bit signed range, and ``|v|^2`` is
``re^2 + im^2``.

A filter holds its zero ``z`` (24-bit components, LSB 2^-22), the last AR
output ``s`` (20-bit components, LSB 1/16), the power averages ``P_s`` and
``P_t`` and its lock flag. All of them are zero after reset and while the
filter is disabled. With ``K`` = ``POLE``, ``M`` = ``STEP`` and ``L`` =
``AVG`` of the filter's ``NOTCH_CTRL``, each sample ``n`` runs these steps
in order, each one using the values left by the steps before it:

#. ``p = (z * s) >>> 22``, per component
#. ``t = sat_11(p >>> K)``, the tone estimate
#. ``a = sat_20(x + p - t)``, the AR output, which is ``x + (1 - 2^-K) p``
   before saturation
#. ``y = sat_10(x - t)``, the notch output
#. ``P_s = P_s + (|s|^2 >>> L) - (P_s >>> L)``
#. ``e = floor(log2(P_s))``, or 0 while ``P_s`` is 0
#. ``g = y * conj(s)``
#. ``c = sat_24(z + sat_25((g * 2^22) >>> (M + e)))``, the candidate zero
#. ``z = c`` if ``|c|^2 <= 2^44`` (that is ``|c| <= 1``), otherwise ``z``
   keeps its value
#. ``s = a``
#. ``P_t = P_t + (|t|^2 >>> L) - (P_t >>> L)``
#. Lock: an unlocked filter locks when ``P_t >= THRESH``, and a locked
   filter loses lock when ``P_t < floor(THRESH / 2)``.

The filter is the two-pole notch ``H(z) = (1 - z q^-1) / (1 - (1 - 2^-K) z
q^-1)``, with ``q^-1`` the one-sample delay. For a tone of amplitude ``A``
(in units of ``d``) well above the noise, ``z`` settles at ``exp(j 2 pi f /
fs)`` with a magnitude just below one and ``P_t`` settles near ``A^2``. So
``THRESH`` is the power of the weakest tone that should be removed, LSB
1/256 of a raw LSB squared. For example, a tone of 2 raw LSB amplitude gives
``P_t`` near 1,024. The notch is about ``fs 2^-K / pi`` wide at 3 dB (60 kHz
for the reset value ``K = 8``), ``2^M`` sets the adaptation time in samples,
and ``2^L`` the averaging time of the power estimates.

The second filter takes ``x2 = y1``, the notch output of the first filter,
whether the first filter is locked or not, so the two filters settle on
different tones. The sample that leaves the pair is

``out = sat_10(d - lock1 * t1 - lock2 * t2)``

where ``lock1`` and ``lock2`` are the lock flags as they were before the
sample (after sample ``n - 1``). An unlocked filter therefore leaves the
stream untouched, and with both filters unlocked ``out = d``.

A disabled filter has ``t = 0``, so it passes its input on unchanged. When
``EN`` is cleared the filter's state (``z``, ``s``, ``P_s``, ``P_t``, lock,
``FREQ``) returns to zero, without an event. When ``EN`` is set the filter
starts from that zero state.

Frequency report
^^^^^^^^^^^^^^^^

``NOTCH_FREQ`` holds ``arg(z) / 2 pi`` in cycles per sample, LSB 2^-20, as a
20-bit signed value (45.78 Hz at 48 Msps). A tone at ``f`` Hz in the sampled
band (IF included) reads about ``round(f * 2^20 / fs)`` once the filter has
settled. The report is taken from a snapshot of ``z`` at least once every 64
cycles. While ``|z|`` is at least 1/64 it is within 8 LSB of ``arg(z) / 2
pi`` for the snapshot, and it reads 0 while ``z`` is 0. Because each report
is a single snapshot, it carries the jitter of ``z`` itself, which grows as
the tone comes closer to the noise and shrinks with a larger ``STEP``.
Software that wants a steadier figure averages several reads.

Timing
^^^^^^

With the notch filters built, a sample leaves the conditioning chain
exactly 14 cycles after its strobe, in place of 6. That is one whole sample
period more, so the sample bus and the slot count keep the same phase
against the strobe in both builds, and a sample reaches the correlators one
period later. The notch arithmetic of
a sample is spread over eight cycles and shares four multipliers per filter,
so the filters need the strobe spacing of eight cycles. A sample whose strobe
comes less than eight cycles after the previous strobe passes both filters
unchanged and updates none of their state. The sample-timing error is raised
for it by the sample bus as usual.

Register writes take effect between samples. A sample whose notch steps have
started when the write lands may use the old value.

Registers
^^^^^^^^^

The registers of filter ``k`` (0 or 1) are at offset ``0x100 + 0x20 k`` in
the band's input-conditioning block, so the L1 filters start at 0x01100 and
0x01120 and the L5 filters at 0x01900 and 0x01920. In the compact build
these offsets answer SLVERR.

.. list-table::
   :header-rows: 1
   :widths: 9 16 8 9 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``NOTCH_CTRL``
     - RW
     - 0x8880
     - [0] ``EN``, [7:4] ``POLE`` ``K``, [11:8] ``STEP`` ``M``, [15:12]
       ``AVG`` ``L``
   * - 0x04
     - ``NOTCH_THRESH``
     - RW
     - 1024
     - [21:0] lock threshold on ``P_t``, LSB 1/256
   * - 0x08
     - ``NOTCH_STATUS``
     - RW
     - 0
     - [0] ``LOCK`` (read only), [1] ``EVENT``, set on every lock and every
       loss, cleared by writing 1
   * - 0x0C
     - ``NOTCH_FREQ``
     - RO
     - 0
     - [19:0] frequency of the zero, sign-extended, LSB 2^-20 cycles/sample
   * - 0x10
     - ``NOTCH_POWER``
     - RO
     - 0
     - [21:0] ``P_t``, LSB 1/256
   * - 0x14
     - ``NOTCH_ZERO``
     - RO
     - 0
     - [15:0] ``Re z``, [31:16] ``Im z``, each the top 16 bits (LSB 2^-14)

An event in the cycle of a clearing write leaves ``EVENT`` set. Every lock
and every loss of any filter of either band also sets the ``NOTCH`` bit (16)
of ``IRQ_STATUS``.
