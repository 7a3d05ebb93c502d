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
settings that differ by that name. The first row holds for every unit and primitive that the
table does not name.

.. list-table::
   :header-rows: 1
   :widths: 16 11 10 9 9 9 10 26

   * - Unit
     - Core utilization
     - Placement density
     - Macro halo
     - Slew margin
     - Hold margin
     - Setup margin
     - Hooks
   * - others
     - 40%
     - 0.60
     - 10 um
     - 10%
     - 10 ps
     - 0 ps
     -
   * - ``izs_tree1``
     - 50%
     - 0.50
     - 10 um
     - 15%
     - 10 ps
     - 0 ps
     - ``POST_GLOBAL_ROUTE_TCL``: ``syn/long_wire_drivers.tcl``
   * - ``izs_tree2``
     - 40%
     - 0.45
     - 5 um
     - 20%
     - 10 ps
     - 0 ps
     - ``PRE_GLOBAL_ROUTE_TCL``: ``syn/long_wire_repair.tcl``
   * - ``izs_wdma``
     - 40%
     - 0.60
     - 10 um
     - 10%
     - 15 ps
     - 150 ps
     - ``PRE_FLOORPLAN_TCL``: ``syn/floorplan_dont_use.tcl``,
       ``POST_GLOBAL_ROUTE_TCL``: ``syn/long_wire_drivers.tcl``
   * - ``izs_scrunch``
     - 40%
     - 0.60
     - 10 um
     - 10%
     - 10 ps
     - 150 ps
     -

The margins are those of ``SLEW_MARGIN``, ``HOLD_SLACK_MARGIN`` and ``SETUP_SLACK_MARGIN``,
and a setup margin of 0 ps is the flow's default. The hooks add these steps:

- ``syn/floorplan_dont_use.tcl`` sets the dont-use list before the timing repair of the
  floorplan step, which the flow otherwise runs without it.
- ``syn/long_wire_repair.tcl`` repairs slew once more before global routing, with every wire
  past 200 um taken as a violation.
- ``syn/long_wire_drivers.tcl`` runs after the timing repair of global routing and gives about
  twice the drive to each buffer and inverter whose net reaches the slew margin on the
  global-route estimate. No other cell changes.

The runs behind the two slew steps are described in Slew in ``izs_tree1`` and ``izs_tree2``.

The RAM macro libraries characterize input transitions up to 227 ps, the edge of their
tables, but give their input pins no slew limit. The layout therefore reads copies of them
(``syn/macro_slew_libs.tcl``) with that edge as the limit of every input pin, so repair
buffers a macro input like any other pin over its limit. An SDC limit can be set only on the
design, a clock or a port, and a design limit would hold every cell to 227 ps too. Synthesis
and equivalence read the platform libraries.
``syn/final_corners.tcl`` runs at the end of the flow on the extracted parasitics and writes
the worst setup and hold slack at each corner, the unrouted nets, slew and load violations
with the worst slew slack and the pins over their limit, the RAM input pins over the edge of
the macro tables with the worst of their slews, and the cell count and area without fillers
and taps. A call fails when a RAM input pin is over the edge, and the ``Slew`` column of the
tables below counts RAM input pins from commit ``3a441bf`` on.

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
  control output must be known after the reset. Every one-bit output is a control output
  unless the payload list of its unit in the make include names it, and a name is listed only
  with the strobe of its own bundle that qualifies it (``ing_last`` under ``ing_valid``,
  ``td_last_tile`` under ``f_done``). Unknown bits on buses and on listed outputs are reported
  and do not fail the check. Last, two tests run on netlists
  in place of the RTL: the unit test ``sched_flow`` on the synthesized netlist of
  ``izs_sched``, and the top-level test ``top_pass0`` on a netlist of ``izs_top``.
- ``make pnr PD_BLOCKS=BLOCK`` runs the steps of one block and leaves the two netlist tests
  out. Its summary, ``build/pd/pnr_summary_BLOCK.txt``, says that they were not part of the
  call. ``make pnr PD_BLOCKS= PD_NETLIST_TESTS=1`` runs the two netlist tests alone. A plain
  ``make pnr`` runs every block and both tests, and passes only when all of them pass.

Both targets are defined in ``tools/pd.mk``.

Block sizes
-----------

The blocks that ``make pnr`` takes are the eleven units of ``izs_top`` and the shared
primitives ``izs_skid`` and ``izs_fifo``. A unit runs at 64 beams unless it is past 40,000 cells there and a smaller
``MAX_BEAMS`` makes it smaller. Such a unit runs at 8 beams, the least size that the
specification allows. Most of the large units hold per-lane logic that does not depend on
``MAX_BEAMS``, so they stay past 40,000 cells at any size and are laid out whole. The cell
counts are those of synthesis, run on the four-pass RTL of commit ``66b450f``, and set the
beam count of each unit. They were not taken again for six passes.

=========== ========= ============== ============= ==================================================
Block       Beams     Cells, 64      Cells, 8      Reason
=========== ========= ============== ============= ==================================================
izs_skid    -         203            -             no parameter
izs_fifo    -         513            -             no parameter
izs_regs    64        8,133          -             under 40,000 at 64
izs_rdma    64        13,474         -             under 40,000 at 64
izs_sched   8         -              22,888        size of its unit testbench, which runs on the netlist
izs_wdma    8         -              24,039        packing buffers grow with beams
izs_ingest  8         46,857         36,096        past 40,000 at 64
izs_scrunch 64        21,150         18,913        under 40,000 at 64
izs_tree1   8         -              135,508       delay-line macros grow with beams
izs_tree2   64        82,790         82,790        does not depend on beams
izs_detrend 64        102,621        102,348       barely depends on beams
izs_boxcar  64        177,949        177,949       does not depend on beams
izs_cand    8         204,595        191,931       past 40,000 at 64, smaller at 8
=========== ========= ============== ============= ==================================================

The counts of ``izs_skid``, ``izs_fifo``, ``izs_regs``, ``izs_rdma`` and ``izs_sched`` are those
of the synthesis in their layout runs on commit ``d241bcf``, and that of ``izs_wdma`` of its last
layout run, on commit ``968264f`` (below).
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
registers, inside the libraries as well, start from values drawn from the seed.

``make pd-top-test-vl-short`` runs ``top_pass0`` stopped after 300 frames. The stop closes
block 0 as a job that runs through all eleven units to its 32 candidates, which are checked
against the reference model. On the RTL it takes 412,679 cycles (``make pd-top-rtl``), where
``top_pass0`` takes 1,095,123 under Verilator (``make pd-top-rtl-vl``).

Speed of the netlist test
~~~~~~~~~~~~~~~~~~~~~~~~~

The C++ of the libraries is compiled at ``-O1``, and the code that runs only once at ``-O0``.
We chose these options on two units, each built alone into a library and run on random inputs
by ``make pd-vl-rate-UNIT PD_VL_RATE_CYCLES=100000``, on the shared machine at a load of 5 to 16:

=========== ====== ============= ============ ============
Unit        Option Run-once code Compile time Time a cycle
=========== ====== ============= ============ ============
izs_scrunch -O0    -O0           95 s         0.137 ms
izs_scrunch -O1    -O1           128 s        0.060 ms
izs_scrunch -O2    -O2           134 s        0.054 ms
izs_scrunch -O1    -O0           92 s         0.038 ms
izs_scrunch -Os    -O0           124 s        0.046 ms
izs_tree2   -O0    -O0           144 s        0.526 ms
izs_tree2   -O1    -O0           214 s        0.185 ms
=========== ====== ============= ============ ============

The same benches over 20,000 cycles, an hour earlier, gave figures up to 60% apart from these,
and ranked ``-O1``, ``-O2`` and ``-Os`` in another order. Only the step from ``-O0`` to
``-O1`` stands out of that spread. It makes a library 2.8 to 3.6 times as fast, and with the run-once code left at
``-O0`` the compile takes as long as at ``-O0`` (``izs_scrunch``) or 1.5 times as long
(``izs_tree2``).

On the RTL of this tree (commit ``b3cfbd3``, whose ingest FIFO holds two frames) the eleven
units at 8 beams synthesize to 876,926 cells, and ``make pd-top-test-vl-short`` passed in
2,557 s of simulation (319,647 cycles, 8.0 ms a cycle) with the same checks as below, beside
``make perf-edges`` and a CI run at a load of 8 to 12. The ten netlists other than
``izs_ingest`` were byte for byte those of ``13380c5``, so only the library of ``izs_ingest``
was built again (104 s).

