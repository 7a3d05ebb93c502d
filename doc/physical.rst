Izmir-SPS physical design notes
===============================

``izs_top`` is synthesized whole and laid out unit by unit on ASAP7 at one clock of 2,083 ps
(480 MHz). Synthesis uses the slow-corner (SS) RVT cell libraries with the fakeram macro
libraries, and the router runs the stock OpenROAD-flow-scripts ``asap7`` platform at the WC
and BC corners. Which tool runs each step, and their versions, are listed in
``tools/README.rst``. All outputs stay under ``build/pd`` and are never committed.

Constraints
-----------

``syn/izs_top.sdc`` serves the top and every unit. Every input but ``clk`` has a maximum and a
minimum delay, and so has every output. There are no timing exceptions.

============================== ============
Item                           Value
============================== ============
Clock period                   2,083 ps
Setup and hold uncertainty     40 ps, 15 ps
Input delay, max and min       625 ps, 50 ps
Output delay, max and min      625 ps, -20 ps
Output load                    2 fF
============================== ============

The layout settings are in ``syn/config.mk``. A unit is laid out from the same file by
setting ``DESIGN_NAME`` to the unit on the make command line, and the file picks the few
settings that differ by that name. The core is 40% utilized at a placement density of 0.6, the
macros have a 10 um halo (2 um in ``izs_tree2``), hold is repaired with a 10 ps margin and
slew with a 10% margin.
``syn/final_corners.tcl`` runs at the end of the flow on the extracted parasitics and writes
the worst setup and hold slack at each corner, the unrouted nets, slew and load violations,
and the cell count and area without fillers and taps.

Targets
-------

- ``make synth`` synthesizes ``izs_top`` at ``MAX_BEAMS`` = 64 and reports cells, area, macros
  and the worst setup slack. The slack that counts is the synthesis estimate with the buffers,
  wires and clock tree of the layout. The slack of an ideal clock with unbuffered fan-out is
  printed beside it. The target fails on negative slack and on any RAM over 4,096 bits that
  was built from flops.
- ``make pnr`` lays out, unit by unit, the blocks of ``PD_BLOCKS``. Each block is synthesized,
  placed and routed, and its routed netlist is proved equal to its RTL. A layout run that
  passes its time limit (2,700 s, or 5,400 s for the units past 80,000 cells) is stopped
  and fails. The synthesized netlist is then
  simulated from unknown register values with inputs at 0 through 16 reset cycles, and every
  control output must be known after the reset. Control outputs are the one-bit outputs apart
  from the fields that a ``_valid`` strobe of the same bundle qualifies (and ``td_last_tile``,
  ``td_rd_err`` of ``izs_rdma``, which ``f_done`` qualifies). Last, two tests run on netlists
  in place of the RTL: the unit test ``sched_flow`` on the synthesized netlist of
  ``izs_sched``, and the top-level test ``top_pass0`` on a netlist of ``izs_top``.

Both targets are defined in ``tools/pd.mk``.

Block sizes
-----------

The blocks that ``make pnr`` takes are the eleven units of ``izs_top`` and the shared
primitives ``izs_skid`` and ``izs_fifo``. A unit runs at 64 beams unless it is past 40,000 cells there and a smaller
``MAX_BEAMS`` makes it smaller. Such a unit runs at 8 beams, the least size that the
specification allows. Most of the large units hold per-lane logic that does not depend on
``MAX_BEAMS``, so they stay past 40,000 cells at any size and are laid out whole. The cell
counts are those of synthesis, run on the RTL of commit ``66b450f``.

=========== ========= ============== ============= ==================================================
Block       Beams     Cells, 64      Cells, 8      Reason
=========== ========= ============== ============= ==================================================
izs_skid    -         203            -             no parameter
izs_fifo    -         513            -             no parameter
izs_regs    64        8,133          -             under 40,000 at 64
izs_rdma    64        13,474         -             under 40,000 at 64
izs_sched   8         -              22,888        size of its unit testbench, which runs on the netlist
izs_wdma    8         -              24,011        packing buffers grow with beams
izs_ingest  8         46,857         36,096        past 40,000 at 64
izs_scrunch 64        21,150         18,913        under 40,000 at 64
izs_tree1   8         -              135,508       delay-line macros grow with beams
izs_tree2   64        82,790         82,790        does not depend on beams
izs_detrend 64        102,621        102,348       barely depends on beams
izs_boxcar  64        177,949        177,949       does not depend on beams
izs_cand    8         204,595        191,931       past 40,000 at 64, smaller at 8
=========== ========= ============== ============= ==================================================

