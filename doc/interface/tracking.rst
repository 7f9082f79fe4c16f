Tracking
--------

Tracking closes the carrier and code loops of every channel. It takes the
epoch dumps from the dump arbiter, sums them over each channel's coherent
interval of ``T`` epochs, runs the discriminators and the loop estimator, and
sends an NCO update back to the banks for every interval it closes. The
exact arithmetic of the sums and of the estimator is given in
:doc:`/tracking/loop`, and the discriminator outputs in
:doc:`/tracking/discrim`. This section gives what is seen at the ports and
registers of ``lgn_tracking``.

Every channel runs in one of two kinds of operation, chosen by the
``ADAPTIVE`` bit of its ``TRACK_CFG``. In host operation (the reset value)
the host programs the loop gains as fixed gain sets and gives bit sync and
its phase in ``TRACK_CFG``. In adaptive operation the gain unit computes the
gain sets and the lock and quality unit declares bit and secondary sync and
runs the mode machine. Both units sit inside tracking, beside the loop
engine, and are specified in :doc:`/interface/gain` and
:doc:`/interface/lock`. This section gives the streams between them and the
loop engine as the loop engine sees them.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 8 16 52

   * - Port
     - Dir
     - Type
     - Description
   * - ``dump_valid_i``, ``dump_ready_o``
     - in, out
     - 1, 1
     - Dump stream handshake. A dump transfers when both are high.
   * - ``dump_i``
     - in
     - ``epoch_dump_t``
     - Epoch dump, stable while ``dump_valid_i`` is high and ``dump_ready_o``
       low
   * - ``cmd_valid_i``, ``cmd_i``
     - in
     - 1, ``chan_cmd_t``
     - Channel commands from channel control, one per cycle at most, taken
       in the cycle they are valid (no handshake)
   * - ``aid_jerk_valid_i``, ``aid_jerk_i``
     - in
     - 1, ``aid_jerk_t``
     - Aided jerk of one channel from channel control, passed to the gain
       unit in the same cycle (see :doc:`/interface/gain`)
   * - ``update_valid_o``, ``update_o``
     - out
     - 1, ``nco_update_t``
     - NCO update, one cycle per update, at most one every four cycles
   * - ``lock_status_o``
     - out
     - 32 x 64
     - Lock status word of every channel
   * - ``sync_chan_i``, ``sync_view_o``
     - in, out
     - ``chan_t``, ``sync_view_t``
     - Sync view query: the channel in one cycle, its view in the next (see
       `Sync view`_)
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - Register bus for the regions 0x04000, 0x05000, 0x06000, 0x20000 +
       0x100 c, 0x30000 + 0x100 c and 0x50000 + 0x100 c
   * - ``stale_dump_o``
     - out
     - 1
     - One-cycle pulse for each dump dropped at the input by generation
   * - ``mode_change_o``
     - out
     - 1
     - One-cycle pulse when a channel's active loop mode changes, or the
       lock unit's mode-change pulse
   * - ``gain_limit_o``
     - out
     - 1
     - The gain unit's iteration-limit pulse
   * - ``lock_event_o``
     - out
     - 1
     - The lock unit's lock-event pulse

Dump input
~~~~~~~~~~

``dump_ready_o`` is high in at most one cycle of every four, so the sustained
rate is one dump per four cycles. A start that waits for the loop engine
takes the grid cycle before a dump, so with 64 starts pending a dump can
wait up to 264 cycles. ``dump_ready_o`` also stays low while the offered
dump belongs to a channel that entered the loop engine four or eight cycles
earlier. That only arises when one channel dumps twice within a few cycles,
which normal operation never does.

A transferred dump is dropped at the input and ``stale_dump_o`` pulses
(counted in ``STALE_DUMP_COUNT``) when its generation differs from the
channel's generation in tracking or when the channel has not been started.
Tracking takes the channel's generation from ``cmd_i.gen`` of every start
and stop command. A dump with ``partial`` set is dropped without a pulse.

