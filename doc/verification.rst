Verification plan
=================

The top level is verified by a cocotb testbench built with pyuvm and
cocotb-coverage, running on Verilator with the bound checkers and
assertions compiled in. A transaction-level model of the top is the
scoreboard. It is written from the interface and algorithm specifications
only, and it takes the result of every sector (status, dataword, passes,
iterations and unsatisfied checks) from the algorithm reference model.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - component
     - function
   * - APB agent
     - driver with random idle gaps of 0 to 3 cycles between accesses and
       random ``pprot``, monitor of every completed access
   * - sample source
     - sectors from the channel model, framed into 4,608 beats with the
       start bit, tag, erasure flags and TLAST, or with a framing fault.
       Pacing is at line rate (a credit of 5 samples a cycle, with random
       skipped cycles that the credit makes up), at full rate, or random.
       It records every stalled cycle.
   * - output agent
     - ``m_axis_tready`` with a set probability of being high, and a
       monitor that assembles packets, drops a packet cut by reset, and
       checks that TVALID and the payload hold until the transfer
   * - encoder agent
     - a 64-bit source of payloads with TKEEP and random idle cycles, well
       framed or with a wrong length or TKEEP pattern (bytes outside TKEEP
       carry random data), which abandons a payload cut by reset. A sink
       drives ``m_axis_enc_tready`` with a set probability, and monitors
       on both streams pass every accepted beat and every codeword to the
       scoreboard and check that TVALID and the payload hold.
   * - reset monitor
     - restarts the model when ``rst_n`` falls
   * - scoreboard
     - the transaction model, fed by every monitor in cycle order, and a
       parity check that expands H from the base matrix on its own and
       counts the unsatisfied checks of every codeword
   * - watchdog
     - fails a test after 150,000 cycles without a transfer on any stream,
       naming the tags and codewords still expected
   * - grant check
     - measures the rise of ``s_axis_tready`` after a packet frees a slot
       while beats wait for one, and fails a test on a rise later than 16
       cycles (see Grant after a freed slot)

The testbench drives every input port from time zero, so only the state of
the design starts at random. Every test starts from random initial state (``+verilator+rand+reset+2``) and a reset, and ends by
waiting for every expected packet and codeword and comparing STATUS,
IRQ_STATUS, every counter, every completion record and the ``irq`` pin with
the model. The test fails on any mismatch, on any tag that was expected and
never left, and on a failed assertion of a bound checker. Where a test
depends on a property of its stimulus (a sector that fails at its caps, a
parameter change that alters a result), the test computes that property
with the reference model first and fails if the stimulus lacks it.

The monitors sample a stream every cycle only while it is busy and wait for
the rise of TVALID or PSEL otherwise, and the sinks draw TREADY only while a
beat is offered. A simulator process spends most of its time in the
testbench, so fewer wake-ups per cycle shorten every test.

The decoder's cycles per iteration are read at the end of every test from
two counters of the layer sequencer, the only internal signals that the
testbench names. ``perf_layer_cycles_q`` adds the cycles between the first
reads of consecutive layers and ``perf_layers_q`` counts the layers since
reset, so an iteration takes 12 x cycles / layers on average.

Transaction model
~~~~~~~~~~~~~~~~~

The model keeps the registers, the staging and active parameter sets with
the cycle of every APPLY, the job queue, the reserved and held tags, the
framing state of the input, and the bound sectors with their sequence
numbers and parameter shadows. It checks:

* every packet bit for bit (TDATA, TKEEP, and TUSER tag, status, status-only
  flag, passes, iterations and unsatisfied count, with the reserved bits
  zero), with the data and counts of ``run_sector`` on the samples and
  erasure flags that the sector actually received and the active normal set
  before the edge of its start beat,
* every recovery job with ``run_sector`` on the held sector's samples, the
  active recovery set and the erasure windows enabled when its RECOVER was
  accepted, the held tag freed and a failed recovery held again under its
  new tag,
* every payload on ``s_axis_enc`` judged at its TLAST (528 beats, TKEEP
  0xFF and 0x0F on the last), a good one giving exactly one expected
  codeword from ``Code.encode_payload`` and any other setting ENC_ERROR
  with no codeword, and every codeword in order, beat for beat,
* that every tag leaves exactly once, and that no packet leaves for a tag
  that nothing expects,
* that an in-order packet starts only after every bound sector with an
  older sequence number has left,
* the PSLVERR of every access and the read data of every register that
  traffic does not change,
* STATUS, IRQ_STATUS, the counters and the records when the block is idle.

Where the interface specification leaves an outcome free, the model accepts
every allowed outcome within the window that the specification gives for
the meeting, counted from the edges below.

.. list-table::
   :header-rows: 1

   * - meeting
     - window
     - outcomes accepted
   * - push and the last beat of the tag's previous packet
     - 8 cycles after the edge that transfers the last beat
     - accepted or rejected
   * - push and the start beat of a tag reserved by a queued abort
     - 16 cycles after the edge that accepts the start beat
     - accepted or rejected
   * - ABORT and the binding of its tag
     - 4 cycles either side of the edge that accepts the start beat,
       counted to the edge that ends the ABORT's access phase
     - either row, with SECTORS counted or not and CODE 0 or the job's
       code in the ABORTED packet
   * - ABORT and the completion of its sector
     - first beat offered at most 4 cycles after the ABORT's edge
     - a status-only ABORTED beat, or the first beat followed by the
       ABORTED beat
   * - ABORT and the last beat of a packet that leaves whole
     - last beat transferred at most 4 cycles after the ABORT's edge
     - ABORT_UNKNOWN set or clear, and a sector with hold-on-fail
       released rather than held
   * - push and a change of a full queue
     - 16 cycles
     - accepted or rejected

The specification gives no window for the last meeting, so the model keeps
16 cycles there. A push after a RELEASE, RECOVER or TAG_UNRESERVE that frees
its tag is decided exactly, because APB serializes the accesses. A packet
already in progress at the ABORT's edge is held to the cut point given under
Abort cut point, whether it is cut or leaves whole, however long its last
beat then waits. A push within 16 cycles of the start beat of its own
sector is a fault of the stimulus, and the model stops the test. SECTORS is
checked to count bound sectors only, never a recovery job. Every read is
checked to have no bit set outside the fields of its register.

The APB monitor gives the model the edge that ends the setup phase of every
access. An access set up on or before the edge on which the block leaves
reset is checked to end with PSLVERR and to have no effect, whenever its
access phase completes.

Two tests give the model facts that the ports do not carry. A test that
times record pushes reports the edge of each push, seen as the rise of
``irq`` with RECORD alone enabled, and the model applies every REC_POP that
ended on or before that edge ahead of the push. A test that starts the
counters near their wrap writes their registers in the simulator (the only
internal signals that a test writes) and gives the model the same values.

Tests
-----

Each test is one pyuvm test class in the top-level test module. The CI set
runs a few sectors per test. The long set (``TOP_SET=long``) runs more
sectors, payloads and meeting offsets in the same tests, and adds
HardSectorInOrder. The review cases are those of the design review, R for
the findings and S for the second reading.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - StreamLineRate
     - 24 sectors at 9.25 dB with transition jitter of 0.05 bit periods in
       the long set, and 4 sectors at 9 dB without jitter in the CI set, at
       line rate, no backpressure, completion mode
     - every packet against the model, no input stall after the first
       sector, at most 7,373 cycles a sector at the input and at the
       output, at most 480 cycles per decoder iteration, and a model
       average of at most 2 passes and 8 iterations, over the sectors
       before they are sent and over the sectors as received. The stall
       count, input and output cycles per sector, first-sector latency,
       model averages and cycles per iteration are reported.
     - R1, R10, R12, use cases 1 and 3
   * - MixedStatuses
     - in-order and completion jobs with 40 % backpressure, a sector with a
       valid codeword and a wrong CRC, a noise sector with hold-on-fail
       under caps of one pass and one iteration, RELEASE twice, abort of a
       held tag
     - MISCORRECTED (never GOOD) and FAILED with the unsatisfied count,
       in-order delivery, push of a held tag rejected, second RELEASE
       rejected, held flag in the records, abort of a held tag sends no
       packet
     - R1, R3, R4, R7, R8
   * - FirstPassConvergence
     - three noiseless sectors, in completion and in-order mode
     - GOOD after one pass with zero counted iterations, as the model gives
     - R1
   * - Framing
     - a short sector, a long sector, a sector without a start bit, a sector
       cut by the next start beat, an unknown tag, and a sector without
       TLAST on beat 4,608, each followed by a good sector
     - FORMAT_ERROR under the right tag, discarded beats, UNKNOWN and
       UNKNOWN_TAG, every later sector GOOD under its own tag
     - R5
   * - DuplicateTags
     - push of a queued tag, push of a tag whose sector is arriving, push
       after its packet left, 16 queued jobs and a 17th push, then aborts of
       the queued jobs
     - PSLVERR and JOB_REJECT exactly on the rejected pushes, queued count
       in STATUS
     - R8
   * - ApplyStraddle
     - staging writes while a sector arrives, the rest of the writes across
       the next start beat with APPLY after it, then APPLY ending one edge
       before, on, and one and two edges after a start beat, alternating a
       normal set and a set capped at one pass and one iteration
     - each sector decoded with the set active before its start edge
     - R9
   * - ApplyMidSector
     - new taps and offset staged and applied after 2,000 beats of a
       sector, then the old ones applied right after the last beat of the
       next sector, at 9 dB
     - each sector decoded with the set active at its start beat, where the
       model gives a different result with the other set
     - R9
   * - AbortBinding
     - ABORT of tag 5 ending on the edge of its start beat and 3 edges
       after it (the long set adds one edge before, one after and six
       after), with tags 6 and 7 following, then tag 5 pushed again
     - one ABORTED packet, the rest of the sector discarded, 6 and 7 GOOD,
       tag 5 free again, no busy slot when idle
     - R6, S1
   * - AbortStalledSector
     - tag 8 sends 2,000 beats and stops, ABORT of tag 8, then tag 9, then
       tag 8 again
     - ABORTED packet with no further input, later sectors GOOD
     - R7, S2
   * - AbortQueuedReuse
     - job 7 queued and aborted, push of 7, a sector with tag 7, push of 7,
       a sector with tag 7, then the same with TAG_UNRESERVE on tag 12 and
       TAG_UNRESERVE of queued tag 13
     - slotless ABORTED packet, push rejected while reserved, the sector
       discarded without UNKNOWN, push then accepted and the next sector
       GOOD, TAG_UNRESERVE of a queued tag has no effect
     - S3
   * - AbortStates
     - abort of a sector after its last beat while the next one arrives,
       abort of a packet in progress under 98 % backpressure, abort of a
       tag that has left and of a tag never used
     - ABORTED outcome allowed by the abort table, a cut packet ends with
       TLAST and status ABORTED, ABORT_UNKNOWN
     - R6
   * - AbortDecoding
     - a 5 dB sector whose single invocation runs all 40 iterations, its
       successor, and ABORT of the first 3,000 cycles after the successor's
       last beat, while the successor waits for the decoder
     - status-only ABORTED packet with counts no higher than the model's,
       the successor GOOD within 12,000 cycles of the abort, a third
       sector GOOD
     - R6
   * - ResetUnderTraffic
     - six sectors held in the slots by a closed output, a codeword
       leaving ``m_axis_enc`` and the next payload arriving, reset, then an
       ID read, a waiting sample beat and a new payload in the first cycle
       after reset, then a reset in mid-sector and new jobs
     - outputs low in reset and until the second edge after it, the ID
       read completing two edges after reset, packets and codewords cut by
       reset dropped, no packet for any tag from before the reset, the
       payload after reset encoded, later sectors GOOD
     - R5
   * - SlotsFullInput
     - six sectors held by a closed output and a seventh waiting, then the
       output opened
     - every slot busy in STATUS, the seventh start beat not taken before
       the first packet has left
     - R11, use case 2
   * - HardSectorInOrder (long set)
     - one 5 dB sector among eight at 9 dB, at line rate with the full
       caps, in in-order and then in completion mode, with STATUS read
       whenever a beat waits on ``s_axis_tready``
     - the hard sector FAILED with the model's unsatisfied count, in-order
       sectors held until it leaves, later completion sectors leaving
       before it, and the input never stalled for more than 8 cycles after
       a STATUS read that showed a free slot
     - R4, R11, use case 2
   * - Registers
     - reset values, random writes, APPLY of both sets, writes to read-only
       and reads of write-only registers, unmapped and unaligned addresses,
       rejected push, unknown abort, RELEASE and RECOVER of free tags,
       IRQ_ENABLE, COUNT_CLEAR
     - read data, field masks, PSLVERR, IRQ_STATUS and the ``irq`` pin
     - R8
   * - Encoder
     - 6 random payloads (200 in the long set) with 70 % ready on
       ``m_axis_enc``, then a short payload, a long one, and payloads with
       a wrong last TKEEP, a wrong TKEEP in the middle and TKEEP 0xFF on the
       last beat, each followed by a good payload (three rounds in the long
       set)
     - every codeword against the model and with H c = 0, ENC_ERROR set by
       each wrong payload and by no good one, no codeword for a wrong
       payload
     - R13, use case 6
   * - EncoderWithReads
     - 5 payloads (9 in the long set), one of them short, while 2 sectors
       (4) are read at line rate, with backpressure on both outputs
     - every codeword and packet against the model
     - R13, use case 6
   * - RecoveryWindows
     - a 12 dB sector with an unflagged 2,000-sample thermal asperity at
       sample 20,000 and hold-on-fail under caps of 2 passes and
       8 iterations, RECOVER with a queued new tag and of a tag not held,
       RECOVER with no window under caps of 3 and 12 while two new jobs
       run, then RECOVER of the new held tag with the full caps, EW0 over
       the asperity and EW1 over samples 36,800 to 36,863
     - the rejected RECOVERs, the first recovery FAILED and held again, the
       second GOOD, each against the model with its own windows and
       recovery set
     - R8, use case 5
   * - RecoveryTwoWindows
     - two held sectors with asperities at samples 20,000 and 8,000, EW0
       set over the first, RECOVER, EW0 moved to the second and RECOVER at
       once
     - both recoveries GOOD with their own window, where the model fails
       with the other's, and the first one still in flight at the second
       RECOVER
     - S4
   * - ResetIdle
     - one sector, a STATUS read showing no queued job, no held slot and at
       most the granted input slot busy, reset, a push in the first cycle
       after reset, then sectors for the new and the old tag
     - the push accepted two edges after reset, the parameter registers at
       their reset values, both sectors GOOD
     - R5
   * - ResetMidPacket
     - reset once half the beats of a packet have left under 50 % ready, an
       ID read in the first cycle after reset, then the same tag in
       in-order mode and another tag
     - the cut packet dropped and none of its beats after reset, the ID
       read completing two edges after reset, the tag free again, both
       sectors GOOD
     - R5
   * - AbortCompleted
     - a noise sector at the full caps and an easy sector, both in-order,
       and an easy completion sector, then ABORT of the second once the
       third has left. The decoder takes the oldest waiting sector, so the
       second, which the model decodes in one pass like the third, has
       finished decoding and waits behind the first.
     - the second tag leaves after the first as one status-only ABORTED
       beat reporting its full counts or zero
     - R6
   * - AbortLastBeat
     - the last beat of a packet held on ``m_axis`` by TREADY low, and
       ABORT ending one edge (three in the second round) before that beat
       transfers
     - the whole packet unchanged, the tag leaving once
     - R6
   * - ApplyAfterStart
     - at 8.5 dB, APPLY of a set whose OFFSET is two LSB below the one in
       use, ending two edges after the start beat of a sector, then the
       next sector
     - the first sector decoded with the old OFFSET and the next with the
       new one, where the model gives different results with the two
     - R9
   * - RegisterDecode
     - a queued job, a reserved tag with its record and staged sets unlike the
       active ones, then writes and reads at every writable address plus 1, 2
       and 3 and with bit 9, 10 or 11 set, writes to all active registers,
       reads of RECOVER, RELEASE and REC_POP, writes with PSTRB 0 to 0xC and
       16 queued jobs
     - PSLVERR and zero read data with no effect on queue, reservation,
       records, counters, IRQ_STATUS, IRQ_ENABLE or any register, full-word
       writes, STATUS with 16 queued and unlisted bits zero, no PREADY wait
     -
   * - IrqCauses
     - an unknown abort, a rejected push, a slotless abort, an unknown-tag
       sector, a short payload and 16 more slotless aborts, then IRQ_ENABLE
       one bit at a time, W1C of zero, of unlisted bits and of each bit, the
       records popped, COUNT_CLEAR and one more packet
     - each cause sets its own bit only, irq follows every single enable,
       the oldest 16 records kept in order, counters zero after COUNT_CLEAR
       and counting again
     -
   * - RecordDropIrq
     - 16 slotless packets fill the record FIFO, IRQ_STATUS cleared, one
       more packet
     - IRQ_STATUS RECORD and RECORD_OVERFLOW, irq high with RECORD enabled,
       RECORD_DROPS 1
     -
   * - RecordPopMeet
     - one older record waiting, REC_POP swept from 2 cycles before to 19
       after the last beat of a slotless ABORTED packet
     - the older record popped and the new one kept at every offset
     -
   * - ErasureFlags
     - a 12 dB sector hit in lanes 0 and 1 of every beat over its first and
       last 1,600 samples, flagged on s_axis_tuser, caps of 2, 8 and 4
     - the packet against the model, where the model differs with no flags,
       with mirrored lanes and with lanes shifted by one
     -
   * - WindowBounds
     - a held 12 dB sector with an unflagged asperity, recovered at caps of
       one with EW0 at samples 20,000 to 20,999 and EW1 at 21,001 to 21,223
     - the recovery's unsatisfied count against the model, where moving any
       of the four bounds by one sample changes the result
     -
   * - ZeroCaps
     - one 8.5 dB sector under three tags with PASS_CAP, ITER_CAP or BUDGET
       zero
     - each decoded as with a cap of one, where the model differs with the
       field at its largest value
     -
   * - ResetAccessEdge
     - six resets, each with a push, a parameter write, an ID read or an
       IRQ_ENABLE write whose setup phase ends one or two edges before the
       block leaves reset
     - PSLVERR two edges after the block leaves reset, no queued job, reset
       values kept, the tags free and a later sector GOOD
     -
   * - RecoverRules
     - a held noise sector and a queued in-order job, RECOVER onto its own
       tag, RELEASE and RECOVER of the queued tag, then RECOVER, a push of
       the new tag and of the freed held tag
     - the rejections with no effect, new tag in use while its job runs,
       held tag free, SECTORS 1 and then 3 beside the recovery job
     -
   * - EncoderOverlap
     - three payloads back to back with m_axis_enc always ready
     - each payload starts before the previous codeword has left
     -
   * - EwResetValues
     - reads of EW0, EW1 and EW_CTRL after reset, writes of ones, a reset
       and the reads again
     - zero after each reset
     -
   * - IrqEdge
     - writes of IRQ_ENABLE and IRQ_STATUS, unknown aborts and a rejected
       push, then up to 8 slotless packets, 6 unknown-tag sectors and 8
       short payloads, each while IRQ_STATUS is read back to back, until
       the reads have met each cause at both phases
     - ``irq`` changing on the edge that ends each access, and in the cycle
       before every read decided equal to the bits that it returns, with the
       first read that shows a bit decided both one and two edges after
       ``irq`` rose
     -
   * - AbortReserved
     - ABORT of a reserved tag while its ABORTED packet waits at a closed
       output and again after it left, a sector with the tag, and the same
       with TAG_UNRESERVE
     - ABORT_UNKNOWN with the reservation kept, pushes rejected until the
       sector or TAG_UNRESERVE ends it, no UNKNOWN_TAG
     -
   * - ZeroCapReadBack
     - DEC_CTRL of both staging sets written with PASS_CAP, ITER_CAP, BUDGET
       or all three zero, then APPLY of both
     - the zero fields read back from the staging and the active sets
     -
   * - WindowReversed
     - a held 12 dB sector with an unflagged asperity, recovered at caps of
       one with EW0 at samples 20,999 to 20,000 and EW1 at 20,500 to 20,499
     - the recovery with no window erased, where the model differs with the
       bounds swapped and with the window read as wrapping
     -
   * - UnlistedFields
     - ones written to every read-write register and APPLY, six held
       slots, 16 queued jobs, records and every IRQ_STATUS bit, and
       commands with unlisted bits set
     - read-back of the fields only, STATUS 0x013F3F10 with bits 15:14 and
       23:22 zero, every command acting on its fields only
     -
   * - RecoverApplyMeet
     - a held asperity sector recovered with APPLY of the recovery set in
       the access after RECOVER, then in the access before it
     - both recoveries with caps of one, where the model differs with the
       other set
     -
   * - AbortHeldMeet
     - four held noise sectors, RECOVER, ABORT then RECOVER, RELEASE, and
       ABORT then RELEASE, each pair of the same tag in consecutive
       accesses
     - the first access wins, ABORT_UNKNOWN from the later ABORT, PSLVERR on
       the later RECOVER or RELEASE, the tags free and the recovery job
       held
     -
   * - RecordFullPopMeet
     - a full record FIFO, then slotless packets with REC_POP aimed from two
       edges before to two edges after the record push
     - the record kept when REC_POP ends on or before the push edge, and
       dropped with RECORD_OVERFLOW after it, the push at most 8 cycles
       after the last beat
     -
   * - CounterWrap
     - every counter written to 0xFFFFFFFF in the simulator, then 16
       slotless packets and sectors ending GOOD, MISCORRECTED, FAILED,
       FORMAT_ERROR and unknown
     - every counter past its wrap as the model counts it, no IRQ_STATUS
       bit from the wrap
     -
   * - AbortTwice
     - one tag aborted twice: on the next access while the sector arrives
       or decodes, while the kill is in flight (sector arriving or decoding
       at a closed output, its packet behind another held packet, its first
       beat offered, its packet in progress), and 3 cycles, within the free
       window and long after its ABORTED packet left
     - ABORT_UNKNOWN rising on the edge of the second ABORT and not the
       first, one packet for the tag, counters and record as the model
       gives them, the tag pushed and decoded again at the end
     -