The counts of ``izs_skid``, ``izs_fifo``, ``izs_regs``, ``izs_rdma``, ``izs_sched`` and
``izs_wdma`` are those of the synthesis in their last layout run, on commit ``d241bcf`` (below).
``izs_tree1`` at 64 beams was not synthesized, because its delay lines would take several
hundred macros. At 1 beam, below the range of the specification, it still has 134,982 cells, so
a smaller size would not help.

The top-level test on a netlist
-------------------------------

``top_pass0`` is the shortest top-level test that takes spectra through the whole chain to
candidates, and its expected candidates come from the reference model as in the RTL test. It
runs at 8 beams, the size its testbench is built for and the least size of the specification,
with the macro models of ``rtl/macros`` and the cell models of the platform.

``izs_top`` holds no logic, only the nets between its eleven units. Each unit is therefore
synthesized alone at 8 beams, and the eleven netlists take the place of the units' RTL under
the RTL of ``izs_top``. The nets between the units keep their names, so the testbench's
level-2 monitor and its event watches bind to them as in the RTL test. A wrapper with the name
and parameter of each unit holds its netlist, so the watches bound to ``izs_regs`` and
``izs_ingest`` bind to its ports. The invariant checker binds to nets inside the units and is
left out. As in the RTL test, the registers start from values drawn from the seed.

We first synthesized ``izs_top`` whole with the units kept as modules (818,558 cells). That run
needs over 4 GB, and on the shared machine the out-of-memory handler stopped each of four runs,
the last two at 4.2 GB after 18 and 32 minutes. A unit alone needs at most 1.2 GB.

The same test is built for Verilator by ``make pd-top-test-vl``. One Verilator build of all
eleven netlists took 5.9 GB before the design was elaborated, so each netlist is built alone
into a library, and the testbench build links the eleven. The unit checkers of ``dv/checkers``
bind to nets inside the units as the invariant checker does, and are left out too. The
registers, inside the libraries as well, start from values drawn from the seed. We ran the
steps of the target by hand on the shared machine, with one Verilator process and one compile
at a time. The five smallest units were compiled at ``-O1`` and the rest at ``-O0``, and
``izs_cand`` was built without ``--output-split-cfuncs``:

=========== ============== ================ ======= ======================
Unit        Verilator time Verilator memory C++     Compile time, memory
=========== ============== ================ ======= ======================
izs_cand    16.5 min       4.9 GB           136 MB  8.2 min, 1.7 GB
izs_boxcar  16.1 min       4.5 GB           172 MB  14.0 min, 1.3 GB
izs_tree1   9.5 min        3.7 GB           131 MB  13.7 min, 0.6 GB
izs_detrend 4.0 min        2.6 GB           105 MB  7.0 min, 1.0 GB
izs_tree2   3.1 min        2.2 GB           59 MB   2.9 min, 0.3 GB
izs_ingest  1.6 min        1.0 GB           35 MB   2.3 min, 0.4 GB
izs_sched   0.7 min        0.6 GB           23 MB   2.7 min, 0.4 GB
izs_wdma    0.7 min        0.7 GB           22 MB   2.0 min, 0.3 GB
izs_scrunch 0.5 min        0.5 GB           16 MB   2.1 min, 0.4 GB
izs_rdma    0.3 min        0.3 GB           8 MB    1.1 min, 0.3 GB
izs_regs    0.2 min        0.2 GB           6 MB    0.9 min, 0.3 GB
=========== ============== ================ ======= ======================

The libraries were done 64 minutes after the first Verilator call. The testbench then took 5 s
in Verilator and 49 s to compile, at 0.5 GB. The run of ``top_pass0`` with ``SEED`` 1 held
0.8 GB and went at 2.1 to 2.6 ms a cycle on the loaded machine. It was stopped after 34
minutes at cycle 922,485, with no error logged, past the 1,100 frames of the test but before the
testbench had seen the first job released. The first block of 1,024 frames ends near cycle
678,000, and whether the netlist had stopped or was still working is not known. So ``make
pd-top-test-vl`` has not passed yet, and the run of the simulator has not either.

Results
-------

Full-size synthesis
~~~~~~~~~~~~~~~~~~~

