Discriminators
==============

``lgn_discrim`` turns the coherent sums of one tracking update into the loop
errors: the carrier phase error, the frequency error of the FLL assist, the
early and late magnitudes and the normalized early-minus-late code error. The
carrier discriminators are those of Table 1 in *Performance Comparisons
Between FLL, PLL and a Novel FLL-Assisted-PLL Carrier Tracking Loop Under RF
Interference Conditions* (section "Tracking Loop Design"), ATAN(QP/IP) for
the PLL and ATAN2(cross, dot) for the FLL.

We compute all four vector operations in one pipelined CORDIC in vectoring
mode, which takes one operation per cycle. An update may arrive every fourth
cycle, so its four operations fill the CORDIC. The code error needs a
division, which has its own pipelined divider. Every output of an update
leaves together, 63 cycles after the update was accepted.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 15 8 17 60

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset
   * - ``valid_i``
     - in
     - 1
     - One cycle per update, at most once every four cycles
   * - ``in_i``
     - in
     - ``discrim_in_t``
     - Tag and the four operand pairs, sampled only while ``valid_i`` is high
   * - ``valid_o``
     - out
     - 1
     - One cycle per update, exactly 63 cycles after its ``valid_i``
   * - ``out_o``
     - out
     - ``discrim_out_t``
     - Results, held until the next ``valid_o``

Every field of ``in_i`` is a 32-bit two's complement integer, and the whole
range, including -2^31, is allowed. ``valid_i`` in one of the three cycles
after a ``valid_i`` is a protocol error. An assertion reports it and the
results of both updates are undefined.

Outputs
-------

The outputs are defined in real arithmetic below. ``atan2(y, x)`` is the
four-quadrant arctangent in (-pi, pi], ``round`` rounds to the nearest
integer and ``sat(v, lo, hi)`` clamps ``v`` to ``[lo, hi]``. Angles are in
cycles (one cycle is 2 pi rad).

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Field
     - Format
     - Definition
   * - ``tag``
     - 16 bits
     - ``in_i.tag`` of the same update
   * - ``phase``
     - signed 16, LSB 2^-16 cycle
     - ``sat(round(2^16 * atan2(s*qp, s*ip) / (2 pi)), -16384, 16383)`` with
       ``s = -1`` when ``ip < 0`` and ``s = 1`` otherwise
   * - ``freq``
     - signed 16, LSB 2^-16 cycle
     - ``sat(round(2^16 * atan2(cross_sum, dot_sum) / (2 pi)), -32768, 32767)``
   * - ``mag_e``
     - unsigned 32, LSB 1
     - ``sat(round(sqrt(ei^2 + eq^2)), 0, 2^32 - 1)``
   * - ``mag_l``
     - unsigned 32, LSB 1
     - ``sat(round(sqrt(li^2 + lq^2)), 0, 2^32 - 1)``
   * - ``code``
     - signed 16, LSB 2^-15
     - ``sat(rnd(2^15 * (mag_e - mag_l) / (mag_e + mag_l)), -32768, 32767)``,
       where ``rnd`` rounds half away from zero

The phase is two-quadrant. An input with ``ip < 0`` is reflected through the
origin first, so the result lies in [-0.25, +0.25] before saturation and a
phase error of half a cycle reads as zero. The FLL assist must resolve that
ambiguity. With ``ip = 0`` the phase is +0.25 (saturated to 16383) for
``qp > 0`` and -0.25 for ``qp < 0``.

The frequency error is four-quadrant. On the negative ``dot_sum`` axis
(``cross_sum = 0``, ``dot_sum < 0``) it is +0.5 cycle, which saturates to
32767. For example, ``dot_sum = -1000`` and ``cross_sum = -1`` give
-0.49984 cycle, that is -32758.

