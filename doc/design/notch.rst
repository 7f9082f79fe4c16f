Notch filters and the compact build
===================================

Notch filter schedule
---------------------

Each band of the full build has an ``lgn_notch_pair``, two ``lgn_notch``
filters and their registers, between blanking and re-quantization in
``lgn_input_cond``. A filter's arithmetic is the one given in the interface
specification. We spread the work of a sample over eight steps, one per
cycle, so that a filter needs only four multipliers (up to 24 x 24 bits),
which every step selects its operands for. The recursion through ``z`` and
``s`` closes within the eight cycles of a sample.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Step
     - Multipliers
     - Adders and state
   * - 0
     - ``z * s`` (four products)
     -
   * - 1
     - ``|s|^2`` (two products)
     - ``p`` from step 0
   * - 2
     -
     - ``t``, ``a`` and ``y``, from ``p`` and the sample, which arrives here
   * - 3
     - ``y * conj(s)`` (four products)
     - ``s = a``, ``P_s`` update
   * - 4
     - ``|t|^2`` (two products)
     - LMS step from ``g`` and ``floor(log2(P_s))``
   * - 5
     -
     - candidate zero ``c``
   * - 6
     - ``|c|^2`` (two products)
     - ``P_t`` update
   * - 7
     -
     - ``z = c`` if ``|c| <= 1``, lock and event

The second filter runs one cycle behind the first, so its step 2 takes the
first filter's notch output as soon as it is registered. The output of the
pair is formed two cycles later from the delayed sample and the tone
estimates of the locked filters, and is then held three more cycles, so
that the filters add exactly one sample period (eight cycles) to the
conditioning chain. The sample bus then keeps the slot phase against the
strobe that it has without the filters, which the top-level tests' command
timing relies on. Because a filter's steps are busy for eight cycles, a
sample that arrives less than eight cycles after the one before passes the
pair unchanged. This only happens with a strobe timing error.

A serial CORDIC beside each filter turns the current ``z`` into the
frequency report. It runs 20 iterations, one per cycle, on a snapshot of
``z``, and starts again as soon as it has finished, so the report is never
more than about 22 cycles old.

We check the magnitude of the candidate zero rather than clamping each
component, because a zero of magnitude up to the square root of two would
move the pole outside the unit circle. Refusing a step that would leave the
unit circle keeps the AR part stable without a divider.

The multiplier operands are registered, because a 24 x 24 multiply takes
most of the period and leaves no room for the operand selection in front of
it. Each step's operands are therefore picked in the cycle before the step,
from the next-state values of the registers they come from (``zero_re_d``
rather than ``zero_re_q``, and so on), so the products land in the same
cycles as before and the filter's arithmetic is unchanged to the bit. Step 0
is the exception, because a start can arrive in any cycle once the previous
sample's steps are done. Every cycle that loads no other step's operands
loads those of step 0 (``z`` and ``s``). These are steps 1, 4, 6 and 7 and
every idle cycle, and a start is at least eight cycles after the one before,
so the operands are in place whenever it comes. The selection is an
AND-OR of the one-hot step flags.

The multipliers themselves are written out (``lgn_multiplier``) as rows of AND
gates in Baugh-Wooley form, a carry-save tree that takes three rows into two
at each level, and a Kogge-Stone adder. Synthesis builds a ``*`` no faster
than its own layout estimate asks for, and in the full build that estimate
was kinder to the product registers than the timing report, which then had
them 36.6 ps short of 384 MHz. Written out, the products are optimized as
plain logic, and in one pair on its own (``make synth TOP=notch``) their
slack went from 98.5 ps to 530.4 ps, for about 660 um2 more area per pair.

The spacing check for a sample is made a cycle ahead, from the valid flag of
the blanking step, so that the start flag comes from a flop. In a synthesis
of the whole full build an earlier version, whose step 0 came from a
comparison of the gap count, missed 384 MHz by 96.5 ps on that path, and the
version with the selection in front of the multipliers missed by 23.7 ps.

Synthesis of one pair on its own (``make synth TOP=notch``) gives 24,807
cells, 2,075 of them registers, and 3,275.5 um2, and meets 384 MHz at the
ASAP7 slow corner with 124.4 ps of setup slack, from the second filter's
pole shift through the tone into ``a``. The full build has not been
synthesized with the written-out multipliers.

Compact build
-------------

``lgn_gnss_compact_top`` sets the core's parameters for 24 channels, one
band, no notch filters, no aiding, no DMA and the APB slave. The core
builds each optional part in a generate branch, so a build without a part
has none of its logic, and the core ports of the other build are driven as
constants and left open at the top.

Without DMA, ``lgn_meas`` builds ``lgn_record_fifo`` in place of
``lgn_dma_ring``. The FIFO takes the same offer, take and drop handshake and
beat stream from the record builder as the ring writer. It gathers four
64-bit beats into a 256-bit line and writes the line to its RAM (64 records
of four lines, one ``fakeram7_256x256`` behind ``lgn_ram_sp``) in the next
cycle, so a record is stored in about 17 cycles and takes the RAM one cycle
in four. The host reads the head record a word at a time through
``FIFO_DATA``. A line register is refilled from the RAM every eight words,
in a cycle without a line write, so a read waits at most three cycles for
its word. The FIFO answers its own register offsets, and the rest of region
0x02000 is answered by ``lgn_meas``, which refuses the ring registers in
this build.

Both builds read one file list of the core, ``rtl/lgn_core.f``, and each
top adds its own top file.

Synthesis of the compact top (``make synth TOP=compact``) gives 486,699
cells, 130,716 of them registers, and 119,935 um2, and meets 384 MHz at the
ASAP7 slow corner with 114.8 ps of setup slack, the worst path being in the
epoch sums of the tracking datapath. The figure comes before place and
route, like that of the full build.
