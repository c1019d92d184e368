Implementation
==============

The block is synthesized unit by unit at the slow corner, laid out block by
block with the decoder and the detector taken unit by unit, and its full
netlist is simulated at gate level. The figures that the requirements set
targets for are in the README's table of measured results.

Synthesis
---------

Every unit is synthesized on its own by ``make synth`` at the slow corner.
Slack is by the synthesis layout estimate, and synthesis sizes cells down
until it is nearly zero. No unit has a path from an input other than its
reset to an output. The decoder's four units and its queue are synthesized
on their own from the decoder's file list, so that a path from an input to
an output inside the decoder fails the check. mt_det_engine is synthesized
on its own from the detector's file list, because each of the 16 engines
sits behind its own clock gate and must meet the headroom rule by itself.

The design rule for layout is a headroom of at least 208 ps, a tenth of the
period, and ``make synth`` measures it in one of two ways. Where synthesis
reports the time that a build for speed would have to spare, that time is the
headroom and must reach 208 ps (``spare``). Where synthesis reports none, the
unit is synthesized a second time at a period of 1,875 ps (2,083 less 208),
with the constraints otherwise as in ``syn/constraints.sdc`` and the port
budgets unchanged at 625 ps (``tight run``). The tight run passes if it shows
no negative slack by the layout estimate and no path from an input to an
output. The layout estimate is the figure that judges every run at 2,083 ps
and the spare time of every other unit, so every unit is held to the same
timing. The constraints of a tight run are derived in the unit's build
folder, and a unit with neither figure fails.

Synthesis also times every run with an ideal clock and unbuffered wires. A
net that reaches a few dozen pins shows a delay of several hundred
picoseconds there, which layout removes with buffers. The worst and total
ideal-clock slack of each run, at 2,083 ps and in a tight run, stay in
``build/syn/summary.txt`` for reference, and ``make synth`` prints a miss on
them as a note without failing. ``build/syn/summary.txt`` names the way of
measuring the headroom in its column ``headroom_by``,
``build/syn/worst_paths.txt`` and ``build/syn/tight_paths.txt`` list the
worst paths by the estimate at 2,083 ps and in the tight runs, and
``build/syn/ideal_paths.txt`` groups the ideal-clock misses of every run.

Each unit was last synthesized at the commit that the table gives. The RTL
of a unit at that commit is that of this tree, except for two units at
8560456. mt_dec comes before code B, and mt_det before the last change of
the engines' clock enables. The netlists hold the platform's integrated
clock gate ``ICGx1_ASAP7_75t_R`` where the clock-gate wrapper places it
(``placed_cells.rpt``): once in mt_det_engine and 16 times in mt_det and in
mt_top. No unit holds any other barred cell.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - registers
     - macros
     - worst slack (ps)
     - ideal-clock worst / total slack (ps)
     - headroom (ps)
     - headroom by
     - commit
   * - mt_enc
     - 60,875
     - 7,144
     - 20
     - +10.3
     - +95.6 / 0
     - 938
     - spare
     - a3752cd
   * - mt_sbuf
     - 125,186
     - 31,201
     - 236
     - +46.8
     - -212.3 / -85,423.4
     - 933
     - spare
     - 30ebe69
   * - mt_lseq
     - 111,754
     - 22,947
     - 0
     - +0.6
     - +112.6 / 0
     - 945
     - spare
     - 386850e
   * - mt_shf
     - 46,769
     - 7,441
     - 97
     - +20.7
     - -27.0 / -217.5
     - 960
     - spare
     - 386850e
   * - mt_cnu
     - 174,327
     - 37,914
     - 36
     - +17.4
     - -256.6 / -297,908.2
     - 855
     - spare
     - 386850e
   * - mt_synd
     - 6,022
     - 748
     - 0
     - +295.8
     - +454.5 / 0
     - 1,035
     - spare
     - 386850e
   * - mt_dec_queue
     - 128
     - 36
     - 0
     - +1,134.6
     - +1,161.9 / 0
     - 1,192
     - spare
     - 8560456
   * - mt_dec
     - 299,885
     - 57,446
     - 133
     - +2.4
     - -333.5 / -149,427.4
     - 945
     - spare
     - 8560456
   * - mt_det_engine
     - 170,957
     - 34,421
     - 5
     - +9.0
     - +348.5 / 0
     - at least 208
     - tight run
     - 8560456
   * - mt_det
     - 2,801,338
     - 561,354
     - 80
     - +4.8
     - +114.6 / 0
     - at least 208
     - tight run
     - 8560456
   * - mt_rec
     - 44,871
     - 13,156
     - 0
     - +159.8
     - +30.7 / 0
     - 955
     - spare
     - 8560456
   * - mt_reg
     - 20,884
     - 4,967
     - 0
     - +21.0
     - -146.8 / -5,680.1
     - 906
     - spare
     - 65285fe
   * - mt_sched
     - 14,331
     - 3,642
     - 0
     - +54.3
     - +22.9 / 0
     - 884
     - spare
     - 9d66c55
   * - mt_out
     - 9,694
     - 2,611
     - 0
     - +390.1
     - +249.0 / 0
     - 1,013
     - spare
     - 9d66c55
   * - mt_oec
     - 27,819
     - 4,475
     - 48
     - +86.4
     - -787.3 / -675,056.3
     - 979
     - spare
     - cacc975
   * - mt_lms
     - 162,615
     - 27,428
     - 0
     - +2.6
     - -10.7 / -10.7
     - at least 208
     - tight run
     - cacc975

