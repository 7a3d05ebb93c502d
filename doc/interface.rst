Izmir-SPS interface specification
=================================

``izs_top`` searches up to 64 tied-array beams for dispersed single pulses.
Filterbank spectra of 768 channels enter on an AXI4-Stream port, are mapped
onto the 1,024 rows of a Taylor tree, and are dedispersed in two levels.
Level 1 runs tree stages 1 to 5 on chip and writes its trial series to
external memory through an AXI4 manager. Level 2 reads them back as tiles,
runs stages 6 to 10, and hands every trial series to running-median
detrending, boxcar filtering and candidate selection. Candidate records
leave on a second AXI4-Stream port. Firmware configures the block through
APB4 registers and tables.

The search covers 1,024 dispersion trials in each of six passes. Pass 0
works at the native sample time of 65.536 us, and passes 1 to 5 work on
the input decimated by 2, 4, 8, 16 and 32, where they search trials 512
to 1023 only. Every beam is searched in blocks of 1,024 samples of the pass, with
nine boxcar widths from 1 to 256 samples.

This document specifies everything that is seen at the ports and in the
registers, to the bit where a reference model needs it. Internal structure
is described in *Izmir-SPS architecture notes*.

The block has one parameter, ``MAX_BEAMS`` (a power of two from 8 to 64,
default 64), one clock and one synchronous reset. All ports belong to that
one clock domain, so a reset of the register port alone, or of the memory
port alone, does not exist.

Ports
-----

All AXI signals follow AXI4 and AXI4-Stream. A transfer happens in a cycle
where valid and ready are both high, and a source holds its payload stable
while valid is high and ready is low.

.. list-table:: Clock, reset and interrupt
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 480 MHz clock for every port
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``irq``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero

.. list-table:: Spectrum input (AXI4-Stream subordinate)
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axis_spec_tvalid``
     - in
     - 1
     -
   * - ``s_axis_spec_tready``
     - out
     - 1
     - high in every cycle outside reset
   * - ``s_axis_spec_tdata``
     - in
     - 128
     - byte i of beat n is channel 16n + i, 8-bit unsigned power
   * - ``s_axis_spec_tuser``
     - in
     - 8
     - beam number, sampled on the first beat of a spectrum
   * - ``s_axis_spec_tlast``
     - in
     - 1
     - last beat of a spectrum (beat 48 when well formed)

.. list-table:: Candidate output (AXI4-Stream manager)
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axis_cand_tvalid``
     - out
     - 1
     -
   * - ``m_axis_cand_tready``
     - in
     - 1
     - may be held low for any time
   * - ``m_axis_cand_tdata``
     - out
     - 128
     - one record per transfer (see Records)
   * - ``m_axis_cand_tlast``
     - out
     - 1
     - high on summary records only

.. list-table:: Memory port (AXI4 manager)
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``m_axi_awid``
     - out
     - 6
     - always 0
   * - ``m_axi_awaddr``
     - out
     - 40
     - byte address, 64-byte aligned
   * - ``m_axi_awlen``
     - out
     - 8
     - beats minus one, at most 15
   * - ``m_axi_awsize``
     - out
     - 3
     - always 5 (32 bytes)
   * - ``m_axi_awburst``
     - out
     - 2
     - always INCR (1)
   * - ``m_axi_awcache``
     - out
     - 4
     - always 4'b0011
   * - ``m_axi_awprot``
     - out
     - 3
     - always 3'b000
   * - ``m_axi_awvalid``, ``m_axi_awready``
     - out, in
     - 1, 1
     -
   * - ``m_axi_wdata``
     - out
     - 256
     - byte k is the byte at offset k of the 32-byte beat
   * - ``m_axi_wstrb``
     - out
     - 32
     - always all ones
   * - ``m_axi_wlast``, ``m_axi_wvalid``, ``m_axi_wready``
     - out, out, in
     - 1, 1, 1
     -
   * - ``m_axi_bid``, ``m_axi_bresp``
     - in
     - 6, 2
     - write response
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - in, out
     - 1, 1
     -
   * - ``m_axi_arid``
     - out
     - 6
     - 0 to 31, distinct among outstanding reads
   * - ``m_axi_araddr``
     - out
     - 40
     - byte address, 64-byte aligned
   * - ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``
     - out
     - 8, 3, 2
     - at most 15, always 5, always INCR
   * - ``m_axi_arcache``, ``m_axi_arprot``
     - out
     - 4, 3
     - always 4'b0011, always 3'b000
   * - ``m_axi_arvalid``, ``m_axi_arready``
     - out, in
     - 1, 1
     -
   * - ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp``, ``m_axi_rlast``
     - in
     - 6, 256, 2, 1
     - read data of different IDs may interleave
   * - ``m_axi_rvalid``, ``m_axi_rready``
     - in, out
     - 1, 1
     -

.. list-table:: Register port (APB4 completer)
   :header-rows: 1
   :widths: 22 6 6 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1, 1, 1
     -
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address, bits 1:0 zero (see Access errors)
   * - ``s_apb_pwdata``
     - in
     - 32
     -
   * - ``s_apb_pstrb``
     - in
     - 4
     - ignored, a write always writes the whole word
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - valid in the completing cycle of a read
   * - ``s_apb_pready``
     - out
     - 1
     -
   * - ``s_apb_pslverr``
     - out
     - 1
     - error, valid in the completing cycle

Handshakes
~~~~~~~~~~

Spectrum input
   ``s_axis_spec_tready`` is high in every cycle outside reset, so the
   beamformer is never stalled. A spectrum that cannot be stored is dropped
   and counted (see Errors).

Candidate output
   A record is presented with ``m_axis_cand_tvalid`` and held until
   accepted. Backpressure stalls the back end and never the input. A stall
   longer than the block rings can absorb ends in shedding (see Jobs and
   shedding).

Memory port
   Every burst is INCR with 32-byte beats and never crosses a 4 KiB
   boundary. Writes always use ID 0, so write responses return in order.
   Reads use IDs 0 to 31, at most 32 reads are outstanding, and no two
   outstanding reads share an ID. Write data of a burst may be presented
   before or after its address, as AXI4 allows. A response of SLVERR (2) or
   DECERR (3) is an error, and OKAY and EXOKAY are success. A read burst is
   in error if any of its beats is.

   Carry-record writes and block-buffer bursts share the write address
   channel. When both wait, a carry record is followed by a block burst,
   and a carry record goes out no later than after the last burst of the
   group being written. It may also go out between two bursts of that
   group.

   Tile reads and carry-record reads share the read address channel and
   its IDs. In a cycle where both are ready to issue, the read goes to
   the kind that was not chosen the last time both were ready.

Register port
   Every access completes in the ACCESS phase with ``s_apb_pready`` high.
   Scalar registers complete with at most one wait state. Table accesses
   and writes to ``CMD`` wait with ``s_apb_pready`` low while
   ``STATUS.TABLE_BUSY`` is set, and otherwise complete with at most two
   wait states.

Reset
~~~~~

