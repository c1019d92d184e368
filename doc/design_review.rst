Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and later cases were found by a second reading of
the plan. Each row gives the failing case, its severity, the fix that the
design carries, and the test or run that covers it. The status column says
what the last run of that test showed, which for the simulation tests is
``.ci/run`` on the tree at dff8a42 and the long top-level set on a build of
the same RTL and checkers, whose RTL and tests are those of this tree.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 20 5

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - R1
     - A sector converges while the next iteration has already read blocks.
       Their pending-write bits are never cleared because the writes are
       dropped, and sweep reads also set bits. The next sector's first read
       of such a block stalls forever.
     - high, deadlock
     - A dropped write clears its bit, sweep reads set none, and the
       scoreboard is checked empty at every load by an assertion.
     - decoder cluster stream of converging, failing and swept sectors under LLR stalls (``test-dec``), scoreboard assertions in the decoder checker, top-level StreamLineRate
     - passes
   * - R2
     - On pass 2 and later, the right-edge warm-up of engine e reads a-priori
       values that engine e + 1 has already replaced with channel LLRs.
     - high, wrong LLRs
     - Each engine runs its right-edge warm-up first and holds the 16 state
       metrics until its last sub-window.
     - detector passes 2 and 3 with nonzero a-priori values, bit exact at every seam (``test-det``)
     - passes
   * - R3
     - The read-only sweep writes nothing, so relative shifts rotate a
       column's second and third reads wrongly and the parities and the
       unsatisfied count are wrong.
     - high, wrong status
     - A sweep shift per circulant in the code tables.
     - decoder failed sector with its unsatisfied count and a codeword reached exactly at the cap (``test-dec``), top-level HardSectorInOrder
     - passes
   * - R4
     - In in-order mode an easy sector completes ahead of a hard older one
       and blocks the queue that the hard one must enter.
     - high, deadlock
     - mt_out takes every completion into a per-slot table and starts each
       packet from the oldest eligible entry.
     - control-cluster in-order test with a slow sector (``test-ctl``), top-level HardSectorInOrder in both modes (long set)
     - passes
   * - R5
     - A sector without TLAST, a reset in mid-sector or an aborted queued job
       shifts the binding of every later sector to the wrong job.
     - high, wrong data marked good
     - Start bit in TUSER, tag on TID, binding by tag, explicit framing
       rules.
     - sample-buffer framing tests (``test-sbuf``), top-level Framing and ResetUnderTraffic, each followed by good sectors checked by tag
     - passes
   * - R6
     - A kill removes a completion token, so its tag never leaves, or a late
       kill cancels the next go of a reused slot.
     - high, lost tag, slot leak
     - Passive anti-token: every go and completion is answered once, a unit
       without the token drops the kill.
     - control-cluster aborts in every slot state and on the same cycle as each done, release and completion (``test-ctl``), top-level AbortStates
     - passes
   * - R7
     - An abort of a filling slot frees it while it is still written, and an
       abort of a held tag sends a second packet.
     - high, tag twice, slot reuse
     - Killed bit, a filling slot completes on its filled event, a held tag
       is released without a packet.
     - control-cluster abort tests (``test-ctl``), top-level AbortStalledSector and AbortStates
     - passes
   * - R8
     - A pushed tag that is held, or a recovery tag that is queued, gives two
       sectors one tag.
     - high, wrong data marked good
     - Reject any pushed or recovery tag that is in use.
     - control-cluster duplicate-tag and recovery-reject tests (``test-ctl``), top-level DuplicateTags
     - passes
   * - R9
     - A sector that starts between two parameter writes runs with half of
       an update.
     - medium, wrong result
     - Staging registers and one APPLY, shadows sampled at the start beat.
     - top-level ApplyStraddle and ApplyMidSector, control-cluster APPLY on the edge of a start
     - passes
   * - R10
     - The posterior memory takes a read and a write every cycle, which a
       one-port macro cannot give.
     - medium
     - 1R1W register-file macros for every memory read and written in one
       cycle.
     - synthesis of mt_dec with the register-file macros (``make synth``), cycles per iteration at the top level
     - met, 426.2 cycles
   * - R11
     - In in-order mode a hard sector at its caps fills the six slots and
       the input waits about one sector.
     - medium
     - None needed: backpressure is allowed with six slots full. The README
       sizing states the stall.
     - top-level HardSectorInOrder in in-order mode (long set)
     - input waits only with six slots busy
   * - R12
     - The decoder budget left out the detecting iteration and the
       extrinsic unload.
     - low
     - Budget per invocation corrected.
     - top-level StreamLineRate with 24 sectors (long set)
     - 7,372.9 cycles per sector
   * - R13
     - The encoder payload of 4,220 bytes is 527.5 beats of 64 bits.
     - low
     - 527 beats and a last beat with TKEEP 0x0F.
     - encoder length tests (``test-enc``), top-level Encoder
     - passes

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 20 5

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - S1
     - An abort that searched the job channel's output buffer removed a job
       already taken for a started sector, leaving a filling slot without a
       job or binding it to the next job.
     - high, wrong data marked good
     - Only jobs still in the queue are aborted as queued. Lookup answers
       and aborts share one ordered command stream to mt_sched, so an abort
       of a bound tag always follows its job and the filling rule completes
       it.
     - top-level AbortBinding, control-cluster abort racing the lookup of its tag
     - passes
   * - S2
     - An abort of a filling sector waited for the filled event, which never
       comes when the sample stream stops in mid-sector.
     - high, hang
     - mt_sched kills the slot in mt_sbuf, which ends the sector at once,
       returns the filled event and discards beats up to the next start beat.
     - top-level AbortStalledSector
     - passes
   * - S3
     - After an abort in the queue the tag looked free, so a new job with it
       bound the old sector still on its way.
     - high, wrong data marked good
     - A tag aborted in the queue stays reserved until a sector with it is
       discarded or firmware writes TAG_UNRESERVE.
     - top-level AbortQueuedReuse
     - passes
   * - S4
     - Erasure windows were live configuration, so a second recovery changed
       the windows of one in progress.
     - medium, wrong result
     - Windows are captured per job when RECOVER is accepted and travel with
       the slot.
     - control-cluster recovery windows (``test-ctl``), recovery unit with two jobs in flight (``test-rec``), top-level RecoveryTwoWindows
     - passes