Binding of a waiting start beat
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tests of a start beat that waits for a slot, and of the first APB
access after reset, are in ``test_binding.py``. In the tests of a waiting
start beat, six code-A sectors held by a closed output fill every slot. The
start beat of a seventh sector is taken right after the last beat of the
sixth and waits in the input buffer. A push or ABORT of its tag ends 200
cycles after that start beat, and the output opens 200 cycles later.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - LatePushWaitingStart
     - a code-B seventh sector with no job at its start beat, JOB_PUSH_B of
       its tag 200 cycles later, then an eighth sector with that tag
     - UNKNOWN 1 and UNKNOWN_TAG once the seventh sector has arrived, the
       six packets, one code-B packet of the tag and only after the last
       beat of the eighth sector
     -
   * - LatePushWaitingStartCodeA
     - as LatePushWaitingStart, with code A and JOB_PUSH
     - as LatePushWaitingStart
     -
   * - LatePushOpenSector
     - as LatePushWaitingStartCodeA, with the seventh start beat after 3,000
       beats of the sixth sector
     - a status-only FORMAT_ERROR packet for the sixth sector, the rest as
       LatePushWaitingStart
     -
   * - AbortWaitingStart
     - JOB_PUSH_B of the seventh sector's tag before its start beat, ABORT
       of the tag 200 cycles after it, a push of the tag 8 cycles after the
       ABORTED packet has left, then sectors with that tag and another
     - one status-only ABORTED packet with CODE 1, the push accepted,
       SECTORS 7 and ABORTED 1 before the later sectors, which are GOOD
     -
   * - AbortWaitingStartCodeA
     - as AbortWaitingStart, with JOB_PUSH
     - as AbortWaitingStart, with CODE 0
     -
   * - EarlyPushWaitingStart
     - JOB_PUSH_B of the seventh sector's tag 48 beats before the last beat
       of the sixth, the start beat waiting at least 400 cycles
     - the seventh sector's code-B packet as the model gives it, UNKNOWN 0
     -
   * - ResetReadyEdge
     - three resets, each with a JOB_PUSH whose setup phase ends one edge
       before, on, or one edge after the edge on which the block leaves
       reset
     - the first two end with PSLVERR two edges after that edge, with no
       job queued and the tag free. The third ends normally on the same
       edge, a second push of its tag is rejected and its sector is GOOD
     -

Jobs aborted in the queue
~~~~~~~~~~~~~~~~~~~~~~~~~

These tests check the pushes that follow aborts of queued jobs against
STATUS while the output is closed, and a flush of the queue by aborts
faster than the output takes their packets. QueueRoomAfterAborts is in
``test_bind_paths.py``.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - QueueRoomAfterAborts
     - with the output closed, 16 jobs pushed and 12 of them aborted, 12
       new pushes (the last one more than 16 cycles after the others), then
       the sector of the last tag 24 cycles after its push, and the output
       opened
     - each push accepted while STATUS shows fewer than 16 queued jobs and
       rejected once it shows 16, STATUS counting the places that the
       aborted jobs keep, the sector of the last tag GOOD if its push was
       accepted and counted in UNKNOWN otherwise, and one status-only
       ABORTED packet for each aborted job
     - Q1
   * - QueueRoomStatus
     - ``m_axis_tready`` low from reset, 16 jobs pushed with free tags and
       the first 12 of them aborted in push order, STATUS read, then 12
       pushes of tags never used
     - STATUS after the aborts counting the places that the aborted jobs
       keep, and each push accepted while STATUS shows fewer than 16 queued
       jobs and rejected with PSLVERR and JOB_REJECT once it shows 16
     - Q1
   * - QueuedAbortFlush
     - ``m_axis_tready`` high on every cycle, 16 jobs pushed with free tags,
       then 16 ABORTs in back-to-back accesses, one every 2 cycles, from the
       last tag pushed to the first
     - one status-only ABORTED packet for each tag, STATUS showing no queued
       job at the end, and ``a_retry_holds_data`` holding at the input of the
       queued-abort channel's buffer
     - Q2

The unit testbenches check the same rules at their own ports. The register
bench stops the queued-abort channel and checks STATUS and every push
against the kept places (test_status_counts_kept_places), and the channel's
valid and data through each retry while ABORTs of lower places arrive
(test_queued_abort_retry_holds). The scheduler bench stops its kill channel
to the sample buffer (test_kill_retry) and its completion channel
(test_cpl_retry) while lower slots become pending, and the output bench cuts
a packet whose hard-decision read waits behind a full buffer
(test_read_retry_cut). Both benches bind the buffer checker to every buffer.

Abort paths
~~~~~~~~~~~

These tests follow an ABORT into the job queue with the output stalled and
into a completion that reaches the output just after the ABORT's access
edge. They are in ``test_abort_paths.py``.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - AbortQueuedStalled
     - ``m_axis_tready`` low, 16 jobs pushed, 8 of them aborted, then 8
       more pushes, and the output opened
     - each later push accepted while STATUS shows fewer than 16 queued
       jobs and rejected once it shows 16, STATUS counting the places that
       the aborted jobs keep, one status-only ABORTED packet for each
       aborted job
   * - AbortFormatCompleted
     - short sectors of 40 beats that end with FORMAT_ERROR, each aborted
       with its write started 0 to 8 cycles after its TLAST, output ready
     - one status-only beat with TDATA zero, ABORTED unless the ABORT met
       the TLAST or the first offer within 4 cycles

Grant after a freed slot
~~~~~~~~~~~~~~~~~~~~~~~~

The grant check runs in every top-level test and takes the state of the
slots from the model. On the edge that transfers the last beat of a packet,
a case is open when ``s_axis_tvalid`` is high, ``s_axis_tready`` is low, the
sector on the input has at most two beats taken or its start beat is on
offer, and all six slots are known busy. A slot is known busy while it holds
a bound sector that has finished arriving or has more than two beats, a
recovery job or a held sector. When the model shows that the packet frees
its slot, ``s_axis_tready`` must rise within 16 cycles of that edge. The
figure of a case is the number of cycles from that edge to the edge on which
``s_axis_tready`` rises, so a rise first sampled on edge E + 5 after a last
beat on edge E counts 4. A case whose stimulus drops ``s_axis_tvalid``
before the rise, or that reset ends, is not checked. Each test logs the
number of cases checked and the worst figure (``grant_checked`` and
``grant_worst_rise`` in the metrics).

The check leaves out the cases that the interface specification does not
bound or in which the model cannot tell whether a slot is freed.

.. list-table::
   :header-rows: 1

   * - case
     - reason
   * - status-only ABORTED packet of a job aborted in the queue, rebuilt
       packet
     - no slot
   * - packet of a sector whose ABORT met its binding
     - the job may have ended in the queue
   * - packet of a sector that ended after one or two beats
     - the sector may have ended while it waited in the input buffer
   * - packet whose ABORT came within 16 cycles before its last beat
     - the ABORT may meet the last beat and release the slot itself
   * - held packet, packet of a sector taken into training or whose
       training is not yet known
     - the slot stays busy
   * - beats on the input that are discarded, or a beat without the start
       bit while no sector is open
     - the beats may not need a slot
   * - a slot that may still be training, or a sector that may wait in the
       input buffer, among the six
     - the slots are not known to be busy

The directed tests are in ``test_grant.py``. Six sectors fill the slots at
full rate with the output closed, and the start beats of three more sectors
each wait for a slot in turn. For each waiting start beat, STATUS shows every
slot busy, and the test then drives ``m_axis_tready`` until one packet has
left and holds it low again. The test requires that the grant check
measured a rise for that packet, so a run in which the input never waited
or no slot was freed fails.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - GrantAfterFreedSlot
     - code A sectors in completion mode, ``m_axis_tready`` high while a
       packet leaves
     - a checked rise after each of the three packets, every packet
   * - GrantAfterFreedSlotCodeB
     - as GrantAfterFreedSlot, with JOB_PUSH_B sectors
     - as GrantAfterFreedSlot
   * - GrantAfterFreedSlotInOrder
     - in-order jobs, codes A and B alternating
     - as GrantAfterFreedSlot
   * - GrantAfterFreedSlotRandomOutput
     - codes B and A alternating, ``m_axis_tready`` high with probability
       0.5 while a packet leaves
     - as GrantAfterFreedSlot
   * - GrantAfterFreedSlotJoint
     - sectors of the two-reader channel in joint mode
     - as GrantAfterFreedSlot
   * - GrantAfterStatusOnlyPacket
     - a first sector of 1,000 beats, which ends with FORMAT_ERROR
     - its status-only packet first out, with a checked rise, then as
       GrantAfterFreedSlot
   * - GrantAfterHeldSlot
     - in-order jobs under caps of 2 passes, 8 iterations and a budget of 4,
       the first a hold-on-fail job whose sector has an unflagged thermal
       asperity and fails, then RELEASE of its tag 400 cycles after its
       packet
     - the held packet first out, the start beat still waiting 400 cycles
       later, and a rise after the RELEASE, whose figure is logged
       (``release_rise``) because no bound applies

Two readers
~~~~~~~~~~~

Every release 1.0 test runs in reader-0 mode, the reset mode, with reader
1's lanes of ``s_axis_tdata`` and its erasure flags on ``s_axis_tuser``
driven with random data from a generator of their own, so reader 0 receives
exactly the beats of release 1.0. These tests never write a reader-1
register. Their probe of unmapped addresses follows the new register map, in
which 0x010, 0x12C and 0x200 to 0x27C are taken.

The tests of the second reader are in ``test_readers.py``. Their sectors
come from the two-reader channel model, both readers carry the same bits
unless one reader's lanes are random, and the parameter set is the one that
the stimulus fits to each reader, in joint mode unless the test changes it.
The model computes every result with both readers' samples and flags and
the reader fields of the set that the sector or recovery job captured.

A packet leaves a sector's decoding time after the sector's last beat, so
the spacing of the first and the last packet of a stream also holds the
difference of their decoding times, about 425 cycles for each iteration more in
the last sector. The two stream tests therefore take the output rate between
the two sectors farthest apart that the model decodes in the same passes and
iterations, and require such a pair at least half the stream apart. They
also report the spacing of the first and the last packet.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - JointStream
     - 5 joint-mode sectors at 6.25 dB without jitter, at line rate and
       without backpressure. The second has 400 flagged samples on reader
       0, the third 400 on reader 1, and the fourth a flagged stretch on
       each reader, the two overlapping by 200 samples. The first and the
       last sector carry no flags.
     - every packet against the model, no input stall after the first
       sector, at most 7,373 cycles a sector at the input and the output,
       at most 480 cycles per iteration, a model average of at most 2
       passes and 8 iterations, and more iterations in the model for
       reader 0 alone
     - use case 1
   * - JointStreamLineRate (long set)
     - 24 joint-mode sectors at 6.25 dB with transition jitter of
       0.05 bit periods, at line rate, without backpressure
     - as JointStream, over the 24 sectors
     - use case 1
   * - Reader1Sector
     - a joint sector, a sector in reader-1 mode with random lanes and
       flags on reader 0, then a joint sector with 400 flagged samples on
       reader 1, each mode applied between sectors
     - each packet against the model, where the model fails the reader-1
       sector in reader-0 and in joint mode
     -
   * - ModeApplyBetweenPasses
     - a joint sector at 5.5 dB with a budget of 10 iterations, APPLY of
       reader-0 mode 1,000 cycles after its last beat, while pass 1 runs,
       then a second sector
     - the first sector decoded in joint mode in every pass, with 2 or more
       passes in its packet, and the second in reader-0 mode, where the
       model differs with the other mode and with the later passes of the
       first sector in reader-0 mode
     - T1
   * - ApplyModeEdge
     - three multi-pass sectors, each with its start beat accepted one edge
       before, on, and one edge after the edge that ends an APPLY access
       that changes the reader mode and reader 1's target or DSHIFT
     - the old set for the first two sectors and the new set for the third,
       in status, passes, iterations and unsatisfied count, with the edge
       alignment checked from the monitors, where the model differs with
       the other set, the other mode alone and the other reader-1 block
       alone
     - T1
   * - RecoveryReaderWindow
     - a held joint sector with an unflagged 2,000-sample asperity on
       reader 1 at sample 20,000, EW0 over it with EW_READERS selecting
       reader 1, RECOVER, then at once APPLY of a recovery set in reader-0
       mode with other targets, EW_READERS set to reader 0 and EW0 moved
     - the recovery GOOD with the set and reader select of its RECOVER,
       where the model differs with the new set, with the window on
       reader 0, on both readers, and with no window
     - T1, use case 5
   * - ReaderRegisters
     - reads of ID, CAPS, EW_READERS and the four reader-1 blocks after
       reset, random writes to the staging blocks and EW_READERS, mode 3,
       APPLY of each set followed at once by reads of its active blocks,
       writes to the active blocks, CAPS and ID, and accesses around the new
       addresses
     - reset values, field masks, PSLVERR, both blocks of a set copied by one
       APPLY, ID 0x4D540100 and CAPS 2 unchanged by writes, neighbours of
       the new registers unmapped
     - T2
   * - ResetUnderTrafficJoint
     - six joint sectors held in the slots by a closed output and a seventh
       waiting, reset, a read of READER_MODE in the first cycle after it,
       then joint mode applied again and two sectors
     - READER_MODE 0 two edges after reset, no packet from before the
       reset, later sectors against the model in joint mode
     - R5

Clock gating
~~~~~~~~~~~~

Each detector engine has its own clock gate, closed while the detector is
idle and the engine is empty, unless CLOCK_CTRL.ENGINE_CLOCKS_ON is set. No
result depends on the gates, so the model keeps CLOCK_CTRL as a plain
register and checks every packet, count and status bit as before. The
release 1.0 and two-reader tests run with gating on, the reset value, and
their probes of unmapped addresses take 0x018 where they took 0x014, which
CLOCK_CTRL now holds.

The testbench reads three signals of mt_det through the public list:
``engine_clock_en`` (one enable per engine), ``detector_idle`` and
``engine_empty`` (one flag per engine). The tests of ``test_gating.py`` hold
every enable to its rule in every cycle: open from the third edge of a
reset until the block has left it, open in every cycle while
ENGINE_CLOCKS_ON is set (from the second edge after the write), and
otherwise closed exactly in the cycles in which the detector is idle and
the engine is empty. The stream tests count, for each engine, the cycles
with its gate closed (the gated share) and the cycles with the detector
idle and the engine empty (the idle-and-empty share) from the first beat
of the stream until the block is quiet after the last packet, fail if the
first falls short of the second for any engine, and report both.

Two tests run one stimulus twice, each time from a reset, once with gating
on and once with ENGINE_CLOCKS_ON set. Every access of these runs goes
without a gap, the sectors come at full rate and the output is always
ready, so no random draw of the testbench moves an event between the runs. The packets (every beat, and the cycles of the first
and last beat counted from the reset) and the edges of every detector go
and every return to idle must be equal in both runs, besides the model's
checks of each run.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - GateRegister
     - CLOCK_CTRL read after reset, written with each reserved bit set and
       clear and with bit 0 set and clear, APPLY of both sets, accesses at
       0x015 to 0x018, 0x01C, 0x414 and 0x814, then reset
     - reset value 0, only bit 0 kept, APPLY and neighbours leave it alone,
       PSLVERR at the neighbours and aliases, 0 again after reset, the gates
       all open with bit 0 set and all closed with it clear while idle
     - G4, G5
   * - GateReset
     - a sector after the power-up reset from random initial state, reset
       with every gate closed, then reset at a random point of the next
       sector's pass with every gate open, then two sectors
     - every packet against the model, the gates open in reset and closed
       again after it, the enable rule in every cycle. Run with seeds 1, 2
       and 3, which give other initial states and reset points.
     - G1
   * - GateFirstGo
     - after the power-up reset and after a reset in the run, a push in the
       first cycle, the parameter set and APPLY with no gaps, and the start
       beat on the first edge the push window and the APPLY allow, at full
       rate
     - the packet against the model and the enable rule in every cycle, the
       cycles from reset to the go reported. The earliest go follows the
       sector's 4,608 beats, so it finds the gates closed.
     - G1
   * - GateKillStates
     - one sector whose pass runs to its end, for the pass length, then one
       ABORT per sector at full rate: from 2 cycles before to 3 after the
       expected go, 8 and 40 cycles into the pass and half way, twice in a
       row, together with the abort of the next sector as it arrives, and
       at every cycle from 16 before to 3 after the end of the pass (9 of
       these in the CI set)
     - every packet against the model (the killed sector and the next one,
       whose pass follows the killed one), the enable rule in every cycle,
       passes whose end the abort moved (one of them past the end of an
       unkilled pass, from an abort in its last cycles) and a pass that ran
       as if unkilled. Each abort is reported with the pass length it gave.
       An abort takes effect in the detector only while it runs a pass, so
       the edges of the detector's later states are found by the sweep and
       not named.
     - G3
   * - GateKillNextGo
     - held noise sectors, then pairs of RECOVER: the first recovery killed
       half way through its pass and 10 cycles before its end (also 3 cycles
       after its go in the long set) while the second waits for the
       detector, run with gating on and again with ENGINE_CLOCKS_ON set
     - the next go at most 16 cycles after the detector returns to idle,
       every packet against the model, the two runs equal, the enable rule
       in every cycle
     - G3
   * - GateToggle
     - a held noise sector recovered in 3 passes of 2 iterations each
       and a sector at line rate, with CLOCK_CTRL toggled every 60 to 400
       cycles throughout
     - both packets against the model, the enable rule in every cycle, at
       least 4 toggles in mid-pass and 2 between passes of the recovery
     - G5
   * - GateOffStream
     - 4 sectors at 9 dB back to back at full rate, run with gating on and
       again with ENGINE_CLOCKS_ON set
     - the two runs equal, every packet against the model, no gate closed
       with the bit set, and the gated share against the idle-and-empty
       share in the run with gating on
     - G5
   * - StreamLineRate, JointStream, JointStreamLineRate (long set)
     - as above
     - also the gated share of every engine at least its idle-and-empty
       share, both reported
     - G5

Outer erasure code
~~~~~~~~~~~~~~~~~~

