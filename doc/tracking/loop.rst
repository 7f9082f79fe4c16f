Loop engine
===========

The loop engine is one pipelined datapath shared by all channels. It takes
a dump every four cycles and works in two parts. The sum part reads the
channel's row of the sum context, adds the epoch into the coherent sums and
writes the row back. When the epoch closes the channel's interval of ``T``
epochs it sends the sums to the discriminators. The estimator part takes the
discriminator outputs, reads the channel's row of the estimator context,
advances the loop state and writes the row back, and it builds the NCO
update. Every item carries the channel's generation, and a row write or an
update whose generation is no longer the channel's is dropped.

This page gives the arithmetic exactly, so that a model can predict every
discriminator input and every update bit for bit. All shifts of signed
values are arithmetic (floor), and ``sat_n`` saturates to the ``n``-bit signed
range.

Tracked component and its period
--------------------------------

Each channel tracks one component, data or pilot, chosen in ``TRACK_CFG``.
The loop uses that component's prompt, early, late and half-epoch prompt
taps. The component has a period, an epoch count within the period and a
sync flag:

.. list-table::
   :header-rows: 1
   :widths: 14 22 34 30

   * - Component
     - Period ``P``
     - Count ``q`` of the epoch just finished
     - Synchronized
   * - data
     - ``Pb`` (``TRACK_CFG``)
     - ``(c - Bp) mod Pb``
     - bit sync set in ``TRACK_CFG``
   * - pilot
     - ``sec_len`` when it is 2 or more, else 1
     - the dump's pilot ``sec_index``
     - ``sec_len`` below 2, or the dump's pilot ``sec_sync``

Here ``c = k mod Pb`` and ``k`` is the dump's ``epoch`` field extended past
its 16-bit wrap, that is the epoch number counted from the start (see
:doc:`/interface/channel`). The loop engine takes ``c`` from the field of
every dump, so no loss of dumps can shift it. A wrap is seen when a dump's
field is lower than the previous dump's, and the context then adds
``65536 mod Pb`` to an offset that it keeps with the row. The lock unit
counts in the same way, so a bit phase from either source means the same
epoch. For example, with ``Pb = 20`` the dump with field 5 after a wrap has
``k = 65541`` and ``c = 1``.

The effective period is ``Pe = P`` when the component is synchronized and
``Pe = 1`` otherwise. An epoch is the last of a period when ``q = Pe - 1``,
which always holds with ``Pe = 1``.

Coherent sums
-------------

The epoch values of the tracked component are the prompt ``p``, early
``e``, late ``l`` and half-epoch prompt ``h``, complex with 24-bit parts.
The dump's secondary bit of the component gives ``s = -1`` when it is one
and ``+1`` otherwise, and the loop uses the wiped values ``Pw = s p``,
``Ew = s e``, ``Lw = s l`` and ``Hw = s h``. Before secondary sync this
flips whole epochs only, which does no harm at ``T = 1``.

Per-bit data wipe-off is on when the data component is tracked, bit sync
is set and ``T > Pb``. The gain-set checks make ``T`` a multiple of ``Pb``
then, and intervals start on bit edges. With wipe-off on, each epoch goes
into bit sums ``B`` (prompt, early, late) as ``B.X = sat_32(B.X + Xw)``, and
at the last epoch of a bit
(``q = Pb - 1``) the bit is wiped by the sign of its own prompt sum and
added into the interval sums ``S``:

``b = -1 if Re(B.P) < 0 else +1`` and then ``S.X = sat_32(S.X + b B.X)`` for
X in P, E, L, after which ``B`` is cleared.

Without wipe-off each epoch goes straight into ``S``:
``S.X = sat_32(S.X + Xw)``.

FLL halves
~~~~~~~~~~

