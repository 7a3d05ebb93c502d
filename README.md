# Izmir-SPS

Izmir-SPS is a real-time single-pulse search engine for 64 tied-array beams. One block,
`izs_top`, takes 768-channel filterbank spectra, dedisperses them with a 1,024-row Taylor
tree in four time-decimated passes, detrends each trial series with a running-median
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

## Features

Every feature below is built in RTL and exercised by the tests named in `dv/`. What each
test checks, and what is not yet checked, is in the results and known issues below.

- AXI4-Stream spectrum input with framing checks (short, long, bad beam, missing beam),
  frames by beam order with dead fill, and a FIFO of one whole frame.
- Per-beam channel mask, optional zero-DM subtraction, and the remap of 768 channels onto
  1,024 rows of 10 bits (up to four channels per row).
- Decimation by 2, 4 and 8 (average or saturating sum per pass) with per-beam sample and
  block phases.
- Level-1 tree on 16 butterfly lanes with per-beam delay lines, and the corner-turn writer
  with 512-byte bursts and B-response tracking per buffer.
- Tile fetcher with 32 reads in flight, reordering by ID and zero substitution outside the
  valid range, and a scheduler with buffer rings, a job queue, soft and hard shedding.
- Level-2 tree on a double-buffered 32-bank tile with 32 butterfly lanes.
- Detrending (mean of 16, three median-of-5 levels, interpolation, robust scale), nine
  boxcars with a division-free threshold test, peak selection over width, trial and time,
  a cap of 32 candidates per job with a storm flag, and summary records.
- APB4 registers with shadow tables activated at block boundaries, counters and interrupt.

## Build and test

The test command is

```
make test QUICK=0 SEED=1 BEAMS=2   # every unit and top-level test, as CI runs it
make test SEED=n BEAMS=2           # the quick set
```

`make lint` runs Verilator and slang on the shipped build, `make elab` runs the synthesis
tool's elaboration check, and `.ci/run` installs what it needs and runs lint, test, elab, formal and mutants. The tool
commands live in `tools/` (see `tools/README.rst`). Test inputs written by the project go in
`dv/tests/cases/`, and inputs from elsewhere in `dv/tests/fixtures/`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on `rtl/izs_top.f` and the primitives |
| `make test` | the quick set of unit and top-level tests in the simulator (`QUICK=0`: all of them), with the pass/fail count |
| `make elab` | elaboration check: no latch, loop, undriven or multiply driven net |
| `make vtest` | the same tests built with Verilator |
| `make formal` | small-size proofs with SymbiYosys and the same properties as simulation checkers |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy against its test |
| `make accuracy` | pulse recovery against NumPy brute-force dedispersion and the baseline against SciPy's median filter (outside CI, about 15 minutes) |
| `make coverage` | line, branch and cover-point coverage of every test under Verilator (outside CI, about 30 minutes) |
| `make perf` | the full-load run at 64 beams with utilization and job latency (outside CI, about an hour) |
| `make synth`, `make pnr` | full-size synthesis, and layout unit by unit with equivalence and netlist reset checks (outside CI) |

## Results

Each figure names the make target that measured it. The targets of the requirements are
quoted as they stand; a missed one is also in the known issues.

| figure | target | requirement | measured |
|---|---|---|---|
| dropped spectra and shed passes over two native blocks at 64 beams, all passes, 400-cycle memory latency, random backpressure | `make perf` | no dropped spectrum, no shed pass | 0 dropped, 0 shed (native blocks 1 and 2 of a 4,097-frame run; passes 1 to 3 enter only through their first, partial blocks) |
| utilization at that load | `make perf` | reported | tree1 49.6%, tree2 46.9%, back end 37.4%, AXI write 0.211 and read 0.236 beats per cycle (0.332 while the measured jobs run), 32 reads outstanding at most |
| candidates of a block out after its last spectrum | `make perf` | within 1.5 block periods | at most 0.636 block periods over the 240 measured jobs, 0.640 over all 360 jobs of the run |
| pulses of widths 1 to 256 at NumPy S/N 10 recovered with S/N within 20% | `make accuracy` | 95% | 87.5% (14 of 16, seed 1, 2 beams); both misses are width 1 |
| reported S/N over NumPy's S/N | `make accuracy` | within 20% | 0.91 (width 2), 0.93 to 1.14 (widths 4 to 256) |
| baseline within 0.1 sigma of SciPy's median filter over the equivalent window, after the 4,000-sample warm-up | `make accuracy` | 99% of samples | 99.54% and 99.82% on the design's pass-0 trial series, 97.99% to 100% on passes 1 to 3; 97.59% for the specified algorithm on a 3-sigma sine drift |
| robust sigma over NumPy's standard deviation on pure noise | `make accuracy` | none | 0.990 to 1.006 |
| level-1 tree cycles per spectrum tree | `make test` (`tree1_random`) | 160 pass 0, about 96 decimated | 160 pass 0, 128 decimated back to back (97 to 99 beside a pass-0 tree) |
| level-2 cycles per tile | `make test` (`tree2_stream`) | about 5,120 plus fill | 5,136 compute, 5,656 tile period at full fill and drain rate |
| reads in flight and fill rate | `make test` (`rdma_basic`) | 32 | 32 reads, 0.931 fill beats per cycle at 400-cycle latency |
| back-end cycles per round of 1,024 samples | `make test` (`back_rate`) | none | 1,181.5 |
| proofs | `make formal` | proofs of ordering, ownership, loss and progress where the block has them | 15 proof tasks pass (unbounded with pdr, or to their stated depth), 15 simulation forms pass |
| mutants | `make mutants` | 30, at most 2 waived | 30 drawn, 28 killed, 2 waived (M16 and M21, reasons in `dv/mutants/waivers.txt`) |
| line and branch coverage of the RTL | `make coverage` | 90% each, exclusions with reasons | 99.6% of lines and 98.9% of branches (96.9% and 95.6% before the exclusions in `dv/coverage/exclusions.txt`); 15 of the test plan's 83 cover points unmet |
| full-size synthesis at 64 beams, slow corner | `make synth` | 2,083 ps met, no RAM over 4,096 bits in flops | 966,771 cells, 1,364 macros, 2.90 mm^2; setup misses by 131 ps on the layout estimate (best run +30 ps); no RAM over 4,096 bits in flops |
| layout unit by unit | `make pnr` | every net routed, no DRC, no negative slack at WC and BC | six blocks routed clean with positive slack and proved equal; `izs_tree2` did not finish placement; see `doc/physical.rst` |