``rst_n`` is sampled on the rising edge of ``clk``. In every cycle in which
``rst_n`` is low, ``s_axis_spec_tready``, ``s_apb_pready``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid`` and
``m_axis_cand_tvalid`` are low, so no port completes a transfer while the
logic behind it is in reset. ``m_axi_bready``, ``m_axi_rready`` and
``irq`` may take any value during reset.

Reset returns every unit to idle (not RUNNING), sets every register to its
reset value, clears every counter, drops every queued job and record, and
starts the background clear of the REMAP and MASK tables (both the shadow
and the active copy) to zero. The clear takes at most 4,096 cycles and
shows as ``STATUS.TABLE_BUSY``.

A reset in mid-traffic abandons everything in flight. The memory
subsystem must be reset with the block, as AXI4 requires, so that no
response to a request issued before the reset arrives after it. A record
being presented on the output is withdrawn, and its consumer must be reset
with the block or must discard a partial group. A spectrum being received
is discarded, and the beamformer may go on sending (the block is idle).

In the first cycle after ``rst_n`` returns high:

* the spectrum input accepts beats, which are discarded without counting
  because the block is idle,
* APB accesses to scalar registers complete normally,
* table accesses and ``CMD`` writes wait until the table clear ends, so a
  ``COMMIT`` or ``RUN`` in that cycle takes effect only after the clear,
* the candidate output and the memory port are idle.

Register map
------------

Registers are 32 bits wide at byte addresses. Fields not listed read as
zero and ignore writes. Shadowed registers and tables are written into a
shadow copy and take effect through ``COMMIT``.

