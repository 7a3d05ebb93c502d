# Izmir-SPS

Izmir-SPS is a real-time single-pulse search engine for 64 tied-array beams. One block,
`izs_top`, takes 768-channel filterbank spectra, dedisperses them with a 1,024-row Taylor
tree in six time-decimated passes, detrends each trial series with a running-median
baseline, runs nine boxcar widths from 1 to 256 samples and streams 128-bit candidate
records. It runs on one 480 MHz clock and is configured over APB4. A die carries four
identical instances, each with its own memory channel.

```
               +--------+   +---------+   +-------+   +------+  AW/W/B
s_axis_spec -->| ingest |-->| scrunch |-->| tree1 |-->| wdma |----------> external
  (128 bit)    +--------+   +---------+   +-------+   +------+            memory
                   ^                                     |  block events    |
                   | tables                           +-------+             |
s_apb ------> +------+  configuration, counters, irq  | sched |             |
              | regs |----------------------------->  +-------+             |
              +------+                                   |  tile commands   |
                                                      +------+   AR/R       |
m_axis_cand <-- cand <-- boxcar <-- detrend <-- tree2 <-| rdma |<-----------+
  (128 bit)                                            +------+
```

Level 1 (tree stages 1 to 5 inside 32 subbands) runs on chip and writes its trial series
to a ring of block buffers in external memory through a 256-bit AXI4 manager. Level 2 reads
them back as tiles of 32 subbands by 2,048 samples and runs stages 6 to 10 in place. The
specification is `doc/interface.rst`, the design notes are `doc/architecture.rst`, and the
register header for software is `include/izs_regs.h`.

## Release

Release 1.1 is commit `adade90`, with the RTL of commit `5d923fa`. It holds every feature of
release 1.0 and the first of the requirements' later work, passes at 16 and 32 (passes 4 and 5),
with the packed memory map, three-bit pass fields and the valid-range work of closed blocks
(design review R30), and the fixes that its closure called for. The writer takes every block
close in the cycle it arrives and flushes closed groups in the background, level 2 takes the
next job's descriptor while a job runs and fills a tile's upper half behind the drain,
per-stream arrays hold eight rows a beam indexed {beam, pass} from one definition in
`rtl/izs_defs.vh` (the scheduler keeps its last data start per beam, a slice per pass, so that
it stays under the RAM limit in flops), tree1 and scrunch register their inputs, and the layout
holds RAM macro inputs to the edge of their tables. Its layout sign-off is one `make pnr
PD_BLOCKS=BLOCK` call per unit with that limit, and its netlist test is the shorter top-level
test on the eleven unit netlists. The results below name the commit of each run. The misses are
in the known issues, among them pulse recovery (86.0% against 95%), the baseline of passes 2, 4
and 5, and the steady load of native blocks 33 and 34, which has not been run. The perf, STOP,
beam and accuracy runs ran on `084ba94`, whose RTL differs only in the coding of one select of
`izs_sched` that is proved equal (see the results).

Since release 1.1 the input FIFO of `izs_ingest` holds two frames of spectra instead of one
(commit `b3cfbd3`), so that a late frame followed by an on-time one at line rate, which the
specification's arrival rule allows, drops nothing. That is the only RTL change since release
1.1.

Release 1.0 is commit `fedd7fe`, with every feature of the requirements' first release and
the RTL of commit `36b1961`. Its layout sign-off is one `make pnr PD_BLOCKS=BLOCK` call per
block, and its netlist test is the shorter top-level test on the eleven unit netlists.

## Features

Every feature below is built in RTL and exercised by the tests named in `dv/`. What each
test checks, and what is not yet checked, is in the results and known issues below.

- AXI4-Stream spectrum input with framing checks (short, long, bad beam, missing beam),
  frames by beam order with dead fill, and a FIFO of two whole frames.
- Per-beam channel mask, optional zero-DM subtraction, and the remap of 768 channels onto
  1,024 rows of 10 bits (any number of channels per row, the sum saturating at 1,023).
- Decimation by 2, 4, 8, 16 and 32 (average or saturating sum per pass) with per-beam
  sample and block phases, in one stage module per decimated pass.
- Level-1 tree on 16 butterfly lanes with per-beam delay lines, and the corner-turn writer
  with 512-byte bursts and B-response tracking per buffer.
- Tile fetcher with 32 reads in flight, reordering by ID and zero substitution outside the
  valid range, and a scheduler with buffer rings, a job queue, soft and hard shedding.
- Level-2 tree on a double-buffered 32-bank tile with 32 butterfly lanes. A tile of a block
  that STOP, a beam removal or a pass disable closed is fetched, computed and searched only
  up to its last valid position.
- Detrending (mean of 16, three median-of-5 levels, interpolation, robust scale), nine
  boxcars with a division-free threshold test, peak selection over width, trial and time,
  a cap of 32 candidates per job with a storm flag, and summary records.
- APB4 registers with shadow tables activated at block boundaries, counters and interrupt.

## Build and test

The test command is

```
make test QUICK=0 SEED=1 BEAMS=2 COVERAGE=1   # every test once under Verilator's coverage build, as CI runs it
make test QUICK=0 SEED=1 BEAMS=2              # every unit and top-level test in the simulator
make test SEED=n BEAMS=2                      # the quick set
```

