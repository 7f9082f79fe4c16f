Acquisition engine
==================

The acquisition engine (``lgn_acq``) finds the code phase and Doppler of one
signal in a stored snapshot of the L1 band. Its work is split into a capture
that runs at the input sample rate and a search that replays the snapshot
one sample per cycle through 512 lanes. Both use the one port of the
snapshot RAM, which the engine's state hands to the capture, the search or
the host window.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``lgn_acq``
     - Snapshot RAM and its port selection, and the connections below
   * - ``lgn_acq_regs``
     - Registers, command state, results, snapshot window and lane readout
   * - ``lgn_acq_capture``
     - IF mixer, rate NCO, accumulate-and-dump filter, re-quantizer and
       word packing
   * - ``lgn_acq_search``
     - Pass sequencer, snapshot reads, Doppler NCO and wipe-off, and the
       schedule of the dump chain and the ring
   * - ``lgn_acq_replica``
     - The bank's ``lgn_code_gen`` stepped one half chip per cycle, its two
       saved positions and the code RAM reads of memory codes
   * - ``lgn_acq_lanes``
     - Broadcast tree, replica shift register and its two copies, and the
       coherent sums, dump registers and ring of all lanes
   * - ``lgn_acq_power``
     - Squarer and ring head adder
   * - ``lgn_acq_peak``
     - Peak and second peak of each bin, best bin, ratio test
   * - ``lgn_acq_pkg``
     - Widths, configuration and pipeline records

Capture
-------

The engine takes the L1 sample of the sample bus on the cycle the bus loads
it (slot 0), registered once in the core, so a capture sees one sample per
eight cycles. Its pipeline has one step per cycle and needs no particular
spacing, which lets the unit testbench feed a sample in every cycle. The
mixer NCO is 48 bits wide like the channel NCOs, and the mixer reuses the
channels' wipe-off table. Mixing comes before the accumulate-and-dump
filter because the filter is a boxcar of about 23.5 input samples with nulls
at multiples of 2.046 MHz. A GPS C/A signal at an IF of 2.046 MHz would
otherwise vanish from the snapshot.

The filter sum is 16 bits. At the lowest allowed ``RATE`` of 2^27 it adds
at most 32 mixed samples of magnitude 112 or less, so it never overflows.
Four re-quantized samples fill a word, and at 2.046 Msps the RAM sees one
write every 750 cycles or so.

Search pipeline
---------------

A pass has ``K C`` samples, and the sequencer issues one per cycle. We count
cycles from the issue of a sample in the sequencer (cycle ``u``):

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - ``u``
     - Counters, flags of the sample (last of an interval, save and
       restore of the replica), snapshot read when the sample is the
       first of its word, Doppler phase, replica bit from the generator
   * - ``u + 1``
     - Sample select from the read word, table lookup
   * - ``u + 2``
     - Wipe-off products into the tree root register
   * - ``u + 3``
     - Eight branch copies of the root
   * - ``u + 4``
     - 64 group copies, one per eight lanes
   * - ``u + 5``
     - The lanes add the sample. The replica bit of cycle ``u`` enters the
       shift register, through a five-stage delay line

Every lane control (valid, last, dump shift, ring shift, save and
restore) travels with the sample through the same registers, so every load
of the 512-lane broadcast sits behind its own register and no lane ever
sees a control out of step with its data. The branch and group registers
are equal copies, which synthesis would join, so their block carries the
``keep`` attribute and ``make synth`` checks that all 72 remain. A group
register drives eight lanes. The data fan-out of a group register is eight adders per bit, and
each control bit drives the enables of eight lanes' registers, which
synthesis buffers within the cycle.

Replica without reloading
-------------------------

Lane ``k`` reads stage ``511 - k`` of the replica shift register, so in the
pass of block ``q`` the generator is 512 half chips ahead of lane 0. At the
start of a search the generator runs 512 cycles from chip 0 to load the
register. After that a pass needs no load time. At sample 512 of block
``q`` the shift register holds exactly the replica that block ``q + 1``
needs at its sample 0, and the generator is at the position that block
``q + 1`` needs next. We copy both at that sample (the register into its
``next`` copy in every lane, the generator state into a saved position)
and restore both with the last sample of the pass. The replica of block 0 is
copied the same way at sample 0 of the first pass and restored when a bin
ends. The price is two more flops per lane, and in return a pass costs
exactly ``K C`` cycles. LFSR codes need no jump-ahead, because the
generator never has to start at a chip other than 0.

