Host interface and core integration
===================================

The host reaches the block through one register slave, ``lgn_regs_axil``
(AXI4-Lite) in the full build and ``lgn_regs_apb`` in the compact build.
Both are thin front ends around one register sequencer, ``lgn_regs_global``,
which holds the global registers itself and passes every other access to the
unit that owns the region, over a simple register bus (``reg_req_t`` and
``reg_rsp_t``). Channel registers and channel commands live in
``lgn_chan_ctrl``. ``lgn_core`` wires all units together and is shared by
the full and compact tops, ``lgn_gnss_top`` is the full build and
``lgn_gnss_compact_top`` the compact one.

AXI4-Lite slave
---------------

Write address, write data and read address each have a one-entry slot. A
slot takes its channel's transfer as soon as it is empty, so ``AW`` and
``W`` are accepted in either order and independently of each other. A write
leaves its slots once both are full and the B channel is free, and a read
once the R channel is free. Only one access is in flight at a time. When a
read and a write are both waiting they take turns.

The access is decoded when it leaves the slots:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Addresses
     - Target
     - Register bus port
   * - 0x00000 to 0x00FFF
     - Global registers, answered here
     - \-
   * - 0x01000 to 0x017FF
     - L1 input conditioning
     - ``PortInputCondL1``
   * - 0x01800 to 0x01FFF
     - L5 input conditioning (two-band builds)
     - ``PortInputCondL5``
   * - 0x02000 to 0x02FFF
     - Measurements and DMA
     - ``PortMeasDma``
   * - 0x03000 to 0x03FFF
     - Acquisition engine
     - ``PortAcq``
   * - 0x04000 to 0x06FFF, 0x20000 + 0x100 c, 0x30000 + 0x100 c,
       0x50000 + 0x100 c
     - Tracking, with the gain (0x05000, 0x50000) and lock (0x06000,
       0x30000) regions
     - ``PortTracking``
   * - 0x07000 to 0x07FFF
     - Aiding receiver (full build)
     - ``PortAid``
   * - 0x10000 + 0x100 c
     - Channel control
     - ``PortChannel``
   * - 0x40000 to 0x4FFFF
     - Code RAM window
     - ``PortCodeRam``

Every other address, channels beyond the build's channel count and any
write whose ``WSTRB`` is not all ones are answered with SLVERR without a
register bus access. A unit sees the full 20-bit
address and decodes its own offsets. The request stays valid until the unit
answers with ``rsp.ready`` for one cycle, so a unit may take any number of
cycles up to the answer bound of 64 (``RegAnswerCycles``). A unit must not
take the same request twice, which it avoids by ignoring ``valid`` in the
cycle in which its ``rsp.ready`` is high. The sequencer and both slaves
assert the bound, so a unit that never answers stops the simulation rather
than hanging the bus silently.

A global register read gives ``RVALID`` two cycles after the ``AR``
handshake, and a global write gives ``BVALID`` two cycles after the later of
the ``AW`` and ``W`` handshakes. A unit access adds the unit's own latency.
The ready outputs rise at the first clock edge after reset is released, so
an access presented in the first cycle after reset is taken one cycle
later.

APB slave
---------

The APB slave hands an access to the sequencer in the first cycle with
``psel`` high and no access open, without waiting for ``penable``. That
saves a cycle, and it also takes an access whose setup cycle fell in reset,
because the master then holds ``psel`` and ``penable`` until ``pready``. The
answer is registered, so ``pready`` rises two cycles after the setup cycle
for a global register and one cycle later for each cycle that a unit takes
beyond the first. The access closes in the cycle with ``psel``, ``penable``
and ``pready`` high.

Interrupts and counters
-----------------------

The core registers every event pulse once before it reaches the global
block, so a status bit is set two cycles after its unit's pulse and
``irq_o`` follows one cycle later. The counters add the number of events of
a cycle, because the banks can report several late or stale updates in the
same cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Status bit or counter
     - Source
   * - ``SAMPLE_TIMING``
     - ``timing_error_o`` of the sample bus
   * - ``DUMP_OVERFLOW``
     - ``overflow_o`` of the dump arbiter
   * - ``UPDATE_LATE``
     - ``update_late_o`` of the banks (any bank for the status bit, the
       number of banks for the counter)
   * - ``START_LATE``
     - ``start_late_o`` of any bank
   * - ``STALE_UPDATE_COUNT``
     - ``update_stale_o`` of the banks
   * - ``STALE_DUMP_COUNT``
     - ``stale_dump_o`` of tracking
   * - Bits 4 to 9
     - ``irq_event_o`` of the measurement unit
   * - ``MODE_CHANGE``, ``GAIN_LIMIT``
     - ``mode_change_o`` and ``gain_limit_o`` of tracking
   * - ``NOTCH``
     - ``notch_event_o`` of input conditioning, either band
   * - ``RECORD_FIFO``
     - ``irq_event_o`` of the measurement unit (compact build)
   * - ``AID_DROP``
     - ``aid_drop_o`` of channel control
   * - ``HANDOVER_REFUSED``
     - ``handover_refused_o`` of channel control
   * - ``ACQ_DONE``
     - ``done_o`` of the acquisition engine

