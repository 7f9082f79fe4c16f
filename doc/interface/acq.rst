Acquisition engine
------------------

The acquisition engine searches a snapshot of the L1 band for one code at a
time. A capture mixes the conditioned L1 stream down by the programmed L1 IF,
resamples it to 2.046 Msps (two samples per chip) and stores up to 40,960
complex 4-bit samples in the snapshot RAM. A search then replays the
snapshot once per Doppler bin and block of 512 code phases. Each of 512
lanes correlates the Doppler-wiped snapshot with the replica at its own
half-chip delay and adds the power of every coherent interval into its
noncoherent sum. The engine keeps the largest cell (the peak), the largest
cell of the peak's bin more than one chip away from it (the second peak), and
tests their ratio.

A capture and a search are started by ``CTRL``. A capture takes 20 ms of
signal at full length, and a full GPS C/A search of 2,046 cells, 21 bins
and ten 1 ms noncoherent sums takes about 1.7 million cycles (4.5 ms).

Registers
~~~~~~~~~

The region starts at 0x03000. Configuration registers can be written only
while the engine is idle. A write during a capture or a search, or of a
value outside the listed range, answers SLVERR and changes nothing. Reads
are answered in every state. The answer comes in the first cycle after the
engine takes the access, in the third for ``SNAP_DATA`` and in the ninth for
``LANE_DATA``.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 12 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``CTRL``
     - W1S
     - 0
     - [0] ``CAPTURE``, [1] ``SEARCH``, [2] ``ABORT``; reads return zero
   * - 0x004
     - ``STATUS``
     - RO
     - 0
     - [1:0] state (0 idle, 1 capture, 2 search), [4] ``DONE``, [5]
       ``PASS``, [6] ``SNAP_VALID``, [7] ``ABORTED``
   * - 0x008
     - ``CAP_LEN``
     - RW
     - 10,230
     - [13:0] snapshot length in words of four samples, 1 to 10,240
   * - 0x00C
     - ``RATE``
     - RW
     - 183,072,981
     - Resampler rate, snapshot samples per input sample, LSB 2^-32, at
       least 2^27
   * - 0x010
     - ``CAP_SHIFT``
     - RW
     - 5
     - [3:0] re-quantization shift
   * - 0x014, 0x018
     - ``CAP_INDEX``
     - RO
     - 0
     - Sample index of the first input sample of the last capture, low and
       high word
   * - 0x01C
     - ``SNAP_ADDR``
     - RW
     - 0
     - [13:0] snapshot word of the next ``SNAP_DATA`` access, 0 to 10,239
   * - 0x020
     - ``SNAP_DATA``
     - RW
     - \-
     - Snapshot word at ``SNAP_ADDR``. Every access increments
       ``SNAP_ADDR``, from 10,239 to 0. A write sets ``SNAP_VALID``. SLVERR
       while the engine is not idle
   * - 0x030
     - ``CODE_LEN``
     - RW
     - 1,023
     - [13:0] code length ``L`` in chips, 8 to 16,383
   * - 0x034
     - ``CODE_CFG``
     - RW
     - 0
     - [1:0] source (1 LFSR, 2 memory), [4] BOC(1,1), [20:16]
       ``STAGES_A``, [28:24] ``STAGES_B``
   * - 0x038
     - ``CODE_TAPS``
     - RW
     - 0
     - [15:0] ``TAPS_A``, [31:16] ``TAPS_B``
   * - 0x03C
     - ``CODE_INIT``
     - RW
     - 0
     - [15:0] ``INIT_A``, [31:16] ``INIT_B``
   * - 0x040
     - ``CODE_SHORT``
     - RW
     - 0
     - [13:0] ``SHORT_LEN_A`` (0: no short cycle)
   * - 0x044
     - ``CODE_MEM``
     - RW
     - 0
     - [13:0] ``MEM_BASE``, code RAM word of chip 0
   * - 0x050
     - ``COH_LEN``
     - RW
     - 2,046
     - [15:0] coherent length ``C`` in snapshot samples, 1,024 to 40,960
   * - 0x054
     - ``NC_COUNT``
     - RW
     - 1
     - [7:0] coherent intervals per noncoherent sum ``K``, 1 to 255
   * - 0x058
     - ``DOPP_START``
     - RW
     - 0
     - Frequency of bin 0, 32-bit signed, LSB 2^-32 cycles per snapshot
       sample
   * - 0x05C
     - ``DOPP_STEP``
     - RW
     - 0
     - Bin spacing, 32-bit signed, same LSB
   * - 0x060
     - ``DOPP_COUNT``
     - RW
     - 1
     - [7:0] number of bins ``B``, 1 to 255
   * - 0x064
     - ``SQ_SHIFT``
     - RW
     - 0
     - [3:0] shift of the coherent sums before squaring
   * - 0x068
     - ``RATIO``
     - RW
     - 32
     - [7:0] pass threshold of peak over second peak, LSB 1/16
   * - 0x080
     - ``PEAK``
     - RO
     - 0
     - Noncoherent sum of the peak cell
   * - 0x084
     - ``PEAK_CELL``
     - RO
     - 0
     - [14:0] code phase of the peak in half chips
   * - 0x088
     - ``PEAK_BIN``
     - RO
     - 0
     - [7:0] Doppler bin of the peak
   * - 0x08C
     - ``PEAK_FREQ``
     - RO
     - 0
     - Frequency word of the peak's bin
   * - 0x090
     - ``SECOND``
     - RO
     - 0
     - Noncoherent sum of the second peak
   * - 0x094
     - ``SECOND_CELL``
     - RO
     - 0
     - [14:0] code phase of the second peak in half chips
   * - 0x098
     - ``SEARCH_CYCLES``
     - RO
     - 0
     - Cycles taken by the last finished search
   * - 0x09C
     - ``LANE_DATA``
     - RO
     - \-
     - Noncoherent sum of one lane after a search (see below). SLVERR while
       the engine is not idle

