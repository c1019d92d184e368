Micro-architecture
==================

The block is built from the units below, connected only by elastic channels
(valid/stop protocol of Synchronous Elastic Systems, the elastic channel
protocol section). Every unit output channel leaves through ``mt_eb``, a
capacity-two elastic buffer with registered stop, so no combinational path
crosses a unit boundary. A receiver drives the stop of an incoming channel
from its own registers alone, never from the channel's valid or data, so no
path runs from a unit input to a unit output (``make synth`` counts them). Field layouts
of every channel are in ``rtl/include/mt_params.vh`` (``*_LSB`` and ``*_W``
localparams).

.. code-block:: text

    s_axis ──► mt_sbuf ──(sample words)──► mt_rec ──► mt_det ──┐
               slot arrays ◄──────────(LLR accesses)───────────┘
               │  ▲  ▲
               │  │  └──(LLR blocks, hard decisions)── mt_lseq, mt_shf, mt_cnu, mt_synd
               │  └──(hard-decision reads)── mt_out ──► m_axis
               │                               ▲  │
               │          (rebuilt packets)    │  ▼ (collected beats)
               │                               mt_oec (group contexts, sums)
    APB ──► mt_reg ──► mt_sched (slot table, dispatch, kill) ◄──► det, decoder, out, rec
             └──► mt_oec (open, rebuild, kill)
    mt_sched ──(training go)──► mt_lms (statistics, update) ──► mt_reg (landing)
                                 └──(sample and decision reads)──► mt_sbuf
    s_axis_enc ──► mt_enc (group parity) ──► m_axis_enc

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - mt_reg
     - APB registers, parameter sets, job queue with lookup by tag, tag
       bookkeeping (queued, bound, held, reserved), abort search, completion
       record FIFO, counters, interrupt
   * - mt_sbuf
     - sample input and framing, slot arrays, port arbitration
   * - mt_rec
     - erasure-window gating of sample words per slot, recovery job build
   * - mt_det
     - 16 windowed max-log-MAP engines
   * - mt_sched
     - slot table, dispatch, caps, completion, kill
   * - mt_lseq, mt_shf, mt_cnu, mt_synd
     - decoder: control and scoreboard, posterior and check memories with
       the cyclic shifter, check node array, syndrome and CRC
   * - mt_out
     - per-slot completion table, delivery order, output stream, records
   * - mt_oec
     - outer erasure code read path: four group contexts with their sums,
       collection, rebuild, check and rebuilt packets
   * - mt_enc
     - write-path encoder, with the write groups of the outer code
   * - mt_lms
     - noise-predictor adaptation: training queue, statistics, adaptation
       state, update and publish
   * - mt_top
     - connections only

Control channels
----------------

.. list-table::
   :header-rows: 1

   * - channel
     - from, to
     - payload and rule
   * - grant
     - sched, sbuf
     - a FREE slot that the next sector will fill. sched keeps at most one
       grant outstanding and marks the slot FILLING when it sends it.
   * - sector event
     - sbuf, sched
     - kind START with slot, tag and the active normal parameter set sampled
       at the start beat, then kind FILLED with the length status and a
       killed flag. Every START is followed by exactly one FILLED.
   * - binding
     - sbuf, reg
     - tag of every start beat accepted on ``s_axis``, sent from the edge
       that accepts it, also while the beat waits for a slot. reg looks the
       tag up in the job queue on arrival and keeps the answer in a buffer of
       ``NUM_SLOTS`` + 2 bound sectors, in order of acceptance. A full
       channel takes ``s_axis_tready`` low.
   * - lookup
     - sched, reg
     - tag and slot of a START, answered from the oldest bound sector
   * - command
     - reg, sched
     - one ordered stream of lookup answers (JOB with flags, or UNKNOWN),
       aborts of bound tags and releases of held slots, so an abort is always
       behind the job of its tag. Fields that a kind does not use are zero.
   * - kill
     - sched, sbuf, det, lseq, out
     - slot whose work is abandoned. A unit holding the slot's token answers
       once with killed set; a unit without it drops the kill.
   * - det go, det done
     - sched, det
     - slot, pass, detector parameters; done with slot and killed
   * - dec go, dec done
     - sched, lseq
     - slot, pass, budget, final, offset; done with converged, counted
       iterations, unsatisfied count, CRC result, killed
   * - completion
     - sched, out
     - slot, tag, sequence number, status, counts, in-order, held, has data
   * - released
     - out, sched
     - slot whose packet has left, or whose status-only packet has left,
       with an aborted flag when the packet ended ABORTED
   * - record
     - out, reg
     - one per packet that leaves, also used by reg to free the tag
   * - queued abort
     - reg, out
     - tag of a job aborted in the queue, sent as a slotless status-only
       packet. reg offers the channel's ``mt_eb`` the aborted job with the
       lowest queue place and keeps that offer from the first cycle of a
       retry until the buffer takes it, since an ABORT of a lower place
       would change the choice. The job's place, and its count in STATUS,
       are freed on that edge.
   * - output abort
     - reg, out
     - tag of an ABORT, a register pulse in the cycle after the edge that
       decides the write (see Abort at the output)
   * - recovery command, recovery job
     - reg, rec, sched
     - held tag, new tag, erasure windows and recovery set; job to sched
   * - collection
     - out, oec
     - every beat of a GOOD member packet as it transfers on ``m_axis``,
       with first, last, cut, group number and index
   * - rebuilt completion, rebuilt beats
     - oec, out
     - tag and status of a rebuild, then its 264 beats, or a marker beat
       after a kill

Parameter set bus
-----------------

