Correlator bank
===============

A correlator bank (``lgn_corr_bank``) runs eight channels on one datapath.
The sample bus holds a sample for eight cycles, and in slot ``s`` the bank
reads channel ``s`` from its context, advances it by one sample and writes
it back before slot ``s`` comes round again. Every pipeline stage holds a
different channel, so the bank takes a new channel in every cycle and no
arithmetic is shared between the slots of one sample.

The bank is built from these modules:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Contents
   * - ``lgn_corr_bank``
     - Context, stage 0, write-back, commands, code generator state,
       status and the handover capture
   * - ``lgn_bank_stage1``
     - Stage 1: start and update decisions, code generators, replica taps,
       wipe-off and the sums of the secondary index
   * - ``lgn_bank_stage2``
     - Stage 2: epoch crossing, replica shift, secondary index, tap signs
       and the measurement shadows
   * - ``lgn_bank_cfg``
     - Configuration of the eight channels and the configuration port
   * - ``lgn_nco``
     - Carrier and code NCO arithmetic of a pass, the aiding folds and
       updates, and the carrier-to-code aiding product
   * - ``lgn_code_gen``
     - LFSR pair and memory-word walk of one component at the VE chip
       (two instances)
   * - ``lgn_replica``
     - VE entry, the entry one eighth ahead, tap selection and the epoch
       markers ahead of the prompt
   * - ``lgn_wipe_table``
     - 32-entry sine and cosine table
   * - ``lgn_corr_acc``
     - Accumulators of the eight channels and the dump register
   * - ``lgn_bank_pending``
     - Pending NCO updates, host corrections and aiding commands
   * - ``lgn_bank_fetch``
     - Code RAM requests and responses
   * - ``lgn_bank_pkg``
     - Context records, the pass registers between the stages, the register
       layout of the configuration words, the replica fill at a start and
       the modulo add of the secondary index

Configuration
-------------

Each bank keeps the configuration of its eight channels in flops, 311 bits
per channel, in the layout of ``chan_cfg_t``. Channel control writes and
reads it one register word at a time, and writes a channel only while it is
idle, so no pass of the channel is in flight when a word changes. A pass
reads its channel's configuration once, in stage 0 beside the NCO state,
and carries it down the pipeline in the stage registers, so the later
stages read a register rather than a slot multiplexer. The command, the
code RAM requests and the configuration port read the store directly.

Pass pipeline
-------------

The sample bus, slot counter and measurement flag are registered once at
the bank input, so a pass reads slot ``s`` in the cycle after the bus
showed it. We call that cycle ``r``. Stages 0 to 3 form the pass proper
and write back the whole context in one edge at the end of stage 3, so the
status outputs always show one consistent sample. Stages 4 to 7 compute the
code frequency of the next sample and write it at the end of cycle
``r + 7``, one cycle before the slot is read again.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 0
     - Read the NCO state, and the pending update's words and aiding
       terms of the slot. Low 20 bits of ``theta + f``, ``phi + fc``,
       ``T + Rt`` and ``A + Ra``. Carry-save form of ``F + R = T + Rt - A -
       Ra``. Next chip index.
   * - 1
     - High 28 bits of ``theta + f`` and ``phi + fc``, bits 20 to 36 of
       ``T + Rt`` and ``A + Ra``, phase wrap and the number of eighth-chip
       steps (0 to 2). Low 28 bits of the replacement frequencies,
       ``(carr_freq << 10) + A + Ra`` and ``(carr_freq << 10) + (freq <<
       10)`` for an update and ``F + R + (freq << 10)`` for a move of the
       aiding term. Start decision (64-bit
       compare with ``START_INDEX``), update decision (64-bit compare of
       ``apply_index - 1``, formed when the update arrives, with ``n``) and
       the update's aiding state against ``ON`` of ``n + 1``. Code
       generators, live VE entry and the entry one eighth ahead, five tap
       entries per component, wipe-off.
   * - 2
     - Top 21 bits of ``T + Rt`` and ``A + Ra``, high 30 bits of the
       replacement frequencies, and the 33-bit replacement rates. Pick the
       frequency, rate and aiding terms of ``n + 1`` (hold, update, aiding
       move or plain advance), step the cycle count and chip. Epoch
       crossing at the prompt, replica shift, secondary index, tap signs,
       measurement shadow, low 18 bits of ``f - IF``.
   * - 3
     - Write back the context. Read, add and saturate the twelve
       accumulators, and on an epoch crossing register the dump and clear
       them, and answer an armed capture. High 31 bits of ``f - IF``.
   * - 4
     - Eighteen products of ``f - IF`` (three pieces of 17, 17 and 15 bits)
       by the six nibbles of ``CODE_RATIO``.
   * - 5
     - Three partial products, each a six-operand add.
   * - 6
     - Low 40 bits of ``(CODE_FREQ << 30) + product``, and the high 38
       bits without the carry out of the low ones.
   * - 7
     - Add that carry to the high bits, which gives ``fc`` of the next
       sample. Write it to the context.