`make lint` runs Verilator and slang on the shipped build, `make elab` runs the synthesis
tool's elaboration check, and `.ci/run` installs what it needs and runs lint, elab, the failure
count check, test, coverage, mutants and formal. The test step runs every test once in its
coverage build, one job per core, and the coverage step merges the data that it leaves, so CI
simulates each test once. The proofs and the mutants run beside the test step in the
background, in build folders of their own. The tool commands live in `tools/` (see
`tools/README.rst`). The tests draw their inputs from the seed, and the repository holds no
test input files.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/izs_top.f` and the primitives |
| `make test` | the quick set of unit and top-level tests in the simulator (`QUICK=0`: all of them, `COVERAGE=1`: in the coverage builds under Verilator), with the pass/fail count |
| `make elab` | elaboration check: no latch, loop, undriven or multiply driven net |
| `make check-failure-count` | a deliberate test bug in a copy of the tree (one checker assertion inverted): `top_pass0` must then print `TEST FAILED` and its make target must fail |
| `make vtest` | the same tests built with Verilator, one build per testbench |
| `make formal` | small-size proofs with SymbiYosys and the same properties as simulation checkers |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` (32 rows), each on a copy against its test |
| `make coverage` | line, branch and cover-point coverage of every test under Verilator: the runs (`make cov-test`) and the merge and report (`make coverage-report`, in CI after the test step) |
| `make accuracy` | pulse recovery against NumPy brute-force dedispersion and the baseline against SciPy's median filter, on the reference model for every run and on the RTL for the runs of `ACC_RTL_RUNS` (outside CI) |
| `make accuracy-narrow` | the width-1 S/N that the tree keeps at every pass-0 trial (outside CI) |
| `make perf` | the full-load run at 64 beams with utilization and job latency (outside CI, 71 minutes in its last run, beside a CI run and layout calls) |
| `make perf-edges` | the full-load run with every odd frame at the end of its arrival interval and the next frame at the start of its own, so that two frames meet at line rate (outside CI) |
| `make perf-fence` | one beam in pass 0 with jobs that follow each other directly: the carry fence's wait and the job latency (outside CI) |
| `make synth`, `make pnr` | full-size synthesis, and layout unit by unit with equivalence and netlist reset checks (outside CI) |

## Results

Each figure names the make target that measured it. The targets of the requirements are
quoted as they stand, and a missed one is also in the known issues. The rows of `make perf`,
`make perf-stop`, `make perf-stop-passes`, `make perf-beams` and `make accuracy` name the commit
whose RTL each run simulated. This tree's RTL is that of commit `b3cfbd3`, which differs from
`5d923fa`, release 1.1's RTL, only in the depth of the ingest FIFO. Commit `084ba94` differs
from `5d923fa` only in how `izs_sched` selects the slice of its last-start word (a part-select
there, shifts here, so that the proofs see no undefined bits), and the routed `izs_sched` of
`5d923fa` is proved equal to the RTL of `084ba94` by the direct equivalence job at 8 beams. The
perf, STOP, beam and accuracy runs and the layout of the units other than `izs_ingest` and
`izs_sched` ran on `084ba94` and were not run again on `b3cfbd3`. `make perf-edges`, the
full-size synthesis, the layout of `izs_ingest` and the netlist test ran on `b3cfbd3`. `make
perf-fence` ran on commit
`61143dd`, the four-pass RTL of release 1.0 but for the writer's live-row count (design review
R29), and was not run again. The coverage, proof, mutant and CI figures come from the run of
`.ci/run` named in their rows, and the layout figures from the commits named in
`doc/physical.rst`.

