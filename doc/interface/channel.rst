Tracking channels
-----------------

Each channel has a carrier NCO, a code NCO, a code generator for its data
and pilot components, and twelve complex accumulators. Its state advances
once per sample while it runs. This section gives the exact arithmetic, so
that a model can predict every dump.

Channel life cycle
~~~~~~~~~~~~~~~~~~

A channel is idle, armed or running. The host programs its configuration
while it is idle, writes the start parameters and writes ``START``. The
channel is then armed. It processes its first sample at the first sample
``n >= START_INDEX`` for which it was already armed at sample ``n - 1`` and
all code RAM words of its components have been read (the current and next
primary word of a memory code, and the secondary word when ``SEC_LEN`` is 2
or more). The start is on time when that sample is ``START_INDEX``.
Otherwise it is late, and sets ``START_LATE`` in the channel status and the
``START_LATE`` interrupt bit. A start is on time when its command reaches the
bank at least one cycle before the sample bus shows the channel's slot for
sample ``START_INDEX - 1`` and, for memory codes, its words have been read.
With all eight channels of a bank started at once on memory and secondary
codes the reads take up to about 530 cycles. ``STOP`` makes the channel idle
at once. Its
accumulators are discarded and no dump is produced for the interrupted
epoch.

Every start, stop and handover increments the channel's 4-bit generation
(modulo 16). Dumps carry the generation they were made under, NCO updates
carry the generation they were computed for, and an update whose generation
differs from the channel's is dropped at the bank and counted in
``STALE_UPDATE_COUNT``. A start written while the channel is armed or
running restarts it with the new generation. The interrupted epoch produces
no dump. The generation in the channel status is that of the last start or
stop the bank has taken, including a stop of an idle channel, so software
can tell when a command has reached the channel.

Carrier NCO
~~~~~~~~~~~

The carrier NCO of a running channel holds:

.. list-table::
   :header-rows: 1
   :widths: 15 15 70

   * - Symbol
     - Width
     - Meaning
   * - ``theta``
     - 48, unsigned
     - Phase fraction, LSB 2^-48 cycle
   * - ``cycles``
     - 32, two's complement
     - Whole-cycle count, wraps modulo 2^32
   * - ``F``
     - 58, signed
     - Loop frequency, LSB 2^-58 cycles/sample
   * - ``R``
     - 33, signed
     - Loop frequency rate, LSB 2^-58 cycles/sample per sample (0.0080 Hz/s).
       Starts and updates write 32 bits, and the extra bit keeps a fold
       from wrapping.
   * - ``ON``
     - 1
     - Aiding on
   * - ``A``
     - 58, signed
     - Aiding frequency, LSB 2^-58 cycles/sample, zero while ``ON`` is clear
   * - ``Ra``
     - 32, signed
     - Aiding rate, in the unit of ``R``, zero while ``ON`` is clear

For every sample ``n`` that the channel processes, the wipe-off uses
``theta(n)``. The total frequency is ``f(n) = (F(n) + A(n)) >>> 10``, where
the sum is taken modulo 2^58 and ``f`` is 48-bit signed with LSB 2^-48
cycles/sample. The total rate is ``R + Ra``. The state then advances as
follows:

* ``{carry, theta(n+1)} = theta(n) + f(n)`` in 49-bit signed arithmetic.
  ``cycles`` increments when the unsigned phase wraps upward and decrements
  when it wraps downward.
* ``F(n+1) = F(n) + R(n)`` and ``A(n+1) = A(n) + Ra(n)``, both modulo 2^58.

At the start sample ``theta = 0``, ``cycles = 0``, ``F = CARR_FREQ << 10``,
``R = CARR_RATE``, and ``ON``, ``A`` and ``Ra`` are zero. The carrier phase
is never written after the start. ``F`` and ``R`` are changed by NCO
updates and by the aiding commands below, ``ON``, ``A`` and ``Ra`` only by
aiding commands and starts.