On the RTL of release 1.1 (commit ``5d923fa``) the eleven units at 8 beams synthesize to 876,938
cells, and ``make pd-top-test-vl-short`` passed with the same counts in 1,930 s of simulation,
after a rebuild of the scheduler's library alone, beside a CI run.

On commit ``084ba94`` the eleven units at 8 beams synthesize to 876,435
cells, and ``make pd-top-test-vl-short`` passed in 5,089 s at a peak of 5.0 GB, of which the
libraries took 2,745 s and the run 2,304 s (7.2 ms a cycle), beside layout, perf and accuracy
runs at a load of 6 to 14. It ran 319,647 cycles and checked 307,200 level-1 words, 45,150
level-2 samples and the 32 candidates and summary of its one job against the model.

On the six-pass RTL (commit ``e2206fb``) the eleven units at 8 beams synthesize to 861,624
cells, and ``make pd-top-test-vl-short`` passed in 2,057 s (6.4 ms a cycle) at 0.1 GB, beside
other jobs at a load of 14 to 18. The test ran 319,647 cycles, the same count as on the RTL
(``make pd-top-rtl-vl``), checked 307,200 level-1 words and 45,150 level-2 samples against the
model, and its one job's 32 candidates and summary matched the model's records. The library
build took 3,380 s, at a peak of 4.9 GB (Verilator on ``izs_cand``). The count is below the
412,679 cycles of release 1.0, because the block that the stop closes is now worked over its
valid range.

