Implementation
==============

This document gives the synthesis, layout and gate-level results of the block
and the settings behind them. The measured results that the requirements set
targets for are in the README's table of measured results.

Synthesis
---------

Synthesis at the slow corner (``make synth``, one unit at a time) gives the
following. Slack is by the synthesis layout estimate, and synthesis sizes
cells down until it is nearly zero. No unit has a path from an input other
than its reset to an output. The decoder's four units and its queue are
synthesized on their own from the decoder's file list, so that a path from
an input to an output inside the decoder fails the check.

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

The units below were synthesized by ``make synth`` at 8560456, one unit at a
time. mt_det_engine is synthesized on its own from the detector's file list,
because each of the 16 engines sits behind its own clock gate and must meet
the headroom rule by itself. The netlists hold the platform's integrated clock
gate ``ICGx1_ASAP7_75t_R`` where the clock-gate wrapper places it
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
     - minutes
   * - mt_enc
     - 38,881
     - 4,975
     - 10
     - +19.7
     - +40.1 / 0
     - 891
     - spare
     - 0.1
   * - mt_sbuf
     - 112,477
     - 29,660
     - 236
     - +145.0
     - -147.0 / -18,947.0
     - 944
     - spare
     - 1.1
   * - mt_lseq
     - 108,460
     - 22,943
     - 0
     - +4.9
     - -9.7 / -12.9
     - 920
     - spare
     - 1.5
   * - mt_shf
     - 46,769
     - 7,441
     - 97
     - +20.7
     - -27.0 / -217.5
     - 960
     - spare
     - 0.2
   * - mt_cnu
     - 174,327
     - 37,914
     - 36
     - +17.4
     - -256.6 / -297,908.2
     - 855
     - spare
     - 0.6
   * - mt_synd
     - 5,942
     - 748
     - 0
     - +95.5
     - +442.7 / 0
     - 1,035
     - spare
     - 0.0
   * - mt_dec_queue
     - 128
     - 36
     - 0
     - +1,134.6
     - +1,161.9 / 0
     - 1,192
     - spare
     - 0.0
   * - mt_dec
     - 299,885
     - 57,446
     - 133
     - +2.4
     - -333.5 / -149,427.4
     - 945
     - spare
     - 3.5
   * - mt_det_engine
     - 170,957
     - 34,421
     - 5
     - +9.0
     - +348.5 / 0
     - at least 208
     - tight run
     - 1.9
   * - mt_det
     - 2,801,338
     - 561,354
     - 80
     - +4.8
     - +114.6 / 0
     - at least 208
     - tight run
     - 26.2
   * - mt_reg
     - 14,036
     - 3,338
     - 0
     - +34.7
     - -99.2 / -498.1
     - 567
     - spare
     - 0.1
   * - mt_sched
     - 12,602
     - 3,213
     - 0
     - +46.0
     - -7.6 / -22.6
     - 915
     - spare
     - 0.1
   * - mt_out
     - 6,543
     - 1,714
     - 0
     - +525.7
     - +498.5 / 0
     - 1,051
     - spare
     - 0.0
   * - mt_rec
     - 44,871
     - 13,156
     - 0
     - +159.8
     - +30.7 / 0
     - 955
     - spare
     - 0.1
   * - mt_top
     - 3,278,547
     - 663,616
     - 459
     - +50.0
     - -339.9 / -162,825.6
     - at least 208
     - tight run
     - 27.1

mt_det_engine, mt_det and mt_top give no spare-time figure, so each was
synthesized again at 1,875 ps. The tight runs give the following, with the
worst slack by the layout estimate and the ideal-clock figures at 1,875 ps.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - worst slack (ps)
     - ideal-clock worst / total slack (ps)
     - paths from an input to an output
     - minutes
   * - mt_det_engine
     - 171,096
     - +5.1
     - +115.5 / 0
     - 0
     - 1.0
   * - mt_det
     - 2,806,746
     - +9.7
     - +118.2 / 0
     - 0
     - 13.1
   * - mt_top
     - 3,295,761
     - +11.8
     - -547.9 / -365,455.8
     - 0
     - 12.5

