Gain unit
---------

The gain unit retunes every channel's coherent interval ``T`` and loop
gains from the channel's C/N0 estimate, mode state and dynamics. It takes a
status word from the lock unit after every lock update, the channel
commands and the aided jerk, and it sends gain sets to the pending slots of
tracking. The slot rules of :doc:`/interface/tracking` then decide whether
and when a set is taken. One shared datapath serves all channels from a
request queue. The host fixed-gain operation stays available, for all
channels while the unit is disabled and for single channels through an
override bit.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 8 18 48

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset
   * - ``status_valid_i``, ``status_i``
     - in
     - 1, ``gain_status_t``
     - Channel status from the lock unit, taken in the cycle it is valid, at
       most one every four cycles
   * - ``cmd_valid_i``, ``cmd_i``
     - in
     - 1, ``chan_cmd_t``
     - Channel commands, taken in the cycle they are valid, possibly every
       cycle
   * - ``jerk_valid_i``, ``jerk_i``
     - in
     - 1, ``aid_jerk_t``
     - Aided line-of-sight jerk of one channel, taken in the cycle it is
       valid
   * - ``result_valid_o``, ``result_o``, ``result_ready_i``
     - out, out, in
     - 1, ``gain_result_t``, 1
     - Gain set for a pending slot. A result transfers when valid and ready
       are both high. ``result_o`` is stable while valid is high and ready
       low.
   * - ``hold_valid_o``, ``hold_o``
     - out, out
     - 1, ``hold_result_t``
     - Outcome of the hold test of a full solve in pull-in, fallback or
       adaptive mode, for the mode machine (see "Hold test and entry
       search"). One pulse per such solve, in the cycle its result is
       checked against the channel's generation and mode, never more than
       one every four cycles
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - Register bus for the regions 0x05000 and 0x50000 + 0x100 c. Every
       access answers within 64 cycles.
   * - ``limit_o``
     - out
     - 1
     - One-cycle pulse when a Kalman solve stops at its iteration limit
       (interrupt source ``IrqGainLimit``), an error

While ``rst_ni`` is low ``result_valid_o``, ``hold_valid_o``, ``limit_o`` and the register
response are low, and the inputs are ignored. A reset ends a solve in flight
and drops a result that waits. After it every channel is inactive, with no
request or level, and the registers hold their reset values.

Number formats
~~~~~~~~~~~~~~

Registers use five formats besides plain integers:

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Name
     - Bits
     - Value
   * - real
     - [15:0] ``m`` unsigned, [23:16] ``e`` signed
     - ``m 2^e``. For example 0.1 is ``m`` = 52,429 and ``e`` = -19
       (0x00ED_CCCD).
   * - slope
     - [15:0] signed
     - LSB 2^-12
   * - log
     - [15:0] signed
     - a base-2 logarithm, LSB 2^-8
   * - gain
     - [15:0] ``m``, [21:16] ``x``
     - ``G = m 2^-(16 + x)``, the gain register format of tracking
   * - Hz
     - [15:0] unsigned
     - LSB 2^-8 Hz, also the format of ``gain_result_t.bn``

``cn0`` in ``gain_status_t`` has an LSB of 1/16 dB-Hz and the jerk an LSB of
2^-8 m/s^3.

Requests
~~~~~~~~

Each channel has one request flag. A trigger sets it, and triggers that
arrive while it is set merge into it. The datapath serves flagged channels
in round-robin order from the channel after the last one served, clears the
flag when it starts the solve, and reads the channel's state at that moment.
A trigger during the solve sets the flag again, so a channel has at most
one solve in flight and one request waiting.

A channel is active from its ``CmdStart`` until its ``CmdStop``, both of
which set its generation to ``cmd_i.gen``. Triggers only apply to active
channels, only while ``GAIN_CTRL.enable`` is set and the channel's
``GAIN_CHAN_CFG.host`` bit is clear. They are:

* ``CmdStart`` (a start or a handover). It also clears the channel's state:
  mode pull-in, current ``T`` of one epoch, no C/N0 (a ``cn0`` of 0 until
  the next status word), no C/N0 of the last set, no q_a level and no
  aided jerk. The band is taken from
  ``cmd_i.track.band``.
* A status word of the channel's generation, when ``restart`` is set (which
  clears the state as a start does, keeping the band), when its mode,
  ``synced`` or ``period`` differ from the previous status word, or when
  ``|cn0 - cn0_set| > GAIN_CN0_STEP``, where ``cn0_set`` is the ``cn0`` of
  the solve that produced the channel's last set. Without a last set every
  status word triggers.
* An aided jerk of the channel while its mode is adaptive or fallback.
* A status word of the channel's generation whose ``aid_on`` differs from
  the previous status word's, while its mode is adaptive or fallback,
  because j changes source with ``aid_on``.
* An adaptive set that is sent with a ``T`` other than the channel's
  previous ``T``, because q_a follows ``T``.
* A write to the channel's ``GAIN_CHAN_CFG`` that leaves the ``host`` bit
  clear.

A solve that only jerks, changes of ``aid_on`` or a change of ``T``
triggered is a level check. It sends no set when the q_a level it finds
equals the channel's current level, and otherwise runs as a full solve. Any other trigger before it starts makes
it a full solve. A set that a level check produced queues no further level
check, so a change of ``T`` leads to at most one more set until the next
trigger of another kind.

Status words of another generation are ignored. ``CmdStop`` clears the
flag. A status word in mode idle stores the mode and clears the flag, and a
solve that starts in idle ends without a set. The mode of a solve is the
mode of the latest status word, or pull-in after a start when no status
word has arrived since.

Arithmetic
~~~~~~~~~~