``A`` is held modulo 2^58 like ``F``, so ``f`` stays exact while ``A``
integrates ``Ra``. The dumps carry the aiding frequency as bits [49:10] of
``A``, a 40-bit signed value with LSB 2^-48 cycles/sample. That is ``A >>>
10`` only while ``|A >>> 10| < 2^39`` (93.75 kHz), and beyond it the field
wraps modulo 2^40. The stream's range bounds the term that a command
writes, but not the term that ``Ra`` integrates afterwards, so the source
of the aiding commands must keep the term within 2^39 LSB over its whole
life, for example by sending a new term before the integral gets there.

Aiding
~~~~~~

An aiding command carries the channel's generation, ``on`` and the terms
``freq`` (40-bit signed, LSB 2^-48 cycles/sample) and ``rate`` (32-bit
signed, the unit of ``R``), already scaled to the channel's band. The bank
drops it when the generation differs from the channel's or the channel is
not running (idle or armed) in the cycle the bank registers it. Otherwise
the command is taken by the channel's next pass, which is the first pass
that reads the channel's slot in cycle ``t + 1`` or later, with ``t`` the
cycle in which the command is on the bank's port. That pass processes
sample ``n`` with the old aiding state, and the command takes effect on the
state of sample ``m = n + 1``. A second aiding command for the channel
before that pass replaces the first. A start or stop discards a waiting
command.

The pass first advances the state to ``m`` as usual and then folds the
terms in, so that the total frequency and the total rate do not step when
aiding is switched on or off:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Case
     - State of sample ``m``
   * - Off to on
     - ``F(m) -= freq << 10``, ``R(m) -= rate``, ``A(m) = freq << 10``,
       ``Ra(m) = rate``, ``ON = 1``. ``f(m)`` and the total rate are those
       of the unaided advance.
   * - On to off
     - ``F(m) += A(m)``, ``R(m) += Ra(m)``, ``A(m) = 0``, ``Ra(m) = 0``,
       ``ON = 0``. ``f(m)`` and the total rate are unchanged.
   * - On to on
     - ``A(m) = freq << 10``, ``Ra(m) = rate``. ``F`` and ``R`` are
       unchanged, so ``f(m)`` steps by the change of the aiding term.
   * - Off to off
     - Nothing changes.

For example, a channel tracking at ``f = IF + 0.000625`` (30 kHz of
Doppler at 48 Msps) that takes an aiding command with ``freq`` equal to
that Doppler keeps ``f(m)`` exactly, while its loop word ``F`` drops to
``IF << 10`` plus the loop's residual. The code frequency of sample
``m`` follows the new ``f(m)`` through the carrier aiding below.

Carrier wipe-off
~~~~~~~~~~~~~~~~

The top five bits of the phase select a sine and cosine pair,
``k = theta[47:43]``, with

``c(k) = round(7 cos(2 pi (k + 0.5) / 32))`` and
``s(k) = round(7 sin(2 pi (k + 0.5) / 32))``,

rounded half away from zero, which gives values from -7 to 7. The wiped
sample of the channel's band is

``Ib = I c(k) + Q s(k)`` and ``Qb = Q c(k) - I s(k)``,

that is the input multiplied by ``exp(-j 2 pi theta)``. A positive carrier
frequency word therefore follows an input whose phase advances.

Code NCO and replica
~~~~~~~~~~~~~~~~~~~~

The code NCO tracks the very-early (VE) tap. Its state is the chip fraction
``phi`` (48 bits, LSB 2^-48 chip), the chip index ``chip`` (0 to
``CODE_LEN - 1``) and the epoch count of the VE tap. The code frequency used
for sample ``n`` is

``fc(n) = CODE_FREQ + ((f(n) - IF(band)) * CODE_RATIO) >>> 30``

where ``CODE_FREQ`` is the loop's code word (48-bit unsigned, LSB 2^-48
chips/sample), ``IF(band)`` the band's IF word from the global registers
(48-bit signed, same LSB as ``f``) and ``CODE_RATIO`` the channel's
carrier-to-code ratio (24-bit unsigned, LSB 2^-30). The product is exact and
the shift is arithmetic (floor). ``fc`` must stay below 2^46 (0.25
chips/sample), so the VE position moves by at most two eighth-chips per
sample. The code phase then advances as ``{chip, phi} += fc(n)`` with
``chip`` wrapping at ``CODE_LEN`` and the VE epoch count incrementing on
that wrap.