mt_reg drives each active parameter set as one registered bus of
``PSET_W`` bits, and the sector event and the detector go carry the same
layout. Fields hold the register values as written, and a zero cap or budget
is raised to one where it is used.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 6i + 5 to 6i
     - tap h_i, i = 0 to 4
   * - 30 + 10j + 4 to 30 + 10j
     - p1 of predictor set j, j = 0 to 7
   * - 30 + 10j + 9 to 30 + 10j + 5
     - p2 of predictor set j
   * - 112 to 110
     - DSHIFT
   * - 115 to 113
     - ASHIFT
   * - 119 to 116
     - OSHIFT
   * - 123 to 120
     - OSCALE
   * - 125 to 124
     - reader mode
   * - 126 + 6i + 5 to 126 + 6i
     - reader 1's tap h_i
   * - 156 + 10j + 9 to 156 + 10j
     - reader 1's predictor set j, packed as above
   * - 238 to 236
     - reader 1's DSHIFT
   * - 241 to 239
     - OFFSET
   * - 244 to 242
     - PASS_CAP
   * - 250 to 245
     - ITER_CAP
   * - 256 to 251
     - BUDGET

Bits 238 to 0 are the detector's fields, which every detector go carries.

Slot table
----------

mt_sched owns one entry per slot: state (FREE, FILLING, WAIT_DET, IN_DET,
WAIT_DEC, IN_DEC, DONE, HELD, TRAIN), tag, sequence number, pass, iterations
used, killed bit, in-order and hold flags, recovery flag, the parameter shadow
and the adaptation version that came with it.
Exactly one unit owns a slot at a time, and a slot returns to FREE only
after every unit that worked on it has answered. A recovery job takes the
next sequence number when RECOVER is accepted, for the oldest-first choice at
the detector and decoder, without using it up. It never counts as live for
in-order delivery, and its completion carries the sequence number current when
it completes, so mt_out orders it by completion time. A killed slot that is
waiting completes as ABORTED at once, and any answer for a killed slot
completes it as ABORTED. A slot in TRAIN has no packet left and ignores
kills (see Noise-predictor adaptation).

A release from mt_out with the train bit set moves the slot from DONE to
TRAIN instead of FREE, once no kill for it is pending or in flight. Entering
TRAIN clears the killed bit and the bound flag, so the slot no longer answers
to its tag, and an ABORT that reaches mt_sched for it has no effect. The
release's readers, MU and epoch are queued in release order with the slot,
and the go to mt_lms leaves when the head slot has entered TRAIN, with the
two readers' targets from the shadow. The done of mt_lms moves the slot to
FREE. A slot in TRAIN never completes and shows as busy in STATUS.
Every completion carries the shadow's version and reader mode and the
normal flag, which is set for a job bound at a start beat. A recovery job
has version 0 and the normal flag clear.

Abort at the output
-------------------

An ABORT reaches ``mt_out`` on two paths. The output abort comes straight
from ``mt_reg`` in the cycle before the write takes effect, and in that
cycle ``mt_out`` loads no beat of any packet. On the access edge it cuts the
packet of the tag unless its last beat has been loaded, marks every
completion of the tag in its table as killed, and kills a completion of the
tag that arrives on that edge. The beat on offer is therefore the last one
before the cut, and a completion whose first beat has not been offered
becomes one status-only ABORTED beat. The kill from ``mt_sched``, which
follows the command stream a few cycles later, still ends the detector and
decoder work. ``mt_sched`` can send a completion with its own status up to
two cycles after the access edge, and its kill of that completion reaches
``mt_out`` two cycles later. ``mt_out`` therefore keeps the tag for five
cycles after the output abort and kills every completion of the tag that
reaches its table in that time, before the completion can start. Both paths
end the packet of the tag as ABORTED, and ``mt_out`` sends one record per
packet.

A packet cut by the output abort can leave, and its release reach
``mt_sched``, before the abort command does. The release then carries the
aborted flag, so the slot is freed and never held, and the record has the
held flag clear. The slot table matches an abort command by the bound tag,
and a later job of the same tag comes behind the abort in the command
stream, so the late abort never reaches a sector that took the freed slot.
A bound checker asserts it.

Slot arrays
-----------

mt_sbuf holds three arrays per slot. The sample and LLR arrays have 8 banks
of one-port macros. Lane group g (32 lanes) of block c of slot s is the word
at address s * 144 + c of bank (g + c) mod 8. The hard-decision array has one
256-bit word per information block at address s * 132 + c.

.. list-table::
   :header-rows: 1

   * - port
     - requester
     - request, response
   * - sample read
     - det
     - slot, bank enables, one block index per bank; response with one
       448-bit word per bank, reader 0's 32 lanes in bits 223 to 0 and
       reader 1's above them (7 bits a lane: bit 6 erasure flag, bits 5:0
       sample), in bank order
   * - det LLR read
     - det
     - as sample read; 192-bit words (6 bits a lane)
   * - det LLR write
     - det
     - slot, bank enables, block per bank, data per bank
   * - dec LLR read
     - lseq
     - as det LLR read, all banks at one block
   * - dec LLR write
     - lseq
     - as det LLR write
   * - hard-decision write
     - lseq
     - slot, block, 256 bits
   * - hard-decision read
     - out
     - slot, block; response 256 bits
   * - training sample read
     - lms
     - slot, block, lane group; response the one 448-bit word
   * - training hard-decision read
     - lms
     - slot, block; response 256 bits

