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
setting ``DESIGN_NAME`` to the unit on the make command line. The core is 40% utilized, the
macros have a 10 um halo, and hold is repaired with a 10 ps margin. ``syn/final_corners.tcl`` runs at the end of the flow on the extracted parasitics and
writes the worst setup and hold slack at each corner, the unrouted nets, slew and load
violations, and the cell count and area without fillers and taps.

Targets
-------

- ``make synth`` synthesizes ``izs_top`` at ``MAX_BEAMS`` = 64 and reports cells, area, macros
  and the worst setup slack. The slack that counts is the synthesis estimate with the buffers,
  wires and clock tree of the layout. The slack of an ideal clock with unbuffered fan-out is
  printed beside it. The target fails on negative slack and on any RAM over 4,096 bits that
  was built from flops.
- ``make pnr`` lays out, unit by unit, the blocks of ``PD_BLOCKS``. Each block is synthesized,
  placed and routed, and its routed netlist is proved equal to its RTL. Its synthesized
  netlist is then simulated from unknown register values with inputs at 0 through 16 reset
  cycles, and every control output must be known after the reset. Control outputs are the
  one-bit outputs apart from the fields that a ``_valid`` strobe of the same bundle qualifies
  (and ``td_last_tile``, ``td_rd_err`` of ``izs_rdma``, which ``f_done`` qualifies). Last, the
  unit test ``sched_flow`` runs on the synthesized netlist of ``izs_sched`` in place of its RTL.

Both targets are defined in ``tools/pd.mk``. The blocks that ``make pnr`` takes are
``izs_skid``, ``izs_fifo``, ``izs_sched`` (8 beams), ``izs_regs``, ``izs_rdma``, ``izs_tree2``
and ``izs_wdma`` (8 beams).

Results
-------

Full-size synthesis
~~~~~~~~~~~~~~~~~~~

``make synth`` was run on the design with all eleven units joined in ``izs_top``
(``MAX_BEAMS`` = 64, slow corner). It took 427 s and 6.7 GB on 4 threads.

============================================ =================
Figure                                       Value
============================================ =================
Cells                                        985,363
Registers                                    241,080
Area                                         2,902,009 um^2
Macros                                       1,362
Setup slack, layout estimate                 -42 ps
Setup slack, ideal clock, unbuffered         -1,102 ps
RAMs over 4,096 bits built from flops        2
============================================ =================

The macros are 492 of ``fakeram7_2048x39``, 324 of ``fakeram7_256x256``, 513 of
``fakeram7_256x32``, 12 of ``fakeram_256x128``, 8 of ``fakeram7_64x256``, 7 of
``fakeram_256x64`` and 6 of ``fakeram7_128x64``. They make up most of the area.

These figures predate the timing changes in ``izs_tree2_buf``, ``izs_boxcar``,
``izs_boxcar_lane`` and ``izs_div``. Each sub-bank of the tree2 buffers now keeps its own
registered port select and fill hit, the boxcar prefix add and boxcar subtracts are split in
two halves with a carry select, the serializer's last-slot flag is registered, and the
divider's overflow compare is split over two cycles beside a trial subtract of four segments.
``make synth`` has not finished on this RTL. Three runs were ended by the machine running out
of memory, at about 6.2 GB, so there is no full-size figure for it yet.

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

``make pnr PD_JOBS=7 PD_THREADS=2`` was run on seven blocks from the one ``syn/config.mk`` and
``syn/izs_top.sdc``. The units that take ``MAX_BEAMS`` were laid out at 64 beams, but for
``izs_sched`` at 8, the size its unit testbench is built for, and ``izs_wdma`` at 8, where it
has 23,943 cells. Slack is in ps at the WC and BC corners after extraction. Cells and area
count no fillers or taps, and include the macros (1 in ``izs_sched``, 8 in ``izs_regs``, 1 in
``izs_rdma``, 41 in ``izs_wdma`` and 512 in ``izs_tree2``).

