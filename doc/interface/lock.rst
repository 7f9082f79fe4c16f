Lock and quality
----------------

The lock and quality unit (``lgn_lock``) sits inside tracking beside the
loop engine. It watches two streams from the loop engine, one item per
epoch dump and one per closed interval, and keeps a row of state for each
channel. From the epoch stream it estimates C/N0 and finds bit and
secondary-code sync. From the interval stream it runs the phase-lock,
false-lock and cycle-slip detectors and, for channels in adaptive
operation, the mode machine. Its results go back to the loop engine as sync
and mode events, to the gain unit as gain status, and to the lock status
word and the registers below.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 18 48

   * - Port
     - Dir
     - Type
     - Description
   * - ``epoch_valid_i``, ``epoch_obs_i``
     - in
     - 1, ``epoch_obs_t``
     - Epoch observation, at most one every four cycles, no backpressure
   * - ``itv_valid_i``, ``itv_obs_i``
     - in
     - 1, ``interval_obs_t``
     - Interval observation, at most one every four cycles, no
       backpressure. Both streams can be valid in the same cycle.
   * - ``cmd_valid_i``, ``cmd_i``
     - in
     - 1, ``chan_cmd_t``
     - Channel commands, one per cycle at most, taken in the cycle they are
       valid
   * - ``adaptive_i``
     - in
     - ``NumChannels``
     - ``ADAPTIVE`` bit of each channel's ``TRACK_CFG``, sampled at a start
   * - ``sync_valid_o``, ``sync_o``, ``sync_ready_i``
     - out, out, in
     - 1, ``sync_event_t``, 1
     - Sync events, valid and ready handshake
   * - ``mode_valid_o``, ``mode_o``
     - out
     - 1, ``mode_event_t``
     - Mode-machine state change, one cycle per change
   * - ``step_valid_o``, ``step_o``
     - out
     - 1, ``freq_step_t``
     - False-lock step of an adaptive channel, one cycle per step, in the
       cycle after its interval's result
   * - ``gain_status_valid_o``, ``gain_status_o``
     - out
     - 1, ``gain_status_t``
     - Channel state for the gain unit, one cycle per status
   * - ``hold_valid_i``, ``hold_i``
     - in
     - 1, ``hold_result_t``
     - Hold test outcome of the gain unit, taken in the cycle it is valid,
       at most one every four cycles
   * - ``lock_flags_o``
     - out
     - ``lock_flags_t`` x ``NumChannels``
     - Flags, mode and C/N0 of every channel, for the lock status word
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - Register bus for the regions 0x06000 and 0x30000 + 0x100 c
   * - ``lock_event_o``
     - out
     - 1
     - High for one cycle after each cycle in which an enabled lock event is
       recorded (``IrqLockEvent``)
   * - ``mode_change_o``
     - out
     - 1
     - High for one cycle after each enabled mode-machine transition
       (``IrqModeChange``)

Channel rows and commands
~~~~~~~~~~~~~~~~~~~~~~~~~

Each channel has a generation, a running bit and an adaptive bit in the
unit. A ``CmdStart`` sets the generation to ``cmd_i.gen``, sets running,
samples ``adaptive_i`` of the channel and clears the channel's state: C/N0
and its valid bit, every flag, the bit phase, all filters, counts, timers
and histograms, and it starts the false-lock block (see `Phase lock, false
lock and cycle slips`_). The mode becomes ``ChanModePullIn`` for an adaptive channel
and stays ``ChanModeIdle`` otherwise. No mode event is sent for a start. A
``CmdStop`` sets the generation, clears running and clears the same state,
with the mode ``ChanModeIdle``. ``CmdSecCorrect`` ends the secondary
search (see below). Commands take
effect in the cycle they arrive, every cycle if need be.

A reset stops every channel, sets its mode to ``ChanModeIdle`` and clears
its flags and events, empties the sync queue and sets the registers to
their reset values. No output is valid and no register access is answered
while reset is asserted. The state RAMs are not reset, and a row is used
again only after a start has marked it fresh.

An observation is used only when its channel is running and its generation
equals the channel's, both when it enters and when each of its results is
written. Anything of an older generation is dropped, so a result computed
before a restart never reaches the restarted channel. The ``ADAPTIVE`` bit
must only change while the channel is stopped.

Timing
~~~~~~

The unit serves each stream on a four-cycle grid and holds one item of
each stream while it waits for its grid cycle. Flags, C/N0 and sticky
events reflect an observation at most 24 cycles after it arrived (the
presence state 26 cycles after the epoch that fills a window), and the
events it causes leave within 26 cycles while ``sync_ready_i`` is high. Two
observations of one channel may follow each other in successive grid
periods.

C/N0 estimate
~~~~~~~~~~~~~

The estimate is a ratio of a signal and a noise power and does not need bit
sync. For each epoch ``k`` of a running channel the unit takes the tracked
component's prompt ``p`` and first-half prompt ``h`` as dumped, with ``g = p
- h`` the second half. Both halves carry the same symbol and secondary chip,
so their difference ``h - g`` holds noise only, and ``|h - g|^2`` has the
mean of the noise power of a full epoch's prompt.

A channel that is started with both its data and its pilot source on
(``COMP_CFG`` source not 0) is taken to have two components of equal power
(E1-B with E1-C, L5 data with the L5 pilot), and unless ``LOCK_CFG.ONE`` is
set the unit then also takes
the other component's prompt ``p'`` and first-half prompt ``h'`` (``g' = p' -
h'``). Every term below is then the mean of the tracked component's term and
the other component's half product, so that both components enter the sums
and each term still stands for the power of one component. Such a channel
reports the C/N0 of one component, that is the carrier power of the tracked
component over N0, which is also that of the other. A channel with one
component, or with ``ONE`` set, uses the tracked component alone. Both
components are used from the reset value, and the C/N0 figures of the
verification notes are measured that way.