mt_det_engine, mt_det and mt_lms give no spare-time figure, and their tight
runs meet 1,875 ps by the estimate with no path from an input to an output:
mt_det_engine with +5.1 ps (171,096 cells) and mt_det with +9.7 ps
(2,806,746 cells) at 8560456, and mt_lms with +12.6 ps at cacc975. Every
other unit has 855 ps or more to spare, so every design keeps the 208 ps of
headroom. mt_lseq's worst path at the period is the extrinsic unload from
the read unit's column register into the write queue of the unload.

The full design at 9d66c55 synthesized to 3,522,050 cells, 702,195
registers and 517 macros in 20.0 minutes (both runs, on a machine shared
with simulations and layouts), with a peak of 14.1 GB. It has +1.8 ps by the
estimate at the period, from the first stage of mt_lms_path to a sum
register, and +2.8 ps in the tight run, from the shift register of a
detector distance unit to one of its distance registers. It has no path
from an input to an output.

Synthesis also prints a summary figure for the whole design, from a timing
of the whole with longer wires and less repair than the estimated paths that
``make synth`` judges (``tools/`` names both). At 9d66c55 that figure meets
the period with 67 ps and misses the tight run by 0 ps as it is rounded, on
the path from ``paddr`` to mt_reg's read data (``prdata``). At ce49f11 it
missed the period by 15 ps, on a path of mt_lms's update, and the tight run
by 74 ps, on the path from ``pwdata`` to mt_reg's decode of the write
(``write_kind_q``). In the layouts of mt_lms and mt_reg these paths meet,
and the blocks have +273.6 and +98.7 ps at WC.

The detector is built for the synthesis timing without a change of latency
or of any LLR bit (``make test-det``). Each LLR unit keeps its own copies of
the output scale and of the rounding term, and its scaling multiply is a sum
of rows that these copies mask. Each distance unit keeps its own copy of the
predictor sets and forms its products as masked rows, and each branch metric
unit keeps its own copy of the distance shifts. The restart selects of the
recursions have one copy for every six metric bits, and the ACS takes its
decision from a carry-save step and a prefix tree for the carry into the
sign, which synthesis otherwise builds as a ripple chain. mt_det_fetch looks
up its next access as its count moves. The copies in the distance units
carry no keep attribute, because with it the synthesis of mt_det outgrows
the 23 GB of the machine (it was stopped past 16.9 GB), where it otherwise
peaks at 11.7 GB.

The decoder's elastic channels cost 5,000 registers over release 1.0, most
of them the buffer of the finalized check state and of the shift commands.
In the decoder synthesized whole the second entries of those buffers fold
away, because their stops are constant, but in mt_cnu and mt_lseq
synthesized alone the stops are ports and the entries stay. The decoder
takes each code's table word apart and selects between the two last, from
the code bit registered at the go, so code B adds one select to the table
paths and no adder.

