Measurements and DMA
--------------------

The measurement unit turns two kinds of events into 128-byte records and
writes them into a ring in host memory through the AXI4 master. A
measurement sample, issued by the timebase every ``N`` samples, gives one
measurement record per running channel. An epoch dump of a channel whose
dump record enable is set gives one dump record. Software reads the records
between its read pointer and the hardware's write pointer and then moves its
read pointer on.

Timebase
~~~~~~~~

The timebase marks the sample with index ``TB_FIRST`` and every ``N``-th
sample after it as a measurement sample, where ``N`` is ``TB_PERIOD``. On a
measurement sample every bank latches the state of each of its channels for
that sample (see `Measurement latch`_). All 64 channels are therefore
measured on the same sample.

The schedule starts when ``TB_CTRL.ENABLE`` is written from 0 to 1. The
timebase then takes ``TB_FIRST`` as its next measurement sample and, after
each measurement sample ``m``, sets the next one to ``m + TB_PERIOD``, using
the period register as it stands on sample ``m``. A period written between
two measurements therefore applies from the measurement after the next one.
``TB_FIRST`` is read only at the enable, and writing it while the timebase
runs has no effect until it is enabled again. Clearing ``ENABLE`` stops the
schedule, and no sample loaded after the cycle in which that write is
answered is marked.

``TB_FIRST`` must be at least two samples after the sample on the sample bus
when the enable write completes. A first sample that has already passed is
never reached, because the timebase compares sample indices for equality.
Software that is not sure should read ``SAMPLE_INDEX`` first and choose a
first sample some tens of samples ahead.

The period has a floor of 48,000 samples (1 ms). A write of a smaller value
sets the register to 48,000, which is also its reset value. Only the unit
testbench builds the block with a smaller floor.

Measurement records
~~~~~~~~~~~~~~~~~~~

32 cycles after a measurement sample is loaded onto the sample bus, the
record builder starts a walk over the channels in ascending order. Every
channel whose shadow says it was running on the measurement sample gives one
measurement record. Idle and armed channels give none. The banks hold each
shadow stable from that point until the next measurement sample. A walk
starts only if the DMA is running on the measurement sample.

A walk is open from the measurement sample until every running channel has
been offered to the ring. No dump record is admitted while a walk is open,
so the records of one measurement follow each other in channel order. A dump
record admitted before the measurement sample is completed first. Software
tells the kinds apart by byte 0.

Dump records
~~~~~~~~~~~~

The dump arbiter copies a dump to the record builder when the channel's
dump record enable (``CFG[4]`` of the channel) is set. The builder writes the
record into a buffer of 64 records in the four cycles that the dump stays on
the arbiter's output, so 64 dumps arriving at the peak rate of one every
four cycles fit even while the AXI bus is stalled. Writes into the buffer
take precedence over reads from it, so while dumps arrive at that peak rate
no dump record leaves the buffer. Records leave the buffer in arrival
order. A dump that finds 64 records in the buffer is dropped and
counted in ``DUMP_DROP_COUNT``. While the DMA is not running, dumps are
discarded without being counted.

Record layout
~~~~~~~~~~~~~

A record is sixteen 64-bit words, word ``w`` at byte offset ``8 w`` of its
slot, little endian. Word 0 starts with a common header: byte 0 holds the
kind (1 for a measurement record, 2 for a dump record), bits [13:8] the
channel and bits [19:16] the channel's generation. Bits not listed below
are zero, and so are words 6 to 15 of a measurement record. Signed fields are sign-extended to the width of their slot.

Measurement record (kind 1):

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0]
     - Kind, 0x01
   * - 0
     - [13:8]
     - Channel
   * - 0
     - [19:16]
     - Generation latched on the measurement sample
   * - 0
     - [28:24]
     - Very-early spacing ``D`` of the channel on the measurement sample, in
       eighth-chips. The prompt tap is ``D`` eighth-chips behind the VE
       position below.
   * - 0
     - [63:32]
     - Lock status word from tracking
   * - 1
     - [63:0]
     - Sample index of the measurement sample
   * - 2
     - [15:0]
     - VE epoch count
   * - 2
     - [29:16]
     - VE chip index
   * - 2
     - [63:32]
     - VE chip fraction ``phi[47:16]``
   * - 3
     - [47:0]
     - Carrier phase fraction ``theta``
   * - 4
     - [63:0]
     - Carrier whole-cycle count, signed
   * - 5
     - [63:0]
     - Total carrier frequency ``f``, signed, LSB 2^-48 cycles/sample

