Lock and quality unit
=====================

The lock unit (``lgn_lock``) watches the loop engine's two observation
streams and keeps a row of state per channel. It has two pipelines of the
same shape. The epoch pipeline (``lgn_lock_epoch``) takes one item per dump
and handles C/N0, bit sync and the secondary-code search. The interval
pipeline (``lgn_mode``) takes one item per closed interval and handles the
phase-lock, false-lock and cycle-slip detectors and the mode machine. Two
smaller blocks hang off them: the presence test (``lgn_lock_presence``)
after the epoch pipeline's result, and the claim margin
(``lgn_lock_margin``) beside the interval pipeline's front stages. The
wrapper holds everything that must be seen for all channels at once (flags,
mode, C/N0, generation, hold and presence state, sticky events), the sync
event queue and the registers (``lgn_lock_regs``). What is seen at the ports is specified in
:doc:`/interface`, section "Lock and quality".

Service grid
------------

Both streams arrive at most once every four cycles and without
backpressure. A free-running two-bit counter gives a four-cycle grid, and
each pipeline holds an arriving item in one register (``lgn_lock_hold``)
until its grid cycle,
which is cycle 0 for epochs and cycle 2 for intervals. An item therefore
waits at most three cycles, and the next item of the same stream never
arrives before the held one has left, so one register is enough. An
assertion checks this.

Every stage of a pipeline is then on a fixed grid cycle, which settles all
port sharing by construction:

.. list-table::
   :header-rows: 1

   * - Grid cycle
     - Epoch pipeline
     - Interval pipeline
   * - 0
     - prompt RAM read, row RAM read
     - ``LOCK_TIME`` register read
   * - 1
     - prompt RAM write, results to the wrapper
     - row RAM write, results to the wrapper
   * - 2
     - bit sync event, gain status out
     - row RAM read, mode event out
   * - 3
     - row RAM write, secondary event
     - transition gain status out

Read-modify-write and same-channel hazards
------------------------------------------

Each RAM is read in one grid cycle and written three cycles later, in the
same grid period. The next item of the stream, of any channel, is read four
cycles after the previous read, so it always sees the row that its
predecessor wrote, and no forwarding or stall is needed, even for two items
of one channel on successive grid periods. The cost is that each update has
two cycles between the RAM output and the write data. The first registers
the row with the shifts of the leaky sums, the timer sums and the
continuity checks, and the second does the one add per field and the
decisions. All arithmetic that depends only on the observation (products,
squares, the epoch count modulo ``Pb``, normalization and the threshold
products) is done before the read.

Flags that decide the next item, such as ``bit sync`` or ``phase lock``,
are written into the wrapper's flops one cycle after the row write and are
read by the next item of the channel three cycles later. Secondary sync is
also kept in the epoch row, because the next epoch needs it in the update
cycle itself.

A start or stop marks the channel's rows fresh in both pipelines, in the
cycle of the command. A read of a fresh row gives an all-zero row, and the
first write clears the mark. Every write, flag update and event is gated
on the channel's generation and running bit at that moment, so work of an
older generation is dropped wherever it is in flight, and no RAM content
is used after reset.

Epoch pipeline
--------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - issue on grid 0, previous prompt read, second halves ``p - h`` and
       ``2h - p`` of both components, epoch count bits 15 to 12
   * - 1
     - prompt write, two partial products of each of the eleven products
       (consecutive, in-phase, and the half and noise products of both
       components), count bits 11 to 8
   * - 2
     - the eleven products, count bits 7 to 4
   * - 3
     - sums of products with their rounding to 1/1,024, count bits 3 to 0
   * - 4
     - row read, saturation of the terms, prompt power ``|P|^2`` for the
       presence test
   * - 5
     - row, block end, continuity checks, the epoch count modulo ``Pb``
       with its wrap, the chip change that each offset of the secondary
       code expects, means of the two components' terms and the soft
       product of the search
   * - 6
     - window sums and blocks, noise snapshot, histogram count, secondary
       scores, slips, declarations and clears
   * - 7
     - row write, secondary and clear events, C/N0 logarithm starts
   * - 8, 9
     - largest and second-largest bin or score over 25 entries
       (``lgn_lock_peak``), noise power to floating point
   * - 10
     - bit-sync decision, bit-sync watch and their events, secondary
       decisions into the channel's request flops
   * - 13
     - C/N0, noise power, prompt power and flags to the wrapper

The prompt power is the half sum plus the noise sum of stage 3, with the
two roundings taken back out in stage 4. It rides with the item from stage
6 to the result, where the noise estimate of the same epoch is known.

The pipeline is split into modules along its functions, and
``lgn_lock_epoch`` keeps the items, the row RAM, the epoch count, the peak
finder, the sync events and the result:

.. list-table::
   :header-rows: 1

   * - Module
     - Stages
     - Work
   * - ``lgn_lock_terms``
     - 0 to 5
     - previous prompt RAM, products and the terms of the C/N0 sums, the
       means of the two components and the soft product
   * - ``lgn_lock_window``
     - 5, 6 and 7 to 13
     - window sums, blocks and noise snapshot, and the noise power of one
       prompt
   * - ``lgn_lock_hist``
     - 6 and 10
     - bit-sync histogram, its decision and watch
   * - ``lgn_lock_sec``
     - 5, 6, 7 and 10
     - secondary scores, slips, declarations and clears, the watch, and the
       channel's request flops (found offset, host correction, reset served)
   * - ``lgn_lock_cn0``
     - 7 to 13
     - C/N0 logarithm

The row is one packed ``lock_row_t`` of ``lgn_lock_pkg``, and each module
works on its part of it (``cn0_sums_t``, the overlay, ``sec_row_t``). The
histogram writes the overlay first and the secondary search second, which
is harmless because a component uses one or the other. The search reads its
scores from the row as registered, not from the histogram's output, so the
epoch count does not reach the score adds.

The epoch count modulo ``Pb`` is a restoring remainder of the 16-bit epoch
field, four bits per stage. Each channel keeps ``(wraps x 65536) mod Pb``
in its row and adds ``65536 mod Pb`` (a constant table) whenever the epoch
field is lower than the previous one. A loss of dumps therefore leaves the
count right, and only the pairs that straddle the gap are left out. The
wrap and the count are added and registered in stage 5, from the row as it
is read, so that stage 6 starts the histogram, the bit edge test and the
follow phase from a register.

The C/N0 logarithm (``lgn_lock_cn0``) takes six cycles: signs, leading
ones, a 64-entry mantissa table for both sums, their difference, the
scale by ``160 log10(2) / 256`` as a 15-bit constant multiply, and the
offsets with rounding and clamping. The mantissa table and the tables of
``65536 mod Pb`` and of the bit-edge bias are computed at elaboration by
constant functions with integer arithmetic only (repeated squaring for the
logarithm), so the RTL carries no generated file.

The histogram (20 bins of 8 bits) and the 25 secondary scores of 12 bits
share 300 bits of the row, because a component uses one or the other. With
the block sums of the C/N0 window the row is 977 bits wide, so the row RAM
is four ``fakeram7_64x256`` columns. Both RAMs have ``2^AddrW`` rows, so
that the compact build's five-bit channel numbers never read past them. The previous prompt (48 bits) is in a
separate 64-entry flop RAM, read and written in the first two stages, so the
consecutive product is ready before the row is read.

Sync events go into an eight-entry queue. A decision that produces an event
is taken only when at least four entries are free. At most two decisions
fall into one grid period (the secondary decision of one item in stage 6
and the bit decision of the item ahead in stage 10), and together they push
at most three events in the next four cycles, so the queue cannot overflow.
A decision that finds the queue too full is not taken and is tried again at
the channel's next epoch.

Interval pipeline
-----------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - issue on grid 2, magnitudes, ``T m`` of the noise
   * - 1
     - larger magnitude and its leading one, against twice the noise
       amplitude
   * - 2
     - normalization of ``I`` and ``Q`` to 16 bits, noise exponent
   * - 3
     - squares, noise shifted and saturated
   * - 4
     - ``x = I^2 - Q^2`` and ``y = I^2 + Q^2 - Nn``
   * - 5, 6
     - ``t_on y`` and ``t_off y``, split at bit 16 of ``y``
   * - 7
     - detector inputs ``x - t y / 65536``
   * - 8
     - row read, the settle-scaled waits
   * - 9
     - row, leak shifts, timer sums and FLL time, phase jump, the claim
       margin and the false-lock bounds taken off the new inputs
   * - 10
     - leaky sums, false lock and the false-lock step, lock decision, slip,
       mode machine
   * - 11
     - row write, results to the wrapper

We filter ``x - t y`` rather than ``x`` and ``y`` separately, so that the
comparison with the threshold needs no multiply of the filter state and
each detector is one leaky sum whose sign is the decision. The prompt is
normalized per interval, so the sums stay bounded whatever ``T`` and the
signal level are, and a change of ``T`` does not upset them.

The noise term makes the ratio read ``cos(2 phi)`` rather than ``cos(2 phi)``
times the share of signal in the prompt power. Because each interval is
scaled by its own power, the noise enters each term as ``N / |P|^2``, which
has no bound where noise cancels the prompt. We therefore never scale an
interval by more than twice the noise amplitude would allow. A model of the
quantized detector (Gaussian noise, 400,000 intervals per point) gave these
ratios with the prompt in lock:

.. list-table::
   :header-rows: 1

   * - ``|A|^2 / E|n|^2``
     - without the noise term
     - noise term, scaled by the prompt alone
     - noise term, floor at twice the noise amplitude
   * - 0.5
     - 0.19
     - -0.25
     - 0.99
   * - 1
     - 0.32
     - -1.02
     - 1.00
   * - 2
     - 0.51
     - 2.62
     - 1.00
   * - 10
     - 0.89
     - 1.00
     - 1.00

With the floor, a steady 30-degree error read 0.49 to 0.50 (``cos 60`` is
0.5) at 0.5 to 4, and an unlocked prompt read 0.00. The price of the noise
term is spread. At a ratio of 1, a threshold of 0.3 sits 5.5 standard
deviations of the filtered detector (shift 6) below a locked channel and
1.8 above an unlocked one, so an unlocked channel can claim lock for a few
intervals there. The hold of PllStart and Reentry covers that. With no
signal at all the ratio is zero over zero and the filtered detector claims
lock about half the time, which ``tracking_weak_start`` showed (0.47 of the
epochs of a channel whose loop had lost the signal). A claim therefore also
needs the meter's C/N0, once valid, at ``LOST_CN0`` or above. The
``lock_pld_noise`` test runs the detector at a ratio of 2, with the noise
input forced to zero, then with the meter's own estimate (within 4% of the
model's noise in three seeds), and then forced to the model's value.

Stage 10 sits in the row's loop and had the least slack of the unit, so
the new decisions there are each one sign of a three-input add, like the
leaky sums beside them. False lock compares the new frequency sum ``F``
with ``(thr + 1) 2^Cf`` and ``-thr 2^Cf``, which is ``|F >>> Cf| > thr``
without the shift and the magnitude, and stage 9 has already taken both
bounds off the interval's ``nu``. In the same way the claim compares the
new ``D_on`` with the margin plus one, and stage 9 has taken those off the
detector input. A margin of zero then reads ``D_on > 0``, so the old zero
test is gone. False lock is computed after every PLL interval, and a claim
needs it clear, so the claim now waits for the false-lock sign. The
frequency sum restarts with ``D_on``. The strong false-lock flag uses two
more pairs of bounds in the same way, twice the threshold to set it and
half of it to clear it, so its four adds sit beside the false-lock adds in
stage 10 and it keeps its state in the channel state next to false lock.
It blocks nothing and only goes to the gain unit in the status word, where
a change of it also sends an interval status.

The claim margin ``k sqrt(V)`` is formed beside stages 0 to 8
(``lgn_lock_margin``) as a base-2 logarithm with ten fractional bits, so
the square root is a halving:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0 to 2
     - ``log2(4 c 10^-3)`` from the channel's C/N0 (a constant multiply),
       its power of two from a 128-entry table, times ``T``
   * - 3
     - ``1 + 4 Sn / Nn`` with twelve fractional bits, by the exponent and
       ``E``
   * - 4, 5
     - leading ones and 128-entry logarithms of that factor, of
       ``1 + t_on^2`` and of ``k Nn``
   * - 6, 7
     - their sum with half the factor's, and half ``log2 n`` of the channel
   * - 8
     - the margin from the table of powers, saturated, and the next ``n``

The effective count ``n`` and half its logarithm sit in flops per channel,
written with the mode row and reset to one by a start and by a restart of
the detector. The next interval of a channel reads them in stage 7, which
is the cycle in which an interval four cycles ahead writes them, so that
write is forwarded. The tables hold the midpoints of their intervals, and
by our count of the table errors the margin's logarithm is off by 0.02
at most, which puts ``V`` within 3% (2^-4 is allowed). ``lock_claim_margin`` checks the claim after
every interval against the detector and ``V`` computed in the testbench,
in five cases with claims from the 16th to the 124th interval, and with
intervals of one channel every four or five cycles in two of them.

The mode machine reads the channel's mode, phase lock, C/N0, noise, hold
state and presence from the wrapper and keeps its time in state, FLL time,
low time, lock time, a "locked since entry" bit and the count of failed
re-entries in the row.
Its decisions follow the table of the interface section, one transition at
most per interval. Only channels started with ``adaptive_i`` set run it.
Lost is final until the next start or stop. The hold state is kept in the
wrapper's flops: a hold result of the current generation sets it, and a
transition written in the same cycle wins and clears it, because that
result was solved for the state being left. The PullIn and Fallback
checks read the hold state and ``absent`` in stage 10 as they read C/N0,
and the FLL time is compared with ``W_pull`` from registers.

Presence
--------

``lgn_lock_presence`` takes each epoch result that the wrapper accepts,
with the prompt power and the noise estimate of that epoch, and keeps the
window sums ``Sp`` and ``Sn`` (64 bits each) and the epoch count of each
channel in a row RAM of its own (144 bits, one ``fakeram7_64x256``). The
row is read in the result's cycle, updated in the next and written in the
one after, which the four-cycle spacing of the results allows. A full
window restarts the row, and its sums are shifted right together until
the leading one of ``Sp`` is at bit 45 or below. ``Sp - Sn`` and ``Sn`` then go
through a second copy of the meter's logarithm (``lgn_lock_cn0``, no bias),
whose epoch offset is exactly the ``- 10 log10(2^E 10^-3)`` of the level.
Six cycles later the level meets the present or absent level, chosen by
the channel's state, and the wrapper writes ``absent`` and marks the
state known. Sharing the logarithm costs accuracy: the level can be two
steps of 1/16 dB-Hz off, as the C/N0 can. The ``lock_presence`` test puts
noise-free prompts with a known noise estimate (the halves differ by
exactly 4,096) at levels at least 0.15 dB from the thresholds.

The waits of PullIn, Fallback, PllStart and Reentry are formed for every
interval from the settling time that the interval's gain set carries, so
the mode machine needs no copy of the gain unit's state. The first
intervals after a transition still run the previous state's set, whose
settling time can be shorter. This only matters for the time-outs, which
are far longer than the few intervals a new set takes to arrive.

Start-up and re-entry loops
---------------------------

We modelled the loop engine's update equations (see the estimator section
of the loop design) in floating point, with 20 sub-samples per 1 ms epoch,
complex Gaussian noise, the two-quadrant phase discriminator and the
``atan2`` FLL on the epoch halves, four noise seeds per case. These are
model runs, not runs of the RTL.

**The hang near 90 degrees.** In ``tracking_gain_bandwidth`` the first two
control words select a start-up FLL assist (``start_fll`` of 2 and 1) at
the pull-in bandwidth of 10 Hz. At one epoch the FLL halves are 0.5 ms
long. At 39 dB-Hz each half has a phase noise of about 0.36 rad, so one FLL
output carries about 0.08 cycle per half, which is 160 Hz of frequency
noise per update. The assist feeds that noise into the frequency and rate
states that the 50 Hz PLL shares, as about 20 Hz rms of frequency error.
The PLL answers it with phase errors that often reach 90 degrees, where the
two-quadrant output flips between about +70 and -70 degrees with the noise
and the proportional term flips by 50 to 75 Hz with it. A probe of channel 2
in the RTL showed exactly that, with 20 to 60 Hz of true frequency error
while the loop sat near 90 degrees and slipped a few cycles in PllStart.
The model gave:

.. list-table::
   :header-rows: 1

   * - Start-up loop at 39 dB-Hz, ``T`` = 1 ms
     - rms phase error
     - time beyond 60 degrees
     - cycles slipped in 3 s
   * - 3-state PIF PLL, 50 Hz, 2-state assist on halves, 10 Hz
     - 36 to 37 degrees
     - 10 to 11%
     - 1.5 to 4.5
   * - the same with a 1-state assist
     - 41 to 44 degrees
     - 16 to 20%
     - 1.5 to 15
   * - the same with a 2-state assist at 2 Hz
     - 12 degrees
     - 0
     - 0 to 0.1
   * - 3-state PIF PLL, 50 Hz, no assist
     - 5 degrees
     - 0
     - 0
   * - the 10 Hz 2-state assist on consecutive full epochs
     - 5 to 7 degrees
     - 0
     - 0

The fix is therefore in the set, not in the detector. A one-epoch start-up
or re-entry set must not carry an assist on the 0.5 ms halves at the
pull-in bandwidth. In the RTL without the re-entry state, the same test
with ``start_fll`` of 0 in its first two control words (0x2031 and 0x1021)
passed: 25 loops within 3% of their ``BN`` and a largest step of 69.5 Hz
between updates, where it had failed on a step of 100.9 Hz. The adaptive row already runs the PLL alone at one
epoch for the same reason. The start-up PLL of three states learns the rate
itself and pulled in a 30 Hz, 500 Hz/s hand-over at 40 dB-Hz within
100 to 180 ms in the model. An assist on consecutive full epochs would keep
the assist at one epoch, but it changes the FLL's spacing, its data
sensitivity and the meaning of its gains, so we did not build it.

**Loop kind.** The re-entry loop takes over what the Fallback FLL leaves,
about 10 Hz of frequency error and a rate error, and it must hand over a
settled loop within its hold. The model compared the loops for a hand-over
of 10 Hz and 100 Hz/s at ``T`` = 1 ms (settling is the last time the phase
error exceeded 20 degrees, out of 500 ms):

.. list-table::
   :header-rows: 1

   * - Loop
     - 35 dB-Hz rms, slips, settling
     - 40 dB-Hz rms, slips, settling
   * - 3-state PIF PLL at 50 Hz
     - 8.5 to 9.7 degrees, 0, 93 to 500 ms
     - 4.5 to 5.4 degrees, 0, 0 to 87 ms
   * - 3-state PIF PLL at 18 Hz (the adaptive set at 40 dB-Hz)
     - 32 to 54 degrees, 1 to 13.5, no settling
     - 14 to 30 degrees, 0 to 1, 314 to 492 ms
   * - 2-state PLL at 18 Hz with a 2-state FLL at 2 Hz
     - 37 to 54 degrees, 1.5 to 9.5, no settling
     - 25 to 53 degrees, 0 to 2, no settling
   * - 3-state Kalman gains (jerk density 10^5 Hz^2/s^5)
     - 8.3 to 8.9 degrees, 0, 327 to 465 ms
     - 4.8 to 5.4 degrees, 0, 0 to 21 ms

The PIF loop at the narrow adaptive bandwidth is what re-entry used before,
and it rings on its poorly damped pole pair for longer than the old
``LOCK_TIMEOUT``, which is the cause of the repeated fall-backs at
40 dB-Hz. The two-state PLL with a rate-learning FLL did no better, because
its FLL on 0.5 ms halves is as noisy as above. The Kalman loop has about
the noise of the 50 Hz PIF loop (proportional gains of 100 and 122 Hz per
cycle at 35 and 40 dB-Hz against 153, and the same rms error), but it is
better damped and settled sooner. On this model alone Kalman gains look
like the better start-up and re-entry loop. The RTL runs of the tracking
tests below did not bear that out: under Kalman entry sets three of four
probes failed, and the two-state PIF loop with a two-state assist passed
three of four. The reset values therefore select the two-state PIF loop,
and Kalman gains stay an option (``GAIN_CTRL.start_kalman``). The model
leaves out the gain unit's fitted ``T``, the pull-in hand-over and the
meter's noise, which may explain the difference, and the choice rests on
single runs of one noise seed each. The gain unit carries the settling time of
the set it sends, and the mode machine scales its hold and time-outs from
it.