Positions are counted in eighth-chips. The VE tap of sample ``n`` is at the
absolute eighth-chip position ``G(n) = 8 (E_ve CODE_LEN + chip) +
phi[47:45]`` after the update of sample ``n - 1``; in other words the taps of
the start sample come from the programmed ``CHIP`` and ``CODE_FRAC``. With
early spacing ``d`` and very-early spacing ``D`` (1 <= d <= D <= 16, in
eighth-chips) the five taps are at:

.. list-table::
   :header-rows: 1

   * - Tap
     - Position
   * - VE
     - ``G``
   * - E
     - ``G - (D - d)``
   * - P
     - ``G - D``
   * - L
     - ``G - D - d``
   * - VL
     - ``G - 2D``

The replica value at position ``p`` of a component is ``+1`` when the code
bit is 0 and ``-1`` when it is 1, where the code bit is that of chip
``floor(p / 8) mod CODE_LEN``, exclusive-ORed with ``(p mod 8) >= 4`` when
the component's BOC(1,1) subcarrier is on. A component whose source is off
has replica 0 on every tap. At positions behind the start position the
replica of a component that is not off is +1, with no subcarrier. This
affects the late taps of the first samples after a start, which can fall in
the first whole epoch.

Code sources
~~~~~~~~~~~~

A memory code has chip ``k`` at bit ``k mod 32`` of code RAM word
``MEM_BASE + floor(k / 32)``, bit 0 first.

An LFSR code is the exclusive OR of two Fibonacci shift registers A and B of
``STAGES_A`` and ``STAGES_B`` stages (1 to 16). For each chip the code bit is
``A[STAGES_A - 1] ^ B[STAGES_B - 1]``, after which each register shifts by
one: ``A = ((A << 1) | parity(A & TAPS_A)) & (2^STAGES_A - 1)``, and the same
for B. A short cycle is programmed by a nonzero ``SHORT_LEN_A``: a counter
of A's chips runs beside A, and when it reaches ``SHORT_LEN_A - 1`` the next
chip reloads A with ``INIT_A`` and the counter with zero instead of shifting.
At chip 0 of every epoch A, B and the counter are loaded with ``INIT_A``,
``INIT_B`` and zero. At the start the registers hold ``START_STATE_A``,
``START_STATE_B`` and ``START_COUNT_A``, which are the values for the start
chip. The hardware has no jump-ahead, so firmware computes them for a start
at a nonzero chip.

For example a GPS C/A code uses ``STAGES = 10``, ``TAPS_A = 0x204`` (G1,
stages 3 and 10), ``TAPS_B = 0x3A6`` (G2, stages 2, 3, 6, 8, 9 and 10),
``INIT_A = 0x3FF`` and for ``INIT_B`` the G2 state that reproduces the
satellite's phase selection.

Secondary codes
~~~~~~~~~~~~~~~

A component with ``SEC_LEN`` of 2 or more has a secondary code of that many
bits, bit ``j`` at bit ``j mod 32`` of code RAM word ``SEC_BASE + floor(j /
32)``. The secondary index of the component starts at ``SEC_INDEX`` in the
epoch that contains the start sample and increments modulo ``SEC_LEN`` at
every prompt epoch boundary. ``SEC_INDEX`` and every correction amount must
be below ``SEC_LEN``, otherwise the index is undefined until it wraps. The bank does
not apply the secondary code to the accumulators. It reports, in each
dump, the index and the code bit of the epoch just finished, which the loop
wipes off. A correction adds its amount to the index modulo ``SEC_LEN`` and
sets the component's sync flag, also when ``SEC_LEN`` is below 2.

A correction carried by an NCO update is applied at the update's sample
``m``, with the rest of the update (normally ``n_e + 80``). A correction
applied on the last sample of an epoch is reported in that epoch's dump.

