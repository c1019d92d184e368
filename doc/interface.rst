Interface specification
=======================

Muscatine-LDPC is one synchronous block on ``clk`` with one active-low
asynchronous reset ``rst_n``. Samples of a sector from the head's two readers
enter on ``s_axis``, are decoded in one of six sector slots, and leave on
``m_axis`` as a packet with the sector's tag and status. Firmware queues a
read job for every sector, programs the parameters, and reads completion
records over APB. The write path encoder has its own pair of streams. The
arithmetic is defined in the algorithm specification.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 480 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - APB4 write data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes, ignored (every write is a full word)
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``prdata``
     - out
     - 32
     - APB4 read data
   * - ``pready``
     - out
     - 1
     - APB4 ready
   * - ``pslverr``
     - out
     - 1
     - APB4 error
   * - ``irq``
     - out
     - 1
     - interrupt, level, high when any enabled bit of IRQ_STATUS is set
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - sample stream handshake
   * - ``s_axis_tdata``
     - in
     - 96
     - eight signed 6-bit samples of each reader, reader 0 sample i in bits
       6i+5 to 6i, reader 1 sample i in bits 48+6i+5 to 48+6i
   * - ``s_axis_tuser``
     - in
     - 17
     - bits 7 to 0 reader 0 erasure flag of sample i, bit 8 start of sector,
       bits 16 to 9 reader 1 erasure flag of sample i at bit 9+i
   * - ``s_axis_tid``
     - in
     - 8
     - sector tag, read on the start beat only
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of the sector
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - output stream handshake
   * - ``m_axis_tdata``
     - out
     - 128
     - sixteen dataword bytes, byte i in bits 8i+7 to 8i
   * - ``m_axis_tkeep``
     - out
     - 16
     - always 0xFFFF
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a packet
   * - ``m_axis_tuser``
     - out
     - 36
     - packet sideband, see below
   * - ``s_axis_enc_tvalid``, ``s_axis_enc_tready``
     - in, out
     - 1
     - encoder input handshake
   * - ``s_axis_enc_tdata``
     - in
     - 64
     - eight payload bytes, byte i in bits 8i+7 to 8i
   * - ``s_axis_enc_tkeep``
     - in
     - 8
     - byte enables
   * - ``s_axis_enc_tlast``
     - in
     - 1
     - last beat of a payload
   * - ``m_axis_enc_tvalid``, ``m_axis_enc_tready``
     - out, in
     - 1
     - encoder output handshake
   * - ``m_axis_enc_tdata``
     - out
     - 64
     - eight codeword bytes, byte i in bits 8i+7 to 8i
   * - ``m_axis_enc_tkeep``
     - out
     - 8
     - always 0xFF
   * - ``m_axis_enc_tlast``
     - out
     - 1
     - last beat of a codeword
   * - ``m_axis_enc_tuser``
     - out
     - 2
     - bit 0 parity codeword of a write group, bit 1 last parity codeword of
       its group, the same on every beat of a codeword (see Write groups)

Every stream follows AXI4-Stream rules: a beat transfers on a rising edge
with TVALID and TREADY high, and a source holds TVALID and its payload until
the transfer.

Reset
-----

``rst_n`` resets every control register, queue, slot and counter, and the
registers take their reset values. It is synchronized internally, so the
block leaves reset on the second rising edge of ``clk`` at which ``rst_n`` is
sampled high, and ``pready`` rises on the edge after that one. Before the
block leaves reset, ``s_axis_tready`` and ``s_axis_enc_tready`` are low,
``m_axis_tvalid`` and ``m_axis_enc_tvalid`` are low, and ``irq`` is low. A
stream beat presented in the first cycle after reset completes normally, and
so does an APB access whose setup phase is in that cycle. An access whose
setup phase ends on or before the edge on which the block leaves reset waits
while ``pready`` is low, then ends with PSLVERR and has no effect. A packet in progress on
``m_axis`` or ``m_axis_enc`` when reset is asserted is cut off without
TLAST, and the receiver must drop its partial packet. A sector in progress on
``s_axis`` is lost, and its beats after reset are discarded up to the next
start beat. Memory contents survive reset and are never read before they are
written.

Sample input
------------

A sector is 4,608 beats (36,864 samples). Its first beat has the start bit
(``s_axis_tuser[8]``) set and carries the sector's tag on ``s_axis_tid``. Its
last beat, beat 4,608, has ``s_axis_tlast`` set. Sample 8b + i of the sector
is sample i of beat b in each reader. Reader 0's erasure flag of it is
``s_axis_tuser[i]`` and reader 1's is ``s_axis_tuser[9+i]``. The start bit,
the tag, TLAST and every framing rule apply to the beat as a whole.

The block stores both readers of every sector whatever its reader mode. A
front end with one reader drives reader 1's lanes and flags with any value
and runs reader-0 mode, in which they have no effect.

``s_axis_tready`` is high while a slot is granted to the input and the
sample buffer can take the beat. While no slot is free it goes low, after at
most two beats that wait in the input buffer for the next free slot. Once a
sector has started, a new slot is granted ahead of the next start beat
whenever one is free, so the stream does not stall between sectors. A beat
arrives every cycle at most. The line rate is 5 samples per cycle on
average, and at that rate the input never stalls while a slot is free.
Above the line rate, ``s_axis_tready`` can also go low while a slot is
free. While beats wait for a slot, ``s_axis_tready`` rises at most 16 cycles
after the edge that transfers the last beat of a packet whose slot is freed
(neither held nor training).

Framing rules
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - beat without the start bit while no sector is open (after reset, an
       error, or a finished sector)
     - accepted and discarded
   * - start beat while a sector is open
     - the open sector ends with FORMAT_ERROR, the beat starts a new sector
   * - TLAST on a beat other than beat 4,608
     - the sector ends with FORMAT_ERROR at that beat
   * - beat 4,608 without TLAST
     - the sector ends with FORMAT_ERROR at that beat, later beats without the
       start bit are discarded
   * - start beat whose tag matches no queued job, or a reserved tag
     - the whole sector is accepted and discarded, with no completion.
       An unknown tag sets IRQ_STATUS.UNKNOWN_TAG and increments UNKNOWN.
       A reserved tag is released instead (see Abort)