The code error is computed from the two reported magnitudes, not from the
exact ones, and it is exact. The block gives the value of the formula for
the ``mag_e`` and ``mag_l`` that it outputs, with no further error. It reaches
+1 (saturated to 32767) when ``mag_l`` is zero and -1 (-32768) when
``mag_e`` is zero. The magnitudes can never saturate, because the largest
is 2^31 * sqrt(2).

Zero power
~~~~~~~~~~

Every output is zero when its input is zero power. ``phase`` is zero when
``ip = qp = 0``, ``freq`` when ``dot_sum = cross_sum = 0``, and ``code``
when ``mag_e + mag_l = 0``, which happens only when all of ``ei``, ``eq``,
``li`` and ``lq`` are zero. The magnitudes are zero for a zero pair by their
definition.

Accuracy
~~~~~~~~

The CORDIC and the gain removal approximate the real functions. The block
guarantees:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Output
     - Guarantee
   * - ``phase``, ``freq``
     - Within 1 LSB of the saturated real value
       ``sat(2^16 * angle, lo, hi)``, before rounding
   * - ``mag_e``, ``mag_l``
     - Within 1 LSB of the real magnitude ``sqrt(x^2 + y^2)``
   * - ``code``
     - Exact, on the reported magnitudes
   * - ``tag``, ``valid_o``
     - Exact

The unit tests (``make test``) compare every output of every update with
these limits and print the largest errors seen. On their vectors the angles
were within 0.59 LSB and the magnitudes within 0.57 LSB.

Pipeline
--------

``in_i`` is registered with ``valid_i``. In the four following cycles the
operations are issued in the order ``|E|``, ``|L|``, phase, frequency. Each
takes these stages, one register each:

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Stage
     - Cycles
     - Work
   * - Select and reflect
     - 1
     - Takes the operation's pair. When ``x < 0`` both components are
       negated in 33 bits, and a frequency pair gets an initial angle of
       +0.5 cycle (``y >= 0``) or -0.5 cycle (``y < 0``)
   * - Normalize
     - 1
     - Shifts both components left until the larger one fills 32 bits, and
       appends 7 guard bits, so that small inputs keep the full angle
       resolution
   * - CORDIC
     - 36
     - One micro-rotation per two stages on a 42-bit datapath, angle
       accumulated with LSB 2^-24 cycle
   * - Angle result
     - 1
     - Rounds to 2^-16 cycle and saturates (phase and frequency)
   * - Gain removal
     - 2
     - Multiplies by 1/1.6467602581 as a carry-save sum of 15 signed powers
       of two, then one carry-propagate add (magnitudes)
   * - Denormalize
     - 2
     - Shifts the magnitude back by the normalization, then rounds and
       saturates to 32 bits
   * - Code operands
     - 1
     - Forms ``mag_e + mag_l``, ``|mag_e - mag_l|`` and the sign
   * - Divider
     - 17
     - Restoring division, one quotient bit per stage, integer bit first
   * - Output
     - 1
     - Rounds the quotient to 2^-15, applies the sign, saturates, and
       registers all outputs

A 42-bit add does not fit one cycle at the slow corner, so each
micro-rotation takes two stages. The first adds the lower 21 bits of ``x``
and ``y`` and registers their carries, together with the new angle. The
second adds the upper 21 bits. The sign of ``y`` that steers a
micro-rotation is known at the start of its first stage, so nothing is
speculated and the results are those of a one-stage rotation.

The ``|L|`` operation is issued two cycles after ``valid_i`` and needs
2 + 36 + 4 cycles to its magnitude, then 1 + 17 + 1 cycles to the output,
which gives the latency of 63 cycles. The angles and both magnitudes wait in
a five-entry FIFO for the divider, and the tag waits in a 16-entry FIFO
from the input. At one update every four cycles neither FIFO can fill.

Assertions in the block check the input rate, that ``valid_i`` and
``valid_o`` are never unknown, that every accepted update gives exactly one
output 63 cycles later, that the FIFOs hold exactly the updates in flight,
and the order of the operations through the CORDIC.