A host ``SEC_CORRECT`` command is taken by the first pass of the running
channel that sees it (the pass in cycle ``t + 2`` or later of the
``COMMAND`` rules in the channel registers), and is added at the first
prompt epoch boundary from that pass on, together with the increment. The
index therefore never changes inside an epoch because of a host command,
and the secondary bit of the new index is read while the next epoch runs.
For example, with epochs ending on samples 363 and 523, a command taken by
the pass of sample 300 or of sample 363 leaves the dump of sample 363 with
the old index and its bit, and sample 364 has the old index plus 1 plus the
amount. A later command for the same component before the boundary
replaces the earlier one. A start clears the flag and any waiting host
correction. With ``SEC_LEN`` below 2 the index stays zero and the bit is
zero.

Epochs and dumps
~~~~~~~~~~~~~~~~

An epoch is a primary-code period at the prompt tap. Sample ``n`` belongs to
prompt epoch ``e(n) = floor((G(n) - D) / (8 CODE_LEN))``, counted from the
start (it can be -1 at the start sample). The half-epoch prompts accumulate
only the samples whose prompt chip, ``floor((G(n) - D) / 8) mod CODE_LEN``, is
below ``floor(CODE_LEN / 2)``.

For every processed sample and every tap ``t`` with replica ``r_t(n)``:
``acc_t += r_t(n) (Ib(n) + j Qb(n))``, with each of the real and imaginary
parts saturating to the 24-bit range -2^23 to 2^23 - 1. Data taps use the
data replica and pilot taps the pilot replica. When the code step of a
processed sample ``n`` takes the prompt into a later epoch, that is when
``e(n + 1) > e(n)``, the channel accumulates sample ``n``, emits the dump of
epoch ``e(n)`` with index ``n`` and clears all twelve accumulators. A stop
after sample ``n`` therefore never loses that dump. The dump carries:

.. list-table::
   :header-rows: 1
   :widths: 20 12 68

   * - Field
     - Width
     - Meaning
   * - ``chan``
     - 6
     - Channel number
   * - ``gen``
     - 4
     - Generation at the time of the dump
   * - ``index``
     - 64
     - Sample index of the last sample of the epoch, ``n_e``
   * - ``epoch``
     - 16
     - ``e`` modulo 2^16 of the finished epoch
   * - ``partial``
     - 1
     - Set on the first dump after a start when its epoch did not begin at
       the start sample
   * - ``record_en``
     - 1
     - ``DUMP_RECORD_EN`` of the channel's ``CFG``, for the dump arbiter
   * - ``data``, ``pilot``
     - 12 each
     - Secondary index (10), secondary bit (1) and sync flag (1) of the
       finished epoch
   * - ``aid_on``
     - 1
     - ``ON`` of sample ``n_e``
   * - ``aid_freq``
     - 40
     - ``A(n_e) >>> 10``, signed, LSB 2^-48 cycles/sample
   * - ``aid_rate``
     - 32
     - ``Ra(n_e)``, signed
   * - ``acc[0..11]``
     - 48 each
     - ``I`` and ``Q``, 24 bits each, in the order data VE, E, P, L, VL,
       pilot VE, E, P, L, VL, data half prompt, pilot half prompt

The first dump after a start is partial unless the prompt position of the
start sample, ``G - D``, is zero, that is unless the prompt starts on eighth
0 of chip 0 (``G`` of the start sample is below ``8 CODE_LEN``). The prompt
epoch of the start sample is -1 when ``G < D`` and 0 otherwise. Dumps of one
channel leave the bank in epoch order.

NCO updates
~~~~~~~~~~~

