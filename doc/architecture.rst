Izmir-SPS architecture notes
============================

``izs_top`` is one Verilog-2005 block on one 480 MHz clock with one
synchronous active-low reset. Its size is set by ``MAX_BEAMS`` (64). Spectra
enter on the left, level-1 trial series leave for external memory and come
back as tiles, and candidate records leave on the right. What is seen at the
ports is specified in *Izmir-SPS interface specification*, and these notes
describe how the units share the work.

Dataflow
--------

.. code-block:: text

                 +--------+   +---------+   +-------+   +------+  AW/W/B
   s_axis_spec ->| ingest |-->| scrunch |-->| tree1 |-->| wdma |---------+
                 +--------+   +---------+   +-------+   +------+         |
                     ^                                     |  ^          v
                     | tables, cfg                 wb_*    |  | cw_*   memory
                 +--------+                            +-------+         |
   s_apb ------->|  regs  |-- cfg, counters, irq       | sched |         |
                 +--------+                            +-------+         |
                                                  tc_* |   ^ jd_*        |
                                                       v   |             |
                 +------+   +--------+   +---------+  +-------+   AR/R   |
   m_axis_cand <-| cand |<--| boxcar |<--| detrend |<-| tree2 |<-+ rdma |<-+
                 +------+   +--------+   +---------+  +-------+  +------+
                     ^  carry in (cr_*) from rdma, carry out (cw_*) to wdma

rdma owns the AXI read channels and wdma the write channels, so the memory
port needs no arbiter. sched never touches data. It sees block events from
wdma, dispatches tiles to rdma, hands job descriptors to the back end, and
decides shedding.

The front end (ingest, scrunch, tree1, wdma) runs in frame order and never
stalls on the back end. The back end (rdma, tree2, detrend, boxcar, cand)
runs in job order and stalls on the output. The block rings in external
memory decouple the two, and shedding bounds how far the back end may fall
behind.

Time base
---------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - clock
     - 480 MHz, 2.083 ns
   * - sample time
     - 65.536 us, 31,457.28 cycles
   * - spectrum slot at 64 beams
     - 491.52 cycles
   * - native block (1,024 samples)
     - 67.11 ms, 32,212,255 cycles
   * - spectrum on the input at line rate
     - 48 cycles

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 50 36

   * - Unit
     - Work
     - Main state
   * - ``izs_regs``
     - APB4 completer, shadow and active configuration, table banks and
       refill, counters, interrupt, activation at ingest's boundary
     - REMAP and MASK in two banks each
   * - ``izs_ingest``
     - length checks, frame tracking, dead fill, mask, zero-DM, monotonic
       remap onto 1,024 rows, live-row count, data-start and close tokens
     - input FIFO of 2 x ``MAX_BEAMS`` spectra, row assembly buffer
   * - ``izs_scrunch``
     - pass-0 pass-through, decimation by 2, 4, 8, 16 and 32 with per-beam
       phase, block and position numbering
     - a 1,024-row accumulator per (beam, pass) and a ready buffer per
       pass, for passes 1 to 5
   * - ``izs_tree1``
     - stages 1 to 5 in 32 subbands on 16 butterfly lanes, skip of trials
       below 512 in passes 1 to 5
     - delay lines per (beam, pass)
   * - ``izs_wdma``
     - corner turn into 512-byte bursts, AXI write channels, carry
       write-back, block OPEN and DONE events
     - 8-sample packing buffer per (beam, pass)
   * - ``izs_rdma``
     - tile and carry fetch, 32 reads in flight, reordering by ID, zero
       substitution outside the valid range
     - ID table
   * - ``izs_tree2``
     - stages 6 to 10 in place on a double-buffered tile, 32 butterfly lanes,
       drain to 8 lanes, each tile worked up to its job's valid end
     - 2 x 32 x 2,048 x 20 bits
   * - ``izs_detrend``
     - baseline and scale chains, 8 lanes
     - pending points per lane, carry in memory
   * - ``izs_boxcar``
     - prefix-sum ring, nine widths, threshold test, S/N divider
     - ring per lane, carry in memory
   * - ``izs_cand``
     - trial peaks, per-trial and job caps, survivors over five trials,
       record and summary output, SHED summaries
     - trial window, top-32 table, shed counters per (beam, pass)
   * - ``izs_sched``
     - ring ownership, job queue, tile dispatch, soft and hard shed, STOP
       drain
     - ring and job state per (beam, pass)