Every design meets 2,083 ps by the estimate and has no path from an input
to an output. The twelve units with a spare-time figure have 567 ps
(mt_reg) to 1,192 ps, and the three tight runs meet 1,875 ps by the
estimate, so every design keeps the 208 ps of headroom. ``make synth`` of
the default list (``SYNTH_UNITS`` of the Makefile, with mt_det_engine)
passes at 8560456, whose RTL is that of 892ce4f. Each unit ran in a make
call of its own (``make synth SYNTH_UNITS=<unit>``), and the call over the
default list judged those results without running them again (``make -o``
with each unit's ``summary.tsv``). The synthesis took 62.7
minutes, 26.2 of them for mt_det and 27.1 for mt_top, with a peak of 11.7 GB
for mt_det and 14.0 GB for the tight run of mt_top.

The detector was reworked for the synthesis timing without a change of
latency or of any LLR bit (``make test-det``). Each LLR unit keeps its own copies of the
output scale and of the rounding term, and its scaling multiply is a sum of
rows that these copies mask. Each distance unit keeps its own copy of the
predictor sets and forms its products as masked rows, and each branch metric
unit keeps its own copy of the distance shifts. The restart selects of the
recursions have one copy for every six metric bits, and the ACS takes its
decision from a carry-save step and a prefix tree for the carry into the
sign, which synthesis otherwise builds as a ripple chain. mt_det_fetch looks
up its next access as its count moves. The copies in the distance units carry
no keep attribute. With it, synthesis of mt_det grew past 16.9 GB and was
stopped for lack of memory on the 23 GB machine, where it otherwise peaks at
11.7 GB.

The decoder's elastic channels cost 5,000 registers over release 1.0, most
of them the buffer of the finalized check state and of the shift commands.
In the decoder synthesized whole the second entries of those buffers fold
away, because their stops are constant, but in mt_cnu and mt_lseq
synthesized alone the stops are ports and the entries stay.

Ideal-clock misses
~~~~~~~~~~~~~~~~~~

Eight of the fifteen designs miss 2,083 ps on the ideal clock: mt_sbuf,
mt_lseq, mt_shf, mt_cnu, mt_dec, mt_reg, mt_sched and mt_top. mt_det and
mt_det_engine meet it with 114.6 ps and 348.5 ps to spare, and mt_enc,
mt_synd, mt_dec_queue, mt_out and mt_rec with 30.7 ps or more. The table
gives each group of ``build/syn/ideal_paths.txt`` at 2,083 ps with its worst
path, named by start and end with the bit indexes
left out, the number of endpoints and the cells after the start register or
input. A group counts as a wide net where the stages that drive 16 pins or
more take longer than the miss, so that the path can meet once layout has
buffered them, and as logic depth where it misses even without those stages.
Groups of one start and cause are given together. A path that starts at an
input is timed from the input budget of 625 ps.

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack (ps)
     - start
     - end
     - endpoints
     - cells
     - cause
   * - mt_sbuf
     - -147.0
     - ``u_in.u_queue.read_ptr_q``
     - the data of ``u_in.u_sev_eb``
     - 385
     - 8
     - wide net, each queue-head bit drives the sample macro write data
       and both entries of the event buffer (36 pins), three stages of
       28 to 435 pins take 1,362 ps
   * - mt_sbuf
     - -93.9
     - input ``det_lrd_req_data``
     - ``clash_q`` of ``u_llr``
     - 2
     - 19
     - wide net, one stage of 24 pins takes 203 ps
   * - mt_sbuf
     - -68.0
     - input ``dec_lwr_data``
     - ``clash_q`` of ``u_llr``
     - 7
     - 15
     - wide nets, two stages of 20 and 25 pins take 274 ps
   * - mt_lseq
     - -9.7
     - ``u_rd.st_col_q``
     - the data of the first stage of ``u_ul.u_lwr_queue``
     - 2
     - 32
     - wide nets, three stages of 31 to 66 pins take 472 ps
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
   * - mt_reg
     - -99.2
     - input ``sch_lkp_data``
     - ``u_rec.counter_q``
     - 5
     - 27
     - wide nets, two stages of 18 and 20 pins take 244 ps
   * - mt_reg
     - -76.9
     - input ``out_rec_valid``
     - ``u_rec.counter_q``
     - 5
     - 25
     - wide nets, two stages of 16 and 19 pins take 120 ps
   * - mt_reg
     - -21.3
     - input ``out_rec_data``
     - ``u_rec.counter_q``
     - 4
     - 35
     - wide net, one stage of 19 pins takes 96 ps
   * - mt_sched
     - -7.6
     - input ``reg_cmd_data``
     - ``state_q`` of the slots
     - 3
     - 21
     - wide nets, three stages of 21 to 24 pins take 505 ps
   * - mt_top
     - -339.9
     - ``u_dec.u_lseq.u_wr.post_waddr_q``
     - ``waddr_in`` of the 64 macros of ``u_dec.u_shf.u_post``
     - 448
     - 1
     - wide net, as in mt_dec (2,241 ps)
   * - mt_top
     - -186.8
     - input ``paddr``
     - ``u_reg.prdata``
     - 9
     - 20
     - wide nets, four stages of 20 to 27 pins take 486 ps
   * - mt_top
     - -146.6
     - ``u_dec.u_lseq.u_rd.rd_k_q``
     - ``u_dec.u_lseq.u_rd.rd_next_col_q``
     - 8
     - 15
     - wide nets, five stages of 26 to 79 pins take 1,456 ps
   * - mt_top
     - -139.7
     - ``u_sbuf.u_in.u_queue.read_ptr_q``
     - the data of ``u_sbuf.u_in.u_sev_eb``
     - 135
     - 8
     - wide net, as in mt_sbuf, three stages of 35 to 237 pins take
       1,379 ps
   * - mt_top
     - -0.6
     - input ``pwdata``
     - ``u_reg.write_kind_q``
     - 1
     - 13
     - wide nets, four stages of 17 to 55 pins take 831 ps

Every group but one is a wide net, and none of them was changed in the RTL.
The one logic-depth group is in mt_cnu synthesized alone. It forms q from the
posterior and the old check message in the cycle in which the check tag
arrives: the slot select of the old state, the position compare, the offset
subtract, the sign, the subtraction from the posterior through a ripple carry
of seven full adders, and the saturation. mt_cnu synthesized alone gives that
path the input budget of 625 ps. In mt_dec synthesized whole the same logic
starts at the register of ``u_lseq.u_rd.u_check_eb`` and meets the ideal clock
with 81.3 ps to spare, and in mt_top none of its endpoints misses. It was not
changed.

The groups of mt_sbuf that end at the clash table and those of mt_reg that
end at the record counters start at inputs, behind the input budget, and are
15 to 35 cells deep. In mt_top none of those endpoints misses. In mt_top the register block's ``paddr`` and
``pwdata`` are ports of the full design and keep their input budget. The
group of ``rd_next_col_q``, the register of the circulant column looked up one
cycle ahead, misses in mt_top only. In mt_dec synthesized whole it meets.

Earlier synthesis runs of the RTL showed the following misses, which the RTL
now avoids. None of them appears in the runs above.

.. list-table::
   :header-rows: 1

   * - unit
     - path
     - cause
     - change
   * - mt_det
     - request valid of the load-request buffers ``u_srd_eb`` and
       ``u_lrd_eb``, from the kill input and the bank and block arithmetic
       of the fetch, to the load enable of about 100 data bits
     - logic depth
     - the buffers load whenever an entry is free (``EAGER_LOAD`` of mt_eb)
   * - mt_reg
     - ``pwdata`` to ``prdata``, through the access error, which included
       the push, RELEASE and RECOVER rejects that look up the written tag
     - logic depth
     - the read data is decided without the write rejects
   * - mt_dec (mt_lseq)
     - reader count of ``u_lseq.u_rd``, from the circulant table lookup
       through the 144:1 pending select and the read issue to the counter
       (-176.7 ps and 27 cells at f61bbbc, where the rule above counted it
       as wide nets, because its stages of 19 to 33 pins took 980 ps)
     - logic depth
     - the circulant column is looked up one cycle ahead
       (``rd_next_col_q``)
   * - mt_sbuf
     - the head bank addresses of the detector compared with every older
       decoder entry, ending in the LLR macro addresses
     - logic depth ending in a wide net
     - the compare is kept in a clash table. Each address net drives 21
       macros and is left to layout, and none of them misses now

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
     - 38,881
     - 10
     - +290.2 / +1,020.0
     - +57.7 / +15.7
     - passes
     - b8b57e6
   * - mt_rec
     - 44,871
     - 0
     - +680.0 / +1,077.2
     - +65.1 / +20.1
     - passes
     - 9df6659
   * - mt_reg
     - 14,036
     - 0
     - +140.9 / +537.4
     - +71.6 / +27.0
     - passes
     - 2d189ff
   * - mt_sched
     - 12,602
     - 0
     - +396.8 / +943.8
     - +60.3 / +20.2
     - passes
     - 0dd326b
   * - mt_out
     - 6,543
     - 0
     - +887.3 / +1,170.3
     - +50.9 / +15.0
     - passes
     - dd58272
   * - mt_sbuf
     - 112,477
     - 236
     - +2.3 / +774.0
     - +61.1 / +19.3
     - passes
     - ec514fa
   * - mt_lseq
     - 108,460
     - 0
     - +136.3 / +851.1
     - +42.1 / +12.2
     - passes
     - ec514fa
   * - mt_cnu
     - 174,327
     - 36
     - +6.7 / +724.8
     - +57.7 / +17.2
     - passes
     - 03439ad
   * - mt_shf
     - 46,769
     - 97
     - +19.6 / +751.3
     - +59.6 / +9.7
     - passes
     - c40b4ac
   * - mt_synd
     - 5,942
     - 0
     - +644.6 / +1,046.5
     - +33.3 / +12.0
     - passes
     - 03439ad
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

The detector's units were laid out again for the RTL of 892ce4f, which
puts each engine behind its own clock gate. mt_det_engine ran at 892ce4f,
with its clock gate, its empty flags and the copies of the distance shifts
of f9f3902. mt_det_llr, which now tells the engine whether its pipeline is
busy, mt_det_fetch, whose next access is looked up ahead since 2d418ee, and
mt_reg, which holds the new CLOCK_CTRL register, ran at 2d189ff, and mt_sbuf
and mt_lseq, changed for synthesis timing, at ec514fa. The RTL of each of
these units is the same at 892ce4f as at the commit that it ran at, and
so is that of the current tree, whose mt_det_engine differs from 892ce4f's
in one comment.
mt_det_write and mt_det_delay were not laid out again. Their modules are
unchanged since cf83ff1, they read none of the definitions changed since
then (the second reader's fields), and the largest delay line is still 14
bits by 7 stages. The other blocks use the elastic buffer, whose new
eager-load option only mt_det sets, so their logic is unchanged from the
commit named.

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
was stopped after 15 minutes with a peak of 3.5 GB. A first run on the
default 40% die (786 um) with channels of 60 um was stopped in global
placement, where the routing estimate stood at 2.35 times the supply in the
worst 1% of the die. The decoder can only pass once its units are laid out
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
  estimated. The first layout of the two-reader mt_sbuf missed setup at WC
  by 17.4 ps without that repair.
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

The slow-corner setup slack of mt_sbuf (+2.3 ps) and mt_cnu (+6.7 ps) is
thin, so a change of their netlists can turn it negative. The worst path of
mt_sbuf at ec514fa runs from the decoder's LLR write data to the new clash
table of its LLR array. At 0dd326b, before that table, mt_sbuf had +7.0 ps.
The units of the two parents were laid out again with their M7 supply
straps, which took routing tracks from M7 and the slow-corner setup slack of
mt_shf from +99.7 to +19.6 ps and that of mt_lseq from +138.8 to +105.1 ps.
mt_lseq ran again at ec514fa, whose read unit looks up its circulant column
a cycle ahead, and reached +136.3 ps. mt_cnu and mt_synd ran on 03439ad with
the flow settings of c40b4ac, which changed no RTL. The RTL of every block
is unchanged from the commit named to the current tree. mt_enc and mt_out
were not laid out again, because neither their RTL nor the definitions they
use changed. Synthesized alone, mt_det_fetch has 200 paths from an input to
an output and mt_det_write 4, which inside mt_det end in elastic buffers, so
mt_det has none. On two threads, mt_synd took 4.0 minutes with a peak of 0.4
GB, mt_shf 35.3 minutes and 4.1 GB and mt_cnu 40.6 minutes and 3.6 GB, each
with its abstract views, and every block not named here 1 to 31 minutes. The
runs at ec514fa, 2d189ff and 892ce4f shared the machine with other jobs: on
two threads mt_sbuf took 83.9 minutes and mt_lseq 73.0 (30.7 at 03439ad),
and mt_det_engine took 38.5 minutes on three.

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

Outer erasure code units
------------------------

The units that the outer erasure code added or changed were synthesized and
laid out again with the settings above, at commits whose RTL is that of this
tree. mt_oec has four sums memories of 264 x 256 bits, one a context, each
tiled as twelve ``fakeregfile_128x64`` macros, and mt_enc two of 528 x 64
bits. Both take the pin-track script of the register-file macros
(``syn/blocks/mt_oec.mk``, ``syn/blocks/mt_enc.mk``) and otherwise the
default die.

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
     - 45,915
     - 6,347
     - 20
     - +33.1
     - +100.5 / 0
     - 949
     - spare
     - d47cb8b
   * - mt_oec
     - 28,193
     - 4,465
     - 48
     - +61.2
     - -782.8 / -687,444.0
     - 989
     - spare
     - d47cb8b
   * - mt_out
     - 8,712
     - 2,379
     - 0
     - +379.5
     - +206.8 / 0
     - 1,019
     - spare
     - eb5c1cb
   * - mt_reg
     - 17,611
     - 4,090
     - 0
     - +21.0
     - -137.8 / -2,939.4
     - 522
     - spare
     - eb5c1cb
   * - mt_top
     - 3,322,425
     - 670,863
     - 517
     - +0.4
     - -836.0 / -919,154.2
     - at least 208 (tight run +40.2 with 3,347,501 cells)
     - tight run
     - 2319bee, whose RTL differs from this tree's only in the form of
       the field tables, case statements there and packed constants here

The ideal-clock misses of mt_oec are wide nets that layout buffers: the
decode of the write word into the 264 written flags of each context
(1,052 endpoints at a fanout of 55 to 64), and the kill compare of the
rebuild engine that selects the read word of the written flags, whose two
loaded stages take about 830 ps unbuffered and which has +248.7 ps at WC in
the routed block. mt_reg's are the record-counter paths behind the input
budget that the known issues of the README name. mt_top took 35.6 minutes
and 13.7 GB, with the detector engine's distance unit its worst path at the
period.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - macros
     - die (um)
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - unrouted nets, DRC
     - equivalence
     - commit
   * - mt_enc
     - 45,915
     - 20
     - default
     - +359.2 / +947.3
     - +54.0 / +5.8
     - 0, 0
     - proved
     - ca1f36a
   * - mt_oec
     - 28,193
     - 48
     - 213.3
     - +245.6 / +870.7
     - +59.7 / +21.2
     - 0, 0
     - proved, macros at their pins
     - d47cb8b
   * - mt_out
     - 8,712
     - 0
     - 61.4
     - +760.0 / +1,106.9
     - +65.7 / +15.8
     - 0, 0
     - proved
     - eb5c1cb
   * - mt_reg
     - 17,611
     - 0
     - 86.8
     - +178.4 / +679.9
     - +67.3 / +25.6
     - 0, 0
     - proved
     - eb5c1cb

mt_enc's first layout failed with 1,436 M4 faults at the pin edges of its
register-file macros, which the pin-track script cleared. At d47cb8b its
fast-corner hold slack came out at -2.7 ps, and a hold margin of 10 ps in
``syn/blocks/mt_enc.mk`` gave +5.8 ps in the layout above. mt_out and mt_reg
do not read the field tables, so their layouts at eb5c1cb hold for this
tree's RTL.

Adaptation units
----------------

mt_lms and the units that the noise-predictor adaptation changed (mt_sbuf,
mt_sched, mt_out and mt_reg) were synthesized and laid out with the settings
above at 301110e, and mt_lms's RTL is that of this tree. mt_lms has
no macros, and its arrays (a queue of 252 bits, twelve decision words in one
array of 3,072 bits, sixteen sample words in one array of 3,584 bits a reader)
stay under the memory limit of 4,096 bits as flip-flops. mt_lms gives no
spare time, so its tight run judges it.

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
   * - mt_lms
     - 162,431
     - 27,422
     - 0
     - +2.6
     - -44.6 / -260.8
     - at least 208 (tight run +8.1 with 163,200 cells)
     - tight run
   * - mt_sbuf
     - 124,621
     - 31,171
     - 236
     - +45.8
     - -168.8 / -18,535.4
     - 933
     - spare
   * - mt_sched
     - 14,177
     - 3,612
     - 0
     - +4.5
     - -48.8 / -141.3
     - 862
     - spare
   * - mt_out
     - 9,250
     - 2,542
     - 0
     - +451.0
     - +385.7 / 0
     - 1,011
     - spare
   * - mt_reg
     - 19,751
     - 4,604
     - 0
     - +15.5
     - -132.7 / -2,162.2
     - 522
     - spare

mt_lms's worst path at the period is the accumulation of a set's sums in
mt_lms_path, and in the tight run the multiplier of the update. mt_sched's
is the ABORT command to a slot's next state, which the training state
deepens by one select. mt_reg's worst path is the read multiplexer from
``paddr`` to ``prdata``, which the two new registers lengthen.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - macros
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - unrouted nets, DRC
     - equivalence
     - minutes
   * - mt_lms
     - 162,431
     - 0
     - +248.4 / +884.9
     - +54.8 / +18.6
     - 0, 0
     - proved
     - 6.1
   * - mt_sbuf
     - 124,621
     - 236
     - +3.7 / +737.4
     - +50.5 / +17.9
     - 0, 0
     - proved, macros at their pins
     - 13.8
   * - mt_sched
     - 14,177
     - 0
     - +321.7 / +908.6
     - +64.1 / +20.8
     - 0, 0
     - proved
     - 2.2
   * - mt_out
     - 9,250
     - 0
     - +854.6 / +1,160.0
     - +59.4 / +19.2
     - 0, 0
     - proved
     - 1.7
   * - mt_reg
     - 19,751
     - 0
     - +133.5 / +521.5
     - +69.7 / +24.3
     - 0, 0
     - proved
     - 2.4

Every block passed at its first layout on the default settings. mt_sbuf's
worst setup path at WC runs from the detector's read request to the read
register of a sample bank, about nine cells with a chain of hold buffers, as
in its earlier layouts. mt_lms's runs through the multiplier of the update.

The full design at 301110e, with mt_lms, synthesized to 3,496,181 cells and
517 macros with +1.8 ps by the estimate at the period, and its tight run
missed by 24.2 ps on one path, from the reset synchronizer's last stage to
``pready`` through one inverter on the synchronized reset's net. ``pready``
now comes from a register of its own that samples that stage and drives
nothing else.
At 3150421 the full design synthesized to
3,494,070 cells, 700,830 registers and 517 macros in 13.7 minutes, with
+1.8 ps by the estimate at the period and +3.6 ps in the tight run
(3,519,063 cells), and no path from an input to an output. Its worst path
in the tight run is in the decoder's layer sequencer.

Synthesis also prints a summary figure for the whole design, from a timing
of the whole with longer wires and less repair than the estimated paths that
``make synth`` judges (``tools/README.rst`` names both). At 3150421 that
figure meets the period with 54 ps to spare and misses the tight run by
76 ps, on the path from ``paddr`` to mt_reg's read data. At 301110e it had
missed the period by 19 ps on the same path and the tight run by 71 ps on
the update's multiplier in mt_lms (17 ps for mt_lms alone in its tight
run). Both paths met in the layouts of their blocks, with +133.5 ps
(mt_reg) and +248.4 ps (mt_lms) at WC.

Code B units
------------

The units that code B changed were synthesized and laid out with the
settings above, the decoder's units at 386850e and the control and output
units at cacc975, and mt_enc at a3752cd. The RTL of the decoder's units,
mt_enc, mt_oec and mt_lms is that of this tree, and mt_reg, mt_sched and
mt_out were laid out again after the abort and binding repairs (see Abort
and binding repairs). mt_shf's magnitude store is 4,352 x 15
(15 layers), still on the same macro tiling, and its sign store is sized for
421 circulants as before. mt_cnu's Q buffer and mt_lms's arrays keep their
sizes. Every unit has at least 208 ps to spare except mt_lms, whose tight
run judges it.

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
   * - mt_lseq
     - 111,754
     - 22,947
     - 0
     - +0.6
     - +112.6 / 0
     - 945
     - spare
   * - mt_shf
     - 46,769
     - 7,441
     - 97
     - +20.7
     - -27.0 / -217.5
     - 960
     - spare
   * - mt_cnu
     - 174,327
     - 37,914
     - 36
     - +17.4
     - -256.6 / -297,908.2
     - 855
     - spare
   * - mt_synd
     - 6,022
     - 748
     - 0
     - +295.8
     - +454.5 / 0
     - 1,035
     - spare
   * - mt_enc
     - 60,875
     - 7,144
     - 20
     - +10.3
     - +95.6 / 0
     - 938
     - spare
   * - mt_reg
     - 19,734
     - 4,659
     - 0
     - +59.5
     - -96.2 / -1,055.9
     - 521
     - spare
   * - mt_sched
     - 14,306
     - 3,642
     - 0
     - +137.3
     - +13.7 / 0
     - 889
     - spare
   * - mt_out
     - 9,272
     - 2,560
     - 0
     - +402.9
     - +274.4 / 0
     - 1,011
     - spare
   * - mt_oec
     - 27,819
     - 4,475
     - 48
     - +86.4
     - -787.3 / -675,056.3
     - 979
     - spare
   * - mt_lms
     - 162,615
     - 27,428
     - 0
     - +2.6
     - -10.7 / -10.7
     - at least 208 (tight run +12.6)
     - tight run

mt_lseq's worst path is the extrinsic unload from the read unit's column
register into the write queue of the unload, whose logic code B did not
change. The decoder takes each code's table word apart and selects between
the two last, from the code bit registered at the go, so the code adds one
select to the table paths and no adder. mt_reg's read multiplexer from
``paddr`` to ``prdata`` meets the ideal clock with 77.6 ps to spare. The
ideal-clock misses of mt_shf, mt_cnu, mt_oec and mt_lms are those of their
earlier figures, on wide nets and on the update's multiplier.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - macros
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - unrouted nets, DRC
     - equivalence
     - minutes
   * - mt_lseq
     - 111,754
     - 0
     - +163.9 / +841.7
     - +41.5 / +11.8
     - 0, 0
     - proved
     - 11.3
   * - mt_shf
     - 46,769
     - 97
     - +19.6 / +751.3
     - +59.6 / +9.7
     - 0, 0
     - proved, macros at their pins
     - 12.4
   * - mt_cnu
     - 174,327
     - 36
     - +6.7 / +724.8
     - +57.7 / +17.2
     - 0, 0
     - proved, macros at their pins
     - 13.6
   * - mt_synd
     - 6,022
     - 0
     - +619.1 / +1,035.0
     - +33.4 / +11.2
     - 0, 0
     - proved
     - 1.2
   * - mt_enc
     - 60,875
     - 20
     - +276.7 / +956.7
     - +58.1 / +7.1
     - 0, 0
     - proved
     - 3.2
   * - mt_reg
     - 19,734
     - 0
     - +223.9 / +679.3
     - +65.4 / +20.4
     - 0, 0
     - proved
     - 2.8
   * - mt_sched
     - 14,306
     - 0
     - +344.6 / +918.9
     - +61.7 / +19.2
     - 0, 0
     - proved
     - 2.2
   * - mt_out
     - 9,272
     - 0
     - +797.9 / +1,124.6
     - +62.9 / +17.3
     - 0, 0
     - proved
     - 1.9
   * - mt_oec
     - 27,819
     - 48
     - +223.8 / +858.3
     - +55.2 / +17.2
     - 0, 0
     - proved, macros at their pins
     - 4.3
   * - mt_lms
     - 162,615
     - 0
     - +273.6 / +913.8
     - +53.1 / +13.9
     - 0, 0
     - proved
     - 12.0

Every block passed at its first layout on the default settings, two blocks at
a time on three threads each while other runs shared the machine, so the
minutes are long. mt_cnu's worst setup path at WC ends at its Q register, as
in its earlier layouts. mt_sbuf, mt_rec and the detector's units did not
change.

The full design at cacc975, with code B, synthesized to
3,523,989 cells, 701,818 registers and 517 macros in 19.2 minutes (both
runs), with +1.8 ps by the estimate at the period, from the first stage of
mt_lms's path to a sum register, and +32.7 ps in the tight run (3,539,189
cells), and no path from an input to an output. Synthesis's summary figure
meets the period with 28 ps and misses the tight run by 96 ps on the path
from ``pwdata`` to mt_reg's decode of the write. By the estimate the worst
path of the register bus at the period is ``pwdata`` to the rebuild command
register of mt_reg_oec, with +236.8 ps, and in the tight run ``paddr`` to
``prdata`` has +128.0 ps.