Outputs
-------

The wrapper sends a gain status for every epoch result of an adaptive
channel (grid 2) and one for every transition (grid 3). The interval
status also goes out when false lock differs from the previous interval's,
or when ``absent`` changed since the channel's previous interval, which
one flop per channel remembers. It sends mode events
in the cycle after the transition is written, and false-lock steps in the
cycle after their interval's result, with no handshake because tracking
takes one in every cycle. The step is decided in stage 10 beside the strong
flag. Its claim hold is a 9-bit count in the channel's row, and stage 9
forms the count after this interval and whether it is done, so the claim in
stage 10 only adds one gate for it. The lock flags go to the lock
status word as flops, with C/N0 forced to 0 while it is not valid.
``lock_event_o`` and ``mode_change_o`` are registered pulses, high in each
cycle in which an enabled event was recorded (two events of one cycle give
one pulse, and the sticky bits keep both).

The meter
---------

We chose the meter by measurement. ``dv/lock/meter_study.py`` draws the
candidates on the testbench's correlation-domain model at 25 dB-Hz and
gives the share of 1-second estimates within 1 dB of truth, from 4,000
draws each (E1 on 4 ms epochs, GPS C/A and L5 on 1 ms):

.. list-table::
   :header-rows: 1

   * - Candidate
     - GPS C/A
     - E1
     - L5
   * - Half product of the tracked component (the earlier meter)
     - 79.7%
     - 88.2%
     - 78.7%
   * - Consecutive products of the tracked component
     - 95.7%
     - \-
     - \-
   * - Half products of both components
     - \-
     - 97.3%
     - 92.0%
   * - Both, with 8 more noise-only taps
     - \-
     - 99.4%
     - 95.1%
   * - Both, in-phase term while phase lock holds
     - \-
     - 98.2%
     - 95.7%
   * - Both, consecutive products after sync
     - \-
     - 98.9%
     - 96.7%

Two things decide the spread at 25 dB-Hz. The first is the noise term. The
half product is ``|p|^2 - |h - g|^2``, so the noise sum enters the ratio
twice and carries half of its variance when it rests on one noise sample
per epoch. Taking the noise of both components halves that part, and more
noise samples would shrink it further. The second is the sign change from
epoch to epoch, which forces the half product while a data symbol or an
unknown secondary chip can flip the prompt, and whose variance ``2R + 1``
(``R`` the epoch's signal-to-noise ratio) is twice that of the consecutive
product's noise-times-noise part. Hence the order of preference of the
signal term: consecutive products once the signs are known (bit sync,
secondary sync, or a pilot without a secondary code), the in-phase prompt
while phase lock holds, and the half product otherwise. Every channel with
two components averages its terms with the other component's half product.

Whether a channel has two components comes with its start. Channel control
fills ``data_on`` and ``pilot_on`` of the start's tracking fields from each
component's ``COMP_CFG`` source, and the wrapper keeps their AND in a flop
per channel. The meter takes the other component's taps while that flop is
set and ``LOCK_CFG.ONE`` is clear, so two-component channels use both from
the reset value, and a channel with one component never reads its other
taps, whatever they hold. ``lock_cn0_components`` checks both cases with an
other component that carries no signal, where a meter that takes it reads
3 dB low.

We took the noise from the halves of the prompts, which the dump already
carries, and not from other taps or the input. The very-early and
very-late taps hold signal at the spacings that E1 uses (the side peaks of
BOC(1,1) lie at half a chip), and their noise is correlated with the
prompt's through the code's autocorrelation after the front-end filter.
The conditioned input power needs the gain from the input to the dump,
which depends on the carrier table, the quantization and the band, and it
contains interference that the correlator rejects. The prompt halves see
exactly the blanking, the notch filters and the quantization that the
signal sees: blanking removes a share ``b`` of the samples from both, so
the estimate reads the C/N0 after blanking, ``10 log10(1 - b)`` below the
input's, which is the loss the loops see. A notch removes a narrow band of
noise together with the little signal in it, and leaves the estimate the
C/N0 after the filter. A tone that a notch does not remove raises the noise
of both halves alike, so it lowers the estimate as it lowers the loops'
margin. The cost is that the noise has as few samples per epoch as the
signal, which is why the meter falls short of the target at 25 dB-Hz in a
share of single-component GPS C/A and L5 channels before sync (see the
spread below).

The sums are windows of whole blocks rather than leaky sums. A leaky sum
with a time constant of one second follows a step of C/N0 with that time
constant, so a loss of signal at 40 dB-Hz took 4.7 s to read below
20 dB-Hz. A window of 768 to 1,024 ms forgets a step completely after
1,024 ms and has the spread of a 1-second estimate at every time. The row
keeps the four block sums of each of ``S`` and ``N`` beside the totals, and
the block that leaves is subtracted in the same add as the new term, so
each total is still one three-input add in stage 6. The block end is known
in stage 5 from the block count, and the row then reads the leaving block.

The noise power for the phase-lock detector is ``N`` scaled by its weight.
The weight is a power of two only at some counts in the first block and at
the block ends, where a whole block of ``B`` epochs is known, so the unit
keeps a snapshot of ``N`` at those epochs and gives the snapshot until the
next one.

Secondary search
----------------

The earlier search decided on the hard signs of one offset at a time and
ran only from 28 dB-Hz. The new one scores every offset at once from soft
products, so it declares at 25 dB-Hz between 0.4 and 0.8 s after the start
in ``lock_sec_sync_weak`` (``make test-sim``), from every offset of the
L5 pilot code and from five offsets each of the E1-C and L5 data codes.
The study gives the time the scores need once they count, which is after
the first 256 ms (below): at 25 dB-Hz a median of 244 ms on the L5 pilot,
356 ms on E1-C and 234 ms on L5 data, with no wrong declaration in 100
searches each. The unit does not know the codes, so it learns
them from the dumps' ``sec_chip`` by bank index during the first code
period, and the scores start once every index has been seen. Stage 5 turns
the learned chips into the chip change that each offset expects for the
current index (a rotation by the index modulo ``L``), and stage 6 adds or
subtracts the soft product into all 25 scores at once, which is 25 adds of
12 bits side by side. The soft product is scaled by the channel's noise
power, so one margin fits every signal level. The scores count only once
C/N0 is valid (256 ms by default), when that noise power has settled.
Counting from the first epochs also declared sync during pull-in, and the
L5 pilot of ``tracking_mode_sequence`` then cycled between Adaptive and
Fallback, which it does not with the later start. The same peak finder as the
histogram's compares the scores in stages 8 and 9.

A decision in stage 10 comes after the row write, so it is kept in a flop
of the channel (offset and kind) and taken by the channel's next epoch.
The slips go out one per epoch, so the queue rule above holds, and the
unit follows the bank's index jumps until they add up to the declared
offset before it trusts the sync. The sync watch uses the same scores, and
the bit-sync watch keeps the histogram running after the declaration.

The epoch pipeline does not look at the channel's operation. A pilot in
host operation searches, slips and declares as one in adaptive operation,
and only the wrapper's gain statuses and the mode machine are limited to
adaptive channels.

Timing
------

The new arithmetic keeps to one multiply or one wide add per stage. Each
product is split into two partial products in stage 1 and added in stage 2,
and the products of the other component sit beside the tracked
component's. The sums of stage 3 take their rounding as a constant of the
same add, stage 4 only saturates the terms and forms the prompt power, and
the means of the two components' terms (one add) and the soft product's
shift and clamp follow in stage 5. Stage 6 keeps
its one 48-bit add per sum, and the 25 score adds of 12 bits run beside
it. The leading-one search and shift of the noise power take stages 8 and
9, outside the row's loop.

``make synth TOP=lgn_lock`` (64 channels, slow corner) first reported
-37.9 ps on the row's stage 6, from the wrap step register through the two
modular adds of the epoch count, the histogram's update and the secondary
score adds. The split into modules had chained the histogram's output into
the scores. With the scores read from the row again and the epoch count
registered in stage 5, the second run met the clock with +46.5 ps. The row
stage then had +130.5 ps, and the worst paths were the squares and products
of stage 3 (``lgn_lock_terms``, +46.5 ps) and the interval pipeline
(``lgn_mode``, +57.0 ps). Both are within the 60 ps that the layout
should start with, and neither has been mended, because the products
cannot leave stage 3 without a stage in front of the row read.

The hold state, presence test, false-lock rules and claim margin were
synthesized the same way (``make synth TOP=lgn_lock``, slow corner). A
first run missed the clock by 2.1 ps on a square of stage 3, with the
presence test's own squares of the prompts beside it, and had +2.0 ps on
the margin's two-way shift of its C/N0 term. The prompt power now comes
from the half and noise products that stage 3 already forms, and the shift
goes one way from a biased exponent. The second run met the clock with
+136.6 ps, the worst path being that power's add in stage 4. The interval
pipeline had +166.6 ps, the margin +234.8 ps and the presence test
+267.1 ps. The unit grew from 95,006 cells (18,636 registers, area 21,511)
to 120,618 cells (23,724 registers, area 26,772), against the RTL before
these rules synthesized on the same day.

A later synthesis of the full build (``make synth``) missed the clock by
20.1 ps from the half products to their term, where the sum, the rounding
add and the saturation compare were in series, and the same path had
+16.8 ps in the build before. ``make synth TOP=lgn_lock`` on that RTL gave
this path +318.9 ps, and its worst paths were the margin's product of
``k`` and the noise (+107.2 ps) and the half products (+158.4 ps). We
moved the rounding into the add of stage 3 and the saturation into stage
4, and the means into stage 5 in place of a plain copy of the terms. A
first unit run of that change met the clock with +58.8 ps on the half
products, which had not changed, so the second halves then moved to stage 0
and each product now takes stages 1 and 2. No port or record sees another
cycle, and every test of ``dv/tests/lock.list`` writes the same log in
the four-state simulator as before. ``make synth TOP=lgn_lock`` then met the clock with +90.3 ps on a
partial product of stage 1, with +321.9 ps from the half products to
their sum. The unit grew from 119,626 cells (23,723 registers, area
26,738) to 125,434 cells (24,359 registers, area 27,469). In the full
build that followed, a stage-1 partial product from the prompt RAM's read
register missed by 13.2 ps, so the partial products now use the
written-out multiplier (``lgn_multiplier``), and the next full build met
the clock with +103.6 ps in the lock unit's epoch pipeline.

Verification
------------

The unit testbench (``dv/lock/tb_lock.sv``, list ``dv/tests/lock.list``)
drives ``lgn_lock`` alone from a correlation-domain signal model with
Gaussian noise. It stands in for the gain unit with a hold result (pass by
default) for every gain status of a channel in PullIn, Fallback or
Adaptive, and it gives each interval the loop mode FLL while the channel's
flags show PullIn or Fallback. Expected values come from the model's truth (C/N0 in dB-Hz,
bit edges, secondary code offsets) and from the rules of the interface
section, not from the RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``lock_regs``
     - Reset values, the fields of every global register, clamped fields,
       errors
   * - ``lock_reset``
     - Reset in mid-traffic, an access in the first cycle after it, commands
       in every cycle, observations of an older generation dropped
   * - ``lock_cn0``, ``lock_cn0_presync``
     - C/N0 after 1 s on GPS C/A, E1-B, E1-C, L5 pilot and L5 data at 25 to
       45 dB-Hz, with and without secondary sync, one channel per cell
   * - ``lock_cn0_stats``
     - The same cells with 20 channels each, without secondary sync
   * - ``lock_cn0_components``
     - Both components by default on an L5 pilot and E1-B, ``ONE`` on an L5
       pilot and E1-C, and an L5 pilot and GPS C/A started with one
       component whose other taps are fed, at 40 dB-Hz. With an other
       component that carries no signal the default reads 3.01 dB low, and
       the rest read the truth, within 1 dB after 1 s
   * - ``lock_bit_sync``
     - Bit sync at 25 dB-Hz at eight phases, with lost stretches of dumps
   * - ``lock_epoch_wrap``
     - Bit sync across the wrap of the 16-bit epoch field
   * - ``lock_bit_halving``
     - The halving of the bins at 255, seen through a margin lowered later
   * - ``lock_sec_sync``
     - The search at 35 and 40 dB-Hz from every offset of the L5 pilot code,
       from five offsets of the E1-C code, and on the L5 data code with the
       bit sync that follows
   * - ``lock_sec_sync_stall``
     - The same search with ``sync_ready_i`` high in one cycle of 600, so
       that the queue fills and decisions wait
   * - ``lock_sec_sync_weak``
     - The search at 25 dB-Hz from every offset of the L5 pilot code and
       five offsets each of the E1-C and L5 data codes, declared within
       0.8 s at the right offset
   * - ``lock_sec_wait``
     - A slip that never lands: the bank does not follow, the sync is
       cleared and declared again
   * - ``lock_sec_host``
     - A host correction ends the search without events
   * - ``lock_sec_host_declare``
     - An L5 pilot and an E1-C pilot at 38 dB-Hz in host and in adaptive
       operation find the same nonzero offset: as many slips as the offset,
       one declaration, ``sec sync`` and ``LOCK_EVENTS[5]`` in both
   * - ``lock_bit_watch``
     - A bit phase that moves after bit sync is cleared and declared again
   * - ``lock_cn0_follow``
     - Steps of 10 dB down and up, and a loss of signal from 40 dB-Hz, on
       GPS C/A and the L5 pilot, followed within 1.1 s
   * - ``lock_modes``
     - Start, pull-in, lock, loss, re-entry through Reentry and Lost of an
       adaptive channel, a host channel left alone, events, gain status and
       ``restart``
   * - ``lock_mode_timeout``
     - Time in state in ms on 4 ms epochs with a settling time of 1 ms
       (the floors rule): the start-up and re-entry time-outs, the wait in
       Fallback, and the sync clear after three failed re-entries
   * - ``lock_mode_settle``
     - The same waits scaled from a settling time of 600 ms
   * - ``lock_detectors``
     - Lock time, a cycle slip and the 180-degree false lock
   * - ``lock_hold_gate``
     - With the testbench's hold results off, PullIn waits for a pass, a
       fail or a result of another generation keeps it, every transition
       leaves the hold state unknown, a fail ends Adaptive while phase lock
       is claimed, Fallback waits for a pass, and only FLL intervals with a
       settling time count towards ``W_pull``
   * - ``lock_false_lock``
     - The false-lock filter run in the testbench after every interval: a
       false lock from the start blocks the claim, a later one keeps it, and
       FLL intervals clear it
   * - ``lock_presence``
     - Noise-free prompts at levels around both thresholds on GPS C/A and
       on E1-B with both components (the mean of their powers), the first
       level after a start, other levels and a 10 ms window, and the state
       26 cycles at most after an epoch that fills a one-epoch window
   * - ``lock_presence_modes``
     - An absent channel stays in PullIn with its hold state pass, the
       extra gain status of a change of presence, and a failed re-entry that
       asks for a sync clear only while the channel is present
   * - ``lock_claim_margin``
     - The claim after every interval against the detector and ``V`` in
       real arithmetic, at 24 and 30 dB-Hz, ``k`` of 0, 3 and 5, with
       intervals of one channel four or five cycles apart in two cases
   * - ``lock_pld_noise``
     - The detector's noise term at 33 dB-Hz and ``T`` = 1 ms: no claim at
       0.8 without it, a claim with the meter's estimate and with the
       model's noise, none 100 Hz off, and a steady 30 degrees against 0.8
       and 0.25
   * - ``lock_latency``
     - One gain status per epoch, at most 26 cycles after the observation
   * - ``lock_gen_flight``
     - A stop or a restart of an adaptive channel in every cycle from 4
       before to 28 after the arrival of an epoch and an interval of its
       old generation, at each of the four grid phases: the flags read the
       cleared state, no status or mode event of the old generation leaves
       after the next cycle, and a restarted channel counts its C/N0 settle
       time from its first new epoch