A sector that ends with FORMAT_ERROR completes at once as a status-only
packet with status FORMAT_ERROR under its tag.

Jobs and tags
-------------

Firmware pushes a read job (tag, in-order flag, hold-on-fail flag) to the
16-entry job queue before the sector's start beat arrives, with JOB_PUSH for
a sector of code A and JOB_PUSH_B for a sector of code B (see Codes). A sector binds to
the queued job with its tag, whatever its place in the queue. A push
completes before a start beat if its APB access ends at least 16 cycles
before the start beat is accepted. For a push closer to the start beat the
binding order is free: the sector may bind, or be discarded as unknown.

A tag is in use while it is queued, bound to a sector that has not finished
leaving ``m_axis``, held, or reserved after a queued abort. A push with a tag
in use, or to a full queue, is rejected with PSLVERR, sets
IRQ_STATUS.JOB_REJECT, and has no other effect. The queue is full while
STATUS shows 16 jobs. A tag becomes free within 8 cycles after the last beat
of its packet, and a push in that window may be accepted or rejected.

Each bound sector receives a sequence number in the order its start beat was
accepted. Its parameter shadow is the active normal parameter set, with its
reader 1 block, as it stands before the clock edge that accepts the start
beat. An APPLY write changes the active set on the clock edge that ends its
access phase, so a start beat accepted on that edge still gets the old set,
and one accepted on any later edge gets the new set.

Codes
~~~~~

The block reads and writes two LDPC codes, defined in the algorithm
specification. Code A is the code of release 1.0 and the default everywhere.
Code B is the recovery format, with 15 parity blocks instead of 12 in the same
36,864 channel bits. Sectors of either code follow each other in any mix at
the full rate, with no reset or reconfiguration between them.

A job's code is fixed by the register that pushes it. JOB_PUSH and JOB_PUSH_B
have the same fields, checks and rejections and feed the one job queue in
push order, so a push is one write in either code. A recovery job made by
RECOVER keeps the held job's code. The sample frame is 4,608 beats in both
codes, and only the decoding, the packet and the record follow the code.

.. list-table::
   :header-rows: 1

   * - item
     - code A
     - code B
   * - payload (user data and metadata)
     - 4,220 bytes
     - 4,124 bytes
   * - dataword (payload and CRC-32)
     - 4,224 bytes
     - 4,128 bytes
   * - data packet on ``m_axis``
     - 264 beats
     - 258 beats
   * - payload on ``s_axis_enc``
     - 527 beats and a last beat with TKEEP 0x0F
     - 515 beats and a last beat with TKEEP 0x0F
   * - decoder offset
     - OFFSET
     - OFFSET_B
   * - CODE field (TUSER bit 15, REC0 bit 25)
     - 0
     - 1

Every parameter set holds an offset for each code. A sector is decoded with
the offset of its code from its shadow. CODE is the job's code in every
packet and record of a bound sector or a recovery job, status-only packets
included, the context's code in a rebuilt packet, and 0 in the status-only
packet of a job aborted in the queue. CAPS bit 4 reads 1 to show that the
block has code B.

Processing
~~~~~~~~~~

Each sector runs the turbo schedule of the algorithm specification with its
shadow's parameters. The detector and the decoder each take the waiting
sector with the oldest sequence number. The results of a sector (status,
data, pass and iteration counts, unsatisfied count) do not depend on
scheduling, traffic or backpressure.

.. list-table::
   :header-rows: 1

   * - outcome
     - status
     - code
     - packet
   * - converged, CRC passes
     - GOOD
     - 0
     - data beats, the decoded dataword
   * - final invocation not converged
     - FAILED
     - 1
     - data beats, the final hard decisions
   * - converged, CRC fails
     - MISCORRECTED
     - 2
     - data beats, the hard decisions, never marked good
   * - aborted
     - ABORTED
     - 3
     - one status-only beat
   * - wrong sector length
     - FORMAT_ERROR
     - 4
     - one status-only beat
   * - payload rebuilt by the outer code, check passed or not made
     - RECOVERED
     - 5
     - data beats, the rebuilt payload and its CRC-32
   * - payload rebuilt by the outer code, check failed
     - RECOVERY_MISMATCH
     - 6
     - data beats, the rebuilt payload and its CRC-32

A sector whose job asked for hold-on-fail and that ends FAILED or
MISCORRECTED is delivered as usual, and its slot is then held with its
samples until firmware recovers or releases it.

Output packets
--------------

A data packet carries the dataword of its code in 264 beats (code A) or 258
beats (code B), bytes 16b to 16b + 15 in beat b, with TLAST on the last
beat. A status-only packet is one beat
with TDATA zero and TLAST set. ``m_axis_tuser`` is the same on every beat of
a packet, except the status of a packet cut short by an abort.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - tag
   * - 10:8
     - status
   * - 11
     - status only
   * - 14:12
     - detector passes run (0 for status-only packets without decoding)
   * - 15
     - CODE, 1 for code B (see Codes)
   * - 21:16
     - counted LDPC iterations, summed over the passes
   * - 23:22
     - zero
   * - 35:24
     - unsatisfied checks (FAILED only, else zero; a FAILED packet cut
       short by an abort keeps its count on every beat and in its record)

Aborted and format-error packets report the passes and iterations run up to
that point, or zero. Every tag accepted by a push leaves ``m_axis`` exactly
once, except a tag released from HELD, whose packet has already left.

Delivery order
~~~~~~~~~~~~~~

A job in completion mode (in-order flag clear) is delivered as soon as the
output is free. A job in in-order mode is delivered only when its sequence
number is the oldest among bound sectors whose packets have not left.
Slotless aborted jobs, recovery jobs and rebuilt packets have no sequence
number, are always delivered in completion order, and never hold back an
in-order sector. The
output takes the oldest eligible completion first. Backpressure on
``m_axis`` never blocks the completion of other sectors.

Abort
-----