.. list-table::
   :header-rows: 1
   :widths: 9 16 12 63

   * - Address
     - Name
     - Access
     - Fields (reset value)
   * - 0x000
     - ``ID``
     - RO
     - [31:0] 0x1250_0101
   * - 0x004
     - ``CTRL``
     - RW, shadowed
     - [0] ZDM_EN (0), [15:8] ZDM_LEVEL (0x80), [17] DEC_SUM1 (0),
       [18] DEC_SUM2 (0), [19] DEC_SUM3 (0), [20] DEC_SUM4 (0),
       [21] DEC_SUM5 (0)
   * - 0x008
     - ``BEAMS``
     - RW, shadowed
     - [6:0] beam count, 0 to ``MAX_BEAMS`` (0)
   * - 0x00C
     - ``PASS_EN``
     - RW, shadowed
     - [5:0] bit p enables pass p (6'b000001)
   * - 0x010
     - ``SNR_THR``
     - RW, shadowed
     - [15:0] threshold, unsigned Q8.8 (0x0800, that is 8.0)
   * - 0x014
     - ``MEM_BASE_LO``
     - RW
     - [31:12] address bits 31:12 (0), [11:0] read as zero
   * - 0x018
     - ``MEM_BASE_HI``
     - RW
     - [7:0] address bits 39:32 (0)
   * - 0x020
     - ``CMD``
     - WO
     - 1 COMMIT, 2 RUN, 3 STOP, reads return 0
   * - 0x024
     - ``STATUS``
     - RO
     - [0] RUNNING, [1] COMMIT_PENDING, [2] TABLE_BUSY, [3] STOPPING,
       [4] DRAINED
   * - 0x028
     - ``IRQ_STATUS``
     - RW1C
     - [0] DROP, [1] FRAMING, [2] SHED, [3] AXI_ERR, [4] STORM, [5] STOPPED,
       [6] COMMIT_DONE (all 0)
   * - 0x02C
     - ``IRQ_ENABLE``
     - RW
     - [6:0] enables, bit for bit as ``IRQ_STATUS`` (0)
   * - 0x030
     - ``FRAME_LO``
     - RO
     - [31:0] frame count bits 31:0 (0)
   * - 0x034
     - ``FRAME_HI``
     - RO
     - [15:0] frame count bits 47:32 as captured by the last ``FRAME_LO``
       read (0)
   * - 0x040 + 4i
     - counters
     - RW (clear)
     - see the counter table (0)
   * - 0x1000 + 4c
     - ``REMAP[c]``
     - RW, shadowed table
     - c = 0 to 767, [9:0] tree row of channel c (0 after the reset clear)
   * - 0x2000 + 4(24b + w)
     - ``MASK[b][w]``
     - RW, shadowed table
     - b below ``MAX_BEAMS``, w = 0 to 23, bit i set marks channel 32w + i
       of beam b dead (0 after the reset clear, all live)

STATUS bits:

* RUNNING is set by RUN and cleared when a STOP has drained.
* COMMIT_PENDING is set by a COMMIT while RUNNING and cleared at the
  activation.
* TABLE_BUSY is set while the reset clear or a table refill runs.
* STOPPING is set from STOP until the drain ends. RUNNING stays set
  meanwhile.
* DRAINED is set when the block holds no work: no spectrum, row, open or
  unreleased block, queued or running job, record, summary or SHED
  summary is held anywhere from the input FIFO to the candidate port, and
  no memory burst, write response or read is outstanding. It shows that
  state two cycles late.

The frame count is the number of frames ingest has begun since the last
RUN, in ingest's processing order (see Frames). RUN sets it to zero, and it
holds its value after STOP. The slot of a dropped spectrum takes part in
framing when ingest processes it, and spectra or slots that STOP discards
begin no frame. After a long stall of the memory write channel the count
therefore lags the frames sent until ingest has worked off its run of
dropped slots, and a STOP in that time leaves it short for good. A read of
``FRAME_LO`` captures bits 47:32 in the same cycle, and ``FRAME_HI``
returns the captured value, so the pair ``FRAME_LO`` then ``FRAME_HI`` is
consistent.

.. list-table:: Counters
   :header-rows: 1
   :widths: 9 20 71

   * - Address
     - Name
     - Counts
   * - 0x040
     - ``CNT_DROPPED``
     - spectra dropped because ingest had no room for them
   * - 0x044
     - ``CNT_SHORT``
     - short spectra (TLAST before beat 48)
   * - 0x048
     - ``CNT_LONG``
     - long spectra (no TLAST on beat 48)
   * - 0x04C
     - ``CNT_BAD_BEAM``
     - spectra with a beam number at or above ``BEAMS`` that were not
       dropped, and every spectrum at or above ``MAX_BEAMS``
   * - 0x050
     - ``CNT_MISSING``
     - dead-filled slots of beams missing from a frame (FIFO drops excluded)
   * - 0x054
     - ``CNT_SHED``
     - shed jobs
   * - 0x058
     - ``CNT_RD_ERR``
     - read bursts with an error response, once per burst
   * - 0x05C
     - ``CNT_WR_ERR``
     - write bursts with an error response
   * - 0x060
     - ``CNT_CAND``
     - candidate records sent (summaries excluded)
   * - 0x064
     - ``CNT_STORM``
     - jobs whose summary carries STORM
   * - 0x068
     - ``CNT_CYCLES``
     - cycles with ``STATUS.RUNNING`` set
   * - 0x06C
     - ``CNT_BUSY_TREE1``
     - cycles in which the level-1 tree computes
   * - 0x070
     - ``CNT_BUSY_TREE2``
     - cycles in which the level-2 tree computes
   * - 0x074
     - ``CNT_BUSY_BACK``
     - cycles in which the back-end lanes advance
   * - 0x078
     - ``CNT_JOBS``
     - jobs that sent their own summary (SHED summaries excluded)

Every counter is 32 bits, counts at most one event per cycle, saturates at
0xFFFF_FFFF, and is cleared by a write of any value. Counters are cleared
by reset only, never by RUN. Records and summaries are counted in the
cycle their transfer completes. The three busy counters and
``CNT_CYCLES`` give engine utilization as their ratio.

Access errors
~~~~~~~~~~~~~

An access ends with ``s_apb_pslverr`` high, and changes nothing, in these
cases:

* an address that is not in the map (holes, REMAP above 767, MASK of a
  beam at or above ``MAX_BEAMS``), where a read returns 0,
* an address with ``s_apb_paddr[1:0]`` not zero, where a read returns 0,
* a write to ``ID``, ``STATUS``, ``FRAME_LO`` or ``FRAME_HI``,
* a write to ``BEAMS`` of a value above ``MAX_BEAMS`` (the whole 32-bit
  value is compared),
* a write to ``CMD`` of a value other than 1, 2 or 3,
* a write to a shadowed register or table while
  ``STATUS.COMMIT_PENDING`` is set, including a write that completes in
  the cycle of the activation,
* COMMIT while ``STATUS.COMMIT_PENDING`` is set,
* RUN while RUNNING (which includes STOPPING),
* STOP while not RUNNING, or while STOPPING.

Reads of shadowed registers and tables return the shadow copy. Reads never
fail except on unmapped or misaligned addresses.

Configuration
-------------

Shadow and active copies
~~~~~~~~~~~~~~~~~~~~~~~~

``CTRL``, ``BEAMS``, ``PASS_EN``, ``SNR_THR``, REMAP and MASK each have a
shadow copy, which APB writes, and an active copy, which the engine uses.
A COMMIT arms the shadow copies. They become active together:

* at once, if the block is not RUNNING,
* otherwise at the next native block boundary in ingest's processing
  order, that is just before ingest processes the first spectrum of a
  frame whose frame index is a multiple of 1,024,
* or, if the block is STOPPING, when the drain ends.

``COMMIT_DONE`` is raised at the activation. A COMMIT while RUNNING sets
``COMMIT_PENDING`` until then.

The scalar registers are copied at the activation. The tables are held in
two banks that swap at the activation, after which the new shadow bank is
refilled from the new active bank in the background (at most 4,096
cycles, shown as ``TABLE_BUSY``). Because table accesses and ``CMD``
writes wait during a refill, a COMMIT never activates a half-filled bank
and a table read never returns stale data. Writes to the scalar shadow
registers do not wait for a refill.

Each spectrum is processed with the configuration active when ingest
processes it, and each job keeps the ``SNR_THR`` of its block (see
Jobs). Spectra of an earlier block still queued in the input FIFO at the
boundary are processed with the old configuration.

``MEM_BASE_LO`` and ``MEM_BASE_HI`` are not shadowed. Their value is taken
at RUN and used until the next RUN, so a write while RUNNING has no effect
on the running search.

Changes that restart the data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A change to what feeds a beam's rows makes a new start of valid data for
that beam, because a dispersion sweep that mixes old and new rows would
match neither configuration. Since the last activation, the block records
which of these were written (a write counts even if the value is equal):

* any REMAP entry,
* MASK of beam b,
* ``CTRL``, which writes ZDM_EN, ZDM_LEVEL and every DEC_SUMq at once.

Firmware should therefore write ``CTRL`` only when one of its fields must
change, because every ``CTRL`` write restarts every beam and pass.

At the activation, the row content of beam b changes if REMAP, ``CTRL``
or MASK of beam b was written, and the decimation of pass p (1 to 5)
changes for every beam if ``CTRL`` was written. A change is
a data start of type *configuration* for the affected beams and passes
(see Valid data).

``BEAMS`` and ``PASS_EN`` changes act at the same activation:

* a beam at or above the new count has its open blocks closed, as by STOP
  for that beam alone,
* a beam added by the new count gets a data start of type *start* in every
  enabled pass,
* a pass disabled for all beams has its open blocks closed,
* a pass enabled gets a data start of type *start* in every beam.

A threshold change (``SNR_THR``) applies to the blocks whose first
written sample comes after the activation, and restarts nothing. A block
that a beam or pass enters in the middle of its span takes the new
threshold, even though its span began before the activation.

Commands
~~~~~~~~

RUN
   Takes ``MEM_BASE``, sets RUNNING, and starts frame counting at frame 0
   with the active configuration. Frame 0 is a data start of type *start*
   for every beam below ``BEAMS`` in every enabled pass.

STOP
   Closes the current frame at once, dead-filling the beams missing from
   it, then closes every open block of every beam and pass without waiting
   for a boundary. Unpaired decimation samples are discarded. The jobs of
   the closed blocks run to completion, and their records leave. No
   boundary is processed while STOPPING, so no soft shed starts, although
   the soft shed of a boundary processed before STOP may still shed queued
   jobs after STOPPING is set. An open that the writer takes after STOP
   (for example for a beam that STOP dead-fills in the first frame of a
   block) hard-sheds as at any other time (see Jobs and shedding). The
   drain ends on emptiness alone, never on a timer. Once
   ``STATUS.DRAINED`` is set while STOPPING, RUNNING and STOPPING clear
   and ``STOPPED`` is raised within two cycles. If no
   frame was begun since RUN, nothing is closed. With the output ready
   and the memory latency at most 400 cycles, STOPPING lasts at most 1.5
   native block periods (48.3 M cycles) when no job released before the
   last boundary is still queued at STOP. This holds with all six passes
   enabled at 64 beams, where STOP can close 64 blocks of pass 0 and up to
   320 of the later passes at once, because a closed block is worked over
   its valid range only (see Performance). A backlog that the soft shed
   allows adds the work queued at STOP, and STOPPING then lasts at most 2
   native block periods (64.4 M cycles). While the sink holds the output,
   DRAINED stays low and STOPPING stays set until the last record and
   summary, SHED summaries included, have been accepted.

Spectra that arrive while not RUNNING or while STOPPING are accepted and
discarded without counting. Spectra still queued in the input FIFO when
STOP is written are discarded without counting, and their slots are not
dead-filled. A dropped spectrum still waiting in a run of dropped slots
was counted in ``CNT_DROPPED`` as it arrived.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Meeting
     - Outcome
   * - COMMIT and the boundary in the same cycle
     - The boundary activates only a COMMIT that was already pending. A
       COMMIT completing in that cycle waits for the next boundary.
   * - COMMIT while pending
     - PSLVERR, no change.
   * - COMMIT or RUN during the reset clear or a refill
     - Waits with PREADY low, then executes.
   * - Shadow write and refill
     - Table writes and reads wait until the refill ends. Scalar shadow
       writes do not wait and are unaffected, since the refill copies
       tables only.
   * - Shadow write and activation
     - PSLVERR while pending, including the activation cycle, so a write is
       either rejected or lands after the activation in the new shadow.
   * - W1C of an ``IRQ_STATUS`` bit and a new event of that bit in the
       same cycle
     - The bit stays set.
   * - Counter clear and an event in the same cycle
     - The counter reads 1.
   * - Counter at 0xFFFF_FFFF and an event
     - Stays at 0xFFFF_FFFF. A clear in the same cycle leaves 1.
   * - ``FRAME_LO`` read and a frame start
     - The read returns either value, and ``FRAME_HI`` matches it.
   * - STOP and a boundary
     - The boundary (with any pending activation) is processed if ingest
       began the new frame before the STOP write completed, otherwise
       not. A pending COMMIT then activates when the drain ends.
   * - STOP and a pending COMMIT
     - The COMMIT activates when the drain ends and raises
       ``COMMIT_DONE`` then.
   * - RUN and STOP misuse
     - See Access errors. RUN right after STOPPED is accepted.
   * - STOP and a held output
     - STOPPING lasts as long as the sink holds a record, summary or SHED
       summary. DRAINED rises only after the last of them is accepted,
       and STOPPED follows within two cycles.
   * - STOP and a SHED summary still owed
     - The SHED summary is sent before the drain ends, and DRAINED stays
       low until it has been accepted.
   * - Soft or hard shed and a job's last tile fill
     - Order is free. The job is either searched in full or shed in full.
   * - Block buffer write and a read of a shed job
     - Order is free. After a hard shed the writer may write a buffer
       while reads of the shed job to it are outstanding. Their data is
       not used.
   * - Hard shed and a tile of the job half fetched
     - The shed takes effect in the fetcher before it accepts any further
       tile command of the job, at most two cycles after the writer's
       open event is taken. From then on the fetcher queues no read of
       the job, beats of its reads still outstanding are replaced by
       zeros, and the rest of its tiles fill with zeros. At most two
       reads queued before the shed can still be presented on the read
       address channel, and their beats are replaced by zeros too. No
       data of a shed job read after that point reaches a record, a
       carry record or another job's tile. The tile command on offer at
       the shed is still accepted, because a command is never withdrawn.
       The back end is told of the kill only after that command has been
       accepted, which can be long after the shed when the fetcher waits
       for a read of the tile in progress.
   * - Hard shed of a running job whose next job of that (beam, pass) has
       started
     - The next job starts cold all the same. Its carry reads issued before
       the shed still complete on the read channel, and their data is not
       used.
   * - Writer opens block m + 4 before the last write response of block m
     - Block m is shed when its last write response returns, because
       its buffer now belongs to block m + 4. No order between the two
       events is assumed.
   * - Carry record write and the next read of the same record
     - The read is issued only after the write's response. A job issues
       no carry read until every carry write of the previous job of its
       (beam, pass) has had its response. Its tile reads do not wait.
   * - Carry write error response after the next job of that (beam, pass)
       has started
     - The next job is cold all the same. It has issued no carry read, so
       every record of it reaches the back end as a cold marker and the
       job is COLD.
   * - SHED summary and job record groups
     - A SHED summary leaves between record groups, never inside one.
       Its place among the groups is free.

A testbench can tell the activation frame of a COMMIT made while RUNNING.
If ``FRAME_LO`` reads the same value F, not a multiple of 1,024, just
before and just after the COMMIT write, the activation happens at frame
1,024 x ceil(F / 1,024). Otherwise it is one less than the ``FRAME_LO``
value read right after ``COMMIT_DONE`` rises.

Interrupts
~~~~~~~~~~

An ``IRQ_STATUS`` bit is set by its event whatever ``IRQ_ENABLE`` holds,
and stays set until written with 1. ``irq`` is the OR of
``IRQ_STATUS & IRQ_ENABLE`` and follows a change of either register
within one cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Set by
   * - DROP
     - every increment of ``CNT_DROPPED``
   * - FRAMING
     - every increment of ``CNT_SHORT``, ``CNT_LONG``, ``CNT_BAD_BEAM`` or
       ``CNT_MISSING``
   * - SHED
     - every shed job
   * - AXI_ERR
     - every read or write burst with an error response
   * - STORM
     - every job summary sent with STORM
   * - STOPPED
     - the end of a STOP drain
   * - COMMIT_DONE
     - every activation

Input and framing
-----------------

A spectrum is 48 beats of 16 channels. The beam number is taken from
``s_axis_spec_tuser`` on the first beat.

* TLAST on beat 48 is normal.
* TLAST before beat 48 makes the spectrum short. Its missing channels
  are zero, and it is counted in ``CNT_SHORT``.
* No TLAST on beat 48 makes the spectrum long. It is cut at beat 48, the
  following beats up to and including the next TLAST are discarded, and
  it is counted in ``CNT_LONG``.
* A beam number at or above the active ``BEAMS`` (checked in processing
  order, with the configuration of the frame in progress) makes the
  spectrum bad. It is discarded, counted in ``CNT_BAD_BEAM``, and takes
  no part in framing.

At a boundary with an activation pending, the spectrum that would begin
the frame is checked against the old ``BEAMS`` to decide whether it begins
the frame, and against the new ``BEAMS`` after the activation. If its beam
is at or above the new count, it still begins that frame and is then bad,
so it holds no slot, and a lower beam that follows belongs to that frame.

The input FIFO holds 2 x ``MAX_BEAMS`` whole spectra, and ingest keeps the
order of up to 2 x ``MAX_BEAMS`` spectra, stored or not, that wait to be
processed. A spectrum whose first beat finds no free slot in the FIFO, or
no room in that order, is dropped. Its beats up to TLAST are discarded.

A dropped spectrum is counted in ``CNT_DROPPED`` as its first beat
arrives, and nowhere else, whatever its beam and whatever later becomes
of its slot. A dropped spectrum still waiting when STOP is written is
therefore counted too. Its slot keeps its place in the frame sequence
and is processed like a missing beam, but without a count. It is
dead-filled if its beam is below the ``BEAMS`` active then, so every beam
keeps its time base, and otherwise it takes no slot and raises nothing.
A dropped spectrum of a beam at or above ``BEAMS`` is thus counted in
``CNT_DROPPED``, not in ``CNT_BAD_BEAM``. A spectrum with a beam number
at or above ``MAX_BEAMS`` is never dropped but always bad, and one that
finds no room in the order is counted in ``CNT_BAD_BEAM`` as it arrives.

While the order is full, dropped spectra are kept as one run of slots. A
run begins at the first dropped spectrum that finds no room and whose
beam is below the active ``BEAMS``, and every spectrum that arrives until
the run itself enters the order is dropped. The run's top beam is the
active ``BEAMS`` - 1 when it begins. The run walks up one beam at a time
and begins a new frame at beam 0 after its top beam. A dropped spectrum
of beam x extends the run up to x, directly if x lies above the run's
last beam, and otherwise through the top beam and a new frame. A beam
that the run walks past without a spectrum of its own is counted in
``CNT_MISSING`` when the spectrum that extends the run arrives. When the
run is processed, every slot is handled as a dropped spectrum of its
beam, so nothing of the run is counted twice. For a stream in beam order,
``CNT_MISSING`` is thus the same with or without a run.

A run holds at most 65,536 slots. A dropped spectrum gets no place in
the run when its beam is at or above the active ``BEAMS`` or above the
top beam, or when its slots would take the run past 65,536. It is
counted in ``CNT_DROPPED`` like any dropped spectrum and moves nothing,
and the run keeps its last beam, so a later spectrum whose slots still
fit joins it. A spectrum of a beam at or above ``BEAMS`` thus takes no
part in framing, inside a run or not. It is counted in ``CNT_BAD_BEAM``
when processed if it was stored, and in ``CNT_DROPPED`` as it arrives if
it was dropped, into the run or for want of a FIFO slot. A spectrum of a
good beam refused by the limit has no place in the frame sequence, so a
frame it would have begun merges with the one before (see Frames).

A run is counted with the ``BEAMS`` active as its spectra arrive. If an
activation lowers ``BEAMS`` before the run is processed, its slots at or
above the new count take no slot and count nothing more, though a walked
beam among them has already been counted in ``CNT_MISSING``.

The length checks apply to every spectrum received while RUNNING, so a
short or long spectrum is counted in ``CNT_SHORT`` or ``CNT_LONG`` even
when it is also dropped or has a bad beam.

No spectrum is dropped while frame k arrives within the k-th interval of
31,457 cycles after the first, at any rate within it. At most two frames
then come in one burst at line rate (a late frame followed by an on-time
one), which the FIFO holds, and at 64 beams ingest processes one frame in
about half a sample time, so the FIFO has emptied before another such
burst can begin.

Frames
~~~~~~

A frame is one spectrum of every beam for one sample time, sent in
increasing beam order. Ingest tracks frames in its processing order:

* the first good spectrum after RUN begins frame 0,
* a good spectrum whose beam is not greater than the previous good
  spectrum's beam begins the next frame,
* every beam below ``BEAMS`` that has no spectrum in a frame gets a dead
  spectrum in that slot, counted in ``CNT_MISSING`` (inside a run of
  dropped slots, as the run grows).

Beams missing at the end of a frame are filled, up to the ``BEAMS`` of
that frame, when the next frame begins or at STOP. A dead spectrum has every channel value zero and is
exempt from zero-DM. Its live bits are those of the configuration (a dead
fill changes no live-row count).

The native sample index of a spectrum is its frame index since RUN, 48
bits wide. Native block n holds frames 1,024n to 1,024n + 1,023, for
every beam alike.

Framing by beam order has one limit, which the block cannot detect. If
the tail of one frame and the head of the next are both lost before the
input, they merge into one frame. For example, if frame k carries beams 0
to 40 and beams 0 to 49 of frame k + 1 never arrive, beams 50 to 63 of
frame k + 1 join frame k, beams 41 to 49 of frame k are dead-filled, and
every later native sample index is one less than the true frame count.
Because a bad spectrum takes no part in framing, a frame that begins at a
boundary raising ``BEAMS`` must start with a beam below the old count.
While ``BEAMS`` = 0 is active no frame begins (the boundary frame of an
activation to 0 has already begun), so a COMMIT while RUNNING then
activates only at STOP.

Rows
----

Every spectrum becomes 1,024 rows of 10-bit unsigned samples, each with a
live bit. The steps below run in this order.

Mask
   Channel c of beam b is live if bit (c mod 32) of ``MASK[b][c / 32]`` is
   zero.

Zero-DM
   Applies when ``ZDM_EN`` is set, to spectra that are not dead fills. Let
   n be the number of live channels of the beam (by the mask alone) and S
   the sum of their values. If n is zero nothing changes. Otherwise the
   mean is m = (S x R[n] + 2^23) >> 24, where R[n] = floor(2^24 / n + 0.5)
   for n = 1 to 768, and every live channel value x becomes
   clamp(x - m + ZDM_LEVEL, 0, 255). Dead channels are unchanged and
   ignored.

Remap monotonic rule
   REMAP must be monotonic over the channel index. The direction is
   non-decreasing if ``REMAP[0] <= REMAP[767]`` and non-increasing
   otherwise. An entry smaller than the largest earlier entry (for
   non-decreasing) or larger than the smallest earlier entry (for
   non-increasing) breaks the rule, and its channel is treated as dead
   for row formation. The rule is evaluated on the table alone, with
   every entry taking part whatever the mask says.

Row formation
   Row r is min(1023, sum of the values of the live channels c with
   ``REMAP[c]`` = r), and is live if at least one live channel maps to it.
   A row with no live channel is zero and dead. A live channel here is
   live by the mask and not broken by the monotonic rule.

Live-row count
   The number of live rows of a spectrum, 0 to 1,024. It depends on the
   mask and remap only.

Firmware maps the highest frequency to row 1023, so that a pulse peaks at
its arrival time in the lowest-frequency row.

Passes and blocks
-----------------

Pass p (0 to 5) decimates by 2^p. Let phi = b mod 2^p for beam b.

Sample phase
   Pass-p sample k of beam b (k >= 0) covers native samples 2^p k + phi to
   2^p k + phi + 2^p - 1. Native samples below phi belong to no pass-p
   sample.

Decimation
   For p >= 1, pass-p sample k combines pass-(p-1) samples 2k + d and
   2k + d + 1 of the same beam, where d = (b >> (p-1)) & 1. Row by row,
   with u and v the two 10-bit samples, the combination is (u + v + 1) >> 1
   when DEC_SUMp is 0 and min(u + v, 1023) when it is 1. DEC_SUMp is taken
   from the configuration of the later sample. The live bit of a row is
   that of the later sample.

Block phase
   With c = phi << (10 - p), pass-p sample k lies in block m = (k + c) >> 10
   at in-block position s = (k + c) & 1023. Block 0 is the first. Its
   positions below c hold no sample. For pass 0, c is 0 and pass blocks
   are native blocks.

The phases spread the decimated work evenly over frames and beams. As an
example, in pass 3 beam 5 has phi = 5 and c = 640. Its pass sample 0
covers native samples 5 to 12 and sits at position 640 of block 0.

Valid data
~~~~~~~~~~

A data start marks the first pass sample of a beam from which data is
valid. Its types are:

* *start*, at RUN, at a beam added by ``BEAMS``, at a pass enabled by
  ``PASS_EN``, and at the first sample after a closed block (see below),
* *configuration*, at a change that restarts the data.

For an activation (or RUN) at frame F, the data start of pass p is the
first pass-p sample k all of whose native samples are at or after F,
k0 = ceil((F - phi) / 2^p), k0 >= 0. When a *start* and a
*configuration* start fall on the same sample, the start is of type
*start*. A block holds at most one data start, and a later one replaces an
earlier one of the same block. A data start takes effect with its own
sample k0. If the block closes before sample k0 is written (a STOP, or a
removal of the beam or pass at a later activation), the start is dropped,
and the block keeps its earlier data start and the samples written before
the close. Those samples hold the earlier configuration, apart from a
straddling sample (see below).

A block closes at STOP or when its beam or pass is removed. Its last pass
sample is the last k whose native samples all lie in frames that were
processed before the close (frames up to F - 1 for an activation at F,
and up to the current frame for STOP). A block in which no sample was
written produces no job and no record.

A closed block stays closed until the next RUN. If a beam or pass returns
at an activation whose data start k0 lies in a block that was closed after
some of its samples were written, no sample of that block is written from
k0 on. The data start moves to the first pass sample of the next block of
that pass (position 0), with type *start*. A *configuration* start that
falls between k0 and that sample merges into it. Each (b, p, m) therefore
has at most one job and one summary. For example, with passes 2 and 3 on,
``BEAMS`` going from 2 to 1 at frame 8,192 and back to 2 at frame 9,216
closes pass-3 block 1 of beam 1 (native samples 7,169 to 15,360), and
beam 1 writes pass 3 again from native sample 15,361, at position 0 of
block 2. A block whose last sample was written before the close ends
normally, and a return after it begins at k0 as above.

Job (b, p, m) searches block m. Its tile is block m - 1 followed by block
m, and tile position t is s for block m - 1 and 1,024 + s for block m. The
job carries a valid range [vstart, vend] of tile positions:

* vstart is the tile position of the latest data start in block m - 1 or
  block m, or 0 if neither holds one,
* vend is the tile position of the block's last sample if the block was
  closed, or 2,047 otherwise.

Positions before the beam's first data start, block -1 included, hold no
data.

A pass sample whose native samples straddle a *configuration* data start
(the sample just before k0) is written with every row zero. Apart from
its values it is an ordinary sample of its block, and a job whose valid
range covers it searches it.

An output sample of trial T at tile position tau (1,024 to 2,047) holds
data if tau - T >= vstart and tau <= vend, because its dispersion sweep
covers positions tau - T to tau. Only such samples are searched. A sweep
that crosses a data start is never searched, and neither is a sample of
block m that precedes a data start in block m, even though it holds data
of the old configuration.

Job flags from the range:

* PARTIAL is set if vend < 2,047, or if vstart > 0 and the data start is of
  type *start*,
* CFG_EDGE is set if vstart > 0 and the data start is of type
  *configuration*.

Dedispersion
------------

Tree convention
~~~~~~~~~~~~~~~

Stage k (1 to 10) merges pairs of adjacent row groups of 2^(k-1) rows, the
lower-numbered rows and the upper ones. For output trial T (0 to 2^k - 1)
of the merged group, with child trial t = T >> 1,

.. code-block:: text

   out_T(tau) = lower_t(tau) + upper_t(tau - ceil(T / 2))

Trial T therefore delays row r by D_T(r), with D_T(0) = 0 and
D_T(1023) = T, and trial 0 is the plain sum of the rows. In pass p a
delay of one is one pass sample, 2^p native samples.

Level 1
~~~~~~~

Level 1 runs stages 1 to 5 inside each subband q of 32 rows (rows 32q to
32q + 31). Its output L1[q][j](k) for subband trial j (0 to 31) at pass
sample k is at most 32 x 1,023, 15 bits unsigned. Row samples before the
latest data start at or before k count as zero, so a data start restarts
the level-1 delay lines with empty history. Passes 1 to 5 compute and
write j = 16 to 31 only.

Level 2
~~~~~~~

Level 2 runs stages 6 to 10 across the 32 subbands. Final trial T uses
subband trial j = T >> 5 of every subband, so tile j (trial j of all 32
subbands) yields trials 32j to 32j + 31. The level-2 shifts add up to at
most 992, so the 2,048 positions of a tile give 1,024 complete outputs at
positions 1,024 to 2,047. Level-2 values are 20 bits unsigned, since the
saturating-sum decimation bounds a trial by 1,024 x 1,023.

Pass 0 searches trials 0 to 1023 (tiles 0 to 31). Passes 1 to 5 search
trials 512 to 1023 (tiles 16 to 31), because lower trials repeat the pass
before.

Detrending
----------

Each searched trial of a job is detrended on its data samples in order of
tau. The detrend state of a (beam, pass, trial) is carried from job to job
in external memory, so a series runs on across blocks. Values are fixed
point with four fraction bits (Q.4).

Two chains of the same scheme run per trial, B for the baseline and A for
the scale. A chain consumes inputs v (Q.4, unsigned) and keeps points at
four levels:

* level 0, every 16 inputs, p0 = (sum of the 16) >> 4,
* level 1, the median of each 5 consecutive level-0 points,
* level 2, the median of each 5 consecutive level-1 points,
* level 3, the median of each 5 consecutive level-2 points, one per 2,000
  inputs.

The groups do not overlap. The output of a chain is taken before the
current input is added:

.. code-block:: text

   if two or more level-3 points:  P(k-1) + ((n * (P(k) - P(k-1)) * 8389) >>> 24)
   if one level-3 point:           that point
   else the latest level-2 point, else the latest level-1 point,
   else the latest level-0 point, else none

Here P(k) and P(k-1) are the latest two level-3 points and n is the
number of inputs added since P(k) completed (0 for the first input after
it, at most 1,999). The shift is arithmetic, so it rounds toward minus
infinity, and 8389 / 2^24 stands for 1 / 2,000.

For a data sample with level-2 value x (20 bits):

.. code-block:: text

   b = B.output()
   if b is none:   B.add(16 x); sample is warm-up; done
   d = 16 x - b
   a = A.output()
   B.add(16 x); A.add(abs(d))
   if a is none:   sample is warm-up; done
   sigma = max(16, (a * 20534) >> 14)
   y = d

20534 is sqrt(pi / 2) in Q2.14, the Gaussian factor for an averaged
absolute deviation. A warm-up sample is not searched. Samples that hold no
data, and samples of a tile that is not searched, are not added to either
chain.

The effective baseline window is 2,000 samples centred 1.5 x 2,000
samples behind the current sample. This is the equivalent window against
which the baseline accuracy target is measured, from the second level-3
point on (the first 4,000 data samples after a cold start are warm-up for
this purpose).

Boxcars and threshold
---------------------

The widths are w = 2^i for width index i = 0 to 8. A run is a stretch of
consecutive searched samples of one trial. It continues across jobs
through the carry and is reset to zero by a sample that holds no data, a
warm-up sample, a cold start, or a tile that is not searched.

At searched sample tau with pass sample index k, width w is tested if the
run (tau included) is at least w long and, for w >= 16,
k mod (w / 8) = w / 8 - 1. Widths 1 to 8 are tested at every sample. The
boxcar sum is sum = y(tau - w + 1) + ... + y(tau), in Q.4.

With M_i = 2^(15 + i/2) for even i and M_i = 23170 << ((i + 1) / 2) for odd
i (23170 is 0.70711 in Q1.15), the test is

.. code-block:: text

   (sum << 23) >= SNR_THR * sigma(tau) * M_i

in exact signed integer arithmetic. A test that passes is an event
(tau, i, snr) with

.. code-block:: text

   snr = min(65535, floor((sum << 23) / (sigma(tau) * M_i)))

which is the S/N in Q8.8. ``SNR_THR`` is the job's copy. Since sigma is at
least 16, a flat series (zeros, or a beam with every channel masked) never
passes a positive threshold.

Candidate selection
-------------------

Within a job, events are compared with the order *beats*: e beats e' if
snr > snr', or the snr values are equal and then T < T', then tau < tau',
then i < i'.

1. Trial peak. An event e = (tau, i, snr) of trial T is a trial peak if it
   beats every other event of trial T with abs(tau' - tau) <= w, where w is
   e's width. A trial peak is EDGE if tau - w < 1,024 or tau + w > 2,047.
2. Per-trial cap. Each trial keeps its 16 best trial peaks. If a trial has
   more, the job is STORM and the rest are discarded (they neither
   survive nor suppress).
3. Survivor. A kept trial peak e of trial T survives if no kept trial peak
   of trials T - 2 to T + 2 other than T, with abs(tau' - tau) <= w (w of e),
   beats it.
4. Job cap. The job keeps its 32 best survivors. If it has more, the job
   is STORM.

Only events at positions 1,024 to 2,047 of the job exist, so selection
never looks into another block. Trials that are not searched (outside
the pass's range, or in a tile that is not searched) have no events.

The job's records are its kept survivors in *beats* order, best first,
followed by its summary with TLAST.

Jobs and shedding
-----------------

A job is released when block m of (b, p) is closed and the write response
of the last burst of its buffer has returned. A job takes the ``SNR_THR``
in force for the first written sample of its block, so a later
configuration never applies to it. Jobs run in release order, and record
groups leave in job order. Groups of one (beam, pass) leave in increasing
block order, and the order between groups of different (beam, pass) pairs
is free.

Live rows of a job
   A data sample of block m is a pass sample of block m at or after the
   beam's latest data start. The job's live-row count is the live-row
   count of the row content in force for the first data sample of block
   m. The row content changes only at a data start and no searched sweep
   crosses one, so every searched sweep lies in that row content, apart
   from a sweep that ends on a sample straddling a *configuration* data
   start at the end of the block. That sample holds zero in every row,
   carries the live bits of the new row content, and does not change the
   count. A job is skipped if block m has no data sample or its live-row
   count is 0, and a job without a data sample carries a count of 0.
   A skipped job searches nothing, reads and writes no carry, and sends
   its summary only.

Cold start
   A job starts its carries empty (cold) if a data start lies in its own
   block, or if the previous job of its (beam, pass) was shed, skipped or
   does not exist, or if a carry write of the previous job failed. The
   last case does not depend on when the write's response returns,
   because the job's carry reads wait for it.

COLD flag
   Set if some searched trial began the job with a detrend chain that had
   consumed no input, or if some searched sample took its baseline or
   scale from a chain with no level-3 point. A skipped job does not set
   it.

Shedding keeps the input running when the back end falls behind, for
example under a long output stall. There are two kinds.

Soft shed
   At each native block boundary, beam b is overdue if one of its jobs
   released before the previous boundary has not completed (sent its
   summary). Each overdue beam then sheds one queued job that has not
   started, from the highest pass that has one queued, the oldest of that
   pass. No boundary is processed while STOPPING (see STOP).

Hard shed
   When the writer opens block m of (b, p), the jobs still holding ring
   slot m mod 4 (jobs m - 4 and m - 3, until their last tile has been
   read in) are shed. A queued job is dropped. A running job gets no
   further tiles and sends no records. Block m - 4 or m - 3, if it is
   not yet released at that point, is shed when its last write response
   returns, because its own buffer or its overlap buffer is gone. The hard
   shed applies while STOPPING too.

A job is shed only before its last tile is read, and records leave only
after the search completes, so a shed job has never sent a record. Each
shed job counts in ``CNT_SHED`` and raises ``SHED``. Per (beam, pass) the
block keeps the number of blocks shed since the last SHED summary and the
block index of the first of them in shed order (the earliest shed, which
need not be the lowest block index). While that number is non-zero, a
SHED summary is sent between record groups, and the number restarts at
zero. The blocks counted by one SHED summary need not be consecutive,
because a hard shed of an older running job can follow a soft shed of a
newer queued one. Which jobs are shed under overload depends on timing,
so a testbench accounts for the blocks of each (beam, pass) by count:
every block without a job summary of its own is counted by exactly one
SHED summary of that (beam, pass), and the counts add up.

Records
-------

Records are 128 bits. Every record has these common fields:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [7:0]
     - flags
     - see the flag table
   * - [13:8]
     - beam
     - beam number b
   * - [15:14]
     - zero
     -
   * - [125:123]
     - pass
     - pass p, 0 to 5

.. list-table:: Candidate record (flag SUMMARY clear)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [25:16]
     - trial
     - pass trial T, 0 to 1023
   * - [29:26]
     - width
     - width index i, 0 to 8
   * - [31:30]
     - zero
     -
   * - [79:32]
     - sample
     - native sample index of the first boxcar sample,
       2^p (k - w + 1) + phi, where k is the pass sample index of tau
   * - [95:80]
     - snr
     - S/N in Q8.8, saturating at 0xFFFF
   * - [111:96]
     - zero
     -
   * - [122:112]
     - live
     - the job's live-row count
   * - [127:126]
     - zero
     -

.. list-table:: Summary record (flag SUMMARY set, TLAST high)
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - [31:16]
     - count
     - candidate records of the job, or with SHED the number of shed
       blocks (saturating at 65,535)
   * - [79:32]
     - sample
     - native sample index of block m's first position,
       2^p (1,024 m - c) + phi, as 48-bit two's complement (negative for
       block 0 when c > 0). With SHED, that of the first block shed in shed
       order.
   * - [111:80]
     - block
     - pass block index m, or with SHED the first block shed in shed order
   * - [122:112]
     - live
     - the job's live-row count, 0 with SHED
   * - [127:126]
     - zero
     -

.. list-table:: Flags
   :header-rows: 1
   :widths: 8 14 14 64

   * - Bit
     - Name
     - Record
     - Set when
   * - 0
     - SUMMARY
     - summary
     - the record is a summary
   * - 1
     - STORM
     - summary
     - a per-trial or job cap was exceeded
   * - 2
     - SHED
     - summary
     - the record reports shed blocks (no other job flag is set)
   * - 3
     - MEM_ERR
     - summary
     - a read or write error touched the job's tile data
   * - 4
     - COLD
     - summary
     - see Jobs and shedding
   * - 5
     - PARTIAL
     - summary
     - see Valid data
   * - 6
     - CFG_EDGE
     - summary
     - see Valid data
   * - 7
     - EDGE
     - candidate
     - the peak's window crosses the block edge

A candidate record carries EDGE only among the flags. A summary never
carries EDGE.

External memory
---------------

The block uses two regions above ``MEM_BASE`` (4 KiB aligned), which
scale with ``MAX_BEAMS``. Firmware must reserve ``MAX_BEAMS`` x 33 MiB
(2,112 MiB at 64 beams) within the 40-bit space.

Block buffers
~~~~~~~~~~~~~

Each (beam, pass) has a ring of four buffers, and block m uses slot
m mod 4. A trial region holds 1,024 samples of 64 bytes (64 KiB), and a
64-byte row holds the 32 subbands of one sample as little-endian 16-bit
words. A pass-0 buffer holds the 32 trial regions j = 0 to 31 (2 MiB). A
buffer of passes 1 to 5 holds only the 16 regions j = 16 to 31 that
those passes search (1 MiB). Beam b has a slot of 32 MiB, of which its
buffers take 8 MiB for pass 0 and 4 MiB for each later pass, 28 MiB in
all. The byte address of the level-1 word L1[q][j] at position s of block
m is

.. code-block:: text

   pass 0:      MEM_BASE + b * 2^25 + (m mod 4) * 2^21 + j * 2^16 + s * 2^6 + 2 q
   pass 1 to 5: MEM_BASE + b * 2^25 + (p + 1) * 2^22 + (m mod 4) * 2^20
                + (j - 16) * 2^16 + s * 2^6 + 2 q

Bit 15 of every word is zero. In a write beat, the beat at byte offset 0
of a row holds subbands 0 to 15 and the beat at offset 32 holds subbands
16 to 31, with subband q at ``wdata[16 (q mod 16) + 15 : 16 (q mod 16)]``.
Passes 1 to 5 write regions 16 to 31 only.

Write bursts carry 8 consecutive samples of one trial region (16 beats).
The groups of beam b are phased by b mod 8. A group covers the pass
samples k with the same value of (k - (b mod 8)) >> 3, and it runs on
across block ends. A group that crosses a 4 KiB boundary (which
includes every block end) goes out as two shorter bursts split at the
boundary, once the group is complete. The last group of a closed block
goes out after the close (see Block closes). Positions of a block that
hold no sample are not written.

Read bursts carry 8 samples of one trial region (16 beats) at a
512-byte aligned address. A job reads tile j from the two regions j of
slots (m - 1) mod 4 and m mod 4. Bursts that lie wholly outside the job's
valid range may be left out, and the order of reads is free. No burst of
block m's buffer is read before the write response of its last burst has
returned.

Block closes
~~~~~~~~~~~~

Level 1 hands every close to the writer as a close token of one (beam,
pass), in order with the sample beats (``t1_close`` on the writer's
``t1_*`` input). The writer takes a close token in the cycle in which it
is presented, whatever complete groups, carry records and write
responses are outstanding. A close therefore holds level 1 for 0 cycles:
outside reset, ``t1_ready`` is high in every cycle in which ``t1_valid``
and ``t1_close`` are both high. ``t1_ready`` follows the beat on offer
within the cycle, so a testbench reads it after driving the beat. The
walk of closes after STOP, a ``BEAMS`` decrease or a ``PASS_EN`` change
(up to 384 at 64 beams) never stalls ingest.

The writer works each close in the background:

* The close ends the open block of its (beam, pass). Its open group goes
  out as bursts of the positions written, and a block that waited for
  that group is completed with it. A close of a (beam, pass) with no
  open block changes nothing, and a second close of a (beam, pass)
  before the first has been worked adds nothing.
* A closed group goes out after every burst of its own (beam, pass) that
  preceded the close. It is queued only while no complete group waits,
  so a complete group waits at most for one closed group. The order
  among closed groups is free.
* The DONE of a closed block follows the working of its close and the
  write response of the last burst of its buffer, as for any block, so
  its job is released then (see Jobs and shedding). A closed block whose
  last group went out before the close is completed when its close is
  worked, after the responses of that group.
* Closes are worked one at a time while no complete group waits. After
  the last close token of a walk of N closes, with no sample beat
  arriving, write responses within 800 cycles of their last beat and
  ``wb_ready`` high, every block that the walk closed has its DONE
  within 2,048 x N cycles.
* The writer reports idle only when every close has been worked and its
  bursts have had their responses, so the STOP drain waits for them.

A sample beat of a (beam, pass) whose close the writer has not yet
worked waits on ``t1_*``, and once the close is worked it waits in the
writer until the closed group has been read. That happens only when a
block is reopened within a few frames of its close, because a beam or
pass returns at an activation and RUN follows the drain.

Carry records
~~~~~~~~~~~~~

Each (beam, pass, trial) that the pass searches has a 256-byte carry
record, read and written as one 8-beat burst. Beam b has 1 MiB, of which
pass 0 takes 256 KiB (trials 0 to 1023) and each later pass 128 KiB
(trials 512 to 1023), 896 KiB in all:

.. code-block:: text

   CARRY_BASE = MEM_BASE + MAX_BEAMS * 2^25
   pass 0:      CARRY_BASE + b * 2^20 + T * 2^8
   pass 1 to 5: CARRY_BASE + b * 2^20 + (p + 1) * 2^17 + (T - 512) * 2^8

The record holds the detrend chains and the boxcar run and prefix history
of one trial. Selection needs no carry, because it looks at no other
block. The content is the block's own and is not checked by a testbench.
A cold start reads no carry record, except for reads issued before a hard
shed made the job cold (see Where requests meet).

Addresses wrap modulo 2^40.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Behaviour
   * - Short spectrum
     - Zero-filled, counted, FRAMING.
   * - Long spectrum
     - Cut at beat 48, rest dropped up to TLAST, counted, FRAMING.
   * - Bad beam number
     - Discarded, no part in framing, counted, FRAMING.
   * - Missing beam in a frame
     - Dead-filled, counted, FRAMING.
   * - Input FIFO full
     - Spectrum dropped, slot dead-filled, counted, DROP.
   * - Read error on tile data
     - The job is MEM_ERR and the 32 trials of that tile are not searched.
       Their detrend chains are written back as loaded, and their boxcar
       run empty. The next block reads its own data and comes out
       unflagged.
   * - Read error on a carry record
     - That trial starts cold, so the job is COLD.
   * - Write error on a block buffer
     - Both jobs that read the buffer (m and m + 1) are MEM_ERR. Their
       tiles are searched with the data the reads return.
   * - Write error on a carry record
     - The next job of that (beam, pass) starts cold, whenever the error
       response returns (see Where requests meet).
   * - Output stall
     - The back end stops. Ingest continues, and a long stall ends in
       shedding.
   * - Merged frames
     - Not detected (see Frames).

Every read and write burst with an error response counts once in
``CNT_RD_ERR`` or ``CNT_WR_ERR`` and raises AXI_ERR.

Performance
-----------

These are the targets the block is measured against:

* At 64 beams with all six passes enabled, over two consecutive native blocks
  with 400 cycles of memory latency and random backpressure, no spectrum
  is dropped and no job is shed.
* Every record of a block leaves within 1.5 native block periods
  (48.3 M cycles) of the block's last spectrum.
* Dispersed pulses of widths 1 to 256 at S/N 10 by brute-force 1/f^2
  dedispersion are recovered at 95%, with reported S/N within 20%.
* The baseline lies within 0.1 sigma of a running median over the
  equivalent window for 99% of samples.

A job is worked over its valid range only. Its tiles are read and
computed up to the tile position that vend reaches, rounded up to a whole
read burst of 8 positions, and the detrending, boxcars and selection take
output positions 1,024 to vend only. The overlap half of a tile is always
read and computed. A tile of a block that was closed early therefore takes
time in proportion to its valid length, which keeps the STOP drain within
the bound above. With a tile of 2,048 positions, a tile of a block
closed after s of its positions takes about (1,024 + s) / 2,048 of the
time of a whole tile.

The Taylor tree departs from a linear sweep by up to about 1.7 samples,
so a width-1 pulse keeps about 70% of its brute-force S/N and a width-2
pulse about 84%. This is a property of the tree, and the accuracy run
reports recovery per width and pass so that the loss is visible.