Abort and binding repairs
-------------------------

The output abort changed mt_reg, mt_out and mt_sched, the binding of a
sector at its accepted start beat changed mt_sbuf and mt_reg, and the reset
synchronizer's ready register changed mt_reg and mt_top. These units were
synthesized and laid out again with the settings above. mt_reg was
synthesized and laid out at a220e3c, and mt_out synthesized there. mt_sbuf
and mt_sched were synthesized at 30ebe69, and mt_sbuf, mt_sched and mt_out
laid out at b8b7aba. The RTL of each unit at its commit is that of this
tree.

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
   * - mt_sbuf
     - 125,186
     - 31,201
     - 236
     - +46.8
     - -212.3 / -85,423.4
     - 933
     - spare
   * - mt_reg
     - 20,992
     - 4,962
     - 0
     - +48.7
     - -92.3 / -1,824.1
     - 906
     - spare
   * - mt_sched
     - 14,331
     - 3,642
     - 0
     - +54.3
     - +22.9 / 0
     - 884
     - spare
   * - mt_out
     - 9,515
     - 2,566
     - 0
     - +402.2
     - +274.4 / 0
     - 1,013
     - spare

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - macros
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - unrouted nets, DRC
     - equivalence
     - minutes
   * - mt_sbuf
     - 125,186
     - 236
     - +1.1 / +670.8
     - +58.7 / +11.1
     - 0, 0
     - proved, macros at their pins
     - 13.4
   * - mt_reg
     - 20,992
     - 0
     - +159.8 / +818.5
     - +67.6 / +25.5
     - 0, 0
     - proved
     - 1.1
   * - mt_sched
     - 14,331
     - 0
     - +267.7 / +881.4
     - +53.5 / +20.3
     - 0, 0
     - proved
     - 1.1
   * - mt_out
     - 9,515
     - 0
     - +874.4 / +1,164.1
     - +42.9 / +13.4
     - 0, 0
     - proved
     - 0.7