An ABORT write names a tag.

.. list-table::
   :header-rows: 1

   * - state of the tag
     - outcome
   * - queued, not yet bound
     - one status-only ABORTED packet, the tag is reserved. The job's place
       in the queue is freed on the edge on which the output takes that
       packet
   * - bound to a sector that is still arriving
     - the sector ends at once, later beats are discarded up to the next start
       beat, one status-only ABORTED packet
   * - bound, waiting for or inside the detector or decoder
     - work is abandoned, one status-only ABORTED packet
   * - completed, first beat of the packet not yet offered
     - the packet becomes one status-only ABORTED beat
   * - packet in progress, from the cycle its first beat is offered
     - the packet ends at its next beat, which has TLAST, TDATA zero and
       status ABORTED
   * - held
     - the slot is released, no packet
   * - bound to a sector already aborted by an earlier ABORT, from the
       access after that ABORT until its packet has left
     - IRQ_STATUS.ABORT_UNKNOWN, nothing else. The sector leaves once, as
       the first ABORT decided, and no counter changes
   * - reserved after a queued abort, whether or not its ABORTED packet has
       left
     - IRQ_STATUS.ABORT_UNKNOWN, the tag stays reserved
   * - not in use
     - IRQ_STATUS.ABORT_UNKNOWN, nothing else

A reserved tag stays in use, so a push with it is rejected, until a sector
with that tag arrives (the sector is discarded and the reservation ends) or
firmware writes the tag to TAG_UNRESERVE. An abort that meets the binding of
the same tag may end in either of the first two rows, and the tag leaves
exactly once as ABORTED in both. An abort that meets the completion or the
last beat of its sector may end in any row that matches a state the tag
passes through, and the tag leaves exactly once. An ABORT meets an event that
happens within 4 cycles of the edge that ends its access phase.

The output takes the status-only packets of jobs aborted in the queue one at
a time and holds up to seven of them ahead of ``m_axis``, one on offer and six
waiting. A packet of another kind on offer, and each rebuilt packet that
the output holds, takes one of those seven places. Of the jobs aborted in the
queue whose packets have not left ``m_axis``, those beyond the ones the
output holds keep their places, so with ``m_axis`` stalled from reset and
nothing else waiting, seven places are freed and the rest are kept. While
the output has room for one more, a kept place is freed within 16 cycles,
whether the room came with an ABORT or with the last beat of a packet
leaving ``m_axis``.

A beat on offer is held until it transfers, so a packet is in progress from
the cycle that its first beat is offered. The beat on offer in the cycle that
ends with the ABORT's access phase leaves unchanged, and the beat after it
ends the packet.

An ABORT never ends a sector twice. Once the packet of an aborted sector has
left, or a held tag has been released, the tag is not in use, and a further
ABORT of it sets ABORT_UNKNOWN, also within the 8 cycles after the last beat
in which the tag becomes free.

Recovery
--------

A held sector can be decoded again from its slot. A RECOVER write names the
held tag and a new tag. It is rejected with PSLVERR, and has no effect, when
the held tag is not held or the new tag is in use. Otherwise the held tag is
freed, the slot starts again at pass 1 under the new tag, in the held job's code,
with the active
recovery parameter set as it stands before the write's last edge, including
its reader mode and reader 1's parameters, and the two erasure windows of
EW0, EW1, EW_CTRL and EW_READERS as they stand then. Samples inside an
enabled window (first to last sample, inclusive) are treated as erased in
every pass of that job, in addition to their own flags, in each reader that
the window's EW_READERS field selects. A window whose first sample is after
its last is empty. A recovery job is delivered in
completion order, and it is held again if it fails. A RELEASE write frees a
held slot and its tag, and a RELEASE of a tag that is not held is rejected
with PSLVERR.

.. list-table::
   :header-rows: 1

   * - EW_READERS field
     - readers erased
   * - 0
     - both
   * - 1
     - reader 0
   * - 2
     - reader 1
   * - 3
     - both

The reset value selects both readers for both windows, so firmware that
never writes EW_READERS erases both readers, and in reader-0 mode the job is
that of release 1.0.

Encoder
-------

A payload of code A is 4,220 bytes: 527 beats with TKEEP 0xFF and a last
beat with TKEEP 0x0F and TLAST. A payload of code B is 4,124 bytes: 515 beats
with TKEEP 0xFF and a last beat with TKEEP 0x0F and TLAST. ENC_GROUP.CODE
selects the code of every payload, whether ENABLE is set or clear, under the
rule of Write groups below, and a payload takes the code that is in force
when its first beat is taken. The encoder appends the CRC-32 and the parity of the
algorithm specification and sends the 4,608-byte codeword in 576 beats with
TLAST on the last, in both codes. A payload of any other length or TKEEP pattern produces no
codeword. Its beats are discarded up to and including TLAST, and
IRQ_STATUS.ENC_ERROR is set. The encoder takes the next payload while it
sends the previous codeword.

Outer erasure code
------------------

The sectors of a track can be written in groups that carry one or two parity
sectors of an outer erasure code, and a payload of a group that cannot be
decoded can then be rebuilt from the other members of the group. The code,
its field and its byte order are defined in the algorithm specification,
Outer erasure code. A group has G data payloads at indices 0 to G - 1 and E
parity payloads (E = 1 or 2) at indices G and G + 1, with G >= 1 and
G + E <= 64. Firmware names each group by a 15-bit group number, unique
among the groups it has in flight. Nothing changes for a payload written
while ENC_GROUP.ENABLE is clear, or for a read job that is not a member.

Write groups
~~~~~~~~~~~~

ENC_GROUP holds G, E and ENABLE. A write with ENABLE set and G = 0, E not 1
or 2, or G + E > 64 is rejected with PSLVERR and has no effect. A read
returns the last accepted value.