| figure | target | requirement | measured |
|---|---|---|---|
| dropped spectra and shed passes over two native blocks at 64 beams, all six passes, 400-cycle memory latency on reads and writes, random backpressure | `make perf` | no dropped spectrum, no shed pass | on `084ba94`: 0 dropped, 0 shed over all 4,097 frames, 252 of 252 measured jobs with their own summary (native blocks 1 and 2; every measured job of passes 2 to 5 is block 0 of its stream, so later pass-5 blocks are not reached), 2,990 s and 4.9 GB beside other runs; the same on `f52cc94` (4,239 s) |
| utilization at that load | `make perf` | reported | on `084ba94`: tree1 51.5%, tree2 48.5%, back end 38.7%, AXI write 0.217 and read 0.236 beats per cycle (0.333 while the measured jobs run), 32 reads outstanding at most, the same as on `f52cc94` and before the closure fixes (`4248d31`); release 1.0 with four passes (and writes answered after 40 to 80 cycles): tree1 49.6%, tree2 46.9%, back end 37.4%, write 0.211, read 0.236 and 0.332 |
| candidates of a block out after its last spectrum | `make perf` | within 1.5 block periods | on `084ba94` and on `f52cc94` alike: at most 0.581 block periods over the 252 measured jobs (0.484, 0.534, 0.556, 0.577, 0.581 and 0.571 by pass), 0.584 over all 378 jobs of the run; 0.664 and 0.669 before the job hand-over (`4248d31`) |
| STOP 32 frames after native boundary 2,048 at 64 beams with six passes, output ready (design review R30) | `make perf-stop` | STOPPING and every record within 1.5 block periods | on `084ba94`: STOPPING 1.327 block periods (42,759,997 cycles), records at most 1.334 (beam 62 pass 3 block 0), 634 of 634 jobs with their own summary, 0 dropped, 0 shed. The model counts 7,548.1 tile periods left at STOP (382 jobs closed by STOP, 4,652.1 periods for 7,136 tiles); the design took 5,665 cycles per tile period left (5,656 for a whole tile at full rate), with tree2 busy 90.6% of the drain (2,346 s, 4.7 GB). On `b2b26f5` (the level-2 job hand-over and fill ahead, without the writer's close path and the input slices): STOPPING 1.327 (42,752,824 cycles), records at most 1.334, 5,664 cycles per tile period left. Before the hand-over (`4248d31`): STOPPING 1.496, records at most 1.501, 6,370 cycles per tile period left |
| the same with `PASS_EN` bits 1 to 5 cleared at boundary 2,048 | `make perf-stop-passes` | STOPPING and every record within 1.5 block periods, no dropped spectrum | on `6c02ab3` (the writer's close path, without the level-2 hand-over): 0 dropped, 0 shed, STOPPING 1.397 block periods, records at most 1.398, 574 of 574 jobs with their own summary, the model counts 7,064.0 tile periods left. On `41f3468` (the level-2 hand-over without the close path): STOPPING 1.233, records at most 1.234, 5,636 cycles per tile period left, and 256 spectra dropped as before the close path. On `084ba94`, with both fixes: 0 dropped, 0 shed, STOPPING 1.234 block periods (39,752,256 cycles), records at most 1.235 (beam 63 pass 0 block 2), 574 of 574 jobs with their own summary, the model counts 7,048.0 tile periods left (288 jobs closed at the boundary, 3,576.0 periods for 4,608 tiles), 5,640 cycles per tile period left (2,536 s, 4.2 GB); the same figures on `35ebced` |
| dropped spectra and shed passes with frames at the edges of their arrival intervals (odd frames at the end of theirs, even frames at the start), 64 beams, all six passes, 400-cycle memory latency, random backpressure | `make perf-edges` | no dropped spectrum, no shed pass | on `b3cfbd3`: 0 dropped, 0 shed, 0 missing over 4,097 frames, 2,048 of them sent with no idle cycle after the frame before; 252 of 252 measured jobs with their own summary, latency at most 0.579 block periods (beam 62 pass 4 block 0; 0.483, 0.532, 0.554, 0.575, 0.579 and 0.569 by pass), 0.584 over all 378 jobs; tree1 51.5%, tree2 48.5%, back end 38.7% (2,945 s, 5.9 GB beside other runs). On `13380c5`, with a FIFO of one frame, the first 64 frames of the same setting dropped 1,399 spectra |
| dropped spectra with a late frame followed by an on-time one at line rate, 64 beams, every channel masked, pass 0 alone and all six passes | `make test` (`top_frame_edges`, `top_frame_edges_six`) | no dropped spectrum | on `b3cfbd3`: 0 dropped in both, seeds 1 to 3; on `13380c5`: 59 and 76 dropped |
| `BEAMS` 64 to 32 at native boundary 1,024, 32 to 64 at 2,048 and a remap change at 3,072, six passes, reads and writes answered after 400 to 800 cycles, random backpressure | `make perf-beams` | no dropped spectrum, no shed pass, every closed block's summary within 1.5 block periods, the added beams' first blocks searched | on `084ba94`: 0 dropped, 0 shed, 0 missing over 4,647 frames; 533 of 533 measured jobs with their own summary, latency at most 0.831 block periods (beam 31 pass 3 block 0); the 192 last blocks of the removed beams (160 closed early) all summarized, at most 0.694; the first pass-0 and pass-1 blocks of the 32 added beams (64 jobs) summarized within 0.539, with 8 of 8 pulses injected there found (the first blocks of passes 2 to 5 end after frame 5,122, past the run); 104 jobs with CFG_EDGE from the remap change, live rows 730 before it and 503 after; every summary's PARTIAL and CFG_EDGE flags checked against the schedule (3,435 s, 2.8 GB). On `6c02ab3` (the writer's close path): the same counts over 4,716 frames, latency at most 0.939, removed beams' last blocks at most 0.782, added beams' first blocks within 0.600 (3,487 s, 2.8 GB) |
| candidate latency and carry fence gap with one beam in pass 0, frames every 320 cycles and the output held for two blocks, so that jobs follow each other directly, writes answered after 400 to 800 cycles | `make perf-fence` | within 1.5 block periods | 6 jobs, none dropped or shed, latency at most 0.020 block periods (655,667 cycles); in the 4 jobs that followed the previous one directly the first carry read came 774 to 850 cycles after the first tile read (1 cycle in the others), the last carry write of the previous job having taken 638 to 808 cycles to its response |
| pulses of widths 1 to 256 at NumPy S/N 10 recovered with S/N within 20% | `make accuracy` | 95% | six passes, on `084ba94`: 86.0% (325 of 378: 42 of each width, 63 per pass); 300 pulses (79.4%) scored on the RTL's records of 22 runs (2, 2, 4, 8, 3 and 3 runs by pass, 63, 63, 63, 63, 24 and 24 pulses), 78 on the reference model's records of the other 10; width 1 4.8%, 2 78.6%, 4 97.6%, 8 to 128 100%, 256 92.9%; per pass 90.5%, 90.5%, 81.0%, 84.1%, 87.3%, 82.5%; the RTL's records equal the model's on all 22 RTL runs (5,258 records). The same figures on `4248d31` with 14 RTL runs. Release 1.0, four passes: 84.9% of 252 |
| reported S/N over NumPy's S/N (median per width) | `make accuracy` | within 20% | 0.817 (width 1), 0.865 (2), 0.924 (4), 0.988 (8), 1.005 (16), 1.032 (32), 1.042 (64), 1.069 (128), 1.115 (256); found pulses between 0.803 and 1.257, three of width 256 above 1.2 |
| width-1 S/N kept by the tree over the 1,024 pass-0 trials | `make accuracy-narrow` | none | mean 0.693 of brute force (0.618 to 1.000, under 0.8 at 97.3% of trials); mean 0.796 of exact per-row delays |
| baseline within 0.1 sigma of SciPy's median filter over the equivalent window, after the 4,000-sample warm-up | `make accuracy` | 99% of samples | level-2 series of the runs on `084ba94` (the RTL's for its 22 runs, the model's for the rest) pooled by pass: 99.01% (pass 0), 99.16% (1), 98.21% (2), 99.32% (3), 98.75% (4), 98.84% (5); 41 of 128 (run, beam, pass) groups under 99% (lowest 92.06%); the specified algorithm in NumPy on white noise 99.64% to 99.77%, 97.59% on a 3-sigma sine drift |
| robust sigma over the standard deviation | `make accuracy` | none | 0.991 to 0.994 |
| level-1 tree cycles per spectrum tree | `make test` (`tree1_random`) | 160 pass 0, about 96 decimated | 160 pass 0, 128 for each of passes 1 to 5 back to back (97.8 beside a pass-0 tree, 97.5 before the input slice) |
| decimation cycles per spectrum, 16 beams, no gaps | `make test` (`scrunch_rate`) | none | 130.1 pass 0 alone, 240.9 with passes 0 to 3, 251.4 with all six |
| level-2 cycles per tile | `make test` (`tree2_stream`) | about 5,120 plus fill | 5,136 compute, 5,156 tile period at full fill and drain rate (5,656 before the upper half was filled behind the drain) |
| level-2 cycles per tile of a closed block, against its valid end vend | `make test` (`tree2_vend`) | about (1,024 + s) / 2,048 of a tile (design review R30) | compute 2,586 at vend 1,024, 2,596 at 1,031, 3,866 at 1,536 and 5,136 at 2,047, within 5,120 x (vend + 1) / 2,048 + 24 |
| reads in flight and fill rate | `make test` (`rdma_basic`) | 32 | 32 reads, 0.931 fill beats per cycle at 400-cycle latency |
| fill of a closed block's tile at 400-cycle latency | `make test` (`rdma_vend`) | up to vend rounded to 8 positions | 2,064 beats in 2,471 cycles at vend 1,024 and 1,031, 3,088 in 3,495 at 1,536, 4,096 in 4,503 at 2,047 |
| back-end cycles per round of 1,024 samples | `make test` (`back_rate`) | none | 1,181.6, with 7 descriptors taken while a job ran and 160.6 idle cycles of a series at a job change |
| level 1 held by block closes, 64 beams, every stream closed in two walks of 544 closes behind full traffic, writes answered after 400 to 800 cycles | `make test` (`wdma_close`, `wdma_close_paced`) | 0 cycles per close, and DONE within 2,048 x N cycles of a walk of N closes (specification, Block closes) | 0 cycles held; the last walk (224 closes) done 76,457 and 69,922 cycles after its last close against 458,752; before the close path 131,594 cycles held over the walks, 1,722 at most for one close |
| proofs | `make formal` | proofs of ordering, ownership, loss and progress where the block has them | 15 proof tasks pass (unbounded with pdr, or to their stated depth), 15 simulation forms pass, in 196 s inside `.ci/run` on `d8a1c68` (this tree's RTL), quiet, and 294 s on `01484de` beside a perf run and a netlist test; 260 s on `5d923fa`, beside a netlist test; 246 s on `35ebced`, quiet; 230 s on `20ef7fc` before the closure fixes. On `084ba94` the scheduler's proof stopped on undefined bits of a part-select |
| mutants | `make mutants` | 30, at most 2 waived | 32 rows (30 drawn for release 1.0 and M31 to M34 drawn later from the per-pass logic of the scheduler and the decimation, less M27 and M31, whose lines are gone): 30 killed, 2 waived (M16 and M21, reasons in `dv/mutants/waivers.txt`), 0 table errors, in 101 s inside `.ci/run` on `d8a1c68` (this tree's RTL), quiet, 134 s on `01484de`; 128 s on `5d923fa`; 112 s on `35ebced` |
| line and branch coverage of the RTL | `make coverage` | 90% each, exclusions with reasons | six passes: 99.7% of lines and 99.0% of branches (97.8% and 96.9% before the exclusions in `dv/coverage/exclusions.txt`), 89 of 89 cover points, 154 of 154 runs passed and merged (the two tests at 64 beams in a build of their own), in the test step of `.ci/run` on `d8a1c68` and on `01484de` alike (this tree's RTL); the same percentages with 151 runs on `5d923fa` and `35ebced`; release 1.0 (`55bf92c`): 99.8% and 99.1%, 83 of 83 |
| CI run time | `.ci/run` | at most 60 minutes on a quiet machine | on `d8a1c68` (this tree's RTL and tests), a clean clone with an empty HOME on an 8-core machine with no simulation, synthesis or layout beside it: 2,746 s (45.8 minutes), lint 9 s, elab 1 s, failure count 15 s, test 2,712 s (154 coverage runs and 2 simulator runs, 156 passed), coverage report 5 s, mutants 101 s and formal 196 s beside the test step, every step passed; on `01484de` the same way but beside `make perf-edges`, the shorter netlist test and other simulations at a load of 10 to 13: 3,627 s, every step passed. Six passes before the FIFO change: 2,633 s (43.9 minutes) on a clean clone of `35ebced` with an empty HOME on an 8-core machine, with no simulation, synthesis or layout beside it: lint 11 s, elab 2 s, failure count 16 s, test 2,589 s (151 coverage runs and 2 simulator runs, 153 passed), coverage report 3 s, mutants 112 s and formal 246 s beside the test step. On `5d923fa`, this tree's RTL, the same way but beside a netlist test for its first 45 minutes: 3,037 s, test 2,994 s (153 passed), coverage report 6 s, mutants 128 s, formal 260 s, every step passed. Before the tests ran once each: 3,151 s on `20ef7fc`, the same way. Release 1.0: 2,162 s on `0319cab`, the same way |
| full-size synthesis at 64 beams, slow corner | `make synth` | 2,083 ps met, no RAM over 4,096 bits in flops | on `b3cfbd3` (this tree's RTL): 1,164,844 cells, 263,175 registers, 1,754 macros (12 more for the ingest FIFO of two frames), 4.11 mm^2, setup met with 20 ps to spare on the layout estimate, no RAM over 4,096 bits in flops (155 s, 9.5 GB); worst path the threshold product of a boxcar lane (`in_thr_reg` to `s1_mt_reg`); on `5d923fa` (release 1.1): 1,166,468 cells, 263,166 registers, 1,742 macros, 4.09 mm^2, +17 ps, worst path the base accumulator of a detrend lane (`inc_reg` to `acc_reg`); on `084ba94` +79 ps, and on `ea46216` -4 ps (a miss) with the scale accumulator of a detrend lane as its worst path, both differing from `5d923fa` only in the coding of the scheduler's last-start select; on `35ebced` the scheduler's last-start array (512 x 10 bits) was built from flops and the run failed; release 1.0 (commit `968264f`): 997,567 cells, 240,932 registers, 1,364 macros, 2.90 mm^2, +41 ps |
| layout unit by unit, at 8 beams where a unit is past 40,000 cells at 64 and smaller at 8 (sizes and commits in `doc/physical.rst`) | `make pnr` | every net routed, no DRC, no negative slack at WC and BC, equivalence, netlist reset check | this tree's RTL, one call of `make pnr PD_BLOCKS=BLOCK` per unit with RAM macro inputs held to the edge of their tables, and every unit meets every check with equivalence proved and the netlist reset check passed: `izs_ingest` on `b3cfbd3` (47,464 cells, 4 macros, WC setup +210.6 ps, BC hold +9.5 ps, the reset check with every unlisted one-bit output a control), `izs_rdma`, `izs_sched`, `izs_scrunch`, `izs_tree1`, `izs_tree2`, `izs_detrend` and `izs_cand` on `084ba94`, whose RTL of these units is this tree's, and `izs_sched` again on `5d923fa`, each in its first call (least WC setup slack +25.5 ps, `izs_tree1`), `izs_wdma` on `f52cc94` and `izs_regs` and `izs_boxcar` on `ee7ae2c`, whose RTL has not changed since, and the primitives `izs_skid` and `izs_fifo` as in release 1.0; the reset check as it now judges control outputs (`make pd-reset-BLOCK`) passed on the synthesized netlists of every unit and primitive at its layout size, on `13380c5` for the twelve blocks other than `izs_ingest`, whose RTL is this tree's, and on `b3cfbd3` for `izs_ingest`; the shorter netlist test passed on the eleven unit netlists of `b3cfbd3`, of `5d923fa` and of `084ba94` (`make pd-top-test-vl-short`). Six-pass RTL before the fixes (`4248d31`): `izs_tree1` missed WC setup by 168.3 ps, `izs_tree2` slew by 5.3 ps, `izs_scrunch` BC hold by 0.3 ps, and equivalence gave no answer on `izs_wdma` and `izs_sched`; the shorter netlist test passed on its eleven unit netlists. Release 1.0's RTL, one call of `make pnr PD_BLOCKS=BLOCK` per block, and every block meets every check in its last call: `izs_skid`, `izs_fifo`, `izs_regs`, `izs_sched` (8), `izs_rdma`, `izs_wdma` (8), `izs_ingest` (8), `izs_scrunch`, `izs_tree1` (8), `izs_tree2`, `izs_detrend`, `izs_boxcar` and `izs_cand` (8); `izs_tree1` and `izs_tree2` with the long-wire slew steps of `syn/config.mk` (worst slew slack at WC 10.0 ps and 14.7 ps), `izs_wdma` with the dont-use list set before the floorplan's timing repair and a hold margin of 15 ps; the shorter top-level test passed on the netlists of all eleven units (see the known issues). Layout sign-off of release 1.0 is this one call per block. The whole `izs_top` is not laid out, and a plain `make pnr` over every block in one call is not a release criterion |

## Known issues

Each line is a missed target, a failing test kept in the suite, a departure from the
specification or the requirements, or a feature not yet built.

- Pulse recovery is 86.0% against 95% (`make accuracy`, six passes, 378 pulses, 300 of them
  scored on the RTL). 40 of the 42 width-1 pulses, 9 width-2 pulses and 1 of width 4 are
  missed, 47 of the 53 misses with no candidate at all. The tree keeps 0.693 of a width-1
  pulse's brute-force S/N on average, which reaches 8.0 at only 2.7% of pass-0 trials (`make
  accuracy-narrow`, design review R12). Delay correction inside each subband is later work.
  Three width-256 pulses of passes 2 and 3 are found with an S/N 1.206 to 1.257 times NumPy's,
  outside the 20% band, by a candidate 32 to 95 trials below the pulse, which the model gives
  as well. At the candidates' own trial, width and sample NumPy gives 10.33, 10.44 and 9.94, and
  the specified algorithm written in NumPy gives the reported values (`make
  accuracy-cand-snr`). About a hundred trials hold a width-256 pulse, and the search keeps the
  one whose trailing baseline lies lowest under it, 0.068 to 0.085 sigma below the local mean,
  which adds 1.2 to 1.4 to the S/N over 256 samples, with sigma 3% to 6% low. At the pulse's own
  trial the specified S/N is 10.49 to 11.61. The design follows the specification here, and
  the excess comes from the scatter of the specified baseline, which the 0.1-sigma baseline
  target allows.
- 22 of the 32 runs of `make accuracy` ran on the RTL of `084ba94`: every run of passes 0 to 3
  and three of the eight runs of passes 4 and 5. Their records equal the model's. The other 10
  were scored on the reference model, which the tests hold bit-exact to the RTL. The runs were
  started as the simulation targets of `make accuracy`, up to five at a time, and scored with
  `make accuracy-score`, because `make accuracy` queues every RTL run ahead of the model runs.
  The noise of each run has been seeded differently since release 1.0, so the two releases'
  pulses are not comparable one by one.
- The baseline misses 99% for passes 2, 4 and 5 pooled (98.21%, 98.75%, 98.84%), for 41 of 128
  (run, beam, pass) groups, and on a 3-sigma sine drift (97.59%), all in `make accuracy`. The
  NumPy version of the specified algorithm gives the same figures on the same series, and on
  the same noise without pulses 99.84% to 100% (`make accuracy-baseline-twin
  ACC_TWIN_RUN=p4_1`), so this is pulse energy in the series and the scatter of the level-3
  points, not a departure of the design (R11). On pass 5 (`make accuracy-baseline-twin
  ACC_TWIN_RUN=p5_0`) the same algorithm gives 98.00% to 100% by beam with the pulses and
  99.39% to 100% on the same noise without them.
- A wide pulse at S/N 10 gives survivors over hundreds of trials, which fill the 32-record cap
  of its job (STORM) and can hide another pulse in the same job (`make accuracy`).
- `make perf-stop`, `make perf-stop-passes` and `make perf-beams` ran on `084ba94` (see the
  results) and met their targets. They, `make perf` and `make accuracy` were not run again on
  `b3cfbd3`, whose ingest FIFO holds two frames. None of them dropped a spectrum on `084ba94`,
  so the FIFO never held more than one frame there. Each STOP run grows to 4 to 6 GB in the simulator during its
  drain. The steady state of pass 5 needs about 33 native blocks of input, which `make perf`
  (native blocks 1 and 2) does not reach. tree1 was busy 51.5% at full load against 58% in the
  architecture notes, about 96 cycles per decimated tree on average where `tree1_random` takes
  128 back to back. What the busy count takes in has not been checked.
- Two consecutive native blocks after every pass of every beam has had a full block (native
  blocks 33 and 34, about 1.16 G cycles) have not been run. `make perf-steady` (the simulator)
  and `make perf-steady-vlt` (Verilator with `PERF_THREADS` threads) set the run up. The
  simulator ran the perf bench at 42,000 cycles per second on one thread at a load of 14 to 23
  on 8 cores, which projects 7.6 hours, and about 63,000 with two threads on the light early
  frames (5.1 hours at best). Verilator at -O2 ran it at 9,500 cycles per second on one thread
  and more slowly on two. `make perf-beams` does not reach the first blocks of passes 2 to 5 of
  the added beams either, because they end after frame 5,122.
- The arrival rule of the specification is run with every spectrum of a frame sent back to
  back at line rate, and with frames at the start of their intervals (`make perf`), at the
  edges (`make perf-edges`, `top_frame_edges`, `top_frame_edges_six`) and in one case anywhere
  inside (`top_frame_edges`, frame 5). Frames sent at a lower rate within their intervals, and
  the random placement of `make perf-edges PERF_EDGES_PLACE=random` over the full run, have not
  been run. In `make perf-edges` the last frame of every block comes late in its interval, so
  its job latency is no worse than that of `make perf`.
- `make vtest` builds the ingest unit bench at Verilator's default optimization, and that
  build had not finished after 78 minutes (`make vtest-ingest_queue_full`). The coverage build
  that CI runs compiles it at -O0 in about 3 minutes.
- `make perf` answers writes after 400 to 800 cycles, as `make perf-fence` does. The release
  1.0 figures of `make perf` were measured with writes answered after 40 to 80 cycles.
- Full-size synthesis meets the clock with 20 ps to spare on the layout estimate (`make synth`
  on `b3cfbd3`), with a boxcar threshold product as its worst path, and with 17 ps on
  `5d923fa`, where the worst paths were the running sums of the detrend lanes (`inc_reg` to
  `acc_reg` of the base and scale accumulators), built as ripples of full adders. The estimate
  moved between -4 and +79 ps over three codings of one select in `izs_sched`, with no change
  in `izs_detrend`, so a change elsewhere can take the full-size run below zero. `izs_detrend`
  alone keeps 84.2 ps after layout (`make pnr PD_BLOCKS=detrend` on `084ba94`).
- The layout of `izs_tree1` met every check on this tree's RTL with 25.5 ps of WC setup slack
  (`doc/physical.rst`, Layout after the closure fixes). Its earlier calls on the same RTL
  without the macro input limit missed WC setup by 94.3 ps and BC hold by 28.6 ps, then slew by
  8.3 ps, and its BC hold at a pin of the pair queue macro moved between -28.6 and +15.5 ps over
  three calls with no change near it, so a later call can miss by a few ps.
- In the layout of a unit every input path is padded for hold against a clock tree of 400 to
  900 ps, which is what tree1 and scrunch missed on before their inputs were registered. A
  structural count of the RTL lists the inputs of the other units that reach a RAM address or
  deep logic before their first register (among them `wb_*` of `izs_sched`, `cfg_beams` of
  `izs_ingest`, `mask_rd_beam` of `izs_regs`), and the valid input of `izs_skid`, which enables
  every data register of the slice, as in `izs_wdma`'s and `izs_rdma`'s input slices. None of
  these units missed on it.
- The level-1 delay lines grew from 34.1 to 49.7 Mbit at 64 beams (456 to 672 macros) and the
  writer's packing buffers from 21.0 to 29.4 Mbit against release 1.0 (`make synth` on
  `f261cb8`; the run on `084ba94` has the same 1,742 macros).
- The whole `izs_top` is not laid out, and a plain `make pnr` over every block in one call,
  which is not a release criterion, has not run.
- The top-level test on the netlists passed in its shorter form only. `make
  pd-top-test-vl-short` runs `top_pass0` stopped after 300 frames under Verilator, on the
  eleven units synthesized one by one at 8 beams under the RTL of `izs_top`, which holds no
  logic of its own. The stop closes block 0 as a job that runs through every unit to
  candidates checked against the model. On the netlists of this tree's RTL (`b3cfbd3`, 876,926
  cells) it passed in 2,557 s of simulation (319,647 cycles, 8.0 ms a cycle, 307,200 level-1
  words, 45,150 level-2 samples and 32 candidates matched), beside `make perf-edges` and a CI
  run. On the netlists of `5d923fa` (876,938 cells) it passed in 1,930 s of simulation (319,647 cycles, the same checks), 2,102 s with the
  rebuild of the scheduler's library, beside a CI run. On the netlists of `084ba94` (876,435
  cells) it passed in 2,304 s of simulation (319,647 cycles, 7.2 ms a cycle, 307,200 level-1
  words, 45,150 level-2 samples and 32 candidates matched), 5,089 s with the builds at a peak of
  5.0 GB, beside other jobs. On the six-pass netlists of commit `e2206fb` (861,624 cells) it
  passed in 2,057 s. The RTL gives the same 319,647
  cycles, fewer than release 1.0's 411,193 because the closed block is now worked over its
  valid range. On commit `af29371`, release 1.0's RTL, it passed in 4,328 s. The whole
  `top_pass0` has not run on the netlists, neither under Verilator (over three hours at that
  rate) nor in the simulator, which is the netlist test of a plain `make pnr`
  (`doc/physical.rst`). The netlist test of a release is the shorter test, and the whole
  `top_pass0` on the netlists is not a release criterion. In the netlist build the testbench's
  probe of ingest's arrival drops finds no net inside the unit and counts none, which a test
  with drops on the netlists would need.
- The live-row count of a record is the job's count, that of the first data sample of its
  block (specification, Live rows of a job), and the scoreboard compares every candidate with
  the per-trial count of the configuration in force for each row's sample, as the requirements
  define it. Both agree on every candidate of the top-level tests in `make test QUICK=0`
  (design review R29, `top_rows_mask`, `top_rows_remap`, `top_rows_dead`, `wdma_live_rows`),
  including a candidate whose sweep ends on a sample that straddles a mask change at the end
  of its block (`top_straddle_sweep`).
- A data start whose sample a close precedes (a STOP, or a removal at a later activation) is
  dropped, and the block keeps its earlier data start and its old-configuration samples. The
  specification now says so (Valid data). Before, it left this open, and the model skipped
  such a block where the RTL searched it. `top_stop_pending` closes passes 4 and 5 this way.
- STOP could end its drain in the cycle between a block's DONE and the release of its job,
  when no other job was held, so that job ran after STOPPED and DRAINED read clear. Release
  1.0 has this fault too (seen with pass 1 alone and STOP 450 cycles after the last frame). The
  scheduler now counts its release queue from push to pop (`sched_stop_done`). The top-level
  tests poll STATUS every 500 cycles after STOP and would not see such an early end, because
  DRAINED returns once the late job is done; only the unit test and the STOP runs of `make
  perf-stop` check the order.
- The cap of 32 candidates applies per job, that is per beam and per block of each pass. A
  beam can therefore send up to 32 records for each of its six passes in the time of one
  native block when their blocks end together.
- A decimated block closed by a removal of its beam or pass stays closed when the beam or
  pass returns inside it, and the return begins at the next block (design review R28). This
  is tested on scrunch (`scrunch_reopen`) and at the top level (`top_reopen`, one job per
  (beam, pass, block)).
- The top-level model is told which spectra ingest dropped on arrival, and takes drops that
  follow each other as one run of dropped slots. It counts the beams a run walks past with the
  `BEAMS` of the run's own processing, where ingest counts them with the `BEAMS` active as they
  arrive, so the two can differ when an activation changes `BEAMS` while a run waits, which no
  test does. It cannot tell a spectrum dropped for want of a FIFO slot from one dropped into a
  run, which differ only at the run's limit of 65,536 slots.
- Ingest keeps the slots of spectra dropped while its order is full as one run of slots
  (see the specification, Input and framing). A dropped spectrum whose slots would take the
  run past 65,536 gets no place, so a frame it would have begun merges with the one before
  (`ingest_run_limit`).
- A run takes its top beam from the `BEAMS` active when it begins and counts the beams it walks
  past in `CNT_MISSING` as it grows. If an activation lowers `BEAMS` before the run is
  processed, those counts stand for slots that then take no place (`ingest_run_boundary`).
- When a kill finds the next job of its stream started, that job is marked cold, and the
  fetcher turns every carry record of it into a cold marker, those read before the mark
  included (`rdma_cold`, `sched_kill_succ`). This is in time only because the killed job's
  last records queue ahead of the marked job's. No top-level test issues a carry read of the
  marked job before the mark (`top_kill_cold` marks it before any).
- A killed job's detrend rounds that stored before the kill notice still write their carry
  records. The next job of that stream starts cold and does not use them.
- A job's carry reads wait for the write responses of every carry write of the previous job of
  its (beam, pass), and a tag whose job still owes that fence is not given to a new job. Where
  the next job of a stream follows its predecessor directly in the back end (one beam and one
  pass), its first carry read waits for the previous job's last write response. `make
  perf-fence` measured 774 to 850 cycles from the first tile read to the first carry read in
  such jobs, with writes answered after 400 to 800 cycles, and a latency of at most 0.020 block
  periods. Whether the wait lengthens the time from one job to the next was not measured.
- The scheduler tells the blocks of a buffer apart by block bits 3:2 and sheds a block whose
  buffer or overlap buffer was reopened before its DONE. Two bits are enough while the writer
  holds fewer than 16 undone blocks of a stream. This is asserted in simulation, and the
  scheduler proof (two open blocks) does not reach the case.
- STOP ends when every unit reports idle. The drain, the buffer identity and the hard-shed
  mask are checked in simulation only, not proved. No test reaches a state where a SHED
  summary is all that waits at STOP, because a job group always follows it. The drain after a
  backlog (R22) is measured at one beam only (`top_drain_backlog`, 340,924 cycles, checked
  against 1.5 block periods). The case at 64 beams is not run.
- The five proof-form checkers (`izs_*_formal_chk.sv`) are not bound in the top-level tests,
  because some of their environment rules are stricter than what the engine promises (the
  scheduler's writer contract is one). Of their 70 properties, 10 are carried at the top level
  by a unit checker that states the same rule at the same point, 15 only in part and 45 not at
  all, among them
  the order and progress of the FIFOs, most of the tree2 buffer and engine properties, beat
  delivery and burst lengths in the fetcher, and the pending-commit rules of the register
  block. Those are checked only by the proofs and their simulation forms (`formal_sva_*`, run by `make formal`). The table
  of every property is in *Izmir-SPS test plan*, Proof properties at the top level.
- Mutant M16 is waived on an argument from the code. An eqy run on a copy did not prove it,
  because the change is only to a reset value and eqy compares registers from any state.
- The simulator restarts a long run from time 0 after an internal fault when the machine is
  short of memory, much slower each time (see `tools/README.rst`). This stopped
  earlier starts of `make perf` and of the RTL share of `make accuracy`, and some top-level
  tests, on the shared machine.
- The back end spends 1,181.6 cycles per round of 1,024 samples, because carry loads and
  stores do not overlap the run.
- Samples of the old configuration in the block where a row-content change lands are not
  searched, as the specification states.
- `top_pass5_shed` relies on the pass-5 job still being queued at frame 3,072, which is the
  design's timing and not a rule of the specification. A change of timing could make the test
  shed nothing, and it then fails.
- The first pass-5 block that ends early by its phase (beam 31 at 32 beams) is not run at the
  top level, because the top-level testbench is built at `MAX_BEAMS` 8. `top_pass5_job` cuts a
  first run short by STOP instead, and `back_passes` runs beam 31 in pass 5 on the back end.
- The rule that a decimation change of pass q restarts passes q to 5 cannot be seen through
  the registers, because a `CTRL` write restarts every pass of every beam anyway.
  `ingest_boundary_dec` checks it by forcing ingest's change flags.
- The tree2 proofs check that compute and drain each take their own tile's valid end, through
  stand-ins, and not what they do with it, which only the simulations check (`tree2_vend`,
  `tree2_vend_random`). The simulation forms of the tree2 properties run whole tiles only.
- Under Verilator 5.052 an empty queue slice `q[q.size():$]` keeps one element. The
  top-level scoreboard took its released jobs off its queue that way, so under Verilator a
  job whose beats it had matched stayed at the head, and the beats of later jobs could be
  matched to it. `top_reopen` then checked no level-2 sample in the coverage run and failed.
  The scoreboard now pops its queue. The coverage runs before this fix, release 1.0's among
  them, checked fewer level-2 samples under Verilator than in the simulator.
- The level-2 scoreboard gives a tag to the oldest released job whose model values the tag's
  first beat matches. A beat with no sample inside a job's valid range matches any job, which
  is the case for the first beat of most decimated jobs, so a wrong pick is caught only by the
  samples checked later and by the test's count of them.
- The reference model keeps its jobs across a RUN. A test that runs twice starts a new model
  for the second run (`top_pass5_job`), and a test on one model would find the first run's job
  for a (beam, pass, block) that both runs release.
- `top_stop_six` runs two beams, where the STOP drain is far inside the bound whether or not
  closed blocks are worked over their valid range, so the bound at size is measured only by
  `make perf-stop` and `make perf-stop-passes`.
- The check of carry reads against pending carry writes in `top_carry_hold` keys its streams
  and last tiles as pass 0 lays them out. The test runs pass 0 only.
  Read on passes 1 to 5, its keys would lump passes 1 and 2, and 3 and 4, into one stream and
  miss the last tile of passes 1, 3 and 5, so a six-pass form needs the model's address
  decoders, per-stream state and a run of some 128 blocks for two job changes of pass 5. The
  fence rule is driven on every pass by `sched_fence` and `sched_fence_kill`.
- The writer's `t1_ready` follows the beat on offer within the cycle, through a lookup of
  the close flags per stream, 512 to 1 at 64 beams. The layout of `izs_wdma` at 8 beams met
  timing with it. At 64 beams no layout has timed it.
- A block closed in a large walk gets its DONE when the writer works its close, one close at a
  time behind data flushes, so the DONE can trail the close by about 77,000 cycles (`wdma_close`,
  a walk of 224 closes, within the specification's 2,048 x N). A sample beat of a stream whose
  close still waits is held on the input, which happens only when a beam or pass returns within
  a few frames of its close.
- `izs_sched` keeps 137.4 ps of WC setup slack on this tree's RTL (52.4, 113.4 and 153.1 ps in
  earlier calls), against 243.9 ps before its stream arrays grew by a third. In the 52.4 ps call the
  worst path ran from the writer's event input `wb_blk` through the hard-shed lookup of the job
  slots to `tc_valid_reg`. The `prove` task of the scheduler's proof file, which `make formal` does not
  run, gave no answer within its 400 s limit on the present RTL and was not run before.