Reads return in request order, and a requester must never stop a response
channel, because it issues a request only when it has room for the
response. mt_sbuf queues every request behind a registered stop and keeps
the order of accesses to each word, so a read sees every write accepted at
its ports in an earlier cycle, whichever requester sent it. A unit that has
had all its writes accepted can therefore answer done. The detector has priority, the sample input
yields to it through a small buffer, the decoder takes the remaining cycles
and mt_out reads the hard-decision array whenever the decoder does not write
it.

The training reads of mt_lms come last. A training sample read takes its
bank only in a cycle in which neither the detector nor the input wants that
bank, and a training hard-decision read takes the array only when no
decoder write and no delivery read is queued. Both are issued only with a
free place in a response buffer of two words, so mt_lms may stop its
responses without holding an array. The slot in training takes no writes,
so these reads need no place in the order of the other accesses.

Because every other requester can use its array in every cycle, the wait of
a training read is bounded only by the traffic that the units generate, and
a detector that read every bank in every cycle would hold it for as long as
it read. The
bounds below count the cycles from the transfer of a request to its response
when mt_lms keeps one request open, and the sample buffer testbench checks
them.

.. list-table::
   :header-rows: 1

   * - read
     - bound (cycles)
     - traffic that makes it up
   * - training sample read
     - 24
     - 20 detector reads in a row at the start of a pass (12 start
       accesses and 8 more before the first period starts), 1 cycle for
       the input word of the same bank, 3 cycles of latency
   * - training hard-decision read
     - 142
     - 2 queued delivery reads, an unload of 132 words, 4 delivery reads
       that refill its buffer, 1 cycle of its reads every two cycles, 3
       cycles of latency

Later in a pass the detector reads for 4 cycles a 64-cycle period, so a
training sample read then takes at most 8 cycles. The decoder unloads once
an invocation, and a load of 144 blocks separates two unloads. The
hard-decision bound assumes that mt_out never reads the slot that the
decoder unloads, which holds because the two units never own one slot.

Word layouts: in a sample or LLR word, lane i of the group (bit 32g + i of
the block) is at bits W i + W - 1 to W i for a field width W. In a
hard-decision word, bit l is lane l of the block.

Decoder cluster
---------------

mt_lseq takes the go and the kill, steps the phases and answers done, over
four modules: mt_lseq_rd issues one circulant a cycle from the code tables and
keeps the hazard scoreboard, mt_lseq_wr runs the write phase, mt_lseq_pf
prefetches the check state of the next layers from the one-port store and
has finalized state written back, and mt_lseq_ul sends the LLR requests,
unloads and keeps the credits of its queues. mt_shf reads the posterior of the
column, rotates it by the relative shift into the layer's orientation and
hands it to mt_cnu, which forms Q with R_old, pushes it into the Q buffer and
updates the running minima. After a layer's last column the state is
finalized and the write phase forms R_new and P_new, which mt_shf writes back
in the layer's orientation. mt_synd checks the parity of every layer read,
records the hard decisions that a write changes, counts the unsatisfied checks
of a sweep and computes the CRC of a hard-decision unload.

Reads of the next layer overlap the writes of the current one. A
pending-write bit per block stalls a read until the block's write can no
longer be overtaken, and the bit is cleared one cycle before the write
reaches the memory, or when the write is dropped. Sweep reads set no bits,
and the scoreboard is empty at every load. When an invocation stops
(converged or killed), the layer being read still reads to its end and its
writes are dropped, because a layer cut short is never finalized and its
bits would never clear.

The four units are joined by the channels below. Each leaves its sender
through ``mt_eb``, whose main register is the sender's output register. No
consumer in the cluster ever stalls, because every stage has a fixed latency
and the memories cannot hold a read. The stop of every channel in the table
is therefore tied low at the consumer, and the checkers assert that it stays
low. A unit that joins several channels (mt_cnu joins the read tags, the
posterior and the check signs) receives their words in the same cycle.

.. list-table::
   :header-rows: 1

   * - channel
     - from
     - to
     - carries
     - consumer can stall
   * - shift command
     - mt_lseq
     - mt_shf
     - load flag, shift, LLR word of a load
     - no
   * - posterior
     - mt_shf
     - mt_cnu, mt_lseq
     - rotated posterior of a read or a load
     - no
   * - hard decisions
     - mt_shf
     - mt_synd
     - signs of the rotated posterior
     - no
   * - check signs
     - mt_shf
     - mt_cnu
     - signs of the previous Q of the circulant
     - no
   * - read tags
     - mt_lseq
     - mt_cnu
     - position, first, last, state slot (the bit that flips at every
       layer issued), first iteration
     - no
   * - state load
     - mt_lseq
     - mt_cnu
     - state slot that takes the check magnitude store's read data
     - no
   * - write command
     - mt_lseq
     - mt_cnu
     - position and state slot of a Q buffer read
     - no
   * - Q signs
     - mt_cnu
     - mt_shf
     - signs of Q, for the check sign store
     - no
   * - finalized state
     - mt_cnu
     - mt_shf
     - compressed check state of a finished layer
     - no
   * - updated posterior
     - mt_cnu
     - mt_shf
     - P_new of a layer write
     - no
   * - flips
     - mt_cnu
     - mt_synd
     - hard decisions changed by a layer write
     - no
   * - syndrome control
     - mt_lseq
     - mt_synd
     - start, or first, last, sweep, parity set and end of sweep of a read
     - no
   * - write tags
     - mt_lseq
     - mt_synd
     - parity set, last write of an iteration
     - no
   * - CRC input
     - mt_lseq
     - mt_synd
     - hard decisions of a hard-decision unload, and a flag on the code's
       last information block, whose last 32 bits hold the CRC in both codes
     - no
   * - verdict
     - mt_synd
     - mt_lseq
     - convergence of an iteration
     - no
   * - sweep count
     - mt_synd
     - mt_lseq
     - unsatisfied checks of a sweep
     - no
   * - CRC result
     - mt_synd
     - mt_lseq
     - CRC match of the dataword
     - no