With ENABLE set, the encoder counts good payloads (payloads that produce a
codeword) at its input, and the good payloads at counts 0 to G - 1 of a group
are its data payloads at those indices. A payload with a length error counts
for nothing. From the edge that transfers the TLAST of the G-th good
payload, ``s_axis_enc_tready`` is low until the last parity codeword of the
group has been formed, so the next payload waits. After the last beat of the
G-th data codeword has left ``m_axis_enc``, the encoder sends the E parity
codewords, index G first. A parity codeword is an ordinary codeword of its
parity payload (CRC-32 and LDPC parity), and has ``m_axis_enc_tuser[0]``
set on every beat, with ``m_axis_enc_tuser[1]`` also set on every beat of
the last parity codeword of the group. Data codewords and every codeword
written with ENABLE clear have ``m_axis_enc_tuser`` zero. The next group
starts with the next good payload, with the same settings.

An accepted write to ENC_GROUP, CODE included, takes effect at the next
payload boundary of the encoder input: at once when no payload is partly taken, otherwise after
the TLAST of the payload being taken. At that point, a group that has fewer
than G good payloads is dropped (its data codewords leave without parity),
and the next good payload is index 0 of a new group with the new settings.
A group whose G-th good payload has been taken sends its parity codewords
first, and the new settings apply from the next payload. Every payload of a
group, data and parity, therefore has the group's code. Reset clears
ENC_GROUP and drops a partly written group, and a parity codeword in
progress on ``m_axis_enc`` is cut off like any other.

Membership of read jobs
~~~~~~~~~~~~~~~~~~~~~~~

A JOB_PUSH with bit 10 set makes the job a member of the group whose number
is in bits 31:17, at the index in bits 16:11. The fields are not checked at
the push. A recovery job made by RECOVER keeps the membership of the held
job. Membership names a group number, not a context.

Contexts
~~~~~~~~

The read path has four group contexts. A context is open for one group
number, with its G, E and code, and holds a bitmap of the indices collected, a
member count, and the flags BROKEN, NOT_COLLECTED, FROZEN and COLLECTING.
All contexts are closed after reset.

An OEC_OPEN write opens context c for a group number with G, E and code. It is
rejected with PSLVERR and has no effect when context c has a rebuild in
progress, when another open context has the same group number, or when
G = 0, E is not 1 or 2, or G + E > 64. An accepted open takes effect on the
edge that ends its access phase: the context is open for the new group, its
bitmap, count and flags are clear, and its sums are zero. A packet that was
being collected into the context adds nothing more to it, does not set a
bit and sets no flag or interrupt bit, and an ABORT that later cuts it
marks nothing broken. Opening a context closes the group that it held before.

Collection
~~~~~~~~~~

A packet is a member packet when its job is a member. A member packet with
status GOOD is collected when, at its first beat, its group number is open
in a context, its index is below that context's G + E, the index is not yet
in the bitmap, the context is not frozen, and the packet's code is the
context's code. Its payload bytes (bytes 0 to 4,219 of the dataword, or 0 to
4,123 in code B) are added into the context's sums, and when its last
beat has left, its index is set in the bitmap and the count goes up by one,
within 8 cycles after the edge that transfers the last beat. COLLECTING is
set from the first beat of a collected packet until its bit is set.
Collection never delays a beat of ``m_axis``.

A member packet with status GOOD that is not collected (its group is not
open, its index is out of range or already in the bitmap, its context is
frozen, or its code is not the context's code) changes no sums and sets IRQ_STATUS.MEMBER_DROP, and, where its
group is open in a context, that context's NOT_COLLECTED flag. A member
packet of any other status is ignored. A collected packet that is cut short
by an ABORT marks its context BROKEN and sets IRQ_STATUS.GROUP_BROKEN. A
broken context can no longer be rebuilt from until it is opened again.
A rebuilt packet is never collected.

Rebuild
~~~~~~~

An OEC_REBUILD write names a context c, a data index a, optionally a second
missing index b (bit 31 set), and a new tag. It is rejected with PSLVERR and
has no effect unless all of these hold, on the state before the edge that
ends its setup phase:

- context c is open and not BROKEN;
- no rebuild is in progress;
- context c is not COLLECTING;
- a < G and a is not in the bitmap;
- with b named: b differs from a, b < G + E, b is not in the bitmap, E = 2,
  and the count is G + E - 2;
- without b: the count is G + E - 1;
- the new tag is not in use.

An accepted rebuild is in progress, and its tag is in use, from that edge
until its packet has left ``m_axis`` (the tag becomes free within 8 cycles
after the last beat, as any other). Context c is FROZEN from that edge until
the rebuild has read the last of its sums: no packet whose first beat comes
later is collected into it, so the sums that the rebuild reads are those
that its acceptance checked. A rebuild leaves the context unchanged, so a
second missing data payload is rebuilt by a second command with a and b
exchanged.

With E = 2 and b not named, the rebuild first checks the second sum at
every byte (the check of the algorithm specification). The packet carries
the new tag, status RECOVERY_MISMATCH when that check fails and RECOVERED
otherwise, zero passes, iterations and unsatisfied checks, the context's
code, and the data beats of that code: the rebuilt payload d_a and the
CRC-32 of its bytes after it (bytes 4,220 to 4,223 in 264 beats for code A,
4,124 to 4,127 in 258 beats for code B). With the output idle, its first beat is
offered at most 600 cycles after the edge that accepted the command. It
pushes one completion record, with the held flag clear.

An ABORT of the rebuild's tag while it is in progress ends it:

.. list-table::
   :header-rows: 1

   * - state of the rebuild
     - outcome
   * - checking, or its packet not yet ready for the output
     - one status-only ABORTED packet
   * - packet ready, first beat not yet offered
     - the packet becomes one status-only ABORTED beat
   * - packet in progress, from the cycle its first beat is offered
     - the packet ends at its next beat, which has TLAST, TDATA zero and
       status ABORTED

A second ABORT of the tag, from the access after the first until the tag is
free, sets ABORT_UNKNOWN and has no other effect.

A rebuild stays in progress after its packet has left until the read path
has drained its stream, at most 24 cycles after the edge that transfers the
packet's last beat, and OEC_STATUS bit 0 shows it. A command that needs no
rebuild in progress is rejected until then, so firmware that starts the next
rebuild at once after a kill waits for that bit to clear.

Status
~~~~~~

CTX_STATUS, CTX_FLAGS and the bitmap registers show each context, and
OEC_STATUS the rebuild in progress. CTX_BITMAP_HI returns the high half of
the bitmap as it stood when the same context's CTX_BITMAP_LO was last read
(zero after reset), so reading LO and then HI gives one consistent bitmap.
NOT_COLLECTED and BROKEN stay set until the context is opened again.

Reset closes every context, clears every bitmap, count, flag and sum, and
abandons a rebuild in progress: its packet is cut off like any other and
leaves no record.

Noise-predictor adaptation
--------------------------

The block can adapt each reader's eight predictor sets in the active normal
parameter set to the noise of the sectors that it decodes. It trains on
sectors whose packet leaves whole with status GOOD, takes their decoded bits
as the true bits, and writes the resulting update into the active predictor
fields between sectors. Every sector is still detected with the predictors
of its own shadow. The statistics, the update and the published coefficients
are defined in the algorithm specification, Noise-predictor adaptation. With
both enables of LMS_CTRL clear, which is their reset value, no sector trains
and every result is that of the block without adaptation.

Control
~~~~~~~

LMS_CTRL holds an enable for each reader (EN0, EN1) and the step exponent MU
(0 to 7, a larger MU gives a smaller step). A write takes effect on the edge
that ends its access phase. Every write of LMS_CTRL starts a new epoch,
whatever its value and even when it changes nothing, and an update of a
sector that was taken into training in an earlier epoch is dropped (see
Updates).

A write that sets EN_r from 0 to 1 loads reader r's adaptation state from
reader r's predictor fields of the active normal set as they stand after
that edge. Firmware therefore seeds the adaptation by clearing EN_r, writing
the predictors into the staging normal set, applying it and setting EN_r
again. A write that clears EN_r or leaves it set keeps reader r's state.

While EN_r is set, APPLY of the normal set copies every field of the staging
normal set to the active normal set except reader r's predictor fields (NP0
to NP3 for reader 0, R1_NP0 to R1_NP3 for reader 1), which keep their
adapted values. A change of target, offset or caps therefore never discards
the adaptation. APPLY of the recovery set is unchanged, and the adaptation
never writes a staging set or a recovery set.