``make synth`` was run on the design with all eleven units joined in ``izs_top``
(``MAX_BEAMS`` = 64, slow corner), on the RTL with the timing changes below and the STOP
drain, ring identity and kill changes of the scheduler. It took about 4 minutes on 8 threads
and passed.

============================================ =================
Figure                                       Value
============================================ =================
Cells                                        993,825
Registers                                    240,324
Area                                         2,903,545 um^2
Macros                                       1,364
Setup slack, layout estimate                 +62 ps
Setup slack, ideal clock, unbuffered         -922 ps
RAMs over 4,096 bits built from flops        0
============================================ =================

The macros make up most of the area. The slack that counts is the layout estimate. The ideal
clock figure takes every fan-out unbuffered, and its worst path runs from the write valid of
the tree2 core through a fan-out of 40 to the flop rows of the small tree2 RAMs, which the
buffering of the layout takes apart.

Four changes took the design from -131 ps to +62 ps. Each sub-bank of the tree2 buffers now
keeps its own registered port select and fill hit, the boxcar prefix add and boxcar
subtracts are split in two halves with a carry select, the serializer's last-slot flag is
registered, and the divider's overflow compare is split over two cycles beside a trial
subtract of four segments.

The two units with the changes were synthesized alone at ``MAX_BEAMS`` = 64 with
``make pd-synth-tree2`` and ``make pd-synth-boxcar``, before and after the changes. Their ports
carry the input and output delays of the constraints, so their slack is not that of the whole
design.

=========== ====== ======== ========= ========== ======================
Unit        RTL    Cells    Registers Area um^2  Slack, layout estimate
=========== ====== ======== ========= ========== ======================
izs_tree2   before   82,790    21,755  188,627.1 +159 ps
izs_tree2   after    83,026    22,031  188,869.1 +314 ps
izs_boxcar  before  177,949    44,408   30,080.2 -79 ps
izs_boxcar  after   182,610    44,433   30,524.2 +49 ps
=========== ====== ======== ========= ========== ======================

Before the changes the worst path of ``izs_tree2`` ran from ``compute_buf_reg`` through
inverters driving 312, 178 and 291 loads to the chip enables of the RAM macros, and that of
``izs_boxcar`` through a ripple of full adders in the boxcar subtract. After them the worst
paths are the route-out select of the tree2 butterfly (``p4_stage_reg`` to
``write_data_reg``) and the odd-width threshold product in the boxcar lanes (``s1_thr_reg`` to
``s2_odd_high_reg``).

Layout, unit by unit
~~~~~~~~~~~~~~~~~~~~

The table holds the last run of each block, from the one ``syn/config.mk`` and
``syn/izs_top.sdc``. Three sets of runs stand in it:

- ``izs_skid``, ``izs_fifo``, ``izs_regs``, ``izs_rdma``, ``izs_sched``, ``izs_wdma`` and
  ``izs_ingest`` were laid out on the RTL of commit ``d241bcf`` through the steps of ``make pnr``
  (``make pd-block-BLOCK pd-reset-BLOCK``), the six small blocks one at a time on one thread and
  ``izs_ingest`` beside them on two. ``izs_tree2`` was started on two threads at the same time
  (below).
- ``izs_scrunch`` and ``izs_tree2`` were laid out on the RTL of commit ``66b450f`` in the same
  way. The 10% slew margin was set after the first run of ``izs_scrunch`` and after ``izs_tree2``
  had passed global routing. ``izs_scrunch`` was not run again, and the run of ``izs_tree2`` on
  commit ``d241bcf`` was stopped by its time limit (below).
- ``izs_tree1``, ``izs_detrend``, ``izs_boxcar`` and ``izs_cand`` were laid out on the RTL of
  commit ``d241bcf`` through the same steps with ``PD_THREADS=2``, two at a time. They ran on
  the settings of ``syn/config.mk`` that the ``izs_ingest`` run had, with none of their own.
  Other jobs again loaded the machine to between 20 and 45 on 8 cores and at times left less
  than 1 GB of memory free.

Other jobs loaded the machine to some 25 to 45 on 8 cores during these runs and at times left
less than 1 GB of memory free.

Slack is in ps at the WC and BC corners after extraction. Cells and area count no fillers or
taps, and include the macros (1 in ``izs_sched``, 8 in ``izs_regs``, 1 in ``izs_rdma``, 41 in
``izs_wdma``, 43 in ``izs_scrunch``, 2 in ``izs_ingest`` and 512 in ``izs_tree2``).
The reset column is the check of the synthesized netlist from unknown register values. The
two rows of ``izs_scrunch`` are its two runs, the first without the slew margin.