NCO updates
~~~~~~~~~~~

Every interval that a running channel closes with its loop enabled produces
one update. The update for the interval whose last dump has sample index
``n_e`` has ``apply_index = n_e + 80``. It carries the channel and generation
of the dump, the loop carrier frequency and rate, the loop code word and the
dump's ``aid_on``, so an update computed after aiding turned on or off
carries the new state. The update leaves ``update_o`` at most 300 cycles after
its dump transferred on the dump input. The loop engine takes 88 cycles,
63 of them in the discriminators.

A closed loop is supported with intervals of at least 80 samples, and,
because every channel starts at ``T = 1``, with epochs of at least 80
samples. With a shorter interval the next update can reach the bank before
the apply sample of the previous one and replace it, so every update of
such a loop may be lost (see :doc:`/tracking/loop`).

An update also carries the secondary-index corrections that the lock unit
asked for since the channel's previous update (see `Sync from the lock
unit`_). A correction with ``valid`` set and amount 0 only marks the
component synchronized in the bank.

No update is sent:

* while the channel's active gain set has its loop enable clear (open loop),
  although the estimator still follows the NCO as in :doc:`/tracking/loop`;
* for an interval that lost an epoch (see :doc:`/tracking/loop`);
* when the channel was stopped or restarted after the dump entered, that is
  when the update's generation no longer matches the channel's.

Channel commands
~~~~~~~~~~~~~~~~

Tracking takes one command in every cycle in which ``cmd_valid_i`` is high,
with no limit on how starts and stops follow one another.

A ``CmdStart`` sets the channel's generation to ``cmd_i.gen`` and marks it
running in that cycle. It also writes the channel's row of start fields from
``cmd_i.track`` (band, whether the data and pilot sources are on, and the
data and pilot secondary lengths), which tracking uses in place of the
channel configuration, and marks a start pending for the channel. A pending start holds the start values of the
command. The loop engine serves the pending starts round-robin, one every
four cycles, and a start that enters writes the channel's initial loop
context, so that nothing depends on RAM contents after reset:

* all sums, counters and flags cleared, ``T = 1``;
* frequency state from ``cmd_i.carr_freq`` and rate state from
  ``cmd_i.carr_rate``, the proportional term zero;
* code word from ``cmd_i.code_freq``;
* the sample reference set to ``cmd_i.start_index - 80``;
* the active gain set taken from the channel's pending slot if the set
  passes the checks under `Gain sets`_ for a start (``T = 1``). Otherwise a
  pending set is dropped and the channel starts with the open-loop set
  (loop disabled, FLL-only, every gain zero).

A start also clears the channel's lock-unit sync (bit sync and bit phase),
its waiting secondary corrections and its gain-limit flag, and sets its
mode-machine state to ``ChanModePullIn``.

A second start of a channel whose start is still pending replaces the
first, values and generation, so only the last one enters the loop engine.
A ``CmdStop`` sets the channel's generation to ``cmd_i.gen``, marks it not
running and cancels a pending start. ``CmdSecCorrect``, ``CmdAid`` and
``CmdCapture`` are ignored by the loop engine and the gain unit. The lock
unit takes a ``CmdSecCorrect`` as the end of a secondary search (see
:doc:`/interface/lock`), but it sends no sync event for it, so such a
correction does not lift a pilot's ``SyncClear`` in tracking.

A pending start enters the loop engine within ``4 N + 8`` cycles of the
last command of its channel, where ``N`` is the channel count
(264 cycles for 64 channels), and an assertion holds it to that. The start
values wait in a RAM, so the estimator row of a start is offered one cycle
after its channel is picked, and a pick waits one cycle when a start command
arrives in the same cycle. This adds up to two cycles before the estimator
row is written, and does not change the bound above.

Work in flight for an old generation (sums, pending writes, updates) is
dropped by the generation check. An update, an epoch observation or an
interval observation leaves only while its generation is the channel's, and
never in the cycle of a start or stop of its channel. The bank still
compares an update's generation with the channel's own and drops a stale
one there (see :doc:`/interface/channel`).

Aiding
~~~~~~

The bank splits a channel's carrier NCO into the loop part (``F`` and
``R``), which the updates write, and the aiding part (``A`` and ``Ra``),
which the aiding commands write (see :doc:`/interface/channel`). When
aiding turns on or off, the bank moves the terms between the two parts so
that the total frequency and rate do not jump. The estimator keeps the loop
part, so it makes the same move when the last dump of an interval shows an
aiding state other than the one in its row. Each dump carries ``aid_on``,
``aid_freq`` (``A``, LSB 2^-48 cycles/sample) and ``aid_rate`` (``Ra``, LSB
2^-58 cycles/sample per sample, the LSB of the NCO's ``R``) at its own
sample.

The estimator row holds the frequency state ``f`` (LSB 2^-64
cycles/sample), the rate state ``r`` (LSB 2^-74 cycles/sample per sample,
so ``R = r >>> 16``), the rate word ``R`` of the last update, the aiding
state ``a`` and the terms ``A0`` and ``Ra0`` of the previous interval's
last dump. For an interval whose last dump carries ``aid_on``, ``A`` and
``Ra``, and with ``N`` the samples since the previous interval (step 1 of
the interval update in :doc:`/tracking/loop`):

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Change
     - Rebase (64-, 48- and 32-bit wrapping)
     - Propagation and new row
   * - Off to on (``aid_on`` set, ``a`` clear)
     - ``f = f - (A << 16)``, ``r = r - (Ra << 16)``
     - ``f- = f + ((R N) << 6)`` with the old ``R``, then ``R = R - Ra``
   * - On to off (``aid_on`` clear, ``a`` set)
     - ``f = f + (A0 << 16)``, ``r = r + (Ra0 << 16)``, ``R = R + Ra0``
     - ``f- = f + ((R N) << 6)`` with the new ``R``
   * - No change
     - none
     - ``f- = f + ((R N) << 6)``

The row then takes ``a = aid_on``, ``A0 = A`` and ``Ra0 = Ra`` for every
interval, with the loop enabled or not. A start sets ``a``, ``A0`` and
``Ra0`` to zero, as the bank clears its aiding at a start.

Two points follow from the bank's rules. A dump taken after aiding turned
off carries zero terms, so the move back uses the terms kept from the
previous interval. And the bank keeps the total rate ``R + Ra`` across the
change, so the propagation runs at the old ``R`` when aiding turns on and at
the rebased ``R`` when it turns off. For example, with ``R = 1000`` and a
dump that turns on aiding with ``Ra = 300``, ``f-`` grows by ``1000 N``
LSB, and the next update carries a rate word near 700 with ``aid_on`` set,
to which the bank adds its ``Ra = 300``.

The rule is exact to within the terms' own LSB and the aiding rate over the
80 samples between a dump and its apply sample (``80 Ra``, below 10^-3 Hz at
the specified dynamics), provided aiding changes at most once per interval
and its terms stay the same from the previous interval's last dump to the
interval's last dump. An update that the bank drops as stale, because
aiding changed before its apply sample, leaves the estimator one update
ahead of the NCO, and the loop removes that error like any other.

Sync view
~~~~~~~~~

Channel control asks for the lock and sync state of one channel by putting
the channel number on ``sync_chan_i``, and ``sync_view_o`` gives the answer
in the next cycle, taken from the state of the cycle of the question. A
channel number of ``NumChannels`` or more gives a view of all zeros. The
handover uses the view to decide whether the source is tracking and which
of its phases it may carry over.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Meaning
   * - ``tracking``
     - Phase lock claimed and false lock clear, as in bits 1 and 2 of the
       lock status word. The lock unit keeps both flags in host and adaptive
       operation alike
   * - ``sec_sync``
     - The lock unit has declared secondary sync on the tracked component
       (``sec sync`` of ``LOCK_STATE``), in host and adaptive operation
       alike. A slip does not set it
   * - ``bit_sync``
     - Bit sync used by the loop: ``TRACK_CFG`` bit 8 in host operation,
       the lock unit's in adaptive operation
   * - ``bit_period``
     - ``Pb``, the ``TRACK_CFG`` bit period with 0 given as 1
   * - ``bit_phase``
     - The bit phase in the count of the dumps' 16-bit ``epoch`` field:
       ``(Bp - o) mod Pb``, where ``Bp`` is the bit phase in the count
       ``c`` (``TRACK_CFG`` or the lock unit's) and ``o`` is the channel's
       wrap offset, ``65536 mod Pb`` added once for every wrap of the field
       that the loop engine has seen

With this phase, an epoch with field value ``e`` starts a bit when ``(e -
bit_phase) mod Pb = 0``, without knowing how often the field has wrapped.
For example, a GPS C/A channel (``Pb = 20``) with ``Bp = 3`` that has
tracked through one wrap has ``o = 16`` and a view phase of 7. The loop
engine counts a wrap when the first dump after it arrives, one epoch after
the field wrapped, so an epoch field of 0 or 1 can belong to a wrap that
the view does not include yet. Channel control uses no capture with such
an epoch for a handover and captures a later epoch instead (see the
handover in the channel interface).

The bank marks a component synchronized at its first secondary correction,
and in either operation that can be the first slip of the search, long
before the search ends. Only the lock unit's declaration says that the
secondary index is right, so channel control takes a secondary index as a
phase only when ``sec_sync`` and the bank's flag are both set. ``sec_sync``
refers to the tracked component (the pilot when ``TRACK_CFG`` bit 0 is set)
and says nothing about the other one.

Gain sets
~~~~~~~~~

A gain set holds ``T``, the loop mode, the PLL and FLL forms, the loop
enable and seven gains. Each channel has one pending slot. It is written in
two ways:

* In host operation, the host writes the set into the staging registers of
  region 0x04000 and then writes ``GAIN_LOAD`` of a channel with the
  generation the set is meant for. That copies the staging registers into
  the channel's pending slot, replacing any set still pending.
* In adaptive operation, the gain unit sends a result (``gain_result_t``)
  with the generation and mode-machine state it was computed for, and it
  replaces any set still pending. A ``GAIN_LOAD`` write to an adaptive
  channel answers SLVERR and writes nothing.

A gain-unit result for a channel in host operation or not running, or whose
generation is not the channel's, is dropped on arrival and sets ``GAIN_EVENTS[4]``. Host
loads and gain-unit results share one alignment checker. A ``GAIN_LOAD``
write answers after the check (at most 40 cycles), and a host load is served
before a gain-unit result that waits in the same cycle.

The loop engine looks at a pending set only at an epoch where a new ``T``
may start (the boundary rule in :doc:`/tracking/loop`) and at a start. There
it takes the set when all of these hold, and drops it otherwise:

* the set's generation equals the channel's;
* in host operation the set's loop mode equals the mode in ``TRACK_CFG``,
  and in adaptive operation the mode-machine state of the result equals the
  channel's latest state from the mode machine;
* the set has ``T`` of 1 or more, and ``T = 1`` at a start or while the
  tracked component is not synchronized;
* once the component is synchronized, ``T`` divides, or is a multiple of,
  the component's period at the time the set was written.

The component is synchronized when it has bit sync (data) or secondary sync
(pilot with a secondary code). Bit sync and its phase come from
``TRACK_CFG`` in host operation and from the lock unit in adaptive
operation. Secondary sync of a pilot is the ``sec_sync`` flag of the dump
in both kinds of operation, and the lock unit's declaration does not enter,
except that a ``SyncClear`` hides the flag until the next declaration (see
`Sync from the lock unit`_). A pilot without a secondary code (``sec_len``
below 2) counts as synchronized. In adaptive operation a data component
with ``Pb`` below 2 is never synchronized, because the lock unit declares no
bit sync for it. Such a channel takes only sets with ``T = 1``, and the gain
unit sends it no others. The bank sets the dump flag at the first
slip of the search in either operation, so this check alone would let a
pilot take a set with ``T`` above one epoch while its index is still being
searched. The gain unit asks for such a set only once its status shows the
pilot synchronized, and that status follows the lock unit's declaration
(see :doc:`/interface/lock`). In host operation the host waits for the
declaration in ``LOCK_STATE`` before it loads such a set.

A taken set is active from the next epoch, and the interval that has just
closed still uses the previous set. Taking a set whose loop mode differs
from the active one pulses ``mode_change_o``. Every take and drop sets a bit
in the channel's ``GAIN_EVENTS`` and counts in ``GAIN_TAKE_COUNT`` or
``GAIN_DROP_COUNT``.

Streams to the lock and gain units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop engine sends two streams to the lock unit, each at most one item
every four cycles and without backpressure.

An epoch observation (``epoch_obs_t``) is sent for every dump that the loop
engine takes for a running channel, whatever its interval state, in the
cycle after the dump transferred. It holds the channel and generation, the
dump's ``epoch`` and ``index``, the tracked component (``pilot``), that
component's prompt and first-half prompt as dumped (no wipe-off), the
prompt and first-half prompt of the other component (``other_prompt``,
``other_half``, zero when its source is off), the tracked component's
``comp_dump_t`` fields, its secondary length from the start row (``sec_len``)
and the bit period field of ``TRACK_CFG`` as written (``bit_period``, where
0 means 1),
and the dump's ``aid_on``. A dump with ``partial`` set or of an old
generation gives no observation, and neither does a dump whose channel is
started or stopped in the cycle it transfers or in the next.

An interval observation (``interval_obs_t``) is sent for every interval
that a running channel closes, whether its loop is enabled or not, when the
discriminator result arrives. It holds the channel and generation, the
interval's ``T`` and loop mode, the discriminator phase and frequency
outputs, the interval's prompt sum ``S.P`` and the settling time
``settle`` of the gain set that ran the interval (in ms, from
``gain_set_t.settle``, 0 for a host set). It leaves one cycle after the
discriminator result, 77 cycles after the interval's last dump
transferred. It is not sent when its channel is started or stopped from
the cycle in which that dump transferred up to the cycle it would leave.

Channel commands go to the lock and gain units in the cycle they arrive.
The gain unit also receives the lock unit's gain status stream and the aided
jerk.

Sync from the lock unit
~~~~~~~~~~~~~~~~~~~~~~~

The lock unit sends sync events (``sync_event_t``), and tracking takes one
in every cycle, in host and adaptive operation alike. An event whose
generation is not the channel's, or that arrives in the cycle of a start or
stop of its channel, is dropped.

* ``SyncBit`` sets the channel's bit sync and its bit phase to
  ``bit_phase``, used by the loop from the next dump in adaptive operation.
  The phase is in the same count ``c`` as the ``TRACK_CFG`` bit phase (see
  :doc:`/tracking/loop`). In host operation the loop keeps the bit sync and
  phase of ``TRACK_CFG``, so the event changes nothing there.
* ``SyncSecSlip`` adds one to the waiting correction of the component named
  by ``pilot``, modulo that component's secondary length, and marks it
  valid.
* ``SyncSecDeclare`` marks the waiting correction of the component valid
  without changing its amount.
* ``SyncClear`` clears the sync of the component named by ``pilot``: bit
  sync for a data component, secondary sync for a pilot. A waiting
  correction of that component is dropped. For a pilot, tracking ignores
  the bank's synchronized flag from then on until the next
  ``SyncSecDeclare``, because the bank keeps its flag. The loop runs that
  component at one epoch again. In adaptive operation, when the channel's
  set has ``T`` above one epoch, the interval in progress is dropped at the
  channel's next epoch, because its sums mix wiped and unwiped epochs, and
  the open-loop set runs until the gain unit's set of one epoch is taken.
  Its frequency state is kept, so the NCO holds its frequency for those
  epochs. In host operation the host's set stays active and its intervals
  go on. A set with ``T`` above one epoch that the host loads is then
  dropped until the next declaration (see `Gain sets`_), so the host
  should load a set of one epoch when ``LOCK_STATE`` shows the clear. A
  clear of a data component changes nothing in the loop in host operation,
  where the bit sync is that of ``TRACK_CFG``.

A valid waiting correction goes out with the channel's next update and is
then cleared. The bank applies it at the update's sample and marks that
component's later dumps synchronized. A pilot in host operation whose
secondary offset is unknown thus gets the lock unit's winning offset
applied and declared without the host. The host reads the declaration
(``sec sync`` of ``LOCK_STATE``, ``LOCK_EVENTS[5]``) and may then load a
set with a longer ``T``.

The lock unit also sends mode-machine state changes (``mode_event_t``).
Tracking keeps the latest state of each channel for the gain-set check,
dropping an event whose generation is not the channel's.

False-lock steps (``freq_step_t``: channel, generation and ``down``) wait
per channel in flops until the channel's next interval update whose set has
the loop enabled, which adds the step to the frequency state (see
:doc:`/tracking/loop`). A step whose generation is not the channel's, that
arrives in the cycle of a start or stop of its channel, or that is for a
channel in host operation, is dropped. A start or stop drops a waiting
step, and a second step before the update replaces the first. A step that
arrives while an update of its channel is past the cycle in which the
estimator takes it waits for the next update.

Lock status word
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Meaning
   * - 0
     - Loop enabled in the active gain set and channel running, where
       running counts from the start command, also while the channel is
       armed
   * - 1
     - Phase lock, from the lock unit
   * - 2
     - False lock, from the lock unit
   * - 3
     - Bit sync used by the loop (``TRACK_CFG`` in host operation, the lock
       unit's in adaptive operation)
   * - 4
     - Secondary sync flag of the tracked component in the last dump used
   * - 6:5
     - Active loop mode (0 FLL-only, 1 FLL-assisted PLL)
   * - 7
     - Tracked component (0 data, 1 pilot)
   * - 15:8
     - Active ``T`` in epochs
   * - 18:16
     - Mode-machine state (``chan_mode_e``: 0 idle, 1 pull-in, 2 PLL
       start-up, 3 adaptive, 4 fallback, 5 lost, 6 re-entry), from the
       lock unit
   * - 19
     - Iteration limit of the last gain-unit result for the channel
   * - 23:20
     - Zero
   * - 31:24
     - C/N0 in steps of 0.25 dB-Hz, from the lock unit

Bits 1, 2, 18:16 and 31:24 are the lock unit's own flags
(``lock_flags_t``) and follow its rules, also for a channel in host
operation.

Registers, global block 0x04000
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The staging registers hold one gain set. Gains are floating point: a 16-bit
unsigned mantissa ``m`` in [15:0] and an exponent ``x`` in [21:16], with the
value ``G = m 2^-(16 + x)``. The units of each gain are given in
:doc:`/tracking/loop`. Counters saturate at 65,535 and are cleared by
writing any value.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 8 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``GAIN_CFG``
     - RW
     - 0
     - [7:0] ``T`` in epochs (1 to 255), [9:8] mode (0 FLL-only, 1
       FLL-assisted PLL), [13:12] PLL states (1 to 3), [17:16] FLL states (0
       to 2), [24] loop enable
   * - 0x004
     - ``GAIN_PLL_PHASE``
     - RW
     - 0
     - ``Gc``, PLL phase gain
   * - 0x008
     - ``GAIN_PLL_FREQ``
     - RW
     - 0
     - ``Gf``, PLL frequency gain
   * - 0x00C
     - ``GAIN_PLL_RATE``
     - RW
     - 0
     - ``Gr``, PLL rate gain
   * - 0x010
     - ``GAIN_FLL_FREQ``
     - RW
     - 0
     - ``Hf``, FLL frequency gain
   * - 0x014
     - ``GAIN_FLL_RATE``
     - RW
     - 0
     - ``Hr``, FLL rate gain
   * - 0x018
     - ``GAIN_DLL_PROP``
     - RW
     - 0
     - ``Dp``, DLL proportional gain
   * - 0x01C
     - ``GAIN_DLL_INT``
     - RW
     - 0
     - ``Di``, DLL integral gain
   * - 0x020
     - ``GAIN_TAKE_COUNT``
     - RW
     - 0
     - Pending sets taken (16 bits)
   * - 0x024
     - ``GAIN_DROP_COUNT``
     - RW
     - 0
     - Pending sets dropped (16 bits)

Registers, channel block 0x20000 + 0x100 c
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 8 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``TRACK_CFG``
     - RW
     - 0
     - [0] tracked component (0 data, 1 pilot), [5:4] loop mode that a
       host pending set must match, [8] bit sync, [12] ``ADAPTIVE``
       (1 adaptive operation, 0 host operation), [20:16] bit period ``Pb``
       in epochs (0 is used as 1), [28:24] bit phase ``Bp``, the count ``c``
       of an epoch that starts a bit. Bits 8 and 28:24 are used in host
       operation only.
   * - 0x04
     - ``GAIN_LOAD``
     - WO
     - \-
     - [3:0] generation; copies the staging set into the pending slot.
       SLVERR in adaptive operation.
   * - 0x08
     - ``TRACK_STATUS``
     - RO
     - 0
     - [7:0] active ``T``, [9:8] active mode, [12] loop enabled, [16] set
       pending, [23:20] generation, [24] running, [25] start pending,
       [27:26] band of the last start
   * - 0x0C
     - ``GAIN_EVENTS``
     - W1C
     - 0
     - Sticky: [0] set taken, [1] dropped by generation, [2] dropped by
       mode, [3] dropped by ``T`` (sync, alignment, or ``T`` other than 1 at
       a start), [4] gain-unit result dropped on arrival
   * - 0x10
     - ``LOCK_STATUS``
     - RO
     - 0
     - Lock status word

A write to a RO register and any access to an unassigned offset answer
SLVERR. ``TRACK_CFG`` can be written at any time and is used from the next
dump. The period and phase it gives must not change while the channel runs
with ``T`` above one epoch, because the current interval would then straddle
an edge. ``ADAPTIVE`` should be changed only while the channel is stopped.

Register regions
~~~~~~~~~~~~~~~~

Tracking passes each access to one of its units by address: 0x04000 and
0x20000 + 0x100 c to the tracking registers above, 0x05000 and 0x50000 +
0x100 c to the gain unit, and 0x06000 and 0x30000 + 0x100 c to the lock
unit. Every unit answers within 64 cycles (``RegAnswerCycles``). An address
outside the six regions answers SLVERR in the cycle after the access.

Requests that meet
~~~~~~~~~~~~~~~~~~

* A ``GAIN_LOAD`` or gain-unit result that completes while a dump of the
  same channel is in the loop engine: the engine decides on the set that was
  pending when the dump entered, and the new set lands after that decision
  and stays pending.
* A start command and a ``GAIN_LOAD`` with the new generation: the set is
  taken at the start when its write completed before the start entered the
  loop engine (one to four cycles after the command, or later while other
  starts wait). Otherwise it stays pending and is checked at the next
  boundary. Software should complete the ``GAIN_LOAD`` before it writes the
  start.
* A sync event and an update of the same channel in the same cycle: the
  update carries the corrections that were waiting before the event, and
  the event's correction waits for the next update.
* A start or stop and a sync or mode event of the same channel in the same
  cycle: the event is dropped. Its generation can only be the old one,
  because the lock unit sees the command in the same cycle.