This section gives the sets in real arithmetic. ``E`` is the epoch length
from ``GAIN_CHAN_CFG`` in seconds, ``lambda`` is 0.190293673 m on L1 and
0.254828049 m on L5, ``Ts = 1/48e6`` s, and ``c = 10^(cn0/160)`` is C/N0 in
Hz. The unit works in the base-2 log domain, with
``l = log2 c = cn0 log2(10) / 160``.

**q_a and its level.** ``T_prev`` is the ``T`` of the last set the unit sent
for the channel (one epoch after a start). The unit does not see whether the
pending slot took that set. The jerk ``j`` is the channel's last aided jerk
when the status has ``aid_on`` set and one has arrived since the start,
else ``GAIN_JERK``. The status word that first shows a new ``aid_on``
follows the first dump taken in the new state, later than the switch. A
jerk that arrives with the switch is therefore checked against
``GAIN_JERK``, and the aided jerk counts from that status word on, through
the level check that the change of ``aid_on`` queues. Switching aiding off
sends no jerk, and the same level check brings back ``GAIN_JERK``. With ``k`` being
``GAIN_K`` clamped to [0.5, 1],

``q_a = max(k^2 j^2 T_prev E, GAIN_QA_FLOOR)`` in m^2/s^5.

The level is 0 to 5, with boundaries ``B1 < ... < B5`` (``GAIN_ROW_BOUND``,
log2 of q_a) and the hysteresis ``h`` (``GAIN_ROW_HYST``, log2 of the
factor). With ``n(y)`` the number of boundaries ``Bi <= y`` and
``y = log2 q_a``: without a current level the level is ``n(y)``. Otherwise
it rises to ``n(y - h)`` when that is above the current level, falls to
``n(y + h)`` when that is below it, and stays otherwise. The coefficient
row is ``2 level + GAIN_CTRL.osc``. Only adaptive, fallback, re-entry and
the start-up sets below ``GAIN_START_CN0`` change the channel's level when
they are sent, and a start or restart clears it.

**Interval.** With ``b1`` and ``mu1`` from the PIF or the Kalman columns
of the row, as the gain method of the set is,
``log2 T_s = log2 b1 - mu1 l`` and ``t = T_s / E``. The requested ``T`` is
``floor(t)`` clamped to 1 to 200. It is then fitted to the tracked
component's period ``P`` (``period`` of the status, read as 1 when below
2):

* with ``P > 1`` and ``synced`` clear, ``T`` = 1;
* with ``P = 1`` and ``pilot`` set (a pilot without a secondary code),
  ``T`` is the requested value;
* with ``P = 1`` and ``pilot`` clear (a data component with a bit period of
  0 or 1, so every epoch edge is a symbol edge), ``T`` = 1;
* with a request ``r >= P``, ``T = P floor(r / P)``;
* with a request ``r < P``, ``T`` is the largest divisor of ``P`` that is
  not above ``r``.

A channel that wants more than one epoch before sync therefore gets one
epoch. Its sync flag then changes, which triggers a new solve, and the
longer set waits in the pending slot for the next boundary where it may
start.

**Bandwidths.** ``log2 BN = log2 b2 + e2 l`` for the PLL (Table III of
"Generalized GNSS Signal Carrier Tracking, Part II", with the positive
exponent of its equation (2)), and ``log2 BW = log2 b3 + e3 l`` for the
two-state FLL (its Table V). The one-state FLL bandwidth is the optimum of
its Appendix A at the set's interval ``Ti``. With ``Th = Ti/2``,
``sigma2 = (1 + 1/(2 Th c)) / (Th c) / (4 pi^2 Th^2)`` (Hz^2) and
``b = q_a Ti^3 / (lambda^2 sigma2)``, ``alpha`` is the root in (0, 2) of
``alpha^4 - 4 alpha^3 - b alpha + b = 0`` and ``BW = alpha / (4 Ti)``. The
unit takes Ferrari's root of the quartic in ``x = alpha - 1``,
``x^4 - 6 x^2 - (b + 8) x - 3 = 0``:

``u = (b^2 + 16 b)^(1/3)``, ``s = sqrt(4 + u)``,
``r = sqrt(max(0, 8 - u + (2 b + 16) / s))`` and
``alpha = (2 u + (4 u^2 + 16 b) / (u s + b)) / (s (2 + s + r))``,

which equals ``1 + s/2 - r/2``. For every ``b > 0`` the root lies in
(0, 1).

**Pull-in bandwidth.** The pull-in FLL, and the FLL assist of a start-up
set at one epoch, run at ``GAIN_PULLIN_BW`` while the channel has no C/N0
(``cn0`` = 0), and otherwise at ``GAIN_PULLIN_TABLE k`` for the bin of the
C/N0:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - ``k``
     - C/N0 (dB-Hz)
     - Reset value (Hz)
   * - 1
     - below 26
     - 4
   * - 2
     - 26 to 28
     - 8
   * - 3
     - 28 to 30
     - 12
   * - 4 to 6
     - 30 to 32, 32 to 34, 34 to 36
     - 12
   * - 7
     - 36 and above
     - 12

A bin includes its lower edge. In codes of 1/16 dB-Hz,
``k = min(7, max(1, floor((cn0 - 352) / 32)))``.

**PIF gains.** For a loop with bandwidth ``B`` at interval ``Ti``, the
product is clamped, ``x = min(max(B Ti, 2^-10), 2^-2.5)``, and the loop is
designed for ``Bd = C(log2 x) x / Ti``, where ``C`` is the correction of the
loop form. ``C`` is the linear interpolation of the table in
``dv/gain/pif_table.csv`` (61 rows at log2 x = -10, -9.875, ..., -2.5, one
column per form). The table puts the discrete loop's noise bandwidth at
1.02 ``x / Ti``, inside the 3% window. The gains then follow the
continuous formulas of :doc:`/tracking/loop` with ``Bd`` in place of
``BN`` or ``BW``. The FLL half spacing is ``tau = L E / 2`` with the FLL
segment ``L``: the period ``P`` when the status has ``pilot`` clear and
``synced`` set and ``T > P`` (per-bit wipe-off), and ``T`` otherwise. The set's
``bn`` is the clamped ``x / Ti`` of its PLL (or of its FLL in FLL-only
sets).