## Known issues

Each line is a missed target, a failing test kept in the suite, or a feature not yet built.

- Pulse recovery is 87.5% against 95% (`make accuracy`). Width-1 pulses lose about 30% of
  their S/N to the Taylor tree's approximation of the sweep, as the design review states
  (R12). Intra-subband delay correction is later work.
- The baseline is within 0.1 sigma for fewer than 99% of samples in two (beam, pass) groups
  of passes 1 to 3 (97.99% at worst) and for a 3-sigma sine drift (97.59%), `make accuracy`.
  A median of medians follows a slope poorly (R11).
- A decimated level-1 tree takes 128 cycles back to back against about 96 in the plan,
  because rows arrive 8 per cycle. At 64 beams tree1 is 49.6% busy (`make perf`), so the
  budget holds.
- Full-size synthesis misses 2,083 ps by 131 ps on the layout estimate (`make synth`). The
  worst paths are the tree2 buffer select fanning out to the RAM row registers and the
  boxcar prefix sum. An earlier run before the last two RAM changes met with 30 ps to spare.
- `make pnr` does not pass: `izs_tree2` stalled in global placement at the final settings,
  and `izs_ingest`, `izs_tree1`, `izs_scrunch`, `izs_detrend`, `izs_boxcar`, `izs_cand` and
  the whole top have not been laid out.
- `make coverage` is not run in CI, because its Verilator builds and runs take about 30
  minutes. Its last full run failed on 15 cover points that no test reached. Each of them now
  has a top-level test (see `doc/test_plan.rst`), and the full run has not been repeated.
  Two of them, COMMIT and STOP completing on a boundary edge, are reached only by tests that
  fail on the design issues below, and only passing runs count, so they stay unmet until
  those issues are fixed. A kill with reads open is reached by `top_kill_cold` and
  `top_kill_drain`, which now pass, and the coverage run has not been repeated since.
- A COMMIT that completes on the boundary edge activates at that boundary, where the
  specification has it wait for the next one (`top_commit_edge`).
- A STOP that completes on the boundary edge counts the new frame as begun, yet replaces the
  spectrum that began it with a dead fill and counts it in `CNT_MISSING` (`top_stop_edge`).
  The specification allows either the frame begun with its spectrum or the spectrum
  discarded with the frame count unchanged.
- Mutant M16 is waived on an argument from the code, without an equivalence proof.
- A wide pulse at S/N 10 gives survivors over hundreds of trials, which fill the 32-record cap
  of its job (STORM) and can hide another pulse in the same job (`make accuracy`).
- The scheduler sends a kill only once no tile command of that job is on offer, so the first
  bursts of a tile accepted in that window can still be read before the reads of the killed
  job turn into zero fills. `top_kill_half` fails on it: the killed job reads a buffer that
  the writer has reopened.
- The scheduler tells an overlap buffer by the two low bits of the block index, and relies on
  the writer sending DONE of block m before OPEN of block m + 4. Neither is checked.
- STOP's drain waits 4,095 quiet cycles after the last event, and a SHED summary still
  waiting in the candidate unit does not hold STATUS.DRAINED. The STOP tests (`top_stop_frame`,
  `top_stop_shed`, `top_stop_held`) pass: DRAINED rises within 10 cycles of the last record and
  STOPPED about 4,090 cycles later, and none of them reaches a state where a SHED summary is
  all that waits.
- A spectrum lost because ingest's descriptor queue (2 x MAX_BEAMS entries) is full is
  counted as dropped but its slot is not dead-filled. `top_desc_loss` fails on it.
- The back end spends 1,181.5 cycles per round of 1,024 samples, because carry loads and
  stores do not overlap the run.
- The full-load run measures passes 1 to 3 only through their first blocks; a steady state of
  pass 3 needs about nine native blocks of input, which was not run.
- Samples of the old configuration in the block where a row-content change lands are not
  searched, as the specification states.