The model follows the outer code in two parts beside the existing ones. Its
write-group part counts good payloads at the encoder input, applies an
ENC_GROUP write at the payload boundary that the interface gives, and
expects every codeword with its ``m_axis_enc_tuser``, the parity codewords
formed from the data payloads with the log and antilog tables of
``mtmodel.outer``. It also fails an input beat that is taken between the
TLAST of the G-th good payload and the last beat of the G-th data codeword.
Its read-path part keeps the four contexts (group, G, E, bitmap, flags and
the two sums), decides the collection of every GOOD member packet at the
edge that transfers its first beat, sets the bit or BROKEN at its last
beat, checks every OEC_OPEN and OEC_REBUILD answer against the rules of the
interface, and expects each rebuilt packet (tag, status, rebuilt payload and
CRC-32, record and counter) or its ABORTED outcome after a kill.

Where the interface leaves an outcome free (an open or a rebuild within
8 cycles of a first beat, a rebuild or a register read within 8 cycles of a
last beat, the end of FROZEN, an ENC_GROUP write within 2 cycles of the
first beat of a payload), the model keeps every state the rules allow, and
each later observation (a PSLVERR, a register read, IRQ_STATUS, a packet or
a codeword) keeps only the states that agree with it. An observation that no
state allows is a mismatch. A rejected rebuild that met every rule is
allowed only if a member packet of its group is collected with a first beat
at most 8 cycles after the decision edge.

A second implementation of the code, ``dv/tests/top/outer_code.py``, forms
products by carry-less multiplication and reduction and inverses by
exponentiation, without tables. It checks that both sums of a group's
payloads are zero and solves one or two missing payloads. The model tests
of ``test_outer.py`` hold the model's tables, parity, solve and check to it
in both directions for G = 1, 2, 8 and 62 and E = 1 and 2, with every
one- and two-missing combination for G up to 8, and drive the model through
every rejection rule, every reason for a member not to be collected, the
kill before and during a rebuilt packet, and the meetings above.

The write-group tests are in ``test_outer_write.py``. Each checks every
codeword against the model and H c = 0 through the scoreboard, splits the
codewords into groups by their sideband, checks the CRC-32 of every parity
codeword with zlib, and checks every group's payloads with the second
implementation. The data codewords must carry the good payloads in the
order they were sent.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - WriteGroups
     - three groups in a row each with G = 1 and 8 and E = 1 and 2, random
       input gaps and 70 % output ready
     - three closed groups of G data and E parity codewords for each size,
       the sideband on every beat
   * - WriteGroupsLarge (long set)
     - the same with G = 62 and E = 1 and 2
     - as WriteGroups
   * - WriteGroupHold
     - G = 1 and 2 with E = 1 and 2, the next group's first payload
       offered at once after the G-th, and the payload after the second
       group offered at once and paused 400 cycles half way
     - both waiting payloads taken only after the G-th data codeword has
       left, three closed groups
   * - WriteGroupLengthError
     - a short and a long payload inside a group of G = 3, E = 2, and a
       short payload in place of the second of G = 2, E = 1
     - no codeword and no count for either, ENC_ERROR, both groups closed
       with the good payloads alone
   * - WriteGroupRegister
     - ENC_GROUP written before the G-th payload, while the parity of a
       complete group is pending, between its two parity codewords, in the
       middle of the G-th payload and of an earlier one, and with ENABLE
       clear
     - a partial group leaves without parity, a complete group's parity
       always goes first, a payload in progress belongs to the old
       settings, ENABLE clear gives sideband zero
   * - WriteGroupReject
     - ENC_GROUP with ENABLE set and G = 0, E = 0 or 3, and G + E = 65,
       inside a group, then G + E = 64 and ENABLE clear with every bit set
     - PSLVERR, ENC_GROUP unchanged and the group unaffected, the largest
       groups accepted, only the named fields read back
   * - WriteGroupReset
     - reset during the first parity codeword of a group with G = 1, E = 2
     - the codeword cut, ENC_GROUP zero after reset, the next codeword
       with sideband zero

Outer erasure code, read path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read-path tests of the outer erasure code are in ``test_outer.py``,
with their stimulus, monitors and cover points in ``outer_read.py``. Each
member sector carries a payload of a group through the channel model. The
group's parity payloads come from the model, and the independent NumPy check
(``outer_code.py``) confirms every group before it is sent. A rebuilt
packet is compared with the payload that was written, or for a group with
a replaced member with the independent check's solve over the members that
were collected, and the scoreboard compares it with the model as well. The
normal set caps decoding at 2 passes and 8 iterations with a budget of 4,
so a member at 12 dB decodes and one at 5 dB fails quickly. Each test asks
the model for the status of every member after it has left and fails when
the stimulus missed the case it was built for. Registers probes unmapped
space at 0x170 where it took 0x168, which the RECOVERED counter now holds.

The rebuild latency is counted from the edge that ends the setup phase of
the OEC_REBUILD access to the first edge at which the first beat is on
offer, with the output idle and ready. The lost cycles of ``m_axis`` are
the cycles inside a packet (from its first transfer to its last) with
``m_axis_tready`` high and ``m_axis_tvalid`` low. OecStream counts them
for the same sectors read twice, outside any group and as one group, and
requires no more with membership than without.

Where the meeting table leaves the order free, the tests accept either
outcome and check that exactly one happened. At offsets beyond the 8 cycles
of the table they require the outcome that the order gives.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - OecRebuild
     - a group written through the encoder in group mode (G = 4 and E = 2 in
       the CI set, G = 16 in the long set) and read back, two data members
       at 5 dB, which fail
     - the written group against the independent check, the context's
       bitmap and count, both data payloads rebuilt (a and b, then b and a)
       equal to the written ones with status RECOVERED and their CRC-32,
       RECOVERED counter, OEC_STATUS idle, the latency of each rebuild
     -
   * - OecMissingSets
     - every set of one missing data index, and with E = 2 every pair with
       at least one data index, of groups with G = 2 (G = 2 to 4 in the long
       set) and E = 1 and 2, four contexts a batch
     - context state before each rebuild, every data index of the set
       rebuilt equal to the written payload, the latency of each rebuild
       (at most 600 cycles)
     -
   * - OecMismatch
     - E = 2 with the member at index 1 replaced by another payload and
       index 0 missing, E = 1 with its parity replaced, and E = 2 with two
       missing and a replaced member
     - RECOVERY_MISMATCH twice for the first (the context is unchanged),
       RECOVERED for the others (no check is made), data equal to the
       independent solve, both counters
     - O6
   * - OecCommands
     - contexts whose bitmaps make each rule of OEC_REBUILD fail alone,
       OEC_OPEN with G = 0, E = 0 and 3, G + E = 65, a group number open
       elsewhere, the largest groups, and commands while a rebuild is held
       at its first beat
     - every rejection with PSLVERR, FROZEN and OEC_STATUS during the
       rebuild, a push of its tag rejected, both rebuilt payloads afterwards
     -
   * - OecCollection
     - in-order members of a group that is not open, out of range, a
       duplicate with other data, a MISCORRECTED member, and members at
       indices 2, 35 and 41 of a group with G = 40
     - NOT_COLLECTED where the group is open, MEMBER_DROP and ``irq``, the
       sums untouched by the duplicate (rebuild), CTX_BITMAP_HI zero before
       the first read of the low half and as it stood at the last one
     - O1, O2
   * - OecBroken
     - a member held after 5 beats, then aborted, a queued member aborted
     - COLLECTING and the rebuild rejected while it is held, BROKEN and
       GROUP_BROKEN after the cut, the rebuild rejected as broken, an open
       clearing it and a rebuild after it
     -
   * - OecHeldMembers
     - hold-on-fail members with an unflagged thermal asperity, recovered
       with an erasure window: one while a rebuild of its own index holds
       the context frozen, one after its context was opened for another
       group
     - the recovered members GOOD and not collected, NOT_COLLECTED only on
       the frozen context, MEMBER_DROP, both rebuilt payloads equal to the
       written ones
     - O1, O2
   * - OecRebuildAbort
     - ABORT of a rebuilt tag in the check pass, ready behind a held sector
       packet, with its first beat on offer, after 100 beats (twice), and at
       3 delays from acceptance (11 in the long set), each followed by the
       next rebuild as soon as the aborted packet has left
     - one packet of the tag in the allowed form, ABORT_UNKNOWN for the
       second ABORT, the next rebuild accepted at most 8 cycles after the
       aborted packet left and its data whole
     - O4
   * - OecMeetings
     - OEC_OPEN in the middle of a collected packet, to another group and to
       the same group, OEC_OPEN and OEC_REBUILD against the first beat, and
       OEC_REBUILD against the last beat of a member, at offsets of -12
       and 12 cycles (from -12 to 12 in the long set)
     - the cut-off packets add no bit and no sum (rebuild), exactly one
       outcome at each meeting, the outcome of the order beyond 8 cycles
     - O1, O2
   * - OecReset
     - reset in a collected packet, in a check pass and in a rebuilt packet,
       OEC_OPEN in the first cycle after reset and set up before the block
       leaves it
     - every context closed and OEC_STATUS idle in the first cycle after
       reset, no packet of the abandoned rebuild, its tag free, the open
       set up in reset rejected, a clean rebuild afterwards
     -
   * - OecStream (long set)
     - the 24 sectors of StreamLineRate's long set as one group of 22 and
       2, read once outside any group and once as members
     - both runs at most 7,373 cycles a sector at input and output, no
       input stall after the first sector, the lost cycles of ``m_axis``
       with membership at most those without, the context's bitmap
     - O5

Noise-predictor adaptation
~~~~~~~~~~~~~~~~~~~~~~~~~~

The top-level tests of the adaptation are in ``test_lms.py``. The
transaction model follows the adaptation from the accesses, the packets and
the records alone. It keeps LMS_CTRL with the cycle of every write (each
write starts an epoch), applies the APPLY exception for the enabled readers,
seeds a reader's state when its enable is set, and computes the predictors
of every version itself, in training order, with the statistics, update and
publish of the model's ``lms`` module. The landing edge of an update is a
matter of timing, so the model keeps, for each start beat, the versions that
the LMS_STATUS reads and the records before it allow. It checks the packet
against each of them and narrows them with the record's VERSION. An update
that a write of LMS_CTRL may have dropped is placed by the first VERSION read
after the write. The model decides TRAINED from the final status, the job
kind, the shadow's mode and the enables before the last-beat edge. It
accepts a GOOD sector that does not train only where its count of places,
taken from the trained sectors and the landings seen so far, shows all three
taken, and flags TRAINED where a later VERSION read shows three earlier
updates still pending at the last beat. Every read of LMS_STATUS is checked
for a VERSION within the versions possible, for no more places than the
model counts, and for every update answered within 6,900 cycles of its last
beat. Each test reads the records as they come, so that none is dropped, and
at the end waits for PLACES and TRAINING to read zero and compares both
readers' active predictor sets with the model.

At the use-case-1 point (9.25 dB, jitter 0.05) every coefficient of the
least-squares fit is within 1 LSB of zero, so the convergence target is met
there from the start. The tests that need the predictors to move therefore
run at 12 dB with a jitter of 0.15, where the fit reaches 6 LSB and all-zero
predictors still decode, and LmsTracking moves the channel from the first
point to the second. LmsConvergenceJitter and LmsJointConvergenceJitter keep
the use-case-1 SNR of their mode and raise the jitter to 0.10 (reader 0) and
0.12 (joint), close to the largest that each mode decodes in the study of
the adaptation. There the fit reaches 2 LSB, so all-zero predictors start
outside the target. Both tests count the trained sectors after which every
coefficient read back stays within 1 LSB of the fit.

The edge tests place accesses and start beats on exact edges. A held last
beat is released on a chosen edge, a write starts two edges before the edge
that ends its access, and a start beat follows its gate by one edge. The
landing edge is found with probes. Each probe trains one sector and binds a
two-beat sector (FORMAT_ERROR) a given number of edges after its last beat,
and the probe's record shows whether the update had landed. Back-to-back
VERSION reads bound the edge first, so three or four probes find it.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - LmsReader0
     - six GOOD sectors from all-zero predictors in reader-0 mode, EN0 set,
       output ready 80 percent of cycles
     - every packet, count, status and record, six updates, reader 1
       unchanged, the final predictors
     - L1
   * - LmsJoint
     - four joint-mode sectors from all-zero predictors with both enables,
       then EN1 alone with a reader-0 sector and a reader-1 sector
     - both readers trained, the reader-0 sector not trained, the reader-1
       sector trained for reader 1 only
     -
   * - LmsOff
     - three GOOD and one MISCORRECTED sector with both enables clear and MU
       and reserved bits written
     - TRAINED and VERSION zero in every record, LMS_STATUS zero, the
       predictors as applied
     -
   * - LmsQueueFull
     - five GOOD sectors held at the output, then released back to back
     - three trained, the fourth and fifth not, PLACES 3, their slots free
       while three stay busy, a later sector trained
     - L2
   * - LmsAbortAfterLast
     - ABORT of a trained sector's tag 1 to 4 edges after its last beat
     - one packet, TRAINED set, the update landed, ABORT_UNKNOWN set or not
     - L3
   * - LmsAbortCut
     - ABORT in the middle of a GOOD packet
     - the packet ABORTED, TRAINED clear, no update, the next sector trained
     - L3
   * - LmsNoTrain
     - FAILED, MISCORRECTED, ABORTED (in its input) and FORMAT_ERROR
       sectors, a held sector recovered GOOD with an erasure window, and a
       GOOD sector with 400 flagged samples
     - only the flagged sector trains, the recovery job's record with
       VERSION zero
     -
   * - LmsControlWrites
     - LMS_CTRL (enabled with MU 3, or disabled) written 1 edge before, on
       and 1 edge after a last beat, then written halfway through a
       training and from 2 edges before to 2 edges after the landing edge
     - TRAINED and the updates landed as the specification gives for each
       edge, the landing edge unchanged over the sweep
     - L4
   * - LmsMeetings
     - a GOOD sector bound on the landing edge and one edge later, APPLY
       from one edge before to one edge after it, APPLY with EN0 clear and
       set, and a seed by disable, APPLY and enable
     - the record's VERSION of each bound sector, every active field after
       each APPLY, the predictors after the seed and its update
     - L4
   * - LmsJointMeeting
     - three joint-mode sectors with both enables, one predictor register of
       each reader read in turn around each landing
     - one VERSION step an update, both registers changed within one pair
       of reads where the update changes both
     -
   * - LmsReset
     - reset 500 cycles after a trained sector's last beat, an LMS_STATUS
       read and a start beat in the first cycle after reset
     - LMS_STATUS zero, LMS_CTRL at its reset value, all predictors zero,
       training from them afterwards
     -
   * - LmsStream (long set)
     - the 24 sectors of StreamLineRate's long set with EN0
     - every GOOD sector trained, no input stall after the first sector, at
       most 7,373 cycles a sector at input and output, the worst training
       time from the last beat to the first VERSION read showing it (at
       most 2,300 cycles)
     - L2
   * - LmsJointStream (long set)
     - the 24 sectors of JointStreamLineRate with both enables
     - as LmsStream, with the output rate taken as in JointStreamLineRate
       between the two sectors farthest apart that decoded with the same
       work
     - L2
   * - LmsConvergence (long set)
     - from all-zero predictors at the use-case-1 point with jitter, in
       reader-0 mode, then both readers in joint mode
     - after 24 trained sectors every coefficient within 1 LSB of the
       quantized fit, and the number of updates to get there
     - L1
   * - LmsTracking (long set)
     - converged as in LmsConvergence, then the channel moved to 12 dB with
       a jitter of 0.15
     - within 1 LSB of the new fit after 24 more trained sectors
     - L1
   * - LmsConvergenceJitter (long set)
     - 28 trained sectors from all-zero predictors in reader-0 mode at
       9.25 dB with a jitter of 0.10, the predictors read after each
       landing
     - a fitted coefficient of at least 2 LSB, every read-back set as the
       model has it, within 1 LSB of the fit for good after at most 24
       trained sectors
     - L1
   * - LmsJointConvergenceJitter (long set)
     - as LmsConvergenceJitter with both readers in joint mode at 6.25 dB
       and a jitter of 0.12, where a few sectors are not GOOD
     - as LmsConvergenceJitter, for both readers
     - L1
   * - LmsJointTracking (long set)
     - converged as in LmsConvergence's joint half, then the channel moved
       to 10 dB with a jitter of 0.20
     - within 1 LSB of the new fit for both readers after 24 more trained
       sectors
     - L1
   * - LmsHardSector (long set)
     - HardSectorInOrder's sectors with EN0, in-order and completion
     - no stall with a free slot, every GOOD sector trained
     -

Outer erasure code, unit testbenches and proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The read path's unit ``mt_oec`` has a cocotb testbench of its own in
``dv/tests/unit/oec`` (``make test-oec``), built with the register-file
models. Its expected values come from ``oec_ref.py``, a GF(2^8) computation
in NumPy written for the testbench, with the CRC-32 of ``zlib``. Its eleven
tests collect groups with G = 1, 2 to 8 and 62 and E = 1 and 2, rebuild every
kind (one missing, two data, data and parity), fail the check, kill a rebuild
in its setup, its check pass, on the cycle of the hand-over, with the
completion handed but not taken, in the middle of the stream and after its
last beat (each followed at once by the next rebuild), open contexts at
every offset around a packet with and without gaps between beats, place
rebuild commands around a member's first and last beats, send frozen,
duplicate, out-of-range and unbound members and cut packets, apply
backpressure, reset during a collection and a rebuild, and run random
traffic in which a stand-in of the register unit decides every command.

The register unit has a testbench of its own in ``dv/tests/unit/reg``
(``make test-reg``), which drives the context state, the records and the
lookups and checks every new register, every rejection of ENC_GROUP,
OEC_OPEN and OEC_REBUILD, the timing of the command pulses, the kill of a
rebuild and a second ABORT, the tag in use from acceptance to its record, the
counters, the bitmap latch, the interrupt bits and the membership table, and
decides 1,500 random commands a seed against a Python version of the
acceptance rules. The output unit's testbench (``run_ctl.py --bench out``)
checks the collection beats, the rebuilt packets, the kill in every state,
the drain and the done pulse against a reference of its own. The encoder's
group mode has ten tests in ``test_mt_enc_group.py`` with a GF(2^8)
computation of their own.

``formal/mt_oec_rbd.sby`` proves the rebuild engine's bookkeeping unbounded
by PDR at two words a payload: one completion per rebuild under its own tag,
a status-only ABORTED completion only after a kill before the hand-over,
beats only after a data completion and none after the last or the marker,
busy until the done pulse, reads only while the context is frozen and not
after a kill, and no hang while the output takes what is offered. Its
properties are the assertions of ``mt_oec_rbd_chk``, which the unit and
top-level tests run as well.

Code B
~~~~~~