**Kalman gains.** For ``n`` = 1 to 3 PLL states the state is phase,
frequency and rate in cycles, Hz and Hz/s at ``Ti = T E``, built from

``A3 = [[1, Ti, Ti^2/2], [0, 1, Ti], [0, 0, 1]]`` and
``Q3 = (q_a / lambda^2) [[Ti^5/20, Ti^4/8, Ti^3/6], [Ti^4/8, Ti^3/3, Ti^2/2], [Ti^3/6, Ti^2/2, Ti]]``,

and ``R = (1 + 1/(2 Ti c)) / (2 Ti c) / (4 pi^2)`` in cycles^2. ``A`` and
``Q`` keep the top-left ``n`` by ``n`` blocks of ``A3`` and ``Q3``, and
``A`` is the identity and ``Q`` zero elsewhere, so the recursion always runs
on 3 by 3 matrices.

Every Kalman solve runs the doubling recursion from a zero covariance, so
its gains depend only on the solve's own ``n``, ``Ti``, ``q_a``, ``c`` and
band, never on an earlier solve of the channel. It starts from ``Ak = A'``,
``G = e1 e1' / R`` and ``H = Q``, and a step computes
``W = (I + G H)^-1``, then ``Ak+ = Ak W Ak``, ``G+ = G + Ak W G Ak'`` and
``H+ = H + Ak' H W Ak`` from the old values, and
``K = H+[:, 1] / (H+11 + R)``.

Each step counts one against ``GAIN_KF_LIMIT``. The solve stops after step
``i >= 2`` when ``|K_j - K'_j| <= GAIN_KF_TOL |K_j|`` for every ``j``, with
``K'`` of step ``i - 1``, or when it reaches the limit. Stopping at the
limit keeps the last ``K``, sets the channel's limit flag and pulses
``limit_o``.

The number of steps grows with the span of the steady state, the inverse of
the loop's bandwidth in intervals, which is largest at a low C/N0, a small
``q_a`` and ``T`` of one epoch. With ``GAIN_QA_FLOOR`` at 0.01 or above and
``GAIN_KF_TOL`` at its reset value, the solve stops within the steps below
for C/N0 from 0 to 64 dB-Hz, ``Ti`` from 1 to 200 ms, ``q_a`` from the
floor to 10^5 m^2/s^5 and both bands (``dv/gain/kalman_steps.py`` in real
arithmetic, and ``gain_checks_sweep`` of ``make test-sim`` on the unit). The
limit of 48 therefore means an error, such as a limit or tolerance set
outside the reset values.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - PLL states
     - Most steps
     - Where
   * - 3
     - 15
     - C/N0 code 0, ``Ti`` = 1 ms, ``q_a`` at the floor
   * - 2
     - 21
     - same
   * - 1
     - 38
     - same

A floor below 0.01 lengthens the one-state solve the most. At the smallest
floor (2^-24) the three cases take up to 18, 25 and 47 steps.

The register gains are ``Gc = K1 Ts / Ti``, ``Gf = K2 Ts`` and
``Gr = K3 Ts^2`` (those beyond ``n`` zero), and the set's ``bn`` is zero.

**Settling time.** Every set of the unit carries ``settle``, the
settling time of its loop in ms (``gain_set_t.settle``, 16 bits,
saturating at 65,535, rounded to 1 ms). The lock unit scales its waits in
pull-in, start-up and re-entry from it. Host sets and the lost set carry 0.
Settle is three time constants of the slowest pole of the set's loop,
``k / B`` with ``B`` the clamped design bandwidth ``x / Ti`` of that loop.
That is the PLL in a set with a PLL and the FLL in an FLL-only set. An FLL
assist does not count, because the PLL holds the phase while the assist
trims the frequency behind it:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Loop
     - Slowest pole
     - ``k`` (ms Hz)
   * - PLL or FLL of one state
     - ``-4 B``
     - 750
   * - PLL or FLL of two states (damping 0.707)
     - ``-0.707 B / 0.53``
     - 2,249
   * - PLL of three states (PIF, 1.1 and 2.4)
     - ``-0.14847 B / 0.7845``
     - 15,851

A Kalman PLL has no ``B`` of its own. It counts as a two-state loop at
the ``BN`` of its row, ``log2 BN = log2 b2 + e2 l``. For example a pull-in
FLL of two states at 10 Hz settles in 225 ms, and the 50 Hz three-state
start-up PLL in 317 ms.

**Gain words.** A gain ``G > 0`` is sent as
``x = min(63, max(0, ceil(-log2 G) - 1))`` and
``m = min(65535, round(G 2^(16 + x)))``, and ``G = 0`` as zero. The DLL
words are copied from ``GAIN_DLL_PROP`` and ``GAIN_DLL_INT``.

Sets by mode
~~~~~~~~~~~~

Every set carries the channel and generation of the solve and the mode of
the solve in ``gain_result_t.mode``. All but the lost set have the loop
enable set.