Dump record (kind 2), one per epoch dump:

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0]
     - Kind, 0x02
   * - 0
     - [13:8]
     - Channel
   * - 0
     - [19:16]
     - Generation
   * - 0
     - [24]
     - Partial first epoch
   * - 0
     - [25]
     - Aiding on
   * - 0
     - [47:32]
     - Epoch count
   * - 1
     - [63:0]
     - Sample index of the last sample of the epoch
   * - 2
     - [9:0], [12], [13]
     - Data secondary index, secondary bit and sync flag
   * - 2
     - [25:16], [28], [29]
     - Pilot secondary index, secondary bit and sync flag
   * - 2
     - [63:32]
     - Aiding rate ``Ra`` of the epoch's last sample, signed, LSB 2^-58
       cycles/sample per sample
   * - 3 to 14
     - [31:0], [63:32]
     - Accumulator ``k = w - 3``, ``I`` and ``Q``, each 24 bits
       sign-extended to 32, in the dump order (data VE, E, P, L, VL, pilot
       VE, E, P, L, VL, data half prompt, pilot half prompt)
   * - 15
     - [63:0]
     - Aiding frequency of the epoch's last sample, bits [49:10] of ``A``
       (40 bits signed, LSB 2^-48 cycles/sample), sign-extended. It equals
       ``A >>> 10`` while the term stays within 2^39 LSB and wraps beyond.

For example, a dump record of channel 5, generation 3, epoch 0x1234, with
the partial flag clear and aiding off, has word 0 equal to
``0x0000_1234_0003_0502``.

Ring
~~~~

The ring is ``RING_SIZE`` bytes at ``RING_BASE``. The base must be 4 KB
aligned and the size a multiple of 4 KB, so the ring holds ``RING_SIZE /
128`` record slots and no record crosses a 4 KB boundary. Both pointers are
byte offsets from the base and always multiples of 128. The slot at offset
``p`` lies at ``RING_BASE + p``. ``RING_BASE + RING_SIZE`` must not exceed
2^40.

Every record is written as one burst with ``awid`` 0, ``awlen`` 15
(16 beats), ``awsize`` 3 (8 bytes), ``awburst`` INCR, ``awcache`` 0b0011,
``awprot`` 0 and ``wstrb`` all ones. Beat ``w`` carries word ``w``. Up to
eight bursts are outstanding, and because they share one ID the responses
return in order. Records take slots in the order they are admitted, one
after the other, and ``WRITE_PTR`` moves past a slot only when the OKAY
response of its burst has returned. Software therefore finds complete
records in every slot from ``READ_PTR`` up to, and not including,
``WRITE_PTR``.

Equal pointers mean an empty ring. The ring is full when the next record
would make the write pointer equal to the read pointer, so one slot always
stays free and a ring of ``S`` slots holds at most ``S - 1`` unread records.
A record that finds the ring full is dropped, counts in
``RING_DROP_COUNT`` and raises ``RING_OVERRUN``. The check counts the
records still in flight, so unread records are never overwritten. For
example, in a 4 KB ring (32 slots) with both pointers at 0 and software not
reading, a measurement of 64 running channels writes channels 0 to 30 into
slots 0 to 30, leaves ``WRITE_PTR`` at 0xF80 and drops the other 33 records.

Software reads the records between its ``READ_PTR`` and ``WRITE_PTR``, with
the wrap at ``RING_SIZE``, and then writes ``READ_PTR`` with the offset
after the last record it has consumed. ``READ_PTR`` can only move forward
over records that have been written: a value outside the circular range from
the current ``READ_PTR`` to ``WRITE_PTR``, or not a multiple of 128, or not
below ``RING_SIZE``, answers SLVERR and is not taken.

Measurement records are admitted before dump records. When both are ready,
the measurement record goes first.

Ring threshold
~~~~~~~~~~~~~~

The fill of the ring is ``(WRITE_PTR - READ_PTR) mod RING_SIZE``. When it
rises from below ``RING_THRESHOLD`` to ``RING_THRESHOLD`` or more, the
``RING_THRESHOLD`` event is raised once. It is raised again only after the
fill has dropped below the threshold. A threshold of zero turns the event
off. The comparison follows the pointers by three cycles, so a fill that
rises and falls back within that time may not raise the event.

DMA enable, disable and errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing ``DMA_CTRL.ENABLE`` to 1 starts the DMA at ``WRITE_PTR``, and
``DMA_STATUS.STATE`` reads 1 (running). Writing it to 0 stops admitting
records. A record admitted in the cycle in which the write is answered, or
earlier, is still written in full. The measurement walk is abandoned, the dump record
buffer is emptied, and the responses still outstanding are collected, with
``WRITE_PTR`` moving over every OKAY one. ``STATE`` reads 2 (stopping) until
the last response has returned and then 0 (idle). An enable written while
the DMA is stopping takes effect as soon as it is idle.

An SLVERR or DECERR response stops the DMA in the same way. The unit sets
``DMA_STATUS.ERROR``, stores the response in ``DMA_STATUS.ERROR_RESP``,
clears ``DMA_CTRL.ENABLE`` and raises ``DMA_ERROR``. No new burst is issued
after the error response. Responses after the first error, OKAY or not, no
longer move ``WRITE_PTR``, so it stays on the slot of the first failed
record until the DMA starts again. This holds even when software sets
``ENABLE`` again before the last of those responses has returned. That record, the records in flight behind it, the rest of the open
walk and the buffered dump records are lost.

After an error, software should:

1. wait for ``DMA_STATUS.STATE`` to read 0,
2. consume the records before ``WRITE_PTR`` as usual,
3. correct the cause (an address map or protection error, for example),
4. write ``DMA_CTRL`` with ``ENABLE`` set, which clears ``ERROR`` and
   restarts writing in the slot of the failed record.