The top-level tests of code B are in ``test_codeb.py``. The transaction
model takes each job's code from the register that pushed it and carries it
to the binding, the slot, the packet's length and TUSER bit 15, and the
record. A sector's expected result is the model's decode in its code with
the offset of that code from the shadow. The encoder's scoreboard checks
every codeword's H c = 0 with the parity-check matrix of its own code, and
the model judges a payload's length against the code in force in each
possible state of the encoder. A code-B sector trains over information bits
4 to 33,023, and the bits after block 128 add nothing to the sums. The
decoder's layers and cycles are read apart for each code, and each code's
iteration figure is its own layer count times its cycles per layer.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - CodeBPushes
     - JOB_PUSH and JOB_PUSH_B interleaved, with rejections of a full queue
       and a tag in use, sectors of both codes in both delivery modes
     - every packet (264 or 258 beats), TUSER bit 15, record and count, the
       in-order packets of both lengths in sequence order
     - B5
   * - CodeBAborts
     - an ABORT cutting a code-B packet, and one of a queued code-B job
     - the cut packet, the status-only packet of code A of the queued job
     -
   * - CodeBRecover
     - use case 5 with a code-B sector, held and recovered with an erasure
       window
     - code B kept by the recovery job, recovered whenever the model
       recovers
     -
   * - CodeBOffsetApply
     - OFFSET_B written and applied mid-sector
     - the new offset from the next sector on, OFFSET never used for code B
     -
   * - CodeBOuterGroup
     - a code-B group (G = 3, E = 2) written through the encoder with
       ENC_GROUP.CODE set, read back with a failed member, and a code-A
       member of the group
     - the rebuilt 258-beat packet, NOT_COLLECTED and MEMBER_DROP for the
       code-A member, CTX_STATUS bit 31
     -
   * - CodeBLms
     - reader-0 adaptation over sectors of both codes from all-zero
       predictors
     - every packet, record, VERSION and the final predictors
     -
   * - CodeBReset
     - reset with six sectors of both codes in the slots and a code-B
       codeword leaving the encoder
     - reset values, then sectors and payloads of both codes
     -
   * - CodeBRegisters
     - probes of JOB_PUSH_B, CAPS bit 4, DEC_CTRL 6:4 of every set, REC0 bit
       25, ENC_GROUP bit 24, OEC_OPEN and CTX_STATUS bit 31
     - read-back, access errors and TUSER bit 15
     - B5
   * - CodeBEncoder
     - random code-B payloads (6 in the CI set, 200 in the long set) and
       code-B length errors
     - codewords equal to the model's, H c = 0 of code B computed apart
       from the model, ENC_ERROR
     -
   * - CodeBStream (long)
     - the use-case-1 stream with every sector in code B at 9.00 dB, the
       lowest SNR in steps of 0.25 dB at which the model averages at most 2
       passes and 8 iterations for code B
     - no input stall after the first sector, at most 7,373 cycles a
       sector, every packet bit for bit, code B's iteration at most 480
       cycles
     - B1, B2
   * - MixedStream, MixedJointStream (long)
     - 24 sectors alternating between the codes at the use-case-1 SNR in
       reader-0 mode (9.25 dB) and at the joint stream's SNR (6.25 dB)
     - as CodeBStream, with each code's iteration figure apart
     - B1, B2
   * - CodeBHardSector (long)
     - use case 2 with a hard code-B sector among sectors of both codes, in
       order and by completion
     - every packet and the order of delivery
     -
   * - CodeBOuterLarge (long)
     - a code-B group with G = 16 and E = 2 written through the encoder,
       read back with two data sectors failed
     - both payloads rebuilt bit for bit
     -
   * - CodeBNetlist (long)
     - a code-B sector, then a GOOD code-A sector trained with the
       adaptation on
     - the short run behind the gate-level vectors
     -

The earlier tests keep their stimulus and checks. Only their probes of the
new map changed: the unmapped-address probe of Registers and ReaderRegisters
moved from 0x130 to 0x134, ResetAccessEdge takes DEC_CTRL's reset value
0x0A280621 from the model, and WriteGroupReject, whose write of all ones to
ENC_GROUP now sets CODE, expects 0x0100033F and clears CODE before its
code-A payloads.

Code B, unit testbenches
~~~~~~~~~~~~~~~~~~~~~~~~

Every unit testbench keeps its code-A tests unchanged and adds tests of code
B, with expected values from the model's code-B Code, decoder, outer-code and
adaptation modules, or from a computation of the testbench's own where
named.

.. list-table::
   :header-rows: 1

   * - testbench
     - code-B tests
     - checks
   * - decoder cluster (``make test-dec``, flip-flop and macro builds)
     - test_code_b_sectors (2 to 6 iterations, failing sweeps, budgets run
       out), test_code_b_wrong_crc, test_code_b_codeword_at_cap,
       test_code_b_kill_at_wrap (kills at the end of position 14, in
       position 0 of the next iteration, which takes slot 1, and at position
       14 of iteration 2), test_code_b_kill_phases (load, sweep and both
       unloads), test_mixed_codes (A, A, B, A, B, B back to back),
       test_code_b_cycles_per_iteration
     - done word, hard decisions or extrinsic values, unsatisfied count and
       CRC bit for bit, a gap of one cycle between invocations of either
       code, exact layer and cycle counts of each code, neither code's
       counters moving during the other's invocations
   * - encoder (``make test-enc``)
     - test_code_b_back_to_back, test_code_b_random (200 payloads),
       test_code_b_length, test_code_change_in_payload,
       test_code_change_paused, test_code_b_group (G = 16, E = 2),
       test_code_b_group_model, test_code_write_drops_group
     - codewords equal to the model's, H c = 0 computed in NumPy from the
       base matrix alone, the CRC, ENC_ERROR for every wrong length in
       either code, the code taken at the payload boundary, the group's code
       kept by its parity codewords, the parity of the testbench's own
       GF(2^8) computation and of the model
   * - register unit (``make test-reg``, ``test_mt_reg_code.py``)
     - interleaved pushes, JOB_PUSH_B rejections, OFFSET_B through APPLY,
       the new bits of CAPS, REC0, ENC_GROUP, OEC_OPEN and CTX_STATUS, reset
     - the code of every job answer in push order, the parameter-set bus,
       the recovery command, every read-back
   * - scheduler (``make test-sched``, test_codes)
     - random traffic of both codes with recoveries, trainings and a reset
     - the code and offset of every decoder go, the code of every
       completion and training go, the code kept by a recovery
   * - control cluster and output unit (``make test-ctl``)
     - test_code_b_jobs (cluster), and in the output bench packets of both
       codes in both delivery modes and out of order, an ABORT cutting a
       code-B packet at several beats, a code-B sector killed before its
       first beat, a code-B FORMAT_ERROR, a job aborted in the queue,
       code-B collection beats and rebuilt code-B packets
     - lengths of 264 and 258 beats, TUSER bit 15 on every beat, record
       codes, the exact hard-decision blocks read
   * - outer code (``make test-oec``)
     - a code-B group (G = 6, E = 2) beside a code-A group, two failed data
       members rebuilt both ways, the check passing and failing, members of
       the wrong code in both directions
     - every beat of 258, CRC included, against the model, NOT_COLLECTED
       and the drop pulse
   * - adaptation (``make test-lms``)
     - code-B training in every reader mode and queued between code-A
       sectors
     - every publish against the model over 129 blocks, and no read past
       block 128

Abort cut point
~~~~~~~~~~~~~~~

An ABORT takes effect on the edge that ends its access phase (A). The beat
offered in the cycle that ends at A leaves unchanged, and the beat loaded on
A is already the ABORTED beat. Let B be the number of data beats of the
packet that transferred on edges before A, and let H be 1 when a data beat
of the packet is offered in the cycle that ends at A, whether or not it
transfers on A, and 0 otherwise. The packet then has exactly B + H data
beats, followed by one beat with TLAST, status ABORTED, TDATA zero and the
TUSER of the packet otherwise. A packet whose first beat is not offered by
A becomes one status-only ABORTED beat. An ABORT whose A comes after the
last beat of the packet was offered leaves the packet whole.

For example, an ABORT whose setup phase ends on edge E has A = E + 1. With
104 data beats transferred before E, the 105th on E and the 106th on offer
in the cycle that ends at A, B is 105, H is 1 and the packet has 106 data
beats.

The model accepts at most B + H data beats for a packet whose first beat
was offered by A, cut or whole. It takes the offer cycle of each beat from
the output monitor. The tests in ``test_abort.py`` log every transfer and
every offered beat of ``m_axis`` and check that each cut packet has
exactly B + H data beats. Every cut is placed with B + H at least four
beats short of the packet's last beat, clear of the meeting of an ABORT and
the last beat.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - AbortCutPoint
     - one clean code-A sector per round with ``m_axis_tready`` high,
       ABORT started once 0 (first beat held through the setup phase),
       103, 130 and 255 data beats have transferred, then the same tag again
     - the cut, one ABORTED record with held and TRAINED clear, ABORTED
       counted and GOOD not, a push of the tag accepted 8 cycles after the
       last beat
   * - AbortCutReady
     - as AbortCutPoint with ``m_axis_tready`` random (cut after 100
       beats), and held low through the access (after 150 beats and with the
       first beat on offer)
     - as AbortCutPoint, and B and H as planned where the output is held
   * - AbortCutRebuild
     - a rebuild of index 0 of a group with G = 1 and E = 2, cut after 103
       and 200 beats with ``m_axis_tready`` high and after 60 and 150 beats
       with it random, then a whole rebuild
     - the cut, one record, ABORTED counted, RECOVERED and
       RECOVERY_MISMATCH not
   * - AbortCutHeld
     - a noise sector of a hold-on-fail job under caps of one pass and one
       iteration, its FAILED packet cut after 257 beats
     - the cut, RELEASE of the tag rejected, no held slot in STATUS, the
       record and counters
   * - AbortCutTraining
     - EN0 set and a clean sector whose GOOD packet is cut after 257 beats
     - the cut, TRAINED clear, LMS_STATUS unchanged 16 and 2,300 cycles after
       the packet
   * - AbortWaitingOutput
     - two clean sectors with ``m_axis_tready`` low, the first packet's
       first beat on offer and the second sector decoded behind it. ABORT of
       the second with the output held, with ``m_axis_tready`` raised 0 or 2
       edges into the access phase after the first packet's last beat has
       been offered, and with it raised 1, 3 or 5 edges before the ABORT
       starts
     - the first packet whole, the second one status-only ABORTED beat when
       its first beat was not offered by the access edge, else the cut, one
       record, ABORTED and GOOD counted once each

The unit testbenches check the same repairs at their own ports. The output
bench drives the output abort directly (test_abort_cut): cuts with the output
ready on every cycle and at random, a held FAILED packet cut, waiting and
in-order completions, a completion that arrives or starts in the abort's
cycle, a rebuilt packet, and a packet whose last beat is loaded, which stays
whole with its held flag. The register bench checks one wait state after
reset and an access set up in the first cycle after it
(test_setup_while_not_ready), binding at the start beat with no slot
(test_bind_at_start_beat) and an ABORT of a sector bound at its start beat
(test_abort_waiting_sector). The sample-buffer bench checks that every
accepted start beat binds once, in order, within 2 cycles, also with no slot
granted (test_bind_without_slot) and with the binding channel stopped
(test_bind_stopped). In the control cluster and at the top level, the
checker ``a_late_abort`` asserts that an abort command that reaches
mt_sched after the release of its cut packet never hits the sector that
took the freed slot. The random traffic of the control cluster releases
held slots while sectors wait, so that held slots never take every slot.

Abort meeting window
~~~~~~~~~~~~~~~~~~~~

The tests in ``test_meet.py`` sweep the edge that ends an ABORT's access
phase (A) across the event that it meets and log each offset with the row
that the block took. The offset is A minus the edge of the event. Outside
the window of 4 cycles each test checks the one row that the specification
allows, and inside it either row, with the tag leaving exactly once. The
scoreboard checks every packet against the model as in the other tests.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
   * - AbortMeetBinding
     - a JOB_PUSH_B job pushed 24 cycles ahead, its start beat held by the
       source and released so that A is -8 to +8 edges from the edge that
       accepts it, the same tag pushed again for each offset, then a clean
       sector of that tag
     - one status-only ABORTED beat with TDATA zero. CODE 0 (queued row)
       before -4, CODE 1 (bound row) after +4. SECTORS counted in the bound
       row only, UNKNOWN unchanged, UNKNOWN_TAG and ABORT_UNKNOWN clear, one
       ABORTED record with the packet's CODE, each push accepted, the last
       sector GOOD
   * - AbortMeetLastBeat
     - clean sectors back to back, one tag each, ABORT at -8 to +8 and +12
       edges from the last beat with ``m_axis_tready`` high, then at -6 to
       +6 beats from it with ``m_axis_tready`` random
     - a packet whose last beat is neither transferred nor on offer at A
       cut as under Abort cut point with ABORT_UNKNOWN clear, otherwise the
       whole GOOD packet, with ABORT_UNKNOWN set when A is more than 8 edges
       after the last beat. One record, and ABORTED and GOOD counted once
       for each packet
   * - AbortMeetCompletion
     - clean sectors with the same samples back to back and
       ``m_axis_tready`` low, the first and last without an ABORT to
       measure the cycles from the last sample beat to the first offer, the
       others aborted at -40 to +8 edges from the first offer so predicted
     - the cut as under Abort cut point when the first beat was offered by
       A, otherwise one status-only ABORTED beat, or the first beat and the
       ABORTED beat when it was offered at most 4 edges after A. The
       status-only row more than 4 edges plus the spread of the first offer
       before it, the cut from the spread on

Completion is not visible at the ports, and the first offer of the packet
is the earliest sign of it. AbortMeetCompletion therefore places each ABORT
from the measured time of the first offer and reports the spread between
the prediction and the first offers that it saw. The passes and iterations
of each status-only beat show whether the ABORT came before the decoding
ended, and the test logs the last offset that reported fewer than the
sector's counts.

Stream operating point
~~~~~~~~~~~~~~~~~~~~~~

In the long set, StreamLineRate runs at the lowest SNR, in steps of
0.25 dB, at which the fixed-point model averages at most 2 passes and 8
counted iterations over its 24 sectors. The channel has the transition jitter of
the accuracy comparison, 0.05 bit periods, and the parameter set is the one
that the stimulus picks for the channel, with caps of 6 passes and
40 iterations and a budget of 10. ``dv/model/stream_sweep.py`` draws the
sectors as the stimulus does, from the test's seed, and gave the averages
below. Every sector was GOOD from 8.5 dB on.

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - passes
     - iterations
   * - 8.00
     - 4.000
     - 40.000
   * - 8.25
     - 3.958
     - 37.625
   * - 8.50
     - 3.000
     - 23.833
   * - 8.75
     - 2.000
     - 14.875
   * - 9.00
     - 1.583
     - 10.625
   * - 9.25
     - 1.000
     - 5.792
   * - 9.50
     - 1.000
     - 3.875
   * - 9.75
     - 1.000
     - 3.167

Joint stream operating point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

JointStreamLineRate runs at the lowest SNR, in steps of 0.25 dB, at which
the model averages at most 2 passes and 8 counted iterations in joint mode
over its 24 sectors. Both readers see the same SNR, reader 1 has the target
(1.0, 1.0, 0.3, 0, 0), and half of the transition jitter of 0.05 bit
periods is common to both readers. The parameter set is the one that the
stimulus fits to both readers. ``dv/model/stream_sweep.py --readers 2 --name
JointStreamLineRate`` draws the sectors as the stimulus does and gave the
averages below, which the test's own check reproduced.

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - passes
     - iterations
     - sectors not GOOD
   * - 5.50
     - 3.333
     - 28.542
     - 1
   * - 5.75
     - 2.167
     - 16.792
     - 0
   * - 6.00
     - 1.917
     - 12.250
     - 0
   * - 6.25
     - 1.125
     - 7.000
     - 0
   * - 6.50
     - 1.000
     - 4.167
     - 0
   * - 6.75
     - 1.000
     - 3.250
     - 0
   * - 7.00
     - 1.000
     - 2.667
     - 0

Reader 0 alone failed every one of the 24 sectors at 6.25 dB.

Accuracy
~~~~~~~~

Use case 4 is measured in two modes against one floating-point reference:
in reader-0 mode on the channel of release 1.0 (target (1.0, 1.2, 0.2, 0,
0), jitter of 0.05 bit periods), and in joint mode on the two-reader
channel of the joint stream tests (reader 1 with the target (1.0, 1.0, 0.3,
0, 0), jitter of 0.05 bit periods, half of it common to both readers). Both
models fit their predictors on two training sectors drawn at the SNR of the
run, and both use 6 passes, 40 iterations and a budget of 7 iterations a
pass (see Mending the loss). The breakdown and the first figures below
were measured with a budget of 10.