The shorter form passed on the netlists of commit ``af29371``, the RTL of release 1.0 with the writer
change, in 4,328 s (10.5 ms a cycle) at 0.1 GB. The binary of ``make pd-top-vl-build`` was run
outside make, with the plusargs and random start of ``make pd-top-test-vl-short``
(``SEED`` 1). The test ran 411,193 cycles, checked 307,200 level-1 words and 45,150 level-2
samples against the model, and released its one job, whose 32 candidates and summary matched
the model's records. It ran beside another netlist run for its first 18 minutes and beside a
CI run for its last 55, so the machine was not quiet. The run on the netlists of commit ``ce6220e`` went at 9.6 to 11.7 ms a cycle and was
stopped near cycle 148,000 with no error logged (the flow tools notes, section "Netlist runs so
far"). The whole ``top_pass0`` has not been run on the netlists. perf on the running test, at
11.2 ms a cycle, put 95% of its samples in the clocked logic of the libraries, shared by the units about as their C++
(``izs_boxcar`` and ``izs_tree1`` 23% each, ``izs_cand`` 19%, ``izs_detrend`` 14%,
``izs_tree2`` 8%). That logic runs once on every rising clock edge in each library, as in the
bench, yet ``izs_tree2`` took about 0.9 ms of each cycle in the test against 0.19 ms alone
(``make pd-vl-rate-tree2``). The
code of the test is 87 MB, against an L3 cache of 36 MB shared by the eight cores, so we take
the whole test to be bound by fetching its code from memory, where a library alone runs mostly
from the cache. The machine offers no hardware counters to perf, so this was not measured
further. If it holds, the rate of the test depends on what else runs on the machine.

The earlier builds, on commit ``61143dd``, had their libraries at ``-O0`` but for the five
smallest. Two runs of them side by side, the shorter form and the whole ``top_pass0``, went at
20 to 35 ms a cycle on a machine loaded by a CI run and were stopped after 1,780 s.

Results
-------

Full-size synthesis
~~~~~~~~~~~~~~~~~~~

``make synth`` on the present RTL (commit ``b3cfbd3``) gave 1,164,844 cells, 263,175
registers, 1,754 macros and 4,107,499 um^2, with setup met by 20 ps on the layout estimate and
no RAM over 4,096 bits built from flops, in 155 s at a peak of 9.5 GB. The 12 macros more
than before hold the ingest FIFO of two frames. Its worst path is the threshold product of a
boxcar lane (``in_thr_reg`` to ``s1_mt_reg``).

``make synth`` on the RTL of release 1.1 (commit ``5d923fa``) gave 1,166,468 cells, 263,166
registers, 1,742 macros and 4,091,073 um^2, with setup met by 17 ps on the layout estimate and
no RAM over 4,096 bits built from flops, in 189 s on 8 threads at a peak of 10.1 GB. Its worst
path is the base accumulator of a detrend lane. A run on ``35ebced`` found the scheduler's array
of last data starts (512 x 10 bits, eight rows a beam) built from flops and failed. That array
now holds one word a beam with a slice per pass (64 x 60 bits). With the slice taken by a
part-select (``084ba94``) the run gave 1,170,708 cells and +79 ps, and with a loop over the
passes (``ea46216``) 1,167,010 cells and -4 ps, its worst path the scale accumulator of a
detrend lane. The proofs of the scheduler saw undefined bits in the part-select, so the slice is
now taken by shifts of the word. The three runs differ only in that select, and the detrend
paths moved by 83 ps between them.

``make synth`` on the six-pass RTL (commit ``f261cb8``) gave 1,111,070 cells, 254,687
registers, 1,742 macros and 4,083,938 um^2, with setup met by 35 ps on the layout estimate and
no RAM over 4,096 bits built from flops. It ran beside other jobs on 8 threads. A run before
the SHED counts of ``izs_cand_out`` were banked by pass found that array (384 x 16 bits) built
from flops and failed. The figures below are those of release 1.0. The layout of the six-pass
RTL is in its own section below.

``make synth`` was run on the design with all eleven units joined in ``izs_top``
(``MAX_BEAMS`` = 64, slow corner), on commit ``968264f``, which holds the RTL of release 1.0. It
took 9 minutes on 2 threads at a peak of 6.8 GB, beside other jobs, and passed. The run before
the change of the writer's live-row count gave 994,545 cells and +26 ps, and the run before the
carry fence, the shut flags of ``izs_scrunch`` and the drop counting of ``izs_ingest`` gave
993,825 cells and +62 ps.

============================================ =================
Figure                                       Value
============================================ =================
Cells                                        997,567
Registers                                    240,932
Area                                         2,903,663 um^2
Macros                                       1,364
Setup slack, layout estimate                 +41 ps
Setup slack, ideal clock, unbuffered         -1,069 ps
RAMs over 4,096 bits built from flops        0
============================================ =================

The macros make up most of the area. The slack that counts is the layout estimate, whose worst
path is the scale accumulator of a detrend lane (``inc_reg`` to ``acc_reg``). The ideal clock
figure takes every fan-out unbuffered. Its worst path runs from the write valid of the tree2
core (``write_valid_reg``) to the flop rows of the small tree2 RAMs, which the buffering of the
layout takes apart, and ``izs_tree2`` alone met every check after layout (below). In the run
before, the worst such path ran from the beam register of ``izs_scrunch`` through the decode
of 64 beams to the shut flags (-1,532 ps).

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

Each row of the table below is one call of ``make pnr PD_BLOCKS=BLOCK`` on 21 December, from
the one ``syn/config.mk`` and ``syn/izs_top.sdc``, with ``PD_THREADS`` 4 for ``izs_tree1`` and
2 for the others up to ``cf43be4``, and 3 for ``izs_tree1`` and ``izs_tree2`` after it. Each
call synthesized the block, laid it out, checked the equivalence of the routed netlist and ran
the reset check of the synthesized netlist, and its summary is the row. The commit column names
the commit at the start of the layout, which for ``izs_wdma``, ``izs_boxcar`` and ``izs_cand``
was also the commit at the start of the call. Every commit named holds the RTL of release 1.0
for its block. ``11ff6ff`` is the first with the present ``izs_wdma``, whose jobs take their live-row
count from the first data sample of the block, and every other unit has the same RTL in all of
them. The ``izs_wdma`` call ran on ``968264f`` with the layout settings of ``2e1e4e4`` (below).
In the steps of a block the commits differ only in the flow: ``132f68b`` is the flow before the
second slew repair of ``izs_tree1`` and ``izs_tree2`` (below), ``10c98ae`` and ``b15ebe6`` add
it, ``9788ff6`` adds the two-link equivalence route of ``izs_ingest`` and ``izs_tree1``, and
``cf43be4`` drops the second slew repair again. ``ce6220e`` and ``11ff6ff`` change only the
netlist tests after ``cf43be4``. ``f76c525`` leaves the buffering moves out of the timing repair
of ``izs_tree2``, ``15c9143`` and ``9d37043`` repair the long wires of ``izs_tree2`` and then
also of ``izs_tree1`` before global routing, and ``6642fca`` takes ``izs_tree1`` off that
repair and sizes up the drivers of its long wires after global routing (below). The
``izs_tree1`` call of ``b15ebe6`` took the two-link route in its equivalence step, because the
route was merged while the block was being routed and that step reads the make include when it
starts. Where a block was run more than once, every call is given, the first above.

Slack is in ps at the WC and BC corners after extraction, and the slew column counts the pins
over their slew limit at WC after extraction (with the worst excess). Cells and area count no
fillers or taps, and include the macros (1 in ``izs_sched``, 8 in ``izs_regs``, 1 in
``izs_rdma``, 41 in ``izs_wdma``, 43 in ``izs_scrunch``, 2 in ``izs_ingest``, 80 in
``izs_tree1``, 512 in ``izs_tree2`` and 2 in ``izs_boxcar``). Every call had no router DRC
violation, no unrouted net and no load violation. The reset column is the check of the
synthesized netlist from unknown register values, and the time column is that of the router's
flow alone. The machine was shared with the other jobs of the team. The earlier calls ran at a
load of 18 to 32 on 8 cores, with at most two blocks in synthesis or layout at a time. The calls
of ``izs_boxcar`` and ``izs_cand`` ran side by side, beside two other layouts, netlist builds
and simulations, at a load of 4 to 24 (15 to 24 for most of the layout), and the call of
``izs_wdma`` ran at a load of 12 to 16.

=========== ===== ======= ======== =========== ======== ======= ======== ======= ============ =========== ===== =======
Block       Beams Commit  Cells    Area um^2   WC setup WC hold BC setup BC hold Slew         Equivalence Reset Time, s
=========== ===== ======= ======== =========== ======== ======= ======== ======= ============ =========== ===== =======
izs_skid    -     cf43be4      316        40.3   1116.4    26.3   1272.1    24.4 0            proved      pass       82
izs_fifo    -     cf43be4      647        83.6    969.3    25.5   1199.7    23.2 0            proved      pass       70
izs_regs    64    10c98ae   10,903     8,638.8    300.3    71.8    625.1    24.5 0            proved      pass      165
izs_sched   8     10c98ae   26,056     5,017.5    273.1    60.4    651.8    10.5 0            proved      pass      283
izs_rdma    64    10c98ae   17,558     5,089.3    625.1    55.5    740.1     9.0 0            proved      pass      126
izs_wdma    8     968264f   59,834   120,117.2    150.7    55.5    514.2    17.6 0            proved      pass    1,123
izs_ingest  8     10c98ae   43,569     9,378.5    250.3    37.7    631.2     9.7 0            no answer   pass      262
izs_ingest  8     9788ff6   43,569     9,378.5    250.3    37.7    631.2     9.7 0            proved      pass      228
izs_scrunch 64    9788ff6   52,671   130,806.6     79.6    47.8    799.6    12.8 0            proved      pass      342
izs_tree1   8     132f68b  261,368   250,207.7     18.7    52.6    492.9    11.6 1 (1.1 ps)   no answer   pass    3,953
izs_tree1   8     b15ebe6  261,745   250,239.3     16.0    52.9    493.2    12.4 2 (6.4 ps)   proved      pass    2,889
izs_tree1   8     9d37043  250,378   249,198.9    -39.5    41.8    491.0     6.1 65 (56.3 ps) proved      pass    1,828
izs_tree1   8     6642fca  261,368   250,408.0     17.6    53.4    492.6    11.7 0            proved      pass    1,244
izs_tree2   64    132f68b  158,030   198,936.6    135.8    36.9    807.0    10.3 1 (11.8 ps)  proved      pass    4,503
izs_tree2   64    10c98ae  158,077   198,942.6    135.3    36.6    807.4    10.5 2 (14.7 ps)  proved      pass    2,161
izs_tree2   64    f76c525  159,020   199,088.6     75.5    37.1    774.1    10.3 1 (51.5 ps)  proved      pass    1,565
izs_tree2   64    15c9143  158,534   199,032.9    104.2    37.0    800.1    10.0 0            proved      pass    1,215
izs_detrend 64    cf43be4  122,830    17,419.5    102.0    23.4    461.6     8.5 0            proved      pass      474
izs_boxcar  64    ce6220e  231,018    34,923.8    183.6    29.9    594.8     7.7 0            proved      pass      955
izs_cand    8     ce6220e  218,098    34,873.1    111.0    37.7    495.8    10.0 0            proved      pass      819
=========== ===== ======= ======== =========== ======== ======= ======== ======= ============ =========== ===== =======

Every block in the table met every check in its last call. ``izs_tree1`` and ``izs_tree2`` did
so with the slew steps of ``6642fca`` and ``15c9143``, and missed slew limits at WC in every
earlier call. ``izs_wdma`` did so with the floorplan hook and hold margin of ``2e1e4e4``
(below). The routed netlist of the first ``izs_tree1`` call was proved equal in a call of
``make pd-eq-tree1`` of its own (see Equivalence in two links), and those of its later calls
inside the call. The unit test ``sched_flow`` passed on the synthesized netlist
of ``izs_sched`` on commit ``95e48d3`` (``make pd-netlist-test``). No call with the netlist
tests (``PD_NETLIST_TESTS=1``) was run on 21 December.

The calls of ``izs_boxcar`` and ``izs_cand`` gave exactly the figures of their last runs on
commit ``d241bcf``, which had gone through the same steps as separate make targets (``make
pd-block-BLOCK pd-reset-BLOCK``), in every column but the time. Their RTL is the same in both
commits. The router's flow took 955 s and 819 s, where it had taken 3,159 s and 2,567 s on
``d241bcf``, and the worst slew slack at WC was +51.6 ps and +76.0 ps. We ran each call under
``/usr/bin/time`` and sampled the memory of all its processes every 15 s. The call column is the
largest sampled sum, or the peak of the largest process where that was higher, and the other
columns are the peaks of each step. The ``izs_wdma`` row is its first call on the RTL of
release 1.0 (``11ff6ff``), in which synthesis ended between two samples.

=========== ======= ====== =========== =========== =========
Block       Call    Router Equivalence Synthesis   Wall, s
=========== ======= ====== =========== =========== =========
izs_boxcar  3.2 GB  3.0 GB 2.9 GB      1.1 GB          1,152
izs_cand    4.2 GB  2.7 GB 4.0 GB      1.1 GB          1,064
izs_wdma    2.2 GB  2.2 GB 0.6 GB      not sampled       569
=========== ======= ====== =========== =========== =========

The calls of ``izs_boxcar`` and ``izs_cand`` took at most 6.9 GB together, while both were in
equivalence.

On the RTL of release 1.0 the first call of ``izs_wdma`` (commit ``11ff6ff``, the flow of that commit)
missed the slew limit of 320 ps at WC on 12 pins, by up to 221.1 ps. The pins lie on three
nets of the input skid buffer (``u_in_skid``), each driven by an ``INVxp33`` behind one bit of
``skid_data_reg`` (bits 108, 124 and 126) and loading an AO332 and an AO32. The nets have 57 to
67 um of wire and 10 to 12 fF, and the drivers reach 474 to 541 ps. Synthesis had mapped the
drivers to ``INVx1``, and the xp cells are on the dont-use lists of synthesis and of the
platform. The floorplan step of the flow sets no dont-use list before its timing repair, which
resized 2,105 cells on wire-load models and left 1,962 xp cells in the design, these three
among them. In global routing the timing repair that follows the slew repair put in 1,338 hold
buffers and moved these cells, which left the far load of each net some 50 um from its driver,
and no slew repair follows. A call on commit ``ce6220e``, whose ``izs_wdma`` is the RTL before
the change, gave exactly the figures of the earlier ``b15ebe6`` call, although its routed
netlist also holds 1,035 xp cells, so the miss follows from the new netlist (24,039 cells
against 23,606) and not from a change of the flow.

``syn/config.mk`` now sets the dont-use list before the floorplan's timing repair for
``izs_wdma`` (``syn/floorplan_dont_use.tcl``), which left no xp cell after the floorplan,
against 1,309 without it. The other blocks met every check without the hook and were not laid
out again with it. With the hook, hold at BC ended 3.2 ps short with the hold margin of 10 ps,
and 4.0 ps short with 20 ps, each time on an input path from ``cw_data`` to the write queue
with no hold buffer. With a margin of 15 ps the call met every check (the row above). That call
ran on commit ``968264f`` with the ``syn/config.mk`` and ``syn/floorplan_dont_use.tcl`` that
commit ``2e1e4e4`` holds, at a load of 12 to 16.

An earlier ``izs_wdma`` run, on commit ``95e48d3``, missed setup at WC by 1.2 ps from the input
``cw_valid`` to the write-response queue. The carry fence had put the job end ahead of the carry
record in the queue's word select, so the carry input passed two select levels, behind the long
hold-repair chains that every input of a unit gets (the clock reaches its registers some 390 ps
after the port, while the minimum input delay is 50 ps). The job end now takes the last branch
of the select, which it can, because a marker that could load holds the queue's room.

Two earlier ``izs_scrunch`` runs on commit ``66b450f``, before the shut flags, each missed once:
one slew pin 4.9 ps over at WC without the slew margin, and BC hold by 9.0 ps with the 10%
margin that ``syn/config.mk`` now sets for every block.

Layout of the six-pass RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit's RTL changed for six passes, so each unit had its own call of ``make pnr
PD_BLOCKS=BLOCK`` again. The primitives ``izs_skid`` and ``izs_fifo`` did not change and were
not laid out again. The calls ran on 21 and 22 December from two clones of the same tree, at
``PD_THREADS`` 3 for ``izs_tree1``, ``izs_tree2``, ``izs_boxcar``, ``izs_cand`` and
``izs_detrend`` (at most two calls at once) and 2 for the others (one at a time), beside a CI
run, the perf runs, the accuracy runs and the netlist test, at a load of 6 to 35 on 8 cores.
The RTL of ``4248d31`` and ``17b6dc3`` is the same. A commit marked with a star ran with layout
settings that the commit did not yet hold. They are those of ``syn/config.mk`` now, where a
block was run more than once with the settings of its best call. Memory is the largest sampled
sum over the call's processes.

=========== ===== ======== ======== =========== ======== ======= ======== ======= ============ =========== ===== ======= ======
Block       Beams Commit   Cells    Area um^2   WC setup WC hold BC setup BC hold Slew         Equivalence Reset Time, s Memory
=========== ===== ======== ======== =========== ======== ======= ======== ======= ============ =========== ===== ======= ======
izs_regs    64    17b6dc3*   11,719     8,703.7    223.0    78.8    558.8    27.7 0            proved      pass       58 -
izs_sched   8     17b6dc3*   35,626     7,436.4    243.9    60.0    561.9    13.1 0            no answer   pass      125 1.2 GB
izs_rdma    64    17b6dc3*   19,382     5,220.0    623.4    56.9    732.4     9.7 0            proved      pass       63 0.5 GB
izs_wdma    8     17b6dc3    68,356   165,904.1    -39.7    55.1    432.3    15.5 1 (7.9 ps)   no answer   pass      365 3.3 GB
izs_wdma    8     17b6dc3*   70,387   165,984.7    -21.9    59.6    444.0    12.0 0            no answer   pass      456 2.9 GB
izs_wdma    8     17b6dc3*   65,792   165,670.0    120.6    53.8    506.6    11.4 0            no answer   pass      542 2.9 GB
izs_ingest  8     17b6dc3*   44,699     9,523.1    234.4    39.2    743.8     9.3 0            proved      pass      100 0.9 GB
izs_scrunch 64    17b6dc3*   64,909   215,839.6    -57.5    21.8    753.3     6.0 0            proved      pass      206 2.8 GB
izs_scrunch 64    17b6dc3*   68,525   216,257.5      1.7    27.8    700.7    -0.3 0            proved      pass      232 2.8 GB
izs_scrunch 64    17b6dc3*   84,360   217,407.9      4.5    61.0    699.1   -13.4 0            proved      pass      249 2.8 GB
izs_tree1   8     4248d31  -        -           -        -       -        -       -            not run     pass      940 4.8 GB
izs_tree1   8     4248d31*  295,269   354,845.4   -210.3    40.3    436.0   -13.1 1 (1.8 ps)   proved      pass    1,540 6.1 GB
izs_tree1   8     4248d31*  278,346   354,116.7   -168.3    55.7    446.2     4.2 0            proved      pass    2,122 5.5 GB
izs_tree2   64    4248d31  -        -           -        -       -        -       -            not run     pass      683 2.7 GB
izs_tree2   64    4248d31* -        -           -        -       -        -       -            not run     pass      723 2.3 GB
izs_tree2   64    4248d31*  168,424   199,573.8    123.5    41.9    779.5    10.1 2 (5.3 ps)   proved      pass    1,278 4.5 GB
izs_detrend 64    4248d31   119,226    16,990.9     86.0    38.1    526.3     8.0 0            proved      pass      494 2.4 GB
izs_boxcar  64    4248d31   240,468    35,683.2    141.3    33.3    501.1     8.7 0            proved      pass      274 3.5 GB
izs_cand    8     4248d31   230,440    36,581.2    128.2    37.4    501.4    10.6 0            no answer   pass      640 5.0 GB
=========== ===== ======== ======== =========== ======== ======= ======== ======= ============ =========== ===== ======= ======

``izs_regs``, ``izs_rdma``, ``izs_ingest``, ``izs_detrend`` and ``izs_boxcar`` met every check
in their first call. No call that routed had a router DRC violation, an unrouted net or a load
violation. The others miss as follows, each after two attempts in the layout settings.

- ``izs_tree1`` grew from 80 to 116 delay-line macros. With the settings of release 1.0, global
  routing stopped on congestion in a 30 um channel between two facing columns of macros, where
  placement had packed some 7,800 cells. A density of 0.50 routed it, and a utilization of 50%
  on top shrank the die from 925 to 827 um and the clock latency from 737 to 937 ps to 595 to
  909 ps. Hold and slew then pass, and the worst path between registers has +47.7 ps, but 640
  ends of paths from or to a port miss setup at WC, by up to 168.3 ps. The worst runs from the
  input ``scr_beat[0]`` to ``slot_base_reg[1][3]``, where 44 hold buffers take 1,732 ps of its
  2,333 ps. The minimum input delay of 50 ps against a clock tree of 600 to 900 ps makes hold
  repair pad every input path, and the padding costs its full delay at WC. The read path from
  the delay lines to the lanes met synthesis with 0 ps to spare and was about -120 ps on the
  global-route estimate of both routed calls. The fix belongs to the RTL (a register stage on
  the inputs and on that read path) or to the constraints.
- ``izs_tree2`` stopped in global routing with the settings of release 1.0 (10% of the die over
  capacity, in pockets between the tile macros) and with a density of 0.45 (5%). With halos of
  5 um on top it routes and meets timing, and two pins end 5.3 ps over the slew limit at WC.
  Their net, driven by a buffer that the slew repair placed 24 um away, detours 189 um through a
  congested area after the later timing repair, and no slew repair follows.
- ``izs_scrunch`` grew from 43 to 72 macros and 21,150 to 30,524 cells in synthesis. Its clock
  tree reaches the registers 465 to 795 ps after the port, and the global-route estimate puts
  the clock some 90 ps later than extraction does, so input paths padded for hold miss setup at
  WC after extraction (-57.5 ps, from ``ing_beam[0]`` to ``offset_reg[4]``). A setup margin of
  150 ps met setup by 1.7 ps and missed hold at BC by 0.3 ps, on the input path from
  ``ing_start[0]`` to ``kind_in_reg[0]``. A third call with a hold margin of 20 ps as well put in
  20,780 hold buffers and missed hold by 13.4 ps, and the margin was taken out again. Clock tree settings tried on the placed
  design alone lowered no latency. A register on ``ing_beam`` and ``ing_sample`` ahead of the
  offset adder would take these ports off the short and long paths at once.
- ``izs_wdma`` has the same estimate error at its input skid buffer, some 140 ps. It met every
  layout check with the driver sizing of ``izs_tree1`` and the setup margin of 150 ps.
- ``izs_wdma``, ``izs_sched`` and ``izs_cand`` got no answer from the direct equivalence job
  within its time. For ``izs_cand`` the two-link route (below) proved both links on the routed
  netlist of its call, in a ``make pd-eq-cand`` of its own after ``cand`` joined ``PD_EQ_CUT``
  (commit ``661c7ea``, 16 s and 53 s). For ``izs_wdma`` and ``izs_sched`` the first link proved
  and the second gave no answer, with a difference that rests on an open bit of the RTL. At 8
  beams with six passes their per-stream arrays have 48 entries, where four passes gave 32, and
  synthesis warns that reads of them can pass the end, where the RTL gives an unknown value.
  This is the likely cause and has not been tested. The RTL fix is an index that cannot pass
  the end, or arrays of a power of two.

The layout of release 1.0 in the table before is on the four-pass RTL.

Layout after the closure fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The fixes that followed the six-pass layout changed the RTL of ``izs_wdma`` (closes taken at
once, stream rows), ``izs_sched`` (stream rows), ``izs_tree1`` and ``izs_scrunch`` (input
register slices, the delay-line read register of tree1), ``izs_rdma``, ``izs_tree2`` and
``izs_detrend`` (the job hand-over and the fill ahead of the drain) and the record stream of
``izs_cand`` (stream rows of its SHED counters). Per-stream arrays now have MAX_BEAMS x 8 rows
indexed {beam, pass}, and the elaboration check warns of no read past an array's end. The calls
below ran on 22 December, one call of ``make pnr PD_BLOCKS=BLOCK`` per unit at ``PD_THREADS`` 2
or 3, beside other calls, the perf and accuracy runs and a CI run, at a load of 10 to 31 on 8
cores. Memory is the largest process or the largest sampled sum over the call's processes,
whichever is larger.

The first table holds the calls on the new RTL of each unit. They ran before the limit on RAM
macro inputs, so their ``Slew`` column does not count RAM input pins.

=========== ===== ======== ======== =========== ======== ======= ======== ======= ============ =========== ===== ======= ======
Block       Beams Commit   Cells    Area um^2   WC setup WC hold BC setup BC hold Slew         Equivalence Reset Time, s Memory
=========== ===== ======== ======== =========== ======== ======= ======== ======= ============ =========== ===== ======= ======
izs_sched   8     a1fbca2    40,549     8,141.2     52.4    60.0    512.3    15.0 0            proved      pass      175 1.0 GB
izs_wdma    8     4f4267d    65,159   165,640.6    131.0    59.7    500.3     7.8 0            proved      pass      632 2.8 GB
izs_scrunch 64    267e12b    71,929   216,450.7     20.8    58.0    771.7    11.6 0            proved      pass      513 2.8 GB
izs_tree1   8     681bab0   224,932   348,324.1    -94.3     6.3    705.6   -28.6 0            proved      pass    1,502 5.8 GB
izs_tree1   8     37e9967   223,605   348,096.2    178.4    26.3    693.8     9.8 1 (8.3 ps)   proved      pass    2,082 6.2 GB
izs_tree1   8     c1198c3   222,357   348,243.5    104.9    54.9    631.1    15.5 0            proved      pass    1,774 6.2 GB
=========== ===== ======== ======== =========== ======== ======= ======== ======= ============ =========== ===== ======= ======

- ``izs_sched`` and ``izs_wdma`` are now proved by the direct equivalence job, in 43 s and 16 s.
  Their stream arrays of a power of two were the cause of the earlier missing answers, since
  the same units on the old RTL still get no answer (second table).
- ``izs_sched`` keeps 52.4 ps at WC, against 243.9 ps before. Its worst path runs from the
  writer's event input ``wb_blk`` through the job-slot lookup of the hard shed to
  ``tc_valid_reg``, and the job-slot arrays that the lookup reads grew from 192 to 256 entries.
- ``izs_scrunch`` met every check in its first call. Every ``ing_*`` input now ends at a register
  of the input slice, and the worst WC path (``scr_ready`` to the output queue pointer, +20.8
  ps) is hold padding with no logic on it.
- The first ``izs_tree1`` call had ``izs_skid`` on its input. The skid's valid input enables every
  data register, so the hold padding of the data inputs landed on the valid's path as well
  (-94.3 ps at WC). BC hold missed by 28.6 ps at a pin of the pair queue macro. The slice was
  then written out in ``izs_tree1.v`` with data registers that load on internal state alone,
  which met setup and hold and left one pin 8.3 ps over its slew limit on 84 um of wire behind
  an ``OR5x1``, a gate that the driver sizing of ``syn/long_wire_drivers.tcl`` does not touch. A
  slew margin of 15% for ``izs_tree1`` (third call) met every check, with 6.1 ps of slew slack
  left. The BC hold slack at the pair queue pin moved between -28.6 and +15.5 ps over the three
  calls with no change near it, so a later call can miss there by a few ps. The delay-line read
  path is not among the worst paths of any of the three calls. Its own slack was not extracted.
- ``izs_rdma``, ``izs_tree2``, ``izs_detrend`` and ``izs_cand`` were laid out on their new RTL
  later, with the limit (last table of this section).

The second table holds the calls with the limit on RAM macro inputs (commit ``ee7ae2c``), on the
RTL of commit ``a3c4436``, which is the six-pass RTL before the fixes. Its ``Slew`` column counts
RAM input pins, and the column after it gives the RAM input pins over the 227 ps edge of the
macro tables and the worst slew of a RAM input pin. The control call of ``izs_wdma`` read the
platform libraries (``ee7ae2c-dirty``) and reproduced the third ``izs_wdma`` call of the six-pass
table exactly.

=========== ===== ============== ======== =========== ======== ======= ======== ======= ===== ================= =========== ======= ======= ======
Block       Beams Commit         Cells    Area um^2   WC setup WC hold BC setup BC hold Slew  RAM inputs over   Equivalence Reset   Time, s Memory
=========== ===== ============== ======== =========== ======== ======= ======== ======= ===== ================= =========== ======= ======= ======
izs_wdma    8     ee7ae2c          97,615   168,282.7     81.9    55.8    512.2    12.6 0     0 (120.1 ps)      no answer   pass        763 3.6 GB
izs_wdma    8     ee7ae2c-dirty    65,792   165,670.0    120.6    53.8    506.6    11.4 0     6,168 (811.6 ps)  no answer   pass        668 3.0 GB
izs_boxcar  64    ee7ae2c         244,968    36,149.7    127.7    35.3    505.4     7.5 0     0 (98.2 ps)       proved      pass        561 3.4 GB
izs_regs    64    ee7ae2c          11,924     8,737.7    220.1    79.7    563.5    28.3 0     0 (96.7 ps)       proved      pass         63 0.5 GB
izs_rdma    64    ee7ae2c          18,844     5,170.9    640.4    56.8    733.3    11.7 0     0 (90.0 ps)       proved      pass         87 0.5 GB
izs_sched   8     ee7ae2c          35,500     7,428.2    222.2    55.1    570.2    12.4 0     0 (93.7 ps)       no answer   pass        140 1.3 GB
izs_ingest  8     ee7ae2c          44,530     9,510.5    203.4    35.0    746.0    10.0 0     0 (97.0 ps)       not run     not run     144 0.9 GB
izs_cand    8     ee7ae2c         230,440    36,581.2    128.2    37.4    501.4    10.6 0     no macro          proved      pass        558 3.2 GB
=========== ===== ============== ======== =========== ======== ======= ======== ======= ===== ================= =========== ======= ======= ======

- The limit costs ``izs_wdma`` 31,823 cells and 1.6% of area. The slew repair after placement put
  in 9,496 buffers (2,182 without the limit) and the hold repair after global routing 12,556
  (2,975 without), most of them on the write queue of ``u_burst`` and on ``wd_in`` of the packing
  macros. WC setup went from +120.6 to +81.9 ps.
- ``izs_regs`` and ``izs_rdma`` ran in one call. ``izs_ingest`` ran as ``make pd-layout-ingest``,
  without equivalence and the reset check, because its two-link equivalence takes up to 1,791 s.
  ``izs_cand`` holds no macro at 8 beams and proved in two links.
- ``izs_scrunch``, ``izs_tree1`` and ``izs_tree2`` were laid out with the limit later, on the
  present RTL (last table of this section).

``izs_wdma`` and ``izs_sched`` then ran on their new RTL with the limit, in one call of ``make pnr
PD_BLOCKS="wdma sched"`` at ``PD_THREADS`` 2 on commit ``f52cc94``, whose RTL is that of the
first table. Both met every check, and the direct equivalence job proved them in 16 s and 27 s.
A call of ``izs_rdma``, ``izs_scrunch``, ``izs_detrend``, ``izs_tree1`` and ``izs_tree2`` on the
same RTL was stopped unfinished, and its figures are not used.

=========== ===== ======== ======== =========== ======== ======= ======== ======= ===== ================= =========== ===== =======
Block       Beams Commit   Cells    Area um^2   WC setup WC hold BC setup BC hold Slew  RAM inputs over   Equivalence Reset Time, s
=========== ===== ======== ======== =========== ======== ======= ======== ======= ===== ================= =========== ===== =======
izs_wdma    8     f52cc94    86,176   166,802.1    109.4    59.3    504.8    14.4 0     0 (123.2 ps)      proved      pass      468
izs_sched   8     f52cc94    40,330     8,128.6    113.4    59.6    493.8    11.9 0     0 (94.1 ps)       proved      pass      139
=========== ===== ======== ======== =========== ======== ======= ======== ======= ===== ================= =========== ===== =======

The last calls ran on commit ``084ba94``, in which the scheduler keeps its last data starts in a
word per beam (the full-size synthesis had found its array of eight rows a beam built from
flops), and ``izs_sched`` once more on ``5d923fa``, the RTL of this tree, which selects the
slice of that word by shifts. They are one call of ``make pnr PD_BLOCKS=BLOCK`` per unit, one after
the other at ``PD_THREADS`` 8, with the limit on RAM macro inputs, beside the STOP and beam runs
of ``make perf-stop`` and ``make perf-beams``, the RTL runs of ``make accuracy`` and the build of
the netlist test, at a load of 6 to 14 on 8 cores. Time is the wall time of the call, and memory
the peak of its largest process.

=========== ===== ======== ======== =========== ======== ======= ======== ======= ===== ================= =========== ===== ======= ======
Block       Beams Commit   Cells    Area um^2   WC setup WC hold BC setup BC hold Slew  RAM inputs over   Equivalence Reset Time, s Memory
=========== ===== ======== ======== =========== ======== ======= ======== ======= ===== ================= =========== ===== ======= ======
izs_rdma    64    084ba94    18,206     5,135.2    494.8    50.4    643.1     8.9 0     0 (90.4 ps)       proved      pass       52 0.5 GB
izs_sched   8     084ba94    39,665     8,059.1    153.1    44.8    541.6    11.9 0     0 (97.2 ps)       proved      pass      120 1.0 GB
izs_detrend 64    084ba94   121,260    17,216.0     84.2    37.4    521.0     9.7 0     no macro          proved      pass      245 2.3 GB
izs_cand    8     084ba94   237,268    37,306.4    105.7    27.3    520.9    10.5 0     no macro          proved      pass      326 3.3 GB
izs_scrunch 64    084ba94    67,864   216,176.4    215.8    57.8    838.1    14.7 0     0 (105.1 ps)      proved      pass      163 2.9 GB
izs_tree2   64    084ba94   178,956   200,346.8    199.3    38.5    848.0    10.5 0     0 (102.6 ps)      proved      pass      549 5.2 GB
izs_tree1   8     084ba94   250,680   349,432.0     25.5    49.2    749.6    10.9 0     0 (111.9 ps)      proved      pass      794 5.9 GB
izs_ingest  8     084ba94    44,530     9,510.5    203.4    35.0    746.0    10.0 0     0 (97.0 ps)       proved      pass      121 0.9 GB
izs_sched   8     5d923fa    39,690     8,051.4    137.4    33.1    578.2    10.2 0     0 (91.3 ps)       proved      pass      135 0.9 GB
=========== ===== ======== ======== =========== ======== ======= ======== ======= ===== ================= =========== ===== ======= ======

- Every unit above meets every check in its first call on this RTL. ``izs_cand``, ``izs_tree1``
  and ``izs_ingest`` are proved in two links, the others by the direct job.
- ``izs_sched`` keeps 153.1 ps at WC on ``084ba94`` and 137.4 ps on ``5d923fa``, against 113.4
  ps on ``f52cc94``. The two differ only in how the slice of the last-start word is selected.
  The routed netlist of ``5d923fa`` was also run through the direct equivalence job against the
  RTL of ``084ba94`` (``make pd-eq-sched`` in a tree of ``084ba94``, with the stages of the
  ``5d923fa`` synthesis as hints), which proved them equal in 20 s. The other units have the
  same RTL in both commits.
- ``izs_scrunch`` and ``izs_tree2`` meet every check with the limit, which they had not been laid
  out with before. ``izs_tree2``, whose six-pass call had ended two pins 5.3 ps over the slew
  limit, has no pin over it.
- ``izs_tree1`` met every check in its first call with the limit, with 25.5 ps of WC setup
  slack against 104.9 ps in its last call without it, and 28,323 cells more than that call.
- ``izs_ingest`` has the RTL of its ``ee7ae2c`` call and gives the same layout. Its equivalence
  and reset check, not run in that call, pass here (two links, 1.6 s and 22.4 s).
- With ``izs_wdma`` (``f52cc94``) and ``izs_regs`` and ``izs_boxcar`` (``ee7ae2c``), whose RTL has not
  changed since those calls, and ``izs_ingest`` on ``b3cfbd3`` (below), every unit of this tree has met every check on its present RTL with
  the limit. The primitives ``izs_skid`` and ``izs_fifo``, which hold no macro, are unchanged
  since release 1.0 and met every check then.

The ingest FIFO of two frames (commit ``b3cfbd3``) changed ``izs_ingest`` alone. Its call of
``make pnr PD_BLOCKS=ingest`` at ``PD_THREADS`` 3, in a copy of that commit beside
``make perf-edges`` and the netlist test, met every check. Time is the wall time of the call.
The reset column is the check as it now judges control outputs (every one-bit output unless the
unit's payload list names it with its strobe), in which ``ing_boundary`` and ``ing_idle`` are
controls.

=========== ===== ======== ======== =========== ======== ======= ======== ======= ===== ================= =========== ===== ======= ======
Block       Beams Commit   Cells    Area um^2   WC setup WC hold BC setup BC hold Slew  RAM inputs over   Equivalence Reset Time, s Memory
=========== ===== ======== ======== =========== ======== ======= ======== ======= ===== ================= =========== ===== ======= ======
izs_ingest  8     b3cfbd3    47,464    12,567.9    210.6    36.7    617.8     9.5 0     0 (89.2 ps)       proved      pass      118 1.0 GB
=========== ===== ======== ======== =========== ======== ======= ======== ======= ===== ================= =========== ===== ======= ======

- The FIFO takes 4 macros at 8 beams where it took 2, and the unit grows by 2,934 cells and
  3,057 um^2. The two links of its equivalence took 1.6 s and 23.8 s.
- The reset check as it now judges control outputs (``make pd-reset-BLOCK``) also passed on the
  synthesized netlists of the other twelve blocks at their layout sizes, on commit ``13380c5``,
  whose RTL of those blocks is this tree's. No control output was unknown after the reset in
  any of them.

Equivalence in two links
~~~~~~~~~~~~~~~~~~~~~~~~

Every block but ``izs_ingest``, ``izs_tree1`` and ``izs_cand`` is proved in one job, the routed
netlist against the RTL reference with the synthesis stages as hints. For the first two the
single job gave no answer within 3,600 s, because the checker found no relation between the
registers of the two designs and the reset leaves most of them unset, and the six-pass
``izs_cand`` gave none within 1,215 s. We prove them in two links instead
(``make pd-eq-BLOCK``, also the equivalence step of ``make pnr``, for the blocks of
``PD_EQ_CUT``), and the step passes only when both links exit with 0:

- The routed netlist against the synthesized netlist, with the registers paired by name and
  the strict mode. Layout only adds buffers and resizes cells, so every register has its
  partner, and the link holds from any state.
- The synthesized netlist against the RTL, with the registers cut out of both designs along
  the register record of synthesis. A kept register becomes a shared input and its next
  value a compare point, a merged one takes its partner, a constant one its constant, and an
  unused one a free input, and each of their next values is compared too. The checker then
  compares two designs without state. This shows that for every state of the netlist, the RTL
  started in the related state gives the same outputs, macro pins and next state on every
  clock. No reset is assumed.

Two things are let off in the second link. An unknown value of the RTL may take any value,
and these come from reads past the end of an array that the unit alone can address but the
engine never does (``age_next_reg`` of ``izs_tree1``, indexed by the six-bit beam field at
8 beams, and ``start_reg`` and ``start_kind_reg`` of ``izs_ingest``). The check of glitches on
control pins is off, because the cut design presents macro address pins as compare points
where the checker expects a pulse. The link also relies on the register names in the record
of synthesis, which the first link and the reset check of the netlist do not test.

=========== ========================== =========================== ============
Block       Routed against synthesized Synthesized against the RTL Call
=========== ========================== =========================== ============
izs_ingest  20 s, 0.15 GB              413 s, 0.69 GB              ``make pd-eq-ingest``, 1 thread
izs_tree1   53 s, 0.59 GB              137 s, 1.24 GB              ``make pd-eq-tree1``, 2 threads
=========== ========================== =========================== ============

Both rows are of commit ``c1f03c0``. The ``izs_tree1`` row is the routed netlist of the
``132f68b`` call below, whose own equivalence step had run the single job. A copy of the tree1
netlist with a planted fault gave exit 1 in 290 s. Before the cut, three other ways gave no
answer on the synthesized ``izs_ingest`` against its RTL: the single job (900 s), the reset
with unset registers coupled (600 s), and registers paired by name (refused). The cut without
the stage hints left 7,603 points undecided after 1,800 s. A miter in the open synthesis tool
proved nothing within 10 minutes, so no open tool is in the route.

Slew in ``izs_tree1`` and ``izs_tree2``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flow is deterministic here. The calls of ``132f68b`` gave exactly the figures of the
earlier runs with the same settings (``izs_tree1`` on ``d241bcf``, ``izs_tree2`` on
``80369ca``), so a single call shows the effect of a setting.

The pins over their limit after extraction, and their nets, were these:

- ``izs_tree1``, ``132f68b``: ``_240450_/B`` at 321.1 ps. Its net is driven by ``rebuffer54513``
  (BUFx3) behind an AO332 gate, and has one load. The buffer and its net are already in
  ``3_4_place_resized.odb``, so timing driven global placement put it in, not the timing repair.
  The pins are some 92 um apart, and the wire is 270 um after detailed routing (297 um after global
  routing), 40.5 fF.
- ``izs_tree2``, ``132f68b``: ``rebuffer48880/A`` at 331.8 ps. Its net is driven by
  ``rebuffer48878`` (BUFx10) behind ``rebuffer48877`` (BUFx2), a chain of the timing repair's
  buffers behind an AO332 gate with three loads in all. The driver stands at x = 33 um and the
  far load at (212, 395) um, with 58 tile macros in the box between them, and the wire is
  324 um (359 um after global routing), 55.9 fF.
- ``izs_tree1``, ``b15ebe6``: ``remap64315/A`` and ``hold_reg[214]/D`` of ``g_bank[3]``, both at
  326.4 ps on one net. It is driven by ``remap141130`` (OR5x2), logic that the timing repair
  rebuilt, and its two loads lie some 50 um away at the end of 192 um of wire (32.1 fF).
- ``izs_tree2``, ``10c98ae``: ``rebuffer48880/A`` again at 334.7 ps, and ``rebuffer49073/A`` at
  330.4 ps, on a net that runs the same way from ``rebuffer49071`` (BUFx12f) at x = 33 um,
  331 um long.

None of these nets has an antenna diode, and detailed routing left each wire shorter than the
global route or at most 4 um longer, so neither the diodes of the last antenna repair nor the
detailed route added the load. No register with a wide fan-out drives them, so no register was
split in the RTL. Each net is a long wire behind a buffer or a gate of the timing repair or of
timing driven global placement. The timing repair after global routing comes after the slew repair
there and keeps no slew margin, and by the global-route estimate it left 189 pins of ``izs_tree1``
over the limit (``_240450_/B`` at 411 ps) and 29 of ``izs_tree2``. The estimate is pessimistic for
most nets and not for all, so a margin on it does not bound the slew after extraction.

We tried these settings, each in one run per unit:

- a 20% slew margin, in earlier runs. ``izs_tree2`` went from two pins (up to 17.9 ps) to one
  (11.8 ps) and keeps it. ``izs_tree1`` went from one pin (1.1 ps) to three (up to 7.2 ps) and
  missed setup at WC by 7.9 ps, so it keeps 10%;
- a second slew repair after the timing repair of global routing, ``repair_design`` with the
  unit's margin in a ``POST_GLOBAL_ROUTE_TCL`` hook (commit ``10c98ae``). It repaired 322 nets of
  ``izs_tree1`` and 39 of ``izs_tree2``, but 12 and 51 drivers stayed short of the margin, and
  each unit ended with two pins over (up to 6.4 and 14.7 ps). The hook was dropped again in
  commit ``cf43be4``.

The chain of ``rebuffer48880`` comes from the timing repair after clock tree synthesis. Timing
driven global placement puts in some 59,000 buffers named ``rebufferN``, and the repair after
clock tree synthesis removed 22,195 buffers and inserted 8,362 under names of the same form.
``4_cts.odb`` of each call below holds ``rebuffer48877`` (BUFx2) and ``rebuffer48878`` (BUFx10)
at x = 33 um and ``rebuffer48880`` (BUFx2) at (212, 395) um, on the nets named above, while in
``3_4_place_resized.odb`` these names belong to buffers of other sizes, places and nets. The
timing repair of global routing put no buffer on these nets. The calls of ``1ae0394`` and
``15c9143`` change nothing before global routing, and in their ``4_cts.odb`` the chain has the
cells and places that the ``132f68b`` call reported.

Three more settings were tried in ``izs_tree2``, one call each:

- ``f76c525`` leaves the buffer and split moves out of the timing repair
  (``SETUP_MOVE_SEQUENCE`` of ``unbuffer,sizeup,sizedown,swap,clone,vt_swap``). The repair after
  clock tree synthesis still inserted 9,045 buffers and built the same chain, and the call ended
  with ``rebuffer48880/A`` at 371.5 ps, on 333 um of wire from the BUFx10, and with 75.5 ps of
  setup slack at WC. The setting was dropped again.
- ``1ae0394`` runs ``repair_design -max_wire_length 200`` with the unit's slew margin after the
  timing repair of global routing (``POST_GLOBAL_ROUTE_TCL``). It found 389 long wires and
  inserted 498 buffers in 329 nets, but left both nets as they were, with their BUFx10 and
  BUFx12f drivers and some 300 um of Steiner length. The call was stopped in detailed routing
  and has no summary.
- ``15c9143`` runs the same repair before global routing (``PRE_GLOBAL_ROUTE_TCL``), followed by
  detailed placement. On the placement estimate it found 385 long wires and 250 slew
  violations, resized 341 cells and inserted 436 buffers in 237 nets. It cut neither of the two
  nets, and sized their drivers ``rebuffer48878`` and ``rebuffer49071`` up to BUFx24. The call
  met every check. Its worst slew pin is ``rebuffer48880/A`` again, at 305.3 ps on 329 um of
  wire (57.8 fF), 14.7 ps inside the limit. A slew repair alone, ``repair_design -slew_margin
  20`` on the same ``4_cts.odb`` with the WC libraries, run outside the flow, also sized
  ``rebuffer48878`` to BUFx24, so it is the added slew repair after the timing repair, and not
  the length limit, that mends this net.

In ``izs_tree1`` the same repair before global routing (``9d37043``) found 5,232 long wires
and changed 5,233 nets, with 7,001 new buffers. The call ended 39.5 ps short of setup at WC, with
65 pins over the slew limit by up to 56.3 ps. The worst of them sit behind small buffers on
wires that detour around the delay-line macros, which the placement estimate does not see.
``_251064_/B`` is driven by ``load_slew146165`` (BUFx4) 83 um away over 300 um of wire, and
``_232169_/A3`` by ``max_length140028`` (BUFx2), a buffer of the length repair, over 246 um.
``izs_tree1`` does not take that repair.

``6642fca`` leaves ``izs_tree1`` without it and instead runs ``syn/long_wire_drivers.tcl`` after
the timing repair of global routing (``POST_GLOBAL_ROUTE_TCL``). Each buffer or inverter that has a
load above 288 ps on the global-route estimate (the 320 ps limit less the 10% margin) gets about
twice its drive (``replace_cell``), all sizes chosen on one estimate, and no other cell changes.
The changed cells are legalized and their nets routed again. The step sized up 2,216 cells,
``rebuffer54513`` among them (BUFx3 to BUFx6f, 411.3 ps on the estimate, the figure that the
estimate of the ``132f68b`` call gave for ``_240450_/B``). It met every check, with 17.6 ps of
setup slack at WC. ``_240450_/B`` went from 321.1 to 237.6 ps on 270 um of wire, and the worst slew
pin is now ``load_slew138880/A`` at 310.0 ps, 10.0 ps inside the limit, driven over 195 um by an
AO332x2 gate, which the step does not size.

The margins left are small, 14.7 ps in ``izs_tree2`` and 10.0 ps in ``izs_tree1``, and a change
of the RTL or of the flow before these steps can bring a pin over the limit again. The step of
``izs_tree1`` was not run on ``izs_tree2``.

Not tried: a slew repair after detailed routing with incremental routing, and repeaters put by
a script halfway along each wire whose load lies more than 250 um from its driver. On the
``4_cts.odb`` of ``izs_tree2``, 169 nets have such a load, and for 74 of them no placement row
lies within 60 um of the halfway point clear of the tile macros.

``izs_tree1`` has 80 delay-line macros, which set the core at 599,006 um^2 for 40%
utilization, and the clock tree reaches the registers 651 to 738 ps after the port, so hold
repair puts tens of thousands of buffers on the input paths (48,887 at the clock tree step of
the ``132f68b`` call, where it stopped at its buffer limit, and 21,322 after global routing).
The equivalence check of its routed netlist has given no answer in
four runs: after 1,200 s twice, after 2,020 s of a 3,600 s budget, when it found no relation
between the registers of the two designs and asked for the reset, and after 3,467 s of
3,600 s with ``rst_n`` named as the reset, at a peak of 4.6 GB, because the reset leaves most
registers unset. The direct job gave no answer again in the call of ``132f68b`` (exit 2), and
the two-link route proved the routed netlist of the call of ``b15ebe6`` (exit 0).

``izs_tree2`` met every check on commit ``66b450f``, before the sub-bank select of its buffers.
An earlier run on commit ``d241bcf`` was stopped by the 5,400 s limit on a machine loaded to 25
to 45, and global placement took 16 to 19 minutes in every earlier run.

The equivalence check of ``izs_ingest`` does not decide. On commit ``66b450f`` it used up a
budget of 1,200 s without pairing the registers of the two designs, and on commit ``d241bcf``,
with 3,600 s and the reset named and held low for one cycle, it again ended with no answer
(exit 2) at a peak of 1.3 GB. The checker found no partner for 79 registers of the reference,
most of which synthesis had merged, held constant or left without a path to a port. By the
checker's list, the reset sets 445 registers of the synthesized netlist and leaves 9,243 unset.
The checker suggests letting unset registers be chosen after the reset or taking unknown bits
of the reference as don't-care. Each of these lets something off, so neither was tried, and
the check counts as a failure.
On the RTL of release 1.0 (commit ``4ae64ee``) the same job again ended with no answer after 3,185 s
of its 3,600 s budget, for the same reasons: no relation was found between the registers, 13
registers of the reference have no partner, and the reset leaves registers unset.
In the call of ``make pnr PD_BLOCKS=ingest`` on commit ``9788ff6``, with the two-link route, the
routed netlist was proved equal (exit 0).

The four largest units were synthesized again on commit ``d241bcf`` as the first step of
``make pd-block-BLOCK``. The estimate is the synthesis slack with the buffers, wires and clock
tree of the layout.

=========== ===== ======= ========= ====== ========
Unit        Beams Cells   Registers Macros Estimate
=========== ===== ======= ========= ====== ========
izs_tree1   8     142,042    36,578     80 +11 ps
izs_detrend 64    103,414    25,176      0 +60 ps
izs_boxcar  64    182,883    44,434      2 +33 ps
izs_cand    8     195,783    63,145      0 +2 ps
=========== ===== ======= ========= ====== ========

In ``izs_detrend``, ``izs_boxcar`` and ``izs_cand`` hold repair put in 11,187, 35,703 and
11,240 buffers, half or more of the cells that layout added. The clock reaches the registers
some 270 ps (``izs_detrend``), 340 ps (``izs_boxcar``) and 355 ps (``izs_cand``) after the
clock port, while the minimum input delay is 50 ps.

The top-level test ``top_pass0`` has not run to its end on the netlists. ``make
pd-top-test-synth`` synthesized the eleven units at 8 beams one after another in 24 minutes,
at a peak of 1.2 GB, to 830,407 cells in all (``izs_cand`` 195,783, ``izs_boxcar`` 182,883 and
``izs_tree1`` 142,042 the largest). The simulator built the whole netlist with the testbench,
and the test prints nothing before its end, so how far a run came is not known. Four runs of
``make pd-top-test`` were stopped by the out-of-memory handler while other jobs ran: after
788 s at 4.3 GB, after 30 minutes at 8.3 GB, and on the netlists of commit ``15ddeb8``
after 1,453 s at 8.3 GB and after 694 s at 8.5 GB (each with some 19 minutes or less of CPU).
The first run of the netlists of ``15ddeb8`` failed at once, because the unit checkers, now in
the testbench's file list, bind to nets inside the units, and the target now leaves them out.
The RTL form of ``top_pass0`` takes 94 s on this machine. The run under Verilator is described
in the section above. The RTL under Verilator, built and run exactly as the netlists are (``make pd-top-rtl-vl``, 8
beams, random start, ``SEED`` 1), passed and released its jobs at cycles 680,813 and 733,676,
as in the simulator. ``make pd-lockstep-UNIT`` runs the netlist of one unit beside its RTL in
the simulator through the whole of ``top_pass0``, with the RTL's outputs driving the rest of the
design, and compares every output of the two on each cycle. Both copies start from the same
state. The netlist flip-flops hold the complement of the register, so a start with every
register at 0 needs every flip-flop at 1. The netlists of all eleven units showed no control or
payload mismatch on 1,099,119 cycles each (101 to 1,180 s, at most 3.3 GB). ``izs_rdma`` and
``izs_wdma`` differ only in the burst length of their address queues while the address valid is
low, because synthesis merged storage bits of the queues that are never reset, so an unwritten
entry reads other bits. No fault of the RTL or of the models was found. The lockstep from a
random start was run under Verilator for ``izs_regs`` only, where the two copies differ in the
contents of the tables until the testbench writes them (8,330 read-data mismatches up to cycle
4,270, none after), and the lockstep's rule counts those as control mismatches.

Earlier settings of ``izs_tree2`` and ``izs_wdma`` were dropped on what the router showed:

- With the 10 um macro halo of the other units, global placement of ``izs_tree2`` stalled at
  an overflow of 0.78 and was stopped after some 35 minutes.
- With a 2 um macro halo, ``izs_wdma`` stopped in global routing. Some 2,900 nets had to
  cross the edge of the packing RAM macros (``u_pack_even``), where the router counted 2,336
  tracks. Its halo is 10 um.
- At a core utilization of 30% and a placement density of 0.5, ``izs_tree2`` missed setup at
  WC by 23.6 ps from ``rst_n`` to ``fill_valid_reg``. Hold repair had put 48 buffers on that
  input, because the clock reaches the registers some 600 ps after the port while the
  minimum input delay is 50 ps.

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

On the RTL of release 1.0 every block meets every check in a call of its own, and the shorter
top-level test passed on the netlists of all eleven units. For release 1.0, layout sign-off is one call of ``make pnr
PD_BLOCKS=BLOCK`` per block, and the netlist test is the shorter top-level test on the eleven
unit netlists. The items below are what has not been run or tried, and none of them is a
release criterion.

- No plain ``make pnr``, with every block and both netlist tests in one call, has run. Its
  top-level netlist test is the whole ``top_pass0`` in the simulator, which has not run to its
  end (see the runs of ``make pd-top-test`` above).
- The whole ``top_pass0`` has not run on the netlists under Verilator either, only its shorter
  form. It would take over three hours at the rate of that run.
- The whole of ``izs_top`` has not been laid out. It is far past 40,000 cells, and only the
  units above were taken through the layout.
- The port delays count from the clock at the port, and the clock tree of a large unit adds
  some 400 to 700 ps inside, so hold repair pads every input path of such a unit. Port delays
  on a virtual clock that follows the tree would model a neighbouring unit better, and have not
  been tried.