The memories of mt_shf are driven across the boundary by ports rather than
channels, and each port is registered in the unit that drives it. mt_lseq
registers the read enables and addresses of the posterior memory and the
check sign store, the write addresses of both, the load flag of a posterior
write, and the read enable and address of the check magnitude store. The
write data and write enables come from the valid and data of the updated
posterior, Q signs and finalized state channels. The magnitude store's read
data leaves through the macro's own output register, and the offset is
registered in mt_lseq at the go.

A read or a load takes the following stages from its issue (s0). The
write phase of a layer starts at w0, when its writer issues a position.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - s1
     - posterior and check sign read ports
   * - s2
     - shift command at mt_shf, coarse rotation
   * - s3
     - fine rotation
   * - s4
     - posterior, check signs and tags at mt_cnu, mt_synd and the unload, Q
       formed, load written to the posterior memory
   * - s5
     - running minima, Q buffer and check sign store written, layer
       finalized
   * - s6
     - finalized state written to the check magnitude store
   * - w1
     - Q buffer read port
   * - w2
     - P_new formed, pending-write bit cleared
   * - w3
     - P_new written to the posterior memory, flips at mt_synd
   * - w5
     - verdict of an iteration's last write at mt_lseq

The pending-write bit is cleared at w2, one cycle before the write reaches the
memory. A read issued in the next cycle reaches the memory one cycle after
its issue, so it still sees the write. mt_lseq_wr holds the writes of an
iteration until the verdict of the previous one has arrived.

The prefetch registers its request on the one-port store, and the check
state arrives at mt_cnu two cycles after the request. A finalized layer takes
the port in the cycle after its finalize, so the prefetch issues no request
in the cycle of a finalize. A read may issue from the cycle after the store
is read for its slot, and it reaches mt_cnu at s4, three cycles after the
state.

No unit of the cluster (mt_lseq, mt_shf, mt_cnu, mt_synd, mt_dec_queue) has a
path from an input other than its reset to an output, which ``make synth``
checks for each of them.

Two-reader joint detection
--------------------------

The second reader changes the sample path, the parameters and the detector's
branch metric. The LLR array, the decoder, the slot table and the output are
those of release 1.0, and a sector still arrives every 7,373 cycles.

mt_sbuf packs both readers' samples and flags of 32 lanes into one 448-bit
sample word, reader 0 in the low half exactly as in release 1.0. Both
readers are stored for every sector, whatever its mode, with the release 1.0
addressing, banking and access schedule, and the input still writes one word
per four beats. mt_rec gates each reader's half of a word with the windows
whose reader mask names that reader.

mt_reg holds reader 1's target, predictors and DSHIFT and the reader mode in
a block of eight registers for each of the four parameter sets, and APPLY
copies a staging block with the rest of its set on one edge. It decodes
EW_READERS into a two-bit mask per window, one bit a reader, and the
recovery command carries the masks as they stand at RECOVER. The parameter
set bus carries the new fields below the decoder's, so the shadow that
mt_sched takes at the start beat and the detector fields of every detector
go (bits 238 to 0) hold the mode and reader 1's parameters of the sector.

Each detector engine keeps a sample buffer and a history of the two older
samples per reader. mt_det_bm holds one ``mt_det_distance`` per reader, which
forms the release 1.0 squared noise distance of every branch from that
reader's samples, target and predictors. A sixth stage shifts each distance
by its reader's DSHIFT, zeroes it where that reader's sample is erased or
the mode leaves the reader out, and adds the two. A seventh stage adds the
a-priori term as before. The mode is decoded once per pass into a register
of the readers in use, and mode 3 decodes as reader 0 alone. The branch
metric is 15 bits (the joint maximum is 11,906), the state metrics stay at
18 bits, and the branch-metric latency grows from 6 to 7 cycles, which the
pass absorbs: a pass takes 2,478 to 2,494 cycles in every mode
(``make test-det``).

Engine clock gates
------------------

Each ``mt_det_engine`` holds one clock gate, ``u_clock_gate``, an instance of
the wrapper ``mt_clk_gate`` in ``rtl/common`` at its clock input. Every
register and macro of the engine runs on the gated clock ``engine_clk``,
including the local copies of the sequencer controls and pass parameters, the
units' own copies of them and the alpha store. The rest of ``mt_det``
(sequencer, fetch, write, elastic buffers, parameter register) runs on the
free-running clock. The wrapper latches its enable while the clock is low and
ANDs the clock with the latched value, so the enable in one cycle opens or
closes the gate at the edge that ends that cycle. Its test enable is tied to
0, because the block has no scan. Under ``MT_USE_MACROS`` it is the
platform's integrated clock-gate cell, otherwise a behavioural latch.

The enable of engine e is a register of ``mt_det`` (``clock_en_q`` in
``g_engine[e]``), one per engine and kept apart in synthesis, which drives the
gate with no logic between them. Its next value is

   go accepted or ENGINE_CLOCKS_ON or not (idle next and engine empty next)

where idle next means that the sequencer is in its idle state after the coming
edge. An engine is empty when no valid bit is set in its pipelines (the local
control copies, the branch-metric and issue stages, the recursions' inputs,
the alpha-store write, the LLR unit and its delay line, and the sub-window
done), and the engine reports this for the present cycle (``empty``) and for
the next cycle if no input is issued to it in this one (``empty_next``). The
second leaves out the engine's inputs, so no path runs through the engine from
an input to the enable. This is safe because the sequencer issues engine
inputs only in its run state, when idle next is false and the enable stays
set. With ENGINE_CLOCKS_ON at 0 the gate of an engine is therefore closed at
every edge that ends a cycle in which the detector is idle and the engine is
empty, and open at every other edge.

