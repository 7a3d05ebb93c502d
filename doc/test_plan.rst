Izmir-SPS test plan
===================

We verify ``izs_top`` against one transaction-level reference model in
SystemVerilog classes, written from *Izmir-SPS interface specification*
without reading the RTL. The model is bit-exact on level-1 words, level-2
trial series, S/N, candidates, summaries, counters and register reads.
Where model and RTL disagree, the specification decides which one is fixed.

Every test is self-checking, prints ``TEST PASSED`` only when all of its
checks passed, calls ``$error`` on any mismatch, has a cycle watchdog, and
starts from a random initial state where the simulator allows it. Random
tests run on fixed seeds in CI. Tests compile under the simulator and under
Verilator 5, which measures line, branch and cover-point coverage.

Environment
-----------

* A beamformer model sends frames of spectra in beam order on
  ``s_axis_spec``, with pulses dispersed by 1/f^2 across the band, Gaussian
  noise, and injected framing faults (short, long, bad beam, missing beam,
  lost frame tails).
* A memory model serves the AXI4 manager with a random latency (up to 400
  cycles and beyond), random ready on every channel, interleaved read data
  of different IDs, and SLVERR or DECERR on chosen bursts. Its stored image
  is compared with the model's level-1 words after each write response.
* An APB driver writes the configuration, polls STATUS and reads counters,
  and checks PREADY waits and PSLVERR against the model.
* An output sink applies random or scripted backpressure and hands every
  record to the scoreboard.
* A bound monitor on ``l2_*`` compares level-2 trial series with the model
  at the samples that hold data.
* The scoreboard also checks the live field of every candidate against the
  live rows of its own trial and sample, as the requirements define them.
  For each of the 1,024 rows it takes the live bit of the configuration in
  force for the sample that feeds the row, through the tree delay of that
  row in the candidate's trial, and sums. The job's count is checked with
  the rest of the record against the model.

The model applies each configuration per block, as ingest does. Where the
specification leaves the outcome to timing (which spectrum is dropped in an
overload, which job is shed, the order of groups of different beams and
passes), the scoreboard checks accounting rather than identity.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - Tests
   * - ingest
     - length faults, frame tracking and dead fill, FIFO full, two frames
       at line rate at the edges of their intervals with the consumer at
       its normal rate and no drop, then one spectrum more than the FIFO
       holds with the consumer stalled (``ingest_two_frames``), mask,
       zero-DM against the reciprocal table (n = 0, 1, 768, clamp at 0 and
       255), monotonic remap in both directions with broken entries, row
       saturation at 1,023, boundary activation in processing order, runs
       of dropped slots up to the limit of 65,536
   * - scrunch
     - phases of every beam and pass, average and sum modes, straddling
       samples across native blocks, data starts and close tokens, returns
       of a beam or pass inside a closed block, and RUN after a block was
       left closed
   * - tree1
     - random rows against a direct tree model for each pass, cycles per tree
       with the trees of one pass back to back (at most 160 in pass 0 and
       128 in each of passes 1 to 5), trial 0 against the plain sum, restart
       after a data start
   * - wdma
     - burst shapes and addresses for every beam phase, 4 KiB splits, block
       end and close flushes, write backpressure, B order, DONE events
   * - wdma_close
     - close walks of every stream at 64 beams behind full traffic and
       carry records: close tokens taken at once, closed groups, a complete
       group passed by at most one closed group, DONE after the last
       response and within the walk's bound, idle only when every close is
       answered
   * - rdma
     - 32 outstanding IDs, interleaved and reordered read data, zero
       substitution outside the valid range, tile and carry read errors
   * - tree2
     - random tiles against the model, cycles per tile (5,120 plus pipeline
       fill) and lane use, drain and fill overlap, 20-bit full scale
   * - detrend
     - chains against the model on noise, steps and drifts, warm-up, carry
       round trip, sigma floor, scale factor on Gaussian noise
   * - boxcar
     - every width and stride, runs across carries and resets, threshold
       edge (equal and one LSB below), S/N saturation
   * - cand
     - trial peaks, ties in every field of the order, per-trial and job caps,
       five-trial survivors, EDGE, SHED summaries, kill before first record
   * - sched
     - release order, tile dispatch, soft shed by highest queued pass, hard
       shed on ring reuse, STOP drain, ring ownership
   * - regs
     - register map, reset values, access errors, shadow and refill, COMMIT
       rules, counters and IRQ meetings, ``FRAME_LO`` capture