The noise term is ``x_n = |h - g|^2``, or ``(|h - g|^2 + |h' - g'|^2) / 2``
when both components are used. The signal term ``x_s`` of the tracked component is, in this
order of preference:

* the consecutive product ``Re(w_k p_k conj(w_j p_j))`` when the previous
  epoch ``j = k - 1`` of the channel was seen, the component has no
  secondary code or its secondary sync is declared and settled (see below),
  the component is data with ``Pb >= 2`` or a pilot, and the pair does not
  cross a known bit edge (data with bit sync declared and ``c_k`` equal to
  the bit phase). Here ``w = -1`` when the dump's ``sec_chip`` is set and
  ``+1`` otherwise;
* the in-phase term ``Re(p_k)^2 - |h - g|^2 / 2`` while phase lock is
  claimed;
* the half product ``4 Re(h_k conj(g_k)) = |p_k|^2 - |h_k - g_k|^2``
  otherwise, so also for a symbol of one epoch (E1-B, ``Pb = 1``) and for a
  component whose secondary code is not yet synchronized.

When both components are used the signal term is the mean of that term and the other
component's half product ``4 Re(h'_k conj(g'_k))``. Each product is divided
by 1,024 with rounding, ``round(x / 1024) = floor((x + 512) / 1024)``, and
saturated to a 38-bit signed value, and a mean of two is their sum shifted
right by one.

The sums ``S`` of ``x_s`` and ``N`` of ``x_n`` cover whole blocks of ``B =
2^b`` epochs, with ``b = a - 2`` (0 when ``a`` is below 2), ``a = A - E``
(``A`` from ``CN0_CFG``, ``E`` the channel's epoch length code from
``LOCK_CFG``, and ``a`` at least 1). Both start at zero, and every epoch
adds its terms. When an epoch completes block ``j`` (counted from 0 in the
generation), block ``j - 3`` leaves both sums. The sums therefore hold every
epoch until block 3 completes, and from then on the last three full blocks
and the current one, between ``3B`` and ``4B`` epochs, all with the same
weight. With the default ``A = 10`` the sums hold the first 1,024 ms,
and later the last 768 to 1,024 ms. The estimate in dB-Hz is

``C/N0 = 10 log10(S / N) + 30 - 10 log10(2^E) + B``

with the bias term ``B = 10 log10(Pb / (Pb - 1))`` while the tracked
component is data with ``Pb >= 2``, no secondary code and no bit sync, and
``B = 0`` otherwise. It is reported in steps of 1/16 dB-Hz, rounded and
clamped to 0 to 1,023. ``S <= 0`` reports 0, and ``N = 0`` with ``S > 0``
reports 1,023. The logarithms use a 64-entry table, so the reported value
can differ from the exact expression by 2 steps. The value is reported after
every epoch once the channel has seen epochs worth ``NS`` ms of the
generation (``C/N0 valid``, the epoch count times ``2^E`` at least ``NS``),
and is 0 before.

For example, a GPS C/A channel (``E = 0``, ``Pb = 20``) at 30 dB-Hz has
``S / N`` near 1 and reports about 30 dB-Hz. Before bit sync, 1 in 40
consecutive products straddles a sign change, and ``B`` (0.22 dB) makes up
for it. The noise term assumes a small residual frequency error. An error
``df`` adds ``|A|^2 sin^2(pi df T / 2)`` to ``x_n`` (``T`` the epoch length),
which at 45 dB-Hz and 4 ms epochs costs 0.1 dB at 2.5 Hz.

A 180-degree false lock at an interval of one epoch is the extreme case.
The two halves of every epoch are then 90 degrees apart, so ``|h - g|^2``
carries half the signal power and the consecutive product is negative, and
the estimate falls toward 0 however strong the signal is. The meter is left
as it is under false lock, because the false-lock step (see `Phase lock,
false lock and cycle slips`_) ends such a lock about ``2^Cf`` intervals after
it starts. The sums keep the epochs of the false lock for up to ``2^A`` ms,
so the estimate reads low until they leave.

The truth of an estimate is the C/N0 of the tracked component's signal at
the correlator input, in dB-Hz, that is after the 4-bit quantizer of the
front end, whose rounding adds 1/12 LSB^2 of noise on each rail (0.09 dB at
a noise of 2 LSB rms). The estimate contains the other losses of the
receiver (filters, blanking and code or carrier errors).
After a step of C/N0 the sums hold only epochs after the step once ``4B``
epochs have passed, ``2^A`` ms (1.024 s by default), so the estimate then
reads the new level with the spread of a fresh 1-second estimate. Before
that it reads the mean of the two signal powers weighted by their epochs
in the sums, and a loss of signal from 40 dB-Hz reads below 20 dB-Hz once
fewer than one in a hundred of the epochs in the sums are from before the
loss.

Noise power
~~~~~~~~~~~

The unit gives the noise power of one epoch's prompt of the tracked
component, ``E|n|^2`` in dump LSB^2, to the phase-lock detector with every
epoch result (``noise_t``, ``E|n|^2 = mant 2^expo``, with the leading one of
``mant`` at bit 15 unless ``expo`` is 0). During the first block it is ``N
1024 / W`` at the epoch counts ``W`` = 1, 2, 4 and so on up to ``B``, and
from then on the noise sum of the last full block times ``1024 / B``. It is
held between those epochs.

Epoch count
~~~~~~~~~~~

The count ``c_k = k mod Pb`` of an epoch is taken from the dump's ``epoch``
field (``k``, extended past its 16-bit wrap by counting wraps), so a loss of
dumps cannot shift it. ``Pb`` is the observation's ``bit_period`` (0 reads as
1). A wrap is seen when an epoch field is lower than the channel's previous
one, and each wrap adds ``65536 mod Pb``.