mt_lms has no macros, and its arrays (a queue of 252 bits, twelve decision
words in one array of 3,072 bits, sixteen sample words in one array of
3,584 bits a reader) stay under the memory limit of 4,096 bits as
flip-flops. mt_oec has four sums memories of 264 x 256 bits, one a context,
each tiled as twelve ``fakeregfile_128x64`` macros, and mt_enc two of
528 x 64 bits. mt_shf's magnitude store is 4,352 x 15 (15 layers) on the
same macro tiling as for code A, and its sign store is sized for 421
circulants.

Ideal-clock misses
~~~~~~~~~~~~~~~~~~

A group of ``build/syn/ideal_paths.txt`` counts as a wide net where the
stages that drive 16 pins or more take longer than the miss, so that the
path can meet once layout has buffered them, and as logic depth where it
misses even without those stages. A path that starts at an input is timed
from the input budget of 625 ps. The table gives the groups of mt_shf,
mt_cnu and mt_dec at 2,083 ps from the runs at 8560456, whose figures for
mt_shf and mt_cnu are those of 386850e. Each group is given with its worst
path, named by start and end with the bit indexes left out, the number of
endpoints and the cells after the start register or input. Groups of one
start and cause are given together.

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - start
     - end
     - endpoints
     - cells
     - cause
   * - mt_shf
     - -27.0
     - input ``seq_shift_data``
     - ``s3_post_q``
     - 23
     - 16
     - wide nets, five stages of 21 to 59 pins take 709 ps
   * - mt_cnu
     - -256.6
     - input ``seq_write_data``
     - ``raddr_in`` of the 36 macros of ``u_qbuf``
     - 108
     - 4
     - wide nets, two stages of 36 and 37 pins take 1,330 ps
   * - mt_cnu
     - -215.7
     - input ``seq_check_data``
     - ``s5_q_q`` and the data of ``u_qsign_eb``
     - 2,499
     - 31
     - logic depth, 92 ps on wide nets
   * - mt_cnu
     - -203.3
     - ``s5_pos_q``
     - ``final_state_q``, ``run_state_q`` and the data of
       ``u_state_eb``
     - 225
     - 7
     - wide nets, two stages of 29 and 37 pins take 1,577 ps
   * - mt_dec
     - -333.5
     - ``u_lseq.u_wr.post_waddr_q``
     - ``waddr_in`` of the 64 macros of ``u_shf.u_post``
     - 448
     - 1
     - wide net, one inverter drives each of the 7 low address bits to
       64 macro pins (2,234 ps)

The one logic-depth group is in mt_cnu synthesized alone. It forms q from
the posterior and the old check message in the cycle in which the check tag
arrives: the slot select of the old state, the position compare, the offset
subtract, the sign, the subtraction from the posterior through a ripple
carry of seven full adders, and the saturation. mt_cnu synthesized alone
gives that path the input budget of 625 ps. In mt_dec synthesized whole the
same logic starts at the register of ``u_lseq.u_rd.u_check_eb`` and meets
the ideal clock with 81.3 ps to spare.

The misses of mt_oec are wide nets that layout buffers: the decode of the
write word into the 264 written flags of each context (1,052 endpoints at a
fanout of 55 to 64), and the kill compare of the rebuild engine that selects
the read word of the written flags, whose two loaded stages take about
830 ps unbuffered. The groups of mt_sbuf, mt_reg and mt_lms at the commits
of the synthesis table are not broken down here.

The RTL keeps the following paths short, each of which misses the ideal
clock by logic depth when it is built the plain way.

.. list-table::
   :header-rows: 1

   * - unit
     - path
     - RTL
   * - mt_det
     - request valid of the load-request buffers ``u_srd_eb`` and
       ``u_lrd_eb``, from the kill input and the bank and block arithmetic
       of the fetch, to the load enable of about 100 data bits
     - the buffers load whenever an entry is free (``EAGER_LOAD`` of mt_eb)
   * - mt_reg
     - ``pwdata`` to ``prdata``, through the access error, which would
       include the push, RELEASE and RECOVER rejects that look up the written
       tag
     - the read data is decided without the write rejects
   * - mt_dec (mt_lseq)
     - reader count of ``u_lseq.u_rd``, from the circulant table lookup
       through the 144:1 pending select and the read issue to the counter
     - the circulant column is looked up one cycle ahead
       (``rd_next_col_q``)
   * - mt_sbuf
     - the head bank addresses of the detector compared with every older
       decoder entry, ending in the LLR macro addresses
     - the compare is kept in a clash table, and each address net, which
       drives 21 macros, is left to layout

