RAM wrapper and macro mapping
=============================

Every RAM of the block but the dump FIFOs is an ``lgn_ram_sp`` with one
port. The dump FIFOs use the two-port wrapper ``lgn_ram_1r1w`` described
below. A read
(``req_i`` high, ``we_i`` low) returns its word on ``rdata_o`` in the next
cycle, and ``rdata_o`` holds that word until the next read. Writes and idle
cycles leave it unchanged. The contents are not reset.

The wrapper picks the implementation from the depth and width. Arrays of up
to 4,096 bits are flops, with a registered read port. Larger arrays are
tiled from ASAP7 fakeram macros, rows of macros covering the address range
and columns covering the data width, with unused data bits tied to zero on
write. The macro is chosen as follows.

.. list-table::
   :header-rows: 1

   * - Depth
     - Macro
     - Example in the block
   * - up to 64
     - ``fakeram7_64x256``
     - tracking context, 64 x 1,024 bits in 4 columns
   * - 65 to 128
     - ``fakeram7_128x64``
     -
   * - 129 to 256, width up to 64
     - ``fakeram7_256x32``
     -
   * - 129 to 256, wider
     - ``fakeram7_256x256``
     - dump record buffer, 256 x 256
   * - over 256
     - ``fakeram7_2048x39``
     - code RAM, 16,384 x 32 in 8 rows, and snapshot, 10,240 x 32 in 5 rows

The upper address bits select the row. Only that row's macros are enabled,
and the row number is kept for one cycle to select the read data. The
wrapper does not rely on a macro holding its read port after the cycle
that follows a read, so it keeps a copy of the last word read and shows it
in every other cycle. This costs one register of the
RAM width (32 flops for the code RAM) and keeps ``rdata_o`` stable for
readers that use a word over several cycles.

The simulation models of the macros are in ``rtl/macros``, one module per
macro with the pin names of the platform's LEF (``clk``, ``ce_in``,
``we_in``, ``addr_in``, ``wd_in``, ``rd_out``). They make ``rd_out`` unknown
after writes and idle cycles and corrupt the whole array on an unknown
address or write enable, so a four-state simulation shows any read that
depends on undefined behaviour. They are for simulation only. Synthesis and
layout take the macros from the platform's LEF and Liberty files.

The wrapper test (``ram_sp`` in ``dv/tests/infra.list``) runs random reads
and writes against a word model on the code RAM shape, the snapshot shape,
a four-column context shape, the record buffer, two narrow macro shapes and
a flop array.

Two-port RAM
------------

``lgn_ram_1r1w`` has one write port and one read port on the same clock.
A write (``we_i``) and a read (``re_i``) can take place in the same cycle at
different addresses. The read returns its word on ``rdata_o`` in the next
cycle, and ``rdata_o`` is defined only in that cycle. Reading the address
that is written in the same cycle is not allowed, and an assertion checks
it. Unlike ``lgn_ram_sp``, the wrapper keeps no copy of the last word read,
because its one user reads in every cycle that needs the data.

Arrays of up to 4,096 bits are flops with a registered read. Larger ones
are tiled from ``fakeregfile_32x46`` macros in rows of 32 words and columns
of 46 bits, with unused data bits written as zero and the write mask tied
high. Of the platform's register files (``fakeregfile_32x46``,
``fakeregfile_64x64`` and ``fakeregfile_128x64``), the 32 x 46 one gives
the least macro area for a FIFO of eight dumps, 17 macros of 82.4 um2
(Liberty area) against 12 of 229.3 um2 for the 64 x 64 one.

The model ``rtl/macros/fakeregfile_32x46.sv`` has the pins of the platform's
LEF (``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``,
``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``). The enables and the mask
are taken as active high, as their names carry no inverted suffix. The
model writes the bits whose mask bit is set, makes ``rdata_out`` unknown
after a cycle without a read and for a read of the word written on the same
edge, and corrupts the array on an unknown write enable or address.

The wrapper test (``ram_1r1w`` in ``dv/tests/infra.list``) runs random
writes and reads on both ports against a word model on the dump FIFO shape
(8 x 765, one row of 17 macros), a shape of three rows (70 x 100), two rows
of one column (64 x 46) and a flop array. It also runs ``lgn_fifo_ram``
beside the flop FIFO ``lgn_fifo`` on the same random pushes and pops at
8 x 765, 3 x 16 (flops) and 48 x 100 (two rows) and compares the flags,
the count and the head in every cycle. Each FIFO run fails unless it saw a
drop, a push that is the head in the next cycle and a push that reaches the
head two cycles later.

Dump FIFO storage
-----------------

