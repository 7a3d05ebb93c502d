// Load runs of izs_top for the throughput, record latency and carry fence figures.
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
  localparam int PASSES = 4;
  localparam longint NATIVE_FRAME_CYCLES = 31_457;  // 65.536 us at 480 MHz
  localparam longint BLOCK_CYCLES = BLOCK * NATIVE_FRAME_CYCLES;
  localparam real LATENCY_TARGET = 1.5;  // native block periods of 65.536 us frames
  localparam int POOL = 16_384;  // noise beats
  localparam int MAX_PULSES = 256;
  localparam int HIST_BINS = 16;  // 0.1 block periods each, the last open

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
  logic [3:0] pass_en = 4'b1111;
  longint frame_cycles = NATIVE_FRAME_CYCLES;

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
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err);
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

  // CARRY FENCE MONITOR
  // Jobs of one (beam, pass) pass through the back end one at a time. A job's tile reads are
  // taken to begin when a burst of its stream is read again or a third buffer slot is read, and
  // its carry reads when the record of a trial is read again.
  localparam longint CARRY_BASE = longint'(MAX_BEAMS) << 25;  // MEM_BASE 0
  localparam int STREAMS = MAX_BEAMS * PASSES;

  typedef struct {
    longint tile_start;  // first tile read of the job
    longint carry_start;  // first carry read of the job
    longint write_issue;  // last carry write address before it
    longint write_done;  // response of that write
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

  function automatic int carry_stream(logic [39:0] addr);
    longint offset = longint'(addr) - CARRY_BASE;
    return int'(offset >> 20) * PASSES + int'((offset >> 18) & 3);
  endfunction

  function automatic void tile_read(logic [39:0] addr);
    int stream = int'(addr >> 25) * PASSES + int'((addr >> 23) & 3);
    int slot = int'((addr >> 21) & 3);
    int key = ((stream * 4 + slot) * 32 + int'((addr >> 16) & 31)) * 128 + int'((addr >> 9) & 127);
    bit again = tile_seen[key] == tile_epoch[stream];
    bit third_slot = !tile_slots[stream][slot] && $countones(tile_slots[stream]) >= 2;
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
    int stream = carry_stream(addr);
    int key = stream * 1024 + int'((addr >> 8) & 1023);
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
      start.tile_start = tile_start[stream];
      start.carry_start = cycle;
      start.write_issue = carry_aw[stream];
      start.write_done = carry_b[stream];
      if (start.write_done >= 0) starts[stream].push_back(start);
    end
    carry_seen[key] = carry_epoch[stream];
  endfunction

  always @(posedge clk) begin
    if (rif.rst_n === 1'b1) begin
      if (axi.arvalid === 1'b1 && axi.arready === 1'b1) begin
        if (longint'(axi.araddr) < CARRY_BASE) tile_read(axi.araddr);
        else carry_read(axi.araddr);
      end
      if (axi.awvalid === 1'b1 && axi.awready === 1'b1) begin
        if (longint'(axi.awaddr) < CARRY_BASE) aw_stream.push_back(-1);
        else begin
          int stream;
          stream = carry_stream(axi.awaddr);
          aw_stream.push_back(stream);
          carry_writes_open[stream]++;
          carry_aw[stream] = cycle;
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
  always @(negedge clk)
    cand_tready <= rif.rst_n === 1'b1 && !(hold_from >= 0 && cycle >= hold_from &&
                                           cycle < hold_from + hold_cycles) &&
                   $urandom_range(0, 99) < cand_ready_pct;

  // JOBS
  // A job is keyed by beam, pass and pass block. Its last spectrum is that of its beam in the
  // frame that completes the block's last pass sample.
  typedef struct {
    longint last_frame;
    longint done_cycle;
    bit done;
    bit shed;
    bit measured;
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
  longint last_block[MAX_BEAMS][PASSES];
  int measured_first = 1;
  int measured_blocks = 2;
  int measured_total = 0;
  int measured_open = 0;

  function automatic longint job_key(int beam, int pass, longint block);
    return (block << 8) | longint'(beam << 2) | longint'(pass);
  endfunction

  function automatic longint last_frame_of(int beam, int pass, longint block);
    longint phase = beam % (1 << pass);
    return BLOCK * ((longint'(1) << pass) * (block + 1) - phase) + phase - 1;
  endfunction

  function automatic void job_done(int beam, int pass, longint block, bit shed);
    longint key = job_key(beam, pass, block);
    if (!jobs.exists(key)) begin
      job_t job;
      job.last_frame = last_frame_of(beam, pass, block);
      job.measured = 0;
      job.done = 0;
      job.shed = 0;
      job.done_cycle = 0;
      jobs[key] = job;
    end
    if (jobs[key].done) begin
      fail($sformatf("second summary for beam %0d pass %0d block %0d", beam, pass, block));
      return;
    end
    jobs[key].done = 1;
    jobs[key].shed = shed;
    jobs[key].done_cycle = cycle;
    if (jobs[key].measured) measured_open--;
  endfunction

  always @(posedge clk) begin
    if (rif.rst_n === 1'b1 && cand_tvalid === 1'b1 && cand_tready === 1'b1) begin
      logic [127:0] rec;
      int beam, pass;
      rec  = cand_tdata;
      beam = rec[`IZS_REC_BEAM];
      pass = rec[`IZS_REC_PASS];
      record_count++;
      if ($isunknown({rec, cand_tlast})) fail("record with unknown bits");
      if (cand_tlast !== rec[`IZS_FLAG_SUMMARY]) fail("TLAST does not mark a summary");
      if (!rec[`IZS_FLAG_SUMMARY]) begin
        candidate_count++;
        group_candidates++;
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
        for (int i = 0; i < count; i++) job_done(beam, pass, first + i, 1);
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
        if (block <= last_block[beam][pass])
          fail($sformatf(
               "beam %0d pass %0d block %0d after block %0d",
               beam,
               pass,
               block,
               last_block[beam][pass]
               ));
        last_block[beam][pass] = block;
        group_candidates = 0;
        job_done(beam, pass, block, 0);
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
          job_t job;
          if (!pass_en[pass] || last_frame_of(beam, pass, block) < first_frame) continue;
          job.last_frame = last_frame_of(beam, pass, block);
          job.measured = 1;
          job.done = 0;
          job.shed = 0;
          job.done_cycle = 0;
          jobs[job_key(beam, pass, block)] = job;
          measured_total++;
        end
    measured_open = measured_total;
  endtask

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
    int count = int'((frames / BLOCK) * per_block);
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
  // Frame f starts at cycle start + f x frame_cycles and its spectra go out back to back in
  // increasing beam order, 48 beats each.
  longint stream_start;
  longint frames_limit;
  bit stop_stream = 0;

  task automatic send_frame(longint frame);
    logic [127:0] beats[BEATS];
    for (int beam = 0; beam < active_beams; beam++) begin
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

  function automatic string padded(string name);
    string text = name;
    while (text.len() < 15) text = {text, " "};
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

  function automatic void print_window(string name, int first, int last, snap_t a, snap_t b);
    longint cycles = b.value[`IZS_CNT_CYCLES] - a.value[`IZS_CNT_CYCLES];
    $display("");
    $display("%s: native blocks %0d to %0d in time, cycles %0d to %0d", name, first, last - 1,
             a.tb_cycle, b.tb_cycle);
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
      longint earlier = key - 256;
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

  // REPORT
  task automatic report(longint final_frames);
    int fd;
    real worst = 0.0;
    real worst_all = 0.0;
    int hist[PASSES][HIST_BINS];
    int done_count[PASSES];
    int open_count = 0;
    int shed_count = 0;
    int first = measured_first;
    int last = measured_first + measured_blocks;
    string worst_job = "none";
    string job_lines[$];

    fd = $fopen({out_dir, "/jobs.txt"}, "w");
    $fdisplay(fd, "beam pass block last_frame measured state latency_periods");
    foreach (hist[p, b]) hist[p][b] = 0;
    foreach (done_count[p]) done_count[p] = 0;
    foreach (jobs[key]) begin
      job_t job = jobs[key];
      int beam = (key >> 2) & 63;
      int pass = key & 3;
      longint block = key >> 8;
      real latency = -1.0;
      if (job.done && !job.shed && job.last_frame < frames_sent)
        latency = ratio(job.done_cycle - tlast_cycle[job.last_frame][beam], BLOCK_CYCLES);
      $fdisplay(fd, "%0d %0d %0d %0d %0d %s %.4f", beam, pass, block, job.last_frame, job.measured,
                job.shed ? "shed" : job.done ? "done" : "open", latency);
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
                            ratio(job.done_cycle - tlast_cycle[job.last_frame][beam], BLOCK * frame_cycles)
                            ));
      if (job.shed) shed_count++;
      else if (!job.done) open_count++;
      else begin
        int bin = int'($floor(latency * 10.0));
        if (bin >= HIST_BINS) bin = HIST_BINS - 1;
        hist[pass][bin]++;
        done_count[pass]++;
        if (latency > worst) begin
          worst = latency;
          worst_job = $sformatf("beam %0d pass %0d block %0d", beam, pass, block);
        end
      end
    end
    $fclose(fd);

    $display("");
    $display("=== perf figures");
    $display("%0d beams, passes %4b, SNR_THR 8.0, 1/f^2 remap, %0d frames of %0d cycles sent",
             active_beams, pass_en, final_frames, frame_cycles);
    $display(
        "memory read latency %0d cycles (jitter %0d), write response %0d to %0d cycles after the last beat, ready AW %0d%% W %0d%% AR %0d%%, valid R %0d%% B %0d%%, sink ready %0d%%",
        memory.latency, memory.jitter, memory.write_latency, 2 * memory.write_latency,
        memory.aw_ready_pct, memory.w_ready_pct,
        memory.ar_ready_pct, memory.r_valid_pct, memory.b_valid_pct, cand_ready_run);
    if (hold_from >= 0)
      $display("sink held from the start of native block %0d for %0d cycles (cycles %0d to %0d)",
               hold_block, hold_cycles, hold_from, hold_from + hold_cycles - 1);
    $display(
        "warm-up: native blocks 0 to %0d; measured: native blocks %0d to %0d (frames %0d to %0d)",
        first - 1, first, last - 1, first * BLOCK, last * BLOCK - 1);
    $display("a job belongs to the native block that holds its last spectrum");
    $display("");
    $display("per native block (register deltas; R and W from the ports)");
    foreach (snaps[i]) if (i >= 0 && snaps.exists(i + 1)) print_block_line(i);

    // The measured blocks arrive in the input window, and their jobs run one block later.
    if (snaps.exists(first) && snaps.exists(last)) begin
      snap_t a = snaps[first];
      snap_t b = snaps[last];
      print_window("input window", first, last, a, b);
      if (b.value[`IZS_CNT_DROPPED] != a.value[`IZS_CNT_DROPPED])
        missed($sformatf(
               "dropped spectra in the measured blocks: %0d (target 0)",
               b.value[`IZS_CNT_DROPPED] - a.value[`IZS_CNT_DROPPED]
               ));
    end else begin
      missed("input window not reached");
    end
    if (snaps.exists(first + 1) && snaps.exists(last + 1)) begin
      print_window("processing window", first + 1, last + 1, snaps[first+1], snaps[last+1]);
      $display("  most reads outstanding %0d", outstanding_max_window);
    end else begin
      missed("processing window not reached, no utilization over it");
    end

    $display("");
    $display(
        "jobs of the measured blocks: %0d expected, %0d with own summary, %0d shed, %0d not out",
        measured_total, done_count[0] + done_count[1] + done_count[2] + done_count[3], shed_count,
        open_count);
    $display("latency from the block's last spectrum to its summary, native block periods");
    $display("  bin        pass0 pass1 pass2 pass3");
    for (int b = 0; b < HIST_BINS; b++) begin
      if (hist[0][b] + hist[1][b] + hist[2][b] + hist[3][b] == 0) continue;
      $display("  %s %5d %5d %5d %5d", b == HIST_BINS - 1 ? $sformatf(">=%.1f     ", 0.1 * b)
               : $sformatf("%.1f to %.1f", 0.1 * b, 0.1 * (b + 1)), hist[0][b], hist[1][b],
               hist[2][b], hist[3][b]);
    end
    $display("  max %.3f (%s), target %.1f; max over every job of the run %.3f", worst, worst_job,
             LATENCY_TARGET, worst_all);
    if (measured_total <= 16) foreach (job_lines[i]) $display("%s", job_lines[i]);
    if (measured_total == 0) missed("no measured job");
    if (shed_count != 0) missed($sformatf("%0d measured jobs shed (target 0)", shed_count));
    if (open_count != 0)
      missed($sformatf(
             "%0d measured jobs not out within %.1f block periods", open_count, LATENCY_TARGET));
    if (worst > LATENCY_TARGET)
      missed($sformatf("latency %.3f block periods (target %.1f)", worst, LATENCY_TARGET));

    $display("");
    $display("whole run: %0d records, %0d candidates, %0d summaries (%0d SHED, %0d blocks)",
             record_count, candidate_count, summary_count, shed_summaries, shed_blocks);
    $display(
        "  AXI %0d read bursts, %0d write bursts, most reads outstanding %0d (memory model %0d)",
        ar_bursts, aw_bursts, outstanding_max_run, memory.max_outstanding);
    $display("  spectrum beats stalled %0d", spec_stalls);
    report_fence();
  endtask

  // Final counters with the sink held, so that record counts match the port exactly
  task automatic final_counters();
    cand_ready_pct = 0;
    repeat (20) @(posedge clk);
    take_snapshot(-1);
    $display("");
    $display("registers at the end (cycle %0d)", cycle);
    for (int i = 0; i < COUNTERS; i++)
      $display("  %s %12d", padded(counter_names[i]), snaps[-1].value[i]);
    if (snaps[-1].value[`IZS_CNT_DROPPED] != 0)
      missed($sformatf("CNT_DROPPED %0d over the run (target 0)", snaps[-1].value[`IZS_CNT_DROPPED]
             ));
    if (snaps[-1].value[`IZS_CNT_SHED] != 0)
      missed($sformatf("CNT_SHED %0d over the run (target 0)", snaps[-1].value[`IZS_CNT_SHED]));
    if (snaps[-1].value[`IZS_CNT_MISSING] != 0)
      fail($sformatf("CNT_MISSING %0d with every beam sent", snaps[-1].value[`IZS_CNT_MISSING]));
    if (snaps[-1].value[`IZS_CNT_CAND] != candidate_count)
      fail($sformatf(
           "CNT_CAND %0d, %0d candidate records at the port",
           snaps[-1].value[`IZS_CNT_CAND],
           candidate_count
           ));
    if (snaps[-1].value[`IZS_CNT_JOBS] != summary_count - shed_summaries)
      fail($sformatf(
           "CNT_JOBS %0d, %0d job summaries at the port",
           snaps[-1].value[`IZS_CNT_JOBS],
           summary_count - shed_summaries
           ));
    if (snaps[-1].value[`IZS_CNT_SHED] != shed_blocks)
      fail($sformatf(
           "CNT_SHED %0d, SHED summaries count %0d blocks",
           snaps[-1].value[`IZS_CNT_SHED],
           shed_blocks
           ));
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
    cand_ready_run = cand_ready_pct;
    if (active_beams < 1 || active_beams > MAX_BEAMS)
      $fatal(1, "ACTIVE_BEAMS %0d outside 1 to %0d", active_beams, MAX_BEAMS);
    if (pass_en == 0) $fatal(1, "PASS_EN enables no pass");
    if (frame_cycles < active_beams * BEATS + 64)
      $fatal(1, "FRAME_CYCLES %0d too short for %0d spectra", frame_cycles, active_beams);
    if (measured_first < 1)
      $fatal(1, "MEASURE_FIRST %0d: native block 0 is the warm-up", measured_first);

    // Enough frames to cover the measured blocks and their latency target
    frames_limit = longint'(measured_first + measured_blocks + 2) * BLOCK;
    void'($value$plusargs("FRAMES=%d", frames_limit));
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles))
      max_cycles = (frames_limit + 64) * frame_cycles;
    tlast_cycle = new[frames_limit];
    foreach (last_block[b, p]) last_block[b][p] = -1;

    make_tables();
    make_pulses(frames_limit, pulses_per_block);
    expect_measured_jobs();

    memory = new(axi, rif);
    memory.latency = 400;
    memory.jitter = 0;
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
    reg_write(`IZS_REG_PASS_EN, pass_en);
    reg_write(`IZS_REG_SNR_THR, 16'h0800);
    reg_write(`IZS_REG_MEM_BASE_LO, 0);
    reg_write(`IZS_REG_MEM_BASE_HI, 0);
    reg_write(`IZS_REG_CMD, `IZS_CMD_COMMIT);
    reg_write(`IZS_REG_CMD, `IZS_CMD_RUN);
    reg_read(`IZS_REG_STATUS, status);
    if (!status[0]) fail($sformatf("STATUS %h after RUN", status));
    $display("[%0d] RUN: %0d beams, passes %4b, %0d pulses, up to %0d frames, %0d measured jobs",
             cycle, active_beams, pass_en, pulses.size(), frames_limit, measured_total);
    $fflush();

    // Frames on their period, a counter snapshot at each native block start, progress lines
    stream_start = cycle + 16;
    if (hold_block >= 0 && hold_cycles > 0)
      hold_from = stream_start + longint'(hold_block) * BLOCK * frame_cycles;
    deadline = -1;
    for (longint frame = 0; frame < frames_limit; frame++) begin
      while (cycle < stream_start + frame * frame_cycles) @(posedge clk);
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
      send_frame(frame);
      frames_sent = frame + 1;
      if (frame % 64 == 63) begin
        $display(
            "[%0d] frame %0d, %0d records, %0d summaries, %0d measured jobs open, R %0d W %0d beats",
            cycle, frame + 1, record_count, summary_count, measured_open, r_beats, w_beats);
        $fflush();
      end

      // The measured blocks are sent: wait for their jobs, at most the latency target
      if (frame + 1 == longint'(measured_first + measured_blocks) * BLOCK)
        deadline = cycle + longint'(LATENCY_TARGET * BLOCK_CYCLES) + 1000;
      if (deadline >= 0 && measured_open == 0 && snaps.exists(measured_first + measured_blocks + 1))
        break;
      if (deadline >= 0 && cycle > deadline) break;
      if (cycle > max_cycles) begin
        fail($sformatf("watchdog: %0d cycles", max_cycles));
        break;
      end
    end
    $display("[%0d] streaming ends after %0d frames", cycle, frames_sent);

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