Shared primitives sit in ``rtl/common``: a single-port RAM wrapper (arrays
over 4,096 bits map to ASAP7 macros), flop and RAM FIFOs, a register slice,
a median-of-5 network and a pipelined divider. Every ASAP7 macro is single
port, so a RAM that is read and written in one cycle is built from two
banks (ping-pong or even and odd).

Front end
---------

ingest keeps two frames of spectra in its FIFO, the largest burst at line
rate that the arrival rule of the specification allows, and works one frame
in about half a sample time, so the FIFO has emptied before another such
burst can begin.

The configuration boundary is a point in ingest's processing order. Ingest
pulses ``ing_boundary`` before it processes the first spectrum of frame
1,024n, regs swaps banks in that cycle, and ingest processes the spectrum
one cycle later with the new tables. Every row beat therefore carries the
configuration it was formed with, and the job descriptor copies
``SNR_THR`` and the live-row count when its block starts.

Row formation merges channels in row order, which is why REMAP must be
monotonic. An entry that goes backwards would need a row that has already
left, so that channel is dropped and the rule is stated in the
specification. Any number of channels may share a row, and up to four do
in a wide band, so rows are 10 bits and the sum saturates at 1,023.

scrunch gives each beam its own phase in every pass (offset b mod 2^p).
Without it every beam would finish its decimated samples in the same
frames, and those frames would carry six trees per beam. With it every
frame carries the same tree1 work, and each native block releases 64
pass-0, 32 pass-1, 16 pass-2, 8 pass-3, 4 pass-4 and 2 pass-5 jobs at 64
beams. Below 32 beams the pass-5 jobs fall in some native blocks only. A decimated
sample can straddle a native block boundary, so scrunch carries unpaired
samples across blocks.

A decimated block can be closed by a removal and met again by a return
inside it. scrunch keeps it closed with a shut flag per (beam, pass), set by
a close that finds the block open. While a pass is shut, each sample it
would send is compared with the block number still held in its close mark,
and samples of the closed block are dropped. The data start that the close
left pending is then sent with position 0 of the next block, so the writer
never opens a block twice. The compare adds eight cycles to a spectrum that
completes a sample of a shut pass, and none to any other.

Each decimated pass is one instance of the same stage module. A stage
keeps the accumulator of its (beam, pass) in RAM, pairs the samples that
the pass below it completes, and holds a completed sample in a ready
buffer of 128 beats until the sequencer replays it after the pass-0
beats. The phase bit of the beam tells the first sample of a pair from
the second, so the carry across blocks needs no logic of its own. With all
six passes a spectrum takes about 251 cycles in scrunch, one output beat
per cycle (``scrunch_rate``).

Row beats enter scrunch and tree1 through a full-rate register slice, and
scrunch delays RUN by the same cycle. Hold repair pads
every input path against a clock tree that reaches the registers 500 to
900 ps after the port, and the padding costs its full delay at the slow
corner, so only a register may sit behind a port. The slice adds
one cycle of latency to each unit and costs no throughput. In tree1 the
slice is written out so that its data registers load on internal state
alone. Behind ``izs_skid`` the valid input also enabled every data
register, and the hold padding of the data inputs then lay on the path of
the valid as well.

tree1 computes the first five stages inside each subband. In passes 1 to 5
only subband trials 16 to 31 are wanted, and the butterflies feeding only
lower trials are skipped, which cuts a tree from 160 to 96 cycles. The
skip is needed to meet the budget. A data start empties the delay lines of
its (beam, pass) through first-use flags held in flops, because RAM
contents are never cleared.