An update names its channel and generation, the sample index ``m`` at which
it is applied (normally ``n_e + 80``), the loop carrier frequency and rate,
the loop code word, the aiding state it was computed under (``aid_on``),
and optional secondary-index corrections. The bank holds one pending update
per channel. When the channel processes sample ``n``, a pending update with
``m <= n + 1`` is taken by that pass. If its ``aid_on`` equals ``ON`` of
sample ``n + 1``, after any aiding command of the same pass, it replaces
the loop terms of sample ``n + 1``: ``F(n + 1) = carr_freq << 10``, ``R(n +
1) = carr_rate``, and ``CODE_FREQ`` from sample ``n + 1`` on. ``A`` and
``Ra`` are kept, so ``f(n + 1) = ((carr_freq << 10) + A(n + 1)) >>> 10``.
The bank does this in the pass of sample ``n`` because the code frequency
of sample ``n + 1`` depends on ``f(n + 1)`` through the carrier aiding
product. The update is on time when ``m = n + 1``. An update with ``m <= n``
is late. It is applied in the same way, counted in ``UPDATE_LATE_COUNT``
and raises the ``UPDATE_LATE`` status bit. An update is in time for sample
``m`` when it reaches the bank no later than the cycle in which the sample
bus shows the channel's slot for sample ``m - 1``. With ``m = n_e + 80``
tracking has 627 cycles from the dump leaving the bank. A sample whose slot
is cut off by an early strobe is not processed by the channel, and its state
carries over to the next processed sample. A second update for a channel
replaces a pending one that has not been applied.

An update is dropped and counted in ``STALE_UPDATE_COUNT`` in two cases.
When it reaches the bank, it is dropped if its generation differs from the
channel's or the channel is idle, and then applies nothing. When a pass
takes it, its loop terms and code word are dropped if its ``aid_on``
differs from ``ON`` of the sample it would be applied to. Such an update
was computed before the loop engine saw the aiding change, so its loop
frequency still holds, or lacks, the aiding term. Its secondary
corrections do not depend on the aiding state, so they are still applied
at sample ``n + 1`` as above. An update dropped in either case is never
counted as late.

Measurement latch
~~~~~~~~~~~~~~~~~

When the timebase marks a sample as a measurement sample, every bank latches
for each of its channels the state used for that sample: ``theta``,
``cycles``, the total frequency ``f``, the VE epoch count, ``chip`` and
``phi``, the generation, whether it runs, and the lock status word from
tracking. For a channel that
is idle or armed at the measurement sample only the generation, the running
flag (zero) and the lock status are defined.

Handover
~~~~~~~~

A handover starts an L5 channel (the target) from an L1 channel that is
tracking the same satellite (the source), so that the L5 channel needs no
acquisition. L1 and L5 code epochs are aligned in time, and an LFSR code can
only be started at chip 0, so the target starts at chip 0 on the sample at
which the source next starts a primary epoch, plus a programmed offset. The
host writes ``HANDOVER`` and ``HANDOVER_OFFSET`` in the target's block and
then ``COMMAND`` with bit 2 set. One handover can be in flight in the block.

The sequence is:

1. Channel control checks the write. It answers SLVERR and changes nothing
   when the target's ``CFG`` or ``CODE_LEN`` still hold their reset values
   (as for a start), when bit 2 is written together with any other
   ``COMMAND`` bit, or when a handover is in flight. It refuses the handover
   when the target's band is not L5, when the source is not running (as
   defined for aiding records: running with the generation of its last
   command) or is outside the build, or when the source's band is not L1.
   A refusal answers OKAY, sets ``HANDOVER_REFUSED`` in the target's
   ``STATUS`` and the ``HANDOVER_REFUSED`` status bit (12), and leaves the
   target untouched. The target's start registers (``CODE_FREQ``, the
   component start words, the ``COMP_CFG`` sources and ``SEC_LEN``) and the
   two handover registers are read at the write.
2. Channel control sends ``CmdCapture`` to the source with the source's
   generation. The source's bank answers at the first sample ``s`` after
   the command at which the source starts a primary epoch, with ``s``, the
   epoch count of that epoch, the total frequency ``f(s)``, the total rate,
   and the secondary index and sync flag of each component at ``s``. If the
   source is stopped or restarted first, the bank answers at once that it is
   not running and the handover is refused as in step 1. The handover is
   also refused when tracking's sync view of the source, read in the cycle
   the capture arrives, does not show it tracking (phase lock claimed and no
   false lock, see the tracking interface). A source in pull-in, fallback or
   lost therefore cannot hand over. A capture whose epoch count is 0 or 1
   is not used (see the captures at the epoch wrap below).