Two margins hold at the start of a pass. The first gated edge is the one
after the go, and it loads the engine's copies of the pass parameters from
the parameter register, which the go edge loaded. The first engine input is
valid no earlier than two edges after the go. Every copy of a pass parameter
sees a gated edge after the value last changed and before its first use.

After a kill the detector passes through its abort state and the done, and
the enable stays set until the detector is idle and the engine has drained.
An aborted pass therefore empties inside its own gated time, and nothing of it
reaches the next pass.

The enable registers reset to 1, so every gate is open while reset is
asserted and every engine register sees clock edges during reset, also when
the reset is released without ever having had a falling edge in simulation.
The enables clear at the first edge after reset at which the detector is
idle, so the first go finds the gates closed and opens them.

Results do not change by a bit with the gates, and every latency and the pass
length stay as they are.

Outer erasure code
------------------

The write path keeps the outer code in ``mt_enc`` and the read path in
``mt_oec``, which sits beside ``mt_out``. The code and the arithmetic are
those of the algorithm specification. Products use ``mt_gf_mul``, a
combinational GF(2^8) multiplier, and the per-group constants come from the
log and antilog tables of ``mt_gf_tables.vh``, which
``scripts/gen_gf_tables.py`` writes. The inverse of a constant x is
antilog(255 - log x), so no divide or loop is needed.

Write groups
~~~~~~~~~~~~

``mt_enc`` counts good payloads after the length check of its input stage and
holds ``s_axis_enc_tready`` low from the TLAST of the G-th one until the last
parity payload of the group has entered the CRC and parity engine. Two write
accumulators of 528 words of 64 bits sit behind ``mt_ram_1r1w``. As each beat
of a data codeword's payload leaves the output, the accumulator word of that
beat is read, the beat and alpha^i times the beat are added, and the word is
written back, so the accumulators take one beat a cycle and never slow the
output. After the G-th data codeword has left, the parity builder reads the
accumulators and feeds the E parity payloads into the engine as ordinary
payloads. ENC_GROUP reaches ``mt_enc`` as a registered value with a write
pulse, and the group control adopts it at the next payload boundary of the
input.

Membership
~~~~~~~~~~

``mt_reg`` keeps the three membership fields with each queued job and copies
them into a table of one entry a slot when it answers the scheduler's lookup
with the job. A recovery job runs in the slot of its held job, so it keeps
the membership without a copy. ``mt_out`` reads the entry of a packet's slot
when the packet starts.

Collection
~~~~~~~~~~

``mt_out`` hands every beat of a GOOD member packet to ``mt_oec`` on the
collection channel as it transfers, and the cut beat of a packet that an
ABORT ends, marked as such. ``mt_oec`` takes one beat a cycle. At a packet's
first beat it binds the packet to the context open for its group number, or
to none, and from then on adds each beat into the context's sums with a
read-modify-write of one word of each sum. Each context has its own sums
in macros of its own, so a rebuild reading one context never meets a
collection into another on a port. A written flag per word, cleared when the
context is opened, replaces a clear of the memory. A word whose flag is clear
reads as zero.

The binding decision and the rebuild acceptance meet on the context's sums.
``mt_oec`` therefore decides a binding one cycle before it takes effect and
shows it at once as COLLECTING. ``mt_reg`` decides a rebuild on the edge that
ends the command's setup phase and registers the command on that edge, and
``mt_oec`` refuses any binding to that context at the next edge. A binding
that took effect before the decision is seen as COLLECTING and rejects the
rebuild, and a later one finds the context frozen, so the sums that a rebuild
reads are always those that its acceptance checked. Opens are registered the
same way, and an open stops a collection in progress into the context,
including its beats still in the read-modify-write pipeline.

Rebuild
~~~~~~~

A rebuild reads the two sums of its context word by word. With E = 2 and
one missing index it first makes the check pass over every word, then hands
its completion (tag and status) to ``mt_out``, then reads the sums again and
streams the 264 beats of the rebuilt dataword, the CRC-32 being accumulated
as the beats are formed and placed in the last beat. ``mt_out`` queues the
completion as a slotless completion and reads the beats over an elastic
channel as it sends them.

A rebuild has a tag of its own, which ``mt_reg`` holds from acceptance until
the rebuilt packet's record returns, so an ABORT of it is sent as a kill by
tag to both ``mt_oec`` and ``mt_out``. Before the completion has been handed
over, ``mt_oec`` answers the kill itself with a status-only ABORTED
completion. After that, ``mt_out`` keeps the kill until the completion
reaches its packet engine and ends the packet as it would a sector's, while
``mt_oec`` stops reading and sends a marker beat that ends the stream.
``mt_out`` drops the beats it does not send, up to the marker or the last
beat, and then signals ``mt_oec`` that the rebuild has left, which ends the
rebuild. Only one rebuild is in progress at a time, so each side keeps one
kill and one completion at most.

Noise-predictor adaptation
--------------------------