A butterfly step passes lookup, issue, read, butterfly and write-back
stages. The delay-line words are registered between the read and the
butterfly, because the macro rows of a bank spread over the die and their
read leaves no time for the adders. Results are written back three cycles
after their issue, and the step order issues a step at least four steps
after the steps whose results it reads (four in passes 1 to 5, eight in
pass 0). Subband trials leave through a two-entry queue, so ``t1_ready``
moves only its pointers and not the enables of the payload.

wdma packs 8 samples of every trial of a (beam, pass) into one 512-byte
burst. Groups are phased by b mod 8 and run on across block ends, so only
one beam in eight completes a group in any frame and the write channel
sees an even load. A group that crosses a 4 KiB boundary, which includes
every block end, goes out as two bursts when it completes, and the block's
release waits at most 7 samples for it.

Closes do not take part in the beat flow. wdma takes a close token in the
cycle it arrives and sets the wait flag of its (beam, pass), so the walk of
up to 384 closes after STOP, a beam removal or a pass disable never holds
tree1. ``t1_ready`` therefore depends on ``t1_close`` and on the wait flag
of the beat's (beam, pass) within the cycle. A scan pointer steps through
the flags, one (beam, pass) per cycle, and stops on a waiting close. The
close is worked by the same control as a sample event once no beat, sample
event or flush of any stream waits, with room for two data flushes left in
the descriptor queue. Its group then goes through the flush queue like a
complete group, which keeps the descriptors in burst order, and a complete
group waits at most for one closed group. Sample events need room in the
flush queue only at a group end, so the control keeps taking them while a
flush waits for write responses. A sample beat of a (beam, pass) whose
close still waits is held on ``t1_*``, which only a reopen within a few
frames of the close could cause.

Back end
--------

sched releases job (b, p, m) when wdma reports the last B response of
buffer m. Ready jobs queue in release order. sched sends a job's tiles to
rdma once detrend has taken the job's descriptor. detrend takes the next
descriptor while a job runs and holds it beside that job. It starts the
waiting job, and passes its descriptor on to boxcar, once the job before
has stored its last round and handed its end to wdma. The next job's first
tiles are therefore fetched and computed beside the last drain of the job
before, and their rounds wait in tree2 until detrend starts the job. Jobs
still start in release order and pass through detrend, boxcar and the
carry fence one at a time, as before. Job m reads buffers m - 1 and m, and
both are free once its last tile has been filled into tree2, not when its
records leave. A ring of four buffers then gives the writer three block
periods of slack.

rdma issues 256 bursts of 512 bytes per tile with up to 32 in flight under
distinct IDs and writes each returning beat straight into its tile
position. Positions outside the valid range are written as zeros without a
read. The 32 carry records of a tile are fetched ahead of it and passed to
the back end in trial order.

sched and its ring keep the state of each (beam, pass) in rows indexed
{beam, pass}, eight rows a beam, because the six passes are rounded up to a
power of two. The rows of passes 6 and 7 are never written, and no index
that the beam and pass fields can hold passes the end of an array. The
release queue holds one entry per job slot of the six passes.

sched tells the four buffers of a ring apart by the slot m mod 4 and keeps
bits 3:2 of the block index with every buffer the writer opens and with
every job slot. A DONE whose block does not match the last open of its
buffer means that the writer has already opened block m + 4 there, and
the block is shed instead of released. The writer's descriptor, done and
event queues hold fewer than 16 closed blocks whose DONE sched has not
taken, so the last open of a buffer can never be 16 blocks ahead of the
DONE it is matched against. The scheduler checker asserts it, but only
the scheduler's unit tests bind that checker, and their block events come
from the testbench, not from wdma. No order between the writer's DONE of
block m and its OPEN of block m + 4 is assumed.

A hard shed of a running job reaches rdma in the cycle after sched takes
the writer's open event, as a mask of killed tags that bypasses the tile
command queue. rdma issues no further read for a killed tag, replaces the
beats of its reads still outstanding by zeros and fills the rest of its
tiles with zeros. The tile command on offer at that moment may still be
accepted, and is filled with zeros. The back end hears of the kill later,
with the final tile count, once no command of the job is on offer. A
killed tag stays killed in rdma until its next job's first command after
that notice, and by then every tile of the killed job has left rdma,
because the back end ends a killed job only after its last tile. Rounds of
the killed job that detrend stores before the notice reaches it still
write their carry records, from zeros or from data read before the kill.
Nothing reads them, because the next job of that (beam, pass) starts
cold.

