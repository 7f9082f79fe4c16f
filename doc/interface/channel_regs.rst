Channel registers
~~~~~~~~~~~~~~~~~

Channel ``c`` has a 256-byte block at ``0x10000 + 0x100 c``. Configuration
registers (0x00 to 0x5C) can be written only while the channel is idle. A
write while it is armed or running, or between a ``START`` or ``STOP`` write
and the bank taking that command, answers SLVERR and changes nothing.
Band values 2 and 3 and code source 3 are reserved, and a write of them
answers SLVERR and changes nothing. So does a ``CFG`` write whose spacings
break 1 <= d <= D <= 16, and a ``CODE_LEN`` write below 8. The reset values
of ``CFG`` and ``CODE_LEN`` lie outside these ranges, so both must be
written before the channel is started. A ``COMMAND`` write with the start bit
set for a channel whose ``CFG`` or ``CODE_LEN`` still holds its reset value
answers SLVERR and changes nothing (no command, no new generation), also
when it sets the stop or correction bits. Start parameters (0x60 to 0x84)
and the handover registers (0x90, 0x94) can be written at any time. The
start parameters are copied into the channel when ``START`` is written, and
both sets are read when a handover is written. All reset to zero.

A start, from ``START`` or from a handover, also tells tracking and the
lock unit the channel's band, the ``SEC_LEN`` of each component and whether
each component's ``COMP_CFG`` source is on (not 0), as last written. The
lock unit takes a channel started with both sources on as one with two
components (see the C/N0 estimate of the lock interface).

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - ``CFG``
     - RW
     - [1:0] band (0 L1, 1 L5), [4] dump record enable, [12:8] early
       spacing ``d``, [20:16] very-early spacing ``D``
   * - 0x04
     - ``CODE_LEN``
     - RW
     - [13:0] chips per primary epoch, at least 8
   * - 0x08
     - ``CODE_RATIO``
     - RW
     - [23:0] carrier-to-code ratio, LSB 2^-30 (L1 C/A: 697,235, L5: 9,336,885)
   * - 0x20, 0x40
     - ``COMP_CFG``
     - RW
     - [1:0] source (0 off, 1 LFSR, 2 memory, which a start also sends to
       the lock unit), [4] BOC(1,1), [20:16] ``STAGES_A``, [28:24]
       ``STAGES_B``
   * - 0x24, 0x44
     - ``COMP_TAPS``
     - RW
     - [15:0] ``TAPS_A``, [31:16] ``TAPS_B``
   * - 0x28, 0x48
     - ``COMP_INIT``
     - RW
     - [15:0] ``INIT_A``, [31:16] ``INIT_B``
   * - 0x2C, 0x4C
     - ``COMP_SHORT``
     - RW
     - [13:0] ``SHORT_LEN_A`` (0: no short cycle)
   * - 0x30, 0x50
     - ``COMP_MEM``
     - RW
     - [13:0] ``MEM_BASE``, code RAM word address
   * - 0x34, 0x54
     - ``COMP_SEC``
     - RW
     - [13:0] ``SEC_BASE``, [26:16] ``SEC_LEN`` (0 to 1024)
   * - 0x38, 0x58
     - ``COMP_START``
     - RW
     - [15:0] ``START_STATE_A``, [31:16] ``START_STATE_B``
   * - 0x3C, 0x5C
     - ``COMP_START2``
     - RW
     - [13:0] ``START_COUNT_A``, [25:16] ``SEC_INDEX``
   * - 0x60, 0x64
     - ``START_INDEX``
     - RW
     - Sample index of the first processed sample, low and high word
   * - 0x68, 0x6C
     - ``CARR_FREQ``
     - RW
     - Initial loop carrier frequency, 48-bit signed, LSB 2^-48
       cycles/sample; low word, then [15:0] of the high word
   * - 0x70
     - ``CARR_RATE``
     - RW
     - Initial frequency rate, 32-bit signed, LSB 2^-58 cycles/sample^2
   * - 0x74, 0x78
     - ``CODE_FREQ``
     - RW
     - Initial loop code word, 48-bit unsigned, LSB 2^-48 chips/sample
   * - 0x7C
     - ``CODE_CHIP``
     - RW
     - [13:0] VE chip index at the start sample
   * - 0x80, 0x84
     - ``CODE_FRAC``
     - RW
     - VE chip fraction at the start sample, 48 bits
   * - 0x88
     - ``COMMAND``
     - W1S
     - [0] start, [1] stop, [2] handover, [8] apply ``SEC_CORRECT`` to
       data, [9] to pilot; start and stop together act as a start; the
       handover bit must be written alone; reads return zero
   * - 0x8C
     - ``SEC_CORRECT``
     - RW
     - [9:0] data amount, [25:16] pilot amount
   * - 0x90
     - ``HANDOVER``
     - RW
     - [5:0] source channel, [11:8] source epoch length in L5 epochs (1
       for GPS C/A, 4 for Galileo E1; 0 acts as 1), [23:16] secondary skip
       in L5 epochs (see the handover of the channel interface)
   * - 0x94
     - ``HANDOVER_OFFSET``
     - RW
     - Samples from the source's epoch start to the target's start, 32-bit
       unsigned
   * - 0xA0
     - ``STATUS``
     - RO
     - [1:0] state (0 idle, 1 armed, 2 running), [7:4] generation, [8]
       start late, [9] handover refused, [10] aiding on, [11] handover in
       flight with this channel as target; reading it takes a snapshot of
       0xA4 to 0xBC
   * - 0xA4
     - ``CODE_POS``
     - RO
     - [15:0] VE epoch count, [29:16] VE chip (snapshot)
   * - 0xA8
     - ``CODE_PHASE``
     - RO
     - ``phi[47:16]`` (snapshot)
   * - 0xAC
     - ``CARR_CYCLES``
     - RO
     - Whole-cycle count (snapshot)
   * - 0xB0
     - ``CARR_PHASE``
     - RO
     - ``theta[47:16]`` (snapshot)
   * - 0xB4, 0xB8
     - ``CARR_FREQ_NOW``
     - RO
     - Total frequency ``f``, 48-bit signed; low word, then [15:0] of the
       high word (snapshot)
   * - 0xBC
     - ``SEC_POS``
     - RO
     - [9:0] data secondary index, [25:16] pilot secondary index (snapshot)

