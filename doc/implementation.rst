Implementation
==============

This document gives the synthesis, layout and gate-level results of the block
and the settings behind them. The measured results that the requirements set
targets for are in the README's table of measured results.

Synthesis
---------

Synthesis at the slow corner (``make synth``, one unit at a time) gives the
following. Slack is by the synthesis layout estimate, and synthesis sizes
cells down until it is nearly zero. The headroom is the time that synthesis
reports to spare for a build for speed, and the design rule for layout is at
least 208 ps, a tenth of the period. No unit has a path from an input other
than its reset to an output. The decoder's four units and its queue are
synthesized on their own from the decoder's file list, so that a path from
an input to an output inside the decoder fails the check. The RTL of each
unit at the commit given is that of the current tree.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - registers
     - macros
     - worst slack (ps)
     - headroom (ps)
     - commit
   * - mt_enc
     - 38,881
     - 4,975
     - 10
     - +19.7
     - 891
     - d49ec8a
   * - mt_sbuf
     - 112,848
     - 29,651
     - 236
     - +112.5
     - 950
     - d0e7e75
   * - mt_lseq
     - 109,370
     - 22,927
     - 0
     - +12.9
     - 952
     - 252a7a4
   * - mt_shf
     - 46,769
     - 7,441
     - 97
     - +20.7
     - 960
     - 252a7a4
   * - mt_cnu
     - 174,327
     - 37,914
     - 36
     - +17.4
     - 855
     - 252a7a4
   * - mt_synd
     - 5,942
     - 748
     - 0
     - +95.5
     - 1,035
     - 252a7a4
   * - mt_dec_queue
     - 128
     - 36
     - 0
     - +1,134.6
     - 1,192
     - 252a7a4
   * - mt_dec
     - 297,720
     - 57,430
     - 133
     - +9.4
     - 945
     - 252a7a4
   * - mt_det
     - 2,743,220
     - 550,497
     - 80
     - +9.5
     - none given
     - 397536a
   * - mt_reg
     - 13,805
     - 3,336
     - 0
     - +37.6
     - 567
     - d0e7e75
   * - mt_sched
     - 12,602
     - 3,213
     - 0
     - +46.0
     - 915
     - 9df6659
   * - mt_out
     - 6,543
     - 1,714
     - 0
     - +525.7
     - 1,051
     - d49ec8a
   * - mt_rec
     - 44,871
     - 13,156
     - 0
     - +159.8
     - 955
     - 9df6659
   * - mt_top
     - 3,218,769
     - 652,737
     - 459
     - +52.8
     - none given
     - d0e7e75

Every unit with a headroom figure has more than twice the 208 ps that the
rule asks. The two-reader detector (mt_det) and the full design (mt_top)
meet the clock by the layout estimate, with 9.5 and 52.8 ps of slack, but
synthesis gives no headroom figure for them, so ``make synth`` stops at
mt_det with a missing figure. A run of mt_det at a period of 1,875 ps
(2,083 less 208) met that period by the layout estimate with 0.9 ps to
spare, and missed it by 78 ps on the synthesis's own timing, on the release
1.0 path from OSCALE to the scaling multiply of mt_det_llr. One engine
alone (mt_det_engine, 166,727 cells) met 1,875 ps by the estimate with 6.7
ps to spare. Synthesis of mt_det took 12.2 minutes with a peak of 10.9 GB,
and of the full design 9.4 minutes.

The decoder's elastic channels cost 5,000 registers over release 1.0, most
of them the buffer of the finalized check state and of the shift commands.
In the decoder synthesized whole the second entries of those buffers fold
away, because their stops are constant, but in mt_cnu and mt_lseq
synthesized alone the stops are ports and the entries stay.

Layout
------