The adaptation adds one unit, ``mt_lms``, and changes ``mt_sbuf``,
``mt_sched``, ``mt_out`` and ``mt_reg``. ``mt_out`` decides at the last beat
of a packet whether its sector trains, and hands the slot to training
through the scheduler's release path. ``mt_sched`` keeps the slot out of
FREE and sends a go to ``mt_lms``, which reads the sector's samples and hard
decisions from the slot arrays, forms the statistics, makes the update and
publishes it to ``mt_reg``. ``mt_reg`` lands it in the active normal set or
drops it and answers, and ``mt_lms`` then commits its state and frees the
slot. The arithmetic is that of the algorithm specification, Noise-predictor
adaptation. New RTL is in ``rtl/ctl/mt_lms*.v`` with its own file list,
``rtl/mt_lms.f``, which ``rtl/mt_top.f`` includes.

.. code-block:: text

    mt_out    ──(released, train)──► mt_sched ──(training go)──► mt_lms
    mt_sched  ◄──(done)───────────────────────────────────────── mt_lms
    mt_out    ◄──(place free)─────────────────────────────────── mt_lms
    mt_sbuf   ◄──(sample and hard-decision reads)─────────────── mt_lms
    mt_reg    ◄──(update)─────────────────────────────────────── mt_lms
    mt_reg    ──(answers, seeds)───────────────────────────────► mt_lms

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - part in the adaptation
   * - mt_lms (new)
     - training queue of three places, read sequencer over the slot's
       information blocks, one datapath per reader at 16 bits a cycle, the
       sums of the eight sets, the adaptation state of both readers, the
       update, the publish and the commit
   * - mt_sbuf
     - the shadow's version latched at the start beat with the active normal
       set, and a read port on the sample array and one on the
       hard-decision array for ``mt_lms``, at the lowest priority
   * - mt_sched
     - the training state of a slot, the go to ``mt_lms`` and the done, and
       the version, job kind and mode in every completion
   * - mt_out
     - the training decision, the count of places taken, TRAINED and the
       version in the record, and the training fields of the release
   * - mt_reg
     - LMS_CTRL, the epoch, LMS_STATUS and the version, the APPLY exception,
       the landing port of the active normal set's predictor fields, and the
       answers and seeds to ``mt_lms``

Channels and signals
~~~~~~~~~~~~~~~~~~~~

Every channel below is elastic and leaves its sender through ``mt_eb``, and
every signal is registered in its sender. The field layouts are in the block
"noise-predictor adaptation" of ``rtl/include/mt_params.vh``. A predictor
field is 80 bits, set j at bits 10j + 9 to 10j, packed as in the parameter
set bus.

.. list-table::
   :header-rows: 1

   * - channel or signal
     - from, to
     - fields
   * - sector event
     - sbuf, sched
     - gains the version (``cfg_lms_version``, VERSION[7:0] of
       ``mt_reg``) taken at the start beat with the active normal set
   * - completion
     - sched, out
     - gains the version of the shadow, a normal-job flag and the reader
       mode of the shadow. A recovery job has version 0 and the flag clear
   * - released
     - out, sched
     - slot, and a train flag with the readers to train, MU and epoch
   * - record
     - out, reg
     - gains TRAINED and the version
   * - ``cfg_lms``
     - reg, out
     - registered enables, MU and epoch
   * - ``lms_place_free``
     - lms, out
     - registered pulse of one cycle, in the cycle after the edge that
       transfers a done
   * - ``out_lms_places``
     - out, reg
     - registered count of places taken, 0 to 3
   * - ``lms_training``
     - lms, reg
     - registered, set from an accepted go until the edge that transfers
       the done of the last sector held
   * - training go
     - sched, lms
     - slot, readers to train, MU, epoch, the target of each reader from
       the shadow
   * - training done
     - lms, sched
     - slot
   * - sample read, response
     - lms, sbuf
     - slot, block and lane group, answered in request order by the stored
       448-bit word of both readers
   * - hard-decision read, response
     - lms, sbuf
     - slot and block, answered in request order by the 256-bit word
   * - publish
     - lms, reg
     - readers, epoch, the published predictor field of each reader
   * - answer
     - reg, lms
     - kind (answer or control), landed, readers to seed, the active
       predictor field of each reader for a seed

The go carries the readers to train, which ``mt_out`` forms from the
shadow's mode and the sampled enables, rather than the mode and the enables
themselves. ``mt_lms`` then needs no mode decode, and the decision and the
training cannot disagree about the readers.

Training decision
~~~~~~~~~~~~~~~~~

``mt_out`` decides on the edge that transfers a packet's last beat. The
sector trains when the packet is a data packet whose status is still GOOD at
that beat, the completion's normal flag is set, at least one reader is both
selected by the completion's mode and enabled in ``cfg_lms``, and the count
of places taken, as registered before the edge, is below three. The decision
uses the packet's final status, which ``mt_out`` knows because it cuts
packets itself, so a GOOD completion whose packet an ABORT cut never trains.
On that edge the count goes up, the record takes TRAINED, and the release
carries train, the readers, and MU and epoch from ``cfg_lms``. The count
goes down on the edge after a ``lms_place_free`` pulse arrives, and a rise
and a fall on one edge leave it unchanged. Sampling the enables, MU and
epoch at the last beat, rather than when training starts, makes them
independent of how long earlier trainings waited for the arrays.

Slot state
~~~~~~~~~~

The slot table gains the state TRAIN, and its state field grows to four
bits. A release with train set moves the slot from DONE to TRAIN, clears its
killed bit and queues the go, and a release without it frees the slot as
before. A slot in TRAIN ignores a kill, never completes and returns to FREE
on the done from ``mt_lms``. The killed bit therefore has no effect once the
packet has left, and an ABORT that reaches the slot in the window before its
tag is free produces no packet. The slot-table proof covers the new state,
with a property that a slot in TRAIN produces no completion, and a checker
holds that a slot leaves TRAIN only on a done for it. STATUS shows a slot in
TRAIN as busy and not held.