Every block passed at its first layout on the default settings. mt_sbuf's
worst setup path at WC runs from the detector's LLR read request
(``det_lrd_req_data``) to a register of the clash table of its LLR array,
and 30 hold buffers make up most of its delay. The routed block missed that
path by 54.4 ps before the repair on extracted wires, which brought it to
+1.1 ps. mt_reg's worst path at WC runs from the record input to a counter,
mt_sched's from the command stream to a slot's state and mt_out's from the
completion input to a killed flag of its table. A first synthesis of mt_reg
at b8b7aba failed ``make synth`` on a path from its ready input to
``pready``, and mt_reg now keeps a ready register of its own.

The full design at a220e3c synthesized to 3,530,030 cells, 702,145
registers and 517 macros in 11.8 minutes (both runs), with +1.8 ps by the
estimate at the period, on the same path of mt_lms as before, and +39.3 ps in
the tight run, from the read unit's column register to the LLR write queue
of the layer sequencer, and no path from an input to an output. Its peak was
15.0 GB. Synthesis's summary figure meets the period with 78 ps and misses
the tight run by 112 ps on the path from ``pwdata`` to mt_reg's decode of
the write.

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
picks within a time step. The figures below come from the netlist that
``make synth`` wrote of the RTL at 8560456 (3,278,547 cells, 16 of them the
integrated clock gate of the engines), simulated with that delay.