That next job may already have started when the kill comes. sched then
marks its tag in ``cold_mask`` in the same cycle as ``hk_mask``. rdma
issues no further carry read for a marked tag and turns every record of
it still in the carry ring into a cold marker, those read before the mark
included. None of them can have reached the back end, because they queue
behind the records of the killed job's last tile, and the back end takes
those only after that tile is filled. The mark stays until the tag starts
its next job.

tree2 holds two tile buffers. Each buffer is 32 row banks, and each row
bank is four single-port sub-banks of 512 x 20 bits interleaved by sample
index mod 4. Compute alternates a read cycle and a write cycle. A read
cycle fetches four consecutive samples of a lower row and of an upper
row, the shifted upper stream is realigned from the word read before, and
the four results of each row go back on the next cycle. Sixteen row pairs
times four samples every two cycles is 32 butterflies per cycle, so a tile
takes 5 x 2,048 x 32 / 64 = 5,120 cycles. Stages run in descending time
order, so an in-place write never overwrites a sample still to be read.
The fill writes one beat (16 subbands of one sample) into 16 sub-banks at
once, so no write mask is needed.

While one buffer computes, the other drains its 1,024 outputs of each trial
to the 8 back-end lanes (one trial per lane, four rounds of 1,024 samples)
and refills. The fill writes the overlap half first, since that half holds
no output. A fill beat of the upper half covers rows of every round, so an
upper position is free only once the last round has read it. tree2 counts
the read bursts of 8 upper positions that the last round has read in both
row halves and offers the count to rdma as ``t2_hi_limit``. The count only
rises until the fill buffer's tile is closed. rdma issues the upper bursts
below it while the drain still runs, and holds the last burst of a tile
until the whole upper half is free, so a tile is never closed into a
buffer that is still draining. The drain ends a round at or past its last
word, so its word count never wraps and the count it reports never falls
within a drain.

Back to back at full fill and drain rate, a whole tile turns around in its
compute time (5,156 cycles in ``tree2_stream``, 5,656 before the fill
ahead). With the back end's 1,181.5 cycles per round and the read latency,
the upper fill trails the last round, which starts about 3,500 cycles into
the drain. In the STOP drain of ``make perf-stop`` the design takes 5,664
cycles per tile period that the model counts, with tree2 busy 90.6% of the
drain.

Carry fence
-----------

A job's carry reads wait until every carry write of the job before it in
its (beam, pass) has had its write response. detrend ends a job with live
rows once boxcar has taken the last detrend beat of the job's last
record, or once a killed job has taken its last tile. boxcar passes that
beat on only to the writer, which queues the record's burst before it
takes the first beat. It then offers the job's tag to wdma on ``dt_end_*``. wdma puts
the tag into its in-order response queue behind that record's burst, as
an entry with no AXI burst, and sends a fence event with the tag when the
entry reaches the head. Every carry write uses ID 0 and the responses
return in order, so the event follows the last response of the job. Jobs
pass through the back end one at a time, so the event's error bit is the
OR of every carry write response since the fence event before it.

sched marks a tag as fenced (its fence event still owed) when a job with
live rows starts in it, and clears the mark at the tag's fence event. A
tag is not reused while it is marked. A job that starts warm while job
m - 1 of its stream is marked waits on that tag. Its bit in
``wait_mask`` holds rdma's carry walker, which tests it after the cold
and kill tests, so a cold or killed job never waits. The fence event
clears the wait and, if its error bit is set, sets the job's
``cold_mask`` bit at the same clock edge, so no carry read of the job is
ever issued and every record of it leaves as a cold marker. If no later
job of the stream has started by the time of an error event, the
stream's cold flag is set instead and the next job starts cold. No job
starts in a cycle with a fence event.