3. Channel control reads the source's bit sync from tracking and computes
   the target's start (below).
4. It issues ``CmdStart`` for the target with a new generation, exactly as
   a ``START`` does, so tracking, lock and gain see a start.

The target's start parameters are:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Parameter
     - Value
   * - Start index
     - ``s + HANDOVER_OFFSET``
   * - Carrier frequency
     - ``IF_L5 + (((f(s) - IF_L1) * K + 2^29) >>> 30)``, with ``f(s) -
       IF_L1`` in 49-bit signed arithmetic and the result taken modulo
       2^48; ``K = 801,820,193`` as for aiding, and ``IF_L1`` and ``IF_L5``
       as the global registers hold them when the capture arrives
   * - Carrier rate
     - ``(rate * K + 2^29) >>> 30`` of the source's total rate
   * - Code word
     - The target's own ``CODE_FREQ`` (carrier aiding of the code NCO does
       the rest)
   * - Chip and fraction
     - 0 and 0
   * - LFSR states and counts
     - The target's own ``COMP_START`` and ``COMP_START2`` of each component
   * - Band, components and secondary lengths
     - The target's own, as a ``START`` sends them (whether each
       ``COMP_CFG`` source is on, and each ``SEC_LEN``)
   * - Secondary indices
     - ``p_L5 mod SEC_LEN`` of each component, or the target's own
       ``SEC_INDEX`` without sync (below); 0 for a component whose
       ``SEC_LEN`` is below 2

The source's epoch phase ``p`` at ``s`` is, in source epochs, the pilot
secondary index when the pilot's sync flag is set, else the data secondary
index when the data's sync flag is set, in both cases only when the sync
view also shows declared secondary sync, because a bank sets its flag at
the first slip of a secondary search already. Without secondary sync it is
``(E - b) mod P`` when tracking holds bit sync for the source with period
``P`` of at least 2 and phase ``b``, where ``E`` is the captured epoch
count. Without any of these the
target takes its own ``SEC_INDEX`` start values. With ``L`` the source's
epoch length in L5 epochs and ``S`` the skip from ``HANDOVER``,
``p_L5 = p L + S``. The skip is the number of L5 epochs from the L5 epoch
whose start is nearest to ``s`` to the L5 epoch that holds the target's
prompt at ``START_INDEX``, whether the L5 epochs lead or lag the L1 epochs. The target starts with chip 0
at its VE tap, so its prompt at the start sample is still in the epoch
before the VE's. For example, with the VE tap one L5 chip (4.7 samples)
ahead of the prompt and the L5 epochs starting 72 samples after the L1
epochs, ``HANDOVER_OFFSET = 48,067`` puts the VE chip 0 at the start of the
second L5 epoch after ``s`` and the prompt on the last chip of the first
one, so the skip is 0, although the offset spans one whole 48,000-sample
epoch. For example a GPS C/A source with bit sync (``P`` 20,
``b`` 3) at epoch 1,000, ``L`` 1 and ``S`` 0 gives ``p = 17``, so an L5 data
component with a 10-bit Neumann-Hoffman code starts at index 7 and an L5
pilot component with a 20-bit code at index 17.

``CmdStart`` leaves channel control at most 96 cycles after the bank's
capture answer that it uses. The target must then read its code RAM words
before its first sample, which takes up to about 600 cycles when every
channel of its bank refills at once. The start is therefore never late for
``HANDOVER_OFFSET`` of 32 samples or more when the target's components read
nothing from the code RAM (LFSR codes and ``SEC_LEN`` below 2), and of 128
samples or more otherwise. GPS L5 and Galileo E5a always have secondary
codes, and we recommend an offset of about one L5 epoch, as in the example
above. A late start is flagged with ``START_LATE`` as for a host start, and
its code then starts at chip 0 on a later sample, off the signal by the
lateness.