Layout
------

``make pnr`` takes each block of ``syn/blocks.mk`` through synthesis with its
own parameters, the stock OpenROAD flow with the router named in ``tools/``
and the sign-off checks of ``syn/signoff.tcl``, then proves the routed
netlist equal to the RTL of the same parameters. Every block uses the one
flow configuration ``syn/config.mk`` and the constraints
``syn/constraints.sdc``. The decoder (about 300,000 cells) and the detector
(about 2.7 million) are laid out unit by unit. mt_det_engine is one of the
detector's 16 identical engines. mt_dec_queue is laid out at its largest
instance (1,611 bits by 3 stages, the LLR write queue of the sequencer) and
mt_det_delay at its largest (14 bits by 7 stages, in mt_det_llr). Every
other block is laid out at its shipped parameters, and no block was reduced.
A block passes with every net routed, no violation in the router's DRC
report, no negative setup or hold slack at the slow (WC) and fast (BC)
corners, and the equivalence proof. ``scripts/pnr_report.py`` checks every
block's reports and prints the table. The release list
(``PNR_ALL_BLOCKS``) holds every unit of the table but the two parents
mt_dec and mt_det, which ``make pnr-parents`` lays out and which do not
pass.

The decoder's own logic (the wiring of its four units and one OR of two
stops) and the detector's own logic (its sequencer, the engines'
configuration copies, its elastic buffers, and mt_det_fetch and mt_det_write,
which are laid out flat in it) are laid out as parents that place their units
as abstracts. ``PNR_PARENTS`` in ``syn/blocks.mk`` names the parents, and
``PNR_MACROS_<parent>`` the units that each one places: mt_lseq, mt_shf,
mt_cnu and mt_synd in mt_dec, and 16 instances of mt_det_engine in mt_det.
A unit routes its signals up to M7, and its abstract covers M1 to M7 whole,
so the parent can reach no supply pin below M7. The layout of a unit
therefore adds M7 straps to the platform's grid and makes them its supply
pins (``syn/pdn_unit.tcl``), and after sign-off the stock flow's abstract
step writes its LEF and a Liberty model of each corner. The parent's
synthesis keeps the units as black boxes, timed by their slow-corner models.
The parent's flow reads the LEF, the two models and the GDS of each unit, and
its grid (``syn/pdn_parent.tcl``) adds M7 and M8 straps. The M8 straps cross
the units and land on their M7 pins. The equivalence proof compares the
parent's routed netlist with its RTL, with the units as black boxes compared
at their pins. A copy of the decoder's synthesized netlist with two nets
swapped at the pins of a box failed that proof. A parent is laid out after
its units in the same build folder, by ``make pnr`` and then
``make pnr-parents``, and ``scripts/pnr_report.py`` fails a unit that has
left no abstract views.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - macros
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - result
     - commit
   * - mt_enc
     - 60,875
     - 20
     - +276.7 / +956.7
     - +58.1 / +7.1
     - passes
     - a3752cd
   * - mt_rec
     - 44,871
     - 0
     - +680.0 / +1,077.2
     - +65.1 / +20.1
     - passes
     - 9df6659
   * - mt_reg
     - 20,884
     - 0
     - +98.7 / +785.5
     - +59.3 / +16.8
     - passes
     - 65285fe
   * - mt_sched
     - 14,331
     - 0
     - +267.7 / +881.4
     - +53.5 / +20.3
     - passes
     - 9d66c55
   * - mt_out
     - 9,694
     - 0
     - +690.3 / +1,055.1
     - +50.3 / +16.2
     - passes
     - 9d66c55
   * - mt_sbuf
     - 125,186
     - 236
     - +1.1 / +670.8
     - +58.7 / +11.1
     - passes
     - b8b7aba
   * - mt_oec
     - 27,819
     - 48
     - +223.8 / +858.3
     - +55.2 / +17.2
     - passes
     - cacc975
   * - mt_lms
     - 162,615
     - 0
     - +273.6 / +913.8
     - +53.1 / +13.9
     - passes
     - cacc975
   * - mt_lseq
     - 111,754
     - 0
     - +163.9 / +841.7
     - +41.5 / +11.8
     - passes
     - 386850e
   * - mt_cnu
     - 174,327
     - 36
     - +6.7 / +724.8
     - +57.7 / +17.2
     - passes
     - 386850e
   * - mt_shf
     - 46,769
     - 97
     - +19.6 / +751.3
     - +59.6 / +9.7
     - passes
     - 386850e
   * - mt_synd
     - 6,022
     - 0
     - +619.1 / +1,035.0
     - +33.4 / +11.2
     - passes
     - 386850e
   * - mt_dec_queue
     - 30,753
     - 0
     - +922.1 / +1,145.9
     - +65.9 / +20.7
     - passes
     - 252a7a4
   * - mt_det_engine
     - 170,957
     - 5
     - +617.5 / +990.9
     - +27.3 / +7.1
     - passes
     - 892ce4f
   * - mt_det_fetch
     - 21,250
     - 0
     - +300.1 / +580.1
     - +37.2 / +17.9
     - passes
     - 2d189ff
   * - mt_det_write
     - 35,510
     - 0
     - +375.1 / +681.6
     - +31.7 / +13.7
     - passes
     - cf83ff1
   * - mt_det_llr
     - 7,603
     - 0
     - +366.6 / +725.9
     - +41.1 / +9.9
     - passes
     - 2d189ff
   * - mt_det_delay
     - 197
     - 0
     - +1,189.8 / +1,304.8
     - +37.1 / +15.9
     - passes
     - cf83ff1
   * - mt_dec
     - 5
     - 4
     - -920.5 at WC after the clock tree, 10,891 ends short
     - +1.1 at BC after the clock tree, none short
     - fails
     - 4285522
   * - mt_det
     - 71,545
     - 16
     - -2,124 at WC after the clock tree, 26,230 ends short
     - -1,552 at WC after the clock tree, 7,843 ends short
     - fails
     - a3d8eca