Every job with live rows sends exactly one fence event, killed jobs
included, so a marked tag is always released. A fence event names a tag,
and the tag is not reused until then, so a late event of a killed job
cannot release a later job of the same stream. The fence depends only on
the previous job's back end and on write responses, never on the
waiting job, so it cannot deadlock. A long hold of write responses holds
the waiting job's carry walker and, behind it, the carry reads of later
jobs, but not tile reads.

STOP drain
----------

The drain ends on emptiness. Every unit from ingest to cand reports a
registered level that is high when it holds nothing, and sched ends
STOPPING when all of them, together with its own registered idle, are
high in the same cycle. STATUS.DRAINED is that same AND.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Level
     - High when the unit holds
   * - ``ing_idle``
     - no spectrum, descriptor, row beat, close or dead fill, and no STOP
       request is being taken in
   * - ``scr_idle``
     - no spectrum in its sequencer or pipeline and no beat in its output
       queue (unpaired decimation samples do not count)
   * - ``t1_idle``
     - no spectrum tree, close token or output beat
   * - ``wd_idle``
     - no beat, close, flush, block descriptor, event, burst, carry write
       or write response outstanding
   * - ``rd_idle``
     - no tile command, read, fill beat or carry record
   * - ``t2_idle``
     - no tile in either buffer and no fill beat
   * - ``dt_idle``
     - no job descriptor, round, carry record, carry write or job end
       owed to wdma
   * - ``bx_idle``
     - no job descriptor, round, event or carry write
   * - ``cd_idle``
     - no job, record, summary or SHED summary waiting or being sent
   * - sched
     - no queued or running job, open block, shed notice, kill or fence
       event owed

Every level shows its unit's state of the cycle before. An item handed
from one unit to the next is held by the sender in the cycle of the
transfer and by the receiver in the cycle after, so in the registered
view it is never missing from both. A notice sched sends as a pulse
(shed, kill, job end) is held in sched in the cycle it leaves, and
sched's own idle is registered for that reason. ingest reports busy in
the cycle after a STOP request, before its close work shows in its own
state. Open groups in wdma's packing buffer are not counted, because the
STOP closes flush them and the closes are counted on their way there.

detrend, boxcar and cand run one trial per lane at one sample per cycle.
Their per-trial state lives in the carry records, so a lane switches trial
at every round. The baseline trails the data by design (interpolation
between the two latest level-3 points), so no lookahead buffer is needed.
The boxcar test uses no divider. The S/N of a passing event comes from one
pipelined divider per lane, and events are rare, so it never limits the
rate.

Level-2 words are 20 bits. With the saturating-sum decimation a row of pass
3 reaches 1,023, and a trial adds 1,024 rows, so 18 bits would wrap.

Valid-range tiles
-----------------

A block that STOP, a beam removal or a pass disable closes holds samples
only up to its last position s, and its job's vend is 1,024 + s. rdma
fills a tile of such a job only up to vend rounded up to a whole read burst
of 8 positions, and hands vend to tree2 with the tile (``td_vend``). tree2
runs each stage only over the words that outputs up to vend depend on, and
its drain sends positions 1,024 to vend in each round. The overlap half is
always filled and computed, so a tile takes about (1,024 + s) / 2,048 of a
whole tile period, about half for a nearly empty block.

detrend, boxcar and cand take the short rounds as they come. Positions
past vend were never searched and never entered the statistics, so only
the timing changes, never a record. At 64 beams with six passes, a STOP 32
frames after a boundary then needs about 7,800 tile periods, 1.37 native
block periods, against 1.74 with whole tiles.

Narrow-pulse limit of the tree
------------------------------

The tree gives each row of a trial a delay built from the binary digits of
the trial, not the exact 1/f^2 delay of the row, and the two part by up to
about 1.7 samples. A wide pulse hardly notices, but a width-1 pulse is
spread over two or three samples of every trial and no boxcar gathers it
again.