Training unit
~~~~~~~~~~~~~

``mt_lms`` keeps the gos in a queue of three places and trains one sector at
a time. A place is freed on the edge that transfers the sector's done to
``mt_sched``, and ``lms_place_free`` follows in the next cycle, so a place is
never free in ``mt_lms`` while its slot is still held, and the count of
``mt_out`` falls only after that. Because ``mt_out`` never lets more than
three sectors into training, a go always finds a place.

Two read sequencers walk blocks 0 to 131 of the slot, one for the eight
sample words of a block in lane-group order and one for the hard-decision
word of the block. Each issues one request a cycle while it holds a credit,
which is a place in its response buffer:

.. list-table::
   :header-rows: 1

   * - buffer
     - words
     - cycles of streaming
     - wait covered (cycles)
   * - sample words
     - 16
     - 32
     - 24
   * - hard-decision words
     - 12
     - 192
     - 142

A credit returns when the datapath uses a word, and the request it pays
for is issued in the next cycle, so the words already held then cover 30
cycles of samples and 176 cycles of decisions. The hard-decision sequencer
moves on to the next sector in the queue as soon as it has asked for block
131, without waiting for the sample reads, so an unload that falls across
the change of sector still finds the buffer full. After a wait both
sequencers run ahead of the datapath and refill their buffers before the
next wait of the same kind. A wait on the first reads of a sector that
finds the queue empty is not covered, because no read of the sector can be
issued before its go.

Each buffer is kept in arrays of at most 4,096 bits (the sample words as one
array per reader). Every stored sample word holds both readers, so one read
serves both datapaths.

Each reader's datapath takes 16 bits a cycle in channel order and carries
the last four decisions and the last two samples and flags across words and
blocks. In separate pipeline stages it forms e_0, e_1, e_2, the set and the
contributing flag of each bit, the five products, the sum of each product
over the lanes of each set, and the accumulation into the 40 sums of the
reader.

After the last bit the update runs over the sets of each trained reader a
few coefficients a cycle: the leading one of S11 + S22, the two t values
from the stored state, the rounding shift and the clamp. No divider is used.
The new state is held aside, and the published coefficients are packed into
the predictor fields and sent with the readers and the epoch of the sector.
On the answer, ``mt_lms`` writes the new state of the update's readers if
landed and discards it otherwise, and then offers the done. A seed on the answer channel loads the state of the named readers
from the predictor fields it carries. Because the next update is formed only
after the previous one's answer, and answers and seeds arrive in edge order,
every update is taken at the state as it stands, with no delay in the loop,
and the state never runs ahead of the active predictors.

Landing
~~~~~~~

``mt_reg`` adds one to the epoch on every write of LMS_CTRL and drives
``cfg_lms`` from the register and the epoch. A publish whose epoch is the
current one, on an edge without a write of LMS_CTRL, writes the predictor
fields of its readers in the active normal set, increments VERSION and is
answered as landed. Any other publish changes nothing and is answered as
dropped, so a stale update is dropped in both units. A write that sets an
enable from 0 to 1 sends a seed with that reader's active predictor field as
it stands after the edge. An answer and a seed of one edge are sent in that
order, and the channel's buffer of two entries holds both, which is enough
because ``mt_lms`` has one publish outstanding at most and never stops the
channel (a checker asserts that its stop stays low). APPLY of the normal set
skips the predictor fields of each reader whose enable is set. A start beat
sees ``cfg_lms_version`` and the active set as registered before the edge,
so a sector whose start beat meets a landing gets the old predictors and
version. A checker holds that the active predictor fields change only on a
landing edge or an APPLY. The 16-bit epoch wraps only after 65,536 writes,
which take far longer than any training, so a stale update never matches
the current epoch.

Rate and training time
~~~~~~~~~~~~~~~~~~~~~~

At 16 bits a cycle a sector's 33,792 information bits stream in 2,112
cycles. The remaining 188 cycles of the 2,300-cycle bound cover the go, the
first reads, the pipeline, the update, the publish, the landing and the
answer, and the waits at the array ports.

The sample array serves the detector first and the input next, and
``mt_lms`` takes a bank that both leave free. The detector takes up to all
eight banks for one cycle in each of its 156 accesses a pass of about 2,480
cycles, with about 20 of them in a row at the start of a pass, and the input
writes one word per four beats. ``mt_lms`` needs one word in two cycles, so
it keeps its requests far enough ahead to ride out a burst of the detector
and catches up in the free cycles. On the hard-decision array it needs one
word in 16 cycles, behind the decoder's writes and the output's reads.

Three trainings back to back take at most 6,900 cycles, less than the
7,373-cycle sector time, so at line rate the queue drains between sectors
and takes in the packets that bunch after a long invocation. A slot in
training is held at most that long after its packet has left. In in-order
mode, more than three GOOD packets can leave within one training time after
a hard sector, and the fourth then finds the queue full and does not train.

Memories
--------

Every array sits behind one of two wrappers in ``rtl/common``: ``mt_ram_sp``
with one port, and ``mt_ram_1r1w`` with one read and one write port on one
clock. An array of up to 4,096 bits is built from flops. A larger one is
tiled from the platform macros when ``MT_USE_MACROS`` is defined, as it is for
synthesis and layout: one-port ``fakeram7_*`` macros for ``mt_ram_sp`` and
``fakeregfile_*`` macros for ``mt_ram_1r1w``. The 1R1W wrapper picks the
shape with the smallest total footprint. The one-port wrapper takes,
among the macro shapes whose total footprint is within 2% of the smallest,
the one with the fewest macros. Both split the word into slices of the macro
width and the depth into banks of the macro depth, and selects the bank of
the last read at its output. The 2% rule changes only the two-reader sample
array (448 x 864 a bank), which takes 8 macros of 256 x 256 instead of 49 of
64 x 128 for 1% more area.