Training
~~~~~~~~

Whether a sector trains is decided on the edge that transfers the last beat
of its packet. The sector trains when all of these hold on that edge:

- the packet is a data packet that leaves whole with status GOOD (a packet
  cut short by an ABORT leaves ABORTED and does not train);
- the job is a normal job, bound at a start beat (a recovery job or a
  rebuilt packet never trains);
- the reader mode of the sector's shadow selects at least one reader whose
  enable is set;
- the training queue has a free place.

Modes 0 and 3 select reader 0, mode 1 selects reader 1 and mode 2 selects
both. Every selected reader whose enable is set is trained, on its own
samples and erasure flags with the sector's decoded bits. EN0, EN1, MU and
the epoch are taken as they stand before that edge, and they stay with the
sector through its training.

The training queue has three places, one for the sector in training and two
for sectors waiting. A place is taken on the edge that decides the training
and is freed after the sector's update has landed or been dropped. A GOOD
sector that finds all three places taken does not train, and its slot is
freed as usual. Sectors train one at a time in the order of their packets on
``m_axis``.

A slot whose sector trains stays busy until its training ends, and the input
cannot be granted it before then. Its tag becomes free as for any other
packet, within 8 cycles after the last beat, and the training never produces
a packet or a record. The record of every packet shows whether its sector
was taken into training (see Completion records).

Updates
~~~~~~~

Each trained sector yields one update, which holds all eight published
predictor sets of each reader that it trained. The update lands on one clock
edge, on which the predictor fields of those readers in the active normal
set take the published sets and VERSION increments by one, also when no
coefficient changes. In joint mode with both enables set, the sets of both
readers land on the same edge and VERSION increments once.

An update is dropped when a write of LMS_CTRL takes effect on any edge from
the edge that transfers the last beat of its sector's packet up to and
including the edge on which it would land. A dropped update changes no register, and the
adaptation state of its readers stays as it was, so the state always matches
the active predictor fields. Each update is formed from the adaptation
state as it stands after the update of the sector trained before it has
landed or been dropped, so the result of a sequence of trained sectors
depends only on which of their updates landed and on the seeds between
them.

A start beat accepted on the edge on which an update lands gets the old
predictors and the old VERSION in its shadow, and one accepted on any later
edge gets the new values, as for APPLY. The shadow holds the low eight bits
of VERSION, which the sector's record reports.

An update lands or is dropped at most 2,300 cycles after the later of two
edges: the edge that transfers the last beat of its sector's packet, and the
edge on which the update of the sector trained before it landed or was
dropped. With three places, the update of a sector is therefore answered at
most 6,900 cycles after its last beat, whatever the traffic.

Status
~~~~~~

LMS_STATUS shows VERSION, the number of places taken (PLACES) and whether a
sector is being trained or waits for training (TRAINING). VERSION counts the
updates that have landed since reset and wraps through zero. A trained
sector is counted in PLACES no later than its record enters the FIFO, and
its place is freed only after its update has landed or been dropped and its
slot has been freed, so once PLACES reads 0 after the last record with
TRAINED set, every update has been answered and VERSION counts those that
landed. TRAINING can lag PLACES by a few cycles. STATUS shows a slot in
training as busy and not held.

Abort
~~~~~

A sector that trains has no packet left to abort. An ABORT of its tag whose
access phase ends in the window from the edge that transfers the last beat
of the packet until the tag is free produces no packet, changes no counter
and leaves the training as it is. Depending on whether the tag is already
free, it sets IRQ_STATUS.ABORT_UNKNOWN or has no effect. The same holds for
any other sector whose packet has left, except a sector that is held after
its packet, for which the held row of Abort applies. An ABORT that cuts a GOOD
packet short makes it ABORTED, so the sector does not train. When the last
beat is already on offer, it leaves unchanged (see Abort) and the sector can
train.

Reset
~~~~~