Bit sync
~~~~~~~~

Bit sync by histogram runs on a data component with ``2 <= Pb <= 20`` and
``sec_len`` below 2, until it is declared. For each epoch whose previous
epoch was seen, a sign change is counted in bin ``c_k`` of a 20-bin
histogram when ``Re(p_k conj(p_j)) < 0``. Bins are 8 bits wide, and when
the counted bin already holds 255 all bins are halved (shifted right by one)
before the count. After each count the unit finds the largest bin ``m`` at
index ``i`` (the lowest index on a tie) and the largest of the other bins
``m2``, and declares bit sync with bit phase ``i`` when ``m >= NB`` and ``m -
m2 >= MB`` (``BIT_SYNC``). The bit phase is then the count ``c`` of an epoch
that starts a bit, as in ``TRACK_CFG``.

On a data component with a secondary code (``sec_len`` of 2 or more), bit
sync follows secondary sync when ``Pb`` equals ``sec_len``. The epoch that
declares secondary sync, with secondary index ``s`` and count ``c``, gives
the bit phase ``(c - s) mod Pb``, because the bits start with the code. With
``Pb`` other than ``sec_len`` no bit sync is declared on such a component.

A declaration sets ``bit sync``, the bit phase and ``LOCK_EVENTS[4]``, and
sends ``SyncBit`` with the bit phase.

The histogram keeps counting after the declaration. When, after a count,
the largest bin is not the bit phase and leads the second largest by at
least ``MW`` (``SYNC_WATCH``), the unit sends ``SyncClear`` for the tracked
component and clears ``bit sync``. The bins are kept, so a bit phase that
has moved is declared again at the next count that meets ``NB`` and ``MB``.

Secondary sync
~~~~~~~~~~~~~~

The search runs on a tracked component with ``sec_len`` from 2 to 25 until
secondary sync is declared. A longer code is not searched. It learns the
secondary code from the dumps (the chip ``sec_chip`` at each ``sec_index``)
and correlates the sign changes of the prompt with the chip changes of the
code at every offset at once. Offset ``o`` supposes that an epoch with bank
index ``i`` carries the code's chip ``(i + o) mod L``, ``L = sec_len``, so
that the bank must move its index by ``o``.

Each pair of epochs ``j = k - 1`` and ``k`` counts when ``j`` was seen, the
dump's ``sec_index`` is the previous index plus one modulo ``L``, the chips
of every index have been seen once, and C/N0 is valid and at least
``SEC_CN0``. Its soft product ``d = Re(p_k conj(p_j)) / 1024``, rounded as
the C/N0 terms, is scaled to about a quarter of the noise power, ``q =
floor(d / 2^(expo + 3))`` with ``expo`` of the channel's noise power, and
clamped to -15 to 15. For every offset ``o < L`` the unit adds ``q`` to the
offset's score when the code has no chip change from index ``(i + o - 1)
mod L`` to ``(i + o) mod L``, and subtracts it when it has one. On a data
component the pair whose index ``(i + o) mod L`` is 0 is left out of that
offset's score, because a data bit can change there. Scores are 12 bits
wide, and when one reaches a magnitude of 1,024 all are halved.

After every ``W`` counted pairs (``SEC_SYNC``) the unit compares the scores.
When the largest (the lowest offset on a tie) leads the second largest by
at least ``M``, the offset ``o`` of the largest is declared. The unit then
sends ``o`` events ``SyncSecSlip``, one per epoch of the channel, which move
the bank's index by ``o``, and then ``SyncSecDeclare``, and it sets ``sec
sync`` and ``LOCK_EVENTS[5]`` with the last event. A check without a winner
sets ``LOCK_EVENTS[8]``. Note that the bank marks its dumps synchronized at
the first correction, so ``sec sync`` of the unit, not the dump flag, tells
that the search has ended.

The sync events act in host operation as in adaptive operation, so the
winning offset is applied through the NCO update and declared with
``LOCK_EVENTS[5]`` whichever operation the channel is in. Software in host
operation reads the declaration from ``LOCK_STATE`` and may then raise the
channel's ``T``.

A data component whose ``Pb`` equals ``sec_len`` gets bit sync with the
declaration. The epoch that declares offset ``o``, with bank index ``i`` and
count ``c``, gives the bit phase ``(c - ((i + o) mod L)) mod Pb``, because
the bits start with the code. With ``Pb`` other than ``sec_len`` no bit sync
is declared on such a component.

The sync settles when the dumps follow the declared offset: once the index
jumps of consecutive epochs since the decision add up to ``o`` modulo ``L``
and a pair with consecutive indices follows. When that has not happened by
the 63rd epoch counted from the declaring epoch itself (62 epochs after it),
the bank did not move as asked, and the unit sends ``SyncClear``, clears ``sec sync`` and searches again. From then on the C/N0 meter wipes the secondary code, and the
scores start again from zero as a watch. When a check of the watch finds
that an offset other than 0 leads by at least ``MS`` (``SYNC_WATCH``), the
unit sends ``SyncClear`` for the tracked component, clears ``sec sync`` (and
the bit sync that followed it) and searches again.

A host ``CmdSecCorrect`` of the channel's generation whose correction for
the tracked component is valid ends a search that is still running at the
channel's next epoch. It sets ``sec sync`` and ``LOCK_EVENTS[5]`` without a
sync event, and the watch starts 63 epochs later.