.. list-table::
   :header-rows: 1
   :widths: 16 10 12 62

   * - Mode
     - ``T``
     - Loop mode
     - Loops
   * - pull-in
     - pull-in ``T``
     - FLL-only
     - FLL of ``GAIN_CTRL.pullin_fll`` states (1 or 2) at the pull-in
       bandwidth after the FLL test on the half spacing of its ``T``. PLL
       states 0. Without a C/N0, or with no bandwidth left by the FLL test,
       no loop runs.
   * - PLL start-up and re-entry
     - entry ``T``
     - FLL-assisted PLL
     - The entry set: PIF PLL of ``GAIN_CTRL.start_pll`` states at the
       searched ``BN``, with an assist of ``GAIN_CTRL.entry_fll`` states
       (1 or 2) where the assist test passes. With ``entry_fll`` at 0 the
       assist follows the adaptive rule. A failed search sends the fallback
       set as an FLL-only set.
   * - adaptive
     - fitted ``T``
     - FLL-assisted PLL
     - PLL of ``GAIN_CTRL.pll_states`` states, PIF at ``BN`` or Kalman as
       ``GAIN_CHAN_CFG.kalman`` selects, when it passes the hold test. With
       ``T`` above one epoch an FLL assist of ``GAIN_CTRL.adaptive_fll``
       states (1 or 2) at ``BW`` where the assist test passes, and FLL states
       0 otherwise. A set that fails the hold test is replaced by the entry
       set, and where the search fails too, by the fallback set.
   * - fallback
     - fallback ``T``
     - FLL-only
     - FLL of ``GAIN_CTRL.fallback_fll`` states, one-state at the Appendix A
       bandwidth or two-state at ``BW``, at the fallback half and after the
       FLL test. PLL states 0. Without a C/N0, or with no bandwidth left, no
       loop runs.
   * - lost
     - 1
     - FLL-only
     - The open-loop set: loop enable clear, PLL and FLL states 0, every
       gain zero, ``bn`` zero