The FLL compares the first and second half of a segment. The segment is
the bit when per-bit wipe-off is on, and the whole interval otherwise. Let
``L`` be the segment length in epochs (``Pb`` or ``T``) and ``j`` the index
of the epoch in it (``q`` or the epoch's index in the interval). The first
half sum adds ``H1 = sat_32(H1 + Pw)`` for epochs with ``j < floor(L/2)``,
and ``H1 = sat_32(H1 + Hw)`` for epoch ``j = floor(L/2)`` when ``L`` is
odd. At one epoch this is just the half-epoch prompt.

At the last epoch of a segment (``j = L - 1``) the two halves are
``h1 = H1`` and ``h2 = Q - H1``, where ``Q`` is the segment's prompt sum
including that epoch (``B.P`` before it is cleared, or ``S.P``). Both are
rounded to 18 bits, ``a = sat_18((h + 2^(s-1)) >>> s)`` with
``s = 6 + clog2(L)`` for the real and imaginary parts, where ``clog2(L)`` is
the smallest integer ``b`` with ``2^b >= L``. The segment adds

``X = X + (Re(a1) Im(a2) - Im(a1) Re(a2))`` and
``D = D + (Re(a1) Re(a2) + Im(a1) Im(a2))``

into 46-bit cross and dot sums, exactly, and ``H1`` is cleared. The halves
are rounded rather than truncated because a truncation bias in them, or in
the later scaling of ``X`` and ``D``, reads as a standing frequency error of
several hertz at moderate C/N0. The angle between
the halves therefore never includes a data or secondary sign change, and
with data wipe-off it is formed inside each bit before the bits are summed.
A 25 Hz error at ``T`` = 40 ms with 20 ms bits still turns each bit's
halves by 90 degrees, so the FLL sees the false lock that the wiped prompt
sum hides.

The two half centres are ``L/2`` epochs apart. The FLL gains must be
computed for that spacing, which is ``Pb/2`` epochs and not ``T/2`` when
per-bit wipe-off is on.

An FLL-only set of more than one epoch (Fallback once bit or secondary
sync allows it) runs through the same path, with the PLL output zeroed.
Its segments are the bits when ``T`` exceeds ``Pb``, so a bit edge never
falls between two halves. The ``loop_fll_long`` test runs FLL-only sets of
2, 5, 10, 20 and 40 epochs after bit sync, each taken from and left for a
PLL set at ``T`` = 20, and checks every discriminator input and update
against the model.

At one epoch the halves are 0.5 ms long, and their phase difference is
noisy. At 39 dB-Hz one output carries about 0.08 cycle, that is 160 Hz per
update, so an FLL assist at the pull-in bandwidth beside a 50 Hz PLL holds
the PLL's phase near 90 degrees (see the lock unit's design notes). One-epoch
PLL sets should run without an assist.

Closing an interval
~~~~~~~~~~~~~~~~~~~

The context counts the epochs of the current interval. When the count
reaches ``T`` the interval closes and the discriminators get:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Value
   * - ``ip``, ``qp``
     - ``S.P``
   * - ``ei``, ``eq``, ``li``, ``lq``
     - ``S.E``, ``S.L``
   * - ``cross_sum``, ``dot_sum``
     - ``X`` and ``D``, both scaled by one rounded shift ``k``

The shift is ``k = max(0, bitlen(max(|X|, |D|)) - 30)``, where ``bitlen(v)``
is the number of bits of ``v`` (0 for 0). With ``k > 0`` the inputs are
``(X + 2^(k-1)) >>> k`` and ``(D + 2^(k-1)) >>> k``, otherwise ``X`` and
``D`` unchanged, so both fit 32 bits and keep their ratio to 2^-30. Then
``S``, ``B``, ``H1``, ``X``, ``D`` and the count are cleared. With
wipe-off on, the last epoch of an interval is always the last of a bit.

A new T and the boundary rule
-----------------------------

A new gain set, and with it a new ``T``, may start only with the epoch after
one that closes an interval and is the last of a period (``q = Pe - 1``).
In other words the next epoch's count ``(q + 1) mod Pe`` is zero, which is a
multiple of both the period and the new ``T``. Before sync ``Pe = 1`` and
every interval end is a boundary. At a boundary the pending set is taken or
dropped by the checks in the tracking section of :doc:`/interface`. Its
alignment check (``T`` divides ``P`` or ``P`` divides ``T``) is made when
``GAIN_LOAD`` is written, with the period programmed then. Together these keep every later
interval between two edges, so no sum straddles a bit edge once bit sync
is declared, and no sum straddles a secondary-chip edge unwiped.