The mode machine can ask for every sync of a channel to be cleared
(``sync_reset`` of the channel state). At the channel's next epoch the unit
clears its bit-sync histogram, the search state and ``sec sync``, sends
``SyncClear`` for the tracked component, and returns ``sync_clear``, which
clears ``bit sync``, ``sec sync`` and the request.

Sync events wait in an eight-entry queue. A decision that sends an event
(a declaration, a slip or a clear) is taken only when at least four entries
are free, and is otherwise retried at the channel's next epoch, so nothing
is lost while ``sync_ready_i`` is low.

Phase lock, false lock and cycle slips
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each interval, the prompt sum ``S.P = I + jQ`` and the noise of the
sum are scaled by powers of two. The noise is ``T m 2^e``, with ``T`` the
interval's length in epochs and ``m 2^e`` the noise estimate that the C/N0
meter gives with the interval's last epoch (``E|n|^2`` of one epoch's
prompt in dump LSB^2). Let
``p`` be the bit position of the leading one of the larger of ``|I|`` and
``|Q|``, and ``q = floor((k + e) / 2) + 1`` with ``k`` the leading one of
``T m`` (``q = 0`` for a zero noise, and at most 31), which is the leading
one of twice the noise amplitude. With ``s = 14 - max(p, q)`` the unit forms
``In = I 2^s`` and ``Qn = Q 2^s`` (arithmetic right shift for negative
``s``; a zero prompt stays zero) and ``Nn = floor(T m 2^(e + 2s))``,
saturated to ``2^32 - 1`` (0 for a zero prompt). A prompt weaker than twice
the noise amplitude is thus scaled as if it were that strong. Scaled by its
own power, the noise of such an interval would have no bound, and at low
C/N0 these intervals would claim lock on their own. With ``x = In^2 - Qn^2`` and ``y = In^2 + Qn^2 - Nn`` (signed)
the unit keeps two leaky sums with the shift ``b`` of ``PLD_CFG``:

``D_on = D_on + x - floor(t_on y / 65536) - (D_on >>> b)`` and the same for
``D_off`` with ``t_off``, where ``t_on`` and ``t_off`` are ``PLD_ON`` and
``PLD_OFF``.

Phase lock is claimed when ``D_on`` exceeds ``k`` of its own standard
deviations (``k`` from ``PLD_SIGMA``), at least ``NL`` intervals, the
present one included, have been seen since the detector started, and no
false-lock block runs (see below). It is lost when
``D_off < 0``. Once C/N0 is valid, a claim also needs C/N0 of at least
``LOST_CN0``, and phase lock is lost below it.

The spread of ``D_on`` follows from the meter's noise estimate and the
filter length. Each channel keeps an effective count ``n``, cleared with
the detector and updated after every interval as
``n = (1 - 2^-b)^2 n + 1``. With the interval's ``Nn``, the channel's C/N0
``c`` as a ratio (0 while the meter is not valid) and the epoch length
``2^E`` ms, the signal power of the interval in the same scale is
``Sn = c T 2^E 10^-3 Nn``, and

``V = (Nn^2 + 4 Sn Nn) (1 + t_on^2) n``

with ``t_on`` as a fraction. The claim needs ``D_on > 0`` and
``D_on^2 > k^2 V``. ``V`` may be computed within 2^-4 of its value,
relative, so near the boundary either outcome is correct. A ``k`` of 0
gives the plain ``D_on > 0`` of earlier releases. Without the margin a
carrier well outside the loop's lock-in range claims lock in a few percent
of its intervals at low C/N0, because ``D_on`` crosses zero by noise
alone. Without a signal both parts of the detector average
to zero once the noise is taken off, so the detector alone would claim lock
about half the time. The
detector thus compares the filtered ``IP^2 - QP^2`` with a threshold times
the filtered signal power, ``IP^2 + QP^2`` less the noise. The noise adds
the same power to both parts of the prompt, so it drops out of the
difference, and the ratio is ``cos(2 phi)`` at every C/N0 and ``T``.
Without the noise term, a start-up loop at 30 dB-Hz and ``T`` = 1 ms read
0.43 in perfect lock, and a 25 dB-Hz loop at ``T`` = 20 ms that slipped
read 0.50. ``PLD_ON`` and ``PLD_OFF`` are therefore thresholds on ``cos(2
phi)``. The defaults of 0.30 and 0.20 claim lock below a mean phase error
of about 36 degrees and drop it above about 39 degrees, which a loop at the
rule-of-thumb threshold of the FLL-assisted-PLL paper (a 1-sigma jitter of
15 degrees, section "Rule-of-thumb PLL analysis") stays well inside. A
noise of zero, as before the meter's first estimate, gives the ratio of
the normalized prompts, which reads low by the noise.

The false-lock detector keeps ``F = F + nu - (F >>> Cf)`` of the
discriminator frequency output ``nu`` (LSB ``2^-16`` cycle per half
interval), restarted with the phase-lock detector. False lock is set after
an interval that ran the PLL (loop mode PLL) when ``|F >>> Cf|`` exceeds
the ``FALSE_LOCK`` threshold ``t``, and cleared after every other interval.
A 180-degree false lock of the two-quadrant PLL reads about 16,384 there.

An interval that sets false lock starts a block of ``2^Cf`` intervals, that
interval included, in which no phase lock is claimed, while a claim already
made is kept. Each channel counts the block down after every interval, and
a new false lock starts it again. A start also starts it, so that the first
claim of a generation comes no earlier than its ``2^Cf``-th interval, once
the false-lock filter has filled. The restart of the phase-lock detector at
a transition into PllStart or Reentry clears it. An open loop held
``1/(2T)`` off the carrier sees a steady phase in the phase-lock detector,
and noise near the threshold clears the flag for an interval now and then.
The block keeps such a loop from claiming in those gaps and in the first
intervals after a start, before the filter reads the false lock (in the
model it claimed 1.46% of its intervals at ``T`` = 1 ms and 30 dB-Hz on
the flag alone).