We measured the loss in NumPy with ``make accuracy-narrow``
(``dv/accuracy/narrow.py``). For a width-1 pulse at each of the 1,024
pass-0 trials (integer DM, 768 channels remapped to 1,024 rows as in the
accuracy run), it takes the best boxcar sum over sqrt(w) from the NumPy
tree of ``predict.py`` over the nine widths and the trials within 8 of
the DM. That is divided by the same pulse after brute-force dedispersion
on the per-channel lags, which is how the accuracy run sets S/N 10, and
by the same rows after exact per-row delays.

.. list-table::
   :header-rows: 1

   * - Reference
     - Mean
     - 5th percentile
     - Median
     - 95th percentile
     - Trials under 0.8
   * - brute force, per-channel lags
     - 0.693
     - 0.643
     - 0.682
     - 0.775
     - 97.3%
   * - exact per-row delays
     - 0.796
     - 0.711
     - 0.786
     - 0.910
     - 57.7%

Against brute force the ratio runs from 0.618 to 1.000, and trial 0 alone
keeps it all. The mean falls from 0.752 over trials 0 to 127 to about 0.67
above trial 640. The rows themselves cost part of the loss, since up to
four channels of slightly different lag share a row, and the tree's delays
cost the rest.

A width-1 pulse at brute-force S/N 10 therefore reaches the 8.0 threshold
at only 2.7% of the trials, so width-1 pulses are lost whatever the back
end does, and the 95% recovery target cannot be met while a ninth of the
pulses are width 1. Correcting the delay inside each subband would recover
it, and is not built.

Detrending accuracy
-------------------

The baseline is a median of medians, not a running median, so it differs
from the running median over the equivalent window even on white noise.
In NumPy (``make accuracy``, ``baseline.py``) the rms difference is about
0.033 sigma, and 99.67% of pass-0 white-noise samples and 99.77% of pass-3
ones lie within 0.1 sigma, pooled over 1,032,576 samples each. A 3-sigma
sine drift with a period of 65,536 samples is followed less well (97.59%),
because the interpolation between two level-3 points 2,000 samples apart
does not bend with the drift.

The error comes in steps of one level-3 window. Each level-3 point is one
estimate over 2,000 samples, and when it lands near 0.1 sigma from the
running median the baseline misses for much of the next 2,000 samples. The share within tolerance of one series therefore scatters
widely. Over 100 white series of 24,000 samples the pooled share is 99.76%,
but 8% of the series fall under 99% and the lowest reaches 94%. The
accuracy run captures trials 0 to 7, 512 to 519 and 992 to 999, and
neighbouring trials share nearly all their rows, so a (beam, pass) group
counts one unlucky window up to eight times.

Pulses move the baseline as well. A pulse at S/N 10 reaches hundreds of
trials, and in an accuracy run with a pulse every 4,000 pass samples it
lies in many of the captured series. The median of medians and the
running median do not shift alike when part of a window holds pulse
energy, so the share within tolerance drops. On run p2_0 of the accuracy
stimulus the four beams give 97.93%, 97.24%, 97.90% and 99.81% with the
pulses, and 99.69%, 98.76%, 99.83% and 99.93% on the same noise without
them (``make accuracy-baseline-twin ACC_TWIN_RUN=p2_0``). The NumPy series
of that target give exactly the figures of the reference model's level-2
captures in ``make accuracy``.

The two (beam, pass) groups of the earlier decimated run that fell under
99% have the first cause. NumPy series from that run's stimulus gave the
same two figures, and the same noise without its pulses missed in the same
level-3 windows. In both cases the design follows the specified algorithm,
and the specified algorithm itself misses on those inputs. The RTL and the
reference model gave identical records and level-2 captures on the
two-beam pass-0 stimulus of the earlier run, and ``make accuracy``
compares the records of every RTL run with the model's.

Internal bundles
----------------