Two readers
-----------

These cases concern the second reader and its joint detection.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 20 5

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - T1
     - A sector runs in joint mode, and firmware applies reader-0 mode after
       its start beat. The sector fails pass 1, and its pass 2 is dispatched
       after the APPLY. A shadow in mt_sched without the reader fields lets
       pass 2 read the live set and run in reader-0 mode. A recovery job
       whose active recovery set changes after RECOVER has the same fault.
     - medium, wrong result
     - Each slot's shadow, every detector go and the recovery job carry the
       mode, reader 1's target, predictors and DSHIFT, and each window's
       reader select, all captured at the start beat or at RECOVER.
     - top-level ModeApplyBetweenPasses, ApplyModeEdge and
       RecoveryReaderWindow
     - passes
   * - T2
     - A release 1.0 test reads ID and expects 0x4D540100, and another
       expects PSLVERR at formerly unmapped addresses that the new blocks
       now take.
     - low
     - ID keeps its value, and CAPS, a new read-only register at 0x010,
       reports two readers. The interface specification lists the
       addresses now taken (0x010, 0x12C, 0x200 to 0x27C), and only the
       probe of unmapped addresses follows the new map.
     - top-level ReaderRegisters, RegisterDecode and Registers on the new
       map, and every release 1.0 test in reader-0 mode
     - passes

Engine clock gates
------------------