Each bank's dump FIFO (``lgn_fifo_ram``, eight dumps of 765 bits) keeps its
dumps in an ``lgn_ram_1r1w``, which maps it to 17 ``fakeregfile_32x46``
macros, so the full build has 136 of them and the compact build 51. The
FIFO has the ports and the cycle behaviour of the flop FIFO ``lgn_fifo``,
so the arbiter sees the same head in the same cycle as before.

Every push is first held in a stage register of 765 flops. A dump taken in
cycle ``c`` is written into the RAM in ``c + 1``, with the data from the
stage register and the write enable and address from two small registers,
so the macro pins are driven by flops and load none of the push, pop and
drop logic. In every cycle the stage register is also copied into a second
register of 765 flops.

The RAM reads in every cycle the word that will be at the head in the next
cycle, at the read pointer after this cycle's pop, and its read data is the
head. A dump taken in cycle ``c`` is in the RAM from ``c + 2``, so the RAM
can show it at the head from ``c + 3``. Before that the head comes from the
registers:

.. list-table::
   :header-rows: 1

   * - Head in cycle
     - Condition
     - Source
   * - ``c + 1``
     - nothing else is left after the pop of ``c``
     - stage register
   * - ``c + 2``
     - the dump stays at the head in ``c + 1``, or is second in ``c + 1``
       and the head is popped
     - copy of the stage register
   * - ``c + 3`` and later
     -
     - RAM read data

These are the only cycles in which the read address would equal the address
being written, so the RAM is not read in them. For example, with the FIFO
empty, dump A is pushed in cycle 10 and dump B in cycle 11, and A is popped
in cycle 12. A is the head in cycle 11 from the stage register and in cycle
12 from the copy, because the stage register then holds B. B is second in
12 behind a popped head, so it is the head in 13, again from the copy. Each
bank thus keeps two dumps in flops instead of eight.

Synthesis of the arbiter on its own gives these figures:

.. list-table::
   :header-rows: 1

   * - ``make synth TOP=lgn_dump_arb`` (slow corner)
     - Flop FIFOs
     - Register file FIFOs, write from the push
     - Register file FIFOs, staged write
   * - Cells
     - 178,179
     - 27,267
     - 40,040
   * - Registers
     - 49,972
     - 7,000
     - 13,168
   * - Macros
     - 0
     - 136
     - 136
   * - Area (um2, macros included)
     - 26,692
     - 15,241
     - 17,599
   * - Worst setup slack (ps)
     - +184.0
     - -438.5
     - +227.4

With the staged write the 13,168 registers are the arbiter's output
register and control (880), the stage and copy registers of the eight
banks (12,240) and six control bits per bank. The macros take 11,208 um2 of the
area and the flops 3,852 um2, against 14,588 um2 of flops with the flop
FIFOs. The macro area is the Liberty area. The LEF outline of a
``fakeregfile_32x46`` is 6.08 x 16.8 um (102.1 um2), and the layout adds
the macro halo of ``syn/config.mk`` (2 um) around each.

The pop comes from the arbiter's pick. With the pick made in the cycle of
the load, the round robin over the eight FIFOs, the pop, the read pointer
and the read enable formed one path into the macro pins, which missed the
clock by 409 ps (``make synth TOP=lgn_dump_arb``). The arbiter therefore
picks one cycle ahead, from the FIFO levels and the last bank that the next
cycle will have, and keeps the pick in a register. The pick equals the
round robin over the FIFOs as they stand, which an assertion checks in
every cycle.

When the RAM was written in the cycle of the push, its write enable was
the push decision itself, which depends on the pop of the same cycle. That
gate drove the ``wen_in`` pins of 17 macros (about 95 fF), and synthesis
left it unbuffered at 680 ps, with the drop count and the overflow backlog
behind it, so the unit missed the clock by 438.5 ps. With the staged write
the unit meets the clock with +227.4 ps. Its worst path now runs from a
bank's ``dump_valid_i`` through the drop count and the backlog adder, and
the read ports of the macros have +493.3 ps. A static timing run on the
synthesized netlist with the same constraints gives +1,869 ps at
``wen_in``, +1,882 ps at ``waddr_in`` and +2,369 ps at ``wdata_in``. The
write enable register drives its 17 pins through one inverter (85 fF, 558
ps), above the 46 fF maximum load of that cell. The layout's design repair
buffers such a net. Only macro pins hang on it, so no logic path waits for
it, and the enable is not replicated per group of macros. The layout of the unit has not been run.

The FIFO behaviour is checked in three ways. ``dump_arb`` and
``dump_arb_saturate`` compare the arbiter with a cycle model of the
interface specification, unchanged from the flop FIFOs. The wrapper test
above compares ``lgn_fifo_ram`` with ``lgn_fifo``. The formal proof of
the arbiter (``dv/formal/dump_arb``) runs at ``FifoDepth`` 2, where the
RAM is flops with the same registered read and staged write.