Each block was last laid out at the commit that the table gives, and its
RTL at that commit is that of this tree. The RTL of mt_det_engine differs
from 892ce4f's in one comment. The blocks other than mt_det use the elastic
buffer without its eager-load option, so their logic is the same as at the
commit named.

mt_sbuf's worst setup path at WC runs from the detector's LLR read request
(``det_lrd_req_data``) to a register of the clash table of its LLR array,
and 30 hold buffers make up most of its delay. mt_reg's worst path at WC
runs from the record input to a counter, mt_sched's from the command stream
to a slot's state, mt_out's from ``m_axis_tready`` to the buffer of the
rebuilt packets' beats, and mt_cnu's ends at its Q register. The slow-corner setup slack
of mt_sbuf (+1.1 ps) and mt_cnu (+6.7 ps) is thin, so a change of their
netlists can turn it negative. Synthesized alone, mt_det_fetch has 200 paths
from an input to an output and mt_det_write 4, which inside mt_det end in
elastic buffers, so mt_det has none.

mt_dec and mt_det do not pass. Their figures are from ``make pnr`` runs
that were stopped before sign-off, at the step named in the table. In mt_dec
each unit has its pins on all four edges, a track apart, where its own pin
placement put them, so some 13,300 nets between mt_shf and mt_cnu, and some
3,600 and 2,100 from mt_lseq to mt_shf and to mt_cnu, run round the units.
On a die of 1,281 um with a channel of 200 um between mt_shf and mt_cnu
(``syn/blocks/mt_dec.mk``), the worst path after the clock tree ran from an
output of mt_cnu round both units to an input of mt_shf, with 1,171 ps of
buffered wire where the two units left about 250 ps. Global routing still
had 3.2 million tracks of overflow after its third extra pass, where the run
was stopped after 15 minutes with a peak of 3.5 GB. The default 40% die
(786 um) with channels of 60 um is too small, because its routing estimate
after global placement stands at 2.35 times the supply in the worst 1% of
the die. The decoder can only pass once its units are laid out
again with the pins of each bus on the edge that faces the unit at its other
end.