Valid and ready bundles hold their payload while valid is high and ready is
low. Widths come from ``rtl/izs_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 16 20 12 52

   * - Bundle
     - From, to
     - Kind
     - Carries
   * - ``cfg_*``
     - regs, ingest, sched, wdma, rdma, detrend
     - level
     - active configuration, RUN and STOP pulses, activation pulse with the
       row-content change flags
   * - ``ing_boundary``
     - ingest, regs and sched
     - pulse
     - ingest is about to process the first spectrum of frame 1,024n, which
       activates a pending COMMIT and starts the soft-shed walk
   * - ``remap_rd_*``, ``mask_rd_*``
     - ingest, regs
     - RAM read
     - 16 REMAP entries or 16 mask bits per beat, one-cycle latency
   * - ``ev_*``, ``busy_*``, ``st_*``, ``ing_frame``
     - units, regs
     - pulse, level
     - counter events, busy levels, STOP drain, frame count
   * - ``ing_*``
     - ingest, scrunch
     - valid, ready
     - 128 row beats of 8 rows and live bits per spectrum, data-start bits
       per pass, close tokens, configuration of the spectrum
   * - ``scr_*``
     - scrunch, tree1
     - valid, ready
     - row beats with pass, block and position, close tokens
   * - ``t1_*``
     - tree1, wdma
     - valid, ready
     - subband-trial beats (16 subbands of 16 bits), 64 per pass-0 sample,
       32 per decimated sample
   * - ``wb_*``
     - wdma, sched
     - valid, ready
     - block OPEN and DONE events with data start, end position, live
       count, any-live flag, threshold and write error
   * - ``tc_*``
     - sched, rdma
     - valid, ready
     - one tile command with slots, valid range and cold flag
   * - ``rf_*``
     - rdma, sched
     - pulse
     - tile fill complete
   * - ``jd_*``
     - sched, detrend
     - valid, ready
     - job descriptor in job order, passed on as ``dt_jd_*`` to boxcar and
       ``bx_jd_*`` to cand
   * - ``jc_*``
     - cand, sched
     - pulse
     - job complete (summary sent)
   * - ``sh_*``
     - sched, cand
     - pulse
     - job shed
   * - ``kill_*``
     - sched, rdma, detrend, cand
     - pulse
     - running job killed, with its final tile count
   * - ``hk_mask``
     - sched, rdma
     - level
     - tags killed by a hard shed in the cycle before
   * - ``cold_mask``
     - sched, rdma
     - level
     - tags of started jobs made cold by the kill or the failed carry
       write of the job before
   * - ``*_idle``
     - every unit, sched
     - level
     - the unit held nothing in the cycle before (see STOP drain)
   * - ``f_*``, ``td_*``
     - rdma, tree2
     - pulse
     - fill beats at tile positions, tile descriptor at the end of a fill
   * - ``t2_lo_free``, ``t2_hi_free``
     - tree2, rdma
     - level
     - halves of the next fill buffer that may be written
   * - ``t2_hi_limit``
     - tree2, rdma
     - level
     - upper read bursts of the next fill buffer below this index that the
       last drain round has read, which may be written before
       ``t2_hi_free``
   * - ``cr_*``
     - rdma, detrend
     - valid, ready
     - carry records in trial order, or a cold or error marker, with the
       boxcar beats passed on as ``dt_cr_*``
   * - ``l2_*``
     - tree2, detrend
     - valid, ready
     - 8 lanes of 20-bit level-2 samples, one round of 1,024 samples
   * - ``dt_*``
     - detrend, boxcar
     - valid, ready
     - detrended samples y and sigma per lane with the search flags
   * - ``bx_*``
     - boxcar, cand
     - valid, ready
     - events per lane with width index and S/N
   * - ``cw_*``
     - boxcar, wdma
     - valid, ready
     - carry record write beats with their address, detrend's beats
       arriving as ``dt_cw_*``
   * - ``dt_end_*``
     - detrend, wdma
     - valid, ready
     - tag of a job with live rows whose last carry write has been handed
       on
   * - ``fence_*``
     - wdma, sched
     - pulse
     - every carry write of a tag has had its response, with the OR of
       their errors
   * - ``wait_mask``
     - sched, rdma
     - level
     - tags whose carry reads wait for the fence event of the job before
   * - ``cwerr_*``
     - wdma
     - pulse
     - a carry write failed, seen only by testbench monitors
   * - ``m_axis_cand_*``
     - cand, port
     - valid, ready
     - records