A second flag, strong false lock, is set after an interval that ran the PLL
when ``|F >>> Cf|`` exceeds twice the threshold (``t << 1``), cleared when
it is at or below half of it (``t >> 1``) and kept in between. It is cleared
after every other interval and with the phase-lock detector, and is not
shown in a register. While strong false lock is set, phase lock is neither
claimed nor kept. Noise in true lock and the transients of a fade or a
step raise the false-lock flag now and then, but seldom reach twice the
threshold, while a real false lock reads four times it. Twice the threshold
is also the point where the filtered error is nearer ``1/(2T)`` than zero.

False-lock step. For a channel in adaptive operation, the interval that
sets strong false lock corrects the frequency instead. The unit sends the
loop engine a step of half a cycle per interval toward the signal
(``freq_step_t``, up when ``F`` is positive), restarts the filter
(``F = 0``) and leaves both flags clear after that interval, so a claim
already made is kept. The step starts the false-lock block as a false lock
does, which keeps an open loop held ``1/(2T)`` off the carrier from
claiming lock in the gaps between its steps, because the steps there never
reach the NCO. The loop engine adds the step to the channel's frequency
state at its next update (see :doc:`/tracking/loop`), which ends a
180-degree false lock within one interval whatever the C/N0 meter reads. The
gain unit's forced assist (``GAIN_ASSIST_TEST.fl_assist``) is off at reset.
Set, it pulls the frequency while either flag is set, as in earlier
releases. A channel in host operation gets no step, so its strong flag
ends a claim as above.

A cycle slip is flagged when phase lock was claimed before the interval and
the wrapped 16-bit difference of the discriminator phase output from the
previous interval's exceeds ``SLIP_THR`` in magnitude. The lock time
(``LOCK_TIME``) counts the epochs of the intervals in phase lock, the
interval that makes the claim included. An interval with a slip, or after
which phase lock is not claimed, leaves it at zero.

Signal presence
~~~~~~~~~~~~~~~

The meter needs about a second to follow a loss of signal, which is too
slow to stop the loops from walking away on noise. A presence test
therefore looks at the prompt power over short windows. Each window holds
``L = max(1, PRESENCE_TIME >> E)`` epochs of the channel in which the
meter's noise estimate is above zero. For each such epoch the unit adds
``|P|^2`` of the tracked prompt (the mean of both components' ``|P|^2``
when the meter uses both) to ``Sp`` and the noise estimate ``m 2^e`` to
``Sn``. When the window is full the level is

``Lp = 10 log10((Sp - Sn) / Sn) - 10 log10(2^E 10^-3)`` dB-Hz,

or minus infinity when ``Sp <= Sn``, and both sums restart. The first level
of a generation decides the state: present when ``Lp`` is at least the
present level of ``PRESENCE_CFG``, absent otherwise. After that a present
channel becomes absent when ``Lp`` is below the absent level, and an absent
channel present when ``Lp`` is at least the present level. The noise
estimate of an epoch is the one the meter reports with that epoch's own
result. The level is taken with the meter's logarithm, in steps of
1/16 dB-Hz and clamped to 0 to 1,023 as the C/N0 (minus infinity stays
below every level), and it can differ from the exact expression by 2 steps,
so within 2/16 dB-Hz of a level either outcome is correct. The test runs on
every running channel, and ``LOCK_STATE`` shows its state for host channels
too. A start clears the sums and leaves the state unknown, which counts as
present everywhere below.

While a channel is absent the gain unit gives it sets without a running
loop, so its NCO coasts on the frequency and rate it has, and the mode
machine neither starts the PLL nor counts failed re-entries.

Mode machine
~~~~~~~~~~~~

Channels in adaptive operation follow the mode machine of the two papers.
A start runs PullIn, then PllStart and then Adaptive. When the PLL fails,
the channel goes to Fallback and comes back through Reentry, which is the
same FLL-assisted start-up stage as PllStart with the loop that Adaptive
will use. Each interval adds its length ``T 2^E`` ms to the time in the
current state, and to the low time while C/N0 is valid and below
``LOST_CN0`` (the low time restarts otherwise). The FLL time adds the
length of intervals that ran the FLL alone with a running loop (loop mode
FLL and ``settle`` above 0), so an interval that coasted does not count.
Like the time in state, it restarts with every transition.

Each channel also keeps the hold state of its PLL: unknown, pass or fail.
A start and every transition set it to unknown, and a hold result of the
channel's generation (``hold_i``) sets it to pass or fail. A result that
arrives in the cycle in which a transition of its channel is written is
dropped, because it was solved for the state being left. The gain unit
sends one with every full solve in PullIn, Fallback and Adaptive, which
tells whether a PLL set passes its hold test at the channel's C/N0 (see
the gain unit's hold test).

The waits scale with the settling time ``S`` of the gain set that ran the
interval (``interval_obs_t.settle``, in ms, 0 for a host set). Each wait is
the larger of a floor register and ``floor(S k / 16)`` with a factor ``k``
of ``SETTLE_SCALE``, saturated to 65,535 ms:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Wait
     - Floor
     - Factor
     - Used for
   * - ``W_pull``
     - ``PULLIN_TIME``
     - ``k_pull``
     - FLL time in PullIn and in Fallback before the PLL is tried
   * - ``W_hold``
     - ``START_HOLD``
     - ``k_hold``
     - lock time in PllStart before Adaptive
   * - ``W_rehold``
     - ``START_HOLD``
     - ``k_rehold``
     - lock time in Reentry before Adaptive
   * - ``W_start``
     - ``START_TIMEOUT``
     - ``k_out``
     - time in PllStart before Fallback
   * - ``W_re``
     - ``LOCK_TIMEOUT``
     - ``k_out``
     - time in Reentry before Fallback

