RAM wrapper and macro mapping
=============================

Every RAM of the block is an ``lgn_ram_sp`` with one port. A read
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

Dump FIFO storage
-----------------

The eight dump FIFOs are flops, eight dumps of 724 bits per bank, or about
46,000 flops in the full build. Synthesis refuses an inferred array of more
than 4,096 bits, so each bank FIFO is built from two ``lgn_fifo`` slices of
362 bits that share push and pop. Assertions check that the slices stay in
step.