Commands
~~~~~~~~

A ``CTRL`` write with ``CAPTURE`` starts a capture. With ``SEARCH`` it
starts a search of the snapshot, and with both it starts a capture followed
at once by a search. A write with ``ABORT`` stops whatever runs and ignores
the other bits. A write that sets ``CAPTURE`` or ``SEARCH`` answers SLVERR
and starts nothing when:

* the engine is not idle,
* ``SEARCH`` is set without ``CAPTURE`` while ``SNAP_VALID`` is clear,
* ``SEARCH`` is set and ``C K`` exceeds ``4 CAP_LEN``, or the source is not
  1 or 2, or an LFSR source has ``STAGES_A`` or ``STAGES_B`` outside 1 to
  16, or a memory source has ``L mod 32`` from 1 to 15.

An accepted command clears ``DONE`` and ``ABORTED``. A capture also clears
``SNAP_VALID``. When the command finishes (the capture of a capture alone,
else the search) the engine returns to idle, sets ``DONE`` and raises the
``ACQ_DONE`` interrupt bit.

Capture
~~~~~~~

The capture takes the L1 samples of the sample bus, after input
conditioning. Input sample ``m = 0`` is the first sample that reaches the
engine after the ``CTRL`` write is accepted, and ``CAP_INDEX`` is its
sample index. ``IF_L1``, ``RATE``, ``CAP_SHIFT`` and ``CAP_LEN`` are read
when the command is accepted.

Each input sample ``x(m) = I + jQ`` is mixed by a 48-bit phase ``phi``, with
``phi(0) = 0`` and ``phi(m + 1) = phi(m) + IF_L1`` modulo 2^48. With ``k =
phi(m)[47:43]`` and the wipe-off table ``c(k)``, ``s(k)`` of the tracking
channels, the mixed sample is ``Im = I c(k) + Q s(k)``, ``Qm = Q c(k) - I
s(k)``, so a signal at the IF is brought to zero frequency.

The resampler keeps a complex sum ``a`` (zero at the start) and a 32-bit
phase ``rho`` (zero at the start). For every input sample, ``a`` adds the
mixed sample and ``rho`` adds ``RATE``. When that addition carries out of
32 bits, ``a`` (including this sample) is re-quantized into the next
snapshot sample and set to zero. Re-quantization of each of ``I`` and ``Q``
is ``y = clamp((a + r) >>> CAP_SHIFT, -8, 7)`` with ``r = 2^(CAP_SHIFT - 1)``
for a nonzero shift and ``r = 0`` otherwise. The first snapshot sample
therefore holds input samples 0 to ``ceil(2^32 / RATE) - 1``. The reset
value of ``RATE`` is 2^32 x 2.046 / 48, for 48 Msps input.

Snapshot sample ``j`` is stored in word ``floor(j / 4)``, with ``I`` in bits
``[8 (j mod 4) + 7 : 8 (j mod 4) + 4]`` and ``Q`` in the four bits below.
The capture ends with the write of word ``CAP_LEN - 1``. It then sets
``SNAP_VALID``, and the rest of the input is ignored.

Search arithmetic
~~~~~~~~~~~~~~~~~

A search covers ``N = 2 L`` cells, cell ``c`` being the code phase ``c / 2``
chips at snapshot sample 0, in ``Q = ceil(N / 512)`` blocks, and ``B`` bins.
It runs bin by bin, and within a bin block by block. The pass of bin ``b``
and block ``q`` computes cells ``512 q`` to ``512 q + 511`` in lanes 0 to
511. Lanes whose cell is ``N`` or more compute the cell ``c mod N`` but do
not take part in the peak search.

The replica at half chip ``h`` (0 to ``N - 1``) is ``r(h) = +1`` when the
bit ``b(h)`` is 0 and ``-1`` when it is 1, with ``b(h)`` the code bit of chip
``floor(h / 2)``, exclusive-ORed with ``h mod 2`` when BOC(1,1) is on.
Code bits follow the code source rules of the tracking channels, with chip
0 of the LFSR pair at ``INIT_A``, ``INIT_B`` and a short-cycle count of zero.