For example, with GPS C/A bits (``Pb = 20``) and bit sync set at ``T = 1``,
a set with ``T = 20`` that is loaded at bit count 7 waits until the epoch
with count 19 closes. The first 20-epoch interval then starts on the bit
edge. A set with ``T = 8`` is dropped, because 8 neither divides nor is a
multiple of 20.

Lost epochs
-----------

The context holds the epoch number it expects next. A dump with another
epoch number (one was dropped at a full dump FIFO) abandons the current
interval: the sums and the count are cleared and nothing goes to the
discriminators. The channel then waits for the last epoch of a period,
which can be the dump that showed the loss, and sums again from the epoch
after it. That epoch is also a boundary. The estimator is not told, and
the next interval's sample count covers the gap.

Lock and gain units
-------------------

The loop engine shows the lock unit every epoch and every interval it
handles. An epoch observation leaves in the cycle after a dump enters the
sum part, with the tracked component's raw prompt and half prompt as the
bank dumped them, so the lock unit does its own wipe-off. An interval
observation leaves with the discriminator result, and the interval's prompt
sum waits for it in the same FIFO as the interval's gain set.

A channel in adaptive operation takes its bit sync and bit phase from the
lock unit's ``SyncBit`` instead of ``TRACK_CFG``, and a pending set must carry
the mode-machine state that the lock unit last reported for the channel.
The decision compares that state as it stands in the decision cycle, so a
mode event that lands while the epoch is in the sum part already counts.
A ``SyncClear`` takes back the bit sync of the data component, or makes the
loop ignore the bank's secondary sync flag of the pilot until the next
``SyncSecDeclare``. The sum part then sees no sync. If the channel's set has
``T`` above one epoch, the next epoch drops the interval in progress (its
sums mix wiped and unwiped epochs), installs the open-loop set and starts
again at one epoch, so the NCO holds its frequency until the gain unit's
one-epoch set arrives and passes the T rule.

The secondary corrections and the clear of a pilot's sync work the same way
in host operation, so a host pilot gets its secondary index from the lock
unit's search. The bit sync stays that of ``TRACK_CFG`` there, and a clear
neither drops the interval nor replaces the host's set, because only the
host loads sets in that operation.

Secondary corrections wait per channel and component in flops. The
estimator reads them in its last stage and clears them when it sends the
update, so a correction always rides on the first update after its event.
For example, a slip requested while an update of the channel is in its last
stage goes out one interval later, and two slips before an update go out as
one correction of amount 2.

Estimator
---------

The estimator keeps the carrier and code loops in physical units, never in
units of ``T``. A change of ``T``, gain or mode therefore needs no rescaling
and cannot step the phase or the frequency. The take of a set happens in the sum
part only, and an assertion of the loop engine holds that the estimator row
of the channel keeps ``f``, ``r``, ``p`` and ``R`` over the cycle of every
take and every change of ``T`` or mode. The row holds:

.. list-table::
   :header-rows: 1
   :widths: 10 14 76

   * - Symbol
     - Format
     - Meaning
   * - ``f``
     - 64-bit, 2^-64
     - Frequency state, cycles/sample, equal to the NCO loop frequency at
       the last apply sample without the proportional term
   * - ``r``
     - 48-bit, 2^-74
     - Rate state, cycles/sample^2
   * - ``p``
     - 48-bit, 2^-64
     - Proportional (phase) term of the last update, cycles/sample
   * - ``R``
     - 32-bit, 2^-58
     - Rate word of the last update, moved with the aiding rate when aiding
       turns on or off (the NCO's loop ``R``)
   * - ``w``
     - 64-bit, 2^-64
     - Code word state, chips/sample
   * - ``n0``
     - 32-bit
     - Low bits of the last interval's ``n_e``
   * - ``a``
     - 1 bit
     - Aiding state of the last interval
   * - ``A0``
     - 40-bit, 2^-48
     - Aiding frequency of the last interval's last dump, cycles/sample
   * - ``Ra0``
     - 32-bit, 2^-58
     - Aiding rate of the last interval's last dump, cycles/sample^2

A start writes ``f = CARR_FREQ << 16``, ``r = CARR_RATE << 16``,
``p = 0``, ``R = CARR_RATE``, ``w = CODE_FREQ << 16``,
``n0 = START_INDEX - 80``, ``a = 0``, ``A0 = 0`` and ``Ra0 = 0``.

Gains
~~~~~

A gain register holds ``G = m 2^-(16 + x)``. A discriminator output ``v``
(a 16-bit integer) enters the state through the term

``tau(v, G, Qd) = floor(v m 2^(Qd - x))``

with ``Qd = 32`` into ``f``, ``p`` and ``w`` (LSB 2^-64) and ``Qd = 42`` into
``r`` (LSB 2^-74). The term is ``v 2^-16 G`` in the state's units, rounded
down to the state's LSB.
The phase and FLL outputs have an LSB of 2^-16 cycle, so a phase gain is
cycles/sample per cycle of error. The code output has an LSB of 2^-15, so
a code gain is twice the physical gain in chips/sample per unit of
normalized error.

Interval update
~~~~~~~~~~~~~~~

For an interval whose last dump has sample index ``n_e``, discriminator
phase ``theta``, frequency ``nu`` and code ``delta``:

#. ``N = min((n_e - n0) mod 2^32, 2^24 - 1)``, the samples from the
   previous apply sample to this one.
#. When the dump's ``aid_on`` differs from ``a``, ``f``, ``r`` and ``R``
   are rebased as in the aiding rule of :doc:`/interface/tracking`, and
   ``a = aid_on``, ``A0 = aid_freq`` and ``Ra0 = aid_rate`` in every case.
#. Propagation at the NCO's own rate: ``f- = sat_64(f + ((R N) << 6))``,
   where ``R`` is the word before the rebase when aiding turned on.
#. In FLL-only mode ``theta' = 0``, otherwise ``theta' = theta``.
#. Terms, each zero when its form is off (a PLL states field of 0 acts as
   1):

   * ``tf = tau(theta', Gf, 32)`` with two or three PLL states;
   * ``tr = tau(theta', Gr, 42)`` with three PLL states;
   * ``uf = tau(nu, Hf, 32)`` with one or two FLL states;
   * ``ur = tau(nu, Hr, 42)`` with two FLL states;
   * ``dp = tau(delta, Dp, 32)`` and ``di = tau(delta, Di, 32)``.

#. ``Delta = tf + uf`` (exact), ``f+ = sat_64(sat_64(f- + Delta) + s)``,
   ``r+ = sat_48(r + tr + ur)``, ``w+ = sat_64(w + di)``.
#. Phase error at the apply sample:
   ``eps = sat_16(theta' + ((80 (Delta - p)) >>> 48))``.
#. ``p+ = sat_48(tau(eps, Gc, 32))`` in FLL-assisted-PLL mode, else 0.
#. Update words: ``carr_freq = sat_48((f+ + p+) >>> 16)``,
   ``carr_rate = sat_32(r+ >>> 16)``, and ``code_freq`` is
   ``(w+ + dp) >>> 16`` clamped to 0 to 2^48 - 1.
#. Row: ``f = f+``, ``r = r+``, ``p = p+``, ``R = carr_rate``, ``w = w+``,
   ``n0 = n_e``.

The term ``s`` is zero unless the interval takes a waiting false-lock step
(see :doc:`/interface/lock`), and then ``+S`` for a step up and ``-S`` for a
step down, with ``S`` half a cycle over the interval's ``N`` samples,
``2^63 / N`` in the state's LSB, formed from a seed table and one Newton
step. For ``N >= 1`` with ``L = floor(log2 N)``:

* ``m = N 2^(23 - L)`` (24 bits, top bit set) and ``i = floor(m / 2^15) - 256``;
* seed ``x0 = round(2^21 / (513 + 2 i))`` (12 bits, about ``2^12 / (m / 2^23)``);
* ``e = (2^25 - floor(m x0 / 2^11)) mod 2^25``;
* ``S = (floor(x0 e / 2^12) mod 2^24) 2^(39 - L)``.

``N = 0`` gives ``S = 0``. ``S`` is below ``2^63 / N`` by at most ``2^-17`` of
it and never above it, which at ``T`` = 1 ms leaves less than 0.004 Hz of a
500 Hz step. The step leaves
``Delta`` and with it the phase error of step 7 alone, so the NCO phase
stays continuous and the PLL takes the phase that the false lock left. The
interval takes the step when its set has the loop enabled and the step
arrived before the estimator's stage 7 read the channel's waiting step.

With the loop disabled only steps 1 to 3 run, the row takes ``f = f-``,
the rebased ``r`` and ``R``, ``n0 = n_e``, ``a``, ``A0`` and ``Ra0``, and no
update is sent. The estimator thus stays
equal to the NCO, which keeps integrating its rate.

The 80 samples
~~~~~~~~~~~~~~

An update computed from the dump at ``n_e`` takes effect at ``n_e + 80``,
so the NCO runs 80 more samples at the old words. The old loop frequency
there was ``f- + p`` and the signal's estimate is ``f+``, so the phase
error grows by ``80 (Delta - p)`` cycles before the update lands. Step 7
adds that to the measured error, and the proportional term closes the
predicted error rather than the measured one. The change of the NCO rate
over the same 80 samples (``80 R``) is below 10^-3 Hz at the specified
dynamics and is left out.

The bank holds one pending update per channel and takes it in the pass of
sample ``n_e + 79``. The next update is computed from the dump that the
bank makes in the pass of the next interval's last sample, so with
intervals of 80 samples or more every update has been taken before the next
one exists, whatever the update latency. With shorter intervals it depends
on that latency (up to 300 cycles in tracking, plus any wait at the dump
input) whether the next update arrives first. An update replaced before its
apply sample never reaches the NCO, while the estimator goes on as if it
had, so the loop is specified for intervals of 80 samples or more only.
For example, a code of 8 chips at 0.25 chips/sample has 32-sample epochs,
and at ``T = 1`` an update is replaced whenever the next update takes less
than about 47 samples (376 cycles) from its dump to the bank.

The FLL-assisted-PLL mode feeds one state from both discriminators, as in
Figure 1(b) of "Performance Comparisons Between FLL, PLL and a Novel
FLL-Assisted-PLL Carrier Tracking Loop Under RF Interference Conditions":
the FLL drives the velocity and acceleration accumulators, and the PLL those
two and the proportional term. The NCO is the last integrator. FLL-only
mode is the same structure with the phase input zeroed, and a pure PLL is
the FLL-assisted mode with the FLL gains zero. The 1-, 2- and 3-state forms
are the gain vectors of the state-space loop in "Generalized GNSS Signal
Carrier Tracking, Part II: Optimization and Implementation" (Section IV),
here applied through the NCO's frequency and rate because its phase is never
written.

Gains from loop bandwidths
--------------------------

The standard continuous-loop gains map onto the registers as below, with
``Ts = 1/48e6`` s, ``Ti`` the interval length in seconds (``T`` epochs) and
``tau`` the spacing of the FLL half centres in seconds (``L/2`` epochs).
The registers take ``x = max(0, ceil(-log2 G) - 1)`` and
``m = min(65535, round(G 2^(16 + x)))``.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Loop
     - Natural frequency
     - Register values
   * - PLL, 3 states
     - ``w0 = BN / 0.7845``
     - ``Gc = 2.4 w0 Ts``, ``Gf = 1.1 w0^2 Ti Ts``, ``Gr = w0^3 Ti Ts^2``
   * - PLL, 2 states
     - ``w0 = BN / 0.53``
     - ``Gc = 1.414 w0 Ts``, ``Gf = w0^2 Ti Ts``
   * - PLL, 1 state
     - ``w0 = 4 BN``
     - ``Gc = w0 Ts``
   * - FLL, 2 states
     - ``wf = BW / 0.53``
     - ``Hf = 1.414 wf Ti Ts / tau``, ``Hr = wf^2 Ti Ts^2 / tau``
   * - FLL, 1 state
     - ``wf = 4 BW``
     - ``Hf = wf Ti Ts / tau``
   * - DLL, 1 state
     - ``wd = 4 BN``
     - ``Dp = 2 wd kd Ts``, ``Di = 0``
   * - DLL, 2 states
     - ``wd = BN / 0.53``
     - ``Dp = 2.828 wd kd Ts``, ``Di = 2 wd^2 Ti kd Ts``

``kd`` is the code discriminator slope in chips per unit of normalized
output (``1 - d`` for BPSK with early spacing ``d`` chips). For example a
3-state PLL at ``BN`` = 18 Hz and ``T`` = 1 ms has ``w0`` = 22.94 rad/s,
``Gc`` = 1.147e-6 (``x`` = 19, ``m`` = 39,418), ``Gf`` = 1.206e-8
(``x`` = 26, ``m`` = 53,060) and ``Gr`` = 5.24e-15 (``x`` = 47, ``m`` =
48,356). The loop is the discrete rectangular-integrator form, so at larger
``BN T`` its noise bandwidth departs from ``BN``, which the gain unit corrects
and the fixed-gain host must allow for.

Pipeline and context RAMs
-------------------------

Items enter on a fixed four-cycle grid. The sum part reads its row in the
first cycle of an item and writes it eleven cycles later. The remainder of
the dump's epoch field by ``Pb`` is formed in the first two cycles, eight
conditional subtractions in each, so the bit count is ready for the decision
in the third. Between the two,
the FLL halves are scaled over two cycles, the cross and dot products are
formed from partial products over two more, and the accumulation takes two
halves with a registered carry. The partial products are written out (``lgn_multiplier``) as
AND rows, a carry-save tree and a Kogge-Stone adder, because synthesis builds
a ``*`` only as fast as its own layout estimate asks, and in the full build
these products then missed 384 MHz. The cross and dot sums are scaled for the
discriminators beside the write, and the discriminator request leaves two
cycles after it. The estimator reads its row when the discriminator result
arrives and writes it eleven cycles later. Its gain products and the
rate-by-count product are also split over two cycles, and the rate state and
the proportional difference are summed in two halves. The step ``S`` of a
false-lock step takes five cycles beside them: the leading one of ``N``, a
256-entry table of ``1/M`` for the normalized count ``M`` in [1, 2), the
product ``M x0``, one Newton step ``x0 (2 - M x0)`` and the shift. The seed
is within ``2^-9`` of ``1/M``, so the Newton step leaves less than
``2^-17``, always from below. The waiting step is taken in stage 7 and
added to ``f+`` in stage 8, where ``f+`` only waits for the proportional
term. We need the precision because the step must leave a residual that the
PLL can pull in. With epochs of 150 samples, a step 0.7% short leaves 0.0035 cycles
per epoch, far beyond the loop.
Reads and writes of
each RAM fall on different cycles of the grid, so a single port serves both.
A start enters the sum part as an item of its own and writes the initial sum
row, and its estimator row is written in a free cycle of that RAM. Starts
wait for both in two sets of per-channel pending bits, with their start
values in a RAM of one word per channel (``lgn_ram_sp``, one
``fakeram7_64x256`` macro in the full build and flops in the compact build),
and a round-robin picker serves each set. A command therefore never waits,
and a restart of a channel that is still pending simply replaces the values.
A start writes its values when it arrives. The estimator's picker reads the
word of the channel it picks and presents the row a cycle later, and a pick
waits a cycle when a start holds the RAM port. A
channel's next dump is held at the input for 12 cycles after the previous
one, which covers the read-to-write window of both RAMs, so no forwarding
path is needed. The generation of each row is also kept in flops, where the
decision, write and update stages compare it without a read. An item of an
old generation takes no gain set, writes nothing and sends nothing.

The epoch observation, the interval observation and the update are each
registered once more before they leave, so their check is made a cycle
early against the generation table as that cycle's command will leave it.
A start or stop in the send cycle itself is then caught at the output by a
comparison of the item's channel with the command's channel. An item
therefore never leaves while its generation is no longer the channel's, nor
in the cycle of a start or stop of its channel. For example, a stop that
arrives 77 cycles after a dump, in the cycle the interval observation would
leave, withholds the observation and the update, and a stop at 78 cycles
lets the observation out and withholds the update only. The estimator's
row write and its take of the waiting corrections use the same early
check.

The pending gain slots sit in a RAM of their own. The loop engine reads a
channel's slot when the item enters and decides two cycles later, and the
registers write a slot only in the fourth cycle of the grid, after any
decision. The discriminators take 63 cycles, and an update leaves 88 cycles
after its dump was taken.