Top-level directed tests
------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Checks
   * - Smoke
     - One beam, pass 0, one pulse through every unit, bit-exact records.
   * - All passes
     - Two beams, all passes, pulses in each pass, level-1 words at the AXI
       port and level-2 series on the monitor.
   * - Configuration under traffic
     - Commits of REMAP, MASK, ``SNR_THR``, ``BEAMS`` and ``PASS_EN`` at
       boundaries with the FIFO part full. Beams added and removed.
   * - Fully masked beam
     - One beam with every channel masked gives summaries only, no STORM.
   * - Wide-band remap
     - Up to four channels per row at mean 128, bit-exact.
   * - Zero-DM (``top_zdm``)
     - Zero-DM subtraction on, bit-exact level-1 words, level-2 series and
       records.
   * - Start after RUN
     - Eight beams with noise, first blocks of every pass partial, no
       candidate from the no-data range.
   * - Tile read error
     - SLVERR on a tile burst mid-pass. The block is MEM_ERR, the next
       block is clean, and a pulse at its start is found.
   * - Carry errors
     - Carry read and write errors give COLD where specified.
   * - Buffer write error
     - Both jobs reading the buffer are MEM_ERR.
   * - Storm
     - More than 16 peaks in one trial and more than 32 survivors in a job.
   * - Block-edge pulse
     - A width-256 pulse straddling a block edge in pass 3.
   * - Output stall
     - Output held for four block periods under traffic. No hang, every
       block accounted for by a summary or a SHED summary.
   * - STOP
     - STOP after the input ends mid-block, every block summarized, idle
       within 1.5 native block periods. STOP at a boundary.
   * - Frames at line rate
     - Whole frames sent back to back at line rate, no drop.
   * - Frames at interval edges (``top_frame_edges``,
       ``top_frame_edges_six``)
     - A build at ``MAX_BEAMS`` 64 with 64 beams, in pass 0 alone and in
       all six passes. Every channel is masked, so every job sends its
       summary only. Memory answers in 20 to 40 cycles without
       backpressure and the output is always ready. Six frames are sent at
       one beat per cycle, each inside its own interval of 31,457 cycles
       after the first beat of frame 0. Frame 1 ends 56 cycles before its
       interval ends and frame 2 begins 8 cycles into the next. Frames 3
       and 4 meet at their interval edge, so 128 spectra come without a
       gap, and frame 5 is placed at random in its interval. After STOP,
       ``CNT_DROPPED``, ``CNT_MISSING``, DROP and the ingest probe's drops
       must all be zero, every summary must match the model, and STATUS
       must show the drain ended. On the RTL of commit ``13380c5``, whose
       input FIFO held ``MAX_BEAMS`` spectra, ``make test-NAME SEED=1
       BEAMS=2`` failed both tests with ``CNT_DROPPED`` 59 in pass 0 (29
       in frame 2 and 30 in frame 4) and 76 in six passes (36 and 40).
   * - Merged frames
     - Lost frame tail and head, behaviour as the specification states.
   * - Register access
     - Every PSLVERR case, every meeting in the specification's table.
   * - Commands and frame starts (``top_meet_stop``)
     - One beam in passes 0 and 1. A ``FRAME_LO`` read is moved one edge per
       frame across a frame start and returns the old count, then the new
       one, with ``FRAME_HI`` zero. A mask change activates at frame 1,024,
       which puts a configuration start at position 512 of pass-1 block 0,
       so the job of pass-1 block 1 starts in its previous block. A
       threshold change activates at frame 2,048, and a ``SNR_THR`` write
       completes on its activation edge, timed by the activation at frame
       1,024. It must end in PSLVERR and change nothing. STOP is
       written with a third COMMIT pending, RUN, STOP and COMMIT follow
       while STOPPING, and the COMMIT activates at the end of the drain.
       Records are bit-exact.
   * - COMMIT on a boundary edge (``top_commit_edge``)
     - The boundary's delay after the first beat of a frame is taken at
       frame 0, and a COMMIT completes on the boundary edge of frame 1,024.
       It must still be pending after that boundary.
   * - STOP on a boundary edge (``top_stop_edge``)
     - STOP completes on the boundary edge of frame 1,024 with a COMMIT
       pending. The frame count read after it tells whether ingest began
       the frame, and the activation, the records and ``CNT_MISSING`` must
       agree with it.
   * - Saturated S/N (``top_spike``)
     - A noise-free beam with a one-sample spike at zero DM gives width-1
       candidates with S/N 0xFFFF, bit-exact.
   * - Memory errors (``top_mem_errors``)
     - A write error on block 1's buffer makes jobs 1 and 2 MEM_ERR, a carry
       read error starts one trial of job 1 cold, and a carry write error of
       job 1 starts job 2 cold. Records are bit-exact and pulses in blocks 1
       and 2 are found.
   * - Hard shed of a queued job (``top_shed_queued``)
     - One beam in every pass with the output held until a job still queued
       is shed by the writer's reuse of its slot. A mask change at every
       boundary gives every block its own data start. Every block is
       accounted for by its summary or a SHED summary.
   * - Kill and last fill (``top_shed_fill``, ``top_kill_cold``, ``top_kill_drain``)
     - The last burst of a job's last tile is held in memory. In
       ``top_shed_fill`` it is let go so that a last tile fill lands on the
       edge of a shed. In ``top_kill_cold`` and ``top_kill_drain`` it is
       held until the writer opens block 3 and kills the job with the read
       open. In ``top_kill_cold`` the job after the killed one must start
       cold and read no carry record. In ``top_kill_drain`` block 1 has a
       data start of its own, so only the drain is tested, and STOP must end
       after the last job.