Bin ``b`` has the frequency word ``f(b) = DOPP_START + b DOPP_STEP`` modulo
2^32. Every pass starts its carrier phase at zero, ``theta(n) = n f(b)``
modulo 2^32, and wipes snapshot sample ``n = I + jQ`` with ``k =
theta(n)[31:27]`` into ``Iw = I c(k) + Q s(k)``, ``Qw = Q c(k) - I s(k)``
(each -112 to 112).

The noncoherent sum of cell ``c`` in bin ``b`` is formed over the intervals
``i = 0`` to ``K - 1``:

* ``X(i) = sum r((c + n) mod N) (Iw(n) + j Qw(n))`` over ``n = i C`` to
  ``(i + 1) C - 1``, exact in 24 bits because ``112 x 40,960 < 2^23``,
* ``I' = clamp(Re X(i) >>> SQ_SHIFT, -32768, 32767)`` and likewise ``Q'``,
* ``P(i) = I'^2 + Q'^2``, at most 2^31,
* ``S(c) = min(P(0) + ... + P(K - 1), 2^32 - 1)``.

Peak, second peak and ratio test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The peak is the cell with the largest ``S`` over all bins. Of equal values
the first in search order (lowest bin, then lowest cell) wins. The cyclic
distance of cells ``c`` and ``c'`` is ``min(|c - c'|, N - |c - c'|)``. The
second peak is the cell of the peak's bin with the largest ``S`` at a cyclic
distance of more than 2 from the peak, that is more than one chip, and of
equal values the lowest cell wins. For example with ``N = 2,046`` and the
peak at cell 1 the cells 2,045, 0, 2 and 3 are excluded, and cell 2,044 is a
candidate.

``PEAK`` to ``SECOND_CELL`` are written together when the search finishes,
with ``PEAK_FREQ = f(PEAK_BIN)``. ``PASS`` is set when ``16 PEAK > RATIO
SECOND``, computed exactly. A search in which every cell is zero therefore
reports cell 0 of bin 0 as the peak, cell 3 as the second peak and ``PASS``
clear.

Lane readout
~~~~~~~~~~~~

After a search the lanes hold the sums ``S`` of its last pass, which are of
bin ``B - 1`` and block ``Q - 1``. ``LANE_DATA`` reads them in lane order,
starting at lane 0 after each finished search and advancing by one lane per
read, from lane 511 back to lane 0. Lanes whose cell is ``N`` or more read
the sum of cell ``c mod N`` of that bin. A search with ``N <= 512`` and
``B = 1`` therefore leaves every cell of the search readable. After an abort
or reset the values are undefined.

Search timing
~~~~~~~~~~~~~

Passes run back to back, one snapshot sample per cycle, so a search takes
``B Q K C`` cycles plus a fixed part. The fixed part holds the 512 cycles in
which the replica is loaded before the first pass and the 512 cycles in which
the sums of the last interval leave the lanes. ``SEARCH_CYCLES`` counts the
cycles from the one after the ``CTRL`` write is accepted (or after the
capture's last word is written) up to the cycle before ``DONE`` reads as set.
For an LFSR code it is exactly ``B Q K C + 1,039``. A memory code first reads
its first two code RAM words, which adds 6 cycles when the code RAM grants
each read at once and the arbitration wait otherwise. The full GPS C/A
search above therefore takes ``21 x 4 x 10 x 2,046 + 1,039 = 1,719,679``
cycles, or 4.48 ms at 384 MHz.

A memory code is read through the acquisition port of the code RAM, one
word every 64 cycles, sharing the port with the correlator banks and the
host window as the code RAM section describes. The engine keeps one read
ahead, so a word must be granted within 32 cycles of its request, which the
round-robin arbitration always meets.

Abort and reset
~~~~~~~~~~~~~~~

``ABORT`` is the soft reset of the engine. It stops a capture or a search
within a few cycles and returns the engine to idle with ``ABORTED`` set and
``DONE`` clear, without the ``ACQ_DONE`` interrupt. An aborted capture
leaves ``SNAP_VALID`` clear, the snapshot undefined and ``CAP_INDEX`` at the
index of its own first sample, if one had arrived. An aborted search
leaves the snapshot, ``SNAP_VALID``, ``CAP_INDEX`` and every result
register as they were before it. The configuration is kept. ``ABORT``
while idle changes nothing. A new command is accepted in the first cycle
after the abort's response.

A block reset does the same to a capture or search in flight and also
returns every register to its reset value, with ``SNAP_VALID`` clear and
the snapshot undefined.

Register access during a capture or search
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Configuration registers read their programmed values. ``STATUS`` shows the
running state with ``DONE`` clear. ``CAP_INDEX`` reads the index of the
capture in flight once its first sample has arrived, and the result
registers, ``SEARCH_CYCLES`` and ``PASS`` keep the values of the last
finished search until the running one finishes. ``SNAP_DATA`` and
``LANE_DATA`` answer SLVERR, as does every write other than an ``ABORT``.
