Lock and quality unit
=====================

The lock unit (``lgn_lock``) watches the loop engine's two observation
streams and keeps a row of state per channel. It has two pipelines of the
same shape. The epoch pipeline (``lgn_lock_epoch``) takes one item per dump
and handles C/N0, bit sync and the secondary-code search. The interval
pipeline (``lgn_mode``) takes one item per closed interval and handles the
phase-lock, false-lock and cycle-slip detectors and the mode machine. The
wrapper holds everything that must be seen for all channels at once (flags,
mode, C/N0, generation, sticky events), the sync event queue and the
registers (``lgn_lock_regs``). What is seen at the ports is specified in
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
     - issue on grid 0, previous prompt read, epoch count bits 15 to 12
   * - 1
     - prompt write, second halves ``p - h`` and ``2h - p`` of both
       components, count bits 11 to 8
   * - 2
     - eleven products (consecutive, in-phase, and the half and noise
       products of both components), count bits 7 to 4
   * - 3
     - sums of products, rounding to 1/1,024 and saturation, count bits 3 to 0
   * - 4
     - row read, means of the two components' terms, soft product of the
       search
   * - 5
     - row, block end, continuity checks, the epoch count modulo ``Pb``
       with its wrap, the chip change that each offset of the secondary
       code expects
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
     - C/N0, noise power and flags to the wrapper

The pipeline is split into modules along its functions, and
``lgn_lock_epoch`` keeps the items, the row RAM, the epoch count, the peak
finder, the sync events and the result:

.. list-table::
   :header-rows: 1

   * - Module
     - Stages
     - Work
   * - ``lgn_lock_terms``
     - 0 to 4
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
     - row, leak shifts, timer sums, phase jump
   * - 10
     - leaky sums, lock decision, false lock, slip, mode machine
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

The mode machine reads the channel's mode, phase lock, C/N0 and noise
from the wrapper and keeps its time in state, low time, lock time, a
"locked since entry" bit and the count of failed re-entries in the row.
Its decisions follow the table of the interface section, one transition at
most per interval. Only channels started with ``adaptive_i`` set run it.
Lost is final until the next start or stop.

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
channel (grid 2) and one for every transition (grid 3). It sends mode events
in the cycle after the transition is written. The lock flags go to the lock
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

The new arithmetic keeps to one multiply or one wide add per stage. The
products of the other component sit beside the tracked component's in
stage 3, the means of the two components' terms are one add in stage 4, and
the soft product's shift and clamp are in stage 4 as well. Stage 6 keeps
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

Verification
------------

The unit testbench (``dv/lock/tb_lock.sv``, list ``dv/tests/lock.list``)
drives ``lgn_lock`` alone from a correlation-domain signal model with
Gaussian noise. Expected values come from the model's truth (C/N0 in dB-Hz,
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
     - Time in state in ms on 4 ms epochs with no settling time: the
       start-up and re-entry time-outs, the wait in Fallback, and the sync
       clear request after three failed re-entries
   * - ``lock_mode_settle``
     - The same waits scaled from a settling time of 600 ms
   * - ``lock_detectors``
     - Lock time, a cycle slip and the 180-degree false lock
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
write of the command's own cycle), that no result or event is taken into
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
