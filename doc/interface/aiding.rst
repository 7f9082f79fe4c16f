Aiding
------

An external navigation filter can aid every channel's carrier loop with the
line-of-sight Doppler, its rate and the jerk magnitude. The records come in
on the AXI4-Stream slave ``s_axis_aid_*`` of the full build and wait in a
FIFO of eight records in the aiding receiver. Channel control takes them
from the FIFO in order, scales the terms to the channel's band and sends
each to the channel's bank as a ``CmdAid`` command, and the jerk to the gain
unit. The bank folds the aiding terms into or out of its loop frequency
word on one sample (see the carrier NCO of the channel interface), so
turning aiding on or off never steps the NCO. The compact build has no
aiding port and no aiding receiver.

Stream
~~~~~~

A record is one beat of 128 bits with ``tlast`` high. A beat is taken in a
cycle in which ``tvalid`` and ``tready`` are both high.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Bits
     - Field
   * - [5:0]
     - Channel
   * - [6]
     - ON: 1 turns aiding on (or moves it) with these terms, 0 turns it off
       and the terms are ignored
   * - [7]
     - Reserved, must be zero
   * - [47:8]
     - Line-of-sight Doppler at L1, 40-bit signed, LSB 2^-48 cycles/sample
       (1.705e-7 Hz), range +-2^39 LSB (+-93.75 kHz)
   * - [79:48]
     - Doppler rate at L1, 32-bit signed, LSB 2^-58 cycles/sample per
       sample (0.0080 Hz/s), the unit of ``CARR_RATE``
   * - [95:80]
     - Line-of-sight jerk magnitude, unsigned, LSB 2^-8 m/s^3, the unit of
       the gain unit's jerk
   * - [127:96]
     - Reserved, must be zero

A record is the beats up to and including a beat with ``tlast`` high. A
record of more than one beat, or a one-beat record with a reserved bit set,
is malformed. All its beats are taken and dropped, and it counts once in
``AID_MALFORMED_COUNT``, in the cycle after its last beat is taken. A
well-formed record enters the FIFO in the cycle after its beat is taken.

``tready`` comes from a flop. It is low while the block is in reset, goes
high in the first cycle after the synchronized reset is released (on the
third rising edge after ``rst_ni`` rises), and is then low exactly while
the FIFO holds eight records. A beat offered in the first cycle after reset
therefore waits one cycle and is taken. Reset drops the records in the FIFO
and a record whose beats have been partly taken, and the stream restarts at
a record boundary, so the first beat after reset starts a record.

Channel control
~~~~~~~~~~~~~~~

Channel control takes one record at a time from the FIFO and forms its
terms for both bands in five cycles. It then holds the record until a cycle
in which no register access of the channel block is in progress (from the
cycle the access is taken to its answer) and the handover has no command to
send, and in that cycle it decides. While a record or a handover command
waits, channel control takes no new register access, so a record waits at
most for the access in progress and for one handover command. The decision
is:

* The record is dropped, and counts in ``AID_IDLE_COUNT`` and sets the
  ``AID_DROP`` status bit (10), when the channel is not running. A channel
  is running when its ``STATUS`` shows the running state with the
  generation of the last ``START``, ``STOP`` or handover written for it. A
  channel that has been started or stopped but whose bank has not yet taken
  that command is therefore not running, nor is an armed channel or a
  channel number outside the build.
* Otherwise channel control sends one ``CmdAid`` with the channel's
  generation and the terms at the channel's band, and counts the record in
  ``AID_ACCEPT_COUNT``. A record with ON set sends its jerk to tracking in
  the same cycle.

An L1 channel takes the terms as they are. For an L5 channel the frequency
and the rate are both scaled by 115/154 with the constant
``K = round(115/154 * 2^30) = 801,820,193``:

``x_L5 = (x_L1 * K + 2^29) >>> 30``

where the product is exact and the shift arithmetic. For example a Doppler
of 2^30 LSB (183 Hz) at L1 becomes 801,820,193 LSB at L5, and -3 LSB
becomes -2 LSB. Without register traffic a record is decided on the
seventh clock edge after the edge that takes its beat, and its ``CmdAid``
is on the command output in the cycle after that edge. Channel control takes
the next record from the FIFO on the second edge after the decision, so two
decisions are at least eight cycles apart and a full FIFO drains in 64
cycles. The bank then applies every ``CmdAid`` of a channel on its own
sample. Under any register traffic a record that finds the FIFO empty is
decided at most 15 cycles after the edge that takes its beat, and each
record queued ahead of it adds at most 15 cycles more.

Registers
~~~~~~~~~

The aiding receiver answers the region at 0x07000 in one cycle. The
counters are 16 bits wide, saturate and are cleared by writing any value,
like the global error counters: an event in the cycle of the clearing write
is counted. In the compact build the whole region answers SLVERR.

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 8 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``AID_STATUS``
     - RO
     - 0
     - [3:0] records in the FIFO (0 to 8), [8] FIFO full
   * - 0x004
     - ``AID_ACCEPT_COUNT``
     - RW
     - 0
     - Records sent to a running channel as ``CmdAid``
   * - 0x008
     - ``AID_IDLE_COUNT``
     - RW
     - 0
     - Records dropped because their channel was not running
   * - 0x00C
     - ``AID_MALFORMED_COUNT``
     - RW
     - 0
     - Malformed records dropped at the stream

Every other address of the region answers SLVERR on read and write.

Requests that meet
~~~~~~~~~~~~~~~~~~

* A record and a host ``COMMAND`` write for the same channel: the host
  command goes first. The record is decided after the write has issued its
  command, and a ``START`` or ``STOP`` makes the channel not running until
  its bank has taken it, so the record is dropped and counted in
  ``AID_IDLE_COUNT``. A record decided before the write is sent with the
  old generation, and the bank then applies it before the command.
* A record for the target of a handover in flight is decided like any other
  record against the target's state and generation at that time. The
  handover's new generation counts from its ``CmdStart``, so a record for a
  running target decided before it is sent to the old track with the old
  generation, and one decided after it is dropped until the bank runs the
  new track. The handover's start clears the target's aiding, so aiding for
  the new track must be sent after ``STATUS`` of the target shows it running
  with the new generation.
* Records for one channel are applied in stream order, and a record is
  never reordered against a command of the channel that was issued before
  it.