=========== ===== ======== =========== ======== ======= ======== ======= === ======== =========== =====
Block       Beams Cells    Area um^2   WC setup WC hold BC setup BC hold DRC Unrouted Equivalence Reset
=========== ===== ======== =========== ======== ======= ======== ======= === ======== =========== =====
izs_skid    -          316        40.3   1116.4    26.3   1272.1    24.4   0        0 proved      pass
izs_fifo    -          647        83.6    969.3    25.5   1199.7    23.2   0        0 proved      pass
izs_sched   8       25,144     4,912.6    249.2    59.6    695.7     9.0   0        0 proved      pass
izs_regs    64       9,959     8,545.7    493.7    27.9    656.1    22.2   0        0 proved      pass
izs_rdma    64      18,442     5,112.0    565.2    58.8    729.5    12.5   0        0 proved      pass
izs_wdma    8       57,747   119,860.0    136.0    57.4    508.3    14.5   0        0 proved      pass
izs_scrunch 64      43,528   129,893.7    212.0    15.7    841.1     4.1   0        0 proved      pass
izs_scrunch 64      43,770   130,016.1    162.3    22.0    856.0    -9.0   0        0 proved      pass
izs_ingest  8       45,678     9,566.8    269.8    37.0    617.3     9.4   0        0 no answer   pass
izs_tree2   64     162,504   199,190.9    104.7    39.0    796.8    10.3   0        0 proved      pass
izs_tree1   8      261,368   250,207.7     18.7    52.6    492.9    11.6   0        0 no answer   pass
izs_detrend 64     123,346    17,328.9    146.7    21.8    526.8     8.8   0        0 proved      pass
izs_boxcar  64     231,018    34,923.8    183.6    29.9    594.8     7.7   0        0 proved      pass
izs_cand    8      218,098    34,873.1    111.0    37.7    495.8    10.0   0        0 proved      pass
=========== ===== ======== =========== ======== ======= ======== ======= === ======== =========== =====

``izs_scrunch`` was laid out twice. The first run routed with no DRC violation and no
unrouted net, its routed netlist was proved equal to its RTL, and its netlist left reset with
every control output known, but one slew violation remained at WC: a buffer that timing repair
added (``rebuffer1917``) drove 324.9 ps against the limit of 320 ps. Its detailed routing was
interrupted once and was run again from the saved global route with the same settings. The
second run, with the 10% slew margin now in ``syn/config.mk``, has no slew violation but misses
hold at BC by 9.0 ps. Its routed netlist was also proved equal and its netlist left reset
with every control output known. Neither run meets every check, and the first is the better one.

``izs_ingest`` took 581 s of layout and met every layout check, with positive slack at both
corners and no slew or load violation. The equivalence check of its routed netlist still does
not decide. On commit ``66b450f`` it used up a budget of 1,200 s without pairing the registers
of the two designs. On commit ``d241bcf`` ``make pd-eq-ingest`` gave it 3,600 s and named the
reset, held low for one cycle, and it again ended with no answer (exit 2) after 3,600 s at a
peak of 1.3 GB. The checker found no partner for 79 registers of the reference, most of which
synthesis had merged, held constant or left without a path to a port. By the checker's list,
the reset sets 445 registers of the synthesized netlist and leaves 9,243 unset. The checker
suggests letting unset registers be chosen after the reset or taking unknown bits of the
reference as don't-care. Each of these lets something off, so neither was tried, and the check
counts as a failure.

``izs_tree2`` (82,790 cells and 512 macros after synthesis) now places and routes with the
2 um halo, and meets every check. Global placement took 16 minutes. Global routing left 5,762
gcell edges over their derated capacity by 7,728 tracks in all, each with tracks to spare,
and detailed routing took these up and ended with no violation. The first run reached detailed
routing after 45 minutes and was stopped there by its 2,700 s limit, and the limit of the units
past 80,000 cells is now 5,400 s. Detailed routing was then started four times from the saved
global route with the same settings. The machine's out-of-memory handler stopped the first
three (at 3.3, 2.0 and 1.5 GB, while other jobs held the rest of the 24 GB), and the fourth
finished with the rest of the flow in 29 minutes, at a peak above 4 GB. The figures are the same as those of the
earlier run at these settings below, because the RTL of ``izs_tree2`` had not changed between
them and the flow gives the same result for the same inputs. Both runs predate the sub-bank
select change of the tree2 buffers, and their row stays in the table until a run on the present
RTL finishes.