The generation checker ``dv/lock/lgn_lock_gen_props.sv`` is bound into
``lgn_lock`` in every test of the unit, in both simulators. It keeps the
generation and running bit of each channel from the commands and asserts
that the row writes of both pipelines (epoch row, previous prompt, interval
row) and the secondary requests are of the current generation, that a
start or stop marks both rows fresh in the next cycle (which discards a
write of the command's own cycle), that no result, event or hold result is taken into
the flags of a channel that a command of the same cycle ends, that sync
requests enter the queue with the current generation, and that gain
statuses and mode events carry the generation of the cycle before they
leave. Sync events that wait in the queue across a command keep their old
generation, and tracking drops them. The checker counts the commands that
meet an observation of their channel in flight, and ``lock_gen_flight``
requires at least 200 of each stream. A copy of the RTL with the
generation check of the epoch row write, of the interval row write or of
the same-cycle command on a taken result removed failed the test on the
checker in each case.


C/N0 spread
~~~~~~~~~~~

``lock_cn0_stats`` and ``lock_cn0_stats_seed2`` (``make test-sim``) start
64 independent channels of each kind and level in operation, with sync as
it happens, and compare each estimate after 1 s with the model's truth.
Each cell gives the share within 1 dB and the RMS error in dB, for the
first and the second seed set.

.. list-table::
   :header-rows: 1

   * - Kind
     - 25 dB-Hz
     - 30 dB-Hz
     - 35 dB-Hz
     - 40 dB-Hz
     - 45 dB-Hz
   * - GPS C/A
     - 93.8% 0.52, 93.8% 0.59
     - 100% 0.26, 100% 0.27
     - 100% 0.19, 100% 0.19
     - 100% 0.13, 100% 0.17
     - 100% 0.14, 100% 0.16
   * - E1-B
     - 98.4% 0.44, 100% 0.41
     - 100% 0.31, 100% 0.28
     - 100% 0.22, 100% 0.25
     - 100% 0.21, 100% 0.21
     - 100% 0.19, 100% 0.22
   * - E1-C
     - 100% 0.39, 98.4% 0.43
     - 100% 0.26, 100% 0.26
     - 100% 0.28, 100% 0.23
     - 100% 0.22, 100% 0.21
     - 100% 0.18, 100% 0.20
   * - L5 pilot
     - 93.8% 0.55, 96.9% 0.43
     - 100% 0.26, 100% 0.21
     - 100% 0.15, 100% 0.16
     - 100% 0.11, 100% 0.11
     - 100% 0.09, 100% 0.11
   * - L5 data
     - 100% 0.37, 92.2% 0.57
     - 100% 0.24, 100% 0.22
     - 100% 0.15, 100% 0.13
     - 100% 0.12, 100% 0.11
     - 100% 0.11, 100% 0.11

The mean error is within 0.2 dB in every cell. At 25 dB-Hz the study
above expects 92% of two-component L5 estimates and 96% of GPS C/A
estimates within 1 dB before sync, so a cell of 64 channels there lands on
either side of 95%. GPS C/A has no bit sync within the first second at
these levels, and at 25 dB-Hz the pilots reach secondary sync only 0.4 to
0.8 s into the second, because the scores start once C/N0 is valid.

Gain sets of start-up and re-entry
----------------------------------

The gain unit runs start-up below ``GAIN_START_CN0`` and re-entry at the
adaptive ``T`` and ``BN`` for the current C/N0, and ``GAIN_CTRL`` picks
the loop. We ran four adaptive tests of tracking on a merge of the re-entry
mode machine with the gain unit, each under a probe that wrote the control
word in place of the test's own, in the four-state simulator. The rows are
the loops of the start-up and re-entry sets (``start_pll``,
``start_kalman``, ``entry_fll``), all with the two-state pull-in FLL except
where noted:

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 16 18

   * - Start-up and re-entry loop (``GAIN_CTRL``)
     - ``weak_adaptive``
     - ``ramp_515``
     - ``cn0_dip``
     - ``lost_stop``
   * - Kalman, three states, no assist at one epoch (0x1000_2001)
     - fail
     - pass
     - fail
     - pass
   * - the same with a one-state pull-in FLL (0x1010_2001)
     - pass
     - fail
     - fail
     - pass
   * - Kalman, one-state assist at ``BW`` (0x5000_2001)
     - fail
     - pass
     - fail
     - pass
   * - Kalman, two-state assist at ``BW`` (0x9000_2001)
     - fail
     - pass
     - fail
     - pass
   * - Kalman, one-state assist, ``GAIN_ENTRY_QA`` of 3,621
     - fail
     - pass
     - fail
     - pass
   * - PIF, two states, two-state assist at ``BW`` (0x8200_2001)
     - pass
     - pass
     - fail
     - pass
   * - the same with ``GAIN_ENTRY_QA`` of 3,621
     - pass
     - fail
     - fail
     - pass

Under Kalman gains at the channel's own q_a the start-up set of
``tracking_weak_adaptive`` (30 dB-Hz) never claimed lock, and the channel
went from PllStart to Fallback and on to Lost. The two-state PLL with its
two-state assist at ``BW`` claimed lock there and re-entered Adaptive in
``tracking_ramp_515`` and, before the dip, in ``tracking_cn0_dip``. It is
the reset value. Its assist at ``BW`` (1 to 3 Hz) is far narrower than the
pull-in bandwidth, so the noise of the 0.5 ms halves that hangs the 50 Hz
start-up loop near 90 degrees stays small, and it learns the rate that the
PLL does not. Raising q_a for these sets widened the Kalman loop without a
pass, and cost the two-state loop a re-entry, so ``GAIN_ENTRY_QA`` resets
to 0. No row passed ``tracking_cn0_dip``, whose channel fails to re-enter
at 30 dB-Hz after the dip. These were single runs on one noise seed each,
so the table separates loops that fail outright and not loops that pass by
a margin.

Campaigns of the mode rules
---------------------------

The rules of the mode machine, their thresholds, the entry loop and the
reset values below were chosen on Monte Carlo campaigns of the reference
model, not on single runs of the RTL. The model of one adaptive channel
(``dv/tracking/trk_adaptive_pkg.sv``) runs in real arithmetic: the C/N0
meter with the terms and blocks of the specification, the signal-presence
test, the phase-lock detector with its noise term and claim margin, the
false-lock and cycle-slip detectors, bit sync by histogram, secondary sync
by soft products, the mode machine, the gain rules and the estimator of
the floating-point loop. It is closed around the correlation-domain plant,
which now adds the receiver oscillator's phase noise from the h-parameters
of the adaptive paper. ``make campaign`` builds a testbench of the model and
the plant alone with Verilator, outside CI, and runs every campaign
(``CAMPAIGNS=start hold`` picks some, ``SEEDS`` and ``JOBS`` set the seeds
and processes). A channel runs about 150 simulated seconds per second of one
core, so a campaign of 100 seeds takes minutes. The tables here are the
output of ``dv/campaign/summarize.py`` on those runs. The result files are
not kept, because the seeds fix every draw and the target regenerates
them. The tables were gathered over several runs of the campaign runner,
adding options on the same seeds (``campaign.py --only``), and the whole
target was not run in one piece. A fresh ``make campaign
CAMPAIGNS=weakhold`` reproduced its table exactly. The false-lock tables
come from a later scenario, described with them.

Before any campaign the model was checked against the floating-point loop.
On the fixed set of ``tracking_jitter_30dbhz`` (three-state PLL, ``T`` =
20 ms, ``BN`` = 10 Hz, 30 dB-Hz, the test's 16 plant seeds and start
commands) the channel model reads 6.1058 degrees of 1-sigma jitter where the
floating-point loop reads 6.1057 degrees on the same noise. The target
prints both and fails on a difference above 0.01 degree.

How the campaigns are run
~~~~~~~~~~~~~~~~~~~~~~~~~

Every option of a campaign runs on the same seeds. A seed fixes the
thermal noise, the oscillator's noise, the data bits, the bit phase, the
secondary-code offset and the Doppler, so two options see exactly the same
signal and differ only in what the channel does with it. Each rate is given
with its 95% Clopper-Pearson interval. The campaigns use 100 seeds per
C/N0 level, and 300 where a rate at or below 1% is claimed. A seed gives
GPS C/A a bit phase of ``seed mod 20`` and a pilot a secondary offset of
``seed mod L``, and every run has the low-quality oscillator (h0 = 1e-21,
h-2 = 2e-20) unless a table says otherwise.

The model follows the rules and reset values of the specification
(``GAIN_HOLD``, ``GAIN_FLL_TEST``, ``GAIN_ASSIST_TEST``,
``GAIN_FALLBACK_MIN``, ``PLD_SIGMA``, ``PRESENCE_CFG`` and the mode
machine of :doc:`/interface/lock`), with each fraction taken at its
register's LSB, and every threshold is a parameter (``ad_params_t``). The
rules as modelled:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rule
     - Model
   * - Hold test
     - A PLL set passes when the rule-of-thumb 1-sigma error of the
       FLL-assisted-PLL paper, ``sqrt(thermal^2 + oscillator^2) + dynamic /
       3``, is at most 15 degrees less the margin, and C/N0 T is at least
       the floor of the loop's order. The thermal term has the squaring
       loss ``1 + 1/(2 T C/N0)``, the oscillator term is 144 (two states)
       or 160 (three states) times the Allan deviation at ``1/BN`` times
       the carrier over ``BN``, and the dynamic term is the jerk stress of
       ``GAIN_JERK`` over ``w0^3``.
   * - Entry set
     - From the longest ``T`` that sync allows (at most 20 ms) down to one
       epoch, the first ``T`` with a passing ``BN``. ``BN`` steps down by a
       factor of 0.917 from the smaller of 50 Hz and ``2^-2.5 / T`` to the
       larger of 1 Hz and ``2^-10 / T``. The search is repeated when C/N0
       moves by 0.125 dB or sync changes.
   * - Adaptive set
     - ``T_opt`` and ``BN_opt`` of the Table III row, fitted to sync. When
       it fails the hold test the entry set runs instead, and when that
       fails too the hold state fails and the channel falls back.
   * - FLL test
     - The FLL's rule-of-thumb jitter on its halves ``Th`` (F = 2, plus a
       third of its jerk stress) must be at most the smaller of 77/256
       (0.30) times the threshold ``1/(12 Th)`` and 5 Hz. The pull-in and
       fallback FLLs take the widest bandwidth up to the table's (pull-in)
       or Table V's (fallback) that passes, in steps of 0.8 down to 0.5 Hz,
       and otherwise run at gain zero and coast. Before C/N0 is valid the
       pull-in set coasts. The pull-in set runs at one epoch
       (``pullin_half=1`` takes its ``T`` from the 10 ms half as the
       fallback rule does).
   * - Assist
     - Table V bandwidth, and only where the same jitter is at most the
       smaller of 38/256 (0.15) times the threshold and 2 Hz. At one epoch and weak
       signals the PLL runs alone.
   * - Fallback halves
     - Once C/N0 is valid, the shortest half from ``Hmin`` = 2 ms up,
       doubling, below 10 ms, whose FLL keeps 4 Hz of bandwidth under the
       FLL test, and otherwise 10 ms where sync allows (one epoch before
       sync).
   * - Presence
     - Prompt power ``Sp`` and noise ``Sn`` summed over 100 ms (both
       components on a pilot), the level ``(Sp - Sn) / Sn`` over the epoch
       length, present from 22 dB-Hz and absent below 19 dB-Hz. While absent every
       loop gain is zero and the channel coasts on its frequency and rate.
   * - Claim
     - ``D_on`` above ``k`` times its standard deviation, which the model
       takes as ``sqrt((Nn^2 + 4 Sn Nn) (1 + t_on^2) (1 - a^(2n)) / (1 -
       a^2))`` from the normalized noise ``Nn``, the meter's signal ``Sn``,
       the filter ``a = 1 - 2^-b`` and the ``n`` intervals since the
       restart, and no false lock. The prompt and noise are scaled by
       ``2^s`` as the lock unit scales them. A claim made under the FLL
       stands until the detector restarts.
   * - False lock
     - The filtered FLL output ``|F >>> Cf|`` (shift 5) above 0.0625 cycle
       after an interval that ran the PLL. It blocks a new claim and forces
       a one-state assist at the pull-in bandwidth that passes the FLL
       test, and it does not drop a claim already made. The filtered half
       products are an option (``fl_products=1``).
   * - Sync
     - Bit sync at ``NB`` = 48 and ``MB`` = 16, secondary sync with ``W``
       = 32 and ``M`` = 200, both as specified.
   * - Waits
     - As specified, from the settling time of the set that ran the
       interval, with the FLL time counted over intervals with a running
       FLL. PullIn and Fallback leave only with the hold state at pass,
       which the full solve of every interval sets, and Adaptive falls back
       on a failed hold. ``PLL_CN0`` and ``REENTRY_CN0`` are floors of
       20 dB-Hz.

In single screening runs of an L5 pilot at 27 dB-Hz and ``T`` = 5 ms, the
filtered angle of the specification's false-lock detector read false lock
in true lock and sent the channel to Fallback. There the angle of each half
product is noise alone and its filtered mean wanders past 0.0625 cycle,
while the products themselves average out. The model filtered the products
in the campaigns below. The specification keeps the filtered output, so
the model does too, and the screen at the end of this section runs it.

Weak starts
~~~~~~~~~~~

Each start is 12 s of GPS C/A at a bit phase and Doppler of its seed, or an
E1 or L5 pilot with an unknown secondary offset, the NCO started 1 Hz (or
10 or 25 Hz) off. The first table gives the model defaults and the proposed
margin in full, and the second every option. The options change the C/N0 T
floor of the hold test (``floor2`` and ``floor3``, removed or raised to 5,
with ``adaptive_floor=0`` applying it to entry sets only), put a margin of
2.5 or 5 degrees on the 15 degrees (``margin``), or loosen the FLL test to
the whole threshold and a cap of 50 Hz (``fll_fraction=1, fll_sigma=50``).
The tables above and below were taken on earlier model defaults: no hold
margin, fractions of 0.3 and 0.15,
fallback halves from 10 ms, presence on the mean of the noise-normalized
powers, false lock on the filtered products, and a claim cleared under
the FLL. Only the screen at the end of this section was rerun on the
specified values. A channel counts as in
Adaptive at 12 s when it is there at the end of the run, and the time to
Adaptive is that of its first entry.