Budgets
-------

All figures are for 64 beams with all six passes enabled. Each beam has
1/2 + 1/4 + 1/8 + 1/16 + 1/32 = 0.969 decimated samples per frame.

tree1
   A pass-0 tree is 5 stages x 512 butterflies on 16 lanes, 160 cycles. A
   decimated tree needs 256 butterflies in each of stages 2 to 5 and 512
   half-used ones in stage 1, 96 cycles in the plan and 128 measured back
   to back, because rows arrive 8 per cycle. A frame then costs 64 x (160 +
   0.969 x 128) = 18,176 cycles of 31,457, which is 58%.

tree2
   A native block brings 64 x 32 pass-0 tiles and 64 x 16 x 0.969
   decimated tiles, 3,040 in all. At 5,656 cycles each that is 17.2 M of
   32.2 M cycles, 53%.

AXI write
   Level-1 words are 2,048 bytes per pass-0 sample and 1,024 per decimated
   sample, 3,040 bytes per beam and native sample, 2.97 GB/s. Carry
   write-back adds 97,280 records of 256 bytes per native block, 0.37 GB/s.
   The total is 3.3 of 15.36 GB/s, 22%.

AXI read
   A tile is 128 KiB, so tiles need 3,040 x 128 KiB per native block, 5.94
   GB/s. Carry reads add 0.37 GB/s. The total is 6.3 of 15.36 GB/s, 41%.
   One tile fill is bus-bound at 4,096 beats. At 400 cycles of latency the
   bus needs 400 x 32 bytes in flight, 25 bursts, and 32 IDs allow it, so a
   fill takes about 4,500 cycles and hides behind the 5,120-cycle compute.

Back end
   A native block holds 3,040 x 32 x 1,024 = 99.6 M trial samples, 12.5 M
   per lane, 39% of the block period.

Latency
   Jobs complete within about 0.6 native block periods of release at full
   load, against the target of 1.5 periods from the block's last spectrum.
   STOP closes one open block of every (beam, pass), 64 of pass 0 and 320
   of passes 1 to 5, up to 7,168 tiles on top of the jobs still queued.
   Whole tiles would take 1.74 block periods there, so a closed block is
   worked over its valid range only (see Valid-range tiles).

RAM inventory
-------------

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Store
     - Shape at 64 beams
     - Bits
   * - ingest FIFO
     - 128 spectra x 48 beats x 128 bits
     - 0.79 M
   * - REMAP banks
     - 2 x 768 x 10
     - 15 k
   * - MASK banks
     - 2 x 64 beams x 768
     - 98 k
   * - scrunch accumulators
     - 64 beams x 5 passes x 1,024 rows x 10 bits, and 5 ready buffers of
       128 x 80 bits
     - 3.3 M
   * - tree1 delay lines
     - per (beam, pass), stage k keeps 256 (2^(k-1) + 1) words of 9 + k
       bits, 120 kbit, for 384 (beam, pass) pairs
     - 46.1 M
   * - wdma packing
     - 64 beams x 8 samples x 32 subbands x 16 bits x (32 + 5 x 16) trials
     - 29.4 M
   * - tree2 tile buffers
     - 2 x 32 row banks x 4 sub-banks x 512 x 20 bits
     - 2.6 M
   * - rdma ID table, cand tables, lane state
     - small, in flops or small RAMs
     - below 0.1 M

The largest stores are the tree1 delay lines and the wdma packing
buffers, so layout runs at a reduced ``MAX_BEAMS`` and the full size is
synthesized and timed only.

Invariants
----------

* Trial 0 of each pass equals the plain sum of the live rows, at tree1 per
  subband (subband trial 0) and at tree2 for tile 0.
* Every accepted spectrum enters exactly one block per pass, never lost or
  duplicated across the overlap.
* No buffer reaches the reader before the writer's last B response.

Level-1 series are visible in external memory, so the testbench checks
them at the AXI port. Level-2 series are checked on the ``l2_*`` bundle by
a bound monitor, and candidates and summaries at the output.