The aiding counters are not global counters. ``lgn_aid_rx`` keeps them in
its own region, and channel control sends it one pulse per decided record
(``aid_accept_o`` or ``aid_drop_o``).

Channel control
---------------

A channel's configuration (``CFG``, ``CODE_LEN``, ``CODE_RATIO`` and the
first six words of each component block) lives in the bank that runs the
channel. Channel control reaches it over the configuration port, one
register word per access (``cfg_req_t`` and ``cfg_rsp_t``). The core gives
every bank its own register stage for the request, like the command
broadcast, and ORs the answers, because only the bank of the channel answers
and the others give zero. A bank answers a read in the cycle after it sees
it, and applies a write on the same edge.

Channel control keeps the rest of the channel registers itself. The start
parameters, the correction amounts and the handover settings
(``chan_stored_t``, 436 bits per channel) are only ever read by a register
access, so they sit in a RAM of one word per channel behind ``lgn_ram_sp``,
which builds two ``fakeram7_64x256`` macros in the full build and two in the
compact build. The generation, the configuration fields that a start sends
to tracking in ``chan_cmd_t.track`` (band, whether each component's source
is on and both secondary lengths) and one flag each for ``CFG`` and
``CODE_LEN`` (``chan_held_t``) stay in flops, because the handover and
aiding paths read the band and generation of any channel at any time. The
flags tell whether the register has been written since reset. Channel
control updates them from the configuration writes it accepts, and refused
writes change nothing, so a set flag means that the register holds a value
in its range.

The RAM has no reset. A flop per channel records that its word has been
written since reset, and a word without it reads as zero, so every register
keeps its reset value of zero. The word is read in the cycle that accepts
the access and arrives in the next, and it is written back in the execute
cycle. The next access is accepted only after the answer, so the port never
sees a read and a write in one cycle, and the RAM adds no cycle to an access.

An access to a register that channel control holds takes three cycles. In
the first, the channel's register record (the RAM word and the flops) and
its live status from the bank are registered. In the second, the access is checked and applied: the record
is written back whole, and a ``COMMAND`` write issues its command. The
answer follows in the third cycle. An access to a configuration word also
reads that word from the bank in its first cycle and waits for the answer,
five cycles in all, and a write that passes the checks goes out to the bank
in its last cycle. The next access cannot be taken before the answer, so it
always sees the word written. A ``COMMAND`` write that starts or stops the
channel and also asks for a secondary correction issues the start or stop
first and the correction one cycle later, and is answered after both. A
``START`` of a channel whose ``CFG`` or ``CODE_LEN`` has not been written is
refused with SLVERR and issues nothing.

Channel control is built from four modules. ``lgn_chan_ctrl`` runs the
access pipeline (accept, select, wait, execute and answer) and connects the
others and the aiding and handover paths. ``lgn_chan_store`` keeps the
records, both the flops and the RAM, and looks up the state, band and
generation of the handover source and of a waiting aiding record.
``lgn_chan_access`` checks and decodes an access, reads and writes the
bank's configuration words and keeps the ``STATUS`` snapshot.
``lgn_chan_issue`` builds the host's commands, holds the command register
that the handover and aiding paths share, and keeps the handover refusal
flags.

We count the generation of every channel here. Every start and stop
increments it, and the command carries the new value. A correction command
carries the current generation. Configuration writes are refused unless the
bank reports the channel idle with the generation of the last start or stop
issued. This closes the window between a ``START`` write and the bank
turning the channel armed, in which the status still reads idle. It relies
on the bank taking the generation of every start and stop command into its
status, including a stop of an idle channel.

Reading ``STATUS`` registers every status field of the channel in one cycle
and keeps the snapshot fields for the reads of 0xA4 to 0xBC. There is one
snapshot for all channels, so those reads return the snapshot of the
channel whose ``STATUS`` was read last.

A correction command carries its amounts and per-component apply flags in
``data_corr`` and ``pilot_corr`` of ``chan_cmd_t``.

Aiding receiver
---------------

