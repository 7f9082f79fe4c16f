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
     - prompt write, second half ``p - h`` and ``2h - p``, count bits 11 to 8
   * - 2
     - six products (consecutive, half, noise), count bits 7 to 4
   * - 3
     - sums of products, rounding to 1/1,024 and saturation, count bits 3 to 0
   * - 4
     - row read
   * - 5
     - row, leak shifts, wrap and continuity checks
   * - 6
     - leaky sums, histogram count, secondary search step and decisions
   * - 7
     - row write, secondary event, C/N0 logarithm starts
   * - 8, 9
     - largest and second-largest bin over 20 bins (``lgn_lock_peak``)
   * - 10
     - bit-sync decision and event
   * - 13
     - C/N0 and flags to the wrapper

The epoch count modulo ``Pb`` is a restoring remainder of the 16-bit epoch
field, four bits per stage. Each channel keeps ``(wraps x 65536) mod Pb``
in its row and adds ``65536 mod Pb`` (a constant table) whenever the epoch
field is lower than the previous one. A loss of dumps therefore leaves the
count right, and only the pairs that straddle the gap are left out.

The C/N0 logarithm (``lgn_lock_cn0``) takes six cycles: signs, leading
ones, a 64-entry mantissa table for both sums, their difference, the
scale by ``160 log10(2) / 256`` as a 15-bit constant multiply, and the
offsets with rounding and clamping. The mantissa table and the tables of
``65536 mod Pb`` and of the bit-edge bias are computed at elaboration by
constant functions with integer arithmetic only (repeated squaring for the
logarithm), so the RTL carries no generated file.

The histogram and the secondary search share 160 bits of the row, because
a component uses one or the other. The row is 291 bits wide, so the row RAM
is two ``fakeram7_64x256`` columns. The previous prompt (48 bits) is in a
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
intervals there. The hold of PllStart and Reentry covers that. The
``lock_pld_noise`` test runs the detector at a ratio of 2 with the model's
own noise forced onto the noise input.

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
better damped and settled sooner. We therefore choose Kalman gains for the
start-up and re-entry loops, and leave the two-state form as an option. The gain
unit carries the settling time of the set it sends, and the mode machine
scales its hold and time-outs from it.

Outputs
-------

The wrapper sends a gain status for every epoch result of an adaptive
channel (grid 2) and one for every transition (grid 3). It sends mode events
in the cycle after the transition is written. The lock flags go to the lock
status word as flops, with C/N0 forced to 0 while it is not valid.
``lock_event_o`` and ``mode_change_o`` are registered pulses, high in each
cycle in which an enabled event was recorded (two events of one cycle give
one pulse, and the sticky bits keep both).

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
   * - ``lock_bit_sync``
     - Bit sync at 25 dB-Hz at eight phases, with lost stretches of dumps
   * - ``lock_epoch_wrap``
     - Bit sync across the wrap of the 16-bit epoch field
   * - ``lock_bit_halving``
     - The halving of the bins at 255, seen through a margin lowered later
   * - ``lock_sec_sync``
     - The search from every offset of the L5 pilot code within its bound,
       and on the L5 data code with the bit sync that follows
   * - ``lock_sec_sync_stall``
     - The same search with ``sync_ready_i`` high in one cycle of 600, so
       that the queue fills and decisions wait
   * - ``lock_sec_wait``
     - The 64-pair wait after a slip that never lands
   * - ``lock_modes``
     - Start, pull-in, lock, loss, re-entry and Lost of an adaptive channel,
       a host channel left alone, events, gain status and ``restart``
   * - ``lock_mode_timeout``
     - Time in state in ms on 4 ms epochs: lock timeout and the settle time
       in Fallback
   * - ``lock_detectors``
     - Lock time, a cycle slip and the 180-degree false lock
   * - ``lock_latency``
     - One gain status per epoch, at most 26 cycles after the observation

C/N0 spread
~~~~~~~~~~~

``lock_cn0_stats`` (run by ``make test-sim``) starts 20 independent
channels of each kind and level, with secondary sync held off so that the
pilots and the L5 data component use the half products for the whole
second, and compares each estimate after 1 s with the model's truth. Each
cell gives the RMS error in dB and how many of the 20 estimates were within
1 dB. The GPS C/A channels use the consecutive products with the bit-edge
bias term.