The code frequency of sample ``n + 1`` needs ``f(n + 1)`` through the
aiding product, and that chain is longer than a sample period would allow
before ``phi`` is needed. We therefore compute ``fc(n + 1)`` during the
pass of sample ``n``, from the frequency that the pass writes back, and
keep it in the context. The same holds for an NCO update: an update due at
sample ``m`` is applied by the pass of sample ``m - 1``, which writes the
new ``F(m)``, ``R(m)`` and ``CODE_FREQ`` and the matching ``fc(m)``.

A bank synthesized on its own (``make synth TOP=bank``) meets the 2,604 ps
clock with 50 ps of uncertainty at the slow corner with a worst setup
slack of +44.1 ps, in the next sample index formed in stage 1, and has
91,813 cells, 24,633 of them registers. Synthesis trades its spare time
for area, so this figure moves by tens of picoseconds with small changes
elsewhere in the bank (+121.2 ps one revision earlier).

The stages are sized for the 2,604 ps period at the slow corner: 20-bit
adds and two carry-save levels behind the slot multiplexer in stage 0, one
carry-save level and at most 28 bits of carry chain in stage 1, 30 bits
ahead of the replacement multiplexer in stage 2, 31 bits in stage 3, 17 x
4 multiplies in stage 4, six-operand 41-bit adds in stage
5, four-operand 42-bit and 38-bit adds in stage 6 and a two-bit carry
added to 38 bits in stage 7, ahead of the context write. The eighth-chip
step count is the top three bits of ``fc`` plus the carry into bit 45 of
``phi + fc``, so it needs no subtraction after the sum.

Aiding
------

The carrier context holds the totals ``T = F + A`` and ``Rt = R + Ra``
(33 bits, so that it never wraps) beside ``ON``, ``A`` and ``Ra``, rather
than the loop terms ``F`` and ``R``. The phase then needs ``T`` alone, as
before aiding, and the plain advance is ``T + Rt`` and ``A + Ra``. The loop
terms are never needed on their own. Switching aiding on or off leaves
``T`` and ``Rt`` as they are and only writes ``ON``, ``A`` and ``Ra``, so
the folds of the specification cost nothing. Two cases replace ``T``:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Case
     - ``T(n + 1)``
     - ``Rt(n + 1)``
   * - Update
     - ``(carr_freq << 10) + A(n + 1)``
     - ``carr_rate + Ra(n + 1)``
   * - Move of the aiding term (on to on)
     - ``T + Rt - A - Ra + (freq << 10)``
     - ``Rt - Ra + rate``

``A(n + 1)`` is the new term when the pass takes an aiding command, and
``A + Ra`` otherwise. Both update sums are formed and stage 2 picks one,
so the command does not sit ahead of the adders. Stage 0 reduces the four
context operands of the move to two in carry-save form, stage 1 adds the
third operand with one more carry-save level and the low 28 bits, and
stage 2 adds the high 30 bits.

Stage 1 reads the pending update and aiding command through the slot
multiplexer for its decisions, but the sums take their words from
registers loaded in stage 0. An update or aiding command written in the
cycle of that read is passed on to the register, so both reads give the
same words, which an assertion checks. With the words taken through the
multiplexer in stage 1, the update's sum missed the clock by 156 ps. The replacement is picked in
stage 2 from registers, ahead of the low piece of ``f - IF``, so the code
frequency of ``n + 1`` follows the replaced ``f(n + 1)`` within the same
pass and the fc chain keeps its eight cycles. An update and an aiding
command in the same pass give the update's sum with the new aiding term.

An aiding command waits in ``lgn_bank_pending`` like a host correction,
and stage 1 of the channel's next pass takes it. Stage 1 also compares the
pending update's aiding state with ``ON`` of ``n + 1`` (the command's
``on`` when the pass takes one). A mismatch takes the update without
applying its loop terms and code word, but its secondary corrections go
on to stage 2 as usual. That drop is counted at the write-back, so a discarded pass
counts nothing. The bank has one stale pulse output, and an update dropped
on arrival can coincide with one dropped by a pass. The second pulse is
then owed and sent in a later cycle.