Drops, drains and kills
-----------------------

These top-level tests provoke control cases that the specification defines
but traffic alone seldom reaches. Each is bit-exact against the model at the
memory port, on the level-2 monitor and at the candidate port, and checks the
counters and ``IRQ_STATUS`` at the end.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``top_desc_loss``
     - The memory write channel is held for 30 frames, so level 1 stalls
       and ingest drops well over 2 x ``MAX_BEAMS`` spectra in a row. Every
       dropped spectrum keeps its slot as a dead fill, ``FRAME_LO`` counts
       every frame sent, ``CNT_MISSING`` stays at zero, ``CNT_DROPPED``
       equals the drops, and every later block of every beam is bit-exact.
   * - ``top_stop_frame``
     - STOP completes on the edge that accepts the first beat of frame
       1,024 (passes 0 and 1). Ingest has not begun that frame, so the
       boundary is not processed and the spectrum is discarded. The output
       is ready and the memory latency at most 400 cycles, so STOPPING must
       end within 1.5 native block periods.
   * - ``top_stop_shed``
     - The output is held from RUN, so jobs are shed at boundary 3,072.
       STOP comes with the output still held and a SHED summary waiting,
       and the output is released 100,000 cycles later. From then on it is
       held for 6,000 cycles after every group, so the engine can sit idle
       with only a SHED summary left to send.
   * - ``top_stop_held``
     - Every job has sent its summary. The output and the memory write
       channel are then held, and STOP closes the open blocks, whose last
       bursts wait 20,000 cycles and whose records wait 400,000 cycles.
   * - ``top_kill_half``
     - Block 0's jobs finish, then the output is held from frame 1,524 until
       40 frames before block 4, so block 1's jobs are still running when
       block 4 opens. From the release on, the memory holds every read of a
       slot-0 buffer until the writer's first burst to that buffer, so the
       job holding slot 0 is killed with reads outstanding and the writer
       writes that buffer before they return, whichever beam's job runs
       (counted at the memory port, at least once). No record, no later job and no level-1 word may
       differ from the model, which searches nothing of the shed jobs and
       starts the next job of each beam cold.
   * - ``top_stop_open``
     - One beam in pass 0. A read of job 1's tile 10 is held in memory until
       50,000 cycles after STOP, so job 1 still holds slot 0 as its overlap
       when the writer opens block 4 there. STOP completes 100 edges after
       the first beat of frame 4,096, so that OPEN comes while STOPPING.
       Job 1 must be shed, the fetcher's kill mask must follow the OPEN
       within two edges (the hard-shed rule), and no read of slot 0 may
       leave before the back end's kill notice. Every record must match the
       model, every block is accounted for by its summary or a SHED
       summary, and the drain must end.
   * - ``top_drain_backlog``
     - One beam in passes 0 and 1. The output is held from boundary 2 and
       released at a STOP written just before boundary 3, with tiles of
       earlier jobs still to read. The records must match the model and
       STOPPING must end within 1.5 native block periods (design review
       R22).
   * - ``top_drop_stray``
     - Four beams on eight. The memory write channel is held as in
       ``top_desc_loss``, and after the first dropped spectrum that leaves
       beams of its frame to come, one spectrum of beam 6 is sent, then the
       rest of the frame. That beam is at or above ``BEAMS``, so it takes no
       part in framing, and it counts in ``CNT_DROPPED`` if ingest dropped
       it and in ``CNT_BAD_BEAM`` if not. ``FRAME_LO`` must equal the frames
       sent, and every record after the run must match the model.
   * - ``top_drop_stop``
     - One beam in pass 0, so that every spectrum begins a frame. The memory
       write channel is held from frame 600, and STOP is written 80 frames
       later while the last spectrum sent was dropped into a run. The
       testbench keeps the spectra of the hold from the model until STOP,
       reads ``FRAME_LO``, gives the model the spectra that ingest had
       begun and discards the rest. Every dropped spectrum, those discarded
       by STOP included, must count in ``CNT_DROPPED`` and raise DROP. The
       test fails unless more than 2 x ``MAX_BEAMS`` spectra were dropped
       and STOP discarded at least one of them.
   * - ``top_drop_beams``
     - ``BEAMS`` is half of ``MAX_BEAMS`` and every beam is sent in order.
       The memory write channel is held as in ``top_desc_loss``, so runs of
       dropped slots wrap at the top beam many times. ``CNT_BAD_BEAM`` and
       ``CNT_MISSING`` must stay at zero and FRAMING clear, since no beam
       at or above ``BEAMS`` and no missing beam was sent.
   * - ``top_reopen``
     - Two beams with passes 2 and 3. ``BEAMS`` falls to 1 at frame 1,024
       and returns to 2 at frame 2,048, both inside block 0 of beam 1 in
       passes 2 and 3. Block 0 of each must have exactly one job and one
       summary, closed at the removal, and beam 1 must write pass 2 again
       from position 0 of its block 1, which is searched from there.
   * - ``top_commit_frame0``
     - A COMMIT written after RUN and before the first spectrum adds a
       beam, enables pass 1, raises ``SNR_THR`` and changes beam 0's mask.
       It must activate at frame 0, so ``COMMIT_PENDING`` is set after the
       write and clear at the end, block 0 of beam 0 carries the new
       threshold with a data start of type *start*, and the added beam has
       a pass-1 job.

