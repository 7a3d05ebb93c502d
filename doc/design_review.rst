Izmir-SPS design review
=======================

The architecture was reviewed against the requirements before design work
started, by working concrete cases through it: operations that meet on the
same state, full queues, errors and resets in mid-operation, and a
recomputation of the budgets. Each finding below names its failing case. The
architecture carries every fix, and *Izmir-SPS architecture notes* and
*Izmir-SPS interface specification* state the result. A second review of the
revised architecture added rows R15 to R20. A third, of four changes made after
the design was built (the STOP drain on unit emptiness, the hard-shed kill in the
fetcher, buffer identity by block bits and the run of dropped slots in ingest),
added rows R21 to R28. Row R29 comes from a test of the live-row count by
trial, written from the requirements. Row R30 comes from a review of the
passes at 16 and 32, which also found the budgets, the packed memory map and
the ring identity by block bits 3:2 sound for six passes.

Every covering test named below is in the test list. All of them passed in
the test step of ``.ci/run`` on a clean clone of commit ``01484de``, whose
RTL is the present one, which passed 156 tests. ``make perf-edges`` ran on
commit ``b3cfbd3``, the present RTL. ``make perf`` and ``make accuracy`` ran
on commit ``084ba94``, whose RTL differs from it in one select of
``izs_sched`` and in the depth of the ingest FIFO, and the figures quoted
from them are those of the README's results.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 32 24

   * - #
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - A tile of 32 single-port banks gives 32 accesses per cycle, but 32
       butterfly lanes need 128. A tile takes 20,480 cycles, tree2 needs
       187% of a block period, and every boundary sheds.
     - serious
     - Each row bank is four sub-banks interleaved by sample index, read and
       write cycles alternate, and the shifted upper stream is realigned
       from the previous word.
     - ``tree2_stream`` (5,136 compute cycles per tile, tile period 5,156), ``make perf`` for tree2 utilization at full load
   * - R2
     - At 64 beams with all passes, every eighth frame needs four trees per
       beam, 640 cycles per 491.5-cycle slot. The backlog reaches 20 spectra
       against a 16-deep FIFO, and a frame sent at line rate queues 56.
     - serious
     - The skip of trials below 512 in passes 1 to 3 is required (96 cycles
       per decimated tree), per-beam sample phases spread the decimated
       work, and the FIFO holds two whole frames.
     - ``tree1_basic`` and ``tree1_random`` (cycles per tree with the trees
       of one pass back to back, checked at 160 for pass 0 and 128 for each
       of passes 1 to 5, and the rate of pass-0 trees mixed with decimated
       ones printed but not checked), ``top_linerate`` (whole frames at line
       rate), ``top_frame_edges`` and ``top_frame_edges_six`` (frames at the
       edges of their intervals at 64 beams, one pass and six), ``make perf``
       (drops at full load), ``make perf-edges`` (full load with frames moved
       within their intervals)
   * - R3
     - 8-bit saturating rows clip wherever two channels share a row. A
       uniform 1/f^2 map of a 1.5:1 band at mean 128 clips half the time in
       the top rows, and S/N and recovery fail.
     - serious
     - Rows are 10 bits (any number of channels per row, the sum saturating
       at 1,023), level-1 words 15 bits in a 16-bit memory word.
     - ``top_wideband``, ``ingest_rows``
   * - R4
     - Tables swapped at arrival time give spectra of block n - 1 still in
       the FIFO the tables of block n, and block n - 1's jobs threshold with
       block n's ``SNR_THR``.
     - serious
     - The boundary is a point in ingest's processing order, spectra and
       jobs carry their configuration, and job descriptors copy
       ``SNR_THR``, ``PASS_EN``, decimation mode and live count.
     - ``ingest_boundary``, ``ingest_boundary_add``, ``top_reconfig``
   * - R5
     - A fully masked beam has all-zero trials, so baseline and scale are 0
       and every test passes: 32 junk records and STORM in every job. Zeros
       before RUN do the same.
     - serious
     - sigma has a floor of one LSB, a job with no live row sends its
       summary only, and samples whose sweep leaves the valid range are not
       searched or detrended.
     - ``top_masked``, ``back_flat``
   * - R6
     - With the output stalled for four block periods, job n holds buffer
       n - 1 until its summary leaves, the writer reuses a buffer that a
       queued job will read, and shed summaries pile up without bound.
     - serious
     - Buffers free when the last tile is filled, a running job shed by the
       writer gets no more fills, consecutive sheds share one summary, and
       cand drops records only before a job's first one.
     - ``top_shed_queued`` (hard shed of a queued job), ``top_kill_cold`` (kill of a running job with reads open), ``top_stall`` (every block accounted for, though the test does not require a shed), ``back_out_stall``, ``sched_hard``, ring ownership assertions in the scheduler checker (bound in the scheduler's unit tests and in every top-level test)
   * - R7
     - Two COMMITs five cycles apart while idle swap onto a half-refilled
       bank, and a COMMIT in the first cycle after reset activates
       uncleared RAM.
     - serious
     - Table accesses and ``CMD`` writes wait during a refill or the reset
       clear, and a COMMIT while one is pending ends in PSLVERR.
     - ``regs_tables``, no-swap-during-refill assertion in the register checker (bound in the register and ingest unit tests and in every top-level test)
   * - R8
     - SLVERR on the last burst of a tile zeroes samples that detrend to
       about -1,024 row means, enter the boxcar ring and carry into the next
       block, which loses its wide boxcars unflagged.
     - serious
     - A tile with a read error is not searched, its detrend carry is
       written back as loaded and its boxcar and selection state empty, and
       a carry read error starts that trial cold.
     - ``top_slverr``, ``back`` (read-error tile)
   * - R9
     - Firmware writes STOP after the input ends. Frames advance only on
       spectra, so the boundary STOP waits for never comes and the block
       never goes idle.
     - serious
     - STOP closes the current frame with dead fill and every open block at
       once, drains the jobs, then goes idle.
     - ``ingest_framing`` (STOP mid-frame), every top-level test ends with STOP and a drain
   * - R10
     - Every block end flushes every beam's cut groups in one frame (28,000
       to 33,000 W beats in 31,457 cycles), and a beam with phase 0 rewrites
       packing slot 0 before its flush has left.
     - moderate
     - Packing groups run on across block ends, and a straddling group goes
       out as two bursts when it completes.
     - ``wdma_random`` and ``wdma_rate_bp`` with the packing-slot assertion, ``make perf``
   * - R11
     - A baseline interpolated between the two latest level-3 points lags
       about 3,000 samples and differs from a centred 2,000-sample running
       median by 0.04 sigma on white noise, more with drift and warm-up.
     - serious
     - The equivalent window is the hardware's own, 2,000 samples centred
       1.5 x 2,000 behind the sample, and warm-up is excluded and stated.
       The margin stays thin.
     - ``make accuracy`` (baseline comparison; the target is missed, see the README), ``make accuracy-baseline-twin``
   * - R12
     - The tree's delays depart from the linear sweep by up to 1.7 samples,
       so a width-1 pulse keeps about 0.69 of its brute-force S/N and most
       width-1 pulses at S/N 10 fall below 8.
     - serious
     - None within the tree the requirements fix. It is stated as a limit,
       and intra-subband delay correction is later work.
     - ``make accuracy`` (recovery and S/N ratio per width and pass; the target is missed, see the README), ``make accuracy-narrow`` (width-1 S/N kept per trial)
   * - R13
     - The drain frees the upper half of a shared buffer only in its last
       round, so a tile turns around in 5,400 to 5,800 cycles, not 5,120.
     - moderate
     - tree2 counts the upper read bursts that the last round has read, and
       rdma fills them while the drain runs. At full fill and drain rate a
       tile turns around in its compute time. At the back end's round time
       the upper fill still trails the last round (architecture notes,
       Back end).
     - ``tree2_stream`` (tile period 5,156), ``tree2_vend``, ``make perf``
   * - R14
     - Frame k carries beams 0 to 40, beams 0 to 49 of frame k + 1 are
       lost, and beams 50 to 63 of k + 1 join frame k. Every later sample
       index is one short.
     - moderate
     - None from beam order alone. The specification states the limit.
     - ``ingest_merged_frame``
   * - R15
     - A mask, remap, zero-DM or decimation change mid-run leaves sweeps that
       mix rows of both configurations, and level-1 delay lines, baseline
       and boxcar ring that hold the old rows. Candidates near the change
       are false or have wrong S/N.
     - serious
     - The change is a new start of valid data for the affected beams and
       passes. Sweeps crossing it are not searched, carries start cold, and
       the job is flagged CFG_EDGE.
     - ``top_cfg_change``, ``top_reconfig``, ``scrunch_pass_enable``
   * - R16
     - A live-row count taken from the data would fall when a spectrum is
       dead-filled, so a block ending on a missing spectrum reports a wrong
       count or is skipped with live data in it.
     - moderate
     - Live rows derive from mask and remap only. The count is that of the
       block's first data sample (see R29), which a missing spectrum at the
       block's end does not change, and a job is skipped only if that count
       is 0.
     - ``top_lost_end``
   * - R17
     - With the saturating-sum decimation a pass-3 row reaches 1,023, and a
       trial of 1,024 rows exceeds the 18-bit level-2 word and wraps.
     - serious
     - Level-2 words are 20 bits in the tile and on the back-end lanes.
     - ``top_sum_fullscale``
   * - R18
     - A table write after COMMIT and before the boundary lands in the bank
       about to be activated (or is lost to the refill), so part of a
       configuration takes effect at an unknown boundary.
     - serious
     - Writes to shadowed registers and tables while COMMIT_PENDING end in
       PSLVERR and change nothing.
     - ``top_pending_write``, ``regs_basic``, ``top_meet_stop`` (a ``SNR_THR`` write that
       completes on an activation edge must end in PSLVERR and change nothing, cover point
       ``c_meet_shadow_write_at_activation``)
   * - R19
     - Soft shed takes the oldest queued job of the highest enabled pass.
       When that pass has no queued job, nothing is shed and the beam stays
       overdue.
     - moderate
     - Soft shed takes the beam's queued job of the highest pass that has
       one queued.
     - ``sched_soft``; the top level cannot see which queued job is shed
   * - R20
     - The robust scale applies the median-absolute-deviation factor 1.4826
       to averaged absolute deviations, overestimating sigma by about 18%
       and lowering every S/N by the same.
     - serious
     - The factor is sqrt(pi/2), 20534 in Q2.14.
     - ``make accuracy`` (robust sigma over the standard deviation of the
       noise, 0.991 to 0.994)
   * - R21
     - STOP is written in the first frame of block 4 while a read of job 0's
       tile 10 is held. The OPEN of block 4 reaches the scheduler after
       STOPPING is set, and the specification sheds nothing while
       STOPPING, so job 0 could read block 4's sample at tile position 1,024.
     - serious
     - None was needed in the RTL, which hard-sheds at an open taken while
       STOPPING as at any other time. The STOP paragraph of the specification
       now says so. Job 0 itself never meets the OPEN of block 4, because
       the OPEN of block 3 reopens its overlap slot and sheds it, so the
       test holds a read of job 1, which reads slot 0 as its overlap. The
       fetcher's kill mask follows the open by one cycle. The back end's
       kill notice waits until the fetcher has taken the tile command on
       offer, here when the held read returns, and the specification now
       says so too.
     - ``sched_stop_open``, ``top_stop_open`` (job 1 must be shed at the
       OPEN of block 4, the fetcher's kill mask must come within two cycles
       of it, no read of slot 0 may be issued before the kill notice, and a
       SHED summary counts job 1 during the drain)
   * - R22
     - The output is held from boundary n, released at STOP, and STOP comes
       just before boundary n + 1. The soft shed lets 11,008 tiles queue, so
       the drain takes 1.91 to 1.93 native block periods against the bound
       of 1.5, which counts only the jobs that STOP releases.
     - moderate
     - None in the design. The specification keeps 1.5 periods when no job of
       an earlier boundary is queued at STOP (1.40 to 1.42 periods at most)
       and gives 2 periods after a backlog.
     - ``top_stop_frame`` (drain with no backlog), ``top_drain_backlog``
       (one beam in passes 0 and 1, the output held from boundary 2 and
       released at STOP just before boundary 3, with tiles of earlier jobs
       still to read at STOP). At this size the drain is far inside the
       bound, and the case at 64 beams is not run
   * - R23
     - Write responses are held from the last burst of block 1 until the
       writer has reopened slot 0 for block 4. The DONE of block 1 matches
       its own slot, so job 1 is released and reads block 4 as its overlap.
     - serious
     - None was needed. The scheduler marks the overlap buffer of block m - 3
       lost at the open of block m and sheds that block at its DONE.
     - ``sched_reopen``, ``top_bresp_hold`` (with pass 0 off for blocks 2 and 3, since the writer
       stops at 32 outstanding write responses and cannot reach the case as written)
   * - R24
     - A carry write of job m's last round fails after job m + 1 has started
       warm. The successor can no longer start cold, and the late cold mark
       covers kills only, so it can use a record a block old with no COLD.
     - serious
     - A carry fence. A warm job's carry reads wait until every carry write
       of the previous job of its (beam, pass) has had its response, and a
       response with an error marks the waiting job cold in the same cycle
       as its release, so no carry read of it is issued. The same wait is
       the interlock that the specification asks between a carry record's
       write and its next read.
     - ``sched_fence``, ``sched_fence_kill``, ``sched_fence_hard``, ``sched_fence_reuse``,
       ``rdma_wait``, ``rdma_wait_random``, ``wdma_fence``, ``back_kill_shed``,
       ``top_carry_err_late`` (the error response to job 3's carry write of
       trial 1,020 is held until job 4 has issued its first tile read, and
       job 4's records must match a model that starts it cold),
       ``top_carry_hold`` (the response to each job's last carry write is held
       until the next job reads tiles, with carry write errors, and no carry
       read of trials 0 to 991 may be issued while a last-tile carry write of
       the job before waits for its response)
   * - R25
     - BEAMS 48 on a 64-beam block and a run of dropped slots that begins at
       beam 20. Every frame of the run walks beams 48 to 63, which count in
       ``CNT_BAD_BEAM`` and raise FRAMING, though none arrived.
     - moderate
     - A run's top beam is the active ``BEAMS`` - 1 when it begins, so it
       walks no beam at or above ``BEAMS``, and a dropped spectrum of such a
       beam gets no place in it. A beam the run walks past is counted in
       ``CNT_MISSING`` as the run grows. The frame side counts nothing for a
       dropped slot, and one at or above the ``BEAMS`` active when it is
       processed takes no slot.
     - ``ingest_run_beams`` (``BEAMS`` 48 on 64, a run crossing beam 47
       three times with beams 48 to 63 dropped into it: no bad or missing
       beam counted, FRAMING low), ``ingest_run_boundary`` (``BEAMS`` 4
       falls to 2 at frame 1,024 while a run waits), ``ingest_queue_full``,
       ``top_drop_beams`` (4 beams on 8)
   * - R26
     - BEAMS 8, a run of dropped slots with last beam 3, then a stray beam 20
       and beam 4. The stray beam moves the run to 20, beam 4 begins a new
       frame, and every sample index after it is one frame late.
     - serious
     - A stray beam that entered the order, as in ``top_drop_stray``,
       already took no part in framing. One dropped while a run waited moved
       the run as described, and now gets no place in it (R25 fix) and is
       counted in ``CNT_DROPPED`` (R27 fix). The specification states both
       paths.
     - ``ingest_run_beams`` (beams 48 to 63 dropped into a waiting run at
       ``BEAMS`` 48, and beam 55 dropped for want of a buffer slot),
       ``ingest_queue_full`` (beams 8 to 63 into a run at ``BEAMS`` 8),
       ``top_drop_stray``
   * - R27
     - STOP is written while a run of dropped slots waits in ingest's order.
       STOP discards the run, so its drops never reach ``CNT_DROPPED`` and
       DROP is not raised.
     - moderate
     - ``CNT_DROPPED`` counts ingest's arrival drop pulse and nothing else,
       so every spectrum dropped while RUNNING is counted once and raises
       DROP, whether its slot is later processed or discarded by STOP. A
       dropped spectrum of a beam at or above ``BEAMS`` counts there too,
       not in ``CNT_BAD_BEAM``. The ingest checker ties every
       ``CNT_DROPPED`` event to the pulse. The short ``FRAME_LO`` once read
       in ``top_bresp_hold`` (2,246 after 4,296 frames sent) was not looked
       at again.
     - ``ingest_drop_stop`` (STOP with a run waiting that holds walked
       beams, beams at or above ``BEAMS`` and one above ``MAX_BEAMS``),
       ``ingest_queue_full``, ``ingest_drop``, ``top_drop_stop``
   * - R28
     - BEAMS drops to 1 at frame 8,192 and returns to 2 at frame 9,216 with
       passes 2 and 3 on. Pass-3 block 1 of beam 1 is closed by the removal
       and opened again by the return, so the block gets two jobs and two
       summaries.
     - moderate
     - Fixed in scrunch. A close that finds the block of its (beam, pass) open
       shuts the pass, and a later sample of it is compared with the closed
       block's number in the close marks. Samples of the closed block are not
       sent, so the start carried from the close lands on position 0 of the
       next block. RUN clears the flags. The rule is in the specification
       (Valid data).
     - ``scrunch_reopen`` (removal and return on native block boundaries at
       frames 13,312 and 14,336, and a ``PASS_EN`` change at 12,288 and
       13,312, where the held blocks end within about one native block),
       ``scrunch_pass_enable``, ``top_reopen``
   * - R29
     - Two beams in pass 1, and beam 1's mask changes at frame 3,072. Pass
       sample 1,535 of beam 1 (native samples 3,071 and 3,072) ends its
       pass-1 block 1 and straddles the change, so the job takes the new
       mask's live-row count (572), while every sample it searches holds the
       old mask, whose trials have 740 live rows. The job is not CFG_EDGE.
     - moderate
     - Fixed in the writer. The job takes the live-row count of the first
       data sample of its block, which is the sample at the block's latest
       data start or, without one, the block's first sample. Later samples
       leave the count and the any-live flag as they are, so a last sample
       that straddles a configuration data start no longer changes them.
       Scrunch and tree1 are unchanged. The rule is in the specification
       (Jobs).
     - ``wdma_live_rows`` (counts that change at a block's last sample, at
       the end of a full block and before a close, data starts in mid-block
       with and without live rows, three starts in one block, a start at
       position 0 and a one-sample block), ``top_rows_mask``,
       ``top_rows_remap``, ``top_rows_dead``
   * - R30
     - 64 beams, six passes, output ready, STOP 32 frames after boundary N.
       About 2,860 tiles of N's jobs are still queued, and STOP closes 64
       blocks of pass 0 and up to 320 of passes 1 to 5, 7,070 tiles more.
       At 5,656 cycles a tile that is 1.74 native block periods, against the
       1.5-period target for the blocks that STOP closed (1.42 with four
       passes). ``PASS_EN`` bits 1 to 5 cleared at N with STOP soon after
       give 1.62.
     - serious
     - The back end works a closed block over its valid range only. rdma
       fills a tile up to vend rounded up to a burst of 8 positions and
       hands vend to tree2, which computes and drains only up to vend, and
       detrend, boxcar and cand take the short rounds. The same STOP then
       needs about 7,800 tile periods, 1.37 periods. The specification
       restates the STOP bound for six passes (Commands, Performance).
     - ``tree2_vend``, ``tree2_vend_random`` (tile cycles against valid
       length), ``rdma_vend``, ``back_short``, ``top_model_selftest`` (the
       model's count of tile periods), ``top_stop_six``; ``make perf-stop``
       on ``b2b26f5`` (STOPPING 1.327 periods beside 7,548 tile periods
       left, records at most 1.334); ``make perf-stop-passes`` on
       ``35ebced`` (0 dropped, 0 shed, STOPPING 1.234 periods beside 7,048.0
       tile periods left in the model, records at most 1.235, targets met)
       and before on ``41f3468``, which had the level-2 hand-over without
       the writer's close path (STOPPING 1.233, records at most 1.234, 256
       spectra dropped at the change)