Carrier continuity
------------------

The carrier phase and frequency of a channel must stay continuous across
every change of loop mode, integration time or gain. In the bank that means
the carrier context is only ever advanced after a start, never rewritten. Three assertions in
``lgn_corr_bank`` check this for every slot in every cycle, whatever the
channel's state:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Rule
   * - ``CarrPhaseA``
     - The 80-bit phase ``{cycles, theta}`` changes only at the write-back
       of a pass, by exactly ``f = T >>> 10`` of the state that the pass
       read, sign-extended, and at a start, which sets it to zero.
   * - ``CarrFreqA``
     - A write-back that applies no update writes ``T + Rt`` as the new
       ``T`` and keeps ``Rt``, also when the pass folds aiding on or off. When
       aiding is on before and after the pass, the loop terms ``T - A`` and
       ``Rt - Ra`` follow the same rule instead, so a move of the aiding
       term steps ``T`` by the change of the term and nothing else.
   * - ``CarrFreqHeldA``
     - Outside a write-back and a start, ``T``, ``Rt``, ``ON``, ``A`` and
       ``Ra`` keep their values.

The state that a write-back replaces is the state its pass read in stage
0, because a start kills the passes in flight and passes of one slot are
eight cycles apart. Each slot keeps its state, start and write-back of the
previous cycle in registers of its own, and the checks compare every
cycle's state with them, using direct 80-bit and 58-bit sums rather than
the split adds of ``lgn_nco``. The registers replace ``$past`` and
``$stable`` of the combinational start and write-back signals, which the
second simulator sampled differently and flagged at every start. An applied update (``s3.due``)
sets ``T`` and ``Rt`` anew, so ``CarrFreqA`` leaves it out, and the loop
keeps its frequency continuous by the words it sends. The assertions run
in every test that contains a bank.

Handover capture
----------------

The bank holds one armed capture (slot and generation), because channel
control has at most one outstanding. Stage 1 marks the passes of the armed
slot, and the first marked pass that crosses a prompt epoch answers at its
write-back with the written-back state of ``n + 1``: the epoch count and
secondary indices of ``ctx_next``, and ``f`` and the total rate of the NCO
state. ``n + 1`` is formed in stage 1 beside the start compare, so the
answer register needs no 64-bit increment. A start or stop of the armed
channel kills that write-back in the same cycle as it cancels the capture,
so a capture is never both answered and cancelled. A refusal or a cancel
answers from the command register, one cycle after it.

Replica
-------

The VE entry is not stored. Stage 1 forms it from the code generator's
bit of the current chip and the BOC half of ``phi[47:45]``. The context
holds the 32 eighth-chip entries behind it, each with the data bit, the
pilot bit, an epoch-start marker (the entry is eighth 0 of chip 0) and a
first-half marker (its chip is below ``floor(CODE_LEN / 2)``). The five
taps of a component are entries ``0``, ``D - d``, ``D``, ``D + d`` and
``2D``. A step of one eighth shifts the live entry in, and a step of two
shifts in the live entry and the entry one eighth ahead, whose bit comes
from the next chip when ``phi[47:45]`` is 7. The prompt passes an epoch
start when the marker of entry ``D - 1`` is set, or on a double step also
that of entry ``D - 2`` (the entry ahead when ``D`` is 1). The half-epoch
prompts accumulate while the prompt entry carries the first-half marker.

A start fills the 32 stored entries for the positions behind the start
position. Their code bits are zero, so the taps read ``+1`` there, and
their markers are exact, so the first whole epoch ends on the right
sample even when the start is close to an epoch boundary.

Context
-------

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Field
     - Bits
     - Notes
   * - State, generation, start late, primed, partial
     - 9
     - ``primed`` is set by the first armed pass, see below
   * - Start index
     - 64
     -
   * - ``theta``, ``cycles``, ``T``, ``Rt``, ``ON``, ``A``, ``Ra``
     - 262
     - Totals of the loop and aiding terms, see aiding
   * - ``CODE_FREQ``, ``phi``, chip, VE epoch
     - 126
     -
   * - Prompt epoch count
     - 16
     - Starts at -1 or 0
   * - Replica entries
     - 128
     - 32 entries of 4 bits
   * - Secondary index, sync flag and a waiting host correction
     - 44
     - Both components
   * - Code frequency of the next sample ``fc``
     - 48
     - Written in stage 7
   * - Code generator state
     - 156
     - Per component 32 + 32 + 14 bits: ``{A, B}`` and A's counter, or
       the current word, the next word and the next word's index
   * - Secondary bit
     - 2
     -
   * - Accumulators
     - 576
     - Twelve taps, 24-bit I and Q
   * - Pending NCO update
     - 216
     -
   * - Pending aiding command
     - 74
     -
   * - Pending host correction
     - 22
     -
   * - Code RAM flags
     - 24
     - Need, busy, discard and loaded, per component and kind

   * - Configuration
     - 311
     - Written only while the channel is idle