These cases concern the clock gates of the idle detector engines.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 20 5

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - G1
     - A test starts with reset low and random register values, and the
       synchronized reset never falls, so asynchronous resets act only at a
       clock edge. An engine whose enable register and gate latch both start
       at 0 gets no gated edge during reset and keeps a random control state
       into its first pass.
     - high, wrong result in simulation
     - The enable registers reset to one, so every gate is open during
       reset, and they clear at the first idle edge after it.
     - top-level GateReset (seeds 1 to 3) and GateFirstGo, detector
       go_after_reset
     - passes
   * - G2
     - In the netlist test with zero-delay cells, an mt_det flip-flop output
       and an engine's gated clock change in the same time step, so an
       engine may capture its input a cycle early.
     - high, netlist test not trustworthy
     - The gated clock is formed by continuous assignment in the RTL, the
       netlist test gives the sequential cells a clock-to-output delay in a
       copy of their models made at run time, and every simulator reads a
       model of the gate cell.
     - make gls-test and make gls-reset with the gate cells, the clock-gate
       unit test in both simulators and both views
     - passes
   * - G3
     - A kill in mid-pass returns the detector to idle once its writes land.
       If the gates closed then, valid bits left in the branch-metric
       pipeline, the LLR delay line or a pending alpha-store write would
       come out at the first gated edges of the next pass, for another slot.
     - high, wrong result
     - An enable clears only when the detector is idle and its engine is
       empty, and an assertion holds every valid bit clear when a gate
       closes.
     - top-level GateKillStates and GateKillNextGo (gating on and off,
       compared), detector kill_then_go, assertion a_gate_closes_empty,
       mutant row M47
     - passes
   * - G4
     - The control bit takes a formerly unmapped address, so the probes of
       unmapped addresses fail.
     - low
     - CLOCK_CTRL is at 0x014, which the interface specification lists
       among the addresses taken since release 1.0, and only the probes of
       unmapped addresses follow the new map.
     - top-level GateRegister, Registers and ReaderRegisters on the new
       map, control-unit test_clock_ctrl
     - passes
   * - G5
     - A gate whose enable is stuck at one, or a control bit of inverted
       sense, gives identical results and passes every result check.
     - low
     - An assertion holds every gate closed while the detector is idle and
       the engine empty with gating on, and the stream tests fail if the
       gated share falls short of the idle-and-empty share.
     - assertion a_gate_closed_when_idle, top-level GateToggle,
       GateOffStream and the gated share of StreamLineRate, JointStream and
       JointStreamLineRate, mutant rows M46 and M47
     - passes
   * - G6
     - The gate at the root of an engine's clock tree sees the clock earlier
       than the enable register in mt_det, so the enable path is shorter
       than a cycle.
     - low
     - One kept enable register per engine drives its gate with no logic
       between them, and the engine layout checks the gate's enable.
     - make pnr of mt_det_engine with the clock-gating checks at both
       corners, make synth of mt_det and mt_det_engine
     - passes

Outer erasure code
------------------