mt_det lays out its own logic with mt_det_fetch and mt_det_write flat in it
(71,545 cells) and places its 16 engines, each 260 um square, with the macro
placer on a die of 1,655 um at the common 40% utilization. The placer
scattered the engines over the die. After placement the worst setup slack at
WC was -4,638 ps, on a path from the sequencer's period counter to an input
of an engine. The clock tree reached the flat registers
after as much as 1,581 ps and the clock pin of an engine after 862 ps. After
it, the worst setup slack at WC was -2,124 ps on the same kind of path, with
26,230 ends short, and hold was still short at 7,843 ends after the hold
repairs, the worst by -1,552 ps at the removal check of the reset from the
port rst_n and by -1,520 ps from a port input to a register of the parameter
copy. Global routing ended with 5,065 tracks of overflow, 0.5% of the die
above what detailed routing can fill, and the repair after it had reached
-1,503 ps when the run was stopped after 77 minutes. Its peak was 6.1 GB, in
the clock tree step. The detector can only pass with its engines placed by
hand in a compact array round its own logic, so that its clock tree and its
paths to the engines shrink, and with the engines' pins on the edges that face
that logic.

Port inputs reach their first register before the clock does, by the
insertion delay of the tree, so hold repair pads the inputs after the clock
tree (``syn/cts_hold.tcl``). The large units (``PNR_LARGE_UNITS``: mt_lseq,
mt_sbuf, mt_cnu, mt_shf and mt_det_engine) build their clock tree to a 30 ps
skew limit, and their hold repair may use the kit's delay cells. The
settings of one block are kept in ``syn/blocks/<block>.mk``:

- mt_sbuf places its 236 macros at full size inside a 30 um ring along the
  die edge, where its port registers and their hold cells sit, and takes its
  clock on M7 at the centre of the die. That pin cut the latest clock latency
  from 787 to about 500 ps. The parent must bring the clock down to M7 at the
  middle of the block. Its core runs at 40% utilization and a placement
  density of 0.40, so that the hold cells of the wider two-reader ports find
  room.
- mt_cnu runs on a 60% die, which shortens its tree, and lets the hold hook
  place delay cells first. mt_cnu, mt_shf and mt_sbuf repair their timing
  once more on the extracted wires after detailed routing, where the
  sign-off had found paths 10 to 27 ps worse than global routing had
  estimated. Without that repair mt_sbuf misses setup at WC by 54.4 ps
  (b8b7aba).
- The register files of mt_cnu, mt_shf and mt_det_engine have 24 nm pin
  stubs beside the macro's own supply straps. mt_cnu and mt_det_engine move
  each register file by at most 72 nm so that its pins lie between the M5
  tracks (``syn/regfile_pin_tracks.tcl``), and mt_shf blocks V4 over the pin
  columns during detailed routing.
- mt_shf keeps its macros 25 um inside the die edge, so that the routes from
  its 8,000 pins have room.
- mt_det_fetch runs at 20% utilization with pins on M4 to M7, because its
  10,000 pins did not fit the edge of a 40% die.
- mt_dec places its units by hand (``syn/mt_dec_unit_place.tcl``), each at
  a multiple of 0.192 um, a pitch common to the tracks of M4 to M7, because
  the macro placer could not align the pins of mt_cnu with the tracks. Its
  placement is neither timed nor spread for routing, since its own cells
  are port buffers.
- mt_det places its 16 engines with the macro placer, with a halo of 10 um.
- mt_enc and mt_oec place the pins of their register-file macros between
  the M5 tracks (``syn/regfile_pin_tracks.tcl``), without which the router
  leaves M4 faults at the pin edges of those macros. mt_enc repairs hold
  with a margin of 10 ps, because its fast-corner hold slack is otherwise
  negative (-2.7 ps at d47cb8b).

Clock gate of the engine
~~~~~~~~~~~~~~~~~~~~~~~~

mt_det_engine holds one integrated clock gate at its clock input
(ICGx1_ASAP7_75t_R, which mt_clk_gate places in the builds with macros), and
every register and macro of the engine runs on the gate's output. The
gate's enable is the input clock_en, driven by the engine's own enable
register in mt_det. The floorplan step marks every clock gate as fixed
(``syn/clock_gate_keep.tcl``), so that no later step resizes, copies or
rebuilds it. The clock tree is therefore built from the gate's output, the
gated clock is clk through the gate with no clock of its own, and the
routed netlist holds the same gate cell as the RTL, which the equivalence
proof compares as a cell. The constraints give clock_en the budget of a
register and its wire, as for a data input. Its checks are at the gate,
ahead of the tree, so unlike the data inputs it gains none of the tree's
insertion delay.