Requests that meet
^^^^^^^^^^^^^^^^^^

* The command of a ``COMMAND`` write is on the port of the channel's bank
  in the cycle in which the write's answer is given, that is the cycle in
  which ``BVALID`` rises (``PREADY`` in the compact build), independent of
  the slot. A command that reaches the bank in cycle ``t`` discards the
  channel's samples in flight in the bank's pipeline, and the pass that
  reads the channel's slot in cycle ``t + 2`` sees the new state. A start
  and a stop of one channel are executed in the order their writes
  complete on the register bus, so a stop written after a start always
  leaves the channel idle, whatever the start index.
* A ``SEC_CORRECT`` command waits in the bank for the channel's next prompt
  epoch boundary (see the secondary codes of the channel interface). An NCO
  update correction applied on that boundary is added with it.
* A snapshot taken by ``STATUS`` is consistent, because all its fields belong
  to the same sample. There is one snapshot for all channels, so reads of
  0xA4 to 0xBC of any channel return the snapshot of the channel whose
  ``STATUS`` was read last.
* A ``COMMAND`` write that starts or stops the channel and also sets bit 8 or
  9 issues the start or stop first and the correction in the next cycle, so
  the start or stop reaches the bank one cycle before the answer and the
  correction in the cycle of the answer.
* A handover takes the command output only in cycles in which no register
  access issues a command, so its ``CmdCapture`` and ``CmdStart`` never
  displace a host command. Its cancel and refusal rules are given in the
  handover section above.