Nothing at the ports shows which spectrum was dropped, because
``s_axis_spec_tready`` stays high and the rate at which ingest empties its
FIFO is internal. A probe bound to ingest therefore counts a pulse that
ingest raises within two cycles of the first beat of each spectrum it
drops, and the testbench gives each pulse to the spectrum whose beats it
falls in. The model then dead-fills that slot. The probe also counts the
drop events that increment ``CNT_DROPPED``, which ingest raises from the
same arrival pulse. More than one pulse for a spectrum, a drop event with no
dropped spectrum waiting for it, or a total of events that differs from
the model's count or from ``CNT_DROPPED`` fails the test.

The STOP tests read ``STATUS`` and ``IRQ_STATUS`` in turn from STOP until
STOPPING clears. Each read is dated by clock edge, as is every record
accepted by the sink. A test fails if

* STOPPING is never read as set, or is still set after the drain limit,
* a record or summary is accepted more than 2 cycles after a read showing
  DRAINED or STOPPED (the slack allows for a registered status bit),
* STOPPED is read as set before a later read that shows DRAINED clear,
* the drain ends with RUNNING set or DRAINED clear, or without STOPPED.

Every block must then be accounted for by its own summary or by exactly one
SHED summary, as in the other tests.

We hold DRAINED low until the last record also while the jobs of the blocks
that STOP closed still wait for the writer's last response. The
specification defines DRAINED by queued and running jobs and waiting
records, and does not name these jobs.

``top_stop_shed`` does not reach the state where a SHED summary is all that
waits. The design sends a waiting SHED summary right after the next job
group, and STOP releases the jobs of the blocks it closes, which always come
later.

Live rows by trial
------------------