The sign-off (``syn/signoff.tcl``) reports the setup and hold checks of the
enable of every clock gate at both corners, in ``signoff_gating_WC.rpt``
and ``signoff_gating_BC.rpt``. ``syn/blocks.mk`` names the enable port of
each gated unit (``PNR_CLOCK_ENABLE_<unit>``), and ``scripts/pnr_report.py``
fails such a unit without a gate, with a gate that lacks either check at
either corner, with a negative slack on one, or without its idle power
figures, and it fails any other unit whose gates lack their checks. The
report prints the figures in a second table.

The idle power is taken from the power analysis of the routed engine at WC
on its extracted wires. The clock runs at 480 MHz, every other input holds
still, rst_n is released, and clock_en is held at 1 (gate open) or at 0
(gate closed). The enable is held both as a constant for timing and as the
duty of the port, because the power analysis propagates the duty through
the gate's latch but not the constant. The report fails the unit unless
the power with the gate closed is below that with it open.

.. list-table::
   :header-rows: 1

   * - mt_det_engine at 892ce4f
     - WC
     - BC
   * - setup slack of the gate's enable (ps)
     - +1,344.0
     - +1,380.9
   * - hold slack of the gate's enable (ps)
     - +27.3
     - +19.6
   * - idle power, gate open (clock running)
     - 34.87 mW
     - not taken
   * - idle power, gate closed
     - 0.95 mW
     - not taken

With the gate open, the registers take 14.35 mW, the register
files 13.56 mW and the clock tree with the gate 6.78 mW, with 0.93 mW of
leakage in all. With the gate closed, the 0.95 mW is leakage but for the
0.15 uW of the gate's own clock pin. For the 16 engines of the detector
this is 558 mW against 15.2 mW while the detector idles.

The enable's hold check is the worst hold check of the engine at WC. The
worst setup path at WC (+617.5 ps) runs from the register
backward_valid_q to the output empty_next, which gives the state of the
engine's valid bits after the coming edge and so is combinational from the
engine's registers. Synthesized alone, the engine has no path from an input
to an output. mt_det_llr has one, from in_valid to busy_next, and inside the
engine in_valid comes from a register.

Gate-level simulation
---------------------

The synthesized netlist of the full design is simulated in four states from
unknown values, with the platform's cell models and the macro simulation
models. Every flip-flop and latch drives its output 50 ps after its clock, and
no other cell has a delay. The delay is put into a copy of the platform's
sequential cell models that each run makes in its build folder, and the clock
gates of that copy, the integrated clock gate of the engines among them, keep
a zero-delay output. A register output therefore changes only after the gated
clock edges that the same clock edge produces, whatever order the simulator
picks within a time step.

``make gls-reset`` checks that ``s_axis_tready``, ``m_axis_tvalid``,
``m_axis_tlast``, ``m_axis_tuser``, ``pready``, ``pslverr``, ``irq``,
``s_axis_enc_tready``, ``m_axis_enc_tvalid`` and ``m_axis_enc_tlast`` are
known two cycles after reset and for 64 idle cycles after that.

``make gls-test`` runs ``dv/tests/gls/tb_gls_test.sv`` on the netlist. The
testbench reads ID, loads and applies a parameter set and reads it back,
pushes the jobs and sends five sectors at the full rate: two of code A in
reader-0 mode, one of code B pushed by JOB_PUSH_B, one of code A trained
with the adaptation on, and one of code A in joint mode after both
parameter blocks of the normal set are written, read back and applied. It
checks every packet beat by beat, with its length from the vectors, then
the status, interrupt, counter and record registers, against values that
the model writes before the run. The code-B packet must have 258 beats with
TUSER bit 15 and REC0 bit 25 set. The record of the trained sector must
show TRAINED with VERSION 0, LMS_STATUS must read VERSION 1 once its update
has landed, and the record of the joint-mode sector must show VERSION 1.
Any unknown bit on a compared output fails the test.

The netlist of the full design at 9d66c55, whose RTL is this tree's, passed
both. ``gls-test`` took 6.7 minutes with seed 1 and with seed 2
(``GLS_SEED=2``) on a machine shared with simulations, each in 38,038
cycles with 54 register reads and 1,314 beats checked, at a peak of
5.9 GB.
