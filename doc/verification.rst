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
   * - reset monitor
     - restarts the model when ``rst_n`` falls
   * - scoreboard
     - the transaction model, fed by every monitor in cycle order
   * - watchdog
     - fails a test after 150,000 cycles without a transfer on either
       stream, naming the tags still expected

Every test starts from random initial state (``+verilator+rand+reset+2``)
and a reset, and ends by waiting for every expected packet and comparing
STATUS, IRQ_STATUS, every counter, every completion record and the ``irq``
pin with the model. The test fails on any mismatch and on any tag that was
expected and never left.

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
* that every tag leaves exactly once, and that no packet leaves for a tag
  that nothing expects,
* that an in-order packet starts only after every bound sector with an
  older sequence number has left,
* the PSLVERR of every access and the read data of every register that
  traffic does not change,
* STATUS, IRQ_STATUS, the counters and the records when the block is idle.

Where the interface specification leaves an outcome free, the model accepts
every allowed outcome within 16 cycles of the meeting requests: a push of a
tag whose packet has just left, a full queue that has just drained, an
abort that meets the binding of its tag (either row, with SECTORS counted
or not), and an abort that meets a completion or a packet (a status-only
ABORTED beat, a packet cut at its next beat, or the whole packet). A push
within 16 cycles of the start beat of its own sector is a fault of the
stimulus, and the model stops the test.

Tests
-----

Each test is one pyuvm test class in the top-level test module. The CI set
runs a few sectors per test. The long set (``TOP_SET=long``) runs more
sectors and more meeting offsets in the same tests.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - StreamLineRate
     - 4 sectors (24 in the long set) at 10 dB, line rate, no backpressure,
       completion mode
     - every packet against the model, no input stall after the first
       sector, output rate of at most 7,373 cycles a sector. The stall
       count, input and output cycles per sector and first-sector latency
       are reported.
     - R1, R12, use case 1
   * - MixedStatuses
     - in-order and completion jobs with 40 % backpressure, a sector with a
       valid codeword and a wrong CRC, a noise sector with hold-on-fail
       under caps of one pass and one iteration, RELEASE twice, abort of a
       held tag
     - MISCORRECTED and FAILED with the unsatisfied count, in-order
       delivery, push of a held tag rejected, second RELEASE rejected, held
       flag in the records, abort of a held tag sends no packet
     - R1, R3, R4, R7, R8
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
   * - AbortBinding
     - ABORT of tag 5 ending on the edge of its start beat and 3 edges
       after it (the long set adds one edge before, one after and six
       after), with tags 6 and 7 following, then tag 5 pushed again
     - one ABORTED packet, the rest of the sector discarded, 6 and 7 GOOD,
       tag 5 free again, no busy slot when idle
     - second review case 1, R6
   * - AbortStalledSector
     - tag 8 sends 2,000 beats and stops, ABORT of tag 8, then tag 9, then
       tag 8 again
     - ABORTED packet with no further input, later sectors GOOD
     - second review case 2, R7
   * - AbortQueuedReuse
     - job 7 queued and aborted, push of 7, a sector with tag 7, push of 7,
       a sector with tag 7, then the same with TAG_UNRESERVE on tag 12 and
       TAG_UNRESERVE of queued tag 13
     - slotless ABORTED packet, push rejected while reserved, the sector
       discarded without UNKNOWN, push then accepted and the next sector
       GOOD, TAG_UNRESERVE of a queued tag has no effect
     - second review case 3
   * - AbortStates
     - abort of a sector after its last beat while the next one arrives,
       abort of a packet in progress under 98 % backpressure, abort of a
       tag that has left and of a tag never used
     - ABORTED outcome allowed by the abort table, a cut packet ends with
       TLAST and status ABORTED, ABORT_UNKNOWN
     - R6
   * - ResetUnderTraffic
     - six sectors held in the slots by a closed output, reset with a
       seventh start beat waiting, an ID read and that start beat in the
       first cycle after reset, then a reset in mid-sector and new jobs
     - outputs low in reset and until the second edge after it, packets
       cut by reset dropped, no packet for any tag from before the reset,
       the start beat after reset discarded as unknown, later sectors GOOD
     - R5
   * - Registers
     - reset values, random writes, APPLY of both sets, writes to read-only
       and reads of write-only registers, unmapped and unaligned addresses,
       rejected push, unknown abort, RELEASE and RECOVER of free tags,
       IRQ_ENABLE, COUNT_CLEAR
     - read data, field masks, PSLVERR, IRQ_STATUS and the ``irq`` pin
     - R8

Not written yet:

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks
     - review cases
   * - RecoveryWindows
     - a sector with a 2,000-sample flagged thermal asperity that fails
       under hold-on-fail, RECOVER with raised caps and EW0 over the
       asperity, then a second RECOVER of the same held tag with EW1 only,
       and with both windows disabled, each under a new tag. Meanwhile new
       jobs run in the other slots.
     - each recovery job uses the windows and recovery set as they stand
       at its RECOVER write, the held tag is freed, a failed recovery is
       held again, and the recovered packet matches the model with the
       same windows
     - second review case 4, use case 5, R8 (RECOVER with a queued new tag)
   * - HardSectorInOrder
     - use case 2, one noise sector at the full caps among easy sectors, in
       in-order and completion mode
     - later sectors complete around the hard one, in-order sectors wait
       for it, and the input stalls only while six sectors are in flight
     - R4, R11
   * - Encoder
     - 200 payloads, payloads of wrong length and TKEEP
     - codeword against the model and H c = 0, ENC_ERROR
     - R13, use case 6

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
     - completion, in-order, slotless
   * - framing
     - good, short, long, extra start, no start, unknown tag, reserved tag,
       reset
   * - abort
     - queued, binding, arriving, processing, completed, packet, held, not
       in use
   * - abort outcome
     - status-only beat, cut packet, original packet
   * - push
     - accepted, rejected
   * - apply offset
     - start beat edge minus APPLY edge, -2 to 2
   * - register error
     - unmapped, write to read-only, read of write-only
   * - unreserve, release, hold
     - reserved and not reserved, held
   * - reset
     - slots full, in mid-sector
   * - after reset
     - APB access and start beat in the first cycle

Running
-------

``make top-test`` builds the top once in ``build/top`` and runs every test
of the CI set in its own simulator process, in parallel. ``TOP_SET=long``
runs the long set. The runner writes the merged cover points, the measured
figures and one log per test under ``build/top``.

Results
-------

The CI set was run on the first integrated top with seed 1, random initial
state and every bound checker, on 8 cores. The Verilator build took
557 seconds, and one simulator process ran 300 to 700 cycles a second.

.. list-table::
   :header-rows: 1

   * - test
     - result
   * - Registers
     - passed
   * - StreamLineRate, MixedStatuses, Framing, DuplicateTags,
       ApplyStraddle, AbortBinding, AbortStalledSector, AbortQueuedReuse,
       AbortStates, ResetUnderTraffic
     - failed. The first packets matched the model bit for bit, then the
       decoder checker reported pending-write bits set at the next load
       (the case of review finding R1), and no packet left afterwards until
       the watchdog stopped the test.
   * - HardSectorInOrder
     - not run (long set)

The figures of use case 1 (stalls after the first sector and cycles per
sector) were not obtained, because StreamLineRate stopped at its second
sector. The long set was not run.