These cases concern the track-level outer erasure code. The code's algebra
was worked numerically for G = 1, 2, 8 and 62 with E = 1 and 2, and
collection, rebuild, abort, reopening and the encoder's input were traced
across the units.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 20 5

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - O1
     - Index 3 of a group fails and is held. Firmware recovers it and also
       commands a rebuild of index 3. The re-decoded sector leaves GOOD
       before the rebuild reads the sums and is collected, so A = B = 0 and
       the rebuild leaves 4,220 zero bytes marked RECOVERED with a valid
       CRC. A duplicate GOOD member gives d_a plus the duplicate the same
       way.
     - high, wrong data with a good status
     - The context is frozen from the accepting edge to the rebuild's last
       read and collects nothing. A GOOD member that is not collected
       (duplicate, frozen, group not open, index out of range) leaves the
       sums unchanged and sets NOT_COLLECTED and MEMBER_DROP. A rebuild is
       rejected while a member packet is being collected into its context,
       which mt_oec shows one cycle before the packet's binding.
     - top-level OecHeldMembers, OecCollection and OecMeetings, the outer
       code's unit tests of the freeze, duplicates and commands around a
       first beat, checker assertions on the freeze
     - passes
   * - O2
     - Membership named a context number. Context 0 is reopened for another
       group while a member of the old group is held, and its deferred
       recovery comes out GOOD and is collected into the new group.
       Reopening mid-packet or with a smaller G + E does the same.
     - high, wrong data with a good status
     - A job names a 15-bit group number. An open binds a context to a
       group number, collection goes only to an open context with that
       number, and an open stops a collection in progress into its context,
       including beats in the read-modify-write pipeline.
     - top-level OecHeldMembers, OecMeetings and OecCollection, the outer
       code's unit test of opens at every offset around a packet
     - passes
   * - O3
     - G = 2, E = 1. While the second codeword leaves, the encoder has taken
       300 beats of the next group's first payload when it must encode the
       parity payload. The engine holds the partial payload's CRC and parity
       state, so it deadlocks or corrupts a codeword.
     - high, hang or corrupt codeword
     - mt_enc counts good payloads at its input and holds
       ``s_axis_enc_tready`` low from the TLAST of the G-th good payload
       until the last parity payload has entered the engine. Accumulation
       stays on the output side.
     - top-level WriteGroupHold and WriteGroups, encoder test_parity_holds_input
       and the checker of the input hold
     - passes
   * - O4
     - An ABORT of a rebuilt tag finds the tag in neither the job queue nor
       the slot table, so it reads as unknown and the rebuild leaves
       RECOVERED. During the packet, mt_out cuts it but mt_oec never learns,
       so it keeps a beat on its channel (hang) or starts the next rebuild
       with stale beats.
     - high, hang or corrupt packet
     - mt_reg holds the rebuild's tag and sends a kill by tag to mt_oec and
       mt_out. The rebuild answers it exactly once, mt_oec ends its stream
       with a marker beat, mt_out drains the stream and then signals the
       end, and mt_out keeps a kill that arrives before the completion.
     - top-level OecRebuildAbort, the outer code's unit tests of kills in
       every phase, the proof of the rebuild engine (``make formal``)
     - passes
   * - O5
     - The check pass and a collection, or a rebuild's reads and a trailing
       collection, compete for one read port shared by the contexts, so
       ``m_axis`` loses cycles against the stream target.
     - low
     - Each context has memories of its own, and a frozen context collects
       nothing, so the two never meet on a port.
     - top-level OecStream (long set), which counts the lost cycles of
       ``m_axis``
     - see the README
   * - O6
     - The mismatch target did not name E = 2, beats were numbered from 1,
       no counter rule covered the new statuses, a two-register bitmap read
       could tear, and a group-register write between two parity codewords
       dropped a group whose first parity had left.
     - low
     - The target names E = 2, beats are numbered 0 to 263, the interface
       gives counter rules and a consistent bitmap read, and a write after
       the G-th payload waits for the group's parity.
     - top-level OecMismatch, OecCollection, WriteGroupRegister and
       CounterWrap, the register unit tests of the bitmap latch
     - passes

Noise-predictor adaptation
--------------------------

