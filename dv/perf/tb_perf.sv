// Load runs of izs_top for throughput, record latency, the carry fence and the STOP drain.
`include "izs_defs.vh"

package izs_perf_pkg;
  `include "izs_tb_axi_mem.sv"
endpackage

module tb_perf;
  import izs_perf_pkg::*;

  localparam int MAX_BEAMS = 64;
  localparam int CHANNELS = 768;
  localparam int BEATS = 48;
  localparam int BLOCK = 1024;
  localparam int PASSES = `IZS_PASSES;
  localparam int PASS_W = `IZS_PASS_W;
  localparam int FULL_VEND = 2 * BLOCK - 1;
  localparam longint NATIVE_FRAME_CYCLES = 31_457;  // 65.536 us at 480 MHz
  localparam longint BLOCK_CYCLES = BLOCK * NATIVE_FRAME_CYCLES;
  localparam real LATENCY_TARGET = 1.5;  // native block periods of 65.536 us frames
  localparam real DRAIN_TARGET = 1.5;  // native block periods of STOPPING, output ready
  localparam real DRAIN_WAIT = 3.0;  // native block periods before the drain is given up
  localparam int DRAIN_POLL = 4096;  // cycles between STATUS reads while STOPPING
  localparam int DISABLE_LEAD = 256;  // frames between the PASS_EN COMMIT and its boundary
  localparam int POOL = 16_384;  // noise beats
  localparam int MAX_PULSES = 256;
  localparam int HIST_BINS = 16;  // 0.1 block periods each, the last open

  // How a job's block closed
  localparam int CLOSE_WHOLE = 0;
  localparam int CLOSE_PASSES = 1;
  localparam int CLOSE_STOP = 2;
  localparam int CLOSE_KINDS = 3;

  logic clk = 0;
  always #1 clk = ~clk;

  izs_axi_if axi (.clk(clk));
  izs_rst_if rif (.clk(clk));

  // SPECTRUM AND CANDIDATE STREAMS
  logic         spec_tvalid = 0;
  logic         spec_tready;
  logic         spec_tlast = 0;
  logic [127:0] spec_tdata = '0;
  logic [  7:0] spec_tuser = '0;
  logic         cand_tvalid;
  logic         cand_tready = 0;
  logic [127:0] cand_tdata;
  logic         cand_tlast;

  // APB
  logic         psel = 0;
  logic         penable = 0;
  logic         pwrite = 0;
  logic [ 15:0] paddr = '0;
  logic [ 31:0] pwdata = '0;
  logic [ 31:0] prdata;
  logic         pready;
  logic         pslverr;
  logic         irq;

  izs_top #(
      .MAX_BEAMS(MAX_BEAMS)
  ) dut (
      .clk               (clk),
      .rst_n             (rif.rst_n),
      .s_axis_spec_tvalid(spec_tvalid),
      .s_axis_spec_tready(spec_tready),
      .s_axis_spec_tlast (spec_tlast),
      .s_axis_spec_tdata (spec_tdata),
      .s_axis_spec_tuser (spec_tuser),
      .m_axi_awid        (axi.awid),
      .m_axi_awaddr      (axi.awaddr),
      .m_axi_awlen       (axi.awlen),
      .m_axi_awsize      (axi.awsize),
      .m_axi_awburst     (axi.awburst),
      .m_axi_awcache     (axi.awcache),
      .m_axi_awprot      (axi.awprot),
      .m_axi_awvalid     (axi.awvalid),
      .m_axi_awready     (axi.awready),
      .m_axi_wdata       (axi.wdata),
      .m_axi_wstrb       (axi.wstrb),
      .m_axi_wlast       (axi.wlast),
      .m_axi_wvalid      (axi.wvalid),
      .m_axi_wready      (axi.wready),
      .m_axi_bid         (axi.bid),
      .m_axi_bresp       (axi.bresp),
      .m_axi_bvalid      (axi.bvalid),
      .m_axi_bready      (axi.bready),
      .m_axi_arid        (axi.arid),
      .m_axi_araddr      (axi.araddr),
      .m_axi_arlen       (axi.arlen),
      .m_axi_arsize      (axi.arsize),
      .m_axi_arburst     (axi.arburst),
      .m_axi_arcache     (axi.arcache),
      .m_axi_arprot      (axi.arprot),
      .m_axi_arvalid     (axi.arvalid),
      .m_axi_arready     (axi.arready),
      .m_axi_rid         (axi.rid),
      .m_axi_rdata       (axi.rdata),
      .m_axi_rresp       (axi.rresp),
      .m_axi_rlast       (axi.rlast),
      .m_axi_rvalid      (axi.rvalid),
      .m_axi_rready      (axi.rready),
      .m_axis_cand_tvalid(cand_tvalid),
      .m_axis_cand_tready(cand_tready),
      .m_axis_cand_tdata (cand_tdata),
      .m_axis_cand_tlast (cand_tlast),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_paddr       (paddr),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (4'hF),
      .s_apb_pprot       (3'b000),
      .s_apb_prdata      (prdata),
      .s_apb_pready      (pready),
      .s_apb_pslverr     (pslverr),
      .irq               (irq)
  );

  // RUN SETTINGS
  int active_beams = MAX_BEAMS;
  logic [PASSES-1:0] pass_en = '1;
  longint frame_cycles = NATIVE_FRAME_CYCLES;
  longint stop_frame = -1;  // frames sent before STOP, -1 for a run without STOP
  longint frames_limit;
  longint disable_frame = -1;  // boundary at which passes 1 to 5 are disabled, -1 for none
  bit stop_mode = 0;

  // BEAM SCHEDULE
  // BEAMS falls to beams_low at one native boundary and returns to active_beams at a later
  // one, and the remap table changes at a third. Spectra follow the count in force.
  longint beams_down_frame = -1;
  longint beams_up_frame = -1;
  longint remap_frame = -1;
  int beams_low = 32;
  longint measure_end = -1;  // jobs whose last spectrum comes before this frame are measured
  int added_pulses = 0;  // pulses in the first pass-0 blocks of the added beams
  bit schedule_mode = 0;

  // FRAME PLACEMENT
  localparam int PLACE_START = 0;  // every frame at the start of its interval
  localparam int PLACE_ALTERNATE = 1;  // odd frames at the end, even frames at the start
  localparam int PLACE_RANDOM = 2;  // anywhere in the interval, drawn from the seed
  int frame_place = PLACE_START;
  string place_name = "start";

  izs_tb_axi_mem memory;
  longint cycle = 0;
  int errors = 0;
  int misses = 0;
  string out_dir = ".";

  always @(posedge clk) cycle <= cycle + 1;

  // Errors are counted and reported at the end, so one failure does not cut the report short.
  function automatic void fail(string msg);
    errors++;
    if (errors <= 50) $display("ERROR [%0d] %s", cycle, msg);
  endfunction

  function automatic void missed(string msg);
    misses++;
    $display("MISSED %s", msg);
  endfunction

  // REGISTER ACCESS
  // Snapshots run beside the stream, so accesses take turns.
  semaphore apb_turn = new(1);

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err);
    apb_turn.get(1);
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= data;
    @(posedge clk);
    penable <= 1;
    do @(posedge clk); while (pready !== 1'b1);
    rdata = prdata;
    err   = pslverr;
    psel <= 0;
    penable <= 0;
    apb_turn.put(1);
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit err;
    apb(1, addr, data, unused, err);
    if (err) fail($sformatf("APB write of %h to %h ended in PSLVERR", data, addr));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb(0, addr, 0, data, err);
    if (err) fail($sformatf("APB read of %h ended in PSLVERR", addr));
  endtask

  // PORT MONITORS
  longint r_beats = 0;
  longint w_beats = 0;
  longint ar_bursts = 0;
  longint aw_bursts = 0;
  int outstanding = 0;
  int outstanding_max_run = 0;
  int outstanding_max_window = 0;
  bit window_open = 0;
  longint spec_stalls = 0;

  always @(posedge clk) begin
    if (rif.rst_n === 1'b1) begin
      int next_outstanding;
      next_outstanding = outstanding;
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        ar_bursts++;
        next_outstanding++;
      end
      if (axi.rvalid === 1'b1 && axi.rready === 1'b1) begin
        r_beats++;
        if (axi.rlast === 1'b1) next_outstanding--;
      end
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) aw_bursts++;
      if (axi.wvalid === 1'b1 && axi.wready === 1'b1) w_beats++;
      outstanding = next_outstanding;
      if (outstanding > outstanding_max_run) outstanding_max_run = outstanding;
      if (window_open && outstanding > outstanding_max_window) outstanding_max_window = outstanding;
      if (spec_tvalid === 1'b1 && spec_tready !== 1'b1) spec_stalls++;
    end
  end

  // MEMORY MAP
  // Packed map with MEM_BASE 0. A beam slot of 32 MiB holds the pass-0 ring (4 x 2 MiB of
  // regions 0 to 31) and one ring of 4 x 1 MiB (regions 16 to 31) per later pass at (p + 1) x
  // 4 MiB. Its 1 MiB of carries holds pass 0 (trials 0 to 1023) and 128 KiB per later pass at
  // (p + 1) x 128 KiB. Addresses in the holes of the map, or of a beam at or above BEAMS,
  // decode to -1.
  localparam longint CARRY_BASE = longint'(MAX_BEAMS) << `IZS_BEAM_REGION_SHIFT;
  localparam longint CARRY_END = CARRY_BASE + (longint'(MAX_BEAMS) << `IZS_CARRY_BEAM_SHIFT);
  localparam int STREAMS = MAX_BEAMS * PASSES;

  function automatic int buffer_stream(longint addr, output int slot, output int region);
    longint part = addr & ((longint'(1) << `IZS_BEAM_REGION_SHIFT) - 1);
    int beam = int'(addr >> `IZS_BEAM_REGION_SHIFT);
    int pass;
    if (part < (longint'(1) << (`IZS_BUF_SHIFT + 2))) begin
      pass   = 0;
      slot   = int'((part >> `IZS_BUF_SHIFT) & 3);
      region = int'((part >> `IZS_TRIAL_SHIFT) & 31);
    end else begin
      pass   = int'(part >> `IZS_DEC_PASS_SHIFT) - 1;
      slot   = int'((part >> `IZS_DEC_BUF_SHIFT) & 3);
      region = `IZS_DEC_TILE_LOW + int'((part >> `IZS_TRIAL_SHIFT) & 15);
    end
    if (beam >= active_beams || pass >= PASSES) return -1;
    return beam * PASSES + pass;
  endfunction

  function automatic int carry_stream(longint addr, output int trial);
    longint offset = addr - CARRY_BASE;
    longint part = offset & ((longint'(1) << `IZS_CARRY_BEAM_SHIFT) - 1);
    int beam = int'(offset >> `IZS_CARRY_BEAM_SHIFT);
    int pass;
    if (part < (longint'(1) << (`IZS_CARRY_PASS_SHIFT + 1))) begin
      pass  = 0;
      trial = int'(part >> `IZS_CARRY_SHIFT);
    end else begin
      pass  = int'(part >> `IZS_CARRY_PASS_SHIFT) - 1;
      trial = 32 * `IZS_DEC_TILE_LOW + int'((part >> `IZS_CARRY_SHIFT) & 511);
    end
    if (beam >= active_beams || pass >= PASSES) return -1;
    return beam * PASSES + pass;
  endfunction

  // CARRY FENCE MONITOR
  // Jobs of one (beam, pass) pass through the back end one at a time. A job's tile reads are
  // taken to begin when a burst of its stream is read again or a third buffer slot is read, and
  // its carry reads when the record of a trial is read again.
  typedef struct {
    longint tile_start;   // first tile read of the job
    longint carry_start;  // first carry read of the job
    longint write_issue;  // last carry write address before it
    longint write_done;   // response of that write
  } start_t;

  int tile_epoch[STREAMS];
  int carry_epoch[STREAMS];
  bit [3:0] tile_slots[STREAMS];
  int tile_seen[STREAMS * 16384];  // (stream, slot, region, burst): epoch of its last read
  int carry_seen[STREAMS * 1024];  // (stream, trial): epoch of its last read
  longint tile_start[STREAMS];
  longint carry_aw[STREAMS];
  longint carry_b[STREAMS];
  int carry_writes_open[STREAMS];
  int aw_stream[$];  // stream of each write burst awaiting its response, -1 for block data
  start_t starts[STREAMS][$];
  int map_errors = 0;

  initial
    for (int s = 0; s < STREAMS; s++) begin
      tile_epoch[s] = 0;
      carry_epoch[s] = 0;
      tile_slots[s] = 0;
      tile_start[s] = -1;
      carry_aw[s] = -1;
      carry_b[s] = -1;
      carry_writes_open[s] = 0;
    end

  function automatic void outside_map(string channel, logic [39:0] addr);
    map_errors++;
    fail($sformatf(
         "%s burst at %h lies outside the memory map of %0d beams", channel, addr, active_beams));
  endfunction

  function automatic void tile_read(logic [39:0] addr);
    int slot, region;
    int stream = buffer_stream(longint'(addr), slot, region);
    int key;
    bit again, third_slot;
    if (stream < 0) begin
      outside_map("read", addr);
      return;
    end
    key = ((stream * 4 + slot) * 32 + region) * 128 + int'((addr >> 9) & 127);
    again = tile_seen[key] == tile_epoch[stream];
    third_slot = !tile_slots[stream][slot] && $countones(tile_slots[stream]) >= 2;
    if (tile_start[stream] < 0 || again || third_slot) begin
      tile_epoch[stream]++;
      tile_slots[stream] = 0;
      tile_start[stream] = cycle;
    end
    tile_slots[stream][slot] = 1;
    tile_seen[key] = tile_epoch[stream];
  endfunction

  // A job may issue no carry read before every carry write of the job before it in its
  // (beam, pass) has had its response.
  function automatic void carry_read(logic [39:0] addr);
    int trial;
    int stream = carry_stream(longint'(addr), trial);
    int key;
    if (stream < 0) begin
      outside_map("read", addr);
      return;
    end
    key = stream * 1024 + trial;
    if (carry_epoch[stream] == 0 || carry_seen[key] == carry_epoch[stream]) begin
      start_t start;
      carry_epoch[stream]++;
      if (carry_writes_open[stream] != 0)
        fail($sformatf(
             "carry read at %h with %0d carry writes of beam %0d pass %0d awaiting response",
             addr,
             carry_writes_open[stream],
             stream / PASSES,
             stream % PASSES
             ));
      start.tile_start  = tile_start[stream];
      start.carry_start = cycle;
      start.write_issue = carry_aw[stream];
      start.write_done  = carry_b[stream];
      if (start.write_done >= 0) starts[stream].push_back(start);
    end
    carry_seen[key] = carry_epoch[stream];
  endfunction

  always @(posedge clk) begin
    if (rif.rst_n === 1'b1) begin
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        if (longint'(axi.araddr) < CARRY_BASE) tile_read(axi.araddr);
        else if (longint'(axi.araddr) < CARRY_END) carry_read(axi.araddr);
        else outside_map("read", axi.araddr);
      end
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
        int slot, region, trial;
        if (longint'(axi.awaddr) < CARRY_BASE) begin
          if (buffer_stream(longint'(axi.awaddr), slot, region) < 0)
            outside_map("write", axi.awaddr);
          aw_stream.push_back(-1);
        end else begin
          int stream;
          stream = longint'(axi.awaddr) < CARRY_END ? carry_stream(longint'(axi.awaddr), trial) :
              -1;
          if (stream < 0) begin
            outside_map("write", axi.awaddr);
            aw_stream.push_back(-1);
          end else begin
            aw_stream.push_back(stream);
            carry_writes_open[stream]++;
            carry_aw[stream] = cycle;
          end
        end
      end
      if (axi.bvalid === 1'b1 && axi.bready === 1'b1) begin
        if (aw_stream.size() == 0) fail("write response with no write burst open");
        else begin
          int stream;
          stream = aw_stream.pop_front();
          if (stream >= 0) begin
            carry_writes_open[stream]--;
            carry_b[stream] = cycle;
          end
        end
      end
    end
  end

  // Sink mostly ready, with random stalls and an optional hold
  int cand_ready_pct = 90;
  int cand_ready_run;
  int hold_block = -1;
  longint hold_cycles = 0;
  longint hold_from = -1;
  function automatic bit sink_ready();
    if (hold_from >= 0 && cycle >= hold_from && cycle < hold_from + hold_cycles) return 0;
    return $urandom_range(0, 99) < cand_ready_pct;
  endfunction

  always @(negedge clk) cand_tready <= rif.rst_n === 1'b1 && sink_ready();

  // JOBS
  // A job is keyed by beam, pass and pass block. Its last spectrum is that of its beam in the
  // frame that completes the block's last pass sample.
  localparam int KEY_BLOCK_SHIFT = `IZS_BEAM_W + PASS_W;

  typedef struct {
    longint last_frame;
    longint done_cycle;
    int vend;  // tile position of the block's last sample
    int close;  // CLOSE_WHOLE, CLOSE_PASSES or CLOSE_STOP
    bit done;
    bit shed;
    bit measured;
    bit flags_known;  // summary fields below come from the beam schedule
    bit partial;
    bit cfg_edge;
    int live;
    bit added;  // first block of a beam added by BEAMS
    bit removed;  // last block of a beam before its removal, whole or closed
  } job_t;

  job_t jobs[longint];
  longint tlast_cycle[][MAX_BEAMS];  // TLAST beat of (frame, beam)
  longint frames_sent = 0;
  longint record_count = 0;
  longint candidate_count = 0;
  longint summary_count = 0;
  longint shed_summaries = 0;
  longint shed_blocks = 0;
  int group_candidates = 0;
  logic [127:0] group_records[$];  // candidates of the group, kept for the pulse check
  longint last_block[MAX_BEAMS][PASSES];
  int measured_first = 1;
  int measured_blocks = 2;
  int measured_total = 0;
  int measured_open = 0;
  string close_names[CLOSE_KINDS] = '{
      "whole blocks",
      "closed at the PASS_EN boundary",
      "closed by STOP"
  };

  function automatic longint job_key(int beam, int pass, longint block);
    return (block << KEY_BLOCK_SHIFT) | longint'(beam << PASS_W) | longint'(pass);
  endfunction

  function automatic int key_beam(longint key);
    return int'((key >> PASS_W) & (MAX_BEAMS - 1));
  endfunction

  function automatic int key_pass(longint key);
    return int'(key & ((1 << PASS_W) - 1));
  endfunction

  function automatic longint key_block(longint key);
    return key >> KEY_BLOCK_SHIFT;
  endfunction

  function automatic longint last_frame_of(int beam, int pass, longint block);
    longint phase = beam % (1 << pass);
    return BLOCK * ((longint'(1) << pass) * (block + 1) - phase) + phase - 1;
  endfunction

  function automatic job_t new_job(longint last_frame, int vend, int close, bit measured);
    job_t job;
    job.last_frame = last_frame;
    job.done_cycle = 0;
    job.vend = vend;
    job.close = close;
    job.done = 0;
    job.shed = 0;
    job.measured = measured;
    job.flags_known = 0;
    job.partial = 0;
    job.cfg_edge = 0;
    job.live = 0;
    job.added = 0;
    job.removed = 0;
    return job;
  endfunction

  // PARTIAL from the valid range: block 0 starts at position 1,024 + c of its tile, block 1
  // at position c, and a block closed early ends before 2,047.
  function automatic bit partial_expected(int beam, int pass, longint block, int vend);
    return vend < FULL_VEND || block == 0 ||
        (block == 1 && izs_model_pkg::block_phase(beam, pass) > 0);
  endfunction

  function automatic void job_done(int beam, int pass, longint block, bit shed, bit [7:0] flags);
    longint key = job_key(beam, pass, block);
    bit partial;
    if (!jobs.exists(key)) begin
      if (stop_mode || schedule_mode)
        fail($sformatf(
             "summary of beam %0d pass %0d block %0d, which holds no sample by its close",
             beam,
             pass,
             block
             ));
      jobs[key] = new_job(last_frame_of(beam, pass, block), FULL_VEND, CLOSE_WHOLE, 0);
    end
    if (jobs[key].done) begin
      fail($sformatf("second summary for beam %0d pass %0d block %0d", beam, pass, block));
      return;
    end
    partial = jobs[key].flags_known ? jobs[key].partial :
        partial_expected(beam, pass, block, jobs[key].vend);
    if (!shed && jobs[key].flags_known && flags[`IZS_FLAG_CFG_EDGE] != jobs[key].cfg_edge)
      fail($sformatf(
           "summary of beam %0d pass %0d block %0d has CFG_EDGE %0d, expected %0d",
           beam,
           pass,
           block,
           flags[`IZS_FLAG_CFG_EDGE],
           jobs[key].cfg_edge
           ));
    if (!shed && flags[`IZS_FLAG_PARTIAL] != partial)
      fail($sformatf(
           "summary of beam %0d pass %0d block %0d has PARTIAL %0d with valid end %0d",
           beam,
           pass,
           block,
           flags[`IZS_FLAG_PARTIAL],
           jobs[key].vend
           ));
    jobs[key].done = 1;
    jobs[key].shed = shed;
    jobs[key].done_cycle = cycle;
    if (jobs[key].measured) measured_open--;
  endfunction

  // STOP DRAIN STATE
  longint stop_cycle = -1;  // cycle of the STOP write
  longint stopped_cycle = -1;  // first cycle with irq high after it (STOPPED alone enabled)
  longint last_record_cycle = -1;

  always @(posedge clk)
    if (stop_cycle >= 0 && stopped_cycle < 0 && irq === 1'b1)
      stopped_cycle = cycle;

  always @(posedge clk) begin
    if (rif.rst_n === 1'b1 && cand_tvalid === 1'b1 && cand_tready === 1'b1) begin
      logic [127:0] rec;
      int beam, pass;
      rec  = cand_tdata;
      beam = rec[`IZS_REC_BEAM];
      pass = rec[`IZS_REC_PASS];
      record_count++;
      last_record_cycle = cycle;
      if ($isunknown({rec, cand_tlast})) fail("record with unknown bits");
      if (cand_tlast !== rec[`IZS_FLAG_SUMMARY]) fail("TLAST does not mark a summary");
      if (rec[15:14] != 2'b00) fail($sformatf("record %h has bits 15:14 set", rec));
      if (pass >= PASSES || !pass_en[pass] || beam >= active_beams)
        fail($sformatf("record %h of beam %0d pass %0d, which is not searched", rec, beam, pass));
      if (stopped_cycle >= 0 && cycle > stopped_cycle + 2)
        fail($sformatf("record accepted %0d cycles after STOPPED", cycle - stopped_cycle));
      if (!rec[`IZS_FLAG_SUMMARY]) begin
        candidate_count++;
        group_candidates++;
        if (added_pulses > 0) group_records.push_back(rec);
      end else if (rec[`IZS_FLAG_SHED]) begin
        longint first;
        int count;
        first = rec[`IZS_REC_BLOCK];
        count = rec[`IZS_REC_COUNT];
        summary_count++;
        shed_summaries++;
        shed_blocks += count;
        $display("[%0d] SHED summary: beam %0d pass %0d blocks %0d to %0d", cycle, beam, pass,
                 first, first + count - 1);
        if (pass < PASSES)
          for (int i = 0; i < count; i++) job_done(beam, pass, first + i, 1, rec[`IZS_REC_FLAGS]);
      end else begin
        longint block;
        block = rec[`IZS_REC_BLOCK];
        summary_count++;
        if (rec[`IZS_REC_COUNT] != group_candidates)
          fail($sformatf(
               "summary of beam %0d pass %0d block %0d counts %0d, %0d records sent",
               beam,
               pass,
               block,
               rec[`IZS_REC_COUNT],
               group_candidates
               ));
        group_candidates = 0;
        if (pass < PASSES) begin
          if (block <= last_block[beam][pass])
            fail($sformatf(
                 "beam %0d pass %0d block %0d after block %0d",
                 beam,
                 pass,
                 block,
                 last_block[beam][pass]
                 ));
          last_block[beam][pass] = block;
          job_done(beam, pass, block, 0, rec[`IZS_REC_FLAGS]);
          if (schedule_mode) check_summary(rec);
        end
        group_records.delete();
      end
    end
  end

  // Every block of every beam and pass whose last spectrum falls in the measured native blocks
  task automatic expect_measured_jobs();
    longint first_frame = longint'(measured_first) * BLOCK;
    longint end_frame = longint'(measured_first + measured_blocks) * BLOCK;
    for (int beam = 0; beam < active_beams; beam++)
      for (int pass = 0; pass < PASSES; pass++)
        for (longint block = 0; last_frame_of(beam, pass, block) < end_frame; block++) begin
          if (!pass_en[pass] || last_frame_of(beam, pass, block) < first_frame) continue;
          jobs[job_key(beam, pass, block)] =
              new_job(last_frame_of(beam, pass, block), FULL_VEND, CLOSE_WHOLE, 1);
          measured_total++;
        end
    measured_open = measured_total;
  endtask

  // Every block of every beam and pass that holds a sample by its close. STOP closes the
  // blocks open after stop_frame frames, and the PASS_EN boundary those of passes 1 to 5 open
  // after disable_frame frames. The last block ends with the last pass sample whose native
  // samples all came before the close.
  task automatic expect_stop_jobs();
    for (int beam = 0; beam < active_beams; beam++)
      for (int pass = 0; pass < PASSES; pass++) begin
        bit disabled = pass > 0 && disable_frame >= 0;
        longint close_frame = disabled ? disable_frame : stop_frame;
        longint k = izs_model_pkg::last_sample(close_frame, beam, pass);
        int phase = izs_model_pkg::sample_phase(beam, pass);
        longint final_block;
        if (!pass_en[pass] || k < 0) continue;
        final_block = (k + izs_model_pkg::block_phase(beam, pass)) >> 10;
        for (longint block = 0; block <= final_block; block++) begin
          job_t job;
          if (block < final_block) begin
            job = new_job(last_frame_of(beam, pass, block), FULL_VEND, CLOSE_WHOLE, 1);
          end else begin
            int vend = izs_model_pkg::stop_vend(beam, pass, close_frame);
            int close = vend == FULL_VEND ? CLOSE_WHOLE : disabled ? CLOSE_PASSES : CLOSE_STOP;
            job = new_job((k << pass) + phase + (longint'(1) << pass) - 1, vend, close, 1);
          end
          jobs[job_key(beam, pass, block)] = job;
          measured_total++;
        end
      end
    measured_open = measured_total;
  endtask

  // BEAM SCHEDULE JOBS
  // Each (beam, pass) is followed through its spans of presence. A span starts with a data
  // start of type start, gets a configuration start at the remap change and ends at the
  // decrease that removes its beam. The span of a return whose first sample falls in a block
  // closed with samples begins at position 0 of the next block.
  localparam int START_NONE = 0;
  localparam int START_NEW = 1;
  localparam int START_CFG = 2;

  typedef struct {
    int first;  // first and last written position
    int last;
    int start_kind;
    int start_pos;
    bit closed;
  } span_block_t;

  int remap_row[CHANNELS];  // table of the remap change
  int live_before;
  int live_after;
  longint added_first_end[MAX_BEAMS][PASSES];  // last frame of an added beam's first block

  function automatic int frame_beams(longint frame);
    if (schedule_mode && frame >= beams_down_frame && (beams_up_frame < 0 || frame < beams_up_frame))
      return beams_low;
    return active_beams;
  endfunction

  function automatic int live_rows(int rows[CHANNELS]);
    bit seen[1024];
    int count = 0;
    foreach (seen[r]) seen[r] = 0;
    foreach (rows[c])
      if (!seen[rows[c]]) begin
        seen[rows[c]] = 1;
        count++;
      end
    return count;
  endfunction

  function automatic void mark_start(ref span_block_t blocks[longint], input longint k, input int c,
                                     input int kind);
    longint block = (k + c) >> 10;
    blocks[block].start_kind = kind;
    blocks[block].start_pos = int'((k + c) & (BLOCK - 1));
  endfunction

  task automatic expect_schedule_jobs();
    for (int beam = 0; beam < active_beams; beam++)
      for (int pass = 0; pass < PASSES; pass++) begin
        span_block_t blocks[longint];
        longint span_from[$];
        longint span_to[$];  // -1 for a span still open at the end
        longint closed_block = -1;
        longint removed_block = -1;
        longint added_block = -1;
        int c = izs_model_pkg::block_phase(beam, pass);
        int phase = izs_model_pkg::sample_phase(beam, pass);
        added_first_end[beam][pass] = -1;
        if (!pass_en[pass]) continue;
        span_from.push_back(0);
        if (beam >= beams_low) begin
          span_to.push_back(beams_down_frame);
          if (beams_up_frame >= 0) begin
            span_from.push_back(beams_up_frame);
            span_to.push_back(-1);
          end
        end else span_to.push_back(-1);

        // Written positions, data starts and closes
        foreach (span_from[i]) begin
          longint first = izs_model_pkg::start_sample(span_from[i], beam, pass);
          longint last = izs_model_pkg::last_sample(span_to[i] < 0 ? frames_limit : span_to[i],
                                                    beam, pass);
          longint first_block, last_block;
          if (((first + c) >> 10) == closed_block) first = (closed_block + 1) * BLOCK - c;
          first_block = (first + c) >> 10;
          if (i > 0) begin
            added_block = first_block;
            added_first_end[beam][pass] = (((first_block + 1) * BLOCK - c - 1) << pass) + phase +
                (longint'(1) << pass) - 1;
          end
          if (last < first) continue;
          last_block = (last + c) >> 10;
          for (longint m = first_block; m <= last_block; m++) begin
            span_block_t blk;
            blk.first = m == first_block ? int'((first + c) & (BLOCK - 1)) : 0;
            blk.last = m == last_block ? int'((last + c) & (BLOCK - 1)) : BLOCK - 1;
            blk.start_kind = START_NONE;
            blk.start_pos = 0;
            blk.closed = 0;
            blocks[m] = blk;
          end
          mark_start(blocks, first, c, START_NEW);
          if (remap_frame > span_from[i] && (span_to[i] < 0 || remap_frame < span_to[i])) begin
            longint k = izs_model_pkg::start_sample(remap_frame, beam, pass);
            if (k > first && k <= last) mark_start(blocks, k, c, START_CFG);
          end
          if (span_to[i] >= 0) removed_block = last_block;
          if (span_to[i] >= 0 && blocks[last_block].last != BLOCK - 1) begin
            blocks[last_block].closed = 1;
            closed_block = last_block;
          end
        end

        // One job per block that is closed or whole
        foreach (blocks[m]) begin
          span_block_t blk = blocks[m];
          int vend = blk.closed ? BLOCK + blk.last : FULL_VEND;
          int vstart = 0;
          int kind = START_NONE;
          longint k_first, k_last, last_frame;
          job_t job;
          if (!blk.closed && blk.last != BLOCK - 1) continue;
          if (blk.start_kind != START_NONE) begin
            vstart = BLOCK + blk.start_pos;
            kind = blk.start_kind;
          end else if (blocks.exists(m - 1) && blocks[m-1].start_kind != START_NONE) begin
            vstart = blocks[m-1].start_pos;
            kind = blocks[m-1].start_kind;
          end
          k_first = m * BLOCK - c + (blk.start_kind != START_NONE ? blk.start_pos : blk.first);
          k_last = m * BLOCK - c + blk.last;
          last_frame = (k_last << pass) + phase + (longint'(1) << pass) - 1;
          job = new_job(last_frame, vend, blk.closed ? CLOSE_PASSES : CLOSE_WHOLE,
                        last_frame < measure_end);
          job.flags_known = 1;
          job.partial = vend < FULL_VEND || (vstart > 0 && kind == START_NEW);
          job.cfg_edge = vstart > 0 && kind == START_CFG;
          job.live = remap_frame >= 0 && (k_first << pass) + phase >= remap_frame ? live_after :
              live_before;
          job.added = m == added_block;
          job.removed = m == removed_block;
          jobs[job_key(beam, pass, m)] = job;
          if (job.measured) measured_total++;
        end
      end
    measured_open = measured_total;
  endtask

  // Summary fields that the schedule gives
  function automatic void check_summary(logic [127:0] rec);
    int beam = rec[`IZS_REC_BEAM];
    int pass = rec[`IZS_REC_PASS];
    longint block = rec[`IZS_REC_BLOCK];
    longint key = job_key(beam, pass, block);
    longint sample = longint'($signed(rec[`IZS_REC_SAMPLE]));
    if (!jobs.exists(key) || !jobs[key].flags_known) return;
    if (sample != izs_model_pkg::block_first_sample(beam, pass, block))
      fail($sformatf(
           "summary of beam %0d pass %0d block %0d gives sample %0d, block starts at %0d",
           beam,
           pass,
           block,
           sample,
           izs_model_pkg::block_first_sample(beam, pass, block)
           ));
    if (rec[`IZS_REC_LIVE] != jobs[key].live)
      fail($sformatf(
           "summary of beam %0d pass %0d block %0d counts %0d live rows, expected %0d",
           beam,
           pass,
           block,
           rec[`IZS_REC_LIVE],
           jobs[key].live
           ));
    check_targets(beam, pass, block);
  endfunction

  // TILE PERIODS LEFT AT STOP
  // Jobs without a summary at STOP, counted whole when already running, by close kind
  int left_jobs[CLOSE_KINDS];
  izs_model_pkg::izs_load_t left_load[CLOSE_KINDS];
  izs_model_pkg::izs_load_t left_total;

  function automatic void count_left_at_stop();
    int vends[CLOSE_KINDS][$];
    int tiles[CLOSE_KINDS][$];
    int all_vends[$];
    int all_tiles[$];
    foreach (jobs[key]) begin
      if (jobs[key].done) continue;
      vends[jobs[key].close].push_back(jobs[key].vend);
      tiles[jobs[key].close].push_back(izs_model_pkg::pass_tiles(key_pass(key)));
      all_vends.push_back(jobs[key].vend);
      all_tiles.push_back(izs_model_pkg::pass_tiles(key_pass(key)));
    end
    for (int i = 0; i < CLOSE_KINDS; i++) begin
      left_jobs[i] = vends[i].size();
      left_load[i] = izs_model_pkg::tile_load(vends[i], tiles[i]);
    end
    left_total = izs_model_pkg::tile_load(all_vends, all_tiles);
  endfunction

  // NOISE AND PULSES
  // Beats are drawn from a pool of noise beats near 96 +- 12 (sum of four uniform bytes).
  logic [127:0] pool[POOL];
  int sweep_row[CHANNELS];
  real sweep[CHANNELS];

  typedef struct {
    int beam;
    longint start;  // arrival at the lowest channel
    int dm;  // native samples across the band
    int width;
    int amp;
  } pulse_t;
  pulse_t pulses[$];
  int pulse_lag[MAX_PULSES][CHANNELS];

  task automatic make_tables();
    real inv_top, inv_bottom;
    inv_top = 1.0 / (1500.0 * 1500.0);
    inv_bottom = 1.0 / (1000.0 * 1000.0);
    for (int c = 0; c < CHANNELS; c++) begin
      real freq = 1500.0 - 500.0 * c / (CHANNELS - 1);
      sweep[c] = (1.0 / (freq * freq) - inv_top) / (inv_bottom - inv_top);
      sweep_row[c] = int'($floor(1023.0 * (1.0 - sweep[c]) + 0.5));
    end
    for (int i = 0; i < POOL; i++)
      for (int k = 0; k < 16; k++) begin
        bit [31:0] draw = $urandom;
        int sum = draw[7:0] + draw[15:8] + draw[23:16] + draw[31:24];
        int value = 96 + ((sum - 510) * 12) / 148;
        pool[i][8*k+:8] = 8'(value < 0 ? 0 : value > 255 ? 255 : value);
      end
  endtask

  // A few pulses per native block at S/N of about 15 by brute-force dedispersion
  task automatic make_pulses(longint frames, int per_block);
    int count = int'(((frames + BLOCK - 1) / BLOCK) * per_block);
    if (count > MAX_PULSES) count = MAX_PULSES;
    for (int n = 0; n < count; n++) begin
      pulse_t pulse;
      real amp;
      longint span;
      pulse.beam = $urandom_range(0, active_beams - 1);
      pulse.dm = $urandom_range(0, 2000);
      pulse.width = 1 << $urandom_range(0, 8);
      span = frames - pulse.dm - pulse.width - 1;
      if (span < 1) continue;
      pulse.start = pulse.dm + longint'($urandom_range(0, 32'(span)));
      amp = 15.0 * 12.0 / $sqrt(768.0 * pulse.width);
      pulse.amp = amp < 1.0 ? 1 : int'($floor(amp + 0.5));
      for (int c = 0; c < CHANNELS; c++)
      pulse_lag[pulses.size()][c] = int'($floor(pulse.dm * (1.0 - sweep[c]) + 0.5));
      pulses.push_back(pulse);
    end
  endtask

  // Pulses in the first pass-0 block of added beams, each wholly inside the block with its
  // sweep, so that its job must report it.
  typedef struct {
    int pulse;
    int beam;
    longint block;
    bit found;
  } target_t;
  target_t targets[$];

  task automatic make_added_pulses();
    int added = active_beams - beams_low;
    for (int n = 0; n < added_pulses && pulses.size() < MAX_PULSES; n++) begin
      pulse_t pulse;
      target_t target;
      real amp;
      pulse.beam = beams_low + (n * added) / added_pulses;
      pulse.dm = $urandom_range(100, 900);
      pulse.width = 1 << $urandom_range(0, 4);
      pulse.start = beams_up_frame + pulse.dm + 16 +
          longint'($urandom_range(0, BLOCK - pulse.dm - pulse.width - 32));
      amp = 15.0 * 12.0 / $sqrt(768.0 * pulse.width);
      pulse.amp = amp < 1.0 ? 1 : int'($floor(amp + 0.5));
      for (int c = 0; c < CHANNELS; c++)
      pulse_lag[pulses.size()][c] = int'($floor(pulse.dm * (1.0 - sweep[c]) + 0.5));
      target.pulse = pulses.size();
      target.beam  = pulse.beam;
      target.block = beams_up_frame / BLOCK;
      target.found = 0;
      pulses.push_back(pulse);
      targets.push_back(target);
    end
  endtask

  // A target is found by a candidate of its job whose boxcar overlaps the pulse at the lowest
  // channel, give or take two samples.
  function automatic void check_targets(int beam, int pass, longint block);
    foreach (targets[n]) begin
      pulse_t pulse = pulses[targets[n].pulse];
      if (pass != 0 || targets[n].beam != beam || targets[n].block != block) continue;
      foreach (group_records[i]) begin
        longint first = longint'(group_records[i][`IZS_REC_SAMPLE]);
        longint span = longint'(1) << group_records[i][`IZS_REC_WIDTH];
        if (first <= pulse.start + pulse.width + 1 && first + span - 1 >= pulse.start - 2)
          targets[n].found = 1;
      end
      if (!targets[n].found)
        fail($sformatf(
             "pulse of beam %0d at frame %0d (DM %0d, width %0d) has no candidate in pass-0 block %0d",
             beam,
             pulse.start,
             pulse.dm,
             pulse.width,
             block
             ));
    end
  endfunction

  function automatic void add_pulses(longint frame, int beam, ref logic [7:0] bytes[CHANNELS]);
    foreach (pulses[n]) begin
      pulse_t pulse = pulses[n];
      if (pulse.beam != beam || frame < pulse.start - pulse.dm || frame >= pulse.start + pulse.width)
        continue;
      for (int c = 0; c < CHANNELS; c++) begin
        longint arrive = pulse.start - pulse_lag[n][c];
        if (frame >= arrive && frame < arrive + pulse.width) begin
          int value = bytes[c] + pulse.amp;
          bytes[c] = 8'(value > 255 ? 255 : value);
        end
      end
    end
  endfunction

  function automatic bit beam_has_pulse(longint frame, int beam);
    foreach (pulses[n])
    if (pulses[n].beam == beam && frame >= pulses[n].start - pulses[n].dm &&
          frame < pulses[n].start + pulses[n].width)
      return 1;
    return 0;
  endfunction

  // STREAM
  // Frame f has the interval of frame_cycles from cycle start + f x frame_cycles, and its
  // spectra go out back to back in increasing beam order, 48 beats each.
  longint stream_start;
  longint frames_moved = 0;
  longint frames_outside = 0;
  longint idle_least = -1;  // fewest idle cycles between two frames
  longint pairs_joined = 0;  // frames that follow the one before with no idle cycle

  // Frame 0 stays at the start of its interval, because the intervals are counted from it.
  function automatic longint frame_offset(longint frame);
    longint room = frame_cycles - longint'(frame_beams(frame)) * BEATS;
    if (frame == 0) return 0;
    case (frame_place)
      PLACE_ALTERNATE: return frame % 2 == 1 ? room : 0;
      PLACE_RANDOM: return longint'($urandom_range(0, 32'(room)));
      default: return 0;
    endcase
  endfunction

  // Cycles are counted as the stream loop reads them, so a frame started at cycle s holds the
  // port for cycles s to s + length - 1 and its last beat has tlast_cycle s + length.
  function automatic void check_placement(longint frame, longint interval, longint start);
    longint length = longint'(frame_beams(frame)) * BEATS;
    if (start > interval) frames_moved++;
    if (start < interval || start + length > interval + frame_cycles) begin
      frames_outside++;
      fail($sformatf(
           "frame %0d sent in cycles %0d to %0d, outside its interval of cycles %0d to %0d",
           frame,
           start,
           start + length - 1,
           interval,
           interval + frame_cycles - 1
           ));
    end
    if (frame > 0) begin
      longint idle = start - tlast_cycle[frame-1][frame_beams(frame-1)-1];
      if (idle_least < 0 || idle < idle_least) idle_least = idle;
      if (idle == 0) pairs_joined++;
    end
  endfunction

  task automatic send_frame(longint frame);
    logic [127:0] beats[BEATS];
    for (int beam = 0; beam < frame_beams(frame); beam++) begin
      for (int n = 0; n < BEATS; n++) beats[n] = pool[$urandom_range(0, POOL-1)];
      if (beam_has_pulse(frame, beam)) begin
        logic [7:0] bytes[CHANNELS];
        for (int c = 0; c < CHANNELS; c++) bytes[c] = beats[c/16][8*(c%16)+:8];
        add_pulses(frame, beam, bytes);
        for (int c = 0; c < CHANNELS; c++) beats[c/16][8*(c%16)+:8] = bytes[c];
      end
      for (int n = 0; n < BEATS; n++) begin
        spec_tvalid <= 1;
        spec_tdata  <= beats[n];
        spec_tuser  <= 8'(beam);
        spec_tlast  <= n == BEATS - 1;
        @(posedge clk);
        if (n == BEATS - 1) tlast_cycle[frame][beam] = cycle;
      end
    end
    spec_tvalid <= 0;
    spec_tlast  <= 0;
  endtask

  // COUNTER SNAPSHOTS
  // One snapshot at the start of every native block, with the port counts of the same cycle
  localparam int COUNTERS = `IZS_COUNTERS;
  localparam int SNAP_END = -1;
  localparam int SNAP_STOP = -2;
  localparam int SNAP_DRAINED = -3;
  string counter_names[COUNTERS] = '{
      "CNT_DROPPED",
      "CNT_SHORT",
      "CNT_LONG",
      "CNT_BAD_BEAM",
      "CNT_MISSING",
      "CNT_SHED",
      "CNT_RD_ERR",
      "CNT_WR_ERR",
      "CNT_CAND",
      "CNT_STORM",
      "CNT_CYCLES",
      "CNT_BUSY_TREE1",
      "CNT_BUSY_TREE2",
      "CNT_BUSY_BACK",
      "CNT_JOBS"
  };

  typedef struct {
    longint tb_cycle;
    longint r_beats;
    longint w_beats;
    longint candidates;
    longint summaries;
    longint value[COUNTERS];
    bit taken;
  } snap_t;
  snap_t snaps[int];

  task automatic take_snapshot(int index);
    snap_t snap;
    snap.tb_cycle = cycle;
    snap.r_beats = r_beats;
    snap.w_beats = w_beats;
    snap.candidates = candidate_count;
    snap.summaries = summary_count;
    for (int i = 0; i < COUNTERS; i++) begin
      logic [31:0] value;
      reg_read(`IZS_REG_CNT_BASE + 16'(4 * i), value);
      snap.value[i] = value;
    end
    snap.taken   = 1;
    snaps[index] = snap;
  endtask

  function automatic string padded(string name, int width = 15);
    string text = name;
    while (text.len() < width) text = {text, " "};
    return text;
  endfunction

  function automatic real ratio(longint num, longint den);
    return den == 0 ? 0.0 : real'(num) / real'(den);
  endfunction

  function automatic void print_block_line(int index);
    snap_t  a = snaps[index];
    snap_t  b = snaps[index+1];
    longint cycles = b.value[`IZS_CNT_CYCLES] - a.value[`IZS_CNT_CYCLES];
    $display(
        "block %0d: dropped %0d shed %0d missing %0d tree1 %.3f tree2 %.3f back %.3f R %.3f W %.3f beats/cycle, %0d jobs",
        index, b.value[`IZS_CNT_DROPPED] - a.value[`IZS_CNT_DROPPED],
        b.value[`IZS_CNT_SHED] - a.value[`IZS_CNT_SHED],
        b.value[`IZS_CNT_MISSING] - a.value[`IZS_CNT_MISSING], ratio(
        b.value[`IZS_CNT_BUSY_TREE1] - a.value[`IZS_CNT_BUSY_TREE1], cycles), ratio(
        b.value[`IZS_CNT_BUSY_TREE2] - a.value[`IZS_CNT_BUSY_TREE2], cycles), ratio(
        b.value[`IZS_CNT_BUSY_BACK] - a.value[`IZS_CNT_BUSY_BACK], cycles), ratio(
        b.r_beats - a.r_beats, b.tb_cycle - a.tb_cycle), ratio(b.w_beats - a.w_beats,
                                                               b.tb_cycle - a.tb_cycle),
        b.value[`IZS_CNT_JOBS] - a.value[`IZS_CNT_JOBS]);
    $fflush();
  endfunction

  function automatic void print_window(string name, snap_t a, snap_t b);
    longint cycles = b.value[`IZS_CNT_CYCLES] - a.value[`IZS_CNT_CYCLES];
    $display("");
    $display("%s, cycles %0d to %0d", name, a.tb_cycle, b.tb_cycle);
    for (int i = 0; i < COUNTERS; i++)
    $display("  %s %12d", padded(counter_names[i]), b.value[i] - a.value[i]);
    $display("  utilization tree1 %.3f, tree2 %.3f, back end %.3f", ratio(
             b.value[`IZS_CNT_BUSY_TREE1] - a.value[`IZS_CNT_BUSY_TREE1], cycles), ratio(
             b.value[`IZS_CNT_BUSY_TREE2] - a.value[`IZS_CNT_BUSY_TREE2], cycles), ratio(
             b.value[`IZS_CNT_BUSY_BACK] - a.value[`IZS_CNT_BUSY_BACK], cycles));
    $display("  AXI read %.3f beats/cycle, write %.3f beats/cycle", ratio(b.r_beats - a.r_beats,
                                                                          b.tb_cycle - a.tb_cycle),
             ratio(b.w_beats - a.w_beats, b.tb_cycle - a.tb_cycle));
  endfunction

  // FENCE REPORT
  typedef struct {
    longint count;
    longint total;
    longint low;
    longint high;
  } stat_t;

  function automatic void add(ref stat_t stat, input longint value);
    if (stat.count == 0 || value < stat.low) stat.low = value;
    if (stat.count == 0 || value > stat.high) stat.high = value;
    stat.count++;
    stat.total += value;
  endfunction

  function automatic string shown(stat_t stat);
    if (stat.count == 0) return "none";
    return $sformatf("%0d / %.1f / %0d", stat.low, ratio(stat.total, stat.count), stat.high);
  endfunction

  task automatic report_fence();
    int fd;
    int early = 0;
    stat_t write_time = '{default: 0};
    stat_t after_write = '{default: 0};
    stat_t hold = '{default: 0};
    stat_t after_tile = '{default: 0};
    stat_t period = '{default: 0};

    fd = $fopen({out_dir, "/fence.txt"}, "w");
    $fdisplay(fd, "beam pass tile_start carry_start write_issue write_done");
    foreach (starts[stream, n]) begin
      start_t start = starts[stream][n];
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d", stream / PASSES, stream % PASSES, start.tile_start,
                start.carry_start, start.write_issue, start.write_done);
      add(write_time, start.write_done - start.write_issue);
      add(after_write, start.carry_start - start.write_done);
      if (start.tile_start < 0) continue;
      add(hold, start.write_done - start.tile_start);
      add(after_tile, start.carry_start - start.tile_start);
      if (start.write_done > start.tile_start) early++;
    end
    $fclose(fd);

    // Summary to summary of consecutive blocks of one (beam, pass)
    foreach (jobs[key]) begin
      longint earlier = key - (longint'(1) << KEY_BLOCK_SHIFT);
      if (!jobs[key].done || jobs[key].shed || !jobs.exists(earlier)) continue;
      if (jobs[earlier].done && !jobs[earlier].shed)
        add(period, jobs[key].done_cycle - jobs[earlier].done_cycle);
    end

    $display("");
    $display("carry fence over %0d job starts with carry reads (cycles, min / mean / max)",
             after_write.count);
    $display("  previous job's last carry write, address to response    %s", shown(write_time));
    $display("  that response to the job's first carry read             %s", shown(after_write));
    $display("  job's first tile read to that response                  %s", shown(hold));
    $display("  job's first tile read to its first carry read           %s", shown(after_tile));
    $display("  summary to summary of consecutive blocks                %s", shown(period));
    $display("  %0d of %0d jobs read tiles before the previous job's last carry write response",
             early, hold.count);
  endtask

  // STOP REPORT
  longint drain_cycles = -1;  // STOP write to STOPPED, -1 if the drain did not end
  longint last_stopping_read = -1;
  longint first_stopped_read = -1;

  task automatic report_drain();
    int  fd;
    real periods = ratio(drain_cycles, BLOCK_CYCLES);
    $display("");
    $display("STOP drain");
    $display("  STOP written at cycle %0d, %0d frames after native boundary %0d (%0d frames sent)",
             stop_cycle, stop_frame % BLOCK, stop_frame - stop_frame % BLOCK, stop_frame);
    if (disable_frame >= 0)
      $display(
          "  passes 1 to 5 disabled through COMMIT at native boundary %0d (frame %0d), %0d frames before STOP",
          disable_frame,
          disable_frame,
          stop_frame - disable_frame
      );
    if (drain_cycles >= 0) begin
      $display(
          "  STOPPING %0d cycles, %.3f native block periods (STOPPED interrupt at cycle %0d), target %.1f (%0d cycles)",
          drain_cycles, periods, stopped_cycle, DRAIN_TARGET,
          longint'(DRAIN_TARGET * BLOCK_CYCLES));
      $display("  STATUS read with STOPPING set at cycle %0d and clear at cycle %0d",
               last_stopping_read, first_stopped_read);
    end else begin
      $display("  STOPPING still set %0d cycles after STOP", cycle - stop_cycle);
    end
    if (last_record_cycle > stop_cycle)
      $display("  last record %0d cycles after STOP", last_record_cycle - stop_cycle);
    else $display("  no record after STOP");
    $display("  tile periods left at STOP: %.1f in %0d jobs (%0d tiles)", left_total.periods,
             left_jobs[0] + left_jobs[1] + left_jobs[2], left_total.tiles);
    for (int i = 0; i < CLOSE_KINDS; i++) begin
      string name = padded(close_names[i], 32);
      $display("    %s %5d jobs %6d tiles %8.1f tile periods", name, left_jobs[i],
               left_load[i].tiles, left_load[i].periods);
    end
    $display(
        "  (jobs with no summary at STOP, a running job counted whole; a tile of valid end v takes");
    $display("  (1,024 + roundup8(v - 1,023)) / 2,048 of a whole tile period)");
    if (drain_cycles >= 0 && left_total.periods > 0.0)
      $display(
          "  STOPPING per tile period left: %.0f cycles", real'(drain_cycles) / left_total.periods
      );

    fd = $fopen({out_dir, "/drain.txt"}, "w");
    $fdisplay(fd, "stop_frame %0d", stop_frame);
    $fdisplay(fd, "disable_frame %0d", disable_frame);
    $fdisplay(fd, "stop_cycle %0d", stop_cycle);
    $fdisplay(fd, "stopping_cycles %0d", drain_cycles);
    $fdisplay(fd, "stopping_periods %.4f", periods);
    $fdisplay(fd, "tile_periods_left %.2f", left_total.periods);
    for (int i = 0; i < CLOSE_KINDS; i++)
      $fdisplay(fd, "tile_periods_left_%0d %.2f %0d", i, left_load[i].periods, left_jobs[i]);
    $fclose(fd);

    if (drain_cycles < 0)
      missed($sformatf("STOPPING not over within %.1f native block periods", DRAIN_WAIT));
    else if (periods > DRAIN_TARGET)
      missed($sformatf("STOPPING %.3f native block periods (target %.1f)", periods, DRAIN_TARGET));
  endtask

  // REPORT
  task automatic report(longint final_frames);
    int fd;
    real worst = 0.0;
    real worst_all = 0.0;
    real worst_pass[PASSES];
    real worst_close[CLOSE_KINDS];
    int hist[PASSES][HIST_BINS];
    int done_count[PASSES];
    int done_total = 0;
    int open_count = 0;
    int shed_count = 0;
    int first = measured_first;
    int last = measured_first + measured_blocks;
    string worst_job = "none";
    string job_lines[$];
    string line;

    fd = $fopen({out_dir, "/jobs.txt"}, "w");
    $fdisplay(fd, "beam pass block last_frame vend close measured state latency_periods");
    foreach (hist[p, b]) hist[p][b] = 0;
    foreach (done_count[p]) done_count[p] = 0;
    foreach (worst_pass[p]) worst_pass[p] = 0.0;
    foreach (worst_close[i]) worst_close[i] = 0.0;
    foreach (jobs[key]) begin
      job_t job = jobs[key];
      int beam = key_beam(key);
      int pass = key_pass(key);
      longint block = key_block(key);
      real latency = -1.0;
      if (job.done && !job.shed && job.last_frame < frames_sent)
        latency = ratio(job.done_cycle - tlast_cycle[job.last_frame][beam], BLOCK_CYCLES);
      $fdisplay(fd, "%0d %0d %0d %0d %0d %0d %0d %s %.4f", beam, pass, block, job.last_frame,
                job.vend, job.close, job.measured, job.shed ? "shed" : job.done ? "done" : "open",
                latency);
      if (latency > worst_all) worst_all = latency;
      if (!job.measured) continue;
      if (job.done && !job.shed && job.last_frame < frames_sent)
        job_lines.push_back($sformatf(
                            "  beam %0d pass %0d block %0d: %.4f (%0d cycles, %.3f periods of the run's blocks)",
                            beam,
                            pass,
                            block,
                            latency,
                            job.done_cycle - tlast_cycle[job.last_frame][beam],
                            ratio(
                                job.done_cycle - tlast_cycle[job.last_frame][beam],
                                BLOCK * frame_cycles
                            )
                            ));
      if (job.shed) shed_count++;
      else if (!job.done) open_count++;
      else begin
        int bin = int'($floor(latency * 10.0));
        if (bin >= HIST_BINS) bin = HIST_BINS - 1;
        hist[pass][bin]++;
        done_count[pass]++;
        done_total++;
        if (latency > worst_pass[pass]) worst_pass[pass] = latency;
        if (latency > worst_close[job.close]) worst_close[job.close] = latency;
        if (latency > worst) begin
          worst = latency;
          worst_job = $sformatf("beam %0d pass %0d block %0d", beam, pass, block);
        end
      end
    end
    $fclose(fd);

    $display("");
    $display("=== perf figures");
    $display("%0d beams, passes %6b, SNR_THR 8.0, 1/f^2 remap, %0d frames of %0d cycles sent",
             active_beams, pass_en, final_frames, frame_cycles);
    if (frame_place != PLACE_START)
      $display(
          "frames placed %s in their intervals: %0d moved from the interval start, %0d outside, fewest idle cycles between frames %0d, %0d frames straight after the one before",
          place_name, frames_moved, frames_outside, idle_least, pairs_joined);
    $display(
        "memory read latency %0d to %0d cycles, write response %0d to %0d cycles after the last beat, ready AW %0d%% W %0d%% AR %0d%%, valid R %0d%% B %0d%%, sink ready %0d%%",
        memory.latency, memory.latency + memory.jitter, memory.write_latency,
        2 * memory.write_latency,
        memory.aw_ready_pct, memory.w_ready_pct, memory.ar_ready_pct, memory.r_valid_pct,
        memory.b_valid_pct, cand_ready_run);
    if (hold_from >= 0)
      $display(
          "sink held from the start of native block %0d for %0d cycles (cycles %0d to %0d)",
          hold_block,
          hold_cycles,
          hold_from,
          hold_from + hold_cycles - 1
      );
    if (stop_mode) begin
      $display("STOP run: every job of the run is measured, up to the blocks that STOP%s closes",
               disable_frame >= 0 ? " or the PASS_EN boundary" : "");
    end else if (schedule_mode) begin
      $display(
          "BEAMS %0d to %0d at frame %0d, %0d to %0d at frame %0d, remap change at frame %0d",
          active_beams, beams_low, beams_down_frame, beams_low, active_beams, beams_up_frame,
          remap_frame);
      $display(
          "measured: every job whose last spectrum comes before frame %0d; utilization windows: native blocks %0d to %0d",
          measure_end, first, last - 1);
    end else begin
      $display(
          "warm-up: native blocks 0 to %0d; measured: native blocks %0d to %0d (frames %0d to %0d)",
          first - 1, first, last - 1, first * BLOCK, last * BLOCK - 1);
      $display("a job belongs to the native block that holds its last spectrum");
    end
    $display("");
    $display("per native block (register deltas; R and W from the ports)");
    foreach (snaps[i]) if (i >= 0 && snaps.exists(i + 1)) print_block_line(i);

    if (stop_mode) begin
      if (snaps.exists(SNAP_STOP) && snaps.exists(SNAP_DRAINED))
        print_window("STOP to the end of the drain", snaps[SNAP_STOP], snaps[SNAP_DRAINED]);
      report_drain();
    end else begin
      // The measured blocks arrive in the input window, and their jobs run one block later.
      if (snaps.exists(first) && snaps.exists(last)) begin
        snap_t a = snaps[first];
        snap_t b = snaps[last];
        print_window($sformatf("input window: native blocks %0d to %0d in time", first, last - 1),
                     a, b);
        if (b.value[`IZS_CNT_DROPPED] != a.value[`IZS_CNT_DROPPED])
          missed($sformatf(
                 "dropped spectra in the measured blocks: %0d (target 0)",
                 b.value[`IZS_CNT_DROPPED] - a.value[`IZS_CNT_DROPPED]
                 ));
      end else begin
        missed("input window not reached");
      end
      if (snaps.exists(first + 1) && snaps.exists(last + 1)) begin
        print_window($sformatf(
                     "processing window: native blocks %0d to %0d in time", first + 1, last),
                     snaps[first+1], snaps[last+1]);
        $display("  most reads outstanding %0d", outstanding_max_window);
      end else begin
        missed("processing window not reached, no utilization over it");
      end
    end

    $display("");
    $display("jobs %s: %0d expected, %0d with own summary, %0d shed, %0d not out",
             stop_mode ? "of the run" : "of the measured blocks", measured_total, done_total,
             shed_count, open_count);
    line = "  with own summary by pass:";
    for (int p = 0; p < PASSES; p++) line = {line, $sformatf(" %0d", done_count[p])};
    $display("%s", line);
    $display("latency from the block's last spectrum to its summary, native block periods");
    line = "  bin       ";
    for (int p = 0; p < PASSES; p++) line = {line, $sformatf(" pass%0d", p)};
    $display("%s", line);
    for (int b = 0; b < HIST_BINS; b++) begin
      int row = 0;
      for (int p = 0; p < PASSES; p++) row += hist[p][b];
      if (row == 0) continue;
      line = b == HIST_BINS - 1 ? $sformatf("  >=%.1f      ", 0.1 * b) :
          $sformatf("  %.1f to %.1f", 0.1 * b, 0.1 * (b + 1));
      for (int p = 0; p < PASSES; p++) line = {line, $sformatf(" %5d", hist[p][b])};
      $display("%s", line);
    end
    line = "  max by pass:";
    for (int p = 0; p < PASSES; p++) line = {line, $sformatf(" %.3f", worst_pass[p])};
    $display("%s", line);
    if (stop_mode)
      for (int i = 0; i < CLOSE_KINDS; i++)
        $display("  max over jobs of %s: %.3f", close_names[i], worst_close[i]);
    $display("  max %.3f (%s), target %.1f; max over every job of the run %.3f", worst, worst_job,
             LATENCY_TARGET, worst_all);
    if (measured_total <= 16) foreach (job_lines[i]) $display("%s", job_lines[i]);
    if (measured_total == 0) missed("no measured job");
    if (shed_count != 0) missed($sformatf("%0d measured jobs shed (target 0)", shed_count));
    if (open_count != 0) begin
      if (stop_mode)
        fail($sformatf("%0d jobs of closed blocks without a summary at the end", open_count));
      else
        missed($sformatf(
               "%0d measured jobs not out within %.1f block periods", open_count, LATENCY_TARGET));
    end
    if (worst > LATENCY_TARGET)
      missed($sformatf("latency %.3f block periods (target %.1f)", worst, LATENCY_TARGET));
    if (schedule_mode) report_schedule();

    $display("");
    $display("whole run: %0d records, %0d candidates, %0d summaries (%0d SHED, %0d blocks)",
             record_count, candidate_count, summary_count, shed_summaries, shed_blocks);
    $display(
        "  AXI %0d read bursts, %0d write bursts, most reads outstanding %0d (memory model %0d)",
        ar_bursts, aw_bursts, outstanding_max_run, memory.max_outstanding);
    $display("  spectrum beats stalled %0d, bursts outside the memory map %0d", spec_stalls,
             map_errors);
    report_fence();
  endtask

  // BEAM SCHEDULE REPORT
  task automatic report_schedule();
    int removed = 0, removed_done = 0, closed = 0;
    int cfg_jobs = 0, cfg_done = 0;
    int found = 0;
    real closed_worst = 0.0;
    real added_worst = 0.0;
    int added[PASSES], added_done[PASSES];
    longint end_low[PASSES], end_high[PASSES];
    foreach (added[p]) begin
      added[p] = 0;
      added_done[p] = 0;
      end_low[p] = -1;
      end_high[p] = -1;
    end
    foreach (jobs[key]) begin
      job_t job = jobs[key];
      real latency = -1.0;
      bit out = job.done && !job.shed;
      if (out && job.last_frame < frames_sent)
        latency = ratio(job.done_cycle - tlast_cycle[job.last_frame][key_beam(key)], BLOCK_CYCLES);
      if (job.removed) begin
        removed++;
        if (job.close != CLOSE_WHOLE) closed++;
        if (out) removed_done++;
        if (latency > closed_worst) closed_worst = latency;
      end
      if (job.cfg_edge && job.measured) begin
        cfg_jobs++;
        if (out) cfg_done++;
      end
      if (job.added && job.measured) begin
        added[key_pass(key)]++;
        if (out) added_done[key_pass(key)]++;
        if (latency > added_worst) added_worst = latency;
      end
    end
    for (int beam = beams_low; beam < active_beams; beam++)
      for (int p = 0; p < PASSES; p++) begin
        longint last = added_first_end[beam][p];
        if (last < 0) continue;
        if (end_low[p] < 0 || last < end_low[p]) end_low[p] = last;
        if (last > end_high[p]) end_high[p] = last;
      end
    foreach (targets[n]) if (targets[n].found) found++;

    $display("");
    $display("beam schedule");
    $display(
        "  last blocks of the removed beams at frame %0d: %0d (%0d closed early, %0d whole), %0d with own summary, latency at most %.3f",
        beams_down_frame, removed, closed, removed - closed, removed_done, closed_worst);
    $display("  first blocks of the %0d added beams, measured and with own summary, by pass:",
             active_beams - beams_low);
    for (int p = 0; p < PASSES; p++)
      $display("    pass %0d: %0d measured, %0d with own summary (their last frames %0d to %0d)", p,
               added[p], added_done[p], end_low[p], end_high[p]);
    $display("  latency of the added beams' first blocks at most %.3f", added_worst);
    $display("  measured jobs with CFG_EDGE from the remap change: %0d, %0d with own summary",
             cfg_jobs, cfg_done);
    $display("  live rows %0d before the remap change and %0d after it", live_before, live_after);
    $display("  pulses in the added beams' first pass-0 blocks: %0d, %0d found", targets.size(),
             found);
    if (closed == 0) missed("no block closed by the BEAMS decrease");
    if (found != targets.size())
      fail($sformatf("%0d of %0d pulses in the added beams' first blocks not found",
                     targets.size() - found, targets.size()));
  endtask

  // Final counters with the sink held, so that record counts match the port exactly
  task automatic final_counters();
    cand_ready_pct = 0;
    repeat (20) @(posedge clk);
    take_snapshot(SNAP_END);
    $display("");
    $display("registers at the end (cycle %0d)", cycle);
    for (int i = 0; i < COUNTERS; i++)
      $display("  %s %12d", padded(counter_names[i]), snaps[SNAP_END].value[i]);
    if (snaps[SNAP_END].value[`IZS_CNT_DROPPED] != 0)
      missed($sformatf(
             "CNT_DROPPED %0d over the run (target 0)", snaps[SNAP_END].value[`IZS_CNT_DROPPED]));
    if (snaps[SNAP_END].value[`IZS_CNT_SHED] != 0)
      missed($sformatf("CNT_SHED %0d over the run (target 0)", snaps[SNAP_END].value[`IZS_CNT_SHED]
             ));
    if (snaps[SNAP_END].value[`IZS_CNT_MISSING] != 0)
      fail($sformatf("CNT_MISSING %0d with every beam sent", snaps[SNAP_END].value[`IZS_CNT_MISSING]
           ));
    if (schedule_mode && snaps[SNAP_END].value[`IZS_CNT_BAD_BEAM] != 0)
      fail($sformatf(
           "CNT_BAD_BEAM %0d with every frame sent at the BEAMS in force",
           snaps[SNAP_END].value[`IZS_CNT_BAD_BEAM]
           ));
    if (snaps[SNAP_END].value[`IZS_CNT_CAND] != candidate_count)
      fail($sformatf(
           "CNT_CAND %0d, %0d candidate records at the port",
           snaps[SNAP_END].value[`IZS_CNT_CAND],
           candidate_count
           ));
    if (snaps[SNAP_END].value[`IZS_CNT_JOBS] != summary_count - shed_summaries)
      fail($sformatf(
           "CNT_JOBS %0d, %0d job summaries at the port",
           snaps[SNAP_END].value[`IZS_CNT_JOBS],
           summary_count - shed_summaries
           ));
    if (snaps[SNAP_END].value[`IZS_CNT_SHED] != shed_blocks)
      fail($sformatf(
           "CNT_SHED %0d, SHED summaries count %0d blocks",
           snaps[SNAP_END].value[`IZS_CNT_SHED],
           shed_blocks
           ));
  endtask

  // COMMITS WHILE RUNNING
  // A COMMIT is dated by FRAME_LO, which must read the same frame, not on a boundary, before
  // the shadow writes and after the COMMIT. It then activates at the next boundary.
  task automatic commit_dated(input longint boundary, input string what,
                              input logic [31:0] count_before);
    logic [31:0] count_after, status;
    reg_write(`IZS_REG_CMD, `IZS_CMD_COMMIT);
    reg_read(`IZS_REG_FRAME_LO, count_after);
    reg_read(`IZS_REG_STATUS, status);
    $display("[%0d] COMMIT of %s at frame count %0d", cycle, what, count_after);
    if (!status[1])
      fail($sformatf("STATUS %h: COMMIT_PENDING clear after a COMMIT while RUNNING", status));
    if (count_before != count_after || count_before % BLOCK == 0)
      fail($sformatf(
           "COMMIT not dated: FRAME_LO %0d before it and %0d after", count_before, count_after));
    else if ((longint'(count_before) + BLOCK - 1) / BLOCK * BLOCK != boundary)
      fail($sformatf(
           "COMMIT at frame count %0d activates after boundary %0d", count_before, boundary));
  endtask

  task automatic check_activation(longint boundary);
    logic [31:0] status, irq_status;
    reg_read(`IZS_REG_STATUS, status);
    reg_read(`IZS_REG_IRQ_STATUS, irq_status);
    if (status[1] || !irq_status[`IZS_IRQ_COMMIT_DONE])
      fail($sformatf(
           "STATUS %h, IRQ_STATUS %h after boundary %0d: the COMMIT did not activate",
           status,
           irq_status,
           boundary
           ));
    reg_write(`IZS_REG_IRQ_STATUS, 32'(1) << `IZS_IRQ_COMMIT_DONE);
  endtask

  // PASS DISABLE
  task automatic disable_passes();
    logic [31:0] count_before;
    logic [PASSES-1:0] kept = pass_en & PASSES'(1);
    reg_read(`IZS_REG_FRAME_LO, count_before);
    reg_write(`IZS_REG_PASS_EN, 32'(kept));
    commit_dated(disable_frame, $sformatf("PASS_EN %6b", kept), count_before);
  endtask

  // BEAM SCHEDULE COMMITS
  // The new remap table is written 64 frames before its COMMIT, when no COMMIT is pending.
  task automatic schedule_commits(longint frame);
    logic [31:0] count_before;
    if (frame == remap_frame - DISABLE_LEAD - 64) begin
      for (int c = 0; c < CHANNELS; c++)
        reg_write(`IZS_REG_REMAP_BASE + 16'(4 * c), remap_row[c]);
      $display("[%0d] remap table of the change written", cycle);
    end
    if (frame == beams_down_frame - DISABLE_LEAD) begin
      reg_read(`IZS_REG_FRAME_LO, count_before);
      reg_write(`IZS_REG_BEAMS, beams_low);
      commit_dated(beams_down_frame, $sformatf("BEAMS %0d", beams_low), count_before);
    end
    if (frame == beams_up_frame - DISABLE_LEAD) begin
      reg_read(`IZS_REG_FRAME_LO, count_before);
      reg_write(`IZS_REG_BEAMS, active_beams);
      commit_dated(beams_up_frame, $sformatf("BEAMS %0d", active_beams), count_before);
    end
    if (frame == remap_frame - DISABLE_LEAD) begin
      reg_read(`IZS_REG_FRAME_LO, count_before);
      commit_dated(remap_frame, "the remap table", count_before);
    end
  endtask

  task automatic schedule_checks(longint frame);
    if (frame == beams_down_frame + 16) check_activation(beams_down_frame);
    if (frame == beams_up_frame + 16) check_activation(beams_up_frame);
    if (frame == remap_frame + 16) check_activation(remap_frame);
  endtask

  // STOP AND DRAIN
  // STOP comes at the start of frame stop_frame's slot, with the sink ready. The end of the
  // drain is dated by irq, which carries STOPPED alone, and bracketed by STATUS reads.
  task automatic stop_and_drain();
    logic [31:0] frames_begun, status, irq_status;
    longint give_up;
    longint next_line;
    while (cycle < stream_start + stop_frame * frame_cycles) @(posedge clk);
    reg_read(`IZS_REG_FRAME_LO, frames_begun);
    if (frames_begun != stop_frame)
      fail($sformatf("FRAME_LO %0d before STOP, %0d frames sent", frames_begun, stop_frame));
    reg_write(`IZS_REG_CMD, `IZS_CMD_STOP);
    stop_cycle = cycle;
    count_left_at_stop();
    $display("[%0d] STOP after %0d frames, %.1f tile periods left in %0d jobs", cycle, stop_frame,
             left_total.periods, left_jobs[0] + left_jobs[1] + left_jobs[2]);
    $fflush();
    reg_read(`IZS_REG_STATUS, status);
    if (!status[3]) fail($sformatf("STATUS %h right after STOP: STOPPING clear", status));
    else last_stopping_read = cycle;
    take_snapshot(SNAP_STOP);

    give_up   = stop_cycle + longint'(DRAIN_WAIT * BLOCK_CYCLES);
    next_line = stop_cycle + 1_000_000;
    while (status[3] && cycle < give_up) begin
      repeat (DRAIN_POLL) @(posedge clk);
      reg_read(`IZS_REG_STATUS, status);
      if (status[3]) last_stopping_read = cycle;
      if (cycle >= next_line) begin
        $display("[%0d] STOPPING for %0d cycles, %0d records, %0d summaries, %0d jobs open", cycle,
                 cycle - stop_cycle, record_count, summary_count, measured_open);
        $fflush();
        next_line += 1_000_000;
      end
    end
    if (status[3]) begin
      $display("[%0d] drain given up", cycle);
      return;
    end
    first_stopped_read = cycle;
    reg_read(`IZS_REG_IRQ_STATUS, irq_status);
    if (status[0] || !status[4])
      fail($sformatf("STATUS %h at the end of the drain: RUNNING set or DRAINED clear", status));
    if (!irq_status[`IZS_IRQ_STOPPED])
      fail($sformatf("IRQ_STATUS %h at the end of the drain: STOPPED clear", irq_status));
    if (stopped_cycle < 0) fail("irq did not rise at the end of the drain");
    else drain_cycles = stopped_cycle - stop_cycle;
    $display("[%0d] drained: STOPPED %0d cycles after STOP", cycle, drain_cycles);
    take_snapshot(SNAP_DRAINED);
  endtask

  // MAIN
  initial begin
    longint max_cycles;
    longint deadline;
    int pulses_per_block;
    logic [31:0] status;

    pulses_per_block = 8;

    void'($value$plusargs("OUT=%s", out_dir));
    void'($value$plusargs("MEASURE_FIRST=%d", measured_first));
    void'($value$plusargs("MEASURE_BLOCKS=%d", measured_blocks));
    void'($value$plusargs("PULSES=%d", pulses_per_block));
    void'($value$plusargs("CAND_READY_PCT=%d", cand_ready_pct));
    void'($value$plusargs("ACTIVE_BEAMS=%d", active_beams));
    void'($value$plusargs("PASS_EN=%b", pass_en));
    void'($value$plusargs("FRAME_CYCLES=%d", frame_cycles));
    void'($value$plusargs("HOLD_BLOCK=%d", hold_block));
    void'($value$plusargs("HOLD_CYCLES=%d", hold_cycles));
    void'($value$plusargs("STOP_FRAME=%d", stop_frame));
    void'($value$plusargs("DISABLE_FRAME=%d", disable_frame));
    void'($value$plusargs("BEAMS_DOWN=%d", beams_down_frame));
    void'($value$plusargs("BEAMS_UP=%d", beams_up_frame));
    void'($value$plusargs("BEAMS_LOW=%d", beams_low));
    void'($value$plusargs("REMAP_FRAME=%d", remap_frame));
    void'($value$plusargs("ADDED_PULSES=%d", added_pulses));
    void'($value$plusargs("FRAME_PLACE=%s", place_name));
    cand_ready_run = cand_ready_pct;
    stop_mode = stop_frame >= 0;
    schedule_mode = beams_down_frame >= 0;
    measure_end = longint'(measured_first + measured_blocks) * BLOCK;
    if (schedule_mode) void'($value$plusargs("MEASURE_END=%d", measure_end));
    if (active_beams < 1 || active_beams > MAX_BEAMS)
      $fatal(1, "ACTIVE_BEAMS %0d outside 1 to %0d", active_beams, MAX_BEAMS);
    if (pass_en == 0) $fatal(1, "PASS_EN enables no pass");
    if (place_name == "alternate") frame_place = PLACE_ALTERNATE;
    else if (place_name == "random") frame_place = PLACE_RANDOM;
    else if (place_name != "start")
      $fatal(1, "FRAME_PLACE %s is not start, alternate or random", place_name);
    if (frame_cycles < active_beams * BEATS + 64)
      $fatal(1, "FRAME_CYCLES %0d too short for %0d spectra", frame_cycles, active_beams);
    if (!stop_mode && measured_first < 1)
      $fatal(1, "MEASURE_FIRST %0d: native block 0 is the warm-up", measured_first);
    if (stop_mode && stop_frame < 1) $fatal(1, "STOP_FRAME %0d sends no frame", stop_frame);
    if (disable_frame >= 0 && (!stop_mode || disable_frame % BLOCK != 0 || disable_frame < BLOCK ||
                               disable_frame >= stop_frame))
      $fatal(
          1,
          "DISABLE_FRAME %0d must be a native boundary after frame 0 and before STOP_FRAME",
          disable_frame
      );

    if (schedule_mode) begin
      longint boundaries[$];
      boundaries = '{beams_down_frame, beams_up_frame, remap_frame};
      if (stop_mode || disable_frame >= 0)
        $fatal(1, "BEAMS_DOWN runs without STOP_FRAME and DISABLE_FRAME");
      if (beams_low < 1 || beams_low >= active_beams)
        $fatal(1, "BEAMS_LOW %0d outside 1 to %0d", beams_low, active_beams - 1);
      foreach (boundaries[i])
        if (boundaries[i] >= 0 && (boundaries[i] < BLOCK || boundaries[i] % BLOCK != 0))
          $fatal(1, "frame %0d of the beam schedule is not a native boundary after frame 0",
                 boundaries[i]);
      if (beams_up_frame >= 0 && beams_up_frame <= beams_down_frame)
        $fatal(1, "BEAMS_UP %0d comes before BEAMS_DOWN %0d", beams_up_frame, beams_down_frame);
      if (remap_frame == beams_down_frame || remap_frame == beams_up_frame)
        $fatal(1, "REMAP_FRAME %0d shares a boundary with a BEAMS change", remap_frame);
      if (added_pulses > 0 && beams_up_frame < 0) $fatal(1, "ADDED_PULSES needs BEAMS_UP");
    end
    if (stop_mode) begin
      frames_limit = stop_frame;
      if (!$value$plusargs("MAX_CYCLES=%d", max_cycles))
        max_cycles = (frames_limit + 64) * frame_cycles + longint'((DRAIN_WAIT + 1.0) * BLOCK_CYCLES);
    end else begin
      // Enough frames to cover the measured blocks and their latency target
      frames_limit = measure_end + 2 * BLOCK;
      void'($value$plusargs("FRAMES=%d", frames_limit));
      if (!$value$plusargs("MAX_CYCLES=%d", max_cycles))
        max_cycles = (frames_limit + 64) * frame_cycles;
    end
    tlast_cycle = new[frames_limit];
    foreach (last_block[b, p]) last_block[b][p] = -1;

    make_tables();
    make_pulses(frames_limit, pulses_per_block);
    if (schedule_mode) begin
      // Even rows only after the change, so that the live-row count changes with the table
      for (int c = 0; c < CHANNELS; c++) remap_row[c] = sweep_row[c] & ~1;
      live_before = live_rows(sweep_row);
      live_after  = live_rows(remap_row);
      make_added_pulses();
      expect_schedule_jobs();
    end else if (stop_mode) expect_stop_jobs();
    else expect_measured_jobs();

    memory = new(axi, rif);
    memory.latency = 400;
    memory.jitter = 0;
    memory.write_latency = 400;
    void'($value$plusargs("READ_LATENCY=%d", memory.latency));
    void'($value$plusargs("READ_JITTER=%d", memory.jitter));
    memory.aw_ready_pct = 80;
    memory.w_ready_pct = 85;
    memory.ar_ready_pct = 80;
    memory.r_valid_pct = 85;
    memory.b_valid_pct = 90;
    void'($value$plusargs("WRITE_LATENCY=%d", memory.write_latency));
    rif.mem_base = '0;

    rif.rst_n = 0;
    fork
      memory.run();
    join_none
    repeat (20) @(posedge clk);
    rif.rst_n <= 1;

    // CONFIGURATION
    for (int c = 0; c < CHANNELS; c++) reg_write(`IZS_REG_REMAP_BASE + 16'(4 * c), sweep_row[c]);
    reg_write(`IZS_REG_BEAMS, active_beams);
    reg_write(`IZS_REG_PASS_EN, 32'(pass_en));
    reg_write(`IZS_REG_SNR_THR, 16'h0800);
    reg_write(`IZS_REG_MEM_BASE_LO, 0);
    reg_write(`IZS_REG_MEM_BASE_HI, 0);
    if (stop_mode) reg_write(`IZS_REG_IRQ_ENABLE, 32'(1) << `IZS_IRQ_STOPPED);
    reg_write(`IZS_REG_CMD, `IZS_CMD_COMMIT);
    reg_write(`IZS_REG_CMD, `IZS_CMD_RUN);
    reg_write(`IZS_REG_IRQ_STATUS, 32'(1) << `IZS_IRQ_COMMIT_DONE);
    reg_read(`IZS_REG_STATUS, status);
    if (!status[0]) fail($sformatf("STATUS %h after RUN", status));
    $display("[%0d] RUN: %0d beams, passes %6b, %0d pulses, up to %0d frames, %0d %s jobs", cycle,
             active_beams, pass_en, pulses.size(), frames_limit, measured_total,
             stop_mode ? "expected" : "measured");
    $fflush();

    // Frames in their intervals, a counter snapshot at each native block start, progress lines
    stream_start = cycle + 16;
    if (hold_block >= 0 && hold_cycles > 0)
      hold_from = stream_start + longint'(hold_block) * BLOCK * frame_cycles;
    deadline = -1;
    for (longint frame = 0; frame < frames_limit; frame++) begin
      longint interval, arrival;
      interval = stream_start + frame * frame_cycles;
      while (cycle < interval) @(posedge clk);
      if (frame % BLOCK == 0)
        fork
          automatic int index = int'(frame / BLOCK);
          begin
            take_snapshot(index);
            if (index == measured_first + 1) begin
              window_open = 1;
              outstanding_max_window = outstanding;
            end
            if (index == measured_first + measured_blocks + 1) window_open = 0;
            if (snaps.exists(index - 1)) print_block_line(index - 1);
          end
        join_none
      if (disable_frame >= 0 && frame == disable_frame - DISABLE_LEAD) disable_passes();
      if (schedule_mode) schedule_commits(frame);
      arrival = interval + frame_offset(frame);
      while (cycle < arrival) @(posedge clk);
      arrival = cycle;
      send_frame(frame);
      check_placement(frame, interval, arrival);
      frames_sent = frame + 1;
      if (disable_frame >= 0 && frame == disable_frame + 16) check_activation(disable_frame);
      if (schedule_mode) schedule_checks(frame);
      if (frame % 64 == 63) begin
        $display(
            "[%0d] frame %0d, %0d records, %0d summaries, %0d measured jobs open, R %0d W %0d beats",
            cycle, frame + 1, record_count, summary_count, measured_open, r_beats, w_beats);
        $fflush();
      end
      if (cycle > max_cycles) begin
        fail($sformatf("watchdog: %0d cycles", max_cycles));
        break;
      end
      if (stop_mode) continue;

      // The measured blocks are sent: wait for their jobs, at most the latency target
      if (frame + 1 == measure_end)
        deadline = cycle + longint'(LATENCY_TARGET * BLOCK_CYCLES) + 1000;
      if (deadline >= 0 && measured_open == 0 && snaps.exists(measured_first + measured_blocks + 1))
        break;
      if (deadline >= 0 && cycle > deadline) break;
    end
    $display("[%0d] streaming ends after %0d frames", cycle, frames_sent);
    if (stop_mode && frames_sent == stop_frame) stop_and_drain();

    final_counters();
    report(frames_sent);
    $display("");
    $display("simulated %0d cycles, %0d frames", cycle, frames_sent);
    if (memory.errors != 0) fail($sformatf("%0d memory protocol errors", memory.errors));
    if (errors == 0 && misses == 0) begin
      $display("perf: every target met");
      $display("TEST PASSED");
      $finish;
    end
    $display("TEST FAILED: %0d targets MISSED, %0d errors", misses, errors);
    $fatal(1, "perf targets missed or errors");
  end
endmodule