The checks are made after each interval's detector update, in this order:

.. list-table::
   :header-rows: 1
   :widths: 18 50 16

   * - State
     - Leaves when
     - To
   * - any but Idle, Lost
     - low time reaches ``LOST_TIME``
     - Lost
   * - PullIn
     - C/N0 valid and at least ``PLL_CN0``, the FLL time at least
       ``W_pull``, the channel not absent and its hold state pass
     - PllStart
   * - PllStart
     - phase lock claimed, and the lock time in milliseconds (``LOCK_TIME``
       times the epoch length) at least ``W_hold``
     - Adaptive
   * - PllStart
     - time in state reaches ``W_start``
     - Fallback
   * - Adaptive
     - phase lock not claimed, after it has been claimed in this state or
       once the time in state reaches ``LOCK_TIMEOUT``
     - Fallback
   * - Adaptive
     - hold state fail
     - Fallback
   * - Fallback
     - C/N0 valid and at least ``REENTRY_CN0``, the FLL time at least
       ``W_pull``, the channel not absent and its hold state pass
     - Reentry
   * - Reentry
     - phase lock claimed, and the lock time in milliseconds at least
       ``W_rehold``
     - Adaptive
   * - Reentry
     - time in state reaches ``W_re`` (a failed re-entry, counted only
       while the channel is not absent)
     - Fallback

A transition into PllStart or Reentry restarts the phase-lock detector:
``D_on``, ``D_off``, the interval count of ``NL``, the lock time and the
phase lock flag are cleared with the transition, and false lock, the
false-lock filter and the false-lock block with them.
A lock seen while only the FLL runs says nothing about the PLL, so phase
lock must then be claimed again under the PLL, after at least ``NL``
intervals.

PllStart holds the channel until the lock has lasted ``W_hold``. The
start-up loop takes over whatever frequency and rate error the FLL left,
and it needs some time to absorb it. Handed over earlier, the rate error
drives the narrower adaptive PLL through a cycle slip and into Fallback.
Reentry already runs the loop that Adaptive goes on with, so its hold
``W_rehold`` only confirms the claim and is a quarter of the settling time
by default. A slip or a lost claim restarts the lock time and with it the
hold.

A PLL that settles a multiple of ``1/(2T)`` away from the signal still sees
a steady prompt. The false-lock block stops a claim, and the false-lock
step brings the frequency back while the PLL keeps running, so the channel
stays in its state. A channel whose claim is lost on the way leaves
Adaptive as any other.

The gain unit gives each state its loop. PullIn runs FLL-only, at one
epoch before sync and after it on the shortest half from 2 ms that keeps
4 Hz after the FLL test (10 ms halves at weak signals), with the widest
pull-in bandwidth that passes the test, or coasts.
PllStart and Reentry run the entry set, the longest sync-legal ``T`` and
widest ``BN`` that pass the hold test. Adaptive runs ``T_opt`` and
``BN_opt`` for the current C/N0, or the entry set where those fail the
test, and Fallback FLL-only with the frequency state kept. Bit and
secondary sync are kept through Fallback and Reentry.

Each channel counts its failed re-entries. A re-entry that reaches Adaptive
clears the count. When the count reaches ``REENTRY_FAILS`` (a value of 0
never does), the failing transition also asks for a sync clear
(``itv_result_t.sync_reset``) and the count restarts. The epoch pipeline then
clears the channel's bit or secondary sync at its next epoch and sends
``SyncClear``, so a wrong sync cannot keep the PLL from locking for ever.

Every transition restarts the time in state, sets ``LOCK_EVENTS[6]`` (and
``[7]`` for Lost), sends a mode event and a gain status, and pulses
``mode_change_o`` when enabled.

The C/N0 meter holds the last 768 to 1,024 ms (``2^A`` ms at most), so
after a sudden loss of the signal it falls below ``LOST_CN0`` within about
``2^A`` ms, and ``LOST_TIME`` counts from then.

Lost is final for the generation. The gain unit then installs the open-loop
set, so the loop stops sending updates and the NCO holds its frequency. The
host sees the interrupt, reads ``LOCK_STATE`` and stops the channel through
channel control. C/N0 and the detectors keep running until then.

Bounds of adaptive operation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With every mode and gain register at its reset value, an adaptive channel
must reach each event below within its bound. The bounds come from the
reference model of one adaptive channel (``dv/tracking/trk_adaptive_pkg.sv``)
on the correlation-domain plant with the low-quality oscillator, over 100
seeds per case (``make campaign CAMPAIGNS=bounds SEEDS=100``, tables of
``dv/campaign/summarize.py``). A bound is the 95th percentile of the
model's times with a margin of a quarter, rounded up to 0.5 s and at most
the model's run. When fewer than 95% of the model's trials get there, the
percentile is taken over those that do, so the bound holds for a channel
whose trial reaches the event in the model. Times count from the start, or
from the event of the case.

A weak start begins 1 Hz off the carrier, or at the largest start error
accepted at its C/N0. That is the largest of 1, 10 and 25 Hz at which the
model reaches Adaptive at a raised ``T`` in at least 90% of its trials. GPS
C/A at 25 dB-Hz reaches 85% at 1 Hz and 83% at 10 Hz, within each other's
95% intervals, so 10 Hz is accepted there too. Sync is bit sync for GPS C/A
and secondary sync for a pilot, and a raised ``T`` is Adaptive with a PLL
at ``T`` above one epoch.