These cases concern the adaptation of the noise predictors. They come from
the adaptation loop worked numerically as a delayed LMS, an event model of
the scheduler with one-, two- and three-pass sectors against the training
queue, and a trace of abort, enable, step and record timing across the
units.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 20 5

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - L1
     - From all-zero predictors at line rate, the update of sector 0 lands
       near cycle 22,300, after sectors 1 to 3 have started, so an update
       whose gradient is taken at the predictors its sector was detected
       with uses predictors two to four updates old. A loop with a delay of
       three keeps the error under 1 LSB only for gains of 0.075 to 0.285
       and is unstable near 0.4, while one power-of-two step must serve sets
       whose curvatures differ by 2:1 or more and noise levels that change
       in the tracking test.
     - high, convergence and tracking targets missed
     - A sector yields the exact sums r1, r2, S11, S12 and S22 of each set.
       mt_lms takes the gradient at its state as it stands when it makes the
       update, normalized per set by a power of two from the leading one of
       S11 + S22, and forms the next update only after the previous one's
       answer. The loop has no delay, and its gain hardly depends on the
       noise power.
     - model test_lms (statistics against a NumPy computation from samples
       and bits, update and publish), the model's convergence and tracking
       study, top-level LmsConvergence and LmsTracking from zero predictors
       at line rate in reader-0 and joint modes (long set)
     - passes
   * - L2
     - Completion mode. Sector A needs three passes, B two and C one. C, A
       and B leave within about 2,000 cycles of each other, and with one
       sector training at 8 bits a cycle and one waiting, B finds the queue
       full and does not train. An event model of the scheduler left a GOOD
       sector untrained in 81 of 200 runs of 24 sectors.
     - high, line-rate target missed
     - mt_lms takes 16 bits a cycle (2,112 cycles a sector), and the queue
       has three places. The same event model left no GOOD sector untrained
       in 200 runs.
     - top-level LmsStream and LmsJointStream (long set), which check that
       every GOOD sector trains, and LmsQueueFull, a GOOD sector released
       with the queue full
     - passes
   * - L3
     - Sector S with tag T leaves GOOD and trains. An ABORT of T in the
       window before T is free reaches mt_sched, sets the slot's killed bit
       and sends a kill that mt_out drops. The slot then enters training,
       and the done of mt_lms, taken as an answer for a killed slot,
       completes S again as ABORTED, a second packet with tag T. A packet
       cut by an ABORT after its completion said GOOD would also train if
       the decision used the completion's status.
     - high, duplicate packet and training on a cut packet
     - mt_out decides from the packet's final status. Entering TRAIN clears
       the killed bit, and a slot in TRAIN ignores kills and never
       completes, so an ABORT for a slot whose packet has left produces no
       packet. The interface specification states that firmware sees
       ABORT_UNKNOWN or nothing, and the slot-table proof covers TRAIN.
     - top-level LmsAbortAfterLast and LmsAbortCut, the slot-table proof
       with the training state (``make formal``)
     - passes
   * - L4
     - MU sampled when training starts depends on how long the previous
       training waited for the arrays. An update that lands only if its
       reader is enabled at landing has two outcomes for an enable toggled
       during training, and a quick disable and enable can reseed between
       the state update of mt_lms and the landing in mt_reg, parting the
       state from the active predictors. A dropped completion record loses
       TRAINED and the version.
     - medium, model cannot follow the block
     - The enables, MU and epoch are sampled at the last-beat edge and
       travel with the sector. Every write of LMS_CTRL starts an epoch, and
       mt_reg drops an update of an older epoch and answers it as dropped.
       mt_lms commits its state only on a landed answer, and answers and
       seeds reach it in edge order on one channel. The adaptation tests
       pop records so that none is dropped.
     - top-level LmsControlWrites and LmsMeetings (writes of LMS_CTRL during
       training and on the landing edge), bit for bit against the model in
       LmsReader0 and LmsJoint
     - passes

Code B
------

These cases concern the second code. They come from a trace of a 15-layer
code through the layer pipeline, a recount of the memories, beats and
budgets, and worked cases of firmware, measurement and accuracy.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 20 5

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - B1
     - The decoder took its check-state slot from the low bit of the
       layer's position, while the writer flips its slot after every layer.
       With 15 layers, position 14 and the next iteration's position 0 both
       take slot 0. The writer then waits on slot 1, position 1 stalls on a
       block that position 0 holds pending, and every code-B invocation of
       more than one iteration hangs, with the slot never freed and the
       stream stopped once six slots fill.
     - high, deadlock
     - The slot is a bit that flips at every layer issued and carries on
       across the iteration wrap, carried with the layer through read,
       prefetch, finalize, Q buffer and write. The decoder's checker asserts
       that consecutive layers take different slots, at issue and at
       finalize.
     - decoder testbench (code-B invocations of two to six iterations,
       kills at the end of position 14, in position 0 of the next iteration
       and in every later phase, mixed-code invocations back to back),
       top-level CodeBStream, MixedStream and MixedJointStream (long set)
     - passes
   * - B2
     - Use case 3 was measured as 12 times the cycles per layer. A code-B
       stream of 15 layers an iteration would read a true 430-cycle
       iteration as 344, and a regressed 590-cycle one as 472, which passes.
       A mixed stream blends layers of about 28 and 35 circulants.
     - medium, target unmeasured
     - The decoder counts layers and cycles apart for each code, and each
       code's iteration figure is its own layer count times its cycles per
       layer.
     - decoder testbench test_code_b_cycles_per_iteration (exact counts of
       both codes), the iteration figures of CodeBStream, MixedStream and
       MixedJointStream
     - passes
   * - B3
     - Code A's fixed point already fails 28% at the floating-point
       reference's 10% point, with the loss on offset min-sum. Code B's lower
       row weight changes little, so the use-case-4 rule will miss for code
       B too.
     - medium, target expected to miss
     - The target stays, and a miss is listed as a known issue with the
       first line of the loss breakdown for code B.
     - the code-B accuracy run (verification plan, Code B)
     - misses, 32.5%
   * - B4
     - The gain target placed each 10% point on a 0.25 dB grid, while the
       waterfall spans about 0.15 dB, so a true gain of 0.40 dB could read
       as 0.25 dB and fail.
     - medium, target misjudged
     - Each 10% point is placed as the accuracy calibration places it, on
       a fine grid with interpolation, with the same seeds for both codes.
       The 0.3 dB target stands.
     - the gain run (verification plan, Code B)
     - passes, 0.397 dB
   * - B5
     - A code register written before JOB_PUSH would make a push two
       writes. Firmware interrupted between them, whose handler pushes a job
       of the other code, binds a code-B sector to code A, which then runs
       to its caps and fails, holding later in-order sectors behind it.
     - medium, wrong decode under ordinary firmware
     - A second push register, JOB_PUSH_B, with JOB_PUSH's fields, pushes a
       code-B job in one write, and JOB_PUSH keeps code A.
     - top-level CodeBPushes (pushes of both codes interleaved) and
       CodeBRegisters (probes of the new address), the register testbench
     - passes

