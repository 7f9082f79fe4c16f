Compact build
-------------

The compact build (``lgn_gnss_compact_top``) wraps the same core as the
full build with 24 channels in three correlator banks and the L1/E1 band
only. It keeps the acquisition engine of the L1 band, and it has no notch
filters and no aiding port. Its registers are reached
through an APB slave, and its measurement and dump records go into a record
FIFO of 64 records that the host reads through APB, in place of the DMA ring
writer. Everything not described here behaves as in the full build, with
channel numbers 0 to 23.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock, 384 MHz in the reference flow
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset, released synchronously inside
   * - ``sample_strobe_i``
     - in
     - 1
     - High for one cycle with each new front-end sample, every eighth cycle
   * - ``l1_i_i``, ``l1_q_i``
     - in
     - 4 each
     - L1/E1 sample, two's complement, valid on the strobe cycle
   * - ``s_apb_paddr_i``
     - in
     - 20
     - APB byte address
   * - ``s_apb_psel_i``, ``s_apb_penable_i``, ``s_apb_pwrite_i``
     - in
     - 1 each
     - APB select, enable and direction
   * - ``s_apb_pwdata_i``
     - in
     - 32
     - APB write data
   * - ``s_apb_pstrb_i``
     - in
     - 4
     - APB write strobes, all four must be set
   * - ``s_apb_pprot_i``
     - in
     - 3
     - APB protection, ignored
   * - ``s_apb_pready_o``
     - out
     - 1
     - APB ready
   * - ``s_apb_prdata_o``
     - out
     - 32
     - APB read data, valid with ``pready`` in the access phase of a read
   * - ``s_apb_pslverr_o``
     - out
     - 1
     - APB error, valid with ``pready``
   * - ``irq_o``
     - out
     - 1
     - Level interrupt, as in the full build

APB access
~~~~~~~~~~

The slave follows APB4. It starts the register access in the first cycle in
which ``psel`` is high and no access is open, and holds ``pready`` low until
the answer is ready. ``pready``, ``prdata`` and ``pslverr`` are registered.
The answer comes two cycles after the setup cycle for the global block
(one wait state) and three cycles after it for the other units (two wait
states), except that a unit may take longer (the code RAM window and the
record FIFO data register, for example), up to the bound below. ``prdata``
is zero on writes and on errors. The transfer ends in the cycle where
``psel``, ``penable`` and ``pready`` are all high, and the next access can
start with the following cycle. The master must hold ``psel`` and
``penable`` until then, as APB requires. A master that drops ``psel`` early
anyway (in its own reset, for example) gets no ``pready`` for that access:
the slave lets the unit finish it, discards the answer, and takes the next
access once the unit has answered. A write given up this way may or may
not have taken effect.

``pslverr`` is set, and nothing changes, for the same cases that answer
SLVERR on AXI4-Lite in the full build: an address outside every region or
on an unassigned offset, a write to a read-only register, a write refused
by its unit, and a write whose ``pstrb`` is not ``4'b1111``. The regions of
units that the compact build lacks answer with ``pslverr``: the L5 input
conditioning block (0x01800), the notch filter offsets, the DMA registers
(0x02020 to 0x02043), the aiding region (0x07000) and channels 24 to 63.

Every unit answers a register access within 64 cycles of the request, so
``pready`` rises within 66 cycles of the setup cycle.

While the block is in reset ``pready`` is low. An access whose setup cycle
falls in reset is taken in the first cycle after reset, with ``psel`` still
high, and answered normally. ``pready`` never rises for an access that was
taken before a reset, and the master must start it again.

Registers
~~~~~~~~~

The register map is the full build's map with the differences above, plus
the record FIFO registers in the measurement block (0x02000). ``BUILD``
reads 0x0008_0118 (24 channels, one band, the acquisition engine, no DMA,
aiding or notch filters). The register header of the compact build is
``sw/lgn_regs_compact.h``.

.. list-table::
   :header-rows: 1
   :widths: 9 16 8 9 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x80
     - ``FIFO_CTRL``
     - RW
     - 0
     - [0] ``EN``, records enter the FIFO only while it is set
   * - 0x84
     - ``FIFO_STATUS``
     - RW
     - 0
     - [6:0] ``COUNT`` records held (0 to 64, read only), [12:8] ``WORD``
       index of the next word of the head record (read only), [16]
       ``OVERRUN``, set when a record is dropped because the FIFO is full,
       cleared by writing 1
   * - 0x88
     - ``FIFO_DATA``
     - RO
     - 0
     - Next 32-bit word of the head record
   * - 0x8C
     - ``FIFO_DROP_COUNT``
     - RW
     - 0
     - [15:0] records dropped for overrun, saturating, a write of any value
       clears it

The timebase registers (0x000 to 0x00C) and the measurement-overrun and
dump-drop counters (0x044, 0x048) are as in the full build. The other DMA
registers answer SLVERR.

Record FIFO
~~~~~~~~~~~

Records are the same 128-byte measurement and dump records that the full
build writes to its ring, built the same way and in the same order, with
measurement records ahead of dump records. While ``FIFO_CTRL.EN`` is set,
each record is stored in the FIFO if it holds fewer than 64 records, and
otherwise it is dropped, ``FIFO_DROP_COUNT`` increments, ``OVERRUN`` is set
and the ``RECORD_FIFO`` interrupt source (bit 17) is raised. A record in the
FIFO is never overwritten. While ``EN`` is clear the record builder is
stopped as it is while the DMA is disabled in the full build: no
measurement walk runs and no dump record is buffered. Clearing ``EN`` lets a
record that has started entering the FIFO finish, and keeps the records
already held readable.

The host reads a record as 32 words from ``FIFO_DATA``, word ``w`` being
bytes ``4w`` to ``4w + 3`` of the record (record bits ``[32w+31:32w]``), the
same byte order as in the ring. The record leaves the FIFO, and ``COUNT``
falls by one, when its word 31 is read. Reading ``FIFO_DATA`` while
``COUNT`` is zero answers with ``pslverr`` and changes nothing.
``FIFO_STATUS.WORD`` tells software where it is in the head record, for
example after an interrupted read. A measurement record stored in the FIFO
raises the ``MEAS_RECORD`` interrupt source (bit 4). A read answers within a
few cycles even while records are being stored, because a stored record
takes the FIFO RAM for one cycle in four.

Reset empties the FIFO, clears ``EN``, ``OVERRUN`` and the counter.
