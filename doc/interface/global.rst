Global registers
----------------

The global block at 0x00000 holds identification, the interrupt registers,
the band IF words and the error counters of the channel path. Counters
saturate at their maximum and are cleared by writing any value to them. An
event in the same cycle as the clearing write is counted, so the counter
then holds that cycle's events.

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 12 46

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4C474E53
     - Block identifier ("LGNS")
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - [31:16] major, [15:0] minor
   * - 0x008
     - ``BUILD``
     - RO
     - build
     - [7:0] channels, [11:8] bands, [16] DMA present, [17] aiding present,
       [18] notch filters present, [19] acquisition present
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Sticky status bits, one per interrupt source (table below)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Enable of each status bit onto ``irq_o``
   * - 0x018
     - ``IRQ_RAW``
     - RO
     - 0
     - ``IRQ_STATUS`` AND ``IRQ_ENABLE``, bit by bit (the bits that drive
       ``irq_o``)
   * - 0x020, 0x024
     - ``SAMPLE_INDEX``
     - RO
     - 0
     - Index of the sample on the sample bus (0 also before the first
       sample); reading the low word takes a snapshot of the high word,
       which the next read of 0x024 returns
   * - 0x030, 0x034
     - ``IF_L1``
     - RW
     - 0
     - L1 band IF, 48-bit signed, LSB 2^-48 cycles/sample (low word, then
       [15:0])
   * - 0x038, 0x03C
     - ``IF_L5``
     - RW
     - 0
     - L5 band IF, same format
   * - 0x040
     - ``SAMPLE_TIMING_COUNT``
     - RW
     - 0
     - Strobes that did not come after exactly eight cycles (16 bits)
   * - 0x044
     - ``DUMP_OVERFLOW_COUNT``
     - RW
     - 0
     - Dumps dropped at a full bank dump FIFO (16 bits)
   * - 0x048
     - ``UPDATE_LATE_COUNT``
     - RW
     - 0
     - NCO updates applied after their sample (16 bits)
   * - 0x04C
     - ``STALE_UPDATE_COUNT``
     - RW
     - 0
     - NCO updates dropped by generation, idle channel or aiding state (16
       bits)
   * - 0x050
     - ``STALE_DUMP_COUNT``
     - RW
     - 0
     - Dumps dropped at the tracking input by generation (16 bits)

Interrupt sources
~~~~~~~~~~~~~~~~~

A status bit is set by its event and stays set until software writes one to
it. An event in the same cycle as the clearing write leaves the bit set.
``irq_o`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``, one cycle after the bit is set or enabled.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - Bit
     - Name
     - Event
   * - 0
     - ``SAMPLE_TIMING``
     - Strobe not exactly eight cycles after the previous one
   * - 1
     - ``DUMP_OVERFLOW``
     - Epoch dump dropped at a full dump FIFO
   * - 2
     - ``UPDATE_LATE``
     - NCO update applied after its sample
   * - 3
     - ``START_LATE``
     - Channel start whose sample index had passed
   * - 4
     - ``MEAS_RECORD``
     - Measurement records of a strobe written
   * - 5
     - ``RING_THRESHOLD``
     - Ring fill reached its threshold
   * - 6
     - ``DMA_ERROR``
     - SLVERR or DECERR on a record write
   * - 7
     - ``RING_OVERRUN``
     - Record dropped at a full ring
   * - 8
     - ``MEAS_OVERRUN``
     - Measurement strobe before the previous shadows were drained
   * - 9
     - ``DUMP_RECORD_DROP``
     - Dump record dropped at a full dump record buffer
   * - 10
     - ``AID_DROP``
     - Aiding record dropped because its channel was not running
   * - 11
     - ``MODE_CHANGE``
     - A channel changed tracking mode
   * - 12
     - ``HANDOVER_REFUSED``
     - Handover refused (see the handover of the channel interface)
   * - 13
     - ``ACQ_DONE``
     - Acquisition capture or search finished
   * - 14
     - ``GAIN_LIMIT``
     - Gain computation reached its iteration limit
   * - 15
     - ``LOCK_EVENT``
     - A channel's enabled lock event (phase lock gained or lost, false
       lock, cycle slip, sync declared, lost)
   * - 16
     - ``NOTCH``
     - A notch filter locked onto a tone or lost it
   * - 17
     - ``RECORD_FIFO``
     - Record FIFO overrun (compact build)

Sources of units that a build does not contain never set their bit. The
aiding counters are kept in the aiding region at 0x07000.