.. list-table::
   :header-rows: 1

   * - Kind
     - 25 dB-Hz
     - 30 dB-Hz
     - 35 dB-Hz
     - 40 dB-Hz
     - 45 dB-Hz
   * - GPS C/A
     - 0.37, 20
     - 0.26, 20
     - 0.20, 20
     - 0.20, 20
     - 0.12, 20
   * - E1-B
     - 0.63, 18
     - 0.42, 20
     - 0.29, 20
     - 0.32, 20
     - 0.32, 20
   * - E1-C, no secondary sync
     - 0.59, 18
     - 0.45, 19
     - 0.25, 20
     - 0.32, 20
     - 0.27, 20
   * - L5 pilot, no secondary sync
     - 0.84, 15
     - 0.44, 19
     - 0.19, 20
     - 0.11, 20
     - 0.14, 20
   * - L5 data, no secondary sync
     - 0.68, 16
     - 0.36, 20
     - 0.26, 20
     - 0.19, 20
     - 0.13, 20

The mean error is within 0.25 dB in every cell. The target of 1 dB after
1 s is met on average, but it is missed by single estimates at 25 dB-Hz on
E1-B, E1-C, the L5 pilot and L5 data (in 2 to 5 of 20 channels) and at
30 dB-Hz on E1-C and the L5 pilot (one channel each, 1.06 dB off). GPS C/A
meets it in this run but not in every run (see below). Before the sums were
made to grow over their first ``2^a`` epochs, the same seeds gave 0.70,
0.70, 0.96 and 0.77 dB at 25 dB-Hz on E1-B, E1-C, the L5 pilot and L5 data,
and 0.37 dB on GPS C/A. At 30 dB-Hz the worst L5 pilot estimate went from
1.00 to 1.06 dB, and E1-C missed in one channel before and after.

The Verilator run of the same tests (``make test-verilator``) draws other
noise. There ``lock_cn0_stats`` stops at its first failed cell, GPS C/A at
25 dB-Hz with 0.53 dB RMS and 18 of 20 within 1 dB. ``lock_cn0`` and
``lock_cn0_presync`` check one estimate per cell. They pass in
``make test-sim``, and in the Verilator run the L5 data estimate at
25 dB-Hz is off by -2.25 dB and -1.06 dB. Before the change to the sums it
was off by -2.06 dB in ``lock_cn0``, and ``lock_cn0_presync`` passed.

Where the spread comes from
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/lock/cn0_spread.py`` gives the spread to first order. With ``R`` the
signal-to-noise ratio of one epoch (0.32 at 25 dB-Hz on 1 ms, 1.26 on 4 ms)
and ``M`` the effective number of epochs in the sums, the relative variance
of ``S / N`` is ``((2R + 1) + (1 + R)^2) / (R^2 M)`` for the half product
and ``((2R + 0.5) + R^2) / (R^2 M)`` for the consecutive product. The first
part comes from the signal sum (signal times noise, then noise times noise),
the second from the noise sum. The half product is ``|p|^2 - |h - g|^2``, so
the noise sum enters twice and carries half of the variance at 25 dB-Hz.
Adjacent consecutive products share one prompt, which doubles their signal
times noise part.

.. list-table::
   :header-rows: 1

   * - Kind at 25 dB-Hz
     - Leaky from zero (``M``)
     - Growing, then leaky (``M``)
     - Bound
   * - GPS C/A, consecutive product
     - 0.50 dB (927)
     - 0.48 dB (1,000)
     - not worked out
   * - E1-B or E1-C, half product
     - 0.66 dB (232)
     - 0.64 dB (250)
     - 0.56 dB
   * - L5 pilot or data, half product
     - 0.83 dB (927)
     - 0.80 dB (1,000)
     - 0.77 dB

A leaky sum that starts at zero weights the early epochs less and so holds
about 930 epochs of 1,000 at 1 s. The sums therefore grow without a leak for
their first ``2^a`` epochs, which gains the last 7 % of variance that the
second can give. The log table adds at most about 0.08 dB and 0.03 dB RMS,
and the known mean of the noise-times-noise products is already zero, so
neither is worth changing.

The bound is the Cramer-Rao bound for any unbiased estimator that sees only
``|p|^2`` and ``|h - g|^2`` of each epoch, which is all that an estimator
without bit sync, secondary sync or a carrier phase held across epochs can
use on a component whose sign may change every epoch. Even at the bound an
estimate at 25 dB-Hz is more than 1 dB off in about 1 in 14 channels on E1
and 1 in 5 on L5, so no such estimator meets the target there for every
channel. Ours is within 0.03 dB of the bound on L5 and 0.08 dB on E1.
Closing that gap needs the spread of ``|p|^2`` as well as its mean, that is
sums of ``|p|^4`` and a square root. A gain beyond the bound needs a carrier
phase that stays put over many epochs, which a channel under the FLL does
not give, so we did not build either.