.. list-table:: Weak starts, bounds in s
   :header-rows: 1

   * - Signal
     - C/N0 (dB-Hz)
     - Start error (Hz)
     - Sync
     - Phase lock
     - Adaptive
     - Raised ``T``
     - Model trials at a raised ``T``
   * - GPS C/A
     - 25
     - 1, 10
     - 9.5, 10.5
     - 12.0
     - 12.0
     - 12.0
     - 85%, 83%
   * - GPS C/A
     - 27
     - 1, 25
     - 6.0, 5.0
     - 11.0, 12.0
     - 11.5, 12.0
     - 11.5, 12.0
     - 99%, 95%
   * - GPS C/A
     - 30
     - 1, 25
     - 3.0, 3.0
     - 7.0, 8.5
     - 7.0, 10.5
     - 7.0, 10.5
     - 100%, 96%
   * - E1 pilot
     - 25
     - 1, 10
     - 1.0, 1.0
     - 6.5, 12.0
     - 11.5, 12.0
     - 11.5, 12.0
     - 98%, 92%
   * - E1 pilot
     - 27
     - 1, 25
     - 1.0, 1.0
     - 4.5, 8.0
     - 5.0, 11.0
     - 8.0, 11.0
     - 99%, 98%
   * - L5 pilot
     - 25
     - 1, 10
     - 1.0, 1.0
     - 11.5, 12.0
     - 12.0, 12.0
     - 12.0, 12.0
     - 97%, 99%
   * - L5 pilot
     - 27
     - 1, 25
     - 1.0, 1.0
     - 4.5, 7.5
     - 8.0, 8.0
     - 8.0, 8.0
     - 99%, 99%

The other cases run GPS C/A at 40 dB-Hz started 1 Hz off, with the event
at 6 s, and with bit sync given at the start, except the ramp from the
start, which finds its own sync. The re-entry case steps the carrier phase by a quarter cycle and
its frequency by 40 Hz and leaves C/N0 at 40 or sets it to 30 dB-Hz. The
ramp is 515 Hz/s, reached within 10 ms. The false-lock case runs GPS C/A at
38 dB-Hz with bit sync, every coefficient row asking for ``T``, and at 4 s
steps the carrier of the channel in Adaptive by exactly ``1/(2T)`` at an
epoch boundary, with its phase a quarter cycle back so that the loop sees
no phase step. It counts as corrected when the channel is in Adaptive
within ``1/(4T)`` of the carrier 5 s after the step. The loss takes the
signal away for good.

.. list-table:: Events, bounds in s from the event
   :header-rows: 1

   * - Case
     - Event
     - Bound
     - Model trials within it
   * - Step, then 40 dB-Hz
     - Back in Adaptive after the fallback
     - 2.0
     - 100%
   * - Step, then 30 dB-Hz
     - Back in Adaptive after the fallback
     - 6.5
     - 99%
   * - Ramp from the start
     - Adaptive
     - 5.0
     - 100%
   * - Ramp from the start
     - Adaptive at 12 s
     - \-
     - 100%
   * - Ramp from 6 s
     - Adaptive at 12 s
     - \-
     - 100%
   * - False lock at ``T`` = 1, 4, 20 ms
     - Corrected
     - 5.0
     - 100%, 100%, 100%
   * - Loss of the signal
     - Lost
     - 2.5
     - 100%

A loss ends in Lost about ``LOST_TIME`` after the meter falls below
``LOST_CN0``, 1.91 s after the loss at the 95th percentile. An open loop
held away from the carrier (1/8 and 1/2 of ``1/T`` at ``T`` of 1, 4 and
20 ms) must claim phase lock in under 1% of its intervals. In the model's
claim campaign (``make campaign CAMPAIGNS=ruleclaim``, host operation, 300
seeds, 20 to 45 dB-Hz, offsets of 1/8 to 3/4 of ``1/T``) such a loop claims
in at most 0.33% of its intervals (``T`` = 1 ms, 30 dB-Hz, 1/2 of ``1/T``)
with every register at its reset value.

Gain status
~~~~~~~~~~~