``make gls-reset`` checks that ``s_axis_tready``, ``m_axis_tvalid``,
``m_axis_tlast``, ``m_axis_tuser``, ``pready``, ``pslverr``, ``irq``,
``s_axis_enc_tready``, ``m_axis_enc_tvalid`` and ``m_axis_enc_tlast`` are
known two cycles after reset and for 64 idle cycles after that. It passed in
26 s with a peak of 4.2 GB.

``make gls-test`` runs ``dv/tests/gls/tb_gls_test.sv`` on the netlist. The
testbench reads ID, loads and applies a parameter set and reads it back,
pushes three jobs and sends three sectors at the full rate, the third in
joint mode after both parameter blocks of the normal set are written, read
back and applied. It checks the three 264-beat packets beat by beat, then
the status, interrupt, counter and record registers, against values that the
model writes before the run. Any unknown bit on a compared output fails the
test. It passed with seed 1 in 4.4 minutes and with seed 2
(``GLS_SEED=2``) in 4.3 minutes, each in 22,380 cycles with 46 register
reads and a peak of 8.1 GB. The times include the model's writing of the
vectors.

With the noise-predictor adaptation, both runs passed again on the netlist
of the full design at 301110e (``gls-test`` with seeds 1 and 2, 22,386
cycles and 48 register reads each, 183 s and 224 s, a peak of 8.7 GB) and
at 3150421 (``gls-reset`` and ``gls-test`` with seed 1), with the
adaptation left off.

With code B the sector test runs five sectors: the two of code A in
reader-0 mode, one of code B pushed by JOB_PUSH_B, whose 258-beat packet,
TUSER bit 15 and REC0 bit 25 are checked, one of code A trained with the
adaptation on, whose record must show TRAINED with VERSION 0 and after which
LMS_STATUS must read VERSION 1 once the update has landed, and the joint-mode
sector, whose record shows VERSION 1. The testbench takes each packet's
length from the vectors. On the netlist of the full design at a220e3c,
whose RTL is this tree's, ``gls-reset`` passed in 8 s and ``gls-test``
passed with seed 1 in 2.9 minutes and with seed 2 in 3.0 minutes, each in
38,038 cycles with 54 register reads and 1,314 beats checked, at a peak of
5.7 GB.