Reset abandons every training without an update, empties the queue, clears
the adaptation states, VERSION and the epoch, and gives LMS_CTRL its reset
value. The predictor fields take their reset values with the rest of the
parameter sets.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. PREADY is high
in every access phase once it has risen after reset, so accesses take two
cycles. An access is
decided on the clock edge that ends its setup phase. Read data, PSLVERR and
the acceptance of a push, RECOVER or RELEASE reflect the state before that
edge, and an accepted write takes effect on the edge that ends its access
phase. An access to
an address not in the table, a write to a read-only register, and a read of
a write-only register end with PSLVERR and have no effect (reads return
zero). Every bit that no field of the table names reads as zero, and a
write to it is ignored. STATUS has a busy and a held bit for each of the six
slots (slot s in bits 8 + s and 16 + s), so its bits 15:14 and 23:22 read as
zero.

IRQ_STATUS, IRQ_ENABLE and ``irq`` change on the same clock edge. A rejected
push sets JOB_REJECT, and an ABORT of a tag not in use sets ABORT_UNKNOWN, on
the edge that ends its access phase. A write to IRQ_STATUS or IRQ_ENABLE
acts on the same edge. A bit that an event sets on the edge of a write that
clears it stays set. In every cycle ``irq`` is high exactly when an enabled
bit of IRQ_STATUS is set, so a read of IRQ_STATUS decided on an edge returns
the bits that drove ``irq`` in the cycle before that edge.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4D540100
   * - 0x004
     - STATUS
     - RO
     - 4:0 queued jobs, with the places that jobs aborted in the queue
       keep (see Abort), 15:8 slot busy bitmap (a slot that holds a
       sector, held slots and slots in training included; the slot granted
       to the input ahead of the next sector reads as free until a sector
       starts in it), 23:16 held bitmap, 24 record available
   * - 0x008
     - IRQ_STATUS
     - RW1C
     - 0 RECORD, 1 JOB_REJECT, 2 UNKNOWN_TAG, 3 ABORT_UNKNOWN,
       4 RECORD_OVERFLOW, 5 ENC_ERROR, 6 MEMBER_DROP, 7 GROUP_BROKEN
   * - 0x00C
     - IRQ_ENABLE
     - RW
     - one enable per IRQ_STATUS bit, reset 0
   * - 0x010
     - CAPS
     - RO
     - 3:0 number of readers supported, reads 2, 4 CODE_B, reads 1
   * - 0x014
     - CLOCK_CTRL
     - RW
     - 0 ENGINE_CLOCKS_ON, reset 0
   * - 0x018
     - LMS_CTRL
     - RW
     - 0 EN0, 1 EN1, 6:4 MU, reset EN0 = EN1 = 0 and MU as in the
       algorithm specification, Noise-predictor adaptation
   * - 0x01C
     - LMS_STATUS
     - RO
     - 15:0 VERSION, 16 TRAINING, 18:17 PLACES (0 to 3)
   * - 0x040 to 0x05C
     - staging normal set
     - RW
     - the eight parameter registers below
   * - 0x060 to 0x07C
     - staging recovery set
     - RW
     - the eight parameter registers below
   * - 0x080 to 0x09C
     - active normal set
     - RO
     - as staged
   * - 0x0A0 to 0x0BC
     - active recovery set
     - RO
     - as staged
   * - 0x0C0
     - APPLY
     - WO
     - 0 copy staging normal to active normal, 1 copy staging recovery to
       active recovery, each set with its reader 1 block, all in one cycle
   * - 0x100
     - JOB_PUSH
     - WO
     - 7:0 tag, 8 in-order, 9 hold-on-fail, 10 member of a group,
       16:11 index in the group, 31:17 group number (see Outer erasure
       code)
   * - 0x104
     - ABORT
     - WO
     - 7:0 tag
   * - 0x108
     - RECOVER
     - WO
     - 7:0 held tag, 15:8 new tag
   * - 0x10C
     - RELEASE
     - WO
     - 7:0 held tag
   * - 0x110
     - TAG_UNRESERVE
     - WO
     - 7:0 tag, no effect unless reserved
   * - 0x114
     - EW0
     - RW
     - 15:0 first sample, 31:16 last sample, reset 0
   * - 0x118
     - EW1
     - RW
     - 15:0 first sample, 31:16 last sample, reset 0
   * - 0x11C
     - EW_CTRL
     - RW
     - 0 EW0 enable, 1 EW1 enable, reset 0
   * - 0x120
     - REC0
     - RO
     - 31 valid, 7:0 tag, 10:8 status, 14:12 passes, 21:16 iterations,
       24 held, 25 CODE
   * - 0x124
     - REC1
     - RO
     - 11:0 unsatisfied checks, 12 TRAINED, 23:16 VERSION
   * - 0x128
     - REC_POP
     - WO
     - any write removes the oldest record
   * - 0x12C
     - EW_READERS
     - RW
     - 1:0 readers of EW0, 3:2 readers of EW1 (see Recovery), reset 0
   * - 0x130
     - JOB_PUSH_B
     - WO
     - as JOB_PUSH, for a job of code B
   * - 0x140 to 0x16C
     - counters
     - RO
     - SECTORS, GOOD, FAILED, MISCORRECTED, ABORTED, FORMAT_ERROR, UNKNOWN,
       RECORD_DROPS, ITERATIONS, PASSES, RECOVERED, RECOVERY_MISMATCH
   * - 0x17C
     - COUNT_CLEAR
     - WO
     - any write clears every counter
   * - 0x200 to 0x21C
     - staging normal set, reader 1 block
     - RW
     - the eight reader 1 registers below
   * - 0x220 to 0x23C
     - staging recovery set, reader 1 block
     - RW
     - the eight reader 1 registers below
   * - 0x240 to 0x25C
     - active normal set, reader 1 block
     - RO
     - as staged
   * - 0x260 to 0x27C
     - active recovery set, reader 1 block
     - RO
     - as staged
   * - 0x300
     - ENC_GROUP
     - RW
     - 5:0 G, 9:8 E, 16 ENABLE, 24 CODE, reset 0 (see Write groups)
   * - 0x304
     - OEC_OPEN
     - WO
     - 14:0 group number, 21:16 G, 25:24 E, 29:28 context, 31 CODE
   * - 0x308
     - OEC_REBUILD
     - WO
     - 7:0 new tag, 9:8 context, 21:16 index a, 29:24 index b, 31 b named
   * - 0x30C
     - OEC_STATUS
     - RO
     - 0 rebuild in progress, 5:4 its context, 15:8 its tag
   * - 0x310 + 0x10 c
     - CTX_STATUS of context c (0 to 3)
     - RO
     - 14:0 group number, 15 open, 21:16 G, 23:22 E, 30:24 member count,
       31 CODE
   * - 0x314 + 0x10 c
     - CTX_FLAGS of context c
     - RO
     - 0 BROKEN, 1 NOT_COLLECTED, 2 FROZEN, 3 COLLECTING
   * - 0x318 + 0x10 c
     - CTX_BITMAP_LO of context c
     - RO
     - bitmap of collected indices 31 to 0
   * - 0x31C + 0x10 c
     - CTX_BITMAP_HI of context c
     - RO
     - bitmap of collected indices 63 to 32, as it stood at the last read
       of the context's CTX_BITMAP_LO