For a memory code the generator keeps the current and next code RAM words.
A saved position may be taken while the read of its next word is still in
flight, and then the returning word is written into the saved position
too. A restore starts a new read epoch, and words from the old epoch are
dropped when they return.

Lanes, squarer and ring
-----------------------

Every lane holds a complex coherent sum of 24 bits per component, a
complex dump register of the same width, one noncoherent sum of 32 bits and
three replica bits, 131 flops in all and 67,072 for the 512 lanes. The
coherent width follows from the input: a wiped sample is at most 112 in
magnitude (a 4-bit sample times a table value of at most 7, on two
products), and an interval is at most 40,960 samples, so a sum stays below
4,587,520, inside 24 signed bits. The lanes need no reset. The last
sample of an interval leaves a zero sum behind, and the first cycle of the
priming at the start of a search ends an empty interval in every lane, which
clears whatever an abort or a reset left there. The first interval of a
pass replaces the ring value instead of adding to it. Keeping the
interval's end at the register inputs, behind the adder, keeps the
high-fanout control off the adder path.

At the end of an interval every lane copies its sum into its dump register.
The dump registers then shift one lane per cycle towards lane 0 for 512
cycles, where one shared squarer forms ``I'^2 + Q'^2`` in three stages. The
noncoherent sums form a ring that rotates in step, three cycles behind, and
the head adder puts each lane's new sum in at the tail. After 512 rotations
every sum is back in its own lane. One squarer in place of 1,024 costs
the 24,576 dump flops instead of 1,024 multipliers. It needs an interval of
at least 512 samples, and we ask for 1,024.

The ring keeps the final sums of the last pass after a search, and a
``LANE_DATA`` read rotates it by one, so firmware can see every cell of a
small search and the testbench can check every lane.

Peak and second peak
--------------------

On the last interval of a pass the new sums leave the head adder in cell
order, and a bin's cells arrive in order from its first block to its last.
The second peak is the largest cell more than two cells (one chip) from the
peak, cyclically, so it can be found in one pass over the stream without
storing the bin. Beside the running peak we keep the three previous cells
and the largest cell so far up to three cells back, counted three ways
(from cell 0, from cell 1 and from cell 2). When a cell becomes the new
peak at cell ``c``, its second peak is the largest cell up to ``c - 3``,
taken from cell ``c + 3 - N`` on when ``c`` is within three cells of the end
so that the cells just after the wrap are left out. After that, only a cell
from ``p + 3`` to ``p + N - 3`` can replace the second peak. For example with
``N = 2,046`` and a peak at cell 2,044 the second peak comes from cells 1 to
2,041. Strict comparisons keep the earliest cell among equal values, as the
specification requires. Every comparison is made in the cycle the cell
arrives, and the bin result competes with the best bin in the next cycle.

The ratio test multiplies the second peak by the 8-bit ratio and compares
it with sixteen times the peak, so no division is needed.

Timing and size
---------------

``make synth`` of the full build with the engine, run on the RTL of commit
a436df1 (the lanes were then generate blocks of the same logic as today's
loops), met 384 MHz at the slow corner with no failing endpoint. The worst slack in the engine was +114.6 ps,
on the lane adders from the replica bit to the dump register, and the
estimate of the layout met the clock with 4 ps to spare. The full build had
1,348,989 cells, 347,321 of them registers, and an area of 273,877 µm².

Budget
------

The search time is ``B Q K C`` cycles plus 1,039. A full GPS C/A search
(2,046 cells in four blocks, 21 bins, ten 1 ms intervals) takes 1,719,679
cycles, that is 4.48 ms at 384 MHz, as measured by the ``acq_full_ca``
unit test of ``make test``.
