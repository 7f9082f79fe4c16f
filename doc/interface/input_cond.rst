Input conditioning
------------------

Each band has its own conditioning chain. The raw 4-bit sample taken on the
strobe passes DC removal, pulse blanking, the two notch filters (full build
only) and re-quantization by a programmable gain, and leaves as a 4-bit
sample for the sample bus. AGC statistics are gathered from the raw sample
beside the chain. The chain is pipelined, so a sample leaves a fixed number
of cycles after its strobe: if the strobe is high in cycle ``s``, the
conditioned sample is valid in cycle ``s + 14`` in the full build and
``s + 6`` in the compact build, which has no notch filters. Every strobe
gives exactly one output, whatever the strobe spacing.

After reset every enable is off and the gain is unity, so the chain passes
the raw sample through unchanged.

Arithmetic
~~~~~~~~~~

``x`` is the raw ``I`` or ``Q`` value (-8 to 7). The two components are
processed alike with their own state, except where a step combines them.
``>>>`` is an arithmetic shift, that is a division rounded towards minus
infinity.

DC removal keeps an estimate ``dc`` per component, a 22-bit signed value with
LSB 2^-16 of a raw LSB. For sample ``n``, with ``k`` = ``DC_SHIFT``:

* ``e(n) = x(n) * 2^16 - dc(n)`` (``dc`` taken as zero while ``DC_EN`` is
  clear)
* ``d(n) = e(n) >>> 12``, the DC-free sample with LSB 1/16 (range -240 to
  240)
* ``dc(n+1) = dc(n) + (e(n) >>> k)`` while ``DC_EN`` is set. The estimate
  is held at zero while it is clear.

This is a first-order high-pass with a time constant of about ``2^k``
samples and a corner near ``fs / (2 pi 2^k)``, for example 1.9 kHz at
48 Msps for ``k = 12``. The estimate never leaves the
range of ``x * 2^16``. The estimate used by sample ``n`` includes the update
of sample ``n - 1`` when the strobes are at least two cycles apart. For
strobes in consecutive cycles the second sample uses the estimate from
before the first one's update, and its update replaces the first one's.
In a longer run each sample does the same with the sample before it.
For example, after strobes in cycles ``s`` and ``s + 1`` with samples ``x1``
and ``x2`` the estimate is ``E0 + ((x2 * 2^16 - E0) >>> k)``, where ``E0`` is
the estimate before the strobe in ``s``. The update of ``x1`` is lost.

Pulse blanking works on ``d`` of both components:

* magnitude ``m(n) = |dI(n)| + |dQ(n)|``, LSB 1/16
* power ``p(n) = dI(n)^2 + dQ(n)^2``, LSB 1/256, and the window power
  ``P(n) = p(n) + p(n-1) + ... + p(n-7)`` over the last eight samples
  (samples before reset count as zero)
* trigger ``t(n) = (MAG_EN and m(n) > BLANK_MAG) or (POW_EN and P(n) > BLANK_POW)``.

With ``h`` the hold-off count (zero after reset), sample ``n`` is blanked
when either enable is set and ``t(n)`` or ``h > 0``. Then ``h`` becomes
``BLANK_HOLD`` if ``t(n)``, else ``h - 1`` if ``h > 0``. So a trigger blanks
its own sample and the next ``BLANK_HOLD`` samples, and a trigger during the
hold-off starts it again. While both enables are clear, ``h`` is zero and
nothing is blanked. A blanked sample has ``dI = dQ = 0`` and increments
``BLANK_COUNT``. The window power is always taken from the samples before
blanking.

The notch filters sit between blanking and re-quantization and are
described in `Notch filters`_. While both are unlocked they pass ``d`` on
unchanged.

Re-quantization multiplies by ``G`` = ``GAIN`` (LSB 1/16) and rounds half
up: ``y = clamp((d * G + 128) >>> 8, -8, 7)``. ``G = 16`` gives back the raw
sample when DC removal is off.

AGC statistics
~~~~~~~~~~~~~~