The reference detects with the detector of the algorithm specification in
floating point. Its predictor coefficients are the unrounded fit, the
metric of reader r is w_r^2 / (2 sigma_r^2) with one noise variance
sigma_r^2 per reader (the mean of the fit's eight set variances), and the
recursions take minima in the window schedule of the specification. Nothing
is rounded. The detector's LLRs are multiplied by a factor s and go to a
layered sum-product decoder, which takes the layers in the code's layer
order and forms every check message by the tanh rule. To keep the
arithmetic finite, the detector's LLRs and the decoder's extrinsic values
are clipped at +/-60 and its posteriors at +/-240. The reference of release
1.0, with a noise variance for each predictor set and log-MAP recursions,
is no longer used.

The model tests check the reference piece by piece. With no predictor and
one variance, its LLRs equal the fixed-point Lambda_k over 2 sigma^2 on a
sector with a flagged burst
(``test_float_windows_follow_the_fixed_point_detector``). Its decoder gives
the posteriors of a sum-product decoder that the test builds from the base
matrix alone, after one and after two iterations
(``test_float_decoder_is_layered_sum_product``), and it decodes a clean
codeword and one with weak wrong signs
(``test_float_decoder_clean_codeword``). The factor s reaches the decoder's
input (``test_reference_scale_reaches_the_decoder``), and the reference
decodes clean sectors of both modes (``test_reference_decodes_both_modes``).

Scale of the reference
^^^^^^^^^^^^^^^^^^^^^^

The max-log recursions overstate the LLR magnitudes, and the sum-product
decoder takes them as exact, so the reference needs a scale ahead of its
decoder. Two scales were measured:

- the scale that the fixed-point settings apply, c = 2 sigma_0^2 OSCALE /
  2^(DSHIFT + OSHIFT), by which fixed point turns the reference's LLR into
  its own channel LLR up to rounding and saturation
  (``test_fixed_point_scale_maps_the_reference_onto_lc``)
- a factor chosen once for each mode, the one that failed fewest sectors in
  a sweep on sectors that no figure uses.

``dv/model/accuracy_sweep.py`` draws sectors and fits the predictors as the
tests do, and runs every variant on the same sectors. These runs, with
three jobs, gave the failures below. The first ran at 14b0353 and the
others at cf38903, and both commits gave the first two runs OSCALE 10 for
the fixed-point scale c.

.. code-block:: text

    python dv/model/accuracy_sweep.py --mode reader0 --snr 8.3 --count 150 \
        --first-seed 100000 --scales 0.6,0.7,0.75,0.8,0.9,1.0,fixed-point \
        --firmware 2:10,1:10,3:10,2:8,2:12
    python dv/model/accuracy_sweep.py --mode joint --snr 5.3 --count 120 \
        --first-seed 110000 --scales 0.7,0.75,0.8,0.9,1.0,fixed-point \
        --firmware 2:10,2:12
    python dv/model/accuracy_sweep.py --mode reader0 --snr 8.3 --count 150 \
        --first-seed 100000 --firmware 2:12,2:13,2:14,2:15,3:15,1:12

.. list-table::
   :header-rows: 1

   * - factor s
     - reader 0, 150 sectors at 8.3 dB (F = 100,000)
     - joint, 120 sectors at 5.3 dB (F = 110,000)
   * - 0.6
     - 150
     - not run
   * - 0.7
     - 74
     - 66
   * - 0.75
     - 36
     - 47
   * - 0.8
     - 32
     - 41
   * - 0.9
     - 39
     - 54
   * - 1.0
     - 77
     - 81
   * - c (2.80 and 2.60, at OSCALE 10)
     - 150
     - 120

With the fixed-point scale (2.80 in reader-0 mode and 2.60 in joint mode,
at OSCALE 10) the reference failed every sector in both modes. OSCALE 12,
which the tests take, makes c a fifth larger still. The swept factor is
taken, 0.8 in both modes (``REFERENCE_SCALE`` of ``mtmodel/accuracy.py``).

Firmware settings of fixed point
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The same runs chose OFFSET and OSCALE of fixed point, as firmware would
tune them on the drive, and the tests take the pair that failed fewest
sectors (``FIRMWARE`` of ``mtmodel/accuracy.py``). DSHIFT, ASHIFT and
OSHIFT follow from the fit's residual variance as in the stimulus, which
itself keeps OFFSET 2 and OSCALE 10.

.. list-table::
   :header-rows: 1

   * - OFFSET
     - OSCALE
     - reader 0, 150 sectors at 8.3 dB
     - joint, 120 sectors at 5.3 dB
   * - 2
     - 8
     - 123
     - not run
   * - 2
     - 10
     - 81
     - 87
   * - 2
     - 12
     - 74
     - 85
   * - 2
     - 13
     - 84
     - not run
   * - 2
     - 14
     - 98
     - not run
   * - 2
     - 15
     - 118
     - not run
   * - 1
     - 10
     - 86
     - not run
   * - 1
     - 12
     - 107
     - not run
   * - 3
     - 10
     - 128
     - not run
   * - 3
     - 15
     - 97
     - not run

Calibration
^^^^^^^^^^^

The test of each mode first brackets the reference's 10% point by
bisection on 64 sectors. It then runs the reference on 400 sectors at
points of a 0.025 dB grid, starting at the grid point nearest the bracket,
until two neighbouring points straddle 10%, and interpolates the 10% point
linearly between them. Fixed point and the reference then run 400 other
sectors at the interpolated SNR. The reference must fail 5% to 15% of them,
so that the calibration holds, and no more sectors than fixed point, and
fixed point must fail at most 15%. Seeds are 7 apart.

.. list-table::
   :header-rows: 1

   * - mode
     - test
     - bracket
     - probe seeds
     - grid seeds
     - other seeds
   * - reader 0
     - ``test_accuracy_against_float_reference``
     - 7 to 10 dB, six steps
     - 64 from 10,000
     - 400 from 90,000
     - 400 from 50,000
   * - joint
     - ``test_joint_accuracy_against_float_reference``
     - 5.0 to 5.8 dB, four steps
     - 64 from 20,000
     - 400 from 40,000
     - 400 from 60,000

``MT_MODEL_WORKERS=1 PYTHONPATH=dv/model pytest -m slow -s
dv/model/tests/test_float_ref.py -k accuracy`` and the same with
``test_joint.py``, run side by side with one worker each on a shared
machine at 9d9cc98, took 43 minutes (reader 0) and 50 minutes (joint) and
gave the figures below with a budget of 7. The figures with a budget of
10, from three workers at cf38903 (reader 0) and 2ae2c36 (joint), are
given beside them.

.. list-table::
   :header-rows: 1

   * - mode
     - step
     - budget 7: SNR (dB)
     - budget 7: sector failures
     - budget 10: SNR (dB)
     - budget 10: sector failures
   * - reader 0
     - bracket, 64 sectors
     - 8.242
     -
     - 8.336
     -
   * - reader 0
     - grid, 400 sectors
     - 8.225
     - reference 13.25%
     - 8.325
     - reference 11.25%
   * - reader 0
     - grid, 400 sectors
     - 8.250
     - reference 7.75%
     - 8.350
     - reference 6.25%
   * - reader 0
     - 400 other sectors
     - 8.240
     - reference 11.0%, fixed point 28.0%
     - 8.331
     - reference 9.75%, fixed point 29.75%
   * - joint
     - bracket, 64 sectors
     - 5.275
     -
     - 5.375
     -
   * - joint
     - grid, 400 sectors
     - 5.275
     - reference 15.0%
     - 5.375
     - reference 12.75%
   * - joint
     - grid, 400 sectors
     - 5.300
     - reference 10.25%
     - 5.400
     - reference 7.75%
   * - joint
     - grid, 400 sectors
     - 5.325
     - reference 6.25%
     -
     -
   * - joint
     - 400 other sectors
     - 5.302
     - reference 9.0%, fixed point 23.25%
     - 5.389
     - reference 8.0%, fixed point 27.5%

At its calibration point the reference fails fewer sectors than fixed point
in both modes, so it meets the condition of the tests. Fixed point misses
the target of 15% in both modes, with either budget.

Breakdown of the loss
^^^^^^^^^^^^^^^^^^^^^

Four decoders run behind the reference's detector on the same sectors, in
the turbo loop of the reference with its caps and budget:

1. the reference's layered sum-product decoder, with its input scaled by
   s = 0.8;
2. layered offset min-sum in floating point on the same input, with a real
   offset (in the units of the decoder's input);
3. the model's decoder, at the design's widths, on channel LLRs
   Lc = sat(round(c/s * x), 31) of the reference's decoder input x, where c
   is the fixed-point scale, with OFFSET in LSBs. Its extrinsic values go
   back to the detector as Le * s/c, in the units of x, as the reference's
   own do. Lc is then c times the reference's LLR, as in fixed point;
4. the fixed-point model (OFFSET 2, OSCALE 12).

Variant 3 replaces the hybrid of ``accuracy_sweep.py``, which returns Le/c
and so leaves out the factor s that the reference's loop applies to the
values that reach its detector. The hybrid's figures are not used any more.
Variants 1 and 2 differ in the check rule alone, 2 and 3 in the decoder's
quantization and stopping rule, and 3 and 4 in the detector.

``dv/model/accuracy_breakdown.py`` runs the variants, each given as a name
and settings, on groups of 16 sectors and writes one JSON line a group.
``dv/model/accuracy_report.py`` reads the lines and places the 10% point of
every variant run at two or more SNRs. It fits the failure rate with a
logistic curve in the SNR by maximum likelihood over all grid points and
sectors, evaluates the curve on a 0.001 dB grid and takes the first grid
point at which the rate is at most 10%. The spread is the standard
deviation over 400 resamples of the sectors, drawn with replacement and
kept together over the grid points, and so is the spread of each shift from
the reference, which pairs the sectors. The runs below used 200 sectors a
mode (seeds F + 7i), which no figure uses, one process a mode, and took
about 75 minutes. They ran with the budget of 10 that ``FIRMWARE`` gave
then, so each variant needs ``budget=10`` to repeat them now. The offsets
of variants 2 and 3 were swept at the first SNR, and the best of each ran
at the others.

.. code-block:: text

    python dv/model/accuracy_breakdown.py --mode reader0 --snrs 8.33 \
        --count 200 --first-seed 200000 --jobs 1 --out reader0.jsonl \
        --variant reference --variant "min-sum offset=0.25" \
        --variant "min-sum offset=0.5" --variant "min-sum offset=0.75" \
        --variant "quantized offset=1" --variant "quantized offset=2" \
        --variant "quantized offset=3" --variant fixed
    python dv/model/accuracy_breakdown.py --mode reader0 --snrs 8.36,8.40 \
        --count 200 --first-seed 200000 --jobs 1 --out reader0.jsonl \
        --variant reference --variant "min-sum offset=0.5" \
        --variant "quantized offset=2" --variant fixed
    python dv/model/accuracy_breakdown.py --mode reader0 --snrs 8.44 \
        --count 200 --first-seed 200000 --jobs 1 --out reader0.jsonl \
        --variant fixed
    python dv/model/accuracy_report.py reader0.jsonl --base reference

The joint runs were the same with ``--mode joint --first-seed 210000``, all
eight variants at 5.39 dB, ``min-sum offset=0.75``, ``quantized offset=2``
and fixed point at 5.42 and 5.45 dB, and the reference at 5.36 and
5.42 dB.

.. list-table:: Reader 0, 200 sectors (F = 200,000), failures by SNR
   :header-rows: 1

   * - variant
     - setting
     - 8.33 dB
     - 8.36 dB
     - 8.40 dB
     - 8.44 dB
     - 10% point (dB)
     - from the reference (dB)
   * - 1 reference
     - s = 0.8
     - 36
     - 18
     - 12
     -
     - 8.364 +/- 0.013
     -
   * - 2 float min-sum
     - offset 0.25
     - 111
     -
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.375
     -
     - 57
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.5
     - 66
     - 47
     - 24
     -
     - 8.414 +/- 0.014
     - +0.050 +/- 0.010
   * - 2 float min-sum
     - offset 0.5625
     - 63
     - 44
     - 23
     -
     - 8.411 +/- 0.014
     - +0.047 +/- 0.009
   * - 2 float min-sum
     - offset 0.625
     - 64
     - 42
     - 26
     -
     - 8.416 +/- 0.016
     - +0.052 +/- 0.010
   * - 2 float min-sum
     - offset 0.6875
     -
     - 45
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.75
     - 73
     -
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.625, and 0.75 at a gap of at most 0.25
     - 60
     - 38
     - 24
     -
     - 8.410 +/- 0.016
     - +0.046 +/- 0.011
   * - 3 design widths
     - OFFSET 1
     - 119
     -
     -
     -
     -
     -
   * - 3 design widths
     - OFFSET 2
     - 74
     - 57
     - 32
     -
     - 8.437 +/- 0.017
     - +0.073 +/- 0.012
   * - 3 design widths
     - OFFSET 3
     - 76
     -
     -
     -
     -
     -
   * - 3 design widths
     - OFFSET 2, and 3 where min1 = min2
     - 78
     - 51
     - 30
     -
     - 8.424 +/- 0.015
     - +0.060 +/- 0.011
   * - 3 design widths
     - OFFSET 2, and 3 at a gap of at most 1
     - 75
     - 50
     - 30
     -
     - 8.425 +/- 0.015
     - +0.061 +/- 0.011
   * - 4 fixed point
     - OFFSET 2, OSCALE 12
     - 79
     - 58
     - 28
     - 15
     - 8.424 +/- 0.012
     - +0.060 +/- 0.008
   * - 4 fixed point
     - OFFSET 3, OSCALE 12
     -
     - 57
     -
     -
     -
     -
   * - 4 fixed point
     - OFFSET 2, and 3 where min1 = min2, OSCALE 12
     - 71
     - 54
     - 29
     - 18
     - 8.431 +/- 0.014
     - +0.067 +/- 0.008
   * - 4 fixed point
     - OFFSET 2, and 3 at a gap of at most 1, OSCALE 12
     - 71
     - 55
     - 33
     - 18
     - 8.437 +/- 0.015
     - +0.073 +/- 0.010

.. list-table:: Joint, 200 sectors (F = 210,000), failures by SNR
   :header-rows: 1

   * - variant
     - setting
     - 5.36 dB
     - 5.39 dB
     - 5.42 dB
     - 5.45 dB
     - 10% point (dB)
     - from the reference (dB)
   * - 1 reference
     - s = 0.8
     - 29
     - 18
     - 7
     -
     - 5.380 +/- 0.010
     -
   * - 2 float min-sum
     - offset 0.25
     -
     - 100
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.375
     -
     - 61
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.5
     -
     - 43
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.5625
     -
     - 38
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.625
     -
     - 34
     - 20
     - 10
     - 5.419 +/- 0.011
     - +0.039 +/- 0.006
   * - 2 float min-sum
     - offset 0.6875
     -
     - 39
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.75
     -
     - 42
     - 25
     - 15
     - 5.434 +/- 0.012
     - +0.054 +/- 0.008
   * - 2 float min-sum
     - offset 0.875
     -
     - 73
     -
     -
     -
     -
   * - 2 float min-sum
     - offset 0.625, and 0.75 at a gap of at most 0.25
     -
     - 32
     - 22
     - 9
     - 5.418 +/- 0.010
     - +0.038 +/- 0.006
   * - 3 design widths
     - OFFSET 1
     -
     - 95
     -
     -
     -
     -
   * - 3 design widths
     - OFFSET 2
     -
     - 43
     - 24
     - 12
     - 5.428 +/- 0.010
     - +0.048 +/- 0.006
   * - 3 design widths
     - OFFSET 3
     -
     - 50
     -
     -
     -
     -
   * - 3 design widths
     - OFFSET 2, and 3 where min1 = min2
     -
     - 44
     - 24
     - 11
     - 5.427 +/- 0.009
     - +0.047 +/- 0.006
   * - 3 design widths
     - OFFSET 2, and 3 at a gap of at most 1
     -
     - 44
     - 21
     - 12
     - 5.426 +/- 0.009
     - +0.046 +/- 0.006
   * - 4 fixed point
     - OFFSET 2, OSCALE 12
     -
     - 51
     - 30
     - 19
     - 5.446 +/- 0.012
     - +0.066 +/- 0.007
   * - 4 fixed point
     - OFFSET 3, OSCALE 12
     -
     - 76
     -
     -
     -
     -
   * - 4 fixed point
     - OFFSET 2, and 3 where min1 = min2, OSCALE 12
     -
     - 44
     - 27
     - 18
     - 5.442 +/- 0.014
     - +0.062 +/- 0.010
   * - 4 fixed point
     - OFFSET 2, and 3 at a gap of at most 1, OSCALE 12
     -
     - 47
     - 33
     - 18
     - 5.448 +/- 0.014
     - +0.068 +/- 0.008

The rows of the offsets 0.375, 0.5625 to 0.6875 and 0.875, of OFFSET 3 in
fixed point and of the offset by the gap of the minima come from the runs
of that candidate below, on the same sectors. With the best single offset
of the finer grid, 0.5625 in reader-0 mode and 0.625 in joint mode, the
min-sum approximation takes 0.047 dB and 0.039 dB. The shares that follow
keep the offsets of the 0.25 grid.

The min-sum approximation takes most of the loss in both modes, 0.050 dB of
0.060 dB in reader-0 mode and 0.054 dB of 0.066 dB in joint mode. The
decoder's quantization adds 0.023 dB in reader-0 mode and nothing that the
runs resolve in joint mode (-0.006 dB), and the fixed-point detector
-0.013 dB and +0.018 dB. These two shares are within about twice their
spread of zero and of each other, so only their sum (0.010 dB and
0.012 dB) is measured with some confidence. In every variant nearly all the
sectors that the reference fails fail as well (at most one exception at any
point), so the variants lose sectors that the reference decodes rather
than trading sectors with it. The 10% points of these sectors lie about
0.03 dB (reader 0) and 0.01 dB (joint) above the points that the tests found
on their own grid sectors, and the reader-0 reference flattens between
8.36 and 8.40 dB, where the logistic curve fits it less well.

Mending the loss
^^^^^^^^^^^^^^^^

The candidates ran in the model on the sectors of the breakdown, at 8.36 dB
in reader-0 mode and 5.39 dB in joint mode, where the reference with a
budget of 10 failed 18 of the 200 sectors in each mode. Each is given as a
variant of ``accuracy_breakdown.py`` with the settings it changes. The
first 16 or 48 sectors of each were run, and the baseline is fixed point
on the same sectors. The last two columns count the sectors that failed
with the candidate alone and with the baseline alone, over both modes.

.. list-table::
   :header-rows: 1

   * - candidate
     - variant settings
     - change
     - reader 0, failures (baseline)
     - joint, failures (baseline)
     - alone / baseline alone
   * - budget of 7 in both models, fixed point
     - ``budget=7``
     - firmware (BUDGET)
     - 1 of 48 (6)
     - 1 of 48 (13)
     - 0 / 17
   * - the same, reference
     - ``reference budget=7``
     - firmware
     - 0 of 48 (1)
     - 0 of 48 (4)
     -
   * - a-priori weight doubled
     - ``ashift=4`` (reader 0), ``ashift=5`` (joint)
     - firmware (ASHIFT + 1)
     - 15 of 16 (1)
     - 16 of 16 (3)
     - 27 / 0
   * - a-priori weight halved
     - ``ashift=2``, ``ashift=3``
     - firmware (ASHIFT - 1)
     - 4 of 16 (1)
     - 6 of 16 (3)
     - 6 / 0
   * - extrinsic values times 6/8
     - ``escale=6``
     - decoder
     - 5 of 48 (6)
     - 15 of 48 (13)
     - 5 / 4
   * - extrinsic values times 10/8
     - ``escale=10``
     - decoder
     - 3 of 16 (1)
     - 3 of 16 (3)
     - 2 / 0
   * - OFFSET 3 in iterations 1 to 3 of an invocation, 2 from iteration 4
     - ``offset=3 late=2 switch=4 hold=1``
     - decoder
     - 6 of 48 (6)
     - 12 of 48 (13)
     - 1 / 2
   * - OFFSET 2, then 3 from iteration 5
     - ``late=3 switch=5 hold=1``
     - decoder
     - 7 of 48 (6)
     - 14 of 48 (13)
     - 5 / 3
   * - OFFSET 2 in passes 1 and 2, 1 from pass 3
     - ``passes=2-2-1``
     - parameter set
     - 1 of 16 (1)
     - 3 of 16 (3)
     - 0 / 0

The a-priori weight of fixed point is OSCALE 2^(ASHIFT - OSHIFT) times
that of a consistent loop, 0.75 with the settings of the tests, against
0.8 in the reference. Firmware can change it only in factors of two
through ASHIFT, or together with the channel scale through OSCALE, and
both steps lose. The extrinsic scale, Le = sat((ESCALE (P - Lc) + 4) >>> 3,
31) with a 4-bit ESCALE, would be a change of the decoder's extrinsic
write, and neither 6/8 nor 10/8 gained. An offset that changes within an
invocation must rebuild R_old with the offset that formed R when it was
written (``hold=1``). Rebuilding it with the current offset adds the
difference of the two offsets to every message once, and with the same
late offsets (``late=1 switch=6`` and ``offset=3 late=2 switch=4``) every
one of the first 16 sectors failed in both modes. With the offset held, the
late offsets gained nothing, so no change of the decoder is proposed.

The budget gains in SNR, but little against the reference. With 6 passes
and 40 iterations, a budget of 10 ends a hard sector after its fourth pass,
and a budget of 7 lets it reach all six detector passes (5 x 7 + 5
iterations). On the first 48 sweep sectors fixed point then failed 1 sector
in each mode instead of 6 and 13, but the reference gained nearly as much
in SNR. On the sectors of the tests its 10% point moved from 8.331 to
8.240 dB (reader 0) and from 5.389 to 5.302 dB (joint), and fixed point
failed 28.0% and 23.25% there, against 29.75% and 27.5% with a budget of
10 (see Calibration). The spread of a rate near 25% over 400 sectors is
about 2.2 points, so the gain against the reference is within the noise in
reader-0 mode and about two spreads in joint mode. On the first 120 sweep
sectors, run at three more SNRs with ``budget=7`` and placed as in the
breakdown, the budget moved the 10% points as below, so the gap between
the models stayed within its spread.

.. code-block:: text

    python dv/model/accuracy_breakdown.py --mode reader0 \
        --snrs 8.27,8.30,8.33 --count 120 --first-seed 200000 --jobs 1 \
        --out budget7.jsonl \
        --variant "reference budget=7" --variant "fixed budget=7"
    python dv/model/accuracy_report.py reader0.jsonl budget7.jsonl

.. list-table:: 10% points on 120 sweep sectors (dB)
   :header-rows: 1

   * - mode
     - reference, budget 10
     - fixed point, budget 10
     - reference, budget 7
     - fixed point, budget 7
     - gap, budget 10
     - gap, budget 7
   * - reader 0
     - 8.343 +/- 0.016
     - 8.414 +/- 0.017
     - 8.243 +/- 0.021
     - 8.312 +/- 0.017
     - 0.071
     - 0.069
   * - joint (5.30, 5.33 and 5.36 dB)
     - 5.379 +/- 0.013
     - 5.449 +/- 0.016
     - 5.292 +/- 0.019
     - 5.354 +/- 0.018
     - 0.070
     - 0.062

The reader-0 reference with a budget of 7 failed 7, 4 and 2 of the 120
sectors at 8.27, 8.30 and 8.33 dB, so its 10% point is extrapolated below
the grid. BUDGET is a field of the
parameter set, so no RTL changes. ``FIRMWARE`` of ``mtmodel/accuracy.py``
gives both models a budget of 7, because it lowers both 10% points by
about 0.09 dB and loses nothing against the reference, and
``reference_failures`` takes the caps and the budget of the registers.

A budget of 7 also sends the slower sectors of the use-case-1 streams
through a second pass. Over the 24 sectors of StreamLineRate (9.25 dB)
the model averages 1.25 passes and 6.08 iterations with a budget of 7,
against 1.000 and 5.79 with 10, and over those of JointStreamLineRate
(6.25 dB) 1.417 passes and 6.83 iterations, against 1.125 and 7.0. Both
are within the load of 2 passes and 8 iterations that the stream point is
chosen for. The stream tests keep the stimulus's budget of 10 and were not
run with 7.

The decoder's quantization (Q, P, Lc and Le) was not changed, because the
breakdown puts its share within the noise of these runs.

Since nothing else reached the target, a check state kept from one
invocation to the next was tried in both models alike (``keep=1``, with a
budget of 10, on all 200 sectors). An invocation after the first then
starts from the kept messages, with P = sat(Lc + the sum of the kept
messages of the bit, 127) in fixed point and the same sum in the reference.
The reference failed 18 sectors (18 before) in reader-0 mode and 20 (18) in
joint mode, and fixed point 55 (58) and 46 (51), with 0 and 3 sectors
failing with the kept state alone and 3 and 8 with the restart alone. The
gain is within the noise and far from the target. The state would add
160,000 bits to every slot (min1, min2, index and parity of 3,072 checks,
and 421 circulants of signs), against 221,184 bits of its LLR array, and
the decoder would need a pass that sums the messages into P, so it is not
proposed.

Offset by the gap of the minima
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The last candidate inside layered offset min-sum makes the offset depend on
the gap between the two smallest magnitudes of a check. A message built from
min1 takes a larger offset C where min2 - min1 is at most a threshold G, and
OFFSET elsewhere. The message to the min1 column, built from min2, keeps
OFFSET or takes an offset S of its own. The compressed check state holds
both minima, so in mt_cnu the rule would cost a compare and a select per
lane and no memory. In ``accuracy_breakdown.py`` the rule is given as
``close=C gap=G`` and ``second=S`` on variants 2, 3 and 4, in the units of
the decoder's input x in variant 2 and in LSBs in variants 3 and 4.

Sum-product does follow the gap as the rule assumes. On the reference's
pass-1 input its messages lie further below min1 where the minima are close
than where they are far apart, and its message to the min1 column lies
further below min2 as the gap grows, because the third magnitude then sits
close to min2. The figures below are means over the checks whose min1 is
below 3, in the units of x, from 16 reader-0 sweep sectors at 8.36 dB and
six iterations (``python dv/model/gap_deficit.py --mode reader0 --snr 8.36
--first-seed 200000``). One LSB of the design is 1/4.14 of x in reader-0
mode and 1/3.83 in joint mode (c/s at OSCALE 12).

.. list-table::
   :header-rows: 1

   * - min2 - min1
     - checks
     - min1 - R, other columns
     - min2 - R, min1 column
   * - 0.00 to 0.25
     - 69,268
     - 0.664
     - 0.588
   * - 0.25 to 0.50
     - 54,715
     - 0.596
     - 0.690
   * - 0.50 to 0.75
     - 43,059
     - 0.517
     - 0.768
   * - 0.75 to 1.00
     - 34,078
     - 0.450
     - 0.844
   * - 1.00 to 1.25
     - 25,497
     - 0.383
     - 0.906
   * - 1.25 to 1.50
     - 18,817
     - 0.325
     - 0.964
   * - 1.50 to 1.75
     - 13,996
     - 0.266
     - 1.015
   * - 1.75 to 2.00
     - 9,983
     - 0.217
     - 1.064
   * - 2.00 to 2.25
     - 6,902
     - 0.179
     - 1.110
   * - 2.25 to 2.50
     - 4,819
     - 0.147
     - 1.154
   * - 2.50 to 2.75
     - 3,115
     - 0.118
     - 1.185
   * - 2.75 to 3.00
     - 2,151
     - 0.094
     - 1.241
   * - 3.00 and up
     - 2,833
     - 0.061
     - 1.339

The candidates first ran at 8.36 dB (reader 0) and 5.39 dB (joint) on the
200 sectors of the breakdown, with a budget of 10 in every variant. The
baseline of each variant is its best single offset at these points, 0.625
in floating point (on a grid of 0.0625 around it) and OFFSET 2 at the
design's widths. The last column counts the sectors that failed with the
candidate alone and with the baseline alone, over both modes.

.. list-table:: Failures of 200 sectors at 8.36 dB (reader 0) and 5.39 dB (joint)
   :header-rows: 1

   * - variant
     - settings
     - reader 0
     - joint
     - alone / baseline alone
   * - 2 float min-sum
     - offset 0.375
     - 57
     - 61
     - 45 / 3
   * - 2 float min-sum
     - offset 0.5
     - 47
     - 43
     - 20 / 6
   * - 2 float min-sum
     - offset 0.5625
     - 44
     - 38
     - 11 / 5
   * - 2 float min-sum
     - offset 0.625 (baseline)
     - 42
     - 34
     -
   * - 2 float min-sum
     - offset 0.6875
     - 45
     - 39
     - 14 / 6
   * - 2 float min-sum
     - offset 0.75
     - 48
     - 42
     - 19 / 5
   * - 2 float min-sum
     - offset 0.875
     -
     - 73
     - 40 / 1 (joint)
   * - 2 float min-sum
     - ``offset=0.25 close=0.75 gap=0.5``
     - 97
     - 105
     - 127 / 1
   * - 2 float min-sum
     - ``offset=0.25 close=1.0 gap=1.0``
     - 109
     - 125
     - 158 / 0
   * - 2 float min-sum
     - ``offset=0.375 close=0.875 gap=0.75``
     - 80
     - 73
     - 78 / 1
   * - 2 float min-sum
     - ``offset=0.5 close=0.75 gap=0.5``
     - 46
     - 41
     - 19 / 8
   * - 2 float min-sum
     - ``offset=0.5 close=1.0 gap=0.5``
     - 45
     - 42
     - 22 / 11
   * - 2 float min-sum
     - ``offset=0.5 close=1.0 gap=1.0``
     - 63
     - 56
     - 45 / 2
   * - 2 float min-sum
     - ``offset=0.625 close=0.75 gap=0.25``
     - 38
     - 32
     - 4 / 10
   * - 2 float min-sum
     - ``offset=0.625 close=0.875 gap=0.25``
     - 39
     - 35
     - 8 / 10
   * - 2 float min-sum
     - ``offset=0.625 close=0.75 gap=0.5``
     - 41
     - 35
     - 7 / 7
   * - 2 float min-sum
     - ``offset=0.625 second=0.5``
     - 56
     - 53
     - 38 / 5
   * - 2 float min-sum
     - ``offset=0.625 second=0.75``
     - 51
     - 43
     - 21 / 3
   * - 2 float min-sum
     - ``offset=0.625 second=0.875``
     - 73
     - 60
     - 58 / 1
   * - 3 design widths
     - OFFSET 2 (baseline)
     - 57
     - 43
     -
   * - 3 design widths
     - OFFSET 3
     - 58
     - 50
     - 18 / 10
   * - 3 design widths
     - ``offset=2 close=3 gap=0``
     - 51
     - 44
     - 8 / 13
   * - 3 design widths
     - ``offset=2 close=3 gap=1``
     - 50
     - 44
     - 11 / 17
   * - 3 design widths
     - ``offset=2 close=3 gap=2``
     - 58
     - 45
     - 13 / 10
   * - 3 design widths
     - ``offset=2 close=3 gap=4``
     - 62
     - 49
     - 19 / 8
   * - 3 design widths
     - ``offset=2 close=4 gap=0``
     - 53
     - 49
     - 18 / 16
   * - 3 design widths
     - ``offset=2 close=4 gap=1``
     - 61
     - 48
     - 22 / 13
   * - 3 design widths
     - ``offset=2 second=3``
     - 56
     - 50
     - 17 / 11
   * - 4 fixed point
     - OFFSET 2 (baseline)
     - 58
     - 51
     -
   * - 4 fixed point
     - OFFSET 3
     - 57
     - 76
     - 35 / 11
   * - 4 fixed point
     - ``close=3 gap=0``
     - 54
     - 44
     - 6 / 17
   * - 4 fixed point
     - ``close=3 gap=1``
     - 55
     - 47
     - 12 / 19
   * - 4 fixed point
     - ``close=3 gap=2``
     - 56
     - 54
     - 14 / 13
   * - 4 fixed point
     - ``close=3 gap=4``
     - 59
     - 60
     - 23 / 13
   * - 4 fixed point
     - ``close=4 gap=0``
     - 54
     - 51
     - 12 / 16
   * - 4 fixed point
     - ``close=4 gap=1``
     - 55
     - 50
     - 9 / 13
   * - 4 fixed point
     - ``second=3``
     - 56
     - 70
     - 29 / 12

A larger offset where the minima are close gained at most a few sectors,
and every setting that lowered the offset where they are far apart lost
many, although sum-product places those messages less than 0.2 below min1
once the gap passes 2. An offset of its own for the min2 message lost in
both directions, so that message keeps OFFSET. The best settings then ran
on the grid of the breakdown, with single offsets of 0.5625 and 0.625 in
floating point, and their rows are given in the breakdown's tables. On the
grid the best single offset in floating point is 0.5625 in reader-0 mode
and 0.625 in joint mode. Each shift below is taken against the best single
offset of its variant on the same sectors, which pairs them.

.. code-block:: text

    python dv/model/accuracy_breakdown.py --mode reader0 \
        --snrs 8.33,8.36,8.40 --count 200 --first-seed 200000 --jobs 3 \
        --out reader0.jsonl --variant "reference budget=10" \
        --variant "min-sum offset=0.5625 budget=10" \
        --variant "min-sum offset=0.625 budget=10" \
        --variant "min-sum offset=0.625 close=0.75 gap=0.25 budget=10" \
        --variant "quantized offset=2 budget=10" \
        --variant "quantized offset=2 close=3 gap=0 budget=10" \
        --variant "quantized offset=2 close=3 gap=1 budget=10" \
        --variant "fixed budget=10" --variant "fixed close=3 gap=0 budget=10" \
        --variant "fixed close=3 gap=1 budget=10"
    python dv/model/accuracy_breakdown.py --mode reader0 --snrs 8.44 \
        --count 200 --first-seed 200000 --jobs 3 --out reader0.jsonl \
        --variant "fixed budget=10" --variant "fixed close=3 gap=0 budget=10" \
        --variant "fixed close=3 gap=1 budget=10"
    python dv/model/accuracy_report.py reader0.jsonl \
        --reference "fixed budget=10"

The joint runs were the same with ``--mode joint --first-seed 210000``, the
reference at 5.36, 5.39 and 5.42 dB and the other variants at 5.39, 5.42
and 5.45 dB. ``--reference`` names the variant that the shifts are taken
from (``"reference budget=10"`` for the breakdown's tables).

.. list-table:: Shift of the 10% point from the best single offset (dB)
   :header-rows: 1

   * - variant
     - baseline
     - rule
     - reader 0
     - joint
   * - 2 float min-sum
     - 0.5625 (reader 0), 0.625 (joint)
     - 0.625, and 0.75 at a gap of at most 0.25
     - -0.001 +/- 0.009
     - -0.001 +/- 0.004
   * - 3 design widths
     - OFFSET 2
     - OFFSET 2, and 3 where min1 = min2
     - -0.013 +/- 0.010
     - -0.001 +/- 0.004
   * - 3 design widths
     - OFFSET 2
     - OFFSET 2, and 3 at a gap of at most 1
     - -0.012 +/- 0.011
     - -0.002 +/- 0.005
   * - 4 fixed point
     - OFFSET 2
     - OFFSET 2, and 3 where min1 = min2
     - +0.007 +/- 0.005
     - -0.004 +/- 0.009
   * - 4 fixed point
     - OFFSET 2
     - OFFSET 2, and 3 at a gap of at most 1
     - +0.013 +/- 0.008
     - +0.002 +/- 0.007

Adoption needed a gain of the fixed-point model over OFFSET 2 of more than
twice the paired spread. With its best setting (3 where min1 = min2, chosen
at the screening points, which favours it) the model lost 0.007 dB in
reader-0 mode and gained 0.004 dB in joint mode, so the rule was not added
to the algorithm, the model's decoder or mt_cnu, and the parameter set keeps
its fields. In floating point no setting gained by more than its paired
spread. Behind the reference's detector at the design's widths the rule
gained 0.013 dB in reader-0 mode, about one spread, and nothing in joint
mode, and the fixed-point model, which differs from it in the detector
alone, did not show that gain.

The finer grid of single offsets moved the floating-point loss from
0.054 dB (offset 0.75) to 0.039 dB (0.625) in joint mode and from 0.050 dB
(0.5) to 0.047 dB (0.5625) in reader-0 mode. OFFSET in whole LSBs cannot
follow it, because 0.625 of x is 2.4 LSBs in joint mode, and the rule,
which lets fixed point take an offset between 2 and 3 on part of the
checks, did not recover it.

This ends the work on use case 4 inside offset min-sum with 6-bit check
messages. The best fixed-point figure stays that of OFFSET 2: a 10% point
0.060 dB (reader 0) and 0.066 dB (joint) above the reference's on these
sectors with a budget of 10, and 28.0% and 23.25% of 400 sectors failed at
the reference's 10% point in the tests with a budget of 7.

Noise estimate
^^^^^^^^^^^^^^

Both modes take one noise variance per reader. The set variances of the
fit follow the 6-bit sample range rather than the noise. At 5.44 dB a
reader-0 sample at the peak level of 24 exceeds 31 with a probability of
0.19, so the joint fit at 5.44 dB gave sets 0 and 7 the variances 49 and 52
against 59 to 75 for the other sets, and a metric with set variances
over-weights them. A per-set fit that accounts for the clipping was not
tried.

The runs below were made before the scale and the firmware settings were
chosen, on the joint channel at 5.44 dB with correlation C of the jitter.
``python dv/model/joint_diagnosis.py --snr 5.44 --count 200 --correlation C
--variants V`` runs the variants V on the same 200 sectors (seeds 80,000 +
7i) with whole-sector recursions. With ``--windows`` the first three rows
came out the same. The last two columns count the sectors that failed in
the variant alone and in fixed point alone. One variance per reader cut the
failures of the release 1.0 reference from 30 to 17 of 200. The common
share of the jitter is not what separates the models, because with
independent jitter (C = 0) the ordering stayed the same.

.. list-table::
   :header-rows: 1

   * - C
     - variant V
     - model
     - failures of 200
     - variant alone
     - fixed point alone
   * - 0.5
     - ``fixed``
     - fixed point, OSCALE 10
     - 28
     -
     -
   * - 0.5
     - ``float-one-variance-max-log``
     - one variance a reader, max-log, s = 1
     - 35
     - 12
     - 5
   * - 0.5
     - ``float-one-variance-max-log-scale-0.75``
     - the same, s = 0.75
     - 2
     - 0
     - 26
   * - 0.5
     - ``float``
     - release 1.0 reference (set variances, log-MAP)
     - 30
     - 10
     - 8
   * - 0.5
     - ``float-scale-0.75``
     - the same, s = 0.75
     - 13
     - 0
     - 15
   * - 0.5
     - ``float-scale-0.5``
     - the same, s = 0.5
     - 200
     - 172
     - 0
   * - 0.5
     - ``float-one-variance``
     - one variance per reader, log-MAP
     - 17
     - 3
     - 14
   * - 0.5
     - ``float-max-log``
     - set variances, max-log
     - 61
     - 33
     - 0
   * - 0
     - ``fixed``
     - fixed point, OSCALE 10
     - 4
     -
     -
   * - 0
     - ``float-one-variance-max-log``
     - one variance a reader, max-log, s = 1
     - 14
     - 11
     - 1
   * - 0
     - ``float-one-variance-max-log-scale-0.75``
     - the same, s = 0.75
     - 0
     - 0
     - 4
   * - 0
     - ``float``
     - release 1.0 reference
     - 16
     - 13
     - 1

Code B
~~~~~~

Code B was studied in the model alone. Unless stated otherwise the runs
are in reader-0 mode on the channel of the accuracy comparison (target
(1.0, 1.2, 0.2, 0, 0), jitter of 0.05 bit periods), with the firmware
settings of the accuracy tests (OSCALE 12, 6 passes, 40 iterations and a
budget of 7). The SNR is per channel bit, as the channel model defines it,
so both codes see the same noise at the same SNR. ``accuracy_breakdown.py``,
``accuracy_report.py`` and ``stream_sweep.py`` take ``--code A`` or
``--code B``, and ``dv/model/code_b_study.py`` places the 10% point of
either model in either code and runs use case 4's rule. The runs were made
at 7b06029 and 9a123d7, which differ in tests and report output only,
with three processes at a time on a shared machine.

Offset of code B
^^^^^^^^^^^^^^^^

The reset value of OFFSET_B comes from fixed point of code B at its own
10% point, near 7.89 dB. OFFSET 2 and 3 ran on the same 400 sweep sectors
(seeds 300,000 + 7i), which no other figure uses, and the report placed
their 10% points as in the breakdown of code A.

.. code-block:: text

    python dv/model/accuracy_breakdown.py --mode reader0 --code B \
        --snrs 7.85,7.95 --count 400 --first-seed 300000 --jobs 2 \
        --out offset_b.jsonl \
        --variant "fixed offset=2" --variant "fixed offset=3"
    python dv/model/accuracy_report.py offset_b.jsonl \
        --reference "fixed offset=2" --base "fixed offset=2"

.. list-table:: Code B, fixed point, 400 sectors (F = 300,000), failures by SNR
   :header-rows: 1

   * - OFFSET
     - 7.85 dB
     - 7.95 dB
     - 10% point (dB)
     - from OFFSET 2 (dB)
   * - 2
     - 97
     - 8
     - 7.889 +/- 0.006
     -
   * - 3
     - 95
     - 11
     - 7.893 +/- 0.007
     - +0.004 +/- 0.005

OFFSET 2 and 3 are equal within the spread. At 7.85 dB, 10 sectors failed
with OFFSET 3 alone and 12 with OFFSET 2 alone, and at 7.95 dB 5 and 2.
All four offsets then ran on the first 96 of these sectors at 7.90 dB
(``--snrs 7.90 --count 96`` with the variants ``fixed offset=0`` to
``fixed offset=3``). The lower offsets lose clearly, and none of the 9
sectors that OFFSET 2 failed decoded with OFFSET 0 or 1.

.. list-table:: Code B, fixed point, 96 sectors at 7.90 dB (F = 300,000)
   :header-rows: 1

   * - OFFSET
     - failures
     - failed with this OFFSET alone
     - failed with OFFSET 2 alone
   * - 0
     - 85
     - 76
     - 0
   * - 1
     - 27
     - 18
     - 0
   * - 2
     - 9
     -
     -
   * - 3
     - 13
     - 5
     - 1

OFFSET_B is reset to 2, the value that code A's stimulus and firmware
take.

Stream operating point of code B
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``python dv/model/stream_sweep.py --code B --low 8.0 --high 10.0`` draws
the 24 sectors of StreamLineRate's stimulus (stimulus seed 2,408) with
payloads of 4,124 bytes and decodes them in code B with the parameter set
that the stimulus picks (OFFSET 2, OSCALE 10, caps of 6 passes and 40
iterations, a budget of 10). The lowest SNR on the 0.25 dB grid at which
the model averages at most 2 passes and 8 counted iterations is 9.00 dB,
a step below code A's 9.25 dB. Every sector was GOOD from 8.25 dB on. A
code-B stream test must give OFFSET_B the value 2 that the sweep decodes
with, and it reaches these averages only if it draws its sectors as
StreamLineRate does (``--name`` gives the stimulus seed of another test).

.. list-table::
   :header-rows: 1

   * - SNR (dB)
     - passes
     - iterations
     - sectors not GOOD
   * - 8.00
     - 3.417
     - 29.500
     - 3
   * - 8.25
     - 2.250
     - 17.875
     - 0
   * - 8.50
     - 2.000
     - 13.333
     - 0
   * - 8.75
     - 1.292
     - 8.542
     - 0
   * - 9.00
     - 1.000
     - 4.958
     - 0
   * - 9.25
     - 1.000
     - 3.708
     - 0
   * - 9.50
     - 1.000
     - 3.000
     - 0
   * - 9.75
     - 1.000
     - 2.500
     - 0
   * - 10.00
     - 1.000
     - 2.042
     - 0

Gain of code B
^^^^^^^^^^^^^^

The fixed-point 10% point of each code is placed as the reader-0
calibration places the reference's (see Calibration): bisection from 7 to
10 dB in six steps on 64 probe sectors (seeds 10,000 + 7i), then 400
grid sectors (seeds 90,000 + 7i) on the 0.025 dB grid until two
neighbouring points straddle 10%, and linear interpolation between them.
Both codes run on the same seeds, so they see the same noise and differ in
the payload's length and the code alone. Both take OFFSET 2. The figure of
code A was measured again, because the calibration places only the
reference's point.

.. code-block:: text

    python dv/model/code_b_study.py place --code A --out fixed_a.json
    python dv/model/code_b_study.py place --code B --out fixed_b.json
    python dv/model/code_b_study.py gain-report fixed_a.json fixed_b.json

.. list-table:: Fixed point, reader 0
   :header-rows: 1

   * - code
     - bracket, 64 sectors (dB)
     - grid, failures of 400
     - 10% point (dB)
   * - A
     - 8.289
     - 50 at 8.275 dB, 27 at 8.300 dB
     - 8.286 +/- 0.006
   * - B
     - 7.867
     - 53 at 7.875 dB, 29 at 7.900 dB
     - 7.889 +/- 0.006

Code B's 10% point lies 0.397 +/- 0.006 dB below code A's, against the
target of at least 0.3 dB. The spread is the standard deviation over 400
resamples of the grid sectors, drawn with replacement and kept together
over the two grid points and both codes. It covers the sampling of the
sectors but not the error of the linear interpolation. At the capacity of
the binary-input channel the two rates are 0.44 dB apart. On the same grid
sectors the reference's points are 8.240 dB in code A (see Calibration)
and 7.824 dB in code B, 0.416 dB apart. ``test_code_b_gain`` runs the same
placement in the slow set and requires 0.3 dB.

Accuracy of code B
^^^^^^^^^^^^^^^^^^

``python dv/model/code_b_study.py accuracy --code B`` runs the calibration
of the reader-0 test with code B, on its seeds and with its bracket, and
``test_code_b_accuracy_against_float_reference`` does the same in the slow
set. Both models take OFFSET 2 and the reference the scale s = 0.8.

.. list-table:: Code B, reader 0
   :header-rows: 1

   * - step
     - SNR (dB)
     - sector failures
   * - bracket, 64 sectors
     - 7.820
     -
   * - grid, 400 sectors
     - 7.800
     - reference 16.75%
   * - grid, 400 sectors
     - 7.825
     - reference 9.75%
   * - 400 other sectors
     - 7.824
     - reference 11.0%, fixed point 32.5%

The reference fails 5% to 15% and fewer sectors than fixed point, so the
calibration holds. Fixed point fails 32.5% of the 400 sectors, about 2.3
points of spread, so code B misses the target of 15% as code A does with
28.0%. On the grid sectors fixed point's 10% point lies 0.064 dB above the
reference's in code B and 0.046 dB in code A.

``MT_MODEL_WORKERS=3 PYTHONPATH=dv/model pytest -m slow -s
dv/model/tests/test_code_b_study.py`` ran both slow tests of code B at
9a123d7 in 28 minutes and repeated every figure of the gain and of the
accuracy rule above. ``test_code_b_gain`` passed, and
``test_code_b_accuracy_against_float_reference`` failed on fixed point's
32.5%.

The first line of the loss breakdown of code B was measured as for code A
(see Breakdown of the loss), on 200 sweep sectors (seeds 200,000 + 7i) at
three SNRs, and with the budget of 7 that both models take today. Code A's
table was measured with a budget of 10.

.. code-block:: text

    python dv/model/accuracy_breakdown.py --mode reader0 --code B \
        --snrs 7.80,7.84,7.88 --count 200 --first-seed 200000 --jobs 3 \
        --out breakdown_b.jsonl --variant reference \
        --variant "min-sum offset=0.375" --variant "min-sum offset=0.5" \
        --variant "min-sum offset=0.625" --variant fixed
    python dv/model/accuracy_breakdown.py --mode reader0 --code B \
        --snrs 7.80,7.84,7.88 --count 200 --first-seed 200000 --jobs 3 \
        --out breakdown_b.jsonl --variant "min-sum offset=0.75"
    python dv/model/accuracy_report.py breakdown_b.jsonl --base reference

.. list-table:: Code B, reader 0, 200 sectors (F = 200,000), failures by SNR
   :header-rows: 1

   * - variant
     - setting
     - 7.80 dB
     - 7.84 dB
     - 7.88 dB
     - 10% point (dB)
     - from the reference (dB)
   * - 1 reference
     - s = 0.8
     - 39
     - 20
     - 10
     - 7.841 +/- 0.012
     -
   * - 2 float min-sum
     - offset 0.375
     - 108
     - 73
     - 36
     - 7.916 +/- 0.011
     - +0.075 +/- 0.010
   * - 2 float min-sum
     - offset 0.5
     - 83
     - 50
     - 19
     - 7.883 +/- 0.009
     - +0.042 +/- 0.008
   * - 2 float min-sum
     - offset 0.625
     - 84
     - 43
     - 20
     - 7.880 +/- 0.009
     - +0.039 +/- 0.008
   * - 2 float min-sum
     - offset 0.75
     - 104
     - 62
     - 30
     - 7.902 +/- 0.010
     - +0.061 +/- 0.009
   * - 4 fixed point
     - OFFSET 2, OSCALE 12
     - 95
     - 66
     - 29
     - 7.907 +/- 0.011
     - +0.066 +/- 0.010

The min-sum approximation takes 0.039 +/- 0.008 dB of fixed point's loss
of 0.066 +/- 0.010 dB in code B, with the best offset of the grid (0.625,
and 0.5 within the spread), against 0.050 dB of 0.060 dB in code A with a
budget of 10. The rest, 0.027 dB, is the decoder's quantization and the
fixed-point detector together, which these runs did not separate. As in
code A, nearly every sector that the reference fails fails in every
variant (at most one exception at any point).

Cover points
------------

Every cover point is sampled by the scoreboard or the tests and merged over
the tests of a run.

.. list-table::
   :header-rows: 1

   * - cover point
     - bins
   * - status
     - GOOD, FAILED, MISCORRECTED, ABORTED, FORMAT_ERROR
   * - delivery
     - completion, in-order, slotless, recovery
   * - framing
     - good, short, long, extra start, no start, unknown tag, reserved tag,
       reset
   * - abort
     - queued, binding, arriving, processing, completed, packet, held, not
       in use, packet left with the tag not yet free
   * - abort outcome
     - status-only beat, cut packet, original packet
   * - abort meet
     - each row of an ABORT swept across the binding, the first offer and
       the last beat, inside and outside the window of 4 cycles
   * - push
     - accepted, rejected
   * - apply offset
     - start beat edge minus APPLY edge, -2 to 2
   * - register error
     - unmapped, write to read-only, read of write-only
   * - unreserve, release, hold
     - reserved and not reserved, held, held again after a recovery
   * - recover
     - accepted, rejected, with 0, 1 or 2 erasure windows
   * - encoder
     - good, short, long, wrong TKEEP
   * - reset
     - idle, output packet, slots full, in mid-sector, codeword leaving
   * - after reset
     - APB access, sample beat and encoder beat in the first cycle, access
       set up before the block leaves reset
   * - reader mode
     - reader 0, reader 1 and joint mode of a decoded sector or recovery job
   * - reader erasure
     - in a joint sector, a flag or window that erases reader 0 alone,
       reader 1 alone, and both readers at the same sample
   * - mode change
     - a bound sector whose mode differs from that of the sector bound
       before it, by its new mode
   * - oec open, oec rebuild
     - accepted, and each rejection reason of OEC_OPEN and OEC_REBUILD
   * - oec rebuild kind, oec rebuilt status
     - one missing with E = 1 and E = 2, two data, two with a parity index;
       RECOVERED, RECOVERY_MISMATCH, ABORTED
   * - oec member, oec not collected
     - collected, another status, cut, high half of the bitmap; not
       collected because the group is not open, out of range, duplicate,
       frozen, frozen at the index being rebuilt, group reopened
   * - oec rebuild abort
     - check pass, ready, first beat on offer, in the packet, second ABORT
   * - oec meeting
     - open in a collected packet (other and same group), open and rebuild
       against a first beat and rebuild against a last beat, each outcome
   * - oec reset, oec after reset, oec irq
     - reset in a collection, a check pass and a rebuilt packet; status read
       and open in the first cycle; MEMBER_DROP and GROUP_BROKEN seen
   * - lms train, lms queue full
     - trained, queue full, adaptation off, no enabled reader selected; a
       sector with three places taken trained or not
   * - lms ctrl, lms stale
     - LMS_CTRL written idle or with updates pending; a pending update
       landed before the write or dropped
   * - lms places, lms status, lms versions
     - 1, 2 and 3 places seen; idle seen; a packet matching more than one
       version
   * - lms meeting, lms landing write
     - start beat and APPLY at each offset from the landing edge, both
       readers at once; LMS_CTRL write at -2 to 2 edges from it
   * - lms reset, lms apply
     - reset in training, start beat in the first cycle; APPLY with an
       enabled reader

The model cannot see the end of decoding, so it counts an abort as one of a
completed sector only for a FORMAT_ERROR sector or for a sector that the test
has shown complete at the ports. AbortCompleted does so for an in-order
sector from the packet of a younger sector that left while the in-order one
still waited. The model then accepts only one status-only ABORTED beat with
the sector's full counts or zero.

Formal proofs
-------------

The control units are proved at three slots by SymbiYosys (``make formal``,
which runs every task of every script in ``formal/``). Each harness drives the
unit's inputs freely within the channel rules and a model of the neighbouring
units, and every property of the unit is also a concurrent assertion of its
bound checker, so the unit and top-level tests check it at six slots. Every
property but the two release properties of the slot table is proved
unbounded, so it holds in every reachable state, packets with data and every
stage of a tag's life included. The elastic buffer and
the slot table are proved by PDR. The output unit and the tag bookkeeping are
proved by k-induction over 4 and 2 cycles, in which the properties and the
lemmas of the harness are proved together.

The output unit's harness adds a scheduler model in which every sector is
bound before it completes and takes the next sequence number, a recovery job
takes the next number when it completes, the live sequence number is the
oldest bound sector's, registered, and no bind stretches the sectors in
flight over more than eight numbers. The register block's harness follows
one tag chosen freely, with APB writes that act one cycle after their setup
phase and only if that phase was not rejected, and a model of the slots of
the scheduler and of the records of the output unit. Lemmas of the harnesses (``l_*``) tie the checker's counts and queues to the
unit's table, buffers and engine, the slot model to the register block's
slot state and command buffers, and the tags that the queue, the slots and
the reservations hold to one another. They are assertions of the same proof,
so they are proved along with the properties. In the output unit's proof the
checker follows tags, and its abort checker follows one tag chosen freely,
with the ABORT to the output and the rebuild kill driven in any cycle. In
simulation the abort checker runs in the output unit's testbench, once for
each of the 256 tags.

.. list-table::
   :header-rows: 1

   * - unit
     - property
     - assertions
     - depth
     - engine
   * - mt_sched
     - every slot has at most one owner, the one the slot table names, and is
       free or held only when no unit holds it and no kill is pending
     - ``a_one_owner``, ``a_sbf_owner``, ``a_det_owner``, ``a_dec_owner``,
       ``a_out_owner``, ``a_free_quiet``, ``a_free_resolved``,
       ``a_held_completed``
     - unbounded
     - abc pdr
   * - mt_sched
     - every grant, go and completion is answered before the next, and a
       completion follows a started job
     - ``a_grant_once``, ``a_dgo_once``, ``a_cgo_once``, ``a_cpl_once``,
       ``a_cpl_started``
     - unbounded
     - abc pdr
   * - mt_sched
     - a grant within 3 cycles, a go within 4 cycles between aborts, a
       completion within 3 cycles, and no tag in two live slots
     - ``a_grant_progress``, ``a_det_progress``, ``a_dec_progress``,
       ``a_cpl_progress``, ``a_tag_unique``
     - unbounded
     - abc pdr
   * - mt_sched
     - a go to mt_lms only for a slot released to train and in training, a
       slot in training with no owner but mt_lms, no completion, kill,
       killed bit or tag, and a slot leaving training only to FREE on a done
       for it
     - ``a_go_once``, ``a_lms_owner``, ``a_cpl_not_training``,
       ``a_train_released``, ``a_train_quiet``, ``a_train_left_on_done``,
       ``a_train_pending``
     - unbounded
     - abc pdr
   * - mt_sched
     - every decoder go, completion and training go carries the code of its
       slot's job, which a recovery job keeps
     - ``a_cgo_code``, ``a_cpl_code``, ``a_go_code``
     - unbounded
     - abc pdr
   * - mt_sched
     - a release that neither trains nor meets a kill of its slot frees or
       holds the slot on its own edge, and the sample buffer that waits for
       a slot with its channel open is granted one within 2 cycles of it
     - ``a_rel_frees``, ``a_rel_grant``
     - 16 cycles (grant task)
     - smtbmc yices
   * - mt_out
     - every completion and every slotless abort starts one packet, and a
       completion comes only to a slot whose last packet was released
     - ``a_start_once``, ``a_start_qab_once``, ``a_cpl_free``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - every packet leaves with one release, after its last beat, and no
       more than four packets wait for their records
     - ``a_rel_once``, ``a_rec_after_packet``, ``a_sent_backlog``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - every started packet leaves with exactly one record, in start order,
       with the slot of its entry
     - ``a_rec_once``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - records carry the tag of their completion or slotless abort
     - ``a_rec_tag``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - an entry killed before its packet starts never leaves as GOOD: every
       beat and the record say ABORTED
     - ``a_killed_beat``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - as above, for the record
     - ``a_killed_rec``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - an in-order entry starts after every older in-order entry, and after
       every older live sector of the scheduler model
     - ``a_in_order_sequence``, ``a_in_order_oldest_live`` (harness only)
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - every start takes the oldest entry that was eligible at its pick
     - ``a_oldest_first``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - while the engine is idle with an eligible entry or a queued slotless
       abort, a packet starts within 2 cycles
     - ``a_start_bound``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - after an ABORT finds the packet of its tag in progress, only the beat
       on offer may still leave, and the next beat has TLAST, TDATA zero and
       status ABORTED; the same after a rebuild kill for a rebuilt packet; a
       beat on offer stays unchanged until it transfers; no beat of a tag
       follows its last beat until a new completion of the tag
     - ``a_abort_cut``, ``a_offer_stable``, ``a_watch_owed``,
       ``a_watch_recorded``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_out
     - a completion of a tag that was not offered when an ABORT of the tag
       came, or that arrives while the ABORT's tag is kept, leaves as one
       status-only ABORTED beat
     - ``a_abort_only``, ``a_okill_arrival``
     - unbounded
     - smtbmc yices, k-induction
   * - mt_reg_tags
     - no tag is accepted by a push or as the new tag of a RECOVER while it
       is queued, in a slot, held or reserved, and RELEASE and RECOVER name
       a held tag
     - ``a_push_free``, ``a_recover_free``, ``a_recover_held``
     - unbounded
     - smtbmc bitwuzla, k-induction
   * - mt_reg_tags
     - every accepted tag leaves the queue exactly once, bound at a start
       beat or as a slotless abort, a binding of a queued tag is never
       unknown, every bound sector reaches a slot once, and every binding
       to a slot is recorded once
     - ``a_bind_once``, ``a_bind_answer``, ``a_unknown_not_queued``,
       ``a_job_once``, ``a_qab_once``, ``a_rec_once``
     - unbounded
     - smtbmc bitwuzla, k-induction
   * - mt_reg_tags
     - a slot lookup takes the oldest bound sector and carries its tag, and
       an ABORT of a sector bound at its start beat or in a slot leads to
       exactly one abort command of its tag
     - ``a_lookup_order``, ``a_job_lookup``, ``a_abort_due``,
       ``a_abort_single``
     - unbounded
     - smtbmc bitwuzla, k-induction
   * - mt_reg_tags
     - job answers, releases and recovery commands reach slots in the state
       they expect
     - ``a_answer_asked``, ``a_release_held``, ``a_rcmd_held`` (harness
       only)
     - unbounded
     - smtbmc bitwuzla, k-induction
   * - mt_reg_tags
     - an ABORT sets ABORT_UNKNOWN exactly when its tag is not queued, not
       held, and not bound (at its start beat or in a slot) to a sector that
       no earlier ABORT has aborted
     - ``a_abort_unknown``
     - unbounded
     - smtbmc bitwuzla, k-induction
   * - mt_reg_tags
     - STATUS counts every taken queue place, so a push of a free tag is
       rejected as to a full queue exactly when STATUS shows 16
     - ``a_job_count``, ``a_push_full``
     - unbounded
     - smtbmc bitwuzla, k-induction
   * - mt_reg_tags
     - the queued-abort channel holds valid and data in retry, at the input
       of its buffer and at its output
     - ``a_qab_in_retry``, ``a_qab_retry``
     - unbounded
     - smtbmc bitwuzla, k-induction

Each script also has a cover task that reaches a held slot, a recovery, a
recovery of a code-B job, a
slotless abort, a cut packet, a start of a killed entry, two in-order
entries waiting together, a tag pushed again after it was released from
its slot or after its slotless abort left, a second ABORT of a bound
sector already aborted, a start beat bound while the slot lookup waits, a
retry of the queued-abort channel while an ABORT acts, and
the abort command of a sector aborted before it had a slot. Each checker was seen to fire in the
control-cluster unit test on a fault planted in a scratch copy:
``a_killed_beat`` when the output unit kept the status of a killed entry,
``a_unknown_not_queued`` when a queue entry never matched a lookup,
``a_push_free`` when a push ignored a reserved tag, ``a_abort_unknown``
when a second ABORT of a bound sector left ABORT_UNKNOWN clear, and
``a_job_count`` when STATUS dropped at the ABORT of a queued job.

Running
-------

``make top-test`` builds the top once in ``build/top`` and runs every test
of the CI set in its own simulator process, in parallel, together with the
unit-level runners that report to the same target.
``make build/top/ci.result`` runs the top-level set alone, and
``make build/top/long.result TOP_SET=long`` runs the long set. The runner
writes the merged cover points, the measured figures and one log per test
under ``build/top``. A test named in ``known_failures.txt`` beside the
runner, with its reason, is reported but does not fail the run, and the
runner says when such a test passes again.

The build keeps ``--assert``, random initial state and every bound checker.
It compiles the evaluation code with ``-O1`` and the code that runs once
with ``-O0`` (``--opt`` of the runner).

Results
-------

Both sets were run with seed 1, random initial state, every bound checker
and the macro simulation models. The RTL is that of the release (c2a838b).

.. list-table::
   :header-rows: 1

   * - run
     - result
     - tree
   * - CI set, ``make build/top/ci.result``
     - 34 passed, every cover bin of the plan hit
     - 5de9c11
   * - long set, ``make build/top/long.result TOP_SET=long``
     - 35 passed, every cover bin of the plan hit
     - 89a3200

The tests of the second reader, every release 1.0 test in reader-0 mode and
the tests of the interface rules ran on the RTL of the integration tree at
f834e25, with seed 1, random initial state, every bound checker and the
macro simulation models, through the runner with two jobs.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - CI set
     - 50 passed, every cover bin of the plan hit
   * - long set (``--set long``)
     - 52 passed, every cover bin of the plan hit
   * - ``make gls-test`` with ``GLS_NETLIST`` naming the RTL of the
       tree in one file, two sectors in reader-0 mode and one in joint mode
     - passed, 22,380 cycles

The tree at beedee6, with the second-ABORT rule, the detector's timing
changes and the tests AbortTwice and ApplyModeEdge, ran the CI set in
``.ci/run`` on a fresh clone (52 passed, every cover bin of the plan hit)
and the seven tests of the long set that run only there or give the
figures of the use cases below (``--set long --tests``, 7 passed), with the
same settings. Their figures equal those below, and StreamLineRate took
6,209 cycles from the last beat of the first sector to its packet.

The tree with the engine clock gates (RTL of 7addcaf, checkers of 1cbf420)
ran with seed 1, random initial state, every bound checker and the macro
simulation models, through the runner with three jobs.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - CI set, with the seven clock gating tests
     - 59 passed, every cover bin of the plan hit
   * - long set, ``--set long --tests`` StreamLineRate, JointStreamLineRate,
       GateKillStates and GateKillNextGo
     - 4 passed
   * - GateReset and GateFirstGo with seeds 2 and 3 (``--seed``)
     - 4 passed

The CI set passed again on the RTL of df90566, in two runs of the runner
(the clock gating tests with StreamLineRate, JointStream and the register
tests, then the other 47 tests), 59 passed, with every cover bin of the
plan hit by one run or the other.

In every stream test the gated share of each engine equals its
idle-and-empty share: 71.95% in StreamLineRate and 70.69% in JointStream
of the CI set, 58.43% in GateOffStream, and 67.45% and 63.47% in
StreamLineRate and JointStreamLineRate of the long set. In GateKillStates
an ABORT whose access ends up to 2,474 cycles after the go ends the pass
37 cycles later, so aborts in the last 12 cycles of the detector's run
give passes of up to 2,511 cycles, and an ABORT from 2,475 cycles on leaves
the pass at its 2,479 cycles. The engines were empty at every return of the
detector to idle, so no gate was held open by an engine still draining. In
GateKillNextGo the next go came 5 cycles after the killed pass ended, in
both runs.

The read-path tests of the outer erasure code ran on the RTL of the
integration tree at 47339b2, with the test changes that follow it on the
test branch, seed 1, random initial state, every bound checker and the
macro simulation models, through the runner with two jobs. The rest of the
CI set and of the long set was not run on that tree by these runs.

.. list-table::
   :header-rows: 1

   * - run
     - result
   * - CI set: the ten outer code tests, Registers and IrqCauses
     - 11 passed, every cover bin of the outer code's read path hit.
       OecRebuildAbort failed, because the next OEC_REBUILD after an
       aborted rebuild was rejected until 9 to 14 cycles after the aborted
       packet's last beat, where the test then allowed 8. The interface now
       keeps a rebuild in progress for up to 24 cycles after its last beat
   * - long set (``--set long --tests``): OecRebuild, OecMissingSets,
       OecStream, OecMeetings, OecRebuildAbort
     - 4 passed, OecRebuildAbort failed as in the CI set

The first beat of a rebuilt packet was offered 15 cycles after the accepting
edge without the check pass and 282 cycles with it, against the 600 of the
target, in every rebuild of these runs. In OecStream both runs took 7,372.8
cycles a sector at the input and at the output, the input never stalled
after the first sector, and no cycle inside a packet had ``m_axis_tready``
high without a beat on offer, with membership or without. The context held
every member that left GOOD. The CI-set tests took 49 to 186 s each (928 s
in all) on the shared machine, and OecMissingSets of the long set, which
reads 160 members, 1,291 s.

Noise-predictor adaptation
~~~~~~~~~~~~~~~~~~~~~~~~~~

The model of the adaptation (``mtmodel/lms.py``) forms the sums per set,
the update and the published coefficients of the algorithm specification
in exact integers, and holds both readers' states, the pending update and
the version. Its tests (``test_lms.py``) check:

* the sums of every set against a NumPy computation of their own, which
  forms e_0, e_1 and e_2 from a window of five bits at every bit and adds
  the five products through a one-hot matrix of the sets, on sectors of
  both readers' targets with flagged bursts and scattered flags, and on
  random samples and taps with a fifth of the bits flagged
* that bits from 33,792 on never count, that bits 0 to 3 enter only as the
  history of later bits, and that a flag at bit k removes bits k, k + 1 and
  k + 2 and no others
* the sums at the extremes of e_0, e_1 and e_2, which stay within the
  widths of the specification
* the update of a set against a hand calculation for every MU, a set with
  T = 0 left unchanged, the leading one of T at and next to every power of
  two, halves rounded upward for both signs, the step at s = 0, saturation
  at both ends, and MU and F out of range rejected
* that t_1 held in int64 at F = 10 equals the exact integer for the extreme
  sums and states
* the published coefficient at the ties for F of 4, 8 and 10, and the
  layout of a reader's predictor field against the parameter set bus
* seeding, a dropped update that leaves both states, a landed one that
  commits them and counts the version, which wraps at 2^16, and
  ``LMS_FRAC`` and ``LMS_MU_RESET`` equal to the constants of the RTL.

Step and fraction bits
^^^^^^^^^^^^^^^^^^^^^^

``dv/model/lms_study.py`` runs the adaptation in closed loop on the channel
model. It starts from all-zero predictors, detects and decodes every sector
with the fixed-point model and the predictors of the latest published
version, and trains a sector on its decoded bits only if it is GOOD. The
other registers are those that the stimulus picks for the starting channel.
In the line-rate variant an update reaches the detector only three sectors
later, as at line rate. After 40 sectors the jitter changes, and 40 more
sectors follow. Convergence is the number of trained sectors after which
every published coefficient stays within 1 LSB of the quantized
least-squares fit of the channel until the change. Tracking is the same
count after the change, against the fit of the new noise. The swing is the
largest peak-to-peak range of one published coefficient from the 24th
trained sector of either half on.

With the jitter of the stream tests, 0.05 bit periods, no fitted
coefficient exceeds 1 LSB, so all-zero predictors already lie within 1 LSB
of the fit. Runs A and B therefore start at the use-case-1 SNR of their
mode from a jitter close to the largest that the mode decodes, and fall
back to 0.05. Runs C to E take a higher SNR, at which more jitter still
decodes, so that the fit reaches 6 and 7 LSB.

.. list-table::
   :header-rows: 1

   * - run
     - mode
     - SNR (dB)
     - jitter (bit periods)
     - largest fitted coefficient (LSB)
     - seeds
   * - A
     - reader 0
     - 9.25
     - 0.10, then 0.05
     - 2, then 1
     - 1, 2
   * - B
     - joint
     - 6.25
     - 0.12, then 0.05
     - 2, then 0
     - 1
   * - C
     - reader 0
     - 12
     - 0.15, then 0.08
     - 6, then 3
     - 1, 2
   * - D
     - joint
     - 10
     - 0.20, then 0.10
     - 7, then 3
     - 1
   * - E
     - reader 0
     - 12
     - 0.05, then 0.15
     - 1, then 6
     - 1

Every run covered F from 4 to 10, MU from 0 to 7 and both variants:

.. code-block:: text

    python dv/model/lms_study.py --mode reader0 --seeds 1,2 --jitter 0.1 \
        --track-jitter 0.05
    python dv/model/lms_study.py --mode joint --jitter 0.12 --track-jitter 0.05
    python dv/model/lms_study.py --mode reader0 --seeds 1,2 --snr 12 \
        --jitter 0.15 --track-jitter 0.08
    python dv/model/lms_study.py --mode joint --snr 10 --jitter 0.2 \
        --track-jitter 0.1
    python dv/model/lms_study.py --mode reader0 --snr 12 --jitter 0.05 \
        --track-jitter 0.15

The sweeps ran before the script took its final form, and the script at
4275ebc gave the same rows for run A with F = 8 and MU 1 and 2. In runs A,
C and E every sector was GOOD, and the line-rate variant gave exactly the
figures of the other, because the state follows from the trained sectors
alone. In run B 5 to 7 of the 80 sectors were not GOOD at MU 2 and below
and up to 17 at slower steps, and in run D up to 1 and up to 9. There the
line-rate variant moved a count by at most one sector at MU 3 and below.
No GOOD sector was decoded to other bits than those written.

The table gives convergence and then tracking at F = 8, each the worst of
the seeds and of both variants. Never means that the published
coefficients were not within 1 LSB of the fit at the end of the 40
sectors. A tracking count of 0
after a convergence that never came means that the unfinished state already
lay within 1 LSB of the new fit.

.. list-table::
   :header-rows: 1

   * - MU
     - A
     - B
     - C
     - D
     - E
     - swing (LSB)
   * - 0
     - 1, 1
     - 1, 1
     - 2, 1
     - 2, 1
     - 0, 1
     - 2
   * - 1
     - 1, 0
     - 2, 1
     - 3, 3
     - 5, 3
     - 0, 2
     - 1
   * - 2
     - 2, 0
     - 4, 2
     - 6, 5
     - 10, 6
     - 0, 5
     - 1
   * - 3
     - 4, 0
     - 6, 3
     - 11, 9
     - 19, 12
     - 0, 10
     - 1
   * - 4
     - 8, 0
     - 11, 2
     - 22, 13
     - never, 20
     - 0, 20
     - 2
   * - 5
     - 14, 0
     - 21, 0
     - never, 0
     - never, 18
     - 0, never
     - 1
   * - 6
     - 28, 0
     - never, 0
     - never, 0
     - never, 0
     - 0, never
     - 1
   * - 7
     - never, 0
     - never, 0
     - never, 0
     - never, 40
     - 0, never
     - 1

The swing of 2 LSB at MU 0 came from run B. At MU 0 the normalized step
of a set can approach twice its error, so the coefficients overshoot. At
MU 4 it came from run D, whose coefficients were still moving towards the
fit after 24 trained sectors.

F matters only at slow steps. At MU 0 to 3 every F from 4 to 10 gave
convergence and tracking within one sector of F = 8 in every run. A step
rounds to zero once t_i is below 2^(s-1), so with few fraction bits a slow
step leaves the state short of the fit, as convergence in run A shows:

.. list-table::
   :header-rows: 1

   * - F
     - run A, MU 5
     - run A, MU 6
   * - 4
     - 10
     - never
   * - 5
     - 16
     - 20
   * - 6
     - 15
     - 32
   * - 7
     - 15
     - 29
   * - 8
     - 14
     - 28
   * - 9
     - 15
     - 28
   * - 10
     - 15
     - 28

F stays at 8 (``LMS_FRAC``). It came within one sector of F = 9 and 10 in
every run up to MU 4, while F = 6 lost four sectors at MU 6 in run A and
F = 4 never converged there. MU resets to 2 (``LMS_MU_RESET``). MU 1 and 2
meet both targets in every run. MU 2 still converges within 10 trained
sectors and tracks within 6 in the hardest runs, and its unrounded
coefficients spread about a third less than at MU 1 (see Load with adapted
predictors), which keeps the swing at 1 LSB with more margin. MU 0 swings
by 2 LSB, and MU 3 needs 19 of the 24 sectors in run D. The normalization
and the rounding of the algorithm specification were kept, because they
meet both targets.

``test_convergence_and_tracking_at_line_rate`` (slow) runs the line-rate
variant at the default F and MU in both modes on the first halves of runs A
and B and their change to 0.05 bit periods, and requires convergence and
tracking within 24 trained sectors and a swing of at most 1 LSB.
``test_closed_loop_detects_with_updates_three_sectors_old`` checks on 8
sectors that sector n is detected with the update of sector n - 4, and
``test_training_on_written_bits_reaches_the_fit`` trains on the written
bits of 36 sectors at 12 dB with jitter of 0.15 bit periods.

Load with adapted predictors
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

At the setting of the stream tests (jitter of 0.05 bit periods, 9.25 dB in
reader-0 mode and 6.25 dB in joint mode, and the stimulus' registers) the
load runs below adapt from all-zero predictors over 24 sectors in the
line-rate variant and go on for 400 more, for each of three seeds. The same
1,200 sectors are also decoded with all-zero and with fitted predictors.
Every sector was GOOD. The runs were made at f21821d:

.. code-block:: text

    python dv/model/lms_study.py --mode reader0 --load 400 --seeds 1,2,3 \
        --jitter 0.05 --mus 0,1,2,3
    python dv/model/lms_study.py --mode joint --load 400 --seeds 1,2,3 \
        --jitter 0.05 --mus 0,1,2,3

.. list-table::
   :header-rows: 1

   * - predictors
     - reader 0, passes
     - reader 0, iterations
     - joint, passes
     - joint, iterations
   * - all-zero
     - 1.031
     - 6.072
     - 1.058
     - 6.616
   * - adapted, MU 2
     - 1.035
     - 6.093
     - 1.059
     - 6.616
   * - fitted
     - 1.035
     - 6.094
     - 1.058
     - 6.616

The standard error of a mean over the 1,200 sectors is about 0.05
iterations, but the sets of predictors decode the same sectors, so their
differences are known better. At this jitter the fit of the joint channel
is all zero, and in reader-0 mode the adapted predictors took 0.002 fewer
iterations than the fitted ones (standard error 0.004) and the all-zero
predictors 0.02 fewer (standard error 0.02). The predictors hardly change
the load at the setting of the stream tests.

The same runs give the swing over the 400 sectors and the spread, the
largest standard deviation of an unrounded coefficient (q / 2^F), for each
MU:

.. list-table::
   :header-rows: 1

   * - MU
     - reader 0, swing (LSB)
     - reader 0, spread (LSB)
     - joint, swing (LSB)
     - joint, spread (LSB)
   * - 0
     - 2
     - 0.257
     - 2
     - 0.253
   * - 1
     - 1
     - 0.153
     - 1
     - 0.150
   * - 2
     - 1
     - 0.104
     - 1
     - 0.103
   * - 3
     - 1
     - 0.071
     - 1
     - 0.074

``lms_study.py --summary`` prints the table of a saved load run again, with
the differences from the fitted predictors and their standard errors.

Build time
~~~~~~~~~~

The Verilator build was timed with the default optimization of the
generated code (``-Os``) and with ``-O1`` for the evaluation code and
``-O0`` for the code that runs once. CPU time is the sum over all compiler
processes and depends little on the load.

.. list-table::
   :header-rows: 1

   * - setting
     - jobs
     - wall time
     - CPU time
     - load of other jobs
   * - ``-Os`` (default)
     - 8
     - 610 s, 410 s
     - 939 s, 729 s
     - 12 to 16, 22 to 29
   * - ``-O1`` and ``-O0``
     - 8
     - 88 s, 99 s, 190 s
     - 304 to 310 s
     - 6, 15 to 28, 22 to 24
   * - ``-O1`` and ``-O0``
     - 2
     - 316 s
     - 369 s
     - 26 to 36

The two builds ran the same tests side by side to compare simulation speed:
StreamLineRate took 136 s with ``-O1`` and 171 s with ``-Os``, and
ApplyMidSector 179 s and 204 s. The testbench takes most of the time of a
simulator process, so the lighter optimization costs no simulation time,
and the runner uses it.

Use cases
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - use case
     - run
     - target
     - measured
   * - 1, stream reads
     - StreamLineRate, 24 sectors at 9.25 dB with jitter of 0.05 bit
       periods, where the model averages 1.000 passes and 5.79 iterations
     - no stall after the first sector, at most 7,373 cycles a sector
     - 0 stall cycles, 7,372.8 input and 7,354.3 output cycles a sector,
       6,184 cycles from the last beat of the first sector to its packet,
       every packet equal to the model
   * - 2, hard sector
     - HardSectorInOrder, a 5 dB sector among eight at 9 dB
     - FAILED with its unsatisfied count, later sectors around it, stalls
       only with six slots full
     - FAILED with 1,179 (in order) and 1,200 (completion mode)
       unsatisfied checks as in the model, 3 later sectors leaving before
       it in completion mode, and no input stall in either mode
   * - 3, decoder budget
     - every test, from the layer counters
     - at most 480 cycles per iteration
     - 426.2 over 1,980 layers in StreamLineRate (long set), 421.8 to
       426.5 in every other test, with the decoder's elastic channels
   * - 5, recovery
     - RecoveryWindows, RecoveryTwoWindows
     - recovers whenever the model does
     - the first recovery failed and was held again, and the recoveries
       with an erasure window over the asperity were GOOD, as in the model
   * - 6, encoding
     - Encoder, 200 payloads (long set)
     - every codeword equal to the model and H c = 0
     - all 200 equal and with zero syndrome, 828 cycles a codeword with
       70 % ready on ``m_axis_enc``, and ENC_ERROR with no codeword for all
       15 wrong payloads

The same use case in joint mode was measured on the integration tree at
f834e25.

.. list-table::
   :header-rows: 1

   * - use case
     - run
     - target
     - measured
   * - 1, stream reads in joint mode
     - JointStreamLineRate, 24 sectors at 6.25 dB with jitter of 0.05 bit
       periods, where the model averages 1.125 passes and 7.000 iterations
     - no stall after the first sector, at most 7,373 cycles a sector
     - 0 stall cycles, 7,372.8 input and 7,372.8 output cycles a sector
       (between sectors 3 and 23, which the model decodes alike), 7,410.0
       cycles a sector from the first to the last packet, 5,355 cycles from
       the last beat of the first sector to its packet, 426.3 cycles per
       iteration, every packet equal to the model
   * - 1, stream reads in joint mode
     - JointStream, 5 sectors at 6.25 dB without jitter, three of them with
       flagged stretches
     - as above
     - 0 stall cycles, 7,372.8 input and 7,372.8 output cycles a sector,
       every packet equal to the model

Use case 4 is a run of the reference models alone (see Accuracy) and has
no part in this testbench.

Grant after a freed slot
~~~~~~~~~~~~~~~~~~~~~~~~

The grant check and the tests of ``test_grant.py`` ran on the tree at
44646ad with seed 1 in the CI set (116 passed) and with seed 2 alone (7
passed), with random initial state, every bound checker and the macro
simulation models, through the runner with two jobs. The check measured 20
rises in the CI set, in SlotsFullInput, EarlyPushWaitingStart and the six
grant tests with a freed slot, and 18 in the grant tests with seed 2, and
``s_axis_tready`` rose 4 cycles after the last beat in every one. It rose 4
cycles after the RELEASE in GrantAfterHeldSlot with both seeds. In the
tests of a waiting start beat whose sector is discarded or aborted, the
input waited while a slot was freed, and the check left those seven cases
out because the beats are discarded.

Known failures
~~~~~~~~~~~~~~

``dv/tests/top/known_failures.txt`` lists the top-level tests that fail
because of the design, one a line with its reason. It lists none in this
tree.

Coverage
--------

``make coverage`` reports the line and branch coverage of the RTL from the
Verilator runs of ``make test``: the unit testbenches with the unit seeds and
the top-level CI set. Those builds have ``--coverage-line`` and
``--coverage-user`` on, and each simulation writes its own coverage file
with the checksums of the RTL it ran on. ``make coverage`` first runs the
tests whose data is missing or was taken on other RTL, then merges the files
with ``verilator_coverage``. A source location counts once, and it is
covered when any instance in any testbench reached it. Verilator counts the
lines of procedural code and, as branches, the arms of ``if``, ``case`` and
the conditional operator, so a file of instances and assignments alone
(``mt_top``) has no points.

The target is 90% of the lines and 90% of the branches of the RTL, and
every bin of the cover points above. The script exits with 1 when the
figures fall short of it, and with 2 when a test failed or has not run, a
simulation left no data, data comes from other RTL or a part of the report
is missing. Exclusions are listed in ``dv/cov/exclusions.txt``, one a line
with its reason, by line range or by function name. An exclusion that
matches no point, or that holds a point that was hit, fails the run.
``make coverage-report`` reports again on the data as it stands.

.. list-table::
   :header-rows: 1

   * - output in ``build/cov``
     - contents
   * - ``summary.txt``
     - figures by unit and by file, the testbenches, the exclusions, the
       cover points, the cover statements of the checkers and the ten
       largest uncovered blocks of each unit
   * - ``annotated``
     - every RTL file with the count of each point, lines under one hit
       marked with ``%``
   * - ``merged.dat``
     - every point of every simulation
   * - ``rtl.info``
     - the points of the RTL in lcov form

The constant functions of the RAM wrappers, of the syndrome check, of the
rebuild engine's CRC and of the encoder are excluded, because they run at elaboration only. So are the
default arms of state cases whose register is reset and only loaded with a
named state, and two range guards on slot-array reads.

The figures below come from ``make coverage`` on the results of ``.ci/run``
on a fresh clone of dff8a42, with every test passing, and the exclusions of this tree. The field tables of the outer code are packed constants read by
index, so they hold no line or branch of their own, and the model tests
check every entry.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
   * - common
     - 100.0% (70/70)
     - 93.2% (55/59)
   * - dec
     - 99.4% (660/664)
     - 99.2% (254/256)
   * - det
     - 96.8% (452/467)
     - 96.9% (185/191)
   * - enc
     - 100.0% (415/415)
     - 100.0% (203/203)
   * - lms
     - 99.0% (488/493)
     - 98.4% (189/192)
   * - oec
     - 100.0% (294/294)
     - 100.0% (141/141)
   * - out
     - 100.0% (418/418)
     - 99.4% (160/161)
   * - rec
     - 100.0% (38/38)
     - 95.5% (21/22)
   * - reg
     - 99.8% (662/663)
     - 99.7% (298/299)
   * - sbuf
     - 100.0% (153/153)
     - 100.0% (90/90)
   * - sched
     - 99.6% (472/474)
     - 96.6% (196/203)
   * - total
     - 99.3% (4122/4149)
     - 98.6% (1792/1817)

The branch of ``mt_ram_sp``'s flop array that reads the last word for an
address past a depth that is not a power of two was hit only by the flop
builds of the sample buffer and encoder testbenches, which no longer run in
CI.

Of the 171 bins of the plan's 41 cover points, 170 were hit. The bin of a
GOOD sector that trains while the model cannot tell whether a place is free
is reached only by the long set's streams and is listed in
``dv/cov/known_gaps.txt``. Two cover
statements of the checkers were not reached: a full pending queue in the
recovery unit and back-to-back start beats in the sample buffer.