On commit ``d241bcf``, with the sub-bank select change, ``izs_tree2`` synthesized to 83,074 cells
(22,032 registers, 512 macros) with a layout estimate of +307 ps. Its layout by
``make pd-block-tree2 PD_THREADS=2`` was stopped by the 5,400 s limit after 11 minutes of detailed
routing, so it fails. The stages before took 19 minutes of global placement (final overflow
0.099), 25 minutes of clock tree and repair, in which hold repair added 8,421 buffers, and 23
minutes of global routing. Detailed routing had reached a peak of 3.5 GB. The earlier runs
reached detailed routing after 45 minutes, so this run lost most of its time to the load of
the machine, but we have not shown that it would finish in 5,400 s on a quiet one. Its
equivalence check did not run. Its synthesized netlist passed the reset check
(``make pd-reset-tree2``).

The four largest units were synthesized again on commit ``d241bcf`` as the first step of
``make pd-block-BLOCK``. The estimate is the synthesis slack with the buffers, wires and clock
tree of the layout. The layout time is that of the router's flow alone.

=========== ===== ======= ========= ====== ======== ===================
Unit        Beams Cells   Registers Macros Estimate Layout time
=========== ===== ======= ========= ====== ======== ===================
izs_tree1   8     142,042    36,578     80 +11 ps   4,642 s and 2,337 s
izs_detrend 64    103,414    25,176      0 +60 ps   1,318 s
izs_boxcar  64    182,883    44,434      2 +33 ps   3,159 s
izs_cand    8     195,783    63,145      0 +2 ps    2,567 s
=========== ===== ======= ========= ====== ======== ===================

``izs_detrend``, ``izs_boxcar`` and ``izs_cand`` met every check in one run each, within their
5,400 s limit. Hold repair put in 11,187, 35,703 and 11,240 buffers, half or more of the cells
that layout added. The clock reaches the registers some 270 ps (``izs_detrend``), 340 ps
(``izs_boxcar``) and 355 ps (``izs_cand``) after the clock port, while the minimum input delay
is 50 ps. Detailed routing had cleared every violation by its sixth iteration. The three routed
netlists were proved equal to their RTL in about 4, 14 and 12 minutes, and the three
synthesized netlists left reset with every control output known.

``izs_tree1`` misses two checks. One slew limit is missed at WC, where the input ``B`` of
``_240450_`` sees 321.1 ps against 320 ps, and the equivalence check of its routed netlist used
up its 1,200 s budget and ended with no answer (exit 2), which counts as a failure. Routing,
slack at both corners and the reset check pass. Its 80 delay-line macros set the core at
599,006 um^2 for 40% utilization, which leaves 304,436 um^2 of rows for 21,509 um^2 of cells,
and the clock tree reaches the registers 651 to 738 ps after the port. Hold repair after the
clock tree stopped at its cap of 48,887 buffers with the path from ``scr_beam[5]`` to
``u_desc.mem[4][78]`` still 637.6 ps short at WC, and the repair after global routing added
21,322 buffers and met hold. The run was stopped by the machine's out-of-memory handler 6.7
minutes into detailed routing, at 4.4 GB and 4,642 s after it started. Detailed routing was
then started again from the saved global route with the same settings, and with the rest of the
flow took 2,337 s at a peak of 5.4 GB. It left 25,498 violations after its first iteration, one
after its sixth and none at its end. No run with other settings was made. The slew repair after
global routing works to the 10% margin, and the pin ended 1.1 ps over the limit after
extraction, so a larger slew margin for this unit is the first setting to try. The equivalence
check was run twice more on the same routed netlist. With a 3,600 s budget it stopped after
2,020 s with no answer, because it found no relation between the registers of the two designs
and asked for the reset. With ``rst_n`` named as the reset it used up the budget after
3,467 s, at a peak of 4.6 GB, again with no answer, because the reset leaves most registers
unset, as in ``izs_ingest``.

Every run on commit ``d241bcf`` that finished had no slew or load violation. ``izs_wdma`` took
2,604 s of its 2,700 s limit on the loaded machine, and ``izs_regs`` 1,383 s. The unit test
``sched_flow`` passed on the synthesized netlist of ``izs_sched`` (``make pd-netlist-test``,
11 s).