Every address of release 1.0 keeps its meaning, and ID keeps its value. The
addresses 0x010, 0x014, 0x12C and 0x200 to 0x27C were unmapped in release 1.0
and now hold CAPS, CLOCK_CTRL, EW_READERS and the reader 1 blocks. The
addresses 0x168, 0x16C and 0x300 to 0x34C, and bits 31:10 of JOB_PUSH and
bits 7:6 of IRQ_STATUS and IRQ_ENABLE, were unmapped or reserved before the
outer erasure code and now hold its registers and fields. The addresses
0x018 and 0x01C, and bits 12 and 23:16 of REC1, were unmapped or reserved
before the noise-predictor adaptation and now hold its registers and fields.
The address 0x130, bit 4 of CAPS, bits 6:4 of DEC_CTRL in every parameter
set, bit 25 of REC0, bit 24 of ENC_GROUP, bit 31 of OEC_OPEN and CTX_STATUS
and bit 15 of ``m_axis_tuser`` were unmapped, reserved or zero before code B
and now hold its register and fields. Every other address that was unmapped
stays unmapped.

CLOCK_CTRL.ENGINE_CLOCKS_ON set to 1 keeps the clock of every detector engine
running. At its reset value of 0 the clock of each engine is gated while the
detector holds no pass and the engine holds no work (see the architecture
specification, Engine clock gates). Every result, count, status bit and
latency is identical either way. The bit is not part of a parameter set, APPLY
does not copy it, and a write takes effect at the next clock edge. Bits 31:1
read 0.

Parameter registers
~~~~~~~~~~~~~~~~~~~

Each set is eight registers at offsets 0x00 to 0x1C from its base.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - fields
     - reset
   * - 0x00
     - TARGET0
     - 5:0 h_0, 13:8 h_1, 21:16 h_2, 29:24 h_3, signed
     - 0x00020C0A
   * - 0x04
     - TARGET1
     - 5:0 h_4, signed
     - 0
   * - 0x08 to 0x14
     - NP0 to NP3
     - NPn holds set 2n in 4:0 (p1) and 12:8 (p2), and set 2n + 1 in 20:16
       (p1) and 28:24 (p2), signed, in units of 1/16
     - 0
   * - 0x18
     - DET_SCALE
     - 2:0 DSHIFT, 10:8 ASHIFT, 19:16 OSHIFT, 27:24 OSCALE (unsigned)
     - 0x01040302
   * - 0x1C
     - DEC_CTRL
     - 2:0 OFFSET, 6:4 OFFSET_B, 10:8 PASS_CAP, 21:16 ITER_CAP, 29:24 BUDGET
     - 0x0A280621

PASS_CAP is 1 to 7, ITER_CAP 1 to 63 and BUDGET 1 to 63. A value of zero in
one of them is treated as one by the schedule, and it reads back as zero
from the staging set and, after APPLY, from the active set. The reset values give a target of
(10, 12, 2, 0, 0), offset 1 for code A and 2 for code B, six passes, 40 iterations and a budget of 10.

Reader 1 block
~~~~~~~~~~~~~~

Each parameter set has a reader 1 block of eight registers at offsets 0x00
to 0x1C from the block's base. It holds reader 1's own target, predictor
sets and DSHIFT, and the set's reader mode. ASHIFT, OSHIFT, OSCALE and the
decoder fields of the set are shared by both readers.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - fields
     - reset
   * - 0x00
     - R1_TARGET0
     - reader 1's h_0 to h_3, fields as in TARGET0
     - 0x00020C0A
   * - 0x04
     - R1_TARGET1
     - 5:0 reader 1's h_4, signed
     - 0
   * - 0x08 to 0x14
     - R1_NP0 to R1_NP3
     - reader 1's predictor sets, fields as in NP0 to NP3
     - 0
   * - 0x18
     - R1_DET_SCALE
     - 2:0 reader 1's DSHIFT
     - 0x00000002
   * - 0x1C
     - READER_MODE
     - 1:0 reader mode
     - 0

.. list-table::
   :header-rows: 1

   * - READER_MODE
     - detector input
   * - 0
     - reader 0 alone, as release 1.0
   * - 1
     - reader 1 alone
   * - 2
     - both readers, joint detection
   * - 3
     - not used, reads back as 3 and acts as 0

The algorithm specification defines the branch metric of each mode. The
reset values give reader 1 the reset target of reader 0 and a DSHIFT of 2,
in reader-0 mode.

Completion records
~~~~~~~~~~~~~~~~~~