The statistics count the raw magnitudes ``|x|`` of both components. Each
sample adds one count for ``I`` and one for ``Q`` to histogram bin
``min(|x|, 7)``, and adds to ``AGC_ABOVE`` the number of components with
``|x| >= AGC_THRESH``. A window is ``AGC_WINDOW`` samples long. At the end
of a window the histogram and the above count, including the last sample,
are copied to the read registers, ``AGC_SEQ`` increments and the working
counts restart from zero. The fraction of components above the threshold is
``AGC_ABOVE / (2 AGC_WINDOW)``. ``AGC_WINDOW = 0`` stops the statistics.
A write to ``AGC_WINDOW`` or ``AGC_THRESH`` restarts the current window. The
read registers keep the last finished window.

Registers
~~~~~~~~~

The L1 block is at 0x01000 and the L5 block at 0x01800. Each unit decodes
address bits [10:2]. Writing a read-only register answers SLVERR and
changes nothing, and so does any access to an offset not in the table.
Fields not listed read as zero.

.. list-table::
   :header-rows: 1
   :widths: 9 16 8 9 58

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CTRL``
     - RW
     - 0
     - [0] ``DC_EN``, [1] ``MAG_EN`` magnitude blanking, [2] ``POW_EN``
       power blanking
   * - 0x04
     - ``DC_SHIFT``
     - RW
     - 12
     - [3:0] ``k``, corner of the DC high-pass
   * - 0x08
     - ``GAIN``
     - RW
     - 16
     - [7:0] ``G``, LSB 1/16
   * - 0x10
     - ``BLANK_MAG``
     - RW
     - 0
     - [10:0] magnitude threshold, LSB 1/16
   * - 0x14
     - ``BLANK_POW``
     - RW
     - 0
     - [22:0] window power threshold, LSB 1/256
   * - 0x18
     - ``BLANK_HOLD``
     - RW
     - 0
     - [15:0] hold-off in samples
   * - 0x1C
     - ``BLANK_COUNT``
     - RW
     - 0
     - Blanked samples, saturating at 2^32 - 1. A write of any value clears
       it (see below for the samples in the chain).
   * - 0x20
     - ``AGC_WINDOW``
     - RW
     - 0
     - [23:0] window length in samples
   * - 0x24
     - ``AGC_THRESH``
     - RW
     - 0
     - [3:0] magnitude threshold
   * - 0x28
     - ``AGC_SEQ``
     - RO
     - 0
     - Finished windows, wraps at 2^32
   * - 0x2C
     - ``AGC_ABOVE``
     - RO
     - 0
     - [24:0] components at or above the threshold in the last window
   * - 0x30 + 4b
     - ``AGC_HIST[b]``
     - RO
     - 0
     - [24:0] count of bin ``b`` (0 to 7) in the last window
   * - 0x50, 0x54
     - ``DC_EST_I``, ``DC_EST_Q``
     - RO
     - 0
     - ``dc`` of ``I`` and ``Q``, sign-extended, LSB 2^-16

An access is answered in the cycle after the request, with ``rsp.ready``
high for one cycle. This holds for the notch filter registers too.

Register writes and reset in traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write takes effect at the clock edge that ends its request cycle ``r``,
the cycle before its response. It applies to every step of a sample whose
strobe comes in cycle ``r`` or later. A sample already in the chain may see
the old value in one step and the new value in a later one. A read returns
the state after every sample whose strobe came in cycle ``r - 5`` or
earlier.

The steps that count are timed from the strobe in cycle ``s``. The AGC
statistics take the sample in cycle ``s + 1`` and blanking counts it in
cycle ``s + 4``. Re-quantization takes the gain in cycle ``s + 5``, or
``s + 13`` with the notch filters. So after a clear of ``BLANK_COUNT`` with ``r <= s + 4``
the count includes sample ``s`` if it is blanked (it then reads 1), while a
clear with ``r > s + 4`` comes after that sample. A write to
``AGC_WINDOW`` or ``AGC_THRESH`` with ``r = s + 1`` restarts the window in
place of counting sample ``s``, which is then counted in neither window.

Reset clears every register to its reset value and all state (DC
estimates, window power, hold-off, counters and the AGC registers). Samples
in the chain are lost and give no output. The first strobe after reset
gives an output 14 cycles later (6 in the compact build). A strobe at the
clock edge on which the internal reset is released is lost, because the
chain is still in reset at that edge. The notch filters return to their
reset state as well.

.. include:: notch.rst