The design relies on the following behaviour of a macro and of the wrappers,
and on nothing else. Wrappers mapped to the memories of another process
must keep each row.

.. list-table::
   :header-rows: 1

   * - item
     - one-port macro (``mt_ram_sp``)
     - 1R1W macro (``mt_ram_1r1w``)
   * - ports used
     - ``clk``, ``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``
     - ``rclk`` and ``wclk`` on one clock, ``ren_in``, ``raddr_in``,
       ``rdata_out``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``
       tied high
   * - write
     - ``ce_in`` and ``we_in`` high at a rising edge write the whole word
     - ``wen_in`` high at a rising edge writes the whole word
   * - read
     - ``ce_in`` high and ``we_in`` low at a rising edge read the word
     - ``ren_in`` high at a rising edge reads the word
   * - read latency
     - data valid after the next rising edge, for that one cycle
     - data valid after the next rising edge, for that one cycle
   * - read data undefined
     - in every cycle that does not follow a read of that macro: after an
       idle cycle, after a write and before the first read
     - in every cycle that does not follow a read of that macro, and after
       a read of the word written at the same edge
   * - read and write of one address at one edge
     - not possible
     - the write lands, the read data is undefined

No unit relies on read data held across an idle cycle, or on the data of a
read that collides with a write. Every user takes the read data into a
register or an elastic buffer in the cycle after the read, or discards it.
This is checked in simulation, not proved: the top-level CI set passes on the
macro build with the models described below.

The wrappers keep the same rules, whatever they are built from, so a unit
never depends on whether an array became flops or macros. The flop build does
hold its read data while idle and returns the old word on a collision, but no
unit may count on either. At its output a macro build shows the bank read in the
previous cycle, and bank 0 in a cycle that follows no read. Its bank select is
one flag a bank, loaded at every edge from the enables, so it has no reset and
is known from the first edge at which the enables are known. A flop array
whose depth is not a power of two returns its last word for an address past
the end, so simulation and netlist agree.

The simulation models of the macros in ``dv/tests/unit/common`` drive X on the
read data in every cycle where it is undefined, and a fresh random word under
Verilator, which has no X, so a design that relies on held or colliding data
fails in both simulators. The wrapper testbenches run on both builds. On the
macro build they compare read data only in the cycle after a read, check that
the four-state models show X wherever the table says undefined, and make
collisions without comparing their data.

Code B
------

Code B changes no unit's place in the block. The job's code enters at the
push and travels as one bit with the binding, the slot, every decoder go,
the completion, the record and the packet, and the encoder takes its code
from ENC_GROUP. The sample frame, the slot arrays, ``mt_rec``'s windows and
the detector are the same for both codes. The decoder units hold the tables
of both codes as constants, generated into ``rtl/include/mt_code.vh`` under
names of their own, and select them by the go's code bit for the whole
invocation.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - unit
     - part in code B
   * - mt_reg
     - JOB_PUSH_B, the code in each queue entry and in the binding answer,
       OFFSET_B in every parameter set, CAPS bit 4, REC0 bit 25, the code
       bits of ENC_GROUP, OEC_OPEN and CTX_STATUS
   * - mt_sched
     - the code of each slot, kept by a recovery job, the code and the
       offset of that code in every decoder go, the code in the completion
       and in the training go
   * - mt_lseq
     - both codes' layer tables, the check-state slot bit, termination over
       the code's layers, the unload of 132 or 129 blocks, and counters of
       layers and cycles kept apart for each code
   * - mt_shf, mt_cnu, mt_synd
     - a magnitude store of 15 layers, a sign store by circulant, degrees
       up to 36, and the CRC over 4,220 or 4,124 bytes
   * - mt_out
     - packets of 264 or 258 beats, CODE in the sideband and the record
   * - mt_oec
     - the code of each context, collection only of packets of that code,
       and rebuilt packets of that code
   * - mt_enc
     - code B's parity from its own tables, the payload length of each
       code, and one code for every payload of a group
   * - mt_lms
     - training over 132 or 129 information blocks

Check-state slot
~~~~~~~~~~~~~~~~

The decoder keeps two check-state slots, and consecutive layers must take
different ones, because the writer of one layer and the finalize of the next
share the pair. A slot taken from the low bit of the layer's position
alternates only for an even layer count. With 15 layers, position 14 and
the next iteration's position 0 would take the same slot, and the read of
position 1 would wait for a block that position 0 holds pending, so the
invocation would never end. The slot is therefore a bit that flips at every
layer issued and carries on across the iteration wrap. It travels with the
layer through the read, the prefetch, the finalize, the Q buffer and the
write, and a checker asserts that consecutive layers take different slots.

Invocations
~~~~~~~~~~~

Nothing in the decoder carries code state from one invocation to the next.
The hazard scoreboard is empty at every load, and every magnitude, sign and
posterior is written in an invocation before it is read. Invocations of
different codes therefore follow each other with the same gap as two of
one code.

Budgets
~~~~~~~

A code-B iteration has 418 circulant cycles and hazard stalls of its own and
must average at most 480 cycles, as code A's. The generator's layer-pipeline
model predicts both codes, and the code tables state both predictions. The
decoder counts layers and cycles apart for each code, and each code's
iteration figure is its own layer count times its cycles per layer. A code-B
unload is 129 blocks and its packet 258 beats, so neither the decoder nor the
output needs more time than for code A.