``make pnr`` takes each block of ``syn/blocks.mk`` through synthesis with its
own parameters, the stock OpenROAD flow with the router named in ``tools/``
and the sign-off checks of ``syn/signoff.tcl``, then proves the routed
netlist equal to the RTL of the same parameters. Every block uses the one
flow configuration ``syn/config.mk`` and the constraints
``syn/constraints.sdc``. The decoder (about 270,000 cells) and the detector
(about 1.6 million) are laid out unit by unit. mt_det_engine is one of the
detector's 16 identical engines. The rest of the detector, its fetch and
write units, sequencer and elastic buffers (about 100,000 cells), and the
decoder's queue and top are not laid out. Every block is laid out at
its shipped parameters, so no block was reduced. A block passes with every
net routed, no violation in the router's DRC report, no negative setup or
hold slack at the slow (WC) and fast (BC) corners, and the equivalence proof.
Every block passes.
``scripts/pnr_report.py`` checks every block's reports and prints the table.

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
     - 24,096
     - 0
     - +846.7 / +1,150.7
     - +58.6 / +17.6
     - passes
     - 967b4c2
   * - mt_reg
     - 11,330
     - 0
     - +199.7 / +748.7
     - +62.2 / +19.7
     - passes
     - a5aad4d
   * - mt_sched
     - 9,358
     - 0
     - +360.8 / +921.2
     - +64.1 / +18.4
     - passes
     - beb8aea
   * - mt_out
     - 6,543
     - 0
     - +887.3 / +1,170.3
     - +50.9 / +15.0
     - passes
     - dd58272
   * - mt_sbuf
     - 89,475
     - 204
     - +9.3 / +808.5
     - +56.1 / +10.0
     - passes
     - 9a01fa4
   * - mt_lseq
     - 104,728
     - 0
     - +142.2 / +529.9
     - +46.2 / +13.2
     - passes
     - beb8aea
   * - mt_cnu
     - 139,979
     - 36
     - +1.8 / +475.5
     - +78.4 / +15.7
     - passes
     - d2b5327
   * - mt_shf
     - 36,475
     - 97
     - +15.7 / +747.1
     - +53.3 / +5.5
     - passes
     - 201d591
   * - mt_synd
     - 7,023
     - 0
     - +553.7 / +1,000.7
     - +32.3 / +11.4
     - passes
     - dd58272
   * - mt_det_engine
     - 93,941
     - 5
     - +480.8 / +1,115.9
     - +37.0 / +2.6
     - passes
     - d2b5327

Port inputs reach their first register before the clock does, by the
insertion delay of the tree, so hold repair pads the inputs after the clock
tree (``syn/cts_hold.tcl``). The large units (``PNR_LARGE_UNITS``: mt_lseq,
mt_sbuf, mt_cnu, mt_shf and mt_det_engine) build their clock tree to a 30 ps
skew limit, and their hold repair may use the kit's delay cells. The
settings of one block are kept in ``syn/blocks/<block>.mk``:

- mt_sbuf places its 204 macros at full size inside a 30 um ring along the
  die edge, where its port registers and their hold cells sit, and takes its
  clock on M7 at the centre of the die. That pin cut the latest clock latency
  from 787 to about 500 ps. The parent must bring the clock down to M7 at the
  middle of the block.
- mt_cnu runs on a 60% die, which shortens its tree, and lets the hold hook
  place delay cells first. mt_cnu and mt_shf repair their timing once more
  on the extracted wires after detailed routing, where the sign-off had
  found paths 10 to 27 ps worse than global routing had estimated.
- The register files of mt_cnu, mt_shf and mt_det_engine have 24 nm pin
  stubs beside the macro's own supply straps. mt_cnu and mt_det_engine move
  each register file by at most 72 nm so that its pins lie between the M5
  tracks (``syn/regfile_pin_tracks.tcl``), and mt_shf blocks V4 over the pin
  columns during detailed routing.
- mt_shf keeps its macros 25 um inside the die edge, so that the routes from
  its 8,000 pins have room.

The slow-corner setup slack of mt_sbuf (+9.3 ps), mt_cnu (+1.8 ps) and
mt_shf (+15.7 ps) is thin, so a change of their netlists can turn it
negative. The RTL of each block is unchanged from the commit named to the
current tree. A run took 1.7 to 30 minutes and at most 4 GB.

Gate-level simulation
---------------------

The synthesized netlist of the full design is simulated in four states from
unknown values, with the platform's cell models and the macro simulation
models, without cell delays. The figures below come from the netlist of the
current RTL (d0e7e75, 3,218,769 cells).

``make gls-reset`` checks that ``s_axis_tready``, ``m_axis_tvalid``,
``m_axis_tlast``, ``m_axis_tuser``, ``pready``, ``pslverr``, ``irq``,
``s_axis_enc_tready``, ``m_axis_enc_tvalid`` and ``m_axis_enc_tlast`` are
known two cycles after reset and for 64 idle cycles after that. It passed.

``make gls-test`` runs ``dv/tests/gls/tb_gls_test.sv`` on the netlist. The
testbench reads ID, loads and applies a parameter set and reads it back,
pushes three jobs and sends three sectors at the full rate, the third in
joint mode after both parameter blocks of the normal set are written, read
back and applied. It checks the three 264-beat packets beat by beat, then
the status, interrupt, counter and record registers, against values that the
model writes before the run. Any unknown bit on a compared output fails the
test. It passed with seed 1 in 18.8 minutes (22,380 cycles) with a peak of
5.3 GB.