A job takes the live-row count of the first data sample of its block. A
change of mask or remap is a data start, and no searched sweep crosses one,
so the count of every candidate must equal the live rows of its trial at its
sample. The testbench checks this on every candidate, with each row's live
bit taken from the configuration of the sample that feeds it through the
tree. The hard case is a decimated beam with a non-zero phase, whose last
pass sample of a block can straddle the activation frame. That sample is
written with every row zero and the live bits of the new configuration,
and must not change the job's count. These tests place candidates there and
next to data starts.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``top_rows_mask``
     - Two beams in pass 1. Beam 0's mask changes at frame 1,024, so the
       jobs of its pass-1 blocks 0 and 1 are CFG_EDGE, and a pulse is found
       whose sweeps begin 47 samples after the data start. Beam 1's mask
       changes at frame 3,072, where pass sample 1,535 (native samples
       3,071 and 3,072) ends its pass-1 block 1 and straddles the change,
       and a pulse at trial 600 is placed in that block.
   * - ``top_rows_remap``
     - Two beams in pass 2, a remap change at frame 3,072, where the last
       sample of beam 1's pass-2 block 0 straddles the change. Pulses at
       trials 520 (sweeps starting 40 samples after RUN's data start) and
       560 are placed in that block.
   * - ``top_rows_dead``
     - Two beams in pass 0 with zero-DM on. Beam 1 has every channel masked
       until frame 1,024 and beam 0 from then on, so blocks of each are
       skipped with a count of zero while the other beam is searched. A
       pulse of beam 1 is found 47 samples after its CFG_EDGE data start.

Each test fails if its straddling job was not searched, sent no candidate
or had one set of live rows over its samples, or if no candidate of a
CFG_EDGE job was checked. Every record is also compared bit for bit with
the model, so the summary's count is checked as well.

The model self-test (``top_model_selftest``) holds fixed expected counts
for beam 1 in passes 1 and 2, which are the live channels of each mask
under an identity remap. It covers blocks that end on a straddling
sample, a mid-block data start with samples of the old mask before it,
three data starts in one block, a block skipped with a count of zero that
ends on a straddle into a live mask, and a STOP that falls before the
sample of a configuration data start.

We ran the tests below on the RTL and testbench of commit ``87f90ae``,
the first that holds both the writer and the model that take the first
data sample's count. The first seven ran with ``make test-NAME SEED=1
BEAMS=2`` and the last two in ``make test SEED=1 BEAMS=2``. The whole list
(``make test QUICK=0``) was not run for these figures, and they have not
been updated for later RTL.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Test
     - Candidates checked
     - In CFG_EDGE jobs
     - In straddling jobs
     - Counts that differ
   * - ``top_rows_mask``
     - 26
     - 6
     - 20
     - 0
   * - ``top_rows_remap``
     - 14
     - 0
     - 14
     - 0
   * - ``top_rows_dead``
     - 25
     - 8
     - 0
     - 0
   * - ``top_cfg_change``
     - 25
     - 16
     - 0
     - 0
   * - ``top_masked``
     - 28
     - 0
     - 0
     - 0
   * - ``top_reconfig``
     - 2
     - 0
     - 0
     - 0
   * - ``top_decimated``
     - 56
     - 0
     - 0
     - 0
   * - ``top_pass0``
     - 64
     - 0
     - 0
     - 0
   * - ``top_beams``
     - 38
     - 0
     - 0
     - 0

That is 278 candidates, 30 of them in CFG_EDGE jobs, with sweeps beginning
47 samples after the data start at the nearest. The straddling job of
``top_rows_mask`` (beam 1, pass-1 block 1) carries 740 live rows on its 20
candidates and its summary, and that of ``top_rows_remap`` (beam 1, pass-2
block 0) 740 on its 14, which are the old configuration's rows of their
trials. Before the writer change both jobs carried the new configuration's
count (572 and 629).

Passes 4 and 5
--------------

Passes 4 and 5 follow the rules of passes 1 to 3, so these tests aim at what
their length and their place in the pass order can break. A pass-5 block is
32 native blocks, so each test runs the fewest beams and passes and the
shortest frame period that its rules allow, and uses blocks that a STOP or
the first run after RUN cut short wherever it can.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Checks
   * - ``top_pass5_job``
     - One beam in pass 5 alone. A first run stopped after 9 pass samples
       (a partial block closed by STOP), then a second run through a whole
       pass-5 block. Level-1 words, records and summaries bit-exact.
   * - ``top_pass5_edge``
     - A width-256 pulse on pass-5 samples 800 to 1,055 of one beam, across
       the end of block 0, with block 1 closed after 36 samples. The pulse
       must be found.
   * - ``top_pass45_change``
     - Two beams in bursts of three frames, so that spectra of the old
       block wait in the FIFO. Pass 5 enabled in sum mode at frame 1,024,
       pass 4 disabled and pass 5 back to the average at 2,048, pass 4
       enabled again inside its closed block at 3,072.
   * - ``top_pass5_shed``
     - Output held until after boundary 3,072 with passes 0 and 5. The soft
       shed takes pass 5 first, and a SHED summary of pass 5 counts it.
   * - ``top_pass5_add``
     - A beam added at a boundary, with passes 1 and 5. The first pass-5
       block of the added beam is partial and bit-exact.
   * - ``top_stop_six``
     - Two beams with all six passes open at STOP. Every block is
       summarized, and STOPPING ends within the bound of the specification.
   * - ``top_stop_pending``
     - Masks of both beams change at frame 1,024 and STOP follows 17 frames
       later, after the pass-4 sample of the change and before the pass-5
       one. The pass-5 start is dropped and its block is searched with the
       old mask (Valid data).
   * - ``top_straddle_sweep``
     - A pass-1 candidate whose sweep ends on the sample that straddles a
       mask change at the end of its block. That sample holds zero in every
       row and the new mask's live bits, and the record carries the job's
       count.

Unit tests add the same cases where a unit decides them: decimation by 16
and 32 in both modes with carries across blocks and a pass-5 block closed
by STOP and by a disable (``scrunch_decimate``, ``scrunch_top_pass``), the
rate of the decimation with six passes (``scrunch_rate``), the soft shed of
pass 5 and rings of passes 4 and 5 (``sched_passes``), a DONE in the first
cycles of STOPPING (``sched_stop_done``), activations of passes 4 and 5 and
of their decimation modes (``ingest_boundary_passes``,
``ingest_boundary_dec``), and the tiles of closed blocks in the fetcher,
the level-2 tree and the back end (``rdma_vend``, ``tree2_vend``,
``tree2_vend_random``, ``back_short``), with pass-4 and pass-5 records in
``back_passes``.

Random tests
------------

Each random test draws beam count, enabled passes, masks, remap tables
(monotonic, with a few broken entries), zero-DM, decimation modes,
threshold, pulses (width, DM, amplitude, arrival), noise, memory latency,
ready patterns and error responses. CI runs them with ``SEED=1`` and
``BEAMS=2``. Other seeds run outside CI.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Measures
   * - Full load
     - 64 beams, all passes, two consecutive native blocks, 400-cycle
       latency, random backpressure. No drop and no shed, engine
       utilization from the busy counters, and record latency against 1.5
       block periods. This run sends at least 4,097 frames (about 129 M
       cycles) and runs outside CI.
   * - Beam count and remap under load (``make perf-beams``)
     - 64 beams, all passes, reads and writes answered after 400 to 800
       cycles, random backpressure. ``BEAMS`` falls to 32 at native
       boundary 1,024 and returns to 64 at boundary 2,048, and the remap
       table changes at boundary 3,072. No drop and no shed over the run.
       Every job whose last spectrum comes before frame 4,096 leaves within
       1.5 block periods, the last blocks of the removed beams among them,
       and its summary carries the PARTIAL, CFG_EDGE, sample and live-row
       count that the schedule gives. Pulses in the first pass-0 blocks of
       the added beams must be found. The first blocks of passes 2 to 5 of
       the added beams end after frame 5,000 and are not reached.
   * - Steady load (``make perf-steady``)
     - The full-load run measured over native blocks 33 and 34, after every
       pass of every beam has had a whole block. It sends at least 36,865 frames
       (about 1.16 G cycles). ``make perf-steady-vlt`` runs it on a
       Verilator build with ``PERF_THREADS`` threads.
   * - Accuracy
     - Pulses of widths 1 to 256 at S/N 10 by brute-force 1/f^2
       dedispersion in NumPy. Recovery (95%) and S/N within 20%, per width
       and pass, with misses printed.
   * - Wide candidates
     - For the width-256 pulses of the runs named, NumPy's S/N at the
       candidate's own trial, width and sample and its best over the
       search's grid, beside the specified baseline and sigma at the
       candidate (``make accuracy-cand-snr``).
   * - Baseline
     - Baseline within 0.1 sigma of ``scipy.ndimage.median_filter`` over
       the equivalent window for 99% of samples, from the second level-3
       point on.

Checkers
--------

Bound SystemVerilog checkers carry concurrent assertions:

* the three invariants (trial 0 equals the plain sum of live rows at tree1
  and tree2, every accepted spectrum enters exactly one block per pass, no
  buffer is read before the writer's last B response),
* valid and ready rules on every port and internal bundle (payload stable
  while stalled),
* AXI rules (no 4 KiB crossing, distinct outstanding read IDs, at most 32
  reads outstanding, WLAST on the last beat, fixed size, burst and cache),
* ring ownership (a slot has one writer and is not reused while a job
  holds it), a packing slot is not rewritten before its burst left,
* no table bank swap while a refill or the reset clear runs,
* a carry record is not read while a write to it awaits its B response,
  nor after its last write was answered with an error, and every B
  response answers a write that is outstanding
  (``a_carry_read_after_write`` of the invariant checker, at the memory
  port),
* the reset outputs are low while ``rst_n`` is low.

The unit checkers of ``dv/checkers`` and the invariant checker are bound
in every top-level test. Each unit testbench binds the checkers of its own
unit.

Failure count
~~~~~~~~~~~~~

Every assertion of a bound checker, of the invariant checker and of
``tb_top`` increments one count, ``izs_check_pkg::failures``, in its
action block. At the end of a top-level test the testbench adds its own
error count to it. The test prints ``TEST PASSED`` only when the sum is
zero, and otherwise ``TEST FAILED`` with the sum and both parts. The unit
testbenches that bind checkers, and the ``formal_sva_*`` runs of
``make formal`` on them, apply the same rule to their closing line. The
make target of a test also still needs exit status 0 from the simulator.

We checked the rule on a deliberate test bug in a copy of the tree, never
in the product. ``scripts/check_failure_count.py`` copies the working tree
to ``build/failure_count`` and inverts ``a_ready_one_cycle`` of the
register checker there (PREADY must then stay high after every access, so
every APB access fails it while the testbench sees nothing wrong). It then
runs ``make test-top_pass0 SEED=1 BEAMS=2`` in the copy. The script fails
unless the planted assertion fired, no line starts with ``TEST PASSED``,
the closing line gives a nonzero assertion count and the make target
fails. A missing log or a run over its time limit also fails it. The
script runs the simulator only. The Verilator run in the table was made
outside make and outside the script.

.. list-table:: ``top_pass0`` with the planted fault
   :header-rows: 1
   :widths: 30 45 25

   * - Tree
     - Closing line
     - make target
   * - before the count (``61143dd``)
     - ``TEST PASSED``, after 1,538 failures of the planted assertion
     - fails, on exit status 1 only
   * - with the count (``scripts/check_failure_count.py``)
     - ``TEST FAILED: pass0 with 1538 failures (0 testbench errors, 1538
       assertion failures)``
     - fails
   * - with the count, ``make vtest-top_pass0`` in the same copy
     - none, because Verilator stops the run at the first failed
       assertion (``Verilog $stop``)
     - fails, on exit status 1

Proof properties at the top level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proof-form checkers (``izs_*_formal_chk.sv``) are not bound in the
top-level tests, because some of their environment rules, asserted on the
neighbours of a unit, are stricter than what the engine promises. The
scheduler's writer contract (``a_env_done_open``) takes a DONE only for the
block last opened in its buffer, while ``izs_sched_chk`` allows the writer
to reopen a buffer before an earlier DONE, which the scheduler then sheds.
Whether a top-level test reaches that case was not measured.

The table gives, for every property of those checkers, the top-level
checker that states the same rule at the same point. We read both sides of
each row. "In part" names a check that covers only some of the rule, and
the rest is unchecked at the top level. 10 of the 70 properties are
carried, 15 in part and 45 not at all. These are checked only by the
proofs and by their simulation forms (``formal_sva_*``), which run under
``make formal`` and not in ``make test``. This is a known issue.

.. list-table:: FIFOs and register slice (``izs_fifo_formal_chk``)
   :header-rows: 1
   :widths: 28 30 42

   * - Property
     - Top-level check
     - Status
   * - ``a_output_held``
     - ``izs_fifo_chk.assert_output_stable``,
       ``izs_skid_chk.assert_output_stable``
     - carried on every FIFO, RAM FIFO and register slice
   * - ``a_level_bound``
     - ``izs_skid_chk.assert_held_max``, ``izs_fifo_chk.assert_level_max``
     - carried on the register slice. In part on the FIFOs, where the
       bound is on the FIFO's own level, not on a count of words
   * - ``a_valid_only_held``
     - ``izs_skid_chk.assert_no_pop_empty``,
       ``izs_fifo_chk.assert_no_pop_empty``
     - carried on the register slice. In part on the FIFOs, again on the
       FIFO's own level
   * - ``a_level_match``
     - ``izs_fifo_chk.assert_level_step``
     - in part: the level follows pushes and pops, but its value after
       reset is not checked
   * - ``a_ready_unless_full``
     - ``izs_fifo_chk.assert_no_push_full``,
       ``izs_skid_chk.assert_no_push_full``
     - in part: no ready while full, but ready while not full is unchecked
   * - ``a_order``, ``a_latency_bound``, ``a_full_rate``
     - none
     - not carried

.. list-table:: Level-2 tile buffers and engines (``izs_tree2_formal_chk``, ``izs_tree2_core_formal_chk``, ``izs_tree2_drain_formal_chk``)
   :header-rows: 1
   :widths: 28 30 42

   * - Property
     - Top-level check
     - Status
   * - ``a_env_lo_write``, ``a_env_hi_write``
     - ``izs_tree2_chk.a_fill_lo_free``, ``izs_tree2_chk.a_fill_hi_free``
     - carried
   * - ``a_drain_not_filled``
     - ``izs_tree2_chk.a_fill_not_drain``
     - carried
   * - ``a_env_vend``
     - ``izs_tree2_chk.a_vend_range``
     - carried
   * - ``a_env_close``
     - ``izs_tree2_chk.a_done_hi_free``
     - in part: the upper half must be free when the tile closes, the
       lower half is unchecked
   * - ``a_compute_not_filled``
     - ``izs_tree2_chk.a_fill_not_compute``
     - in part: stated on the unit's ``busy_tree2`` rather than the
       engine's ``core_busy``. How the two relate lies in the RTL, which
       was not read for this table
   * - ``a_lo_falls_on_done``, ``a_hi_falls_on_done``
     - ``izs_tree2_chk.a_lo_fall``, ``izs_tree2_chk.a_hi_fall``
     - in part: not checked in the first cycle after reset
   * - ``a_limit_falls_on_done``
     - ``izs_tree2_chk.a_hi_limit_hold``
     - carried
   * - ``a_fill_behind_drain``
     - ``izs_tree2_chk.a_fill_behind_drain``
     - in part: the write must lie behind the drain's word, not behind a
       whole read burst that the last round has passed
   * - ``a_tile_drain_vend``
     - ``izs_tree2_chk.a_vend_pos``, ``izs_tree2_chk.a_vend_last``
     - in part: checked at the lane output, where every round must end at
       the vend taken when its tile closed, in fill order. The drain's own
       vend at its start is unchecked
   * - ``a_compute_not_drained``, ``a_fill_hi_free``, ``a_fill_lo_free``
       (on the buffer state), ``a_write_not_computing``,
       ``a_compute_owns``, ``a_drain_owns``, ``a_tile_not_refilled``,
       ``a_tile_computed_once``, ``a_tile_compute_tile``,
       ``a_tile_compute_vend``, ``a_tile_compute_ends``,
       ``a_tile_drained_once``, ``a_tile_drain_desc``, ``a_tile_drain_ends``,
       ``a_compute_no_idle``, ``a_drain_no_idle``, ``a_hi_level_exact``,
       ``a_lo_level_exact``
     - none
     - not carried
   * - ``a_core_quiet_idle``, ``a_core_starts``, ``a_core_stays_idle``,
       ``a_core_done_on_fall``
     - none
     - not carried
   * - ``a_drain_lower_blocked``, ``a_drain_upper_blocked``,
       ``a_drain_reads_in_window``, ``a_drain_done_in_window``,
       ``a_drain_busy_in_window``, ``a_drain_leaves_idle``,
       ``a_drain_passed_in_window``, ``a_drain_reads_ahead``,
       ``a_drain_passed_rises``
     - none
     - not carried

.. list-table:: Tile fetcher (``izs_rdma_formal_chk``)
   :header-rows: 1
   :widths: 28 30 42

   * - Property
     - Top-level check
     - Status
   * - ``a_ar_id_distinct``
     - ``izs_rdma_chk``, the immediate assertion "read ID reused while
       outstanding"
     - carried, on the whole ID where the proof takes its low five bits
   * - ``a_fill_lo_free``, ``a_fill_hi_free``
     - ``izs_rdma_chk.a_fill_lo``, ``izs_rdma_chk.a_fill_hi``
     - carried
   * - ``a_ar_id_range``
     - memory model of the testbench
     - in part: an ID of 32 or more fails when the read is accepted, not
       while it is offered, and not in a checker
   * - ``a_fill_close_free``
     - ``izs_tree2_chk.a_done_hi_free``
     - in part: the upper half only, at the tree2 end of the fill port
   * - ``a_ar_len_max``, ``a_id_held_to_last``, ``a_tile_beat_filled``,
       ``a_tile_beat_place``, ``a_tile_beat_data``
     - none
     - not carried

.. list-table:: Register block (``izs_regs_formal_chk``)
   :header-rows: 1
   :widths: 28 30 42

   * - Property
     - Top-level check
     - Status
   * - ``a_swap_not_busy``
     - ``izs_regs_chk.a_no_swap_in_refill``
     - carried
   * - ``a_commit_refused``, ``a_commit_error``, ``a_table_write_refused``,
       ``a_shadow_frozen``, ``a_active_on_activate``
     - none
     - not carried

.. list-table:: Scheduler (``izs_sched_formal_chk``)
   :header-rows: 1
   :widths: 28 30 42

   * - Property
     - Top-level check
     - Status
   * - ``a_tile_cur_written``, ``a_tile_prev_written``
     - ``izs_sched_chk``, the immediate assertions on the buffers of an
       accepted tile command
     - in part: checked when the command is accepted rather than first
       offered, and not for a killed job or a block shed by the writer
   * - ``a_tag_not_reused``
     - ``izs_sched_chk``, the immediate assertion "tag reused before its
       job end"
     - in part: checked when the descriptor is accepted rather than first
       offered
   * - ``a_env_done_open``
     - ``izs_sched_chk``, the immediate assertion on the last open of a
       buffer at its DONE
     - not carried: the top-level rule is looser by design (the last open
       may be up to 15 blocks ahead)

Reset tests
-----------

There is one clock domain and one reset.

* Reset while idle, then an access on every port in the first cycle after
  reset. The stream beat is discarded, scalar registers answer, and a
  COMMIT waits for the table clear.
* Reset in mid-traffic with reads and writes outstanding, a record on the
  output and a spectrum half received. No transfer completes during
  reset, and the next RUN gives bit-exact results.
* Reset during a refill and during STOPPING.

Cover points
------------

* Every framing fault, FIFO full, dead fill at frame start, inside and at
  the end.
* Every record flag, SHED summaries with counts above one, snr at 65,535.
* Every PSLVERR case and every meeting of the specification's table,
  including COMMIT in the boundary cycle and W1C or counter clear against
  an event.
* Soft shed and hard shed of a queued and of a running job.
* 32 reads outstanding, interleaved read data, 4 KiB write splits, error
  responses on tile and carry bursts.
* Data starts in block m - 1 and in block m, of type start and
  configuration.
* Every width tested and passing, ties on snr.
* Counter saturation, ``FRAME_LO`` capture.

Second review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Test
   * - Configuration change restarts valid data
     - Mask and remap commits under traffic with a pulse whose sweep
       crosses the change. Nothing from the crossing sweeps is reported, the
       job is CFG_EDGE, carries start cold, all bit-exact.
   * - Live-row count from mask and remap
     - Missing spectra at a block end leave the count unchanged. A job is
       skipped only if the first data sample of its block has no live row. Every candidate's count equals the live rows of its trial
       and sample (``top_rows_mask``, ``top_rows_remap``,
       ``top_rows_dead``, see Live rows by trial).
   * - 20-bit level-2 words
     - Pass 3 in sum mode at full-scale input, bit-exact level-2 series.
   * - Shadow writes while COMMIT pending
     - Writes to every shadowed register and table while pending, including
       the activation cycle, end in PSLVERR and change nothing.
   * - Soft shed by highest queued pass
     - Overload with the highest enabled pass idle and lower passes queued.
       A job of the highest queued pass is shed.
   * - Scale factor
     - Gaussian noise of known sigma through detrend gives sigma within the
       accuracy budget, and the accuracy run shows unbiased S/N.