That is about 2,080 bits per channel and 16,600 per bank. The pipeline
registers, the measurement shadows and the request path come on top.

Commands and starts
-------------------

The bank registers ``cmd_i``, and in the next cycle writes the channel's
context and discards the passes of that channel in flight, in all stages.
With a command on the port in cycle ``t``, the passes read in cycles
``t - 2`` to ``t + 1`` are discarded and the pass read in ``t + 2`` sees
the new state. A stop therefore never produces a dump after it, and a
write-back of an older pass never lands on a restarted channel. The bank
takes the generation of every start and stop from the command, also for a
stop of an idle channel.

An armed channel is read in its slot like a running one. Its first pass
computes ``fc`` of the start sample and sets ``primed``. The channel
starts on the first pass that finds it primed, with every memory-code
word and secondary word of its components loaded, and with the sample
index at or past ``START_INDEX``. The start command must therefore be on
the port no later than the cycle before the bus shows the channel's slot
of sample ``START_INDEX - 1``. A start that misses this starts one sample
later, or when its words have arrived, and is flagged late.

A ``SEC_CORRECT`` command is held per component in ``lgn_bank_pending``
until the next pass of the running channel, which moves it into the
context. The context keeps it until the pass that crosses a prompt epoch
boundary, which adds it together with the increment and any update
correction of the same pass. The secondary word of the new index is then
read during the following epoch, like after any increment.

NCO updates
-----------

An update is checked against the channel's generation and state in the
cycle after it arrives and dropped with ``update_stale_o`` if it does not
match. Otherwise it replaces the channel's pending update. The pass of
sample ``n`` takes a pending update with ``apply_index <= n + 1``. It
applies it to the state of sample ``n + 1`` when its aiding state matches
(see aiding) and raises ``update_late_o`` when ``apply_index <= n``.

An update for sample ``m`` is on time when it is on the bank's port no
later than the cycle in which the bus shows the channel's slot of sample
``m - 1``. That is eight cycles before the slot of sample ``m`` itself.
With the usual ``m = n_e + 80``, the dump leaves the bank four cycles
after the read of ``n_e``, so the loop has 79 sample periods less five
cycles, 627 cycles, from the dump to the bank port, minus the latency of
the paths between them.

Code RAM
--------

Each memory component holds its current and its next word. When the VE
tap enters the next word, that word becomes the current one and the bank
asks for the word after it. A secondary word is read after every change
of the secondary index, that is once per epoch and after a correction.
Requests of the bank's 16 components are served round robin, one
outstanding read per component and kind, with one staging cycle between
the pick and the request register. The tag names the slot,
component and kind (current word, next word, secondary word), and a
response for a request made before a start or stop of its channel is
discarded.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Case
     - Reads and time (computed, worst case)
   * - Refills at 0.25 chips per sample (the limit)
     - 16 per bank in 1,024 cycles, one per component and word
   * - All 16 components ask at once, ten requesters on the code RAM
     - last grant within about 180 cycles, then 3 cycles to data
   * - Time a word lasts at 0.25 chips per sample
     - 1,024 cycles
   * - All eight channels of a bank started at once, memory codes with
       secondary codes on both components
     - 48 reads, all loaded within about 530 cycles (66 samples)

A refill that has not arrived when its word is needed, and a dump whose
secondary word has not arrived, would make the bank use an old word. Both
are checked by assertions. The first cannot happen within the demand
above. The second needs the secondary index to be set at least about 530
cycles before the end of the epoch. Host corrections wait for the epoch
boundary, so they always leave a whole epoch, and the loop's corrections at
``n_e + 80`` meet it for any primary code.

Unit test
---------