The top-level test ``top_pass0`` has not run to its end on a netlist. ``make pd-top-test-synth``
synthesized the eleven units at 8 beams one after another in 24 minutes, at a peak of 1.2 GB,
to 830,407 cells in all (``izs_cand`` 195,783, ``izs_boxcar`` 182,883 and ``izs_tree1`` 142,042
the largest). The simulator built the whole netlist with the testbench and ran at a steady
4.3 GB. The out-of-memory handler stopped the first run of ``make pd-top-test`` after 788 s, in
which it had 3 minutes of CPU, while other jobs held the rest of the 24 GB. The test prints
nothing before its end, so how far it came is not known. A second run with the same command
and files grew to 8.3 GB after some 20 minutes and was stopped by the handler after 30 minutes,
in which it had 14 minutes of CPU. The RTL form of ``top_pass0`` takes 94 s on this machine, and
the time of the netlist form is still not known.

Earlier settings of ``izs_tree2`` and ``izs_wdma`` were dropped on what the router showed:

- With the 10 um macro halo of the other units, global placement of ``izs_tree2`` stalled at
  an overflow of 0.78 and was stopped after some 35 minutes. Its 512 tile macros now have
  a 2 um halo.
- With a 2 um macro halo, ``izs_wdma`` stopped in global routing. Some 2,900 nets had to
  cross the edge of the packing RAM macros (``u_pack_even``), where the router counted 2,336
  tracks. Its halo is 10 um.
- At a core utilization of 30% and a placement density of 0.5, ``izs_tree2`` missed setup at
  WC by 23.6 ps from ``rst_n`` to ``fill_valid_reg``. Hold repair had put 48 buffers on that
  input, because the clock reaches the registers some 600 ps after the port while the
  minimum input delay is 50 ps. The utilization is back at 40% and the density at 0.6.

Before these runs ``izs_tree2`` was routed twice, each time with no DRC violation,
no unrouted net and the routed netlist proved equal to its RTL:

=================================== ======== ======= ======== ======= ==========
Settings                            WC setup WC hold BC setup BC hold Cells
=================================== ======== ======= ======== ======= ==========
Halo 2 um, utilization 40%, 0.6        104.7    39.0    796.8    10.3  162,504
Halo 10 um, utilization 30%, 0.5       -23.6    40.3    781.5     2.0  163,938
=================================== ======== ======= ======== ======= ==========

Unmet items
-----------

- ``make pnr`` fails, on the items below.
- ``izs_tree2`` has not been laid out on the present RTL. The run on commit ``d241bcf`` was
  stopped by its 5,400 s limit in detailed routing on the loaded machine. The row in the table
  meets every check but is of commit ``66b450f``, before the sub-bank select change, and its
  detailed routing was run from a saved global route, not within one run of ``make pnr``.
- ``izs_scrunch`` misses after two runs. The first has one slew violation at WC (324.9 ps
  against 320 ps), the second, with the slew margin, misses hold at BC by 9.0 ps.
- ``izs_tree1`` misses one slew limit at WC by 1.1 ps, and the equivalence check of its routed
  netlist ended with no answer after 1,200 s, after 2,020 s of a 3,600 s budget, and after
  3,600 s with the reset named. Its detailed routing was run from the
  saved global route after the out-of-memory handler stopped the first run, so it has not
  passed within one run of ``make pnr`` or within its 5,400 s limit, and no second run with
  other settings was made.
- ``izs_detrend``, ``izs_boxcar`` and ``izs_cand`` meet every check, each in one run of the
  steps of ``make pnr`` on commit ``d241bcf``, but not inside one call of ``make pnr``.
- The equivalence check of ``izs_ingest`` ends with no answer (exit 2), after 1,200 s on commit
  ``66b450f`` and after 3,600 s with the reset named on commit ``d241bcf``.
- The top-level test ``top_pass0`` has not run to its end on a netlist of ``izs_top``. The
  units' netlists were synthesized, and the simulator built them with the testbench, but the
  out-of-memory handler stopped both runs, at 4.3 and 8.3 GB, on the shared machine. The target
  exists (``make pd-top-test-synth pd-top-test``), and ``make pnr`` fails while it has no pass.
- The whole of ``izs_top`` has not been laid out. It is far past 40,000 cells, and only the
  units above were taken through the layout.
- The port delays count from the clock at the port, and the clock tree of a large unit adds
  some 600 ps inside, so hold repair pads every input path of such a unit. Port delays on a
  virtual clock that follows the tree would model a neighbouring unit better, and have not
  been tried.