Every packet that leaves ``m_axis`` pushes one record (tag, status, passes,
iterations, unsatisfied count, held flag, CODE, TRAINED, VERSION) into a 16-entry
FIFO and sets IRQ_STATUS.RECORD, both on one edge at most 8 cycles after the edge that
transfers the last beat of the packet. When the FIFO is full on
that edge the record is dropped, IRQ_STATUS.RECORD_OVERFLOW is set and
RECORD_DROPS is incremented. A REC_POP whose access phase ends on or before
that edge makes room, so the record is kept. Data delivery never waits for
firmware. REC0 and REC1 show the oldest record,
and REC0.valid is clear when the FIFO is empty.

TRAINED is set when the sector was taken into training on the edge that
transferred the last beat of its packet. VERSION is the low eight bits of
LMS_STATUS.VERSION held in the sector's shadow, which tells which updates
the sector was detected with. The packets without a start-beat shadow (a
recovery job, a rebuilt packet, and the status-only ABORTED packet of a job
aborted in the queue) have TRAINED and VERSION zero. A sector bound at its
start beat reports the VERSION of its shadow whatever its status.

Counters
~~~~~~~~

Counters are 32 bits. A counter that passes 0xFFFFFFFF wraps through zero
and sets no IRQ_STATUS bit, and ITERATIONS and PASSES keep the low 32 bits
of their sums. SECTORS counts sectors bound at their start
beat, not recovery jobs, GOOD to
FORMAT_ERROR count packets by status, UNKNOWN counts discarded sectors with
unknown tags, ITERATIONS and PASSES add the counts of every packet.
RECOVERED and RECOVERY_MISMATCH count rebuilt packets by status, and an
aborted rebuild counts in ABORTED. A rebuilt packet adds zero to ITERATIONS
and PASSES and is not a sector.

Meeting requests
----------------

An ABORT row below applies to the events that the ABORT meets, within the
window that Abort gives.

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - APPLY and a start beat on one edge
     - the sector gets the old set
   * - push and the start beat of its tag within 16 cycles
     - order free, see Jobs and tags
   * - abort and the binding of its tag
     - order free, one ABORTED packet either way. Its record has VERSION
       zero when the job was aborted in the queue, and the VERSION taken at
       the start beat otherwise
   * - abort and the completion, release or last beat of its sector
     - order free, the tag leaves once
   * - second ABORT of a tag and the kill or the ABORTED packet of the
       first
     - the second ABORT sets ABORT_UNKNOWN in either order and has no
       other effect
   * - push of a tag and the last beat of its previous packet within 8
       cycles
     - order free, accepted or rejected
   * - record push and REC_POP on one edge
     - both take effect, the popped record is the oldest
   * - record push into a full FIFO and REC_POP on one edge
     - the pop makes room, the record is kept and nothing is dropped
   * - RECOVER and APPLY of the recovery set in consecutive accesses
     - the recovery job takes the set that is active before the edge that
       ends the RECOVER access phase, the new set only if APPLY came first
   * - two sectors waiting for the detector or the decoder
     - the older sequence number goes first
   * - two completions ready for the output
     - the older eligible one goes first, by sequence number, with slotless
       aborts and recovery jobs ordered by completion time
   * - RECOVER or RELEASE and ABORT of the same held tag
     - APB serializes them, the first to complete wins. An ABORT after it
       sets ABORT_UNKNOWN, and a RECOVER or RELEASE after the ABORT is
       rejected with PSLVERR
   * - APPLY that changes the reader mode or reader 1's parameters between
       passes of a sector in flight
     - every pass of the sector, including the later ones, uses the mode
       and reader 1's parameters of the shadow taken at its start beat
   * - OEC_OPEN of a context and a beat of a packet being collected into
       it
     - the packet adds nothing to the new group and sets no bit
   * - OEC_OPEN of a group number and the first beat of a GOOD member
       packet of that group within 8 cycles
     - order free: the packet is collected into the new group or not
       collected (MEMBER_DROP)
   * - OEC_REBUILD of a context and the first beat of a GOOD member packet
       of its group within 8 cycles
     - order free: the rebuild is rejected and the packet collected, or the
       rebuild accepted and the packet not collected (NOT_COLLECTED)
   * - OEC_REBUILD and the last beat of a member packet of its context
       within 8 cycles
     - order free: the rebuild is rejected while the context is
       COLLECTING, or decided on the bitmap with the packet's bit set
   * - ABORT of a rebuild's tag and its packet becoming ready or its first
       beat being offered
     - order free, the tag leaves once as ABORTED
   * - OEC_REBUILD, OEC_OPEN, ABORT, JOB_PUSH, RECOVER and RELEASE with
       each other
     - APB serializes them, each decided on the state its setup edge sees
   * - reset during a collection or a rebuild
     - see Outer erasure code, Status: every context closed, the rebuild
       abandoned without a record
   * - ENC_GROUP write and a payload being taken
     - the write takes effect after its TLAST (see Write groups)
   * - RECOVER and a write of EW_READERS in consecutive accesses
     - as for APPLY, the job takes the window readers that stand before
       the edge that ends the RECOVER access phase, together with the
       reader mode and reader 1's parameters of the active recovery set
   * - landing of an update and a start beat on one edge
     - the sector's shadow gets the old predictors and the old VERSION
   * - landing of an update and APPLY of the normal set on one edge
     - both take effect. The update's readers are enabled, so APPLY leaves
       their predictor fields, which take the update, and copies every
       other field as usual
   * - landing of an update and a write of LMS_CTRL on one edge
     - the write takes effect and the update is dropped. A seed made by the
       write takes the predictors without the update
   * - a write of LMS_CTRL and the last beat of a packet on one edge
     - the training decision, its readers and MU use the value before the
       write, and the sector's update is dropped
   * - the updates of the two readers of one sector in joint mode
     - they land together on one edge, and VERSION increments once
   * - write of LMS_CTRL while sectors train or wait for training
     - their trainings run to the end, and their updates are dropped.
       Sectors taken into training after the write use the new value
   * - ABORT of a tag from the last beat of its packet until the tag is
       free
     - no packet and no counter change, the training is unaffected,
       ABORT_UNKNOWN or nothing (see Noise-predictor adaptation, Abort)
   * - reset during training
     - the training is abandoned and no update lands (see
       Noise-predictor adaptation, Reset)