Measurement overrun
~~~~~~~~~~~~~~~~~~~

A measurement sample that arrives while the walk of the previous one is
still open ends that walk. The records it had not yet offered are lost, the
record being written when the sample arrives is completed, ``MEAS_OVERRUN``
is raised once and ``MEAS_OVERRUN_COUNT`` increments by one. The walk of
the new measurement then starts as usual. With the 48,000-sample floor of
the period this happens only when the ring writer is stalled for most of a
period.

Events
~~~~~~

The unit raises these interrupt sources as one-cycle events. Each sets its
sticky bit in ``IRQ_STATUS`` (see `Interrupt sources`_).

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Bit
     - Name
     - Raised when
   * - 4
     - ``MEAS_RECORD``
     - The OKAY response of the last record of a completed walk has
       returned, so ``WRITE_PTR`` covers every record of that measurement
       that was not dropped. A walk that wrote no record, or that ended by
       an overrun, a disable or an error, raises nothing. If the next walk
       completes before that response, the two measurements raise one event.
   * - 5
     - ``RING_THRESHOLD``
     - The ring fill reached the threshold
   * - 6
     - ``DMA_ERROR``
     - The first SLVERR or DECERR response since the DMA last started
   * - 7
     - ``RING_OVERRUN``
     - A record was dropped at a full ring (once per record)
   * - 8
     - ``MEAS_OVERRUN``
     - A measurement sample ended an open walk
   * - 9
     - ``DUMP_RECORD_DROP``
     - A dump record was dropped at a full dump record buffer

Registers
~~~~~~~~~

The registers are at 0x02000 plus the offset. Counters are 16 bits,
saturate at 0xFFFF and are cleared by a write of any value. An event in the
same cycle as the clearing write is counted. Ring geometry can be changed
only while ``DMA_CTRL.ENABLE`` is 0 and the DMA is idle. A write to
``RING_BASE_LO``, ``RING_BASE_HI`` or ``RING_SIZE`` at any other time
answers SLVERR. A write that is taken sets both pointers to zero.

.. list-table::
   :header-rows: 1
   :widths: 8 20 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``TB_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``
   * - 0x004
     - ``TB_PERIOD``
     - RW
     - 48,000
     - Measurement period in samples; smaller values are raised to 48,000
   * - 0x008, 0x00C
     - ``TB_FIRST``
     - RW
     - 0
     - Sample index of the first measurement sample, low and high word
   * - 0x020
     - ``DMA_CTRL``
     - RW
     - 0
     - [0] ``ENABLE``; cleared by the unit on an error response
   * - 0x024
     - ``DMA_STATUS``
     - RO
     - 0
     - [1:0] ``STATE`` (0 idle, 1 running, 2 stopping), [2] ``ERROR``,
       [5:4] ``ERROR_RESP``, [11:8] bursts outstanding, [22:16] records in
       the dump record buffer
   * - 0x028
     - ``RING_BASE_LO``
     - RW
     - 0
     - [31:12] base address bits 31 to 12; bits [11:0] must be written as
       zero, or the write answers SLVERR
   * - 0x02C
     - ``RING_BASE_HI``
     - RW
     - 0
     - [7:0] base address bits 39 to 32
   * - 0x030
     - ``RING_SIZE``
     - RW
     - 0x1000
     - Ring size in bytes, a nonzero multiple of 4096; other values answer
       SLVERR
   * - 0x034
     - ``WRITE_PTR``
     - RO
     - 0
     - Offset of the next slot to be acknowledged
   * - 0x038
     - ``READ_PTR``
     - RW
     - 0
     - Offset of the next slot software will read
   * - 0x03C
     - ``RING_THRESHOLD``
     - RW
     - 0
     - Fill in bytes that raises ``RING_THRESHOLD``; 0 turns it off
   * - 0x040
     - ``RING_DROP_COUNT``
     - RW
     - 0
     - Records dropped at a full ring
   * - 0x044
     - ``MEAS_OVERRUN_COUNT``
     - RW
     - 0
     - Measurement overruns
   * - 0x048
     - ``DUMP_DROP_COUNT``
     - RW
     - 0
     - Dump records dropped at a full dump record buffer

Requests that meet
~~~~~~~~~~~~~~~~~~

* A record offered in the cycle in which a ``READ_PTR`` write is taken is
  checked against the old read pointer, so it can be dropped although the
  write frees a slot. A ``READ_PTR`` write cannot reach a record in flight,
  because those lie at or beyond ``WRITE_PTR``.
* A disable with bursts outstanding completes those bursts and collects
  their responses, as described above. An error response that arrives
  while the DMA is stopping still sets ``ERROR`` and freezes ``WRITE_PTR``.
* An error response in the same cycle as a ``DMA_CTRL`` write that sets
  ``ENABLE`` wins: ``ENABLE`` reads 0 and ``ERROR`` stays set.
* A measurement sample while the previous shadows are still being walked is
  a measurement overrun.
* A measurement sample that arrives while the DMA is stopped or stopping
  gives no records and no event.