A set without a loop has FLL states 0, every gain zero, ``settle`` 0 and
``bn`` 0. While the status word has ``absent`` set, FLL-only sets run no
loop and a set with a PLL keeps its ``T``, its forms, ``settle`` and ``bn``
with every gain zero. With ``fl_assist`` set, the forced assist of a false lock
replaces the assist of every set with a PLL (see "Hold test and entry
search").

Start-up and re-entry sets take q_a and its level from the q_a rule at
``T_prev``, with ``q_a`` raised to at least ``GAIN_ENTRY_QA``, and they move
the channel's level as adaptive and fallback sets do. The level gives the
row of their assist bandwidth. ``GAIN_ENTRY_QA`` resets to 0, which leaves
q_a as it is. An entry set that stands in for a failed adaptive set takes
the level of the adaptive solve. The frequency state is kept by the loop
engine on every change of set. Gains of loops that a set does not use are
zero.

The fallback ``T`` of a half ``H`` (in ms) is the request
``floor(2 H / E)`` (with ``E`` in ms), clamped to 1 to 200 and fitted to
the period as the adaptive ``T`` is. Before sync it is therefore one epoch,
and after it the FLL halves grow up to ``GAIN_FALLBACK_HALF`` (10 ms, so
``T`` = 20 on GPS C/A after bit sync). The FLL half spacing follows the rule
of the adaptive assist, and the one-state bandwidth is taken at
``Ti = T E``.

The pull-in ``T`` is the fallback ``T`` of the half that the fallback
search gives a pull-in set (see "Fallback half" under "Hold test and entry
search"), with the pull-in table's bandwidth as the rule's. On a component
with a period it is one epoch before sync, like the adaptive ``T``, because
every half then gives one epoch. Once bit or secondary sync is declared
the pull-in FLL runs on the shortest half from ``Hmin`` that keeps
``Bneed`` after its FLL test, and on ``GAIN_FALLBACK_HALF`` (10 ms at reset,
so ``T`` = 20 on GPS C/A) where none does, which is the case at weak
signals. The short halves give the FLL the range of a carrier that moved
while the meter settled (a 515 Hz/s ramp builds 130 Hz in the first 256 ms,
and the FLL on 10 ms halves settles on the alias 100 Hz off). On 0.5 ms
halves the FLL test at reset refuses every bandwidth below about
42.5 dB-Hz, so the pull-in does not stay on the halves of one epoch after
sync. A solve before the channel's first status word since a start knows no
period or sync, so its pull-in ``T`` is one epoch. The bandwidth follows the
pull-in rule above, and the FLL half spacing the same rule as the fallback
set's.

``GAIN_START_CN0`` and ``GAIN_CTRL.start_fll`` are kept as registers and
have no effect. ``GAIN_START_BN`` is the top of the entry search.

The start-up loop takes over whatever the pull-in FLL leaves. On 1 ms
epochs the FLL halves are 0.5 ms long, and the rate state of a two-state
pull-in loop there is mostly noise (about 700 Hz/s rms at 45 dB-Hz and
25 Hz, and it was seen 1,100 Hz/s off a 20 Hz/s ramp at the end of
pull-in). A one-state pull-in FLL (``pullin_fll`` = 1) leaves the rate state
at its start value and lags a ramp ``a`` (Hz/s) by ``a / (4 BW)``. A
two-state entry PLL (``start_pll`` = 2, damping 0.707) settles a 30 Hz step
within about 20 ms and follows a ramp with a phase error of
``2 pi a / w0^2`` (about one degree at 20 Hz/s). The reset value of
``GAIN_CTRL`` keeps the two-state pull-in FLL, which learns the rate, and
selects a two-state entry PLL with a two-state assist where the assist test
passes. The measurements behind the choice are in the lock unit's design
notes.

.. list-table:: Reset value of ``GAIN_CTRL`` (0x8200_2000)
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Reset
     - Reading
   * - ``enable``
     - 0
     - No solves until software sets it
   * - ``osc``
     - 0
     - Rows and oscillator words of the low-quality oscillator
   * - ``pll_states``
     - 0
     - Three-state adaptive PLL
   * - ``start_fll``
     - 0
     - No effect
   * - ``fallback_fll``
     - 2
     - Two-state fallback FLL at ``BW``
   * - ``adaptive_fll``
     - 0
     - Two-state adaptive assist
   * - ``pullin_fll``
     - 0
     - Two-state pull-in FLL
   * - ``start_pll``
     - 2
     - Two-state PLL in entry sets
   * - ``start_kalman``
     - 0
     - PIF entry sets (a Kalman entry set is not built, see below)
   * - ``entry_fll``
     - 2
     - Two-state assist of entry sets where the assist test passes

An adaptive set of one epoch runs the PLL alone. With 1 ms epochs its FLL
halves are 0.5 ms long, and a two-state assist there carries a rate noise
of several hundred Hz/s at 40 dB-Hz, more than the adaptive PLL can hold.

Hold test and entry search
~~~~~~~~~~~~~~~~~~~~~~~~~~

A loop runs only where it can hold. For a PLL of ``n`` states (2 or 3) at
``Ti`` seconds and ``BN`` Hz the unit predicts the 1-sigma phase error in
degrees by the rule-of-thumb formulas of the FLL-assisted-PLL paper
(sections "Rule-of-thumb PLL analysis" and "Rule-of-thumb FLL analysis").
With ``c`` the C/N0 as a ratio, ``fc`` the band's carrier (1575.42 MHz for
L1/E1, 1176.45 MHz for L5), ``lambda`` its wavelength, ``h0`` and ``h-2``
of the ``GAIN_CTRL.osc`` row and ``j`` the jerk of the q_a rule above:

* thermal ``Et = (180/pi) sqrt(BN/c (1 + 1/(2 Ti c)))``
* oscillator ``Eo = Kn sA fc / BN`` with
  ``sA = sqrt(h0 BN / 2 + 2 pi^2 h-2 / (3 BN))``, ``K2 = 144`` and
  ``K3 = 160``
* stress ``Es = 360 (j / lambda) / w0^3`` with ``w0 = BN / 0.53`` for two
  states and ``BN / 0.7845`` for three
* predicted ``Ep = sqrt(Et^2 + Eo^2) + Es / 3``

The set passes when ``Ep <= 15 - Mh`` and ``c Ti`` is at least the floor
``F2`` or ``F3`` of its order (``GAIN_HOLD``). The floor is there because
the formulas are optimistic near ``c Ti = 1``. A one-state PLL is tested as
a two-state one (``K2``, ``BN / 0.53`` and ``F2``).

The adaptive set is tested at the ``BN`` of its row clamped as in its PIF
gains (``x / Ti``), or for a Kalman set at the bandwidth of its gains,
``0.7845 (K3 / Ti)^(1/3)`` for three states, ``0.53 sqrt(K2 / Ti)`` for
two and ``K1 / (4 Ti)`` for one. An adaptive ``T`` whose ``c Ti`` is below
the floor fails at every bandwidth, so such a solve goes to the entry search
without forming its loop, and its Kalman recursion does not run.

The FLL's predicted 1-sigma error in Hz on halves ``Th`` at bandwidth
``BW`` with ``s`` states is
``Ef = sqrt(8 BW/c (1 + 1/(Th c))) / (2 pi Th) + Esf / 3`` with
``Esf = (j / lambda) / w0^2``, ``w0 = BW / 0.53`` for two states and
``Esf = 0`` for one. ``Th`` is the set's FLL half spacing.

Entry search. The entry set of PllStart and Reentry, and the adaptive
set's stand-in, takes ``T`` and ``BN`` together. The candidates are the
``T`` that the fit of the adaptive rule leaves unchanged (so one epoch
before sync) with ``T E`` at most 20 ms, longest first. At each the unit
tries ``BN`` from ``min(GAIN_START_BN, 2^-2.5 / Ti)`` down in steps of a
factor 0.917 while ``BN >= max(1 Hz, 2^-10 / Ti)``, and the first that
passes is taken: a PIF PLL of ``GAIN_CTRL.start_pll`` states with the
assist below. When no candidate passes, the entry search fails. The
search of a pull-in, fallback or adaptive solve also uses
``GAIN_CTRL.start_pll`` states.

The Kalman entry set is not built. The rule for it would try each ``T``
once with the Kalman set's own ``BN`` when ``start_kalman`` is set. The
unit ignores ``start_kalman`` and always searches and sends PIF entry
sets.

Assist. The entry and adaptive sets take an FLL assist of their states
(``entry_fll``, ``adaptive_fll``) at ``BW = b3 c^e3`` of their row only
when ``Ef <= min(aa / (12 Th), sa)`` (``GAIN_ASSIST_TEST``), and run the
PLL alone otherwise. A set of one epoch has no adaptive assist, as before,
and an entry set with ``entry_fll`` at 0 follows the adaptive rule. ``Th``
is the FLL half spacing of the set's ``T``.

FLL test. Pull-in and fallback sets run the widest bandwidth
``BW 0.8^i`` (``i = 0, 1, ...``) with
``Ef <= min(af / (12 Th), sf)`` (``GAIN_FLL_TEST``) below the bandwidth
of their rule, and a bandwidth below ``Bmin`` is zero. The rule's bandwidth
is the pull-in table's for pull-in sets and ``BW`` or the Appendix A
bandwidth for fallback sets. A bandwidth at or below ``Bmin`` that passes is
kept. With a bandwidth of zero, or a C/N0 of 0, a set runs no loop: FLL
states 0, every gain zero, ``settle`` 0 and ``bn`` 0, so the NCO coasts.
``GAIN_PULLIN_BW`` therefore has no effect.

Fallback half. Once C/N0 is valid and ``Hmin`` is below
``GAIN_FALLBACK_HALF``, the fallback set takes the first half of ``Hmin``,
``2 Hmin``, ``4 Hmin`` and so on below ``GAIN_FALLBACK_HALF`` whose
bandwidth after the FLL test is above zero and at least the needed
bandwidth, and the set at ``GAIN_FALLBACK_HALF`` when none is. The search
judges that bandwidth before an absent signal takes the loop away. Each half
gives ``T`` as the fallback rule does. The needed bandwidth is the lower of
``Bneed`` and the rule's bandwidth, and the FLL test of these shorter halves
takes its limit ``min(af / (12 Th), sf)`` at the half spacing ``Th`` of the
``GAIN_FALLBACK_HALF`` set, while ``Ef`` is that of the half's own spacing.
A shorter half therefore runs only where its FLL is as quiet as the FLL on
the longest halves. A fallback set that stands in for a failed entry or
adaptive set takes its half the same way. The pull-in set takes its half
by the same search with ``Bneed`` as the needed bandwidth and the limit of
each half's own spacing.

A PLL that fails under dynamics falls back tens of Hz off the carrier (30
to 58 Hz at 40 dB-Hz after a 515 Hz/s ramp starts), which is beyond the
50 Hz range of 10 ms halves. The q_a floor row gives such a fallback 2.4 Hz
at 40 dB-Hz, below ``Bneed``, so the needed bandwidth follows the rule, and
at that C/N0 the set takes 5 ms halves, whose range of 100 Hz pulls the
error in.

False lock and presence. The lock unit ends a false lock with a frequency
step of its own (see :doc:`/interface/lock`), so ``fl_assist`` resets to 0
and the sets do not change with the false-lock flags. An assist that runs
beside a false-locked PLL pulls the PLL's phase toward 90 degrees, and in
the model's campaigns it lost the claim and left the channel in Fallback
before the strong flag came. Set, ``fl_assist`` restores the forced assist:
while the status word has ``false_lock`` or ``fl_strong`` set, a set with a
PLL carries the states of ``GAIN_ASSIST_TEST`` at the pull-in table's
bandwidth for the C/N0 bin (``k = floor((cn0 - 22) / 2)`` clamped to 1 to
7, with ``cn0`` in dB-Hz) after the FLL test with the cap ``sx`` in place
of ``sf``, on the half spacing ``Th`` of the set's ``T``. While
``fl_strong`` is set the test takes ``Th`` as the longer of that spacing
and ``GAIN_FALLBACK_HALF``, in its limit and in ``Ef``, and the assist
still runs on the set's own halves with gains designed for them. It
replaces the entry or adaptive assist, also at one epoch, and where the FLL
test leaves no bandwidth the set runs its PLL alone. While ``absent`` is
set every FLL-only set runs no loop as above, and a set with a PLL keeps its
``T`` and forms with every gain zero.

Hold results. A full solve in pull-in or fallback runs the entry search
besides its own set and sends ``hold_o.ok`` set when the search found a
set. A full solve in adaptive mode sends ``ok`` set when its adaptive set
or, failing that, the entry set passes; when neither passes it sends the
fallback set and ``ok`` clear. The hold result leaves with the same
generation and mode check as the set, in the cycle of that check, and is
not sent when the set is dropped. A level check that sends no set sends no
hold result. A change of ``absent``, ``false_lock`` or ``fl_strong`` in a
status word also triggers a solve. ``GAIN_CHAN_STATUS[21]`` holds ``ok`` of the channel's
last hold result sent, and a start or stop leaves it as it was.

Results, generations and restarts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A solve reads the channel's generation and mode when it starts and
carries them to its result. When it finishes, the result is sent only if the
channel's generation and mode are still the same and the channel is still
active. A command in the cycle of that check counts as later, and the
pending slot drops such a set by its generation. Otherwise it is dropped, the channel's dropped flag is set and
``GAIN_DROP_COUNT`` counts it. A
restart or a stop during a solve therefore never lands a set of the old
generation, and the trigger that came with the restart has already queued
the new solve. After a dropped solve the channel's ``T``, ``cn0_set`` and
level stay as they were before it.

Results leave in the order solves finish. A result waits at ``result_o``
until it is taken. The datapath goes on with the next solve meanwhile, and
it waits before sending a second result.

Numbers and budget
~~~~~~~~~~~~~~~~~~

The datapath works in floating point with a 24-bit mantissa. Gains of PIF
and FLL sets, ``bn`` and the Appendix A bandwidth are within 2^-10 of the
real values above, relative, and ``bn`` within one LSB more. Before the
clamp of ``B Ti``, the one-state ``alpha`` is within 2^-14 of the root of the
quartic, relative, for every ``b`` that the registers and the status word
reach (about 2^-88 to 2^165). ``settle`` is within 1 ms + 2^-10 of the
value above, relative. Kalman gains
are within 4 ``GAIN_KF_TOL`` + 2^-10, relative. ``T`` and the level are
exact, except where ``t`` is within 2^-12 relative of a whole number or
``y`` within 2^-10 of a boundary, where either neighbour may result.

The hold test and the FLL tests work on ``c = 2^l`` from the exp2 table
and on 24-bit floats. Their outcomes are those of the real values above,
except where ``Ep`` or ``Ef`` lies within 2^-10 of its limit, relative, or
``c Ti`` within 2^-10 of its floor, where either outcome may result. The
entry search then takes the candidate that one of the two outcomes gives.

An adaptive PIF solve with its hold and assist tests took 996 cycles, and
a one-state fallback solve 3,739, most of them in the entry search, on 1 ms
epochs without a period (``gain_checks_cycles``). A Kalman set takes about
400 cycles plus 340 per step, about 4,400 cycles at 40 dB-Hz. Requests from
all 64 channels at once, each a three-state Kalman solve that passes the
hold test, finish within one epoch (384,000 cycles): at 40 dB-Hz with 12
steps they took 303,553 cycles. At a
C/N0 of 0 the floor of ``c Ti`` ends an adaptive solve before its recursion,
and 64 such solves took 32,128 cycles (both ``gain_checks_budget``). Solves
of one or two states at the lowest C/N0 that pass the floor take up to 38
and 21 steps, and 64 of them at once can take more than one epoch.

The entry search runs in every full solve of pull-in, fallback, start-up and
re-entry, and in an adaptive solve whose set fails the hold test. It tries
two bandwidths per pass and leaves a ``T`` once the oscillator and stress
terms alone fail, so it is bounded by 20 intervals of at most 46
bandwidths. With the
registers at reset the longest solve of the ``gain_checks_hold`` sweep took
10,780 cycles (a start-up solve at 29 dB-Hz on 1 ms epochs without a
period, under 120 m/s^3, with the high-quality oscillator row), and 64 of
them at once 689,666 cycles, about 1.8 epochs. With the floors and the
oscillator words at zero and a C/N0 of 4 dB-Hz every candidate is tried,
which took 31,780 cycles for one solve and 2,033,857 cycles (5.3 epochs)
for 64 at once. The figures are from ``gain_checks_hold`` in
``make test-sim``. ``GAIN_BUSY_CYCLES`` holds the length of the last period
in which the unit was busy.

Registers, global block 0x05000
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Counters are 16 bits, saturate, and are cleared by writing any value.

.. list-table::
   :header-rows: 1
   :widths: 10 20 6 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``GAIN_CTRL``
     - RW
     - 0x8200_2000
     - [0] ``enable``, [1] ``osc`` (0 low, 1 high oscillator quality), [5:4]
       ``pll_states`` (0 is used as 3), [9:8] ``start_fll`` (no effect),
       [13:12] ``fallback_fll`` (1 or 2, 0 and 3 are used as 2), [17:16]
       ``adaptive_fll`` (1 or 2, 0 and 3 are used as 2), [21:20]
       ``pullin_fll`` (1 or 2, 0 and 3 are used as 2), [25:24]
       ``start_pll`` (0 is used as 3), [28] ``start_kalman``, [31:30]
       ``entry_fll`` (0 to 2, 3 is used as 2)
   * - 0x004
     - ``GAIN_CN0_STEP``
     - RW
     - 8
     - [9:0] C/N0 step, LSB 1/16 dB-Hz
   * - 0x008
     - ``GAIN_K``
     - RW
     - 1.0
     - real, ``k``
   * - 0x00C
     - ``GAIN_JERK``
     - RW
     - 0
     - [15:0] jerk, LSB 2^-8 m/s^3
   * - 0x010
     - ``GAIN_QA_FLOOR``
     - RW
     - 0.01
     - real, m^2/s^5. A value below 2^-24 is used as 2^-24.
   * - 0x014
     - ``GAIN_ROW_HYST``
     - RW
     - 0.5
     - log, ``h`` (0 to 127)
   * - 0x018
     - ``GAIN_KF_TOL``
     - RW
     - 2^-10
     - real
   * - 0x01C
     - ``GAIN_KF_LIMIT``
     - RW
     - 48
     - [9:0] step limit of the Kalman solve (values below 2 act as 2)
   * - 0x020
     - ``GAIN_PULLIN_BW``
     - RW
     - 10 Hz
     - Hz, no effect
   * - 0x024
     - ``GAIN_START_BN``
     - RW
     - 50 Hz
     - Hz, top ``BN`` of the entry search
   * - 0x028
     - ``GAIN_DLL_PROP``
     - RW
     - 0
     - gain, ``Dp`` of every set
   * - 0x02C
     - ``GAIN_DLL_INT``
     - RW
     - 0
     - gain, ``Di`` of every set
   * - 0x030
     - ``GAIN_HOLD``
     - RW
     - 0x0020_2028
     - [7:0] margin ``Mh`` on the 15-degree limit, LSB 1/16 degree (2.5),
       [15:8] floor ``F2`` of ``c T`` for two-state PLLs, LSB 1/16 (2.0),
       [23:16] floor ``F3`` for three-state PLLs, LSB 1/16 (2.0)
   * - 0x034
     - ``GAIN_FLL_TEST``
     - RW
     - 0x0008_F04D
     - [7:0] fraction ``af`` of ``1/(12 Th)``, LSB 1/256 (0.30), [15:8] cap
       ``sf``, LSB 1/16 Hz (15 Hz), [23:16] least bandwidth ``Bmin``, LSB
       1/16 Hz (0.5 Hz)
   * - 0x038
     - ``GAIN_ASSIST_TEST``
     - RW
     - 0x5010_2026
     - [7:0] fraction ``aa``, LSB 1/256 (0.15), [15:8] cap ``sa``, LSB
       1/16 Hz (2 Hz), [16] ``fl_assist`` (assist forced while false lock
       is flagged, 0), [21:20] states of the forced assist (1 or 2, 0 and 3
       are used as 2), [31:24] cap ``sx`` of the forced assist's FLL test, LSB
       1/16 Hz (5 Hz)
   * - 0x03C
     - ``GAIN_FALLBACK_MIN``
     - RW
     - 0x4002
     - [7:0] shortest FLL half ``Hmin`` of a pull-in or fallback set in
       ms, [15:8] bandwidth ``Bneed`` that such a half must keep, LSB
       1/16 Hz (4 Hz)
   * - 0x040 + 4 (i - 1)
     - ``GAIN_ROW_BOUND`` i = 1 to 5
     - RW
     - see text
     - log, ``Bi``
   * - 0x060
     - ``GAIN_BUSY_CYCLES``
     - RO
     - 0
     - [23:0] cycles of the last busy period, saturating
   * - 0x064
     - ``GAIN_SOLVE_COUNT``
     - RW
     - 0
     - solves finished
   * - 0x068
     - ``GAIN_DROP_COUNT``
     - RW
     - 0
     - results dropped
   * - 0x06C
     - ``GAIN_LIMIT_COUNT``
     - RW
     - 0
     - solves stopped at the limit
   * - 0x070 + 4 (k - 1)
     - ``GAIN_PULLIN_TABLE`` k = 1 to 7
     - RW
     - see text
     - Hz, pull-in bandwidth of C/N0 bin ``k``
   * - 0x08C
     - ``GAIN_START_CN0``
     - RW
     - 560
     - [9:0] no effect
   * - 0x090
     - ``GAIN_FALLBACK_HALF``
     - RW
     - 10
     - [7:0] largest FLL half of a fallback set in ms (0 gives ``T`` = 1),
       also the least half of the forced assist's FLL test under strong
       false lock
   * - 0x094
     - ``GAIN_ENTRY_QA``
     - RW
     - 0
     - real, least q_a of start-up and re-entry sets, m^2/s^5
   * - 0x098 + 8 o
     - ``GAIN_OSC_H0`` o = 0, 1
     - RW
     - see text
     - real, ``h0`` of oscillator quality ``o`` (s)
   * - 0x09C + 8 o
     - ``GAIN_OSC_HM2`` o = 0, 1
     - RW
     - see text
     - real, ``h-2`` of oscillator quality ``o`` (1/s)
   * - 0x100 + 0x20 r + 4 w
     - ``GAIN_COEF`` r = 0 to 11, w = 0 to 7
     - RW
     - see text
     - Coefficient row ``r``: w = 0 ``b1`` PIF (real), 1 ``mu1`` PIF
       (slope), 2 ``b1`` Kalman (real), 3 ``mu1`` Kalman (slope), 4 ``b2``
       (real), 5 ``e2`` (slope), 6 ``b3`` (real), 7 ``e3`` (slope)

The boundaries reset to the base-2 logarithms of 0.0316, 0.316, 3.16, 31.6
and 316 (-1276, -425, 425, 1276 and 2126 in LSBs), halfway between the
q_a values 0, 0.1, 1, 10, 100 and 1000 of the tables on a log scale. The
coefficient rows reset to Tables III and V at those levels, for the low
(even rows) and high (odd rows) oscillator quality. Table V has no row for
q_a = 0 or 100 and none for 1000 at high quality, and those rows repeat the
row of the next lower q_a that it has (0.1 for 0). The oscillator rows
reset to the h-parameters that the adaptive paper prints: ``h0`` = 1e-21
(0x00AB_971E) and ``h-2`` = 2e-20 (0x00AF_BCE5) for the low quality, and
6.4e-20 (0x00B1_971E) and 4.3e-23 (0x00A6_CFEF) for the high quality. The
offsets 0x030 to 0x03C and 0x098 to 0x0A4 are read by the hold test only.
The offsets 0x0A8 to 0x0BC are reserved and answer with an error.

The reset values let adaptive operation run with one register write,
the one that sets ``enable``. ``enable`` resets to 0 because the unit
serves every active channel whose ``GAIN_CHAN_CFG.host`` bit is clear,
also one that tracking runs on host gains, and tracking drops such a set
and records the drop in ``GAIN_EVENTS[4]``. A block in host operation
therefore sees no gain-unit traffic until software enables the unit. The
unit is busy while a request flag is set, a solve runs or a result waits.
A busy period counts from the cycle the unit leaves idle to the cycle it
returns to idle. A real of zero has a logarithm of -2^9, so a zero
coefficient gives one epoch and the smallest bandwidth.

Registers, channel block 0x50000 + 0x100 c
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 6 8 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``GAIN_CHAN_CFG``
     - RW
     - 0
     - [0] ``host`` (the host programs this channel's sets), [1] ``kalman``
       (Kalman gains in adaptive mode), [11:8] epoch length in ms (0 is
       used as 1)
   * - 0x04
     - ``GAIN_CHAN_STATUS``
     - RO
     - 0
     - [7:0] ``T`` of the last set, [10:8] mode of the last set, [14:12]
       level, [16] request flag, [17] solve in flight, [19] aided jerk
       held, [20] active, [21] hold flag of the last hold result, [27:24]
       generation
   * - 0x08
     - ``GAIN_CHAN_BN``
     - RO
     - 0
     - Hz, ``bn`` of the last set
   * - 0x0C
     - ``GAIN_CHAN_FLAGS``
     - W1C
     - 0
     - Sticky: [0] iteration limit, [1] result dropped
   * - 0x10
     - ``GAIN_CHAN_ITER``
     - RO
     - 0
     - [9:0] steps of the last Kalman set sent
   * - 0x14
     - ``GAIN_CHAN_QA``
     - RO
     - 0
     - real, q_a of the last adaptive or fallback set sent (mantissa
       truncated to 16 bits)
   * - 0x18
     - ``GAIN_CHAN_SYNC``
     - RO
     - 0
     - [10:0] ``period`` and [16] ``synced`` of the channel's last status
       word, both cleared by a start or a stop

A write to a RO register and any access to an unassigned offset, or to a
channel at or above ``NumChannels``, answer with an error.

Requests that meet
~~~~~~~~~~~~~~~~~~

* A status word, a jerk and a command in the same cycle for one channel:
  the command is applied last, so a start clears what the others set and
  queues its own request.
* A register write to ``GAIN_CTRL`` or a coefficient during a solve: the
  solve reads each register when its step uses it, so it may mix old and
  new values. Software changes them while the unit is disabled or accepts
  one mixed set, which the next trigger replaces.
* Clearing ``enable``, or setting a channel's ``host`` bit, clears the
  request flags of the channels concerned and stops new solves for them. A
  solve in flight finishes and its result is sent, so software waits until ``GAIN_CHAN_STATUS`` shows no solve in flight
  before it loads a host set.