Queued aborts
-------------

These cases concern jobs aborted in the queue, on their way from the tag
bookkeeping of mt_reg to the slotless store of mt_out, and channel inputs
whose data can change during a retry. Q1 and Q2 were found in top-level
simulation, and Q3 in a reading of every channel input of the RTL that
followed them.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 25 20 5

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - Q1
     - With ``m_axis_tready`` low, 16 jobs fill the queue and the first 12
       are aborted. The output holds seven of their ABORTED packets, and the
       other five jobs keep their places, but STATUS counts each job out at
       its ABORT and shows 4 queued jobs. Of 12 new pushes the 8th is
       rejected as to a full queue while STATUS shows 11.
     - medium, push rejected while STATUS shows room
     - STATUS counts a job aborted in the queue until the queued-abort
       channel takes its tag and frees its place, so a push finds the queue
       full exactly when STATUS shows 16. The place is not freed at the
       ABORT, because TAG_UNRESERVE lets firmware abort queued jobs without
       end while ``m_axis`` is stalled, and no store holds every waiting
       packet.
     - top-level QueueRoomStatus, QueueRoomAfterAborts and
       AbortQueuedStalled, register unit test_status_counts_kept_places,
       ``a_job_count`` and ``a_push_full`` in the proof of the tag
       bookkeeping
     - passes
   * - Q2
     - With ``m_axis_tready`` high, 16 jobs fill the queue and are aborted
       from the last pushed to the first, one ABORT every 2 cycles, faster
       than the output takes the status-only packets. The queued-abort
       channel offers the lowest aborted place, chosen afresh in every
       cycle, so an ABORT of a lower place during a retry changes the tag on
       offer. Each tag still leaves once, because the buffer takes data only
       on a transfer.
     - low, channel protocol broken
     - The place on offer is locked from the first cycle of a retry until
       it transfers.
     - top-level QueuedAbortFlush, ``a_retry_holds_data`` at the input of
       the channel's buffer, register unit test_queued_abort_retry_holds
       and mutant M73, ``a_qab_in_retry`` and ``a_qab_retry`` in the proof
       of the tag bookkeeping
     - passes
   * - Q3
     - The same fault at other channel inputs. mt_sched offers the lowest
       slot with a kill pending, so with the sample buffer's kill channel
       stopped a kill of a lower slot changes the slot on offer. It offers
       the lowest slot with a completion pending, with its live status, so
       under a stop of the completion channel a lower slot can finish or
       the offered one turn ABORTED. mt_out drops the valid of a waiting
       hard-decision read when a kill or ABORT cuts its packet. The
       completion channel's stop is tied low in the block, so that case is
       reached only in the scheduler's testbench.
     - low, channel protocol broken
     - Each of these inputs is offered only while its buffer has room, so
       it never enters a retry. The buffer already took data only with
       room, and synthesis gives the same netlist as before.
     - scheduler unit test_kill_retry and test_cpl_retry, output unit
       test_read_retry_cut, with the buffer checker bound to every buffer
       of both testbenches
     - passes