A ``START`` or ``STOP`` written to the target while the handover is in
flight, up to its ``CmdStart``, cancels the handover. The host command goes
ahead, and the handover leaves the target untouched and is not refused. A
``START`` or ``STOP`` written to the source in the same time refuses the
handover, also after the capture has arrived.
After a cancel or a refusal that comes while the capture is outstanding,
the handover stays in flight until the bank has answered the capture,
which takes at most one source epoch. ``HANDOVER_BUSY`` in the target's
``STATUS`` shows the handover in flight, and ``HANDOVER_REFUSED`` is cleared
by the next accepted ``START``, ``STOP`` or handover write to the target.

Captures at the epoch wrap
^^^^^^^^^^^^^^^^^^^^^^^^^^

Tracking counts a wrap of the 16-bit epoch count only when the dump of
epoch 0 reaches it, so the bit phase of its sync view can still be one wrap
behind while the captured epoch count is 0 or 1. For GPS C/A (``P`` 20)
that puts ``p`` off by 16. Channel control therefore never starts a target
from such a capture. It sends another ``CmdCapture`` to the source instead,
and again after that, until a capture arrives whose epoch count is 2 or
more. Every capture is checked as in step 2 and can refuse the handover,
and the one that is used gives ``s``, ``E``, ``f(s)``, the rate, the
secondary indices and the sync view read with it. A bank answers a capture
command at the source's next epoch start, so when the first capture reads 0
or 1 the target starts from epoch 2. For example, with its first capture at
epoch 65,535 a handover uses that capture, and with its first capture at
epoch 0 it captures epochs 1 and 2 and starts the target at ``s +
HANDOVER_OFFSET`` with ``s`` the first sample of epoch 2, two source epochs
later than the first capture. The handover stays in flight through the
extra captures, and the cancel and refusal rules above hold for all of
them.

Handover capture
~~~~~~~~~~~~~~~~

A capture command asks the bank for the state of a running channel at the
start of its next prompt epoch, for a handover. At most one capture is
outstanding in the block. The bank answers every capture command exactly
once, on its ``capture_t`` output, valid for one cycle.

A capture command of the channel's generation, registered while the
channel is running, arms the capture. It is taken by the first pass that
reads the channel's slot in cycle ``t + 1`` or later, as an aiding command
is. From that pass on, the first pass of a sample ``n`` that ends a prompt
epoch (a pass that dumps) answers. The captured sample is ``s = n + 1``,
the first sample of the new epoch, and the answer holds the state of
``s`` as that pass writes it back:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``chan``, ``gen``
     - Channel and its generation
   * - ``running``
     - 1
   * - ``index``
     - ``s``
   * - ``epoch``
     - Prompt epoch count of the epoch that starts at ``s``, modulo 2^16,
       one more than the ``epoch`` of the dump of ``n``
   * - ``carr_freq``
     - ``f(s)``, after any aiding command or update of the same pass
   * - ``carr_rate``
     - ``R(s) + Ra(s)``, modulo 2^32
   * - ``data_sec_index``, ``pilot_sec_index``
     - Secondary indices at ``s``, after the increment and any correction
       of the epoch boundary
   * - ``data_sec_sync``, ``pilot_sec_sync``
     - Sync flags at ``s``

The answer is on the output in cycle ``r + 4``, with ``r`` the cycle in
which the pass of ``n`` read the slot (the bus showed it in ``r - 1``).

The bank answers with ``running = 0``, the channel and the generation, and
all other fields zero, in cycle ``t + 2`` for a command on its port in cycle
``t``, in these cases:

* The capture command names a channel that is idle or armed, or carries
  another generation.
* A start or stop of the armed channel is on the port in cycle ``t <= r +
  2``, so that it discards the pass of ``n`` or comes before it. The
  generation in the answer is then that of the capture command. A start
  or stop one cycle later finds the capture answered.

For example, a C/A channel whose epoch ends on sample 47,999 and that takes
a capture command in an earlier pass of the same epoch answers in the
cycle after the write-back of sample 47,999, with ``index`` 48,000.

.. include:: channel_regs.rst