.. list-table:: Weak starts, % of 100 channels [95% interval]
   :header-rows: 1

   * - Signal
     - C/N0
     - Start error (Hz)
     - Option
     - Claimed lock
     - Reached Adaptive
     - Adaptive at T above one epoch
     - Adaptive at 12 s
     - Lost
     - Time to Adaptive (s), median / 90%
   * - GPS C/A
     - 25
     - 1
     - model defaults
     - 92 [85, 96]
     - 86 [78, 92]
     - 86 [78, 92]
     - 81 [72, 88]
     - 0 [0, 4]
     - 7.24 / 10.21
   * - GPS C/A
     - 25
     - 1
     - margin=2.5
     - 92 [85, 96]
     - 85 [76, 91]
     - 85 [76, 91]
     - 79 [70, 87]
     - 0 [0, 4]
     - 7.30 / 10.21
   * - GPS C/A
     - 25
     - 10
     - model defaults
     - 91 [84, 96]
     - 85 [76, 91]
     - 85 [76, 91]
     - 81 [72, 88]
     - 0 [0, 4]
     - 7.73 / 10.73
   * - GPS C/A
     - 25
     - 10
     - margin=2.5
     - 90 [82, 95]
     - 83 [74, 90]
     - 83 [74, 90]
     - 79 [70, 87]
     - 0 [0, 4]
     - 7.54 / 10.62
   * - GPS C/A
     - 25
     - 25
     - model defaults
     - 67 [57, 76]
     - 57 [47, 67]
     - 57 [47, 67]
     - 55 [45, 65]
     - 0 [0, 4]
     - 9.38 / 11.32
   * - GPS C/A
     - 25
     - 25
     - margin=2.5
     - 65 [55, 74]
     - 55 [45, 65]
     - 55 [45, 65]
     - 53 [43, 63]
     - 0 [0, 4]
     - 9.48 / 11.32
   * - GPS C/A
     - 27
     - 1
     - model defaults
     - 100 [96, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 98 [93, 100]
     - 0 [0, 4]
     - 5.28 / 7.47
   * - GPS C/A
     - 27
     - 1
     - margin=2.5
     - 100 [96, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 98 [93, 100]
     - 0 [0, 4]
     - 5.28 / 7.47
   * - GPS C/A
     - 27
     - 10
     - model defaults
     - 99 [95, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 96 [90, 99]
     - 0 [0, 4]
     - 5.23 / 7.05
   * - GPS C/A
     - 27
     - 10
     - margin=2.5
     - 99 [95, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 96 [90, 99]
     - 0 [0, 4]
     - 5.23 / 7.05
   * - GPS C/A
     - 27
     - 25
     - model defaults
     - 97 [91, 99]
     - 95 [89, 98]
     - 95 [89, 98]
     - 93 [86, 97]
     - 0 [0, 4]
     - 5.66 / 8.48
   * - GPS C/A
     - 27
     - 25
     - margin=2.5
     - 97 [91, 99]
     - 95 [89, 98]
     - 95 [89, 98]
     - 93 [86, 97]
     - 0 [0, 4]
     - 5.66 / 8.48
   * - GPS C/A
     - 30
     - 1
     - model defaults
     - 100 [96, 100]
     - 100 [96, 100]
     - 100 [96, 100]
     - 100 [96, 100]
     - 0 [0, 4]
     - 3.49 / 5.01
   * - GPS C/A
     - 30
     - 1
     - margin=2.5
     - 100 [96, 100]
     - 100 [96, 100]
     - 100 [96, 100]
     - 100 [96, 100]
     - 0 [0, 4]
     - 3.49 / 5.01
   * - GPS C/A
     - 30
     - 10
     - model defaults
     - 99 [95, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 1 [0, 5]
     - 3.57 / 5.09
   * - GPS C/A
     - 30
     - 10
     - margin=2.5
     - 99 [95, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 1 [0, 5]
     - 3.57 / 5.09
   * - GPS C/A
     - 30
     - 25
     - model defaults
     - 96 [90, 99]
     - 96 [90, 99]
     - 96 [90, 99]
     - 96 [90, 99]
     - 4 [1, 10]
     - 3.59 / 5.23
   * - GPS C/A
     - 30
     - 25
     - margin=2.5
     - 96 [90, 99]
     - 96 [90, 99]
     - 96 [90, 99]
     - 96 [90, 99]
     - 4 [1, 10]
     - 3.59 / 5.23
   * - E1 pilot
     - 25
     - 1
     - model defaults
     - 100 [96, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 0 [0, 4]
     - 4.62 / 6.16
   * - E1 pilot
     - 25
     - 1
     - margin=2.5
     - 100 [96, 100]
     - 98 [93, 100]
     - 98 [93, 100]
     - 98 [93, 100]
     - 0 [0, 4]
     - 4.62 / 5.98
   * - E1 pilot
     - 27
     - 1
     - model defaults
     - 100 [96, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 0 [0, 4]
     - 3.22 / 3.51
   * - E1 pilot
     - 27
     - 1
     - margin=2.5
     - 100 [96, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 0 [0, 4]
     - 3.22 / 3.51
   * - L5 pilot
     - 25
     - 1
     - model defaults
     - 99 [95, 100]
     - 97 [91, 99]
     - 97 [91, 99]
     - 96 [90, 99]
     - 0 [0, 4]
     - 3.95 / 5.47
   * - L5 pilot
     - 25
     - 1
     - margin=2.5
     - 99 [95, 100]
     - 97 [91, 99]
     - 97 [91, 99]
     - 96 [90, 99]
     - 0 [0, 4]
     - 3.95 / 5.47
   * - L5 pilot
     - 27
     - 1
     - model defaults
     - 100 [96, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 98 [93, 100]
     - 0 [0, 4]
     - 3.12 / 3.50
   * - L5 pilot
     - 27
     - 1
     - margin=2.5
     - 100 [96, 100]
     - 99 [95, 100]
     - 99 [95, 100]
     - 98 [93, 100]
     - 0 [0, 4]
     - 3.12 / 3.50

.. list-table:: Weak starts in Adaptive at 12 s by option, % of 100 channels [95% interval], and channels lost
   :header-rows: 1

   * - Signal
     - C/N0
     - Start error (Hz)
     - model defaults
     - floor2=0, floor3=0
     - floor2=5, floor3=5
     - floor2=5, floor3=5, adaptive_floor=0
     - margin=5
     - margin=2.5
     - fll_fraction=1, fll_sigma=50
   * - GPS C/A
     - 25
     - 1
     - 81 [72, 88], 0 lost
     - 78 [69, 86], 0 lost
     - 40 [30, 50], 0 lost
     - 76 [66, 84], 0 lost
     - 1 [0, 5], 0 lost
     - 79 [70, 87], 0 lost
     - 29 [20, 39], 17 lost
   * - GPS C/A
     - 25
     - 10
     - 81 [72, 88], 0 lost
     - 77 [68, 85], 0 lost
     - 43 [33, 53], 0 lost
     - 65 [55, 74], 0 lost
     - 2 [0, 7], 0 lost
     - 79 [70, 87], 0 lost
     - 25 [17, 35], 8 lost
   * - GPS C/A
     - 25
     - 25
     - 55 [45, 65], 0 lost
     - 53 [43, 63], 0 lost
     - 33 [24, 43], 0 lost
     - 55 [45, 65], 0 lost
     - 7 [3, 14], 0 lost
     - 53 [43, 63], 0 lost
     - 25 [17, 35], 21 lost
   * - GPS C/A
     - 27
     - 1
     - 98 [93, 100], 0 lost
     - 98 [93, 100], 0 lost
     - 99 [95, 100], 0 lost
     - 98 [93, 100], 0 lost
     - 97 [91, 99], 0 lost
     - 98 [93, 100], 0 lost
     - 17 [10, 26], 49 lost
   * - GPS C/A
     - 27
     - 10
     - 96 [90, 99], 0 lost
     - 96 [90, 99], 0 lost
     - 99 [95, 100], 0 lost
     - 96 [90, 99], 0 lost
     - 96 [90, 99], 0 lost
     - 96 [90, 99], 0 lost
     - 20 [13, 29], 44 lost
   * - GPS C/A
     - 27
     - 25
     - 93 [86, 97], 0 lost
     - 93 [86, 97], 0 lost
     - 95 [89, 98], 0 lost
     - 93 [86, 97], 0 lost
     - 93 [86, 97], 0 lost
     - 93 [86, 97], 0 lost
     - 26 [18, 36], 41 lost
   * - GPS C/A
     - 30
     - 1
     - 100 [96, 100], 0 lost
     - 100 [96, 100], 0 lost
     - 100 [96, 100], 0 lost
     - 100 [96, 100], 0 lost
     - 100 [96, 100], 0 lost
     - 100 [96, 100], 0 lost
     - 56 [46, 66], 40 lost
   * - GPS C/A
     - 30
     - 10
     - 99 [95, 100], 1 lost
     - 99 [95, 100], 1 lost
     - 99 [95, 100], 1 lost
     - 99 [95, 100], 1 lost
     - 99 [95, 100], 1 lost
     - 99 [95, 100], 1 lost
     - 65 [55, 74], 28 lost
   * - GPS C/A
     - 30
     - 25
     - 96 [90, 99], 4 lost
     - 96 [90, 99], 4 lost
     - 96 [90, 99], 4 lost
     - 96 [90, 99], 4 lost
     - 96 [90, 99], 4 lost
     - 96 [90, 99], 4 lost
     - 61 [51, 71], 33 lost
   * - E1 pilot
     - 25
     - 1
     - 99 [95, 100], 0 lost
     - 48 [38, 58], 0 lost
     - 54 [44, 64], 0 lost
     - 42 [32, 52], 0 lost
     - 6 [2, 13], 0 lost
     - 98 [93, 100], 0 lost
     - 46 [36, 56], 10 lost
   * - E1 pilot
     - 27
     - 1
     - 99 [95, 100], 0 lost
     - 97 [91, 99], 0 lost
     - 99 [95, 100], 0 lost
     - 97 [91, 99], 0 lost
     - 99 [95, 100], 0 lost
     - 99 [95, 100], 0 lost
     - 62 [52, 72], 16 lost
   * - L5 pilot
     - 25
     - 1
     - 96 [90, 99], 0 lost
     - 95 [89, 98], 0 lost
     - 37 [28, 47], 0 lost
     - 88 [80, 94], 0 lost
     - 30 [21, 40], 0 lost
     - 96 [90, 99], 0 lost
     - 45 [35, 55], 13 lost
   * - L5 pilot
     - 27
     - 1
     - 98 [93, 100], 0 lost
     - 97 [91, 99], 0 lost
     - 99 [95, 100], 0 lost
     - 97 [91, 99], 0 lost
     - 98 [93, 100], 0 lost
     - 98 [93, 100], 0 lost
     - 37 [28, 47], 27 lost

Every start reached its sync. GPS C/A took 1.4 to 10 s for bit sync at 25
dB-Hz (median 3.9 s) and 1.5 to 2.6 s at 30 dB-Hz, and the pilots took 0.35
to 0.9 s for secondary sync. At one epoch the hold test admits a PLL only
from about 33 dB-Hz (C/N0 T of 2), and the one-epoch FLL passes the FLL
test only above about 42 dB-Hz, so weak GPS C/A channels coast on their
start frequency until bit sync and enter at ``T`` = 20 ms. A start error of
25 Hz costs GPS C/A at 25 dB-Hz a third of its entries within 12 s. Bit
sync takes as long as at 1 Hz, but the FLL that the test allows there on 10
ms halves is well under 1 Hz wide, and 25 Hz is a quarter cycle per half,
so the pull-in takes seconds. Without the floor, E1 at 25 dB-Hz runs its
adaptive set at one 4 ms epoch (C/N0 T = 1.3) and half the channels are out
of Adaptive at 12 s. With a floor of 5 the sets at ``T`` = 20 ms sit at the
floor at 24 dB-Hz, the meter's spread moves them in and out of the test,
and the channels fall back. A floor of 2 is the best of the three at 25
dB-Hz on every signal.

Entry loop
~~~~~~~~~~

The entry loop was run on its own for 5 s from the exact frequency and
phase, with sync given, at the widest ``BN`` that passes the
rule-of-thumb test at that ``T`` (PIF), or at the Kalman gains for
``GAIN_ENTRY_QA`` = 3,621 (Kalman, whose ``BN`` is the equivalent of its
gains). A loop holds when the true phase error never passes 90 degrees.
In the rows, ``order`` is the number of PLL states and ``kalman=1``
selects Kalman gains at ``entry_qa``. The margin rows run the two-state
PIF loop with a margin of 2.5 or 5 degrees on the 15 degrees.

.. list-table:: Held for 5 s, % of 100 seeds [95% interval], at the loop's BN
   :header-rows: 1

   * - Loop
     - C/N0
     - T = 1 ms
     - T = 2 ms
     - T = 4 ms
     - T = 5 ms
     - T = 10 ms
     - T = 20 ms
   * - order=2
     - 25
     - 24 [16, 34] at 7 Hz
     - 58 [48, 68] at 11 Hz
     - 53 [43, 63] at 14 Hz
     - 60 [50, 70] at 16 Hz
     - 82 [73, 89] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=3
     - 25
     - 0 [0, 4] at 7 Hz
     - 3 [1, 9] at 11 Hz
     - 41 [31, 51] at 14 Hz
     - 48 [38, 58] at 15 Hz
     - 76 [66, 84] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, kalman=1, entry_qa=3621
     - 25
     - 0 [0, 4] at 2 Hz
     - 9 [4, 16] at 3 Hz
     - 91 [84, 96] at 5 Hz
     - 96 [90, 99] at 6 Hz
     - 98 [93, 100] at 8 Hz
     - 91 [84, 96] at 11 Hz
   * - order=3, kalman=1, entry_qa=3621
     - 25
     - 0 [0, 4] at 24 Hz
     - 0 [0, 4] at 26 Hz
     - 0 [0, 4] at 26 Hz
     - 0 [0, 4] at 26 Hz
     - 0 [0, 4] at 25 Hz
     - 0 [0, 4] at 22 Hz
   * - order=2
     - 27
     - 48 [38, 58] at 16 Hz
     - 37 [28, 47] at 21 Hz
     - 45 [35, 55] at 26 Hz
     - 61 [51, 71] at 27 Hz
     - 99 [95, 100] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=3
     - 27
     - 0 [0, 4] at 16 Hz
     - 14 [8, 22] at 21 Hz
     - 37 [28, 47] at 26 Hz
     - 46 [36, 56] at 27 Hz
     - 99 [95, 100] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, kalman=1, entry_qa=3621
     - 27
     - 1 [0, 5] at 3 Hz
     - 71 [61, 80] at 4 Hz
     - 100 [96, 100] at 6 Hz
     - 100 [96, 100] at 7 Hz
     - 100 [96, 100] at 9 Hz
     - 99 [95, 100] at 12 Hz
   * - order=3, kalman=1, entry_qa=3621
     - 27
     - 0 [0, 4] at 27 Hz
     - 0 [0, 4] at 28 Hz
     - 3 [1, 9] at 29 Hz
     - 4 [1, 10] at 28 Hz
     - 14 [8, 22] at 27 Hz
     - 0 [0, 4] at 24 Hz
   * - order=2
     - 30
     - 25 [17, 35] at 42 Hz
     - 29 [20, 39] at 50 Hz
     - 81 [72, 88] at 44 Hz
     - 97 [91, 99] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=3
     - 30
     - 5 [2, 11] at 42 Hz
     - 24 [16, 34] at 50 Hz
     - 83 [74, 90] at 44 Hz
     - 96 [90, 99] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, kalman=1, entry_qa=3621
     - 30
     - 51 [41, 61] at 3 Hz
     - 100 [96, 100] at 5 Hz
     - 100 [96, 100] at 7 Hz
     - 100 [96, 100] at 8 Hz
     - 100 [96, 100] at 11 Hz
     - 100 [96, 100] at 13 Hz
   * - order=3, kalman=1, entry_qa=3621
     - 30
     - 18 [11, 27] at 32 Hz
     - 62 [52, 72] at 33 Hz
     - 82 [73, 89] at 32 Hz
     - 84 [75, 91] at 32 Hz
     - 89 [81, 94] at 30 Hz
     - 0 [0, 4] at 26 Hz
   * - order=2
     - 33
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 44 Hz
     - 100 [96, 100] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 99 [95, 100] at 9 Hz
   * - order=3
     - 33
     - 95 [89, 98] at 50 Hz
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 44 Hz
     - 100 [96, 100] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, kalman=1, entry_qa=3621
     - 33
     - 100 [96, 100] at 4 Hz
     - 100 [96, 100] at 6 Hz
     - 100 [96, 100] at 9 Hz
     - 100 [96, 100] at 10 Hz
     - 100 [96, 100] at 13 Hz
     - 100 [96, 100] at 15 Hz
   * - order=3, kalman=1, entry_qa=3621
     - 33
     - 100 [96, 100] at 37 Hz
     - 100 [96, 100] at 37 Hz
     - 100 [96, 100] at 36 Hz
     - 100 [96, 100] at 36 Hz
     - 100 [96, 100] at 33 Hz
     - 0 [0, 4] at 28 Hz
   * - order=2
     - 36
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 44 Hz
     - 100 [96, 100] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 99 [95, 100] at 9 Hz
   * - order=3
     - 36
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 44 Hz
     - 100 [96, 100] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, kalman=1, entry_qa=3621
     - 36
     - 100 [96, 100] at 5 Hz
     - 100 [96, 100] at 7 Hz
     - 100 [96, 100] at 10 Hz
     - 100 [96, 100] at 11 Hz
     - 100 [96, 100] at 15 Hz
     - 100 [96, 100] at 17 Hz
   * - order=3, kalman=1, entry_qa=3621
     - 36
     - 100 [96, 100] at 42 Hz
     - 100 [96, 100] at 42 Hz
     - 100 [96, 100] at 41 Hz
     - 100 [96, 100] at 40 Hz
     - 100 [96, 100] at 36 Hz
     - 0 [0, 4] at 30 Hz
   * - order=2, margin=5
     - 25
     - 0 [0, 4] at 50 Hz
     - 0 [0, 4] at 50 Hz
     - 0 [0, 4] at 44 Hz
     - 0 [0, 4] at 35 Hz
     - 82 [73, 89] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, margin=5
     - 27
     - 0 [0, 4] at 50 Hz
     - 99 [95, 100] at 9 Hz
     - 99 [95, 100] at 11 Hz
     - 100 [96, 100] at 11 Hz
     - 100 [96, 100] at 12 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, margin=5
     - 30
     - 99 [95, 100] at 19 Hz
     - 100 [96, 100] at 23 Hz
     - 98 [93, 100] at 26 Hz
     - 99 [95, 100] at 27 Hz
     - 100 [96, 100] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, margin=5
     - 33
     - 100 [96, 100] at 46 Hz
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 44 Hz
     - 100 [96, 100] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 99 [95, 100] at 9 Hz
   * - order=2, margin=5
     - 36
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 44 Hz
     - 100 [96, 100] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 99 [95, 100] at 9 Hz
   * - order=2, margin=2.5
     - 25
     - 0 [0, 4] at 50 Hz
     - 70 [60, 79] at 7 Hz
     - 82 [73, 89] at 10 Hz
     - 93 [86, 97] at 11 Hz
     - 94 [87, 98] at 12 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, margin=2.5
     - 27
     - 86 [78, 92] at 11 Hz
     - 84 [75, 91] at 15 Hz
     - 90 [82, 95] at 19 Hz
     - 93 [86, 97] at 19 Hz
     - 99 [95, 100] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, margin=2.5
     - 30
     - 86 [78, 92] at 30 Hz
     - 85 [76, 91] at 35 Hz
     - 88 [80, 94] at 41 Hz
     - 97 [91, 99] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 100 [96, 100] at 9 Hz
   * - order=2, margin=2.5
     - 33
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 44 Hz
     - 100 [96, 100] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 99 [95, 100] at 9 Hz
   * - order=2, margin=2.5
     - 36
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 50 Hz
     - 100 [96, 100] at 44 Hz
     - 100 [96, 100] at 35 Hz
     - 100 [96, 100] at 18 Hz
     - 99 [95, 100] at 9 Hz

At one epoch no loop that the rule of thumb admits holds below 33 dB-Hz, as
the review found, and the two-state PIF loop holds in every cell where C/N0
T is 5 or more (at least 97 of 100). Between C/N0 T of 2 and 5 the PIF
loops at their widest ``BN`` hold in 24 to 100% of the seeds. The
three-state loop is never better than the two-state loop at the same ``BN``
by more than two seeds, and much worse at short ``T`` (3% against 58% at 25
dB-Hz and 2 ms). The two-state Kalman loop holds better at short ``T``
because it is narrower (2 to 7 Hz there), but it held only 91 of 100 at 25
dB-Hz and 20 ms where the PIF loop held all, and its narrow band pulls in
less. The three-state Kalman loop at that q_a is wider than the discrete
loop can carry at 20 ms and never holds there.

With a margin of 5 degrees every cell that passes the test holds in at
least 98 of 100, even 30 dB-Hz at one epoch (19 Hz, 99 of 100), so the
margin does what the floor was meant to do. With the low-quality
oscillator, however, no set passes at 25 dB-Hz then (its oscillator term
alone is about 3.6 degrees at 8.8 Hz), and in the start campaign only 1 to
7 GPS C/A channels and 6 E1 channels of 100 at 25 dB-Hz are in Adaptive at
12 s.

A margin of 2.5 degrees keeps the 25 dB-Hz entries at 20 ms and raises
the hold rate of every admitted cell below C/N0 T of 5, for example
30 dB-Hz at 2 ms from 29 to 85 of 100 and 27 dB-Hz at 4 ms from 45 to 90,
while the starts stay as they are with no margin (79 against 81 GPS C/A
channels at 25 dB-Hz and 1 Hz in Adaptive at 12 s, 98 against 99 on E1).
Some admitted cells still hold in fewer than 95 of 100 (85 at 30 dB-Hz and
2 ms).

Phase-lock claims
~~~~~~~~~~~~~~~~~

An open loop held at a fixed offset from the carrier (0, 1/8, 1/4, 1/2 and
3/4 of ``1/T``) ran the detectors for 2 s (4 s at 20 ms), 300 seeds per
cell, with the claim margin ``k`` at 0 and at 3. On the carrier the phase
is that of the seed, so a claim is expected in most trials there. The
worst offset off the carrier is the one with the most trials that claimed.

.. list-table:: Claims of an open loop, % of 300 trials [95% interval]
   :header-rows: 1

   * - Claim margin
     - T (ms)
     - C/N0
     - On the carrier
     - Worst offset off the carrier
     - Intervals claimed off the carrier
   * - ksigma=0
     - 1
     - 20
     - 99 [97, 100]
     - 91 [88, 94] at 0.125/T
     - 3.00% of 2389800
   * - ksigma=3
     - 1
     - 20
     - 5 [3, 9]
     - 1 [0, 3] at 0.500/T
     - 0.04% of 2389800
   * - ksigma=0
     - 1
     - 30
     - 99 [97, 100]
     - 99 [97, 100] at 0.125/T
     - 1.81% of 2389800
   * - ksigma=3
     - 1
     - 30
     - 94 [90, 96]
     - 3 [1, 5] at 0.125/T
     - 0.03% of 2389800
   * - ksigma=0
     - 1
     - 45
     - 99 [97, 100]
     - 0 [0, 1] at 0.125/T
     - 0.00% of 2389800
   * - ksigma=3
     - 1
     - 45
     - 99 [97, 100]
     - 0 [0, 1] at 0.125/T
     - 0.00% of 2389800
   * - ksigma=0
     - 4
     - 20
     - 86 [82, 90]
     - 74 [69, 79] at 0.125/T
     - 3.43% of 597000
   * - ksigma=3
     - 4
     - 20
     - 10 [7, 14]
     - 1 [0, 3] at 0.125/T
     - 0.06% of 597000
   * - ksigma=0
     - 4
     - 30
     - 85 [81, 89]
     - 6 [3, 9] at 0.125/T
     - 0.04% of 597000
   * - ksigma=3
     - 4
     - 30
     - 70 [64, 75]
     - 1 [0, 3] at 0.125/T
     - 0.01% of 597000
   * - ksigma=0
     - 4
     - 45
     - 81 [76, 85]
     - 0 [0, 1] at 0.125/T
     - 0.00% of 597000
   * - ksigma=3
     - 4
     - 45
     - 77 [71, 81]
     - 0 [0, 1] at 0.125/T
     - 0.00% of 597000
   * - ksigma=0
     - 20
     - 20
     - 47 [41, 52]
     - 12 [8, 16] at 0.125/T
     - 0.20% of 238920
   * - ksigma=3
     - 20
     - 20
     - 7 [4, 11]
     - 0 [0, 1] at 0.125/T
     - 0.00% of 238920
   * - ksigma=0
     - 20
     - 30
     - 54 [49, 60]
     - 0 [0, 1] at 0.125/T
     - 0.00% of 238920
   * - ksigma=3
     - 20
     - 30
     - 35 [30, 41]
     - 0 [0, 1] at 0.125/T
     - 0.00% of 238920
   * - ksigma=0
     - 20
     - 45
     - 53 [48, 59]
     - 0 [0, 1] at 0.125/T
     - 0.00% of 238920
   * - ksigma=3
     - 20
     - 45
     - 50 [44, 56]
     - 0 [0, 1] at 0.125/T
     - 0.00% of 238920

With ``k`` = 3 no cell off the carrier claims in more than 0.06% of its
intervals, against up to 3.4% without the margin, and at most 3 in 100
trials claim at all (the loop 1/8 of ``1/T`` off at 30 dB-Hz and 1 ms),
against 99 in 100. The model of these tables met the target of under 1%
of intervals in every cell. The present model does not: with the same
margin the open loop held half of ``1/T`` off at 30 dB-Hz claims in 1.54%
of its intervals at ``T`` = 1 ms and 1.51% at 4 ms (``make campaign
CAMPAIGNS=claim``, 300 seeds), a miss listed in the known issues. The price is at ``LOST_CN0``, where an open loop on the carrier
claims in 5 to 10% of the trials instead of 47 to 99%.

False lock
~~~~~~~~~~

A two-quadrant PLL that sits exactly ``1/(2T)`` off the carrier sees the
prompt turn by half a cycle per interval, which its discriminator cannot
tell from no turn at all. The FLL discriminator on the two halves of each
interval still sees the turn, and the false-lock detector filters its
output over about ``2^Cf`` intervals (``Cf`` = 5 and a threshold of 4,096
at reset). A real false lock reads about 16,384 there, four times the
threshold. The plain flag, set above the threshold, only blocks a claim of
phase lock. The strong flag, set above twice the threshold, is the one that
ends the lock.

When an interval of an adaptive channel sets the strong flag, the lock
unit asks the loop engine for a frequency step of half a cycle per interval
toward the signal, with the sign of the filtered reading. It also restarts
the filter and leaves both flags clear. The estimator of the next interval
adds the step to its frequency state, so the loop lands on the carrier one
interval after the flag, whatever the C/N0 meter reads by then. On a
clean reading of 16,384 the filter passes twice the threshold 22 intervals
after the lock starts, and in the campaigns below a channel at ``T`` = 1 is
back on the carrier after 0.02 to 0.03 s (median).

After a step no phase lock is claimed for ``2^Cf`` intervals, while a
claim already made is kept. We need this hold for an open loop held
``1/(2T)`` off the carrier. Its steps never reach the NCO, so its filter
climbs back to the strong flag about every 22 intervals, and after each
restart the plain flag stays clear for the first nine, which is where the
phase-lock detector could claim lock on noise. The hold of 32 intervals
covers those gaps. In the claim campaign below the open loop claims about
as often with the hold as under the rule before the step, which had no
step and no hold.

The gain unit's forced assist (``GAIN_ASSIST_TEST.fl_assist``) is off at
reset. Set, it adds an FLL to a set with a PLL while either flag is up. An
FLL beside a false-locked PLL pulls the PLL's phase toward 90 degrees, so
the claim drops and the mode machine falls back. With a slow filter that
happens before the strong flag comes, and the step is then never asked
for. At ``Cf`` = 8 the step with the forced assist kept corrects no more
channels than the rule before the step (49 of 99 with the lock starting at
1.06 s and 67 of 100 at 4.1 s), where the step alone corrects 99 of 99 and 100 of
100.

Campaigns
^^^^^^^^^

We provoke the lock with a step. The channel runs into Adaptive at
38 dB-Hz with every coefficient row asking for ``T`` (as the tracking
testbench writes them), and at 4 s the carrier steps by exactly ``1/(2T)``
at an epoch boundary with its phase taken a quarter cycle back, so the loop
sees no phase step. A trial counts when the channel is in Adaptive at that
``T`` at the step, and it is corrected when it is in Adaptive within
``1/(4T)`` of the carrier 5 s after the step. The runs are:

* GPS C/A with bit sync at ``T`` of 1, 4 and 20 ms, and at ``T`` = 1 also
  at 30 and 33 dB-Hz.
* The L5 pilot with secondary sync at 1, 4 and 20 ms, and the E1 pilot with
  secondary sync at one and five 4 ms epochs.
* A GPS C/A data component without bit transitions, so without bit sync
  and at one epoch only, at 38 and 59 dB-Hz (28 to 30 dB per epoch). At
  59 dB-Hz the carrier step also comes at 1.06, 1.2, 2.0 and 4.1 s,
  because the meter's sums drop a block of 256 epochs at every block edge.

Each campaign runs three options on the same 100 seeds: the rule before
the step (``fl_step=0;force_assist=1``), the step with the forced assist
kept (``fl_step=1;force_assist=1``) and the reset, which is the step alone.
``make campaign CAMPAIGNS=flfix SEEDS=100`` runs them at the reset shift
and ``CAMPAIGNS=flfixlate`` at ``Cf`` = 8, where the strong flag comes
177 intervals after the lock starts on a clean reading. The slow filter
stands for the case in which the flag comes late and the meter has already
fallen.

.. list-table:: False lock at Cf = 5, corrected of the trials in Adaptive at T at the step [95% interval] (make campaign CAMPAIGNS=flfix SEEDS=100)
   :header-rows: 1
   :widths: 24 10 10 20 18 18

   * - Component
     - C/N0 (dB-Hz)
     - T (ms)
     - Rule before the step
     - Step and forced assist
     - Reset (step alone)
   * - GPS C/A, bit sync
     - 38
     - 1
     - 76/99 [67, 85]
     - 99/99 [96, 100]
     - 99/99 [96, 100]
   * - GPS C/A, bit sync
     - 38
     - 4, 20
     - 99/99 [96, 100] each
     - 99/99 each
     - 99/99 each
   * - L5 pilot, secondary sync
     - 38
     - 1
     - 77/100 [68, 85], 21 lost
     - 100/100 [96, 100]
     - 100/100 [96, 100]
   * - L5 pilot, secondary sync
     - 38
     - 4, 20
     - 100/100 [96, 100] each
     - 100/100 each
     - 100/100 each
   * - E1 pilot, secondary sync
     - 38
     - 4 (one epoch), 20
     - 98/98 [96, 100] each
     - 98/98 each
     - 98/98 each
   * - GPS C/A data, no bit sync
     - 38
     - 1
     - 100/100 [96, 100]
     - 100/100
     - 100/100
   * - GPS C/A data, no bit sync, lock at 1.06 to 4.1 s
     - 59
     - 1
     - 99/99 to 100/100 in each
     - the same
     - the same
   * - GPS C/A, bit sync
     - 33
     - 1
     - 0/28 [0, 12], 27 lost
     - 11/28 [22, 59], 17 lost
     - 11/28 [22, 59], 17 lost

Under the rule before the step every ``T`` = 1 channel at 38 dB-Hz is
first pulled onto the carrier (0.05 s, median), but about a quarter of the
GPS C/A and L5 channels fall back later. The 23 GPS C/A channels among
them are in Fallback or Re-entry 5 s after the step, 85 to 105 Hz off
after three or four fallbacks, and the 21 L5 channels are lost. The step
ends the lock within one interval of the strong flag and leaves no such
channel. At 30 dB-Hz no
channel reaches Adaptive at ``T`` = 1 before the step, so that row has no
trial. At 33 dB-Hz only 28 of 100 do, and the step corrects 11 of them.

.. list-table:: False lock at Cf = 8, corrected of the trials in Adaptive at T at the step [95% interval] (make campaign CAMPAIGNS=flfixlate SEEDS=100)
   :header-rows: 1
   :widths: 24 10 10 20 18 18

   * - Component
     - C/N0 (dB-Hz)
     - T (ms)
     - Rule before the step
     - Step and forced assist
     - Reset (step alone)
   * - GPS C/A, bit sync
     - 38
     - 1
     - 64/99 [54, 74]
     - 99/99 [96, 100]
     - 99/99 [96, 100]
   * - GPS C/A, bit sync
     - 38
     - 4, 20
     - 99/99 [96, 100] each
     - 99/99 each
     - 99/99 each
   * - L5 pilot, secondary sync
     - 38
     - 1
     - 0/100 [0, 4], 100 lost
     - 0/100, 100 lost
     - 0/100, 100 lost
   * - L5 pilot, secondary sync
     - 38
     - 4, 20
     - 100/100 [96, 100] each
     - 100/100 each
     - 100/100 each
   * - E1 pilot, secondary sync
     - 38
     - 4 (one epoch)
     - 0/98 [0, 4], 98 lost
     - 0/98, 98 lost
     - 0/98, 98 lost
   * - E1 pilot, secondary sync
     - 38
     - 20
     - 98/98 [96, 100]
     - 98/98
     - 98/98
   * - GPS C/A data, no bit sync
     - 38
     - 1
     - 99/100 [95, 100]
     - 100/100 [96, 100]
     - 100/100 [96, 100]
   * - GPS C/A data, no bit sync, lock at 4.0 s
     - 59
     - 1
     - 100/100 [96, 100]
     - 100/100
     - 100/100
   * - Same, lock at 1.06 s
     - 59
     - 1
     - 49/99 [39, 60], 50 lost
     - 49/99 [39, 60], 50 lost
     - 99/99 [96, 100]
   * - Same, lock at 1.2 and 2.0 s
     - 59
     - 1
     - 99/99 and 98/99, 1 lost
     - 99/99 and 98/99, 1 lost
     - 99/99 [96, 100] each
   * - Same, lock at 4.1 s
     - 59
     - 1
     - 67/100 [57, 76], 33 lost
     - 67/100 [57, 76], 33 lost
     - 100/100 [96, 100]
   * - GPS C/A, bit sync
     - 33
     - 1
     - 0/29 [0, 12], 29 lost
     - 0/29, 29 lost
     - 0/29, 29 lost

The rows at 1.06 and 4.1 s are the filed case of a strong data channel
without bit sync. With the forced assist the lost channels fall back about
0.15 s after the lock starts, before the slow flag, and the fallback does
not bring them in. The step with the forced assist gives the same counts
as the rule before the step there, and the step alone corrects every
channel in 0.18 s (median). The corrected channels of the slow filter take
0.18 to 0.20 s at ``T`` = 1 and 0.71 s at 4 ms, which is the flag's 177
intervals. With the forced assist kept the 4 ms channels take
0.39 s, because the assist pulls them out before the flag comes.

Across the other campaigns' runs on the same seeds (``make campaign
CAMPAIGNS=flfixwide SEEDS=100``: strong starts, re-entry and the dip, the
ramp, the weak hold, the jerk case and the weak starts) the three options
differ by at most a few channels in any row, which is within the seed
noise. The largest differences are GPS C/A started 100 Hz off at 35 dB-Hz
(6 of 100 in Adaptive at 6 s on the reset against 1, with 20 lost against
16) and GPS C/A at 27 dB-Hz started 25 Hz off (97 against 94 in Adaptive at
12 s). The ramp from 6 s, the weak hold and the jerk case end with no
channel in Adaptive under all three options.

.. list-table:: Intervals of an open loop claimed off the carrier, 300 seeds, claim margin 3 (make campaign CAMPAIGNS=flfixclaim SEEDS=300)
   :header-rows: 1

   * - Option
     - T = 1, 20 dB-Hz
     - T = 1, 30 dB-Hz
     - T = 4, 20 dB-Hz
     - T = 4, 30 dB-Hz
     - T = 20, 20 dB-Hz
   * - Rule before the step
     - 0.20%
     - 0.61%
     - 0.19%
     - 0.41%
     - 0.03%
   * - Step and forced assist
     - 0.20%
     - 0.63%
     - 0.19%
     - 0.44%
     - 0.03%
   * - Reset (step alone)
     - 0.20%
     - 0.63%
     - 0.19%
     - 0.44%
     - 0.03%

The cells at 45 dB-Hz and ``T`` = 20 ms at 30 dB-Hz read 0.00% under every
option. Most claims come at half of ``1/T``, the offset of a false lock.
At that offset alone the reset claims 1.54% of the intervals at ``T`` = 1
and 30 dB-Hz and 1.51% at 4 ms, against 1.46% and 1.41% before the step,
so both rules miss the specification's limit of 1% there. At 1/8 of
``1/T`` no cell claims more than 0.27%. The forced assist plays no part
in these figures, because the open loop runs no loop.

Earlier rules
^^^^^^^^^^^^^

The forced assist, with its FLL test widened to the fallback half under
the strong flag, was the rule before the step. It was weighed against
meter holds, other assist tests and a later or hysteretic flag in the
campaigns ``falselock``, ``flstep``, ``fllate``, ``flphase``, ``flclaim``,
``flwide`` and ``flbounds``. Those campaigns now run on the reset, which
has the step and no forced assist, and were not run again on it. Two of
their findings concern the detector alone, because the open loop of the
claim runs had no assist: a meter that takes no epoch
under false lock keeps the C/N0 of an open loop that claimed by noise, so
the meter is left as specified, and a flag that rises later (a higher
threshold or a longer filter) lets a claim off the carrier come first, so
the flag keeps its threshold and filter.

What remains weak
^^^^^^^^^^^^^^^^^

* At ``Cf`` = 8 the L5 pilot at ``T`` = 1 and the E1 pilot at one 4 ms
  epoch are lost in every trial under every option. They fall back 0.40
  and 0.62 s after the lock starts (median), most end with C/N0 at 0, and
  the step alone gives the same outcome as the forced assist, so the strong
  flag never acted while they were in Adaptive. We did not trace these
  seeds, and take the cause to be the presence test calling the signal
  absent before the slow flag comes. At the reset shift both are corrected
  in every trial.
* GPS C/A with bit sync at ``T`` = 1 and 33 dB-Hz is corrected in 11 of
  28 trials at the reset shift and in none of 29 at ``Cf`` = 8. Only those
  trials reach Adaptive at the forced ``T`` = 1 before the step, and at
  30 dB-Hz none does. The losses were not traced.
* The open loop at half of ``1/T`` claimed more than 1% of its intervals
  at 30 dB-Hz with ``T`` of 1 and 4 ms, with the step and without it,
  until the claim block (see "Claim block and half search").
* ``T`` of 2, 5 and 10 ms on 1 ms epochs, other C/N0 levels, tracked data
  components other than GPS C/A and a false lock that the entry loop starts
  in were not run.

Re-entry, fades and the ramp
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A GPS C/A channel started at 40 dB-Hz with bit sync given ran 6 s. Then a
phase step of 90 degrees with a frequency step of 40 Hz provoked the
fallback (a phase step alone did not make the two-quadrant loop at 40 dB-Hz
fall back), with the signal staying at 40 dB-Hz or dropping to 30 dB-Hz.
The dip case is 40 dB-Hz, 0.7 s at 15 dB-Hz from 6 s, and then 30 dB-Hz.
Runs last 15 s. The ramp case adds 515 Hz/s of rate within 10 ms at 6 s
to a GPS C/A channel and an L5 pilot with sync given. The options are
coasting while the signal is absent (reset) or not, the fallback halves
fixed at 10 ms (reset), 2 or 1 ms, and the search for the shortest half
from 2 ms up to 10 ms that keeps 4 Hz of FLL bandwidth (``half_min``).

.. list-table:: Re-entry and the C/N0 dip, channels of 100 [95% interval]
   :header-rows: 1

   * - Case
     - Option
     - Fell back
     - Back in Adaptive
     - Re-entry time (s), median / 90%
     - Adaptive at the end
     - Lost
     - More than 50 Hz off after the dip
   * - reentry, then 40 dB-Hz
     - model defaults
     - 100/100 [96, 100]
     - 100/100 [96, 100]
     - 0.96 / 2.05
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - model defaults
     - 100/100 [96, 100]
     - 85/100 [76, 91]
     - 2.36 / 3.85
     - 85/100 [76, 91]
     - 13/100 [7, 21]
     - -
   * - reentry, then 40 dB-Hz
     - coast=0
     - 100/100 [96, 100]
     - 100/100 [96, 100]
     - 0.96 / 2.05
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - coast=0
     - 100/100 [96, 100]
     - 85/100 [76, 91]
     - 2.36 / 3.85
     - 85/100 [76, 91]
     - 13/100 [7, 21]
     - -
   * - dip, then 30 dB-Hz
     - model defaults
     - 100/100 [96, 100]
     - 84/100 [75, 91]
     - 2.09 / 3.78
     - 84/100 [75, 91]
     - 15/100 [9, 24]
     - 12/100 [6, 20]
   * - dip, then 30 dB-Hz
     - coast=0
     - 100/100 [96, 100]
     - 53/100 [43, 63]
     - 2.54 / 3.89
     - 53/100 [43, 63]
     - 44/100 [34, 54]
     - 43/100 [33, 53]
   * - reentry, then 40 dB-Hz
     - floor2=5, floor3=5
     - 100/100 [96, 100]
     - 100/100 [96, 100]
     - 0.96 / 2.05
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - floor2=5, floor3=5
     - 100/100 [96, 100]
     - 85/100 [76, 91]
     - 2.36 / 3.85
     - 85/100 [76, 91]
     - 13/100 [7, 21]
     - -
   * - dip, then 30 dB-Hz
     - floor2=5, floor3=5
     - 100/100 [96, 100]
     - 84/100 [75, 91]
     - 2.11 / 3.82
     - 84/100 [75, 91]
     - 15/100 [9, 24]
     - 12/100 [6, 20]
   * - reentry, then 40 dB-Hz
     - half=0.002
     - 99/100 [95, 100]
     - 98/100 [93, 100]
     - 1.39 / 5.88
     - 96/100 [90, 99]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - half=0.002
     - 98/100 [93, 100]
     - 0/100 [0, 4]
     - - / -
     - 0/100 [0, 4]
     - 97/100 [91, 99]
     - -
   * - reentry, then 40 dB-Hz
     - half=0.002, floor2=5, floor3=5
     - 99/100 [95, 100]
     - 98/100 [93, 100]
     - 1.39 / 5.88
     - 96/100 [90, 99]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - half=0.002, floor2=5, floor3=5
     - 98/100 [93, 100]
     - 0/100 [0, 4]
     - - / -
     - 0/100 [0, 4]
     - 97/100 [91, 99]
     - -
   * - dip, then 30 dB-Hz
     - half=0.002
     - 98/100 [93, 100]
     - 1/100 [0, 5]
     - 0.84 / 0.84
     - 1/100 [0, 5]
     - 32/100 [23, 42]
     - 13/100 [7, 21]
   * - dip, then 30 dB-Hz
     - half=0.002, floor2=5, floor3=5
     - 98/100 [93, 100]
     - 1/100 [0, 5]
     - 0.84 / 0.84
     - 1/100 [0, 5]
     - 32/100 [23, 42]
     - 13/100 [7, 21]
   * - reentry, then 40 dB-Hz
     - half_min=0.002
     - 99/100 [95, 100]
     - 98/100 [93, 100]
     - 1.39 / 5.88
     - 94/100 [87, 98]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - half_min=0.002
     - 98/100 [93, 100]
     - 97/100 [91, 99]
     - 2.38 / 3.98
     - 99/100 [95, 100]
     - 0/100 [0, 4]
     - -
   * - dip, then 30 dB-Hz
     - half_min=0.002
     - 98/100 [93, 100]
     - 79/100 [70, 87]
     - 2.08 / 3.84
     - 81/100 [72, 88]
     - 18/100 [11, 27]
     - 14/100 [8, 22]

.. list-table:: 515 Hz/s ramp at 40 dB-Hz, channels of 100 [95% interval]
   :header-rows: 1

   * - Signal
     - Case
     - Option
     - Oscillator
     - Left Adaptive
     - Adaptive at the end
     - Lost
     - C/N0 on leaving Adaptive, median
     - Longest T (ms), median
   * - GPS C/A
     - ramp
     - model defaults
     - low
     - 100/100 [96, 100]
     - 62/100 [52, 72]
     - 24/100 [16, 34]
     - -
     - 20.00
   * - GPS C/A
     - ramp
     - half=0.002
     - low
     - 98/100 [93, 100]
     - 93/100 [86, 97]
     - 1/100 [0, 5]
     - -
     - 20.00
   * - GPS C/A
     - ramp
     - half=0.001
     - low
     - 97/100 [91, 99]
     - 7/100 [3, 14]
     - 90/100 [82, 95]
     - -
     - 20.00
   * - L5 pilot
     - ramp
     - model defaults
     - low
     - 100/100 [96, 100]
     - 52/100 [42, 62]
     - 48/100 [38, 58]
     - -
     - 20.00
   * - L5 pilot
     - ramp
     - half=0.002
     - low
     - 99/100 [95, 100]
     - 97/100 [91, 99]
     - 0/100 [0, 4]
     - -
     - 20.00
   * - L5 pilot
     - ramp
     - half=0.001
     - low
     - 96/100 [90, 99]
     - 1/100 [0, 5]
     - 99/100 [95, 100]
     - -
     - 20.00
   * - GPS C/A
     - ramp
     - half_min=0.002
     - low
     - 98/100 [93, 100]
     - 95/100 [89, 98]
     - 0/100 [0, 4]
     - -
     - 20.00
   * - L5 pilot
     - ramp
     - half_min=0.002
     - low
     - 99/100 [95, 100]
     - 97/100 [91, 99]
     - 0/100 [0, 4]
     - -
     - 20.00

Coasting keeps 84 of 100 channels through the dip against 53, and leaves
12 more than 50 Hz off after it against 43. Halves of 10 ms alias once the
ramp has moved the loop more than 50 Hz before the detector declares the
loss, and a quarter to a half of the ramp channels are lost. Halves of
2 ms save the ramp but cannot run at 30 dB-Hz, where the FLL test then
leaves the channel coasting and every re-entry at 30 dB-Hz fails. The
search for the half takes 2 ms while the signal allows 4 Hz there and
10 ms otherwise. It keeps 95 and 97 of 100 ramp channels and 97 of 100
re-entries at 30 dB-Hz (against 85 with fixed halves), at a cost of a few
channels at 40 dB-Hz and in the dip.

Weak hold and jerk
~~~~~~~~~~~~~~~~~~

A pilot with sync given locks at 40 dB-Hz and from 3 s falls 3 dB/s to
20 dB-Hz (15 s runs), with either oscillator. The jerk case runs GPS C/A
at 30 and 40 dB-Hz with a jerk of 98 m/s^3 from 3 s (``GAIN_JERK`` set, so
the hold test sees it) and the steps of the re-entry case at 6 s.

.. list-table:: Weak hold, channels of 100 [95% interval]
   :header-rows: 1

   * - Signal
     - Case
     - Option
     - Oscillator
     - Left Adaptive
     - Adaptive at the end
     - Lost
     - C/N0 on leaving Adaptive, median
     - Longest T (ms), median
   * - E1 pilot
     - weakhold
     - model defaults
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 90/100 [82, 95]
     - 20.00
     - 20.00
   * - E1 pilot
     - weakhold
     - model defaults
     - high
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 98/100 [93, 100]
     - 25.95
     - 20.00
   * - L5 pilot
     - weakhold
     - model defaults
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 88/100 [80, 94]
     - 20.00
     - 20.00
   * - L5 pilot
     - weakhold
     - model defaults
     - high
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 93/100 [86, 97]
     - 23.42
     - 20.00

.. list-table:: Steps under 98 m/s^3 of jerk, channels of 100 [95% interval]
   :header-rows: 1

   * - Signal
     - Case
     - Option
     - Oscillator
     - Left Adaptive
     - Adaptive at the end
     - Lost
     - C/N0 on leaving Adaptive, median
     - Longest T (ms), median
   * - GPS C/A
     - jerk
     - model defaults
     - low
     - 0/100 [0, 4]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - fll_sigma=50
     - low
     - 0/100 [0, 4]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - model defaults
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - fll_sigma=50
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - half=0.002
     - low
     - 0/100 [0, 4]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - half=0.002, floor2=5, floor3=5
     - low
     - 0/100 [0, 4]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - half=0.002
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - half=0.002, floor2=5, floor3=5
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - half_min=0.002
     - low
     - 0/100 [0, 4]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - half_min=0.002
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - fll_fraction=1, fll_sigma=50
     - low
     - 0/100 [0, 4]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - fll_fraction=1, fll_sigma=50
     - low
     - 100/100 [96, 100]
     - 99/100 [95, 100]
     - 0/100 [0, 4]
     - -
     - 20.00

With the low-quality oscillator both pilots stay in Adaptive down to
20 dB-Hz, at ``T`` up to 20 ms, and are then lost by ``LOST_CN0``, as
specified. With the high-quality oscillator as the adaptive paper prints
its h-parameters (h0 = 6.4e-20, h-2 = 4.3e-23), the test refuses the PLL
at 26 dB-Hz on E1 and 23 dB-Hz on L5. That h0 gives 64 times the white
frequency noise of the low-quality oscillator, which contradicts the
paper's own finding that the better oscillator gains about 9 dB, so the
printed values are probably in error, and the model keeps them as
parameters.

With the rules as modelled no channel survives the jerk. At 30 dB-Hz the
channel never reaches Adaptive before the steps, and at 40 dB-Hz every
channel falls back at the steps and is lost. In Fallback the jerk term of
the FLL test refuses every bandwidth, so the channel coasts while its
frequency error grows with the square of time. With the FLL test loosened
to the whole threshold and 50 Hz, 99 of 100 channels at 40 dB-Hz re-enter
Adaptive, but the same test lets the one-epoch FLL run at weak starts, and
there 8 to 49 of 100 GPS C/A starts are lost (the start table). A test that
weighs the FLL's predicted error against the error that coasting builds up
under the known jerk may serve both, and was not run. The re-entry at a
shorter ``T`` that the plan describes was reached only with the loosened
test, and the case stays open at 30 dB-Hz.

Choices and proposed reset values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The campaigns support these choices:

* The entry loop is the two-state PIF PLL with the two-state assist at
  ``BW`` where the assist test allows it, as ``GAIN_CTRL`` resets today.
* The hold test keeps a C/N0 T floor of 2 for both loop orders and takes
  a margin of 2.5 degrees on the 15 degrees. A margin of 5 degrees refuses
  every set at 25 dB-Hz with the low-quality oscillator.
* Phase lock is claimed only 3 standard deviations above the threshold.
* The false-lock flag blocks a claim without dropping one, and the
  detector filters the half products, not their angle. The strong flag of
  an adaptive channel steps the frequency by ``1/(2T)`` and holds claims
  for ``2^Cf`` intervals, and the forced assist is off (section "False
  lock").
* The channel coasts while the presence test says the signal is absent.
* Fallback takes the shortest half from 2 ms up to ``GAIN_FALLBACK_HALF``
  that keeps 4 Hz of FLL bandwidth.
* The FLL test caps the pull-in and fallback FLLs at 15 Hz rather than
  5 Hz, and the forced false-lock assist, where it is enabled, keeps a cap
  of 5 Hz (strong-start
  campaign, ``make campaign CAMPAIGNS="strong capweak capreentry"
  SEEDS=100``). GPS C/A starts at 40 dB-Hz then lock at 1.4 s instead
  of 4.2 to 4.4 s, and every one of them reaches Adaptive at 100 Hz off
  against 64 of 100, while the weak starts and re-entries stay as they
  were.

.. list-table:: Proposed reset values
   :header-rows: 1
   :widths: 26 18 20 36

   * - Register or field
     - Reset today
     - Proposed
     - From
   * - ``GAIN_CTRL`` ``start_pll``, ``start_kalman``, ``entry_fll``
     - 2, 0, 2
     - 2, 0, 2 (unchanged)
     - Entry loop campaign
   * - ``GAIN_ENTRY_QA``
     - 0
     - 0 (unchanged)
     - Entry loop campaign, Kalman not chosen
   * - ``GAIN_START_BN``
     - 50 Hz
     - 50 Hz, as the widest ``BN`` of the entry search
     - Plan
   * - ``HOLD_MARGIN`` (new), margin on 15 degrees
     - \-
     - 2.5 degrees
     - Entry loop and start campaigns
   * - ``HOLD_FLOOR`` (new), C/N0 T floor of two- and three-state loops
     - \-
     - 2.0 and 2.0
     - Start campaign
   * - ``PLD_SIGMA`` (new), claim margin ``k``
     - \-
     - 3
     - Claim campaign
   * - ``FALSE_LOCK``
     - 0x5_1000 on the filtered ``nu``
     - 0x5_1000 on the angle of the filtered half products
     - False-lock campaign, screening runs
   * - ``GAIN_ASSIST_TEST`` ``fl_assist``, assist while false lock is
       flagged
     - 0 (off)
     - 0, the strong flag steps the frequency instead
     - ``flfix`` and ``flfixlate`` campaigns
   * - ``MODE_CN0`` ``PLL_CN0``
     - 31 dB-Hz
     - 20 dB-Hz, a floor only
     - Every campaign ran with it
   * - ``MODE_CN0`` ``REENTRY_CN0``
     - 26 dB-Hz
     - not used, the hold test and the presence test decide
     - Re-entry campaign
   * - ``GAIN_FALLBACK_HALF``
     - 10 ms
     - 10 ms, as the longest half
     - Ramp and re-entry campaigns
   * - ``FALLBACK_HALF_MIN`` (new), shortest half and its bandwidth
     - \-
     - 2 ms, 4 Hz
     - Ramp and re-entry campaigns
   * - ``PRESENCE_CFG`` (new), window, present and absent levels
     - \-
     - 100 ms, 22 dB-Hz, 19 dB-Hz
     - Not screened, coasting chosen on the dip
   * - ``FLL_TEST`` (new), fraction of ``1/(12 Th)``, cap, least bandwidth
     - \-
     - 0.3, 15 Hz, 0.5 Hz, with the forced false-lock assist at 5 Hz
     - Start campaign against one looser setting, which loses the jerk
       case instead, and the strong-start campaign
   * - ``ASSIST_TEST`` (new), fraction and cap
     - \-
     - 0.15, 2 Hz
     - Not screened, set from single runs
   * - ``GAIN_PULLIN_TABLE``
     - 4, 8, 12, 12, 12, 12, 12 Hz
     - unchanged, as the widest the FLL test may give
     - Not screened
   * - ``PLD_ON``, ``PLD_OFF``, ``PLD_CFG``, ``SLIP_THR``, ``BIT_SYNC``,
       ``SEC_SYNC``, ``LOST_CN0``, ``LOST_TIME``, the waits,
       ``REENTRY_FAILS``
     - as specified
     - unchanged
     - Not screened


Screen on the specified reset values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Once the specification took up the rules, the model was brought to its
reset values and rules (the table at the top of this section), and a short
screen checked whether it still behaves: ``make campaign CAMPAIGNS=screen
SEEDS=20`` runs weak GPS C/A starts at 25 and 30 dB-Hz, E1 and L5 pilot
starts at 27 dB-Hz (all 1 Hz off, 12 s), and the three cases of the
re-entry campaign, on 20 seeds each. The jitter check against the
floating-point loop reads 6.1058 degrees against 6.1057 degrees, as before.

With the pull-in set at one epoch, as the specification first had it, no
channel leaves PullIn. The pull-in set ran at one epoch, and on halves of half an epoch no bandwidth down to 0.5 Hz
passes the FLL test at these C/N0 (at 40 dB-Hz on GPS C/A the predicted
error at 0.5 Hz is about 7 Hz against the cap of 5 Hz). The set coasts, its
intervals add no FLL time, and ``W_pull`` is never reached. The re-entry
cases start from PullIn too and never reach Adaptive. With the pull-in
``T`` taken from the 10 ms half of the fallback rule instead
(``pullin_half=1``, which gives 20 ms on GPS C/A once bit sync is found and
the secondary period on a pilot once synced) the channels behave as in the
campaigns above, and the specification now takes the pull-in ``T`` that way. Their rates overlap the intervals of the 100-seed tables,
which were taken on the earlier defaults, and twenty seeds separate only
failures that are common. One of the 20 L5 starts fell back once on the
way, and every pilot start is in Adaptive at 12 s. The re-entry at
40 dB-Hz takes 1.33 s at the median against 0.96 s before, and its 90%
point drops from 2.05 s to 1.39 s.

.. list-table:: Weak starts of the screen, channels [95% interval]
   :header-rows: 1

   * - Signal
     - C/N0
     - Start error (Hz)
     - Option
     - Claimed lock
     - Reached Adaptive
     - Adaptive at 12 s
     - Lost
     - Time to Adaptive (s), median / 90%
   * - GPS C/A
     - 25
     - 1
     - model defaults
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - - / -
   * - GPS C/A
     - 25
     - 1
     - pullin_half=1
     - 19/20 [75, 100]
     - 17/20 [62, 97]
     - 14/20 [46, 88]
     - 0/20 [0, 17]
     - 6.07 / 9.34
   * - GPS C/A
     - 30
     - 1
     - model defaults
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - - / -
   * - GPS C/A
     - 30
     - 1
     - pullin_half=1
     - 20/20 [83, 100]
     - 20/20 [83, 100]
     - 20/20 [83, 100]
     - 0/20 [0, 17]
     - 3.59 / 6.11
   * - E1 pilot
     - 27
     - 1
     - model defaults
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - - / -
   * - E1 pilot
     - 27
     - 1
     - pullin_half=1
     - 20/20 [83, 100]
     - 20/20 [83, 100]
     - 20/20 [83, 100]
     - 0/20 [0, 17]
     - 3.19 / 3.40
   * - L5 pilot
     - 27
     - 1
     - model defaults
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - - / -
   * - L5 pilot
     - 27
     - 1
     - pullin_half=1
     - 20/20 [83, 100]
     - 20/20 [83, 100]
     - 20/20 [83, 100]
     - 0/20 [0, 17]
     - 3.07 / 3.55

.. list-table:: Re-entry and the C/N0 dip, channels [95% interval]
   :header-rows: 1

   * - Case
     - Option
     - Fell back
     - Back in Adaptive
     - Re-entry time (s), median / 90%
     - Adaptive at the end
     - Lost
     - More than 50 Hz off after the dip
   * - reentry, then 40 dB-Hz
     - model defaults
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - - / -
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - -
   * - reentry, then 30 dB-Hz
     - model defaults
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - - / -
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - -
   * - reentry, then 40 dB-Hz
     - pullin_half=1
     - 20/20 [83, 100]
     - 20/20 [83, 100]
     - 1.33 / 1.39
     - 20/20 [83, 100]
     - 0/20 [0, 17]
     - -
   * - reentry, then 30 dB-Hz
     - pullin_half=1
     - 20/20 [83, 100]
     - 16/20 [56, 94]
     - 2.39 / 4.81
     - 16/20 [56, 94]
     - 3/20 [3, 38]
     - -
   * - dip, then 30 dB-Hz
     - model defaults
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - - / -
     - 0/20 [0, 17]
     - 0/20 [0, 17]
     - 0/20 [0, 17]
   * - dip, then 30 dB-Hz
     - pullin_half=1
     - 20/20 [83, 100]
     - 18/20 [68, 99]
     - 3.33 / 3.58
     - 18/20 [68, 99]
     - 2/20 [1, 32]
     - 1/20 [0, 25]

Strong starts
~~~~~~~~~~~~~

The campaigns above chose the FLL test on weak starts. At strong signals the
5 Hz cap is the binding term of the test on the one-epoch halves of the
pull-in FLL (0.5 ms, where the fraction term is 0.3 / (12 x 0.5 ms) = 50 Hz),
and it refuses that FLL below about 44 dB-Hz. A GPS C/A start then coasts
on its start frequency until bit sync, and the pull-in FLL runs only on
10 ms halves after it. This campaign measures what that costs and which
cap buys it back.

``make campaign CAMPAIGNS=strong SEEDS=100 JOBS=4`` runs GPS C/A starts at
35, 40 and 45 dB-Hz started 5, 25 and 100 Hz off, and E1 and L5 pilot
starts at 40 dB-Hz started 25 Hz off, for 6 s each on the specified reset
values. The options are the reset cap of 5 Hz, a cap of 15 Hz
(``fll_sigma=15``, close to the 15.94 Hz that the ``GAIN_FLL_TEST`` cap
field holds at most), a cap of 50 Hz at which the fraction term alone
decides (``fll_sigma=50``), the pull-in bandwidth before C/N0 is valid
with the reset cap (``pullin_before_valid=1``), and the 15 Hz cap with the
forced false-lock assist still held to 5 Hz (``fll_sigma=15;
force_sigma=5``). The last one is a model option and not a rule of the
specification, which runs the forced assist, where ``fl_assist`` enables
it, under the FLL test. These campaigns ran with the forced assist on, as
it was at reset before the false-lock step, and were not run again with it
off. The same
command with ``SEEDS=20`` screened the options first and ranked them as
the 100 seeds do. ``CAMPAIGNS="capweak capreentry capramp"`` runs the weak
starts of the start campaign (12 s), the re-entry campaign and the ramp on
the same options and 100 seeds. The first four options ran in one
``make campaign CAMPAIGNS="strong capweak capreentry capramp" SEEDS=100
JOBS=4``, and the jitter check read 6.1058 degrees against 6.1057 degrees.
The forced-assist option was added after the
other four had run, on the same seeds (``campaign.py --only``), and the
first 10 seeds of the reset and ``fll_sigma=15`` strong rows, rerun on the
rebuilt model, gave the same rows exactly.

With the reset cap a GPS C/A start at 40 dB-Hz locks at 4.2 to 4.4 s at the
median, after bit sync at 1.9 s and a pull-in on 10 ms halves, where a 15
Hz cap locks at 1.4 s. At 100 Hz off the coasting channel spoils bit sync
and the pull-in: 64 of 100 reach Adaptive at 40 dB-Hz and 13 of 100 at 35
dB-Hz, with 21 lost. The 15 Hz cap lets the one-epoch FLL run from about 34
dB-Hz on the meter and takes every start at 40 and 45 dB-Hz to Adaptive by
1.5 s at the median, and 96 to 100 of 100 at 35 dB-Hz with 5 and 25 Hz
errors. At 35 dB-Hz and 100 Hz the meter read about 33.6 dB-Hz in the run
traced, through the correlation loss of the error, the 15 Hz cap refuses
the FLL, and the row is the same as the reset. The 50 Hz cap runs that FLL
at every C/N0 of the campaign. It takes 82 of the 35 dB-Hz, 100 Hz starts
to Adaptive, but at 35 and 40 dB-Hz with small errors its noisy FLL walks
the channel off, and it loses up to 19 of 100 at 35 dB-Hz, 9 of 100 at 40
dB-Hz and 8 of 100 L5 pilots. The pull-in bandwidth before C/N0 is valid
runs a 4 Hz FLL with no test until C/N0 is valid (about 0.28 s) and loses
32 to 88 of 100 starts at 35 and 40 dB-Hz. The pilots lock at 2.7 s, after
secondary sync, under every cap.

.. list-table:: Strong starts in Adaptive at 6 s, % of 100 channels [95% interval], channels lost and median time to lock
   :header-rows: 1

   * - Signal
     - C/N0
     - Start error (Hz)
     - model defaults
     - fll_sigma=15
     - fll_sigma=50
     - pullin_before_valid=1
     - fll_sigma=15, force_sigma=5
   * - GPS C/A
     - 35
     - 5
     - 94 [87, 98], 4 lost, 4.57 s
     - 100 [96, 100], 0 lost, 1.10 s
     - 72 [62, 81], 19 lost, 0.81 s
     - 14 [8, 22], 80 lost, 0.34 s
     - 100 [96, 100], 0 lost, 1.10 s
   * - GPS C/A
     - 35
     - 25
     - 88 [80, 94], 6 lost, 4.46 s
     - 96 [90, 99], 3 lost, 1.58 s
     - 82 [73, 89], 11 lost, 0.79 s
     - 14 [8, 22], 77 lost, 0.33 s
     - 96 [90, 99], 3 lost, 1.58 s
   * - GPS C/A
     - 35
     - 100
     - 13 [7, 21], 21 lost, 3.17 s
     - 13 [7, 21], 21 lost, 3.17 s
     - 82 [73, 89], 11 lost, 0.88 s
     - 7 [3, 14], 88 lost, 0.35 s
     - 13 [7, 21], 21 lost, 3.17 s
   * - GPS C/A
     - 40
     - 5
     - 99 [95, 100], 0 lost, 4.23 s
     - 100 [96, 100], 0 lost, 1.39 s
     - 90 [82, 95], 9 lost, 0.50 s
     - 49 [39, 59], 32 lost, 0.33 s
     - 100 [96, 100], 0 lost, 1.39 s
   * - GPS C/A
     - 40
     - 25
     - 99 [95, 100], 1 lost, 4.38 s
     - 100 [96, 100], 0 lost, 1.40 s
     - 98 [93, 100], 0 lost, 0.50 s
     - 39 [29, 49], 35 lost, 0.33 s
     - 100 [96, 100], 0 lost, 1.40 s
   * - GPS C/A
     - 40
     - 100
     - 64 [54, 73], 4 lost, 4.40 s
     - 100 [96, 100], 0 lost, 1.40 s
     - 98 [93, 100], 0 lost, 0.49 s
     - 43 [33, 53], 37 lost, 0.34 s
     - 100 [96, 100], 0 lost, 1.40 s
   * - GPS C/A
     - 45
     - 5
     - 100 [96, 100], 0 lost, 2.81 s
     - 100 [96, 100], 0 lost, 0.57 s
     - 100 [96, 100], 0 lost, 0.47 s
     - 99 [95, 100], 0 lost, 2.55 s
     - 100 [96, 100], 0 lost, 0.57 s
   * - GPS C/A
     - 45
     - 25
     - 100 [96, 100], 0 lost, 2.44 s
     - 100 [96, 100], 0 lost, 0.58 s
     - 100 [96, 100], 0 lost, 0.46 s
     - 99 [95, 100], 1 lost, 2.76 s
     - 100 [96, 100], 0 lost, 0.58 s
   * - GPS C/A
     - 45
     - 100
     - 78 [69, 86], 0 lost, 4.10 s
     - 100 [96, 100], 0 lost, 0.73 s
     - 100 [96, 100], 0 lost, 0.47 s
     - 99 [95, 100], 0 lost, 3.09 s
     - 100 [96, 100], 0 lost, 0.73 s
   * - E1 pilot
     - 40
     - 25
     - 100 [96, 100], 0 lost, 2.73 s
     - 100 [96, 100], 0 lost, 2.72 s
     - 100 [96, 100], 0 lost, 2.72 s
     - 100 [96, 100], 0 lost, 2.66 s
     - 100 [96, 100], 0 lost, 2.72 s
   * - L5 pilot
     - 40
     - 25
     - 98 [93, 100], 2 lost, 2.76 s
     - 98 [93, 100], 2 lost, 2.72 s
     - 92 [85, 96], 8 lost, 2.72 s
     - 82 [73, 89], 18 lost, 2.57 s
     - 98 [93, 100], 2 lost, 2.72 s

.. list-table:: Strong starts over 6 s on the reset and the proposed cap, channels of 100 [95% interval]
   :header-rows: 1

   * - Signal
     - C/N0
     - Start error (Hz)
     - Option
     - Claimed lock
     - Time to lock (s), median / 90%
     - Reached Adaptive
     - Time to Adaptive (s), median / 90%
     - Adaptive at the end
     - Lost
     - Final frequency error (Hz), median / 90%
   * - GPS C/A
     - 35
     - 5
     - model defaults
     - 94/100 [87, 98]
     - 4.57 / 5.05
     - 94/100 [87, 98]
     - 4.63 / 5.11
     - 94/100 [87, 98]
     - 4/100 [1, 10]
     - 2.09 / 6.24
   * - GPS C/A
     - 35
     - 5
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 1.10 / 4.72
     - 100/100 [96, 100]
     - 2.15 / 4.79
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 1.94 / 5.41
   * - GPS C/A
     - 35
     - 25
     - model defaults
     - 88/100 [80, 94]
     - 4.46 / 5.03
     - 88/100 [80, 94]
     - 4.52 / 5.08
     - 88/100 [80, 94]
     - 6/100 [2, 13]
     - 2.50 / 88.12
   * - GPS C/A
     - 35
     - 25
     - fll_sigma=15, force_sigma=5
     - 96/100 [90, 99]
     - 1.58 / 4.78
     - 96/100 [90, 99]
     - 2.14 / 4.84
     - 96/100 [90, 99]
     - 3/100 [1, 9]
     - 2.45 / 6.89
   * - GPS C/A
     - 35
     - 100
     - model defaults
     - 13/100 [7, 21]
     - 3.17 / 5.04
     - 13/100 [7, 21]
     - 4.82 / 5.16
     - 13/100 [7, 21]
     - 21/100 [13, 30]
     - 100.94 / 747.44
   * - GPS C/A
     - 35
     - 100
     - fll_sigma=15, force_sigma=5
     - 13/100 [7, 21]
     - 3.17 / 5.04
     - 13/100 [7, 21]
     - 4.82 / 5.16
     - 13/100 [7, 21]
     - 21/100 [13, 30]
     - 100.94 / 747.44
   * - GPS C/A
     - 40
     - 5
     - model defaults
     - 99/100 [95, 100]
     - 4.23 / 4.62
     - 99/100 [95, 100]
     - 4.32 / 4.68
     - 99/100 [95, 100]
     - 0/100 [0, 4]
     - 1.96 / 5.19
   * - GPS C/A
     - 40
     - 5
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 1.39 / 1.42
     - 100/100 [96, 100]
     - 1.47 / 1.50
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 2.12 / 5.74
   * - GPS C/A
     - 40
     - 25
     - model defaults
     - 99/100 [95, 100]
     - 4.38 / 4.64
     - 99/100 [95, 100]
     - 4.45 / 4.71
     - 99/100 [95, 100]
     - 1/100 [0, 5]
     - 2.06 / 5.51
   * - GPS C/A
     - 40
     - 25
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 1.40 / 1.42
     - 100/100 [96, 100]
     - 1.48 / 1.50
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 2.12 / 5.39
   * - GPS C/A
     - 40
     - 100
     - model defaults
     - 64/100 [54, 73]
     - 4.40 / 4.65
     - 64/100 [54, 73]
     - 4.46 / 4.71
     - 64/100 [54, 73]
     - 4/100 [1, 10]
     - 3.92 / 106.84
   * - GPS C/A
     - 40
     - 100
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 1.40 / 1.43
     - 100/100 [96, 100]
     - 1.48 / 1.50
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 2.06 / 5.54
   * - GPS C/A
     - 45
     - 5
     - model defaults
     - 100/100 [96, 100]
     - 2.81 / 4.02
     - 100/100 [96, 100]
     - 3.76 / 4.22
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 1.92 / 5.19
   * - GPS C/A
     - 45
     - 5
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 0.57 / 0.68
     - 100/100 [96, 100]
     - 0.64 / 0.76
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 2.06 / 4.67
   * - GPS C/A
     - 45
     - 25
     - model defaults
     - 100/100 [96, 100]
     - 2.44 / 4.02
     - 100/100 [96, 100]
     - 3.78 / 4.19
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 1.74 / 4.62
   * - GPS C/A
     - 45
     - 25
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 0.58 / 0.65
     - 100/100 [96, 100]
     - 0.66 / 0.73
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 1.71 / 4.66
   * - GPS C/A
     - 45
     - 100
     - model defaults
     - 78/100 [69, 86]
     - 4.10 / 4.40
     - 78/100 [69, 86]
     - 4.17 / 4.46
     - 78/100 [69, 86]
     - 0/100 [0, 4]
     - 2.82 / 105.40
   * - GPS C/A
     - 45
     - 100
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 0.73 / 0.76
     - 100/100 [96, 100]
     - 0.81 / 0.84
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 1.76 / 5.38
   * - E1 pilot
     - 40
     - 25
     - model defaults
     - 100/100 [96, 100]
     - 2.73 / 2.75
     - 100/100 [96, 100]
     - 2.79 / 2.81
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 1.94 / 4.50
   * - E1 pilot
     - 40
     - 25
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 2.72 / 2.75
     - 100/100 [96, 100]
     - 2.78 / 2.81
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 1.92 / 4.85
   * - L5 pilot
     - 40
     - 25
     - model defaults
     - 98/100 [93, 100]
     - 2.76 / 2.77
     - 98/100 [93, 100]
     - 2.82 / 2.83
     - 98/100 [93, 100]
     - 2/100 [0, 7]
     - 1.71 / 4.33
   * - L5 pilot
     - 40
     - 25
     - fll_sigma=15, force_sigma=5
     - 98/100 [93, 100]
     - 2.72 / 2.74
     - 98/100 [93, 100]
     - 2.78 / 2.80
     - 98/100 [93, 100]
     - 2/100 [0, 7]
     - 1.79 / 4.81


The cap acts only on halves under 5 ms, where the fraction term is above
5 Hz, and only where an FLL on those halves can pass it. The weak starts at
25 and 30 dB-Hz are the same as the reset under the 15 Hz cap, except one
E1 channel at 25 dB-Hz that is out of Adaptive at 12 s. At 27 dB-Hz they
are worse. There the false-lock detector flags now and then in true lock
at ``T`` = 5 ms, and the forced one-state assist on 2.5 ms halves (fraction
term 10 Hz) passes a 15 Hz cap where 5 Hz refused it. The assist pulls the
PLL about, and the channel falls back. In Adaptive at 12 s this costs GPS
C/A 4 to 11 channels of 100, E1 7 and L5 12. Holding the forced assist to
5 Hz gives back the reset rows exactly, except the same E1 channel. The
50 Hz cap also loses 9 to 10 of 100 GPS C/A starts at 30 dB-Hz.

.. list-table:: Weak starts in Adaptive at 12 s by FLL cap, % of 100 channels [95% interval], channels lost and median time to lock
   :header-rows: 1

   * - Signal
     - C/N0
     - Start error (Hz)
     - model defaults
     - fll_sigma=15
     - fll_sigma=50
     - pullin_before_valid=1
     - fll_sigma=15, force_sigma=5
   * - GPS C/A
     - 25
     - 1
     - 86 [78, 92], 0 lost, 6.62 s
     - 86 [78, 92], 0 lost, 6.62 s
     - 86 [78, 92], 0 lost, 6.62 s
     - 0 [0, 4], 97 lost, no lock
     - 86 [78, 92], 0 lost, 6.62 s
   * - GPS C/A
     - 25
     - 10
     - 77 [68, 85], 0 lost, 7.08 s
     - 77 [68, 85], 0 lost, 7.08 s
     - 77 [68, 85], 0 lost, 7.08 s
     - 0 [0, 4], 100 lost, 3.95 s
     - 77 [68, 85], 0 lost, 7.08 s
   * - GPS C/A
     - 25
     - 25
     - 57 [47, 67], 0 lost, 8.52 s
     - 57 [47, 67], 0 lost, 8.52 s
     - 57 [47, 67], 0 lost, 8.52 s
     - 0 [0, 4], 100 lost, no lock
     - 57 [47, 67], 0 lost, 8.52 s
   * - GPS C/A
     - 27
     - 1
     - 96 [90, 99], 0 lost, 4.97 s
     - 89 [81, 94], 0 lost, 4.97 s
     - 88 [80, 94], 2 lost, 4.97 s
     - 1 [0, 5], 99 lost, 4.56 s
     - 96 [90, 99], 0 lost, 4.97 s
   * - GPS C/A
     - 27
     - 10
     - 95 [89, 98], 0 lost, 5.02 s
     - 91 [84, 96], 0 lost, 5.02 s
     - 93 [86, 97], 0 lost, 5.03 s
     - 1 [0, 5], 99 lost, 7.10 s
     - 95 [89, 98], 0 lost, 5.02 s
   * - GPS C/A
     - 27
     - 25
     - 93 [86, 97], 0 lost, 5.21 s
     - 82 [73, 89], 0 lost, 5.21 s
     - 81 [72, 88], 1 lost, 5.21 s
     - 3 [1, 9], 97 lost, 4.97 s
     - 93 [86, 97], 0 lost, 5.21 s
   * - GPS C/A
     - 30
     - 1
     - 100 [96, 100], 0 lost, 3.22 s
     - 100 [96, 100], 0 lost, 3.22 s
     - 84 [75, 91], 10 lost, 5.24 s
     - 1 [0, 5], 99 lost, 6.01 s
     - 100 [96, 100], 0 lost, 3.22 s
   * - GPS C/A
     - 30
     - 10
     - 99 [95, 100], 1 lost, 3.29 s
     - 99 [95, 100], 1 lost, 3.29 s
     - 84 [75, 91], 9 lost, 5.21 s
     - 3 [1, 9], 97 lost, 3.57 s
     - 99 [95, 100], 1 lost, 3.29 s
   * - GPS C/A
     - 30
     - 25
     - 96 [90, 99], 4 lost, 3.37 s
     - 96 [90, 99], 4 lost, 3.37 s
     - 81 [72, 88], 10 lost, 5.21 s
     - 2 [0, 7], 95 lost, 5.81 s
     - 96 [90, 99], 4 lost, 3.37 s
   * - E1 pilot
     - 25
     - 1
     - 100 [96, 100], 0 lost, 4.25 s
     - 99 [95, 100], 0 lost, 4.22 s
     - 99 [95, 100], 0 lost, 4.22 s
     - 6 [2, 13], 94 lost, 4.21 s
     - 99 [95, 100], 0 lost, 4.22 s
   * - E1 pilot
     - 27
     - 1
     - 99 [95, 100], 0 lost, 2.96 s
     - 92 [85, 96], 0 lost, 2.76 s
     - 92 [85, 96], 0 lost, 2.76 s
     - 23 [15, 32], 77 lost, 3.21 s
     - 99 [95, 100], 0 lost, 2.76 s
   * - L5 pilot
     - 25
     - 1
     - 96 [90, 99], 1 lost, 3.65 s
     - 96 [90, 99], 1 lost, 3.65 s
     - 96 [90, 99], 1 lost, 3.65 s
     - 1 [0, 5], 99 lost, 8.77 s
     - 96 [90, 99], 1 lost, 3.65 s
   * - L5 pilot
     - 27
     - 1
     - 98 [93, 100], 0 lost, 2.87 s
     - 86 [78, 92], 0 lost, 2.87 s
     - 86 [78, 92], 0 lost, 2.87 s
     - 1 [0, 5], 99 lost, 2.51 s
     - 98 [93, 100], 0 lost, 2.87 s

The re-entry at 40 dB-Hz is the same under every option. At 30 dB-Hz the
15 Hz cap alone brings 84 of 100 channels back against 88, within the
intervals, and with the forced assist at 5 Hz the rows are those of the
reset. The 50 Hz cap keeps 70 of 100 channels through the dip against 92,
and leaves 30 more than 50 Hz off after it.

.. list-table:: Re-entry and the C/N0 dip, channels [95% interval]
   :header-rows: 1

   * - Case
     - Option
     - Fell back
     - Back in Adaptive
     - Re-entry time (s), median / 90%
     - Adaptive at the end
     - Lost
     - More than 50 Hz off after the dip
   * - reentry, then 40 dB-Hz
     - model defaults
     - 100/100 [96, 100]
     - 100/100 [96, 100]
     - 1.34 / 1.36
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - model defaults
     - 100/100 [96, 100]
     - 88/100 [80, 94]
     - 2.37 / 4.77
     - 88/100 [80, 94]
     - 10/100 [5, 18]
     - -
   * - reentry, then 40 dB-Hz
     - fll_sigma=15
     - 100/100 [96, 100]
     - 100/100 [96, 100]
     - 1.34 / 1.36
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - fll_sigma=15
     - 100/100 [96, 100]
     - 84/100 [75, 91]
     - 2.38 / 2.50
     - 84/100 [75, 91]
     - 12/100 [6, 20]
     - -
   * - reentry, then 40 dB-Hz
     - fll_sigma=50
     - 100/100 [96, 100]
     - 100/100 [96, 100]
     - 1.34 / 1.36
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - fll_sigma=50
     - 100/100 [96, 100]
     - 79/100 [70, 87]
     - 2.37 / 4.77
     - 79/100 [70, 87]
     - 15/100 [9, 24]
     - -
   * - reentry, then 40 dB-Hz
     - pullin_before_valid=1
     - 100/100 [96, 100]
     - 100/100 [96, 100]
     - 1.33 / 1.36
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - pullin_before_valid=1
     - 100/100 [96, 100]
     - 81/100 [72, 88]
     - 2.37 / 2.52
     - 81/100 [72, 88]
     - 18/100 [11, 27]
     - -
   * - dip, then 30 dB-Hz
     - model defaults
     - 100/100 [96, 100]
     - 92/100 [85, 96]
     - 3.06 / 3.59
     - 92/100 [85, 96]
     - 7/100 [3, 14]
     - 4/100 [1, 10]
   * - dip, then 30 dB-Hz
     - fll_sigma=15
     - 100/100 [96, 100]
     - 92/100 [85, 96]
     - 3.38 / 3.65
     - 92/100 [85, 96]
     - 6/100 [2, 13]
     - 5/100 [2, 11]
   * - dip, then 30 dB-Hz
     - fll_sigma=50
     - 100/100 [96, 100]
     - 70/100 [60, 79]
     - 3.42 / 3.59
     - 70/100 [60, 79]
     - 12/100 [6, 20]
     - 30/100 [21, 40]
   * - dip, then 30 dB-Hz
     - pullin_before_valid=1
     - 100/100 [96, 100]
     - 93/100 [86, 97]
     - 3.01 / 3.64
     - 93/100 [86, 97]
     - 7/100 [3, 14]
     - 5/100 [2, 11]
   * - reentry, then 40 dB-Hz
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 100/100 [96, 100]
     - 1.34 / 1.36
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - -
   * - reentry, then 30 dB-Hz
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 88/100 [80, 94]
     - 2.37 / 4.77
     - 88/100 [80, 94]
     - 10/100 [5, 18]
     - -
   * - dip, then 30 dB-Hz
     - fll_sigma=15, force_sigma=5
     - 100/100 [96, 100]
     - 92/100 [85, 96]
     - 3.06 / 3.59
     - 92/100 [85, 96]
     - 7/100 [3, 14]
     - 4/100 [1, 10]

The ramp case (``capramp``) is lost by all 100 GPS C/A and all 100 L5
channels [96, 100] under every option, the reset included. In the one run
traced, the fallback took 10 ms halves at 40 dB-Hz rather than the 2 ms
halves that saved the ramp on the earlier defaults, and the FLL then
aliased. The cap does not change this. The cause is traced under "Ramp and
jerk losses traced" below.

``CAMPAIGNS=capjerk`` runs the jerk and weak-hold cases on the reset, the
15 Hz cap and the 15 Hz cap with the forced assist at 5 Hz (100 seeds, run
with ``campaign.py`` on the rebuilt model). On the specified values the
jerk case loses all 100 channels at 30 dB-Hz under every option, and at
40 dB-Hz the 15 Hz cap keeps 3 of 100 where the reset keeps none. The weak
hold, a fade to 20 dB-Hz, ends in loss for 83 to 94 of 100 channels under
the reset, and the proposed cap with the forced assist at 5 Hz gives the
same rows.

.. list-table:: Jerk and weak hold by FLL cap, channels of 100 [95% interval]
   :header-rows: 1

   * - Signal
     - Case
     - Option
     - Oscillator
     - Left Adaptive
     - Adaptive at the end
     - Lost
     - C/N0 on leaving Adaptive, median
     - Longest T (ms), median
   * - GPS C/A
     - jerk
     - model defaults
     - low
     - 0/100 [0, 4]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - fll_sigma=15
     - low
     - 0/100 [0, 4]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - fll_sigma=15, force_sigma=5
     - low
     - 0/100 [0, 4]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - model defaults
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 100/100 [96, 100]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - fll_sigma=15
     - low
     - 100/100 [96, 100]
     - 3/100 [1, 9]
     - 92/100 [85, 96]
     - -
     - 20.00
   * - GPS C/A
     - jerk
     - fll_sigma=15, force_sigma=5
     - low
     - 100/100 [96, 100]
     - 3/100 [1, 9]
     - 92/100 [85, 96]
     - -
     - 20.00
   * - E1 pilot
     - weakhold
     - model defaults
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 91/100 [84, 96]
     - 21.26
     - 20.00
   * - E1 pilot
     - weakhold
     - fll_sigma=15
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 95/100 [89, 98]
     - 21.27
     - 20.00
   * - E1 pilot
     - weakhold
     - fll_sigma=15, force_sigma=5
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 91/100 [84, 96]
     - 21.26
     - 20.00
   * - E1 pilot
     - weakhold
     - model defaults
     - high
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 94/100 [87, 98]
     - 28.35
     - 20.00
   * - E1 pilot
     - weakhold
     - fll_sigma=15
     - high
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 94/100 [87, 98]
     - 28.35
     - 20.00
   * - E1 pilot
     - weakhold
     - fll_sigma=15, force_sigma=5
     - high
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 94/100 [87, 98]
     - 28.35
     - 20.00
   * - L5 pilot
     - weakhold
     - model defaults
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 83/100 [74, 90]
     - 20.51
     - 20.00
   * - L5 pilot
     - weakhold
     - fll_sigma=15
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 88/100 [80, 94]
     - 20.57
     - 20.00
   * - L5 pilot
     - weakhold
     - fll_sigma=15, force_sigma=5
     - low
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 83/100 [74, 90]
     - 20.51
     - 20.00
   * - L5 pilot
     - weakhold
     - model defaults
     - high
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 90/100 [82, 95]
     - 25.90
     - 20.00
   * - L5 pilot
     - weakhold
     - fll_sigma=15
     - high
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 90/100 [82, 95]
     - 25.90
     - 20.00
   * - L5 pilot
     - weakhold
     - fll_sigma=15, force_sigma=5
     - high
     - 100/100 [96, 100]
     - 0/100 [0, 4]
     - 90/100 [82, 95]
     - 25.90
     - 20.00

The campaign supports a cap of 15 Hz on the pull-in and fallback FLLs
(the field's 15.94 Hz was not run), provided that the forced false-lock
assist keeps a cap of 5 Hz. Without the separate cap the 15 Hz cap costs
the weak starts at 27 dB-Hz, and neither 50 Hz nor the pull-in before
C/N0 is valid is supported.

Ramp and jerk losses traced
~~~~~~~~~~~~~~~~~~~~~~~~~~~

We traced seed 1 of the ramp case on both signals, of the ramp from the
start on GPS C/A and of the jerk case at 30 and 40 dB-Hz interval by
interval. ``+TRACE`` on the campaign testbench prints the mode, ``T``, the
FLL half, ``BN``, the FLL bandwidth, the hold result and the frequency and
rate errors of every interval. Each loss follows from a specified rule. No
model bug was found on the paths traced (the fallback half search, the FLL
and assist tests, the entry search and the FLL time), and the model was
changed only by the options below.

Ramp at 6 s. The three-state adaptive PLL (``T`` = 1 ms, ``BN`` near
17 Hz) cannot follow the 515 Hz/s step, and the channel falls back 0.09 to
0.11 s after it with 30 to 58 Hz of frequency error and 470 to 490 Hz/s
of rate error. No jerk is set in this case, so the fallback row is the one
of the q_a floor and gives a two-state FLL of 2.37 Hz at 40 dB-Hz. The
fallback half search of the gain unit ("Fallback half" under "Hold test and
entry search") takes the first half from 2 ms whose bandwidth after the FLL
test is at least ``Bneed`` (4 Hz). The FLL test only narrows the rule's
bandwidth, so no half reaches 4 Hz and the set takes the 10 ms halves.
Their range (50 Hz either side) is already exceeded when the set starts,
the FLL aliases, and the error runs off to several hundred Hz until the
channel is lost. On the floor row the search is empty below about
47 dB-Hz, so the 2 ms halves that saved the ramp earlier were only reached
with ``half=0.002``.

We propose that the search ask for the rule's bandwidth where it is below
``Bneed`` (``need_rule=1``) and that a shorter half also pass the FLL test
of the ``GAIN_FALLBACK_HALF`` halves, 2.5 Hz at reset (``need_rule=2``).
The second condition keeps the search to signals where the short halves
are as quiet as the long ones. On the floor row a GPS C/A fallback then
runs 5 ms halves (``T`` = 10) from about 33 dB-Hz and 2 ms halves from
about 44 dB-Hz. ``need_rule=1`` alone saves the ramp but takes 2 ms
halves down to the weak starts' levels, where the noisier FLL costs up to
15 of 100 starts and 29 re-entries at 30 dB-Hz.
These were the rules before the present half search (see "Claim block and
half search" below). ``CAMPAIGNS="halframp halfstart
halfweak"`` runs the ramp, the ramp from the start and the weak starts with
re-entry and the dip on the three options (100 seeds, ``need_rule=2`` added
with ``campaign.py --only``).

.. list-table:: Ramp by fallback half rule, channels of 100 [95% interval]
   :header-rows: 1

   * - Case
     - Signal
     - Option
     - Adaptive at the end
     - Lost
   * - ramp at 6 s
     - GPS C/A
     - model defaults
     - 0/100 [0, 4]
     - 100/100 [96, 100]
   * - ramp at 6 s
     - GPS C/A
     - need_rule=1
     - 100/100 [96, 100]
     - 0/100 [0, 4]
   * - ramp at 6 s
     - GPS C/A
     - need_rule=2
     - 100/100 [96, 100]
     - 0/100 [0, 4]
   * - ramp at 6 s
     - L5 pilot
     - model defaults
     - 0/100 [0, 4]
     - 100/100 [96, 100]
   * - ramp at 6 s
     - L5 pilot
     - need_rule=1
     - 100/100 [96, 100]
     - 0/100 [0, 4]
   * - ramp at 6 s
     - L5 pilot
     - need_rule=2
     - 100/100 [96, 100]
     - 0/100 [0, 4]
   * - ramp from the start
     - GPS C/A
     - model defaults
     - 85/100 [76, 91]
     - 15/100 [9, 24]
   * - ramp from the start
     - GPS C/A
     - need_rule=1
     - 86/100 [78, 92]
     - 14/100 [8, 22]
   * - ramp from the start
     - GPS C/A
     - need_rule=2
     - 48/100 [38, 58]
     - 37/100 [28, 47]
   * - ramp from the start
     - L5 pilot
     - model defaults
     - 5/100 [2, 11]
     - 95/100 [89, 98]
   * - ramp from the start
     - L5 pilot
     - need_rule=1
     - 47/100 [37, 57]
     - 53/100 [43, 63]
   * - ramp from the start
     - L5 pilot
     - need_rule=2
     - 24/100 [16, 34]
     - 76/100 [66, 84]

.. list-table:: Weak starts, re-entry and the dip by fallback half rule,
   Adaptive at the end of 100 channels [95% interval] and channels lost
   :header-rows: 1

   * - Case
     - model defaults
     - need_rule=1
     - need_rule=2
   * - GPS C/A, 25 dB-Hz, 1 Hz
     - 86/100 [78, 92], 0 lost
     - 86/100 [78, 92], 0 lost
     - 86/100 [78, 92], 0 lost
   * - GPS C/A, 25 dB-Hz, 10 Hz
     - 77/100 [68, 85], 0 lost
     - 77/100 [68, 85], 0 lost
     - 77/100 [68, 85], 0 lost
   * - GPS C/A, 25 dB-Hz, 25 Hz
     - 57/100 [47, 67], 0 lost
     - 55/100 [45, 65], 0 lost
     - 57/100 [47, 67], 0 lost
   * - GPS C/A, 27 dB-Hz, 1 Hz
     - 96/100 [90, 99], 0 lost
     - 92/100 [85, 96], 0 lost
     - 96/100 [90, 99], 0 lost
   * - GPS C/A, 27 dB-Hz, 10 Hz
     - 95/100 [89, 98], 0 lost
     - 88/100 [80, 94], 0 lost
     - 95/100 [89, 98], 0 lost
   * - GPS C/A, 27 dB-Hz, 25 Hz
     - 93/100 [86, 97], 0 lost
     - 78/100 [69, 86], 0 lost
     - 93/100 [86, 97], 0 lost
   * - GPS C/A, 30 dB-Hz, 1 Hz
     - 100/100 [96, 100], 0 lost
     - 96/100 [90, 99], 0 lost
     - 100/100 [96, 100], 0 lost
   * - GPS C/A, 30 dB-Hz, 10 Hz
     - 99/100 [95, 100], 1 lost
     - 91/100 [84, 96], 1 lost
     - 99/100 [95, 100], 1 lost
   * - GPS C/A, 30 dB-Hz, 25 Hz
     - 96/100 [90, 99], 4 lost
     - 91/100 [84, 96], 4 lost
     - 96/100 [90, 99], 4 lost
   * - E1 pilot, 25 dB-Hz, 1 Hz
     - 99/100 [95, 100], 0 lost
     - 99/100 [95, 100], 0 lost
     - 99/100 [95, 100], 0 lost
   * - E1 pilot, 27 dB-Hz, 1 Hz
     - 99/100 [95, 100], 0 lost
     - 98/100 [93, 100], 0 lost
     - 99/100 [95, 100], 0 lost
   * - L5 pilot, 25 dB-Hz, 1 Hz
     - 96/100 [90, 99], 1 lost
     - 96/100 [90, 99], 1 lost
     - 96/100 [90, 99], 1 lost
   * - L5 pilot, 27 dB-Hz, 1 Hz
     - 98/100 [93, 100], 0 lost
     - 94/100 [87, 98], 0 lost
     - 98/100 [93, 100], 0 lost
   * - re-entry, then 40 dB-Hz
     - 100/100 [96, 100], 0 lost
     - 100/100 [96, 100], 0 lost
     - 100/100 [96, 100], 0 lost
   * - re-entry, then 30 dB-Hz
     - 88/100 [80, 94], 10 lost
     - 59/100 [49, 69], 0 lost
     - 100/100 [96, 100], 0 lost
   * - dip, then 30 dB-Hz
     - 92/100 [85, 96], 7 lost
     - 46/100 [36, 56], 4 lost
     - 94/100 [87, 98], 6 lost

With ``need_rule=2`` every weak start ends as on the reset, seed for seed,
because no short half passes below about 33 dB-Hz. Re-entry at 30 dB-Hz
improves to 100 of 100. In the trace of seed 1 the first fallback set is
solved while the meter still reads 38.7 dB-Hz and runs 5 ms halves, whose
range of 100 Hz either side pulls in the 40 Hz step, and the set goes back
to 10 ms halves as the reading falls. On the reset the 10 ms halves start
42 Hz off, alias, and the channel is lost at 9.7 s. One fallback in the
whole run is seen in 74 of 100 trials on the reset and 82 with
``need_rule=2``. The ramp from the start loses (48 of 100 GPS C/A
channels in Adaptive at 12 s where the reset has 85), as traced below.

The proposal is not free at the strong starts and the false-lock cases
(``CAMPAIGNS=halfstrong``, 100 seeds), which run at 35 dB-Hz and above,
where a fallback may now take 5 ms halves. At 35 dB-Hz fewer GPS C/A
channels are in Adaptive at 6 s (94 and 85 of 100 against 100 and 96 at 5
and 25 Hz). These trials end at 6 s, so part of the difference may be
time. We did not trace them. The false-lock rows are those of the step
scenario (GPS C/A with bit sync at 38 dB-Hz) on the reset, which has the
false-lock step, and there the proposal changes no more than one channel.

.. list-table:: Strong starts and false lock by fallback half rule, channels of 100 [95% interval]
   :header-rows: 1

   * - Case
     - model defaults
     - need_rule=2
   * - GPS C/A, 35 dB-Hz, 5 Hz, Adaptive at 6 s
     - 100 [96, 100], 0 lost
     - 94 [87, 98], 0 lost
   * - GPS C/A, 35 dB-Hz, 25 Hz, Adaptive at 6 s
     - 96 [90, 99], 3 lost
     - 85 [76, 91], 3 lost
   * - GPS C/A, 35 dB-Hz, 100 Hz, Adaptive at 6 s
     - 13 [7, 21], 21 lost
     - 14 [8, 22], 25 lost
   * - GPS C/A, 40 and 45 dB-Hz, 5 to 100 Hz, Adaptive at 6 s
     - 100 [96, 100] in each, 0 lost
     - 99 [95, 100] to 100 [96, 100], 0 lost
   * - E1 pilot, 40 dB-Hz, 25 Hz, Adaptive at 6 s
     - 100 [96, 100], 0 lost
     - 100 [96, 100], 0 lost
   * - L5 pilot, 40 dB-Hz, 25 Hz, Adaptive at 6 s
     - 98 [93, 100], 2 lost
     - 98 [93, 100], 2 lost
   * - False lock at ``T`` = 1 ms, in Adaptive on the signal at 5 s
     - 100/100 [96, 100]
     - 99/100 [95, 100]
   * - False lock at ``T`` = 4 ms, in Adaptive on the signal at 5 s
     - 100/100 [96, 100]
     - 99/100 [95, 100]
   * - False lock at ``T`` = 20 ms, in Adaptive on the signal at 5 s
     - 100/100 [96, 100]
     - 99/100 [95, 100]

Ramp from the start. Sync is given at the start, so the pull-in FLL runs on
10 ms halves ("The pull-in ``T`` is the fallback ``T`` of the half
``GAIN_FALLBACK_HALF``, with no search over shorter halves"), and it runs
no loop until C/N0 is valid. By then the ramp has built more than 100 Hz
of error, and the FLL settles on the alias 100 Hz off, which is a whole
cycle per 10 ms half. PllStart and every re-entry
fail there. On the reset the channel gets out only after
``REENTRY_FAILS`` clears sync at 6.5 s and the one-epoch fallback (0.5 ms
halves) pulls the 100 Hz, and it reaches Adaptive at 7.8 s. With
``need_rule=2`` the fallback at 37 dB-Hz takes 5 ms halves, whose FLL walks
to about 200 Hz off. The C/N0 reading then falls, and the channel is lost
at 4.8 s before ``REENTRY_FAILS`` is reached. A ramp from the start
therefore needs the pull-in to see the frequency it must cover, which the
present pull-in half search gives it (below).

Jerk. The campaign sets ``GAIN_JERK`` to the case's 98 m/s^3, which moves
the q_a level up and puts the FLL test's stress term ``Esf`` in play. At
30 dB-Hz the channel is lost before the step. With ``Esf`` added to the
thermal term, the smallest predicted error of a two-state FLL on 10 ms
halves is about 4.9 Hz (near 7 Hz of bandwidth) against the 2.5 Hz limit,
and narrowing the loop raises ``Esf``. The FLL test ("FLL test" under "Hold
test and entry search") therefore leaves no bandwidth, the pull-in coasts,
and its FLL time never grows, because only intervals with a running loop
count (the FLL time in the lock unit's mode machine). The channel sits in
PullIn until the jerk has moved the carrier away. On 2 and 4 ms halves the
smallest predicted error is above the limit as well, so no half search
would help. At 40 dB-Hz the fallback already takes 2 ms halves (the jerk
row's bandwidth is 4.7 Hz) and pulls in. Re-entry then runs the entry set
of a two-state PLL (``start_pll`` = 2, ``T`` = 10 ms, ``BN`` = 17.7 Hz)
with no assist, because ``Esf`` fails the assist test. A two-state PLL has
no rate state, so under the jerk its rate error grows by 515 Hz/s every
second, and the hold test's stress term (``Es`` with ``w0^3``, as for three
states) does not see that growth. Every re-entry fails within 0.5 s,
``REENTRY_FAILS`` clears sync, and the one-epoch FLL set then fails the FLL
test and coasts until the channel is lost. A three-state entry PLL
(``order=3``, the register value ``start_pll`` = 3) keeps every channel at
40 dB-Hz, though none is back in Adaptive at 12 s (20 seeds, ``make campaign
CAMPAIGNS=halfjerk SEEDS=20``).

.. list-table:: Jerk case by option, channels of 20 [95% interval]
   :header-rows: 1

   * - C/N0 (dB-Hz)
     - Option
     - Adaptive at the end
     - Lost
   * - 30
     - model defaults, need_rule=1, need_rule=2 and order=3
     - 0/20 [0, 17]
     - 20/20 [83, 100]
   * - 40
     - model defaults
     - 1/20 [0, 25]
     - 18/20 [68, 99]
   * - 40
     - need_rule=1
     - 1/20 [0, 25]
     - 18/20 [68, 99]
   * - 40
     - need_rule=2
     - 0/20 [0, 17]
     - 20/20 [83, 100]
   * - 40
     - order=3
     - 0/20 [0, 17]
     - 0/20 [0, 17]

With ``order=3`` all 20 channels at 40 dB-Hz end in Reentry after three
fallbacks. The jerk case at 30 dB-Hz needs a rule for the FLL test under
jerk, such as a bandwidth taken where the predicted error is least rather
than none, and none was tried.

Claim block and half search
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two faults were left by the rules above. The open loop held half of
``1/T`` off the carrier at 30 dB-Hz claimed 1.46% of its intervals at
``T`` = 1 ms and 1.41% at 4 ms, and the ramp from 6 s was lost in every
trial. Both were mended in the specification, and the weighed options stay
in the model as campaign keys.

Claims. An open loop at half of ``1/T`` reads a steady phase in the
phase-lock detector, so only the false-lock flag stops its claim. Traces of
the RTL rows showed two ways through. Noise takes the flag below its
threshold for an interval or two, and a claim made in that gap stands
until ``D_off`` falls. After a start a claim can come at ``NL`` = 16
intervals, before the false-lock filter (``Cf`` = 5) has filled enough to
flag, and it stood for 20 intervals on seed 3 at ``T`` = 1 ms. The rule
now blocks claims for ``2^Cf`` intervals after every interval with false
lock and after a start (``fl_block=1``, ``fl_start=1``), and strong false
lock ends a claim, which acts in host operation only, because the step
clears the flag in adaptive operation (``fl_drops=2``). A wider margin
(``ksigma`` of 4 and 5), a longer ``NL``, the block at every restart of the
detector (``fl_block=3``) and a claim ended by the plain flag
(``fl_drops=1``) were weighed. A margin of 4 cost up to 18 of 100 weak
GPS C/A starts at 25 dB-Hz (``claimstart``), and the restart block, with
or without the plain flag, up to 50 (``settlewide``). The plain flag alone
halved the trials over 1% at ``T`` = 1 ms but was run on the claims only
(``claimdrop``).

.. list-table:: Claims off the carrier, % of intervals and trials of 300
   over 1% of their own intervals (``make campaign CAMPAIGNS=ruleclaim``)
   :header-rows: 1

   * - Cell
     - Rules before
     - Present rules
   * - ``T`` = 1 ms, 30 dB-Hz, 1/2 of ``1/T``
     - 1.46%, 66 trials
     - 0.33%, 23 trials
   * - ``T`` = 1 ms, 30 dB-Hz, 3/4 of ``1/T``
     - 0.63%, 34 trials
     - 0.31%, 19 trials
   * - ``T`` = 1 ms, 30 dB-Hz, 1/8 of ``1/T``
     - 0.27%, 29 trials
     - 0.20%, 21 trials
   * - ``T`` = 4 ms, 30 dB-Hz, 1/2 of ``1/T``
     - 1.41%, 10 trials
     - 0.00%, 0 trials
   * - ``T`` = 4 ms, 20 dB-Hz, 1/4 of ``1/T``
     - 0.29%, 12 trials
     - 0.25%, 9 trials
   * - Every other cell off the carrier
     - at most 0.26%
     - at most 0.16%

Halves. The fallback set now asks a short half for the lower of ``Bneed``
and its rule's bandwidth, under the FLL test limit of the longest half
(``need_rule=3``), and the pull-in set takes its half by the search with
``Bneed`` on its own limit (``pullin_search=2``). The search with the
fallback's rule for the pull-in too (``pullin_search=1``) aliased the ramp
from the start on 5 ms halves (4 of 100 GPS C/A channels in Adaptive), and
the fallback's need alone (``need_rule=1``) lost re-entries and the dip.
``need_rule=2`` (the widest bandwidth on the half's own limit, kept only
where its error meets the long half's limit) gave the same outcome in every
trial as ``need_rule=3``, which is simpler to state.

.. list-table:: Present rules against the rules before them, channels of
   100 in Adaptive at the end (lost) on the same seeds (``make campaign
   CAMPAIGNS=rulewide``)
   :header-rows: 1

   * - Case
     - Rules before
     - Present rules
   * - Ramp from 6 s, GPS C/A
     - 0 (100)
     - 100 (0)
   * - Ramp from 6 s, L5 pilot
     - 0 (100)
     - 100 (0)
   * - Ramp from the start, GPS C/A
     - 84 (12)
     - 100 (0)
   * - Ramp from the start, L5 pilot
     - 3 (97)
     - 100 (0)
   * - Re-entry, then 40 dB-Hz
     - 100 (0)
     - 100 (0)
   * - Re-entry, then 30 dB-Hz
     - 93 (7)
     - 99 (0)
   * - Dip to 15 dB-Hz for 0.7 s, then 30 dB-Hz
     - 97 (3)
     - 92 (4)
   * - GPS C/A at 35 dB-Hz, 5, 25 and 100 Hz off, at 6 s
     - 100, 100, 6 (19)
     - 98, 97, 92 (6)
   * - Weak starts (13 cases), false lock at ``T`` = 1, 4, 20 ms, strong
       starts at 40 and 45 dB-Hz
     - as the present rules
     - the same in every case but the E1 pilot at 25 dB-Hz, 91 (1 lost)
       against 92
   * - Jerk at 30 and 40 dB-Hz, weak hold
     - all lost
     - all lost

The ramps from the start in this table are given bit sync at the start,
so the pull-in runs after sync from the first C/N0. In the bounds case the
channel finds its own sync, pulls in on one epoch meanwhile, and reaches
Adaptive in 100 of 100 trials within 4.1 s under both rules (``make
campaign CAMPAIGNS=rampfind``).

The dip is the price. Its fallback is solved while the meter still reads
the signal before the dip, so it takes 5 ms halves, and those run on noise
until the presence test reads the signal absent. In the trace of seed 11
the frequency error is 22 Hz after 100 ms of the dip, where 10 ms halves
keep the error inside their range. The strong starts at 35 dB-Hz that miss
end in Fallback at 6 s, and were not traced.

What was not run
~~~~~~~~~~~~~~~~

* The model runs beside the RTL in the adaptive tracking tests (see the
  lock-step check in :doc:`/verification_tracking`), but no campaign runs
  the RTL.
* The FLL test's cap was tried at 5, 15 and 50 Hz on starts and re-entry,
  and on the jerk and weak hold at 15 Hz. The field's largest cap
  (15.94 Hz) and strong pilot starts at other C/N0 and errors were not
  run. The ramp and the jerk case are lost under every cap on the
  specified values (causes above). The assist
  test, the presence window and thresholds, ``PLD_ON``, ``PLD_OFF``, the
  filter lengths, the sync counts, the waits and ``REENTRY_FAILS`` were
  not screened. Their values are those above, set from single runs or
  taken from the specification.
* Wrong bit or secondary sync and the sync watches, tracked data
  components (E1-B, L5 data), aiding, the q_a rows and their hysteresis,
  and the adaptive PLL with Kalman gains were not run.
* No option tried keeps both the jerk case at 30 dB-Hz and the weak
  starts, and a rule for that is still to be found. The fallback half
  rules were run on 20 seeds only for the jerk case and not on the weak
  hold's tables. The losses of ``need_rule=2`` at the strong starts were
  not traced, and the ramp from the start was traced on one seed.
* The false lock ran at 38 dB-Hz (and 59 dB-Hz without bit sync, and 30
  and 33 dB-Hz at ``T`` = 1 with bit sync) with ``T`` of 1, 4 and 20 ms on
  GPS C/A and the L5 pilot, and 4 and 20 ms on the E1 pilot. ``T`` of 2, 5
  and 10 ms on 1 ms epochs, other levels, tracked data components other
  than GPS C/A and a false lock that the entry loop starts in were not run.
  The losses of the pilots at one epoch with ``Cf`` = 8 were not traced.
* Every run used the low-quality oscillator except the weak hold. The
  high-quality oscillator's printed h-parameters look wrong (see above).
* Trials are 12 to 15 s, so a start that needs longer counts as a failure.