The testbench ``dv/bank/tb_corr_bank.sv`` drives one bank (bank 1) with a
sample bus of random 4-bit samples, commands, updates and a code RAM model
with a three-cycle latency and random grant delays. A behavioural channel
model (``dv/bank/bank_model_pkg.sv``), written from the channel section of
the interface specification with integer arithmetic, runs the same samples
and predicts every dump, the status after every pass, every shadow and
every event pulse. The testbench compares them all in the cycle they
appear. The tests are listed in ``dv/tests/bank.list`` and
``dv/tests/bank.vlist``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Case
   * - ``bank_lfsr_ca``
     - GPS C/A-style LFSR pair, 127-chip epochs
   * - ``bank_mem_boc_sec``
     - Memory codes with BOC(1,1) on both components and secondary codes
       of 4 and 25 bits, L5 band
   * - ``bank_eight_channels``
     - Eight channels with different sources, bands, spacings (``d = D``
       and ``D = 16`` included), ratios and short cycles
   * - ``bank_eight_channels_loop``
     - Eight channels with an update after every dump and measurement
       latches
   * - ``bank_start_chip``
     - Starts at chips 57 and 40 with LFSR start states computed as
       firmware does, and a short cycle
   * - ``bank_restart``
     - Stop in mid-epoch, restart under a new generation, start while
       running, and starts again while the code RAM reads of the previous
       start are in flight
   * - ``bank_restart_stages``
     - Stops and restarts at every cycle offset around the slot's read,
       with updates in flight
   * - ``bank_update_exact``
     - Updates at ``n_e + 80`` with secondary corrections
   * - ``bank_update_late``
     - Updates whose sample has passed, and one due on the sample it
       arrives in
   * - ``bank_update_stale``
     - Updates with an old generation, for an idle channel, computed under
       aiding while it is off (dropped by its pass), replaced before due,
       and for another bank
   * - ``bank_two_steps``
     - Code rates of about 0.213 and 0.234 chips per sample (two
       eighth-chip steps) with ``d = D = 1``
   * - ``bank_meas_latch``
     - Measurement latches on an armed, a running and a stopped channel
   * - ``bank_start_late``
     - Start index already passed, and start commands one cycle either
       side of the deadline
   * - ``bank_sec_correct``
     - ``SEC_CORRECT`` commands, also in the same sample as an update
       correction
   * - ``bank_sec_correct_edge``
     - A ``SEC_CORRECT`` taken on each of the last 80 samples of an epoch,
       one per epoch, with 100-bit secondary codes and every code RAM read
       granted after 100 cycles, as on a loaded code RAM
   * - ``bank_sec_len_one``
     - Memory codes with secondary lengths of one, which read no secondary
       word, and host corrections that only set the sync flag
   * - ``bank_saturation``
     - Constant input on all-zero and all-one codes, so that taps saturate
       in both directions
   * - ``bank_stop_at_dump``
     - A stop that cuts the write-back of an epoch's last sample (no dump)
       and one a cycle later (dump)
   * - ``bank_index_carry``
     - Sample indices across 2^32, with an update and a start on 2^32
   * - ``bank_skipped_samples``
     - Samples whose last four slots, or all slots, are cut off, with loop
       updates and measurement latches on four channels
   * - ``bank_aid_fold``
     - Aiding switched on, moved, off, off again and on in mid-epoch on a
       28.8 kHz Doppler with rates up to 300,000 LSB, with the total
       frequency checked to move only by its rate except at the move
   * - ``bank_aid_stale``
     - Aiding commands of another generation, for an idle and an armed
       channel, two before one pass (the second wins), on both sides of
       the read cycle, and one discarded by a stop
   * - ``bank_aid_update_drop``
     - Aiding changed between a dump and its update at ``n_e + 80``, so
       that updates are dropped on enable and disable but not on a move,
       with corrections on every update, which the dropped ones still
       apply, and stale updates on arrival in the cycles of the drops
   * - ``bank_aid_with_update``
     - Aiding commands taken by the pass that applies an update, in every
       fold case, with updates computed under the new and the old aiding
       state and carrying corrections, and a capture answered by such a
       pass
   * - ``bank_capture``
     - Captures armed in mid-epoch, with aiding on, by the pass that ends
       an epoch, one cycle too late for it, and with a host correction
       waiting for the boundary
   * - ``bank_capture_stop``
     - Captures cut by a stop, a restart, a start while running and a stop
       that discards the write-back of the epoch's last sample, and one
       answered a cycle before a stop
   * - ``bank_capture_idle``
     - Captures of an idle channel, an armed one, one of another
       generation and one for another bank, then one of a running channel