``lgn_aid_rx`` parses the stream one beat at a time. A beat with ``tlast``
and clear reserved bits is pushed into an ``lgn_fifo`` of eight records
(``aid_req_t``, 95 bits each, in flops) on the edge that takes it. A beat
without ``tlast`` opens a record that is dropped up to and including its
last beat, and the malformed count is taken on that edge. ``tready`` is a
flop loaded with "not full" for the level of the next cycle, so it falls on
the edge that fills the FIFO and rises on the edge after the pop that frees
an entry. The unit answers its registers in the cycle after the request,
with zero data except for a good read and no error outside an answer.

Aiding commands and handover
----------------------------

Channel control sends three kinds of command besides those of the register
path: ``CmdAid`` for aiding records, and ``CmdCapture`` and ``CmdStart`` for
a handover. They share the command register with the register path, and
they may use it only while no register access is in progress, from the
cycle channel control takes the access to its answer. The handover goes
before an aiding record. This gives two guarantees: no two commands meet in
one cycle, and a record or a handover always sees the channel record that
the last access wrote back, including its generation. In the cycle one of
them takes the command register, channel control takes no new register
access, so back-to-back accesses cannot hold a record for more than the
access in progress.

``lgn_aid_cmd`` pops one record at a time and scales its frequency and rate
to L5 in ``lgn_aid_scale`` (five cycles from the pop), whatever the band of
the channel, so that the decision itself is a 64-way lookup of the
channel's status and record and a 2-to-1 choice of terms. The scaler
multiplies by the constant 801,820,193 as eleven signed powers of two plus
the rounding half, summed as a tree of two-input adds with one register
level per add, four stages in all. Every add is as wide as the product
(input width plus 32 bits), so the 81-bit adds of the handover's frequency
scaler are the widest. Synthesis of ``lgn_chan_ctrl`` on its own
(``tools/synth.sh`` with that top) met the clock, with the four scalers as
its closest paths. The full top has not been synthesized with them yet.

``lgn_handover`` is a small sequencer. It takes the target's register
record at the handover write, looks up the source's status and record in
the next cycle, and refuses at once or sends ``CmdCapture`` with the
source's generation. A capture is refused when the bank says the source no
longer runs or the sync view says it is not tracking. When the bank's capture arrives it registers the
capture and the sync view of the source (``sync_chan_o`` names the source
for the whole handover, so the view of the previous cycle is the source's).
A capture whose epoch count is 0 or 1 sends it back to ask for the next
epoch, and an assertion checks that no target is started from such a
capture. Otherwise it starts both scalers and the bit-phase remainder, and
then the two secondary remainders. The remainders are restoring, one
dividend bit per cycle, in
``lgn_serial_rem``: 16 cycles for ``E mod P`` and 14 for ``p_L5 mod
SEC_LEN``. From the capture to the request for ``CmdStart`` takes about 35
cycles, and the grant waits at most for the access in progress. On the
grant channel control writes the new generation into the target's record.
A capture that is still outstanding after a cancel keeps the sequencer busy
until it arrives, because the bank answers every capture command and a
second handover must not take the first one's answer.

Core
----

``lgn_core`` takes the parameters ``NumChannels``, ``NumBands``, ``HasDma``,
``HasAiding``, ``HasNotch``, ``HasAcq`` and ``HostApb``, and builds
``ceil(NumChannels / 8)`` banks. Channel arrays are padded with idle
channels to whole banks. The reset input passes through ``lgn_rst_sync``,
and every unit runs on the synchronized reset.

Each bank has its own register stage for the sample bus, the slot count,
the measurement latch, and the command and update broadcasts. These copies
keep the wide nets to the eight banks short, and synthesis must keep them as
separate registers. Being equal, they would otherwise be joined into one, so
the block that writes them carries the ``keep`` attribute, and ``make synth``
counts the copies of each register in the netlist and fails when one is
missing. The banks therefore see all of them one cycle later than
tracking and the measurement unit. The relative timing of the sample bus,
the slot count and the measurement latch is unchanged, and a command or an
update reaches every bank in the same cycle.

The core ORs the eight banks' captures (at most one is valid in a cycle)
into channel control and connects tracking's sync view to it. In the
compact build there is no ``lgn_aid_rx``, ``s_axis_aid_tready_o`` is low,
the aiding region answers SLVERR and no record reaches channel control.

The testbench can monitor the following core signals by hierarchical
reference (``u_core`` in ``lgn_gnss_top``):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Contents
   * - ``sample_bus``
     - Sample bus (``sample_bus_t``) before the bank copies
   * - ``cmd_valid``, ``cmd``
     - Channel commands from channel control
   * - ``cfg_req``, ``cfg_rsp``
     - Configuration port of channel control, before the bank copies
   * - ``dump_valid``, ``dump_ready``, ``dump``
     - Epoch dump stream from the dump arbiter to tracking
   * - ``update_valid``, ``update``
     - NCO updates from tracking, before the bank copies