========== ======== =========== ======== ======= ======== ======= ===== ========= ===========
Block      Cells    Area um^2   WC setup WC hold BC setup BC hold DRC   Unrouted  Equivalence
========== ======== =========== ======== ======= ======== ======= ===== ========= ===========
izs_skid        316        40.3   1116.4    26.3   1272.1    24.4     0         0 proved
izs_fifo        647        83.6    969.3    25.5   1199.7    23.2     0         0 proved
izs_sched    23,214     4,641.4    251.1    59.2    678.4    10.4     0         0 proved
izs_regs     11,018     8,640.2    261.7    74.1    582.2    25.7     0         0 proved
izs_rdma     16,683     5,008.5    668.9    56.7    737.9    11.0     0         0 proved
izs_wdma     54,111   119,656.8     37.9    53.5    466.9     8.3     0         0 proved
izs_tree2         -           -        -       -        -       -     -         - not run
========== ======== =========== ======== ======= ======== ======= ===== ========= ===========

``izs_tree2`` (82,790 cells after synthesis at 64 beams and at 8 beams alike, so it is laid out
whole) did not finish at these settings. Global placement stalled at an overflow of 0.78 with
its 512 macros in 10 um halos, and the run was stopped after some 35 minutes. At the earlier
settings it was routed twice, each time with no DRC violation, no unrouted net and the routed
netlist proved equal to its RTL:

=================================== ======== ======= ======== ======= ==========
Settings                            WC setup WC hold BC setup BC hold Cells
=================================== ======== ======= ======== ======= ==========
Halo 2 um, utilization 40%, 0.6        104.7    39.0    796.8    10.3  162,504
Halo 10 um, utilization 30%, 0.5       -23.6    40.3    781.5     2.0  163,938
=================================== ======== ======= ======== ======= ==========

Every block had no slew or load violation. Each synthesized netlist left reset from unknown
register values with every control output known, and the unit test ``sched_flow`` passed on
the synthesized netlist of ``izs_sched``.

Two earlier settings were dropped on what the router showed:

- With a 2 um macro halo, ``izs_wdma`` stopped in global routing. Some 2,900 nets had to
  cross the edge of the packing RAM macros (``u_pack_even``), where the router counted 2,336
  tracks. The halo is now 10 um.
- At a core utilization of 30% and a placement density of 0.5, ``izs_tree2`` missed setup at
  WC by 23.6 ps from ``rst_n`` to ``fill_valid_reg``. Hold repair had put 48 buffers on that
  input, because the clock reaches the registers some 600 ps after the port while the
  minimum input delay is 50 ps. The utilization is back at 40% and the density at 0.6.

Unmet items
-----------

- ``make synth`` fails. The layout estimate misses the clock by 42 ps in the restoring divider
  ``izs_div`` inside ``izs_boxcar`` (``u_boxcar.g_div[0].u_div``), from ``num_reg[23]`` to
  ``g_stage[0].g_carry.rem_reg[53]``. The overflow compare of the numerator and the first
  54-bit subtract and select share one cycle, 35 cells deep with 29 full adders in a ripple.
  It is to be fixed in the RTL.
- Two RAMs over 4,096 bits reach synthesis as flops instead of macros: ``slot_mem`` of
  ``izs_tree1`` (128 x 80 bits, 16 read ports) and ``shed_first_reg`` of ``izs_cand_out``
  (256 x 32 bits).
- ``make pnr`` fails, because ``izs_tree2`` has no layout at the current settings.
- The whole of ``izs_top`` has not been laid out. It is far past 40,000 cells, and only the
  units above were taken through the layout.
- The port delays count from the clock at the port, and the clock tree of a large unit adds
  some 600 ps inside, so hold repair pads every input path of such a unit. Port delays on a
  virtual clock that follows the tree would model a neighbouring unit better, and have not
  been tried.
- The units ``izs_ingest``, ``izs_tree1``, ``izs_scrunch``, ``izs_detrend``, ``izs_boxcar``
  and ``izs_cand`` have not been laid out. ``izs_tree1`` stays past 40,000 cells at a reduced
  ``MAX_BEAMS`` (135,508 cells and 80 macros at 8 beams).