For an adaptive channel a gain status is sent after every epoch
observation, once its C/N0 is written, and after every transition. It
carries the channel, generation, mode, C/N0 (0 while not valid), the
tracked component, ``aid_on`` of the last epoch, ``synced`` (bit sync for
data, and for a pilot secondary sync or ``sec_len`` below 2), the period
(``Pb`` for data, ``sec_len`` for a pilot or 1 when it is below 2),
``absent`` (the presence test's state is absent), ``false_lock``,
``fl_strong`` (strong false lock) and ``restart``, which is set only in the
first status of a generation. A gain status is also sent after an interval
whose false lock or strong false lock differs from the previous interval's,
and after the first interval that follows a change of ``absent``.

Registers, global block 0x06000
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

C/N0 values have an LSB of 1/16 dB-Hz. Times are in milliseconds.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 10 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``LOCK_IRQ_EN``
     - RW
     - 0
     - Event enables for ``lock_event_o``: [0] phase lock claimed, [1]
       phase lock lost, [2] false lock set or a false-lock step, [3] cycle
       slip, [4] bit sync, [5] secondary sync; [8] enable for
       ``mode_change_o``
   * - 0x04
     - ``CN0_CFG``
     - RW
     - 0x0100_000A
     - [3:0] window ``A`` of the C/N0 sums, ``2^A`` ms (1 to 10, a write of
       0 stores 1 and one above 10 stores 10), [27:16] settle time ``NS``
       in ms
   * - 0x08
     - ``PLD_ON``
     - RW
     - 0x4CCD
     - [15:0] ``t_on``, LSB 2^-16
   * - 0x0C
     - ``PLD_OFF``
     - RW
     - 0x3333
     - [15:0] ``t_off``, LSB 2^-16
   * - 0x10
     - ``PLD_CFG``
     - RW
     - 0x1006
     - [3:0] filter shift ``b`` (1 to 8, stored as for ``A``), [15:8] settle
       count ``NL`` in intervals
   * - 0x14
     - ``FALSE_LOCK``
     - RW
     - 0x5_1000
     - [15:0] threshold, LSB 2^-16 cycle, [19:16] filter shift ``Cf`` (1 to
       8)
   * - 0x18
     - ``SLIP_THR``
     - RW
     - 0x3333
     - [15:0] phase jump threshold, LSB 2^-16 cycle (72 degrees, about three
       times the spread of the difference of two phase outputs at 25 dB-Hz
       and ``T`` = 20 ms)
   * - 0x1C
     - ``BIT_SYNC``
     - RW
     - 0x1030
     - [7:0] count ``NB``, [15:8] margin ``MB``
   * - 0x20
     - ``SEC_SYNC``
     - RW
     - 0x00C8_0020
     - [9:0] pairs ``W`` between checks of the secondary scores (0 is stored
       as 1), [25:16] margin ``M`` of a declaration
   * - 0x24
     - ``MODE_CN0``
     - RW
     - 0x0140_0140
     - [9:0] ``PLL_CN0`` (20 dB-Hz), [25:16] ``REENTRY_CN0`` (20 dB-Hz),
       floors only, as the hold test decides
   * - 0x28
     - ``LOST_CN0``
     - RW
     - 0x140
     - [9:0] ``LOST_CN0`` (20 dB-Hz)
   * - 0x2C
     - ``PULLIN_TIME``
     - RW
     - 75
     - [15:0] ``PULLIN_TIME``
   * - 0x30
     - ``LOCK_TIMEOUT``
     - RW
     - 500
     - [15:0] ``LOCK_TIMEOUT``
   * - 0x34
     - ``LOST_TIME``
     - RW
     - 1000
     - [15:0] ``LOST_TIME``
   * - 0x38
     - ``SEC_CN0``
     - RW
     - 0
     - [9:0] ``SEC_CN0``, the least C/N0 at which the secondary scores
       count
   * - 0x3C
     - ``START_HOLD``
     - RW
     - 75
     - [15:0] ``START_HOLD``
   * - 0x40
     - ``START_TIMEOUT``
     - RW
     - 1000
     - [15:0] ``START_TIMEOUT``
   * - 0x44
     - ``SETTLE_SCALE``
     - RW
     - 0x0420_1010
     - [7:0] ``k_pull``, [15:8] ``k_hold``, [23:16] ``k_out``, [31:24]
       ``k_rehold``, each LSB 1/16
   * - 0x48
     - ``REENTRY_FAILS``
     - RW
     - 3
     - [3:0] failed re-entries that ask for a sync clear, 0 for never
   * - 0x4C
     - ``PLD_SIGMA``
     - RW
     - 0x30
     - [7:0] claim margin ``k`` in standard deviations of ``D_on``, LSB
       1/16 (3.0)
   * - 0x50
     - ``PRESENCE_CFG``
     - RW
     - 0x0130_0160
     - [9:0] present level (22 dB-Hz), [25:16] absent level (19 dB-Hz)
   * - 0x54
     - ``PRESENCE_TIME``
     - RW
     - 100
     - [15:0] window of the presence test in ms (0 acts as one epoch)
   * - 0x60
     - ``SYNC_WATCH``
     - RW
     - 0x0020_012C
     - [11:0] margin ``MS`` of the secondary watch, [23:16] margin ``MW`` of
       the bit-sync watch

The default ``PULLIN_TIME`` is three time constants of a first-order FLL at
the 10 Hz pull-in bandwidth (``tau = 1 / (4 BN)``). The gain unit gives the
settling time as three time constants of the loop's slowest pole. The
factors take it as it stands (``k = 16``) for the FLL wait and the start-up
hold, a quarter of it for the re-entry hold and twice it for the
time-outs. For example, the three-state start-up PLL at 50 Hz settles in
317 ms, so its hold is 317 ms and its time-out the floor of 1,000 ms. ``LOCK_TIMEOUT`` is both the time
that Adaptive waits for a first claim and the floor of the re-entry
time-out. Other offsets answer SLVERR.

Registers, channel blocks 0x30000 + 0x100 c
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 10 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``LOCK_CFG``
     - RW
     - 0
     - [1:0] epoch length code ``E``, the epoch lasting ``2^E`` ms (0 for
       GPS C/A and L5, 2 for E1), [4] ``ONE``, the C/N0 meter uses the
       tracked component alone even when the channel has two. Written while
       the channel is stopped.
   * - 0x04
     - ``LOCK_STATE``
     - RO
     - 0
     - [9:0] C/N0, [10] C/N0 valid, [12:11] hold state (0 unknown, 1
       pass, 2 fail), [16] phase lock, [17] false lock, [18] bit sync, [19]
       secondary sync, [22:20] mode (``chan_mode_e``), [28:24] bit phase,
       [29] absent, [31] running
   * - 0x08
     - ``LOCK_TIME``
     - RO
     - \-
     - [23:0] lock time in epochs, saturating. Reads 0 for a stopped
       channel.
   * - 0x0C
     - ``LOCK_EVENTS``
     - W1C
     - 0
     - Sticky: [0] phase lock claimed, [1] phase lock lost, [2] false lock
       set or a false-lock step, [3] cycle slip, [4] bit sync, [5] secondary sync, [6] mode
       change, [7] lost, [8] secondary check without a winner

Other offsets, and channels at or above the build's channel count, answer
SLVERR. A register access answers within 8 cycles. Events of a channel are
kept across a start and stop, and the host clears them.
