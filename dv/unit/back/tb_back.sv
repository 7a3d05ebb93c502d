// Back-end testbench: jobs, carries and trial series in, events and carry writes checked.
`include "izs_defs.vh"

module tb_back;

  localparam MAX_BEAMS = 64;
  localparam LANES = 8;
  localparam Y_W = `IZS_L2_W + 5;

  `include "back_model.svh"

  // CLOCK AND RESET
  logic clk = 0;
  logic rst_n = 0;
  always #1 clk = !clk;

  // DUT SIGNALS
  logic [39:0] cfg_mem_base;

  logic jd_valid, jd_ready;
  logic [3:0] jd_tag;
  logic [5:0] jd_beam;
  logic [2:0] jd_pass;
  logic [31:0] jd_blk;
  logic [15:0] jd_snr_thr;
  logic [10:0] jd_live_count;
  logic jd_any_live;
  logic [7:0] jd_flags;
  logic [11:0] jd_vstart, jd_vend;
  logic [4:0] jd_first_tile;

  logic cr_valid, cr_ready;
  logic [3:0] cr_tag;
  logic [4:0] cr_tile, cr_trial;
  logic [2:0] cr_beat;
  logic [255:0] cr_data;
  logic cr_err, cr_cold;

  logic l2_valid, l2_ready;
  logic [3:0] l2_tag;
  logic [4:0] l2_tile;
  logic [1:0] l2_round;
  logic [9:0] l2_pos;
  logic l2_first, l2_last, l2_rd_err, l2_last_tile;
  logic [LANES*20-1:0] l2_data;

  logic dt_jd_valid, dt_jd_ready;
  logic [3:0] dt_jd_tag;
  logic [5:0] dt_jd_beam;
  logic [2:0] dt_jd_pass;
  logic [31:0] dt_jd_blk;
  logic [10:0] dt_jd_live_count;
  logic dt_jd_any_live;
  logic [7:0] dt_jd_flags;

  logic dt_valid, dt_ready;
  logic [3:0] dt_tag;
  logic [4:0] dt_tile;
  logic [1:0] dt_round;
  logic [9:0] dt_pos;
  logic dt_first, dt_last, dt_last_tile, dt_job_first, dt_rd_err, dt_cold;
  logic [15:0] dt_snr_thr;
  logic [LANES-1:0] dt_search;
  logic [LANES*Y_W-1:0] dt_y, dt_sigma;

  logic dt_cr_valid, dt_cr_ready;
  logic [2:0] dt_cr_lane;
  logic [1:0] dt_cr_beat;
  logic [255:0] dt_cr_data;

  logic dt_cw_valid, dt_cw_ready;
  logic [39:0] dt_cw_addr;
  logic [2:0] dt_cw_lane;
  logic [1:0] dt_cw_beat;
  logic [255:0] dt_cw_data;
  logic dt_cw_drop;
  logic dt_end_valid;
  logic dt_end_ready = 0;
  logic [3:0] dt_end_tag;

  logic cw_valid, cw_ready;
  logic [39:0] cw_addr;
  logic [2:0] cw_beat;
  logic [255:0] cw_data;
  logic cw_last;

  logic bx_jd_valid, bx_jd_ready;
  logic [3:0] bx_jd_tag;
  logic [5:0] bx_jd_beam;
  logic [2:0] bx_jd_pass;
  logic [31:0] bx_jd_blk;
  logic [10:0] bx_jd_live_count;
  logic bx_jd_any_live;
  logic [7:0] bx_jd_flags;

  logic bx_valid, bx_ready;
  logic [3:0] bx_tag;
  logic [4:0] bx_tile;
  logic [1:0] bx_round;
  logic [9:0] bx_pos;
  logic bx_first, bx_last, bx_last_tile, bx_job_first, bx_rd_err, bx_cold;
  logic [LANES-1:0] bx_event;
  logic [LANES*4-1:0] bx_width;
  logic [LANES*16-1:0] bx_snr;

  logic busy_back;

  logic kill_valid;
  logic [3:0] kill_tag;
  logic [5:0] kill_tiles;
  logic sh_valid;
  logic [5:0] sh_beam;
  logic [2:0] sh_pass;
  logic [31:0] sh_blk;
  logic jc_valid;
  logic [3:0] jc_tag;
  logic m_axis_cand_tvalid, m_axis_cand_tlast;
  logic m_axis_cand_tready = 1;
  logic [127:0] m_axis_cand_tdata;
  logic ev_cand, ev_storm, ev_job_done;

  // DUT
  izs_detrend #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_detrend (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mem_base(cfg_mem_base),
      .jd_valid(jd_valid),
      .jd_ready(jd_ready),
      .jd_tag(jd_tag),
      .jd_beam(jd_beam),
      .jd_pass(jd_pass),
      .jd_blk(jd_blk),
      .jd_snr_thr(jd_snr_thr),
      .jd_live_count(jd_live_count),
      .jd_any_live(jd_any_live),
      .jd_flags(jd_flags),
      .jd_vstart(jd_vstart),
      .jd_vend(jd_vend),
      .jd_first_tile(jd_first_tile),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_tiles(kill_tiles),
      .cr_valid(cr_valid),
      .cr_ready(cr_ready),
      .cr_tag(cr_tag),
      .cr_tile(cr_tile),
      .cr_trial(cr_trial),
      .cr_beat(cr_beat),
      .cr_data(cr_data),
      .cr_err(cr_err),
      .cr_cold(cr_cold),
      .l2_valid(l2_valid),
      .l2_ready(l2_ready),
      .l2_tag(l2_tag),
      .l2_tile(l2_tile),
      .l2_round(l2_round),
      .l2_pos(l2_pos),
      .l2_first(l2_first),
      .l2_last(l2_last),
      .l2_data(l2_data),
      .l2_rd_err(l2_rd_err),
      .l2_last_tile(l2_last_tile),
      .dt_jd_valid(dt_jd_valid),
      .dt_jd_ready(dt_jd_ready),
      .dt_jd_tag(dt_jd_tag),
      .dt_jd_beam(dt_jd_beam),
      .dt_jd_pass(dt_jd_pass),
      .dt_jd_blk(dt_jd_blk),
      .dt_jd_live_count(dt_jd_live_count),
      .dt_jd_any_live(dt_jd_any_live),
      .dt_jd_flags(dt_jd_flags),
      .dt_valid(dt_valid),
      .dt_ready(dt_ready),
      .dt_tag(dt_tag),
      .dt_tile(dt_tile),
      .dt_round(dt_round),
      .dt_pos(dt_pos),
      .dt_first(dt_first),
      .dt_last(dt_last),
      .dt_last_tile(dt_last_tile),
      .dt_job_first(dt_job_first),
      .dt_rd_err(dt_rd_err),
      .dt_cold(dt_cold),
      .dt_snr_thr(dt_snr_thr),
      .dt_search(dt_search),
      .dt_y(dt_y),
      .dt_sigma(dt_sigma),
      .dt_cr_valid(dt_cr_valid),
      .dt_cr_ready(dt_cr_ready),
      .dt_cr_lane(dt_cr_lane),
      .dt_cr_beat(dt_cr_beat),
      .dt_cr_data(dt_cr_data),
      .dt_cw_valid(dt_cw_valid),
      .dt_cw_ready(dt_cw_ready),
      .dt_cw_addr(dt_cw_addr),
      .dt_cw_lane(dt_cw_lane),
      .dt_cw_beat(dt_cw_beat),
      .dt_cw_data(dt_cw_data),
      .dt_cw_drop(dt_cw_drop),
      .dt_end_valid(dt_end_valid),
      .dt_end_ready(dt_end_ready),
      .dt_end_tag(dt_end_tag),
      .busy_back(busy_back)
  );

  izs_boxcar #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_boxcar (
      .clk(clk),
      .rst_n(rst_n),
      .dt_jd_valid(dt_jd_valid),
      .dt_jd_ready(dt_jd_ready),
      .dt_jd_tag(dt_jd_tag),
      .dt_jd_beam(dt_jd_beam),
      .dt_jd_pass(dt_jd_pass),
      .dt_jd_blk(dt_jd_blk),
      .dt_jd_live_count(dt_jd_live_count),
      .dt_jd_any_live(dt_jd_any_live),
      .dt_jd_flags(dt_jd_flags),
      .dt_valid(dt_valid),
      .dt_ready(dt_ready),
      .dt_tag(dt_tag),
      .dt_tile(dt_tile),
      .dt_round(dt_round),
      .dt_pos(dt_pos),
      .dt_first(dt_first),
      .dt_last(dt_last),
      .dt_last_tile(dt_last_tile),
      .dt_job_first(dt_job_first),
      .dt_rd_err(dt_rd_err),
      .dt_cold(dt_cold),
      .dt_snr_thr(dt_snr_thr),
      .dt_search(dt_search),
      .dt_y(dt_y),
      .dt_sigma(dt_sigma),
      .dt_cr_valid(dt_cr_valid),
      .dt_cr_ready(dt_cr_ready),
      .dt_cr_lane(dt_cr_lane),
      .dt_cr_beat(dt_cr_beat),
      .dt_cr_data(dt_cr_data),
      .dt_cw_valid(dt_cw_valid),
      .dt_cw_ready(dt_cw_ready),
      .dt_cw_addr(dt_cw_addr),
      .dt_cw_lane(dt_cw_lane),
      .dt_cw_beat(dt_cw_beat),
      .dt_cw_data(dt_cw_data),
      .dt_cw_drop(dt_cw_drop),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_addr(cw_addr),
      .cw_beat(cw_beat),
      .cw_data(cw_data),
      .cw_last(cw_last),
      .bx_jd_valid(bx_jd_valid),
      .bx_jd_ready(bx_jd_ready),
      .bx_jd_tag(bx_jd_tag),
      .bx_jd_beam(bx_jd_beam),
      .bx_jd_pass(bx_jd_pass),
      .bx_jd_blk(bx_jd_blk),
      .bx_jd_live_count(bx_jd_live_count),
      .bx_jd_any_live(bx_jd_any_live),
      .bx_jd_flags(bx_jd_flags),
      .bx_valid(bx_valid),
      .bx_ready(bx_ready),
      .bx_tag(bx_tag),
      .bx_tile(bx_tile),
      .bx_round(bx_round),
      .bx_pos(bx_pos),
      .bx_first(bx_first),
      .bx_last(bx_last),
      .bx_last_tile(bx_last_tile),
      .bx_job_first(bx_job_first),
      .bx_rd_err(bx_rd_err),
      .bx_cold(bx_cold),
      .bx_event(bx_event),
      .bx_width(bx_width),
      .bx_snr(bx_snr)
  );

  izs_cand #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_cand (
      .clk(clk),
      .rst_n(rst_n),
      .bx_jd_valid(bx_jd_valid),
      .bx_jd_ready(bx_jd_ready),
      .bx_jd_tag(bx_jd_tag),
      .bx_jd_beam(bx_jd_beam),
      .bx_jd_pass(bx_jd_pass),
      .bx_jd_blk(bx_jd_blk),
      .bx_jd_live_count(bx_jd_live_count),
      .bx_jd_any_live(bx_jd_any_live),
      .bx_jd_flags(bx_jd_flags),
      .bx_valid(bx_valid),
      .bx_ready(bx_ready),
      .bx_tag(bx_tag),
      .bx_tile(bx_tile),
      .bx_round(bx_round),
      .bx_pos(bx_pos),
      .bx_first(bx_first),
      .bx_last(bx_last),
      .bx_last_tile(bx_last_tile),
      .bx_job_first(bx_job_first),
      .bx_rd_err(bx_rd_err),
      .bx_cold(bx_cold),
      .bx_event(bx_event),
      .bx_width(bx_width),
      .bx_snr(bx_snr),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_tiles(kill_tiles),
      .sh_valid(sh_valid),
      .sh_beam(sh_beam),
      .sh_pass(sh_pass),
      .sh_blk(sh_blk),
      .jc_valid(jc_valid),
      .jc_tag(jc_tag),
      .m_axis_cand_tvalid(m_axis_cand_tvalid),
      .m_axis_cand_tready(m_axis_cand_tready),
      .m_axis_cand_tdata(m_axis_cand_tdata),
      .m_axis_cand_tlast(m_axis_cand_tlast),
      .ev_cand(ev_cand),
      .ev_storm(ev_storm),
      .ev_job_done(ev_job_done)
  );

  // TEST PLAN
  typedef struct {
    int tag;
    int beam;
    int pass;
    int blk;
    int thr;
    bit any_live;
    int vstart;
    int vend;
    int first_tile;
    int tiles;
    bit cold;
    int err_tile;
    int err_record;
    int flat;
    int kill_tiles;  // tiles sent before the job was killed, -1 for no kill
    int kill_after;  // tiles after which the kill is sent, -1 for a kill ahead of the descriptor
    bit full_rounds;  // rounds run to position 1023 although vend is below 2047
    int twin;  // earlier job whose series and threshold this one repeats, -1 for none
  } job_t;

  typedef struct {
    int tag;
    int tile;
    int round;
    int pos;
    bit first;
    bit last;
    bit last_tile;
    bit job_first;
    bit rd_err;
    bit cold;
    bit found[LANES];
    int width[LANES];
    int snr[LANES];
  } sample_t;

  typedef struct {
    int trial;
    int pos;
    int width;
    int amp;
  } pulse_t;

  job_t jobs[$];
  pulse_t pulses[int][$];  // by job index
  sample_t expected[$];
  trial_model trials[int];  // by (beam, pass, trial)
  logic [255:0] memory[longint];  // by record address times 8 plus beat
  int last_writer[longint];  // job that wrote a record, by address
  int stored[int];  // records written, by job
  int next_store[int];  // next trial index written, by job
  localparam MAX_JOBS = 64;
  bit store_done[MAX_JOBS];
  bit jc_seen[MAX_JOBS];
  bit kill_sent[MAX_JOBS];
  bit kill_requested[MAX_JOBS];
  longint kill_cycle[int];
  longint round_cycle[int][int];  // by job, then 4 * tile + round
  int errors = 0;
  int seed;
  int mode;
  int epoch = 0;
  bit early_go = 0;
  longint cycle = 0;
  int out_stall_pct;
  int rate_vend;  // valid end of the jobs of mode 8
  int tags;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int key(int beam, int pass, int trial);
    return (beam * 8 + pass) * 1024 + trial;
  endfunction

  function automatic longint record_addr(int beam, int pass, int trial);
    return carry_record_addr(longint'(cfg_mem_base), MAX_BEAMS, beam, pass, trial);
  endfunction

  // Last position of every drain round of a job.
  function automatic int round_last(int n);
    if (jobs[n].full_rounds || jobs[n].vend >= 2047) return 1023;
    return jobs[n].vend - 1024;
  endfunction

  function automatic bit twinned(int n);
    foreach (jobs[m]) if (jobs[m].twin == n) return 1;
    return 0;
  endfunction

  function automatic bit killed(int n);
    return jobs[n].kill_tiles >= 0;
  endfunction

  // Tiles that reach the back end.
  function automatic int tiles_sent(int n);
    if (!jobs[n].any_live) return 0;
    return killed(n) ? jobs[n].kill_tiles : jobs[n].tiles;
  endfunction

  // Latest earlier job of the same beam and pass that searched a trial, or -1.
  function automatic int prev_writer(int n, int trial);
    for (int m = n - 1; m >= 0; m--)
      if (jobs[m].beam == jobs[n].beam && jobs[m].pass == jobs[n].pass &&
          trial >= 32 * jobs[m].first_tile && trial < 32 * (jobs[m].first_tile + tiles_sent(m)))
        return m;
    return -1;
  endfunction

  // Gaussian-like noise from a sum of uniforms.
  function automatic int noise(int spread);
    int s = 0;
    for (int k = 0; k < 4; k++) s += $urandom_range(0, 2 * spread);
    return s / 2 - 2 * spread;
  endfunction

  // PLAN
  task automatic plan();
    job_t j;
    pulse_t p;
    int count;
    case (mode)
      1, 2: count = 4;
      3: count = 6;
      4: count = 9;
      5, 8: count = 8;
      10: count = 10;
      11: count = 24;
      default: count = 7;
    endcase
    tags = mode == 5 ? 3 : 16;
    for (int n = 0; n < count; n++) begin
      j.tag = n % tags;
      j.beam = 1 + (n % 2) * 4;
      j.pass = n % 2 == 0 ? 0 : 2;
      j.blk = 100 + n / 2;
      j.thr = 16'h0600 + $urandom_range(0, 16'h0400);
      j.any_live = 1;
      j.vstart = 0;
      j.vend = 2047;
      j.first_tile = j.pass == 0 ? 3 : 17;
      j.tiles = 1 + (n % 3 == 2);
      j.cold = n < 2;
      j.err_tile = -1;
      j.err_record = -1;
      j.flat = 0;
      j.kill_tiles = -1;
      j.kill_after = -1;
      j.full_rounds = 0;
      j.twin = -1;
      case (mode)
        0, 6, 9: begin
          if (n == 4) j.err_tile = j.first_tile;
          if (n == 5) j.err_record = 9;
          if (n == 3) j.vend = 1900;
          if (n == 2) j.vstart = 1100;
        end
        1: begin
          j.beam = 2;
          j.pass = 0;
          j.blk = 7 + n;
          j.cold = n == 0;
          j.thr = 16'h0180;
          j.tiles = 1 + n % 2;
        end
        2: begin
          j.flat = n < 2;
          j.any_live = n != 2;
          j.thr = 16'h0500;
        end
        3: begin
          if (n == 2) begin
            j.tiles = 3;
            j.kill_tiles = 2;
            j.kill_after = 1;
          end
        end
        4: begin
          j.beam = 3;
          j.pass = 1;
          j.blk = 40 + n;
          j.first_tile = 20;
          j.tiles = 1;
          j.cold = n == 0;
          j.thr = 16'h0800;
        end
        5: begin
          if (n == 2) begin
            j.tiles = 3;
            j.kill_tiles = 1;
          end
          if (n == 3) j.kill_tiles = 0;
          if (n == 5) j.any_live = 0;
        end
        8: begin
          j.beam = 4;
          j.pass = 0;
          j.blk = 10 + n;
          j.tiles = 2;
          j.cold = n == 0;
          j.flat = 2;
          j.thr = 16'h0800;
          j.vend = rate_vend;
        end
        10: begin
          // Passes 4 and 5 at high phases, block 0 of pass 5 with its negative sample index, and
          // the top carry records of a beam.
          int beams[10] = '{31, 63, 31, 63, 47, 0, 31, 63, 21, 5};
          int passes[10] = '{5, 4, 5, 4, 3, 0, 5, 4, 2, 1};
          int blocks[10] = '{0, 7, 1, 8, 5, 3, 2, 9, 11, 4};
          int first_tiles[10] = '{31, 16, 31, 16, 20, 0, 31, 16, 30, 17};
          int tile_counts[10] = '{1, 2, 1, 2, 1, 1, 1, 2, 2, 1};
          j.beam = beams[n];
          j.pass = passes[n];
          j.blk = blocks[n];
          j.first_tile = first_tiles[n];
          j.tiles = tile_counts[n];
          j.cold = prev_job_planned(j) < 0;
          if (n == 7) j.vend = 1800;
        end
        11: begin
          // Per valid end, a warm-up job on two beams of one phase, the short job on one beam and
          // its full-round twin on the other, then a warm job on both. Every second job repeats
          // the one before on the other beam.
          int ends[4] = '{1024, 1031, 1536, 2047};
          int passes[4] = '{5, 4, 0, 3};
          int beam_x[4] = '{31, 13, 2, 47};
          int beam_y[4] = '{63, 29, 3, 7};
          int first_tiles[4] = '{31, 16, 5, 24};
          int group = n / 6;
          int step = n % 6;
          j.pass = passes[group];
          j.beam = step % 2 == 0 ? beam_x[group] : beam_y[group];
          j.blk = 20 + step / 2;
          j.first_tile = first_tiles[group];
          j.tiles = 1;
          j.cold = step < 2;
          if (step / 2 == 1) j.vend = ends[group];
          j.full_rounds = step == 3;
          if (step % 2 == 1) begin
            j.twin = n - 1;
            j.thr = jobs[n-1].thr;
          end
        end
        default: begin
        end
      endcase
      // A job after a shed or skipped one starts cold.
      if (prev_job_planned(j) >= 0 && (jobs[prev_job_planned(j)].kill_tiles >= 0 ||
                                       !jobs[prev_job_planned(j)].any_live))
        j.cold = 1;
      jobs.push_back(j);
      if (mode == 4) begin
        p.trial = 32 * j.first_tile + 13;
        p.pos = 512;
        p.width = 1 << n;
        p.amp = int'(15.0 * 34.6 / $sqrt(real'(p.width)) + 0.5);
        pulses[n].push_back(p);
      end else if (mode == 11 && j.twin < 0) begin
        // Pulses up to the last valid position, where rounds end early.
        for (int k = 0; k < 8; k++) begin
          automatic int last = j.vend - 1024;
          p.trial = 32 * j.first_tile + $urandom_range(0, 31);
          p.pos = k < 5 ? last - $urandom_range(0, last < 24 ? last : 24) : $urandom_range(0, last);
          p.width = 1 << $urandom_range(0, k < 5 ? 3 : 8);
          p.amp = 60 + $urandom_range(0, 200);
          pulses[n].push_back(p);
        end
      end else if (j.flat == 0) begin
        for (int k = 0; k < (mode == 1 ? 40 : 6); k++) begin
          p.trial = 32 * j.first_tile + $urandom_range(0, 32 * j.tiles - 1);
          p.pos = $urandom_range(0, 1023);
          p.width = 1 << $urandom_range(0, 8);
          p.amp = mode == 1 ? 300 + $urandom_range(0, 500) : 40 + $urandom_range(0, 200);
          pulses[n].push_back(p);
        end
      end
    end
  endtask

  function automatic int prev_job_planned(job_t j);
    for (int m = jobs.size() - 1; m >= 0; m--)
      if (jobs[m].beam == j.beam && jobs[m].pass == j.pass) return m;
    return -1;
  endfunction

  // SERIES VALUE
  function automatic int series(int n, int trial, int pos);
    int v;
    if (jobs[n].flat == 1) return 5000;
    v = 5000 + noise(60);
    foreach (pulses[n][k]) begin
      automatic pulse_t p = pulses[n][k];
      automatic int dt = trial - p.trial;
      if (dt < 0) dt = -dt;
      if (dt <= 2 && pos >= p.pos && pos < p.pos + p.width) v += p.amp >> dt;
    end
    return v;
  endfunction

  // STIMULUS QUEUES
  // Generators fill these queues; clocked drivers empty them, reading each ready before the edge.
  typedef struct {
    int tag;
    int tile;
    int trial;
    int beat;
    logic [255:0] data;
    bit err;
    bit cold;
  } carry_item_t;

  typedef struct {
    bit kill;
    int job;
    int tag;
    int tile;
    int round;
    int pos;
    bit last;
    bit last_tile;
    bit rd_err;
    logic [LANES*20-1:0] data;
  } series_item_t;

  event_t job_events[int][int][$];  // job, trial
  int series_cache[int][int];  // job, 1,024 x trial + position
  bit job_cold[int];
  bit job_mem_err[int];

  int job_queue[$];
  int kill_queue[$];
  carry_item_t carry_queue[$];
  series_item_t series_queue[$];

  // The previous holder of a tag must have completed before the tag is sent again.
  function automatic bit tag_free(int n);
    for (int m = 0; m < n; m++) if (jobs[m].tag == jobs[n].tag && !jc_seen[m]) return 0;
    return 1;
  endfunction

  // Drivers ignore ready in reset; with early_go they load their first item in the last reset
  // cycle, so the first cycle after reset carries a transfer.
  wire drive_hold = !rst_n && !early_go;
  wire live_ready = rst_n;

  // JOB DRIVER
  always @(posedge clk) begin
    if (drive_hold) begin
      jd_valid <= 0;
    end else if (!jd_valid || (jd_ready && live_ready)) begin
      jd_valid <= 0;
      if (job_queue.size() != 0 && tag_free(job_queue[0])) begin
        automatic int n = job_queue[0];
        if (killed(n) && jobs[n].kill_after < 0 && !kill_sent[n]) begin
          if (!kill_requested[n]) kill_queue.push_back(n);
          kill_requested[n] = 1;
        end else if (mode == 8 || !rst_n || $urandom_range(0, 3) == 0) begin
          void'(job_queue.pop_front());
          jd_valid <= 1;
          jd_tag <= 4'(jobs[n].tag);
          jd_beam <= 6'(jobs[n].beam);
          jd_pass <= 3'(jobs[n].pass);
          jd_blk <= 32'(jobs[n].blk);
          jd_snr_thr <= 16'(jobs[n].thr);
          jd_live_count <= 11'd1000;
          jd_any_live <= jobs[n].any_live;
          jd_flags <= 8'h00;
          jd_vstart <= 12'(jobs[n].vstart);
          jd_vend <= 12'(jobs[n].vend);
          jd_first_tile <= 5'(jobs[n].first_tile);
        end
      end
    end
  end

  // KILL DRIVER
  int kill_job;

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_valid <= 0;
    end else begin
      kill_valid <= 0;
      if (kill_queue.size() != 0) begin
        automatic int n = kill_queue.pop_front();
        kill_valid <= 1;
        kill_tag <= 4'(jobs[n].tag);
        kill_tiles <= 6'(jobs[n].kill_tiles);
        kill_job <= n;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && kill_valid) begin
      kill_sent[kill_job] = 1;
      kill_cycle[kill_job] = cycle;
    end
  end

  // CARRY DRIVER
  always @(posedge clk) begin
    if (drive_hold) begin
      cr_valid <= 0;
    end else if (!cr_valid || (cr_ready && live_ready)) begin
      cr_valid <= 0;
      if (carry_queue.size() != 0 && (mode == 8 || !rst_n || $urandom_range(0, 2) != 0)) begin
        automatic carry_item_t c = carry_queue.pop_front();
        cr_valid <= 1;
        cr_tag <= 4'(c.tag);
        cr_tile <= 5'(c.tile);
        cr_trial <= 5'(c.trial);
        cr_beat <= 3'(c.beat);
        cr_data <= c.data;
        cr_err <= c.err;
        cr_cold <= c.cold;
      end
    end
  end

  // A record is read once the previous job of the beam and pass has written it.
  task automatic gen_carries(int my_epoch);
    foreach (jobs[n]) begin
      automatic job_t j = jobs[n];
      for (int t = 0; t < tiles_sent(n); t++) begin
        automatic int tile = j.first_tile + t;
        for (int r = 0; r < 32; r++) begin
          automatic int trial = 32 * tile + r;
          automatic longint addr = record_addr(j.beam, j.pass, trial);
          automatic bit cold;
          automatic int earlier = prev_writer(n, trial);
          if (!j.cold && earlier >= 0) begin
            while (!(last_writer.exists(addr) && last_writer[addr] == earlier)) begin
              @(posedge clk);
              if (epoch != my_epoch) return;
            end
          end
          cold = j.cold || !memory.exists(addr * 8) || r == j.err_record;
          for (int b = (cold ? 7 : 0); b < 8; b++) begin
            carry_item_t c;
            c.tag = j.tag;
            c.tile = tile;
            c.trial = r;
            c.beat = b;
            c.data = cold ? 256'd0 : memory[addr*8+b];
            c.err = r == j.err_record;
            c.cold = cold && r != j.err_record;
            carry_queue.push_back(c);
          end
        end
      end
    end
  endtask

  // SERIES DRIVER
  series_item_t l2_item;

  always @(posedge clk) begin
    if (rst_n && l2_valid && l2_ready && l2_item.last)
      round_cycle[l2_item.job][4*l2_item.tile+l2_item.round] = cycle;
    if (drive_hold) begin
      l2_valid <= 0;
    end else begin
      if (!l2_valid || (l2_ready && live_ready)) begin
        l2_valid <= 0;
        if (series_queue.size() != 0 && series_queue[0].kill) begin
          automatic series_item_t k = series_queue.pop_front();
          kill_queue.push_back(k.job);
        end else if (series_queue.size() != 0 && (mode == 8 || !rst_n || $urandom_range(0, 9) != 0)) begin
          automatic series_item_t b = series_queue.pop_front();
          l2_item <= b;
          l2_valid <= 1;
          l2_tag <= 4'(b.tag);
          l2_tile <= 5'(b.tile);
          l2_round <= 2'(b.round);
          l2_pos <= 10'(b.pos);
          l2_first <= b.pos == 0;
          l2_last <= b.last;
          l2_rd_err <= b.rd_err;
          l2_last_tile <= b.last_tile;
          l2_data <= b.data;
        end
      end
    end
  end

  // SERIES GENERATOR AND MODEL
  // Rounds that end early leave out the positions past the valid end, which the model still steps
  // through as unsearched samples, so its state runs on as for a whole round.
  task automatic gen_series(int my_epoch);
    foreach (jobs[n]) begin
      automatic job_t j = jobs[n];
      automatic int last = round_last(n);
      automatic bit keep = twinned(n);
      job_cold[n] = 0;
      job_mem_err[n] = 0;
      for (int t = 0; t < tiles_sent(n); t++) begin
        automatic int tile = j.first_tile + t;
        automatic bit err = tile == j.err_tile;
        if (t == j.kill_after) begin
          series_item_t k;
          k.kill = 1;
          k.job = n;
          series_queue.push_back(k);
        end
        for (int r = 0; r < 4; r++) begin
          automatic bit round_empty = 0;
          for (int l = 0; l < LANES; l++) begin
            automatic int trial = 32 * tile + 8 * r + l;
            automatic int k = key(j.beam, j.pass, trial);
            automatic bit fresh = !trials.exists(k);
            if (fresh) trials[k] = new();
            if (j.cold || fresh || 8 * r + l == j.err_record) trials[k].cold();
            if (trials[k].base.empty() && trials[k].scale.empty()) round_empty = 1;
          end
          while (series_queue.size() > 2048) begin
            @(posedge clk);
            if (epoch != my_epoch) return;
          end
          for (int pos = 0; pos < 1024; pos++) begin
            sample_t s;
            series_item_t b;
            s.tag = j.tag;
            s.tile = tile;
            s.round = r;
            s.pos = pos;
            s.first = pos == 0;
            s.last = pos == last;
            s.last_tile = t == j.tiles - 1;
            s.job_first = t == 0 && r == 0 && pos == 0;
            s.rd_err = err;
            s.cold = pos == 0 && round_empty && !err;
            b.kill = 0;
            b.job = n;
            b.tag = j.tag;
            b.tile = tile;
            b.round = r;
            b.pos = pos;
            b.last = pos == last;
            b.last_tile = t == j.tiles - 1;
            b.rd_err = err;
            for (int l = 0; l < LANES; l++) begin
              automatic int trial = 32 * tile + 8 * r + l;
              automatic int tau = 1024 + pos;
              automatic bit data = !err && tau - trial >= j.vstart && tau <= j.vend;
              automatic int x = j.twin >= 0 ? series_cache[j.twin][trial*1024+pos] :
                  series(n, trial, pos);
              bit searched, cold_used;
              int all_width[$], all_snr[$];
              if (keep) series_cache[n][trial*1024+pos] = x;
              b.data[l*20+:20] = 20'(x);
              trials[key(j.beam, j.pass, trial)].sample(data, x, pos, j.thr, searched, cold_used,
                                                       s.found[l], s.width[l], s.snr[l],
                                                       all_width, all_snr);
              s.cold |= cold_used;
              foreach (all_width[a]) begin
                event_t e;
                e.trial = trial;
                e.pos = pos;
                e.width = all_width[a];
                e.snr = all_snr[a];
                e.at_edge = 0;
                job_events[n][trial].push_back(e);
              end
            end
            if (pos > last) continue;
            expected.push_back(s);
            job_cold[n] |= s.cold;
            job_mem_err[n] |= err;
            series_queue.push_back(b);
          end
        end
      end
      if (tiles_sent(n) == j.kill_after) begin
        series_item_t k;
        k.kill = 1;
        k.job = n;
        series_queue.push_back(k);
      end
      expect_job(n);
    end
  endtask

  // EVENT MONITOR
  int samples_seen = 0;
  int events_seen = 0;
  longint first_take = -1;
  longint last_take = 0;

  always @(posedge clk) begin
    if (rst_n && l2_valid && l2_ready && first_take < 0 && l2_item.job == 1) first_take = cycle;
  end

  // JOB HAND-OVER
  // Descriptors taken while detrend still runs the job before, and the cycles without a series
  // beat taken between the last beat of one job and the first of the next.
  int early_descriptors = 0;
  int job_changes = 0;
  longint change_gaps = 0;
  longint change_gap_max = 0;
  longint last_series_take = -1;
  int last_series_job = -1;

  always @(posedge clk) begin
    if (rst_n && jd_valid && jd_ready && (u_detrend.job_active_reg || u_detrend.end_pend_reg)) begin
      early_descriptors++;
    end
    if (rst_n && l2_valid && l2_ready) begin
      if (last_series_job >= 0 && l2_item.job != last_series_job) begin
        job_changes++;
        change_gaps += cycle - last_series_take - 1;
        if (cycle - last_series_take - 1 > change_gap_max) begin
          change_gap_max = cycle - last_series_take - 1;
        end
      end
      last_series_take = cycle;
      last_series_job  = l2_item.job;
    end
  end

  always @(posedge clk) begin
    if (rst_n && bx_valid && bx_ready) begin
      sample_t s;
      last_take = cycle;
      if (expected.size() == 0) begin
        $error("unexpected sample");
        errors++;
      end else begin
        s = expected.pop_front();
        samples_seen++;
        if (bx_tag != 4'(s.tag) || bx_tile != 5'(s.tile) || bx_round != 2'(s.round) ||
            bx_pos != 10'(s.pos) || bx_first != s.first || bx_last != s.last ||
            bx_last_tile != s.last_tile || bx_job_first != s.job_first || bx_rd_err != s.rd_err) begin
          $error("sample control mismatch at tile %0d round %0d pos %0d (got %0d/%0d/%0d)", s.tile,
                 s.round, s.pos, bx_tile, bx_round, bx_pos);
          errors++;
        end
        if (bx_cold != s.cold) begin
          $error("cold flag mismatch at tile %0d round %0d pos %0d: got %0d", s.tile, s.round,
                 s.pos, bx_cold);
          errors++;
        end
        for (int l = 0; l < LANES; l++) begin
          if (bx_event[l] != s.found[l] ||
              (s.found[l] && (bx_width[l*4+:4] != 4'(s.width[l]) || bx_snr[l*16+:16] != 16'(s.snr[l])))) begin
            $error("event mismatch tile %0d round %0d pos %0d lane %0d: got %0d w%0d snr %0d, want %0d w%0d snr %0d",
                   s.tile, s.round, s.pos, l, bx_event[l], bx_width[l*4+:4], bx_snr[l*16+:16],
                   s.found[l], s.width[l], s.snr[l]);
            errors++;
          end
          if (s.found[l]) events_seen++;
        end
      end
    end
  end

  // CARRY WRITE MONITOR
  // A record belongs to the oldest job of its beam and pass that has not finished storing. A killed
  // job may write only rounds whose last sample went in before its kill.
  logic [255:0] record_beats[8];
  int record_beat = 0;
  int killed_writes = 0;

  always @(posedge clk) begin
    if (rst_n) cw_ready <= mode == 8 || $urandom_range(0, 3) != 0;
  end

  function automatic int carry_owner(longint addr, output int trial);
    foreach (jobs[m]) begin
      if (store_done[m] || tiles_sent(m) == 0) continue;
      for (int t = 32 * jobs[m].first_tile; t < 32 * (jobs[m].first_tile + tiles_sent(m)); t++) begin
        if (record_addr(jobs[m].beam, jobs[m].pass, t) == addr) begin
          trial = t;
          return m;
        end
      end
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      record_beat = 0;
    end else if (cw_valid && cw_ready) begin
      if (cw_beat != 3'(record_beat) || cw_last != (record_beat == 7)) begin
        $error("carry beat order: beat %0d last %0d at %0d", cw_beat, cw_last, record_beat);
        errors++;
      end
      record_beats[record_beat] = cw_data;
      record_beat = (record_beat + 1) % 8;
      if (cw_last) begin
        automatic int trial;
        automatic int m = carry_owner(longint'(cw_addr), trial);
        if (m < 0) begin
          $error("carry write to %h belongs to no job", cw_addr);
          errors++;
        end else begin
          automatic int index = trial - 32 * jobs[m].first_tile;
          automatic int round_key = 4 * (trial / 32) + (trial % 32) / 8;
          if (!next_store.exists(m)) next_store[m] = 0;
          if (index < next_store[m] || (index != next_store[m] && (!killed(m) || index % 8 != 0))) begin
            $error("carry write of job %0d trial %0d out of order", m, trial);
            errors++;
          end
          if (killed(m)) begin
            killed_writes++;
            if (!round_cycle.exists(m) || !round_cycle[m].exists(round_key) ||
                (kill_sent[m] && round_cycle[m][round_key] >= kill_cycle[m])) begin
              $error("carry write of killed job %0d trial %0d", m, trial);
              errors++;
            end
          end
          next_store[m] = index + 1;
          foreach (record_beats[b]) memory[longint'(cw_addr)*8+b] = record_beats[b];
          last_writer[longint'(cw_addr)] = m;
          if (!stored.exists(m)) stored[m] = 0;
          stored[m]++;
          if (!killed(m) && stored[m] == 32 * tiles_sent(m)) store_done[m] = 1;
        end
      end
    end
  end

  // JOB ENDS TO THE WRITER
  // Every job with live rows ends once, in job order, killed jobs included. A job that was not
  // killed ends only after the first beat of its last carry record has been taken.
  int end_index = 0;

  always @(posedge clk) begin
    if (rst_n) dt_end_ready <= mode == 8 || $urandom_range(0, 2) != 0;
  end

  always @(posedge clk) begin
    if (rst_n && dt_end_valid && dt_end_ready) begin
      while (end_index < jobs.size() && !jobs[end_index].any_live) end_index++;
      if (end_index >= jobs.size() || dt_end_tag != 4'(jobs[end_index].tag)) begin
        $error("job end of tag %0d out of order", dt_end_tag);
        errors++;
      end else begin
        automatic int m = end_index;
        automatic int due = 32 * tiles_sent(m);
        automatic int got = stored.exists(m) ? stored[m] : 0;
        if (!killed(m) && !(got == due || (got == due - 1 && record_beat != 0))) begin
          $error("job end of job %0d with %0d of %0d carry records begun", m,
                 got + int'(record_beat != 0), due);
          errors++;
        end
      end
      end_index++;
    end
  end

  // EXPECTED RECORDS
  typedef struct {
    logic [127:0] data;
    bit last;
    int job;
  } record_t;

  record_t records[$];
  logic [127:0] got_records[int][$];  // by job
  int jobs_summarized = 0;
  int storms_seen = 0;
  int capped_trials = 0;
  int cands_seen = 0;

  function automatic longint native(int beam, int pass, int blk, int pos);
    return native_sample(beam, pass, blk, pos);
  endfunction

  task automatic expect_job(int n);
    job_t j = jobs[n];
    event_t kept[int][$];
    event_t survivors[$];
    bit storm = 0;
    record_t r;
    int first_trial = 32 * j.first_tile;
    int last_trial = 32 * (j.first_tile + tiles_sent(n)) - 1;
    for (int t = first_trial; t <= last_trial; t++) begin
      event_t list[$];
      event_t none[$];
      if (job_events[n].exists(t)) begin
        bit capped = trial_peaks(job_events[n][t], list);
        storm |= capped;
        capped_trials += capped;
      end else begin
        void'(trial_peaks(none, list));
      end
      kept[t] = list;
    end
    for (int t = first_trial; t <= last_trial; t++) begin
      foreach (kept[t][a]) begin
        event_t e = kept[t][a];
        bit alive = 1;
        for (int u = t - 2; u <= t + 2; u++) begin
          if (u == t || !kept.exists(u)) continue;
          foreach (kept[u][b]) begin
            event_t f = kept[u][b];
            int w = 1 << e.width;
            if (f.pos - e.pos <= w && e.pos - f.pos <= w && beats(f, e)) alive = 0;
          end
        end
        if (alive) survivors.push_back(e);
      end
    end
    sort_beats(survivors);
    if (mode == 4) begin
      bit found = 0;
      foreach (survivors[k]) begin
        if (survivors[k].trial == 32 * j.first_tile + 13 && survivors[k].width == n &&
            survivors[k].pos == 512 + (1 << n) - 1) begin
          found = 1;
          $display("width %0d pulse: S/N %0.2f", 1 << n, real'(survivors[k].snr) / 256.0);
        end
      end
      if (!found) begin
        $error("width %0d pulse not found", 1 << n);
        errors++;
      end
    end
    if (killed(n)) return;
    if (survivors.size() > 32) storm = 1;
    while (survivors.size() > 32) void'(survivors.pop_back());
    foreach (survivors[k]) begin
      event_t e = survivors[k];
      r.data = '0;
      r.data[7] = e.at_edge;
      r.data[13:8] = 6'(j.beam);
      r.data[125:123] = 3'(j.pass);
      r.data[25:16] = 10'(e.trial);
      r.data[29:26] = 4'(e.width);
      r.data[79:32] = 48'(native(j.beam, j.pass, j.blk, e.pos - (1 << e.width) + 1));
      r.data[95:80] = 16'(e.snr);
      r.data[122:112] = 11'd1000;
      r.last = 0;
      r.job = n;
      records.push_back(r);
    end
    r.data = '0;
    r.data[0] = 1;
    r.data[1] = storm;
    r.data[3] = job_mem_err[n];
    r.data[4] = job_cold[n];
    r.data[13:8] = 6'(j.beam);
    r.data[125:123] = 3'(j.pass);
    r.data[31:16] = 16'(survivors.size());
    r.data[79:32] = 48'(native(j.beam, j.pass, j.blk, 0));
    r.data[111:80] = 32'(j.blk);
    r.data[122:112] = 11'd1000;
    r.last = 1;
    r.job = n;
    records.push_back(r);
  endtask

  // COMPLETIONS
  // Every job completes once, in job order: searched, skipped or killed.
  int jc_index = 0;

  always @(posedge clk) begin
    if (rst_n && jc_valid) begin
      if (jc_index >= jobs.size() || jc_tag != 4'(jobs[jc_index].tag)) begin
        $error("job completion tag %0d out of order", jc_tag);
        errors++;
      end else begin
        if (killed(jc_index) && !kill_sent[jc_index]) begin
          $error("killed job %0d completed before its kill", jc_index);
          errors++;
        end
        jc_seen[jc_index] = 1;
        if (killed(jc_index)) store_done[jc_index] = 1;
        if (!killed(jc_index) && jobs_summarized <= summaries_before(jc_index)) begin
          $error("job %0d completed before its summary", jc_index);
          errors++;
        end
      end
      jc_index++;
    end
  end

  function automatic int summaries_before(int n);
    int count = 0;
    for (int m = 0; m < n; m++) if (!killed(m)) count++;
    return count;
  endfunction

  // SHED MODEL
  int shed_blocks[int][$];  // by beam * 8 + pass
  int sheds_sent = 0;
  int shed_records = 0;
  int shed_records_pass5 = 0;

  function automatic bit sheds_pending();
    foreach (shed_blocks[k]) if (shed_blocks[k].size() != 0) return 1;
    return 0;
  endfunction

  // Mode 10 sheds blocks of passes 4 and 5, mostly of beams 31 and 63, block 0 among them.
  task automatic gen_sheds(int my_epoch);
    if (mode != 3 && mode != 10) return;
    for (int k = 0; k < 24; k++) begin
      automatic int beam = $urandom_range(0, MAX_BEAMS - 1);
      automatic int pass = $urandom_range(0, MODEL_PASSES - 1);
      automatic int blk = $urandom_range(0, 5000);
      if (mode == 10) begin
        pass = 4 + k % 2;
        if (k % 3 != 2) beam = k % 3 == 0 ? 31 : 63;
        if (k % 5 == 0) blk = 0;
      end
      repeat ($urandom_range(1, k % 4 == 0 ? 3 : 3000)) @(posedge clk);
      if (epoch != my_epoch) return;
      sh_valid <= 1;
      sh_beam <= 6'(beam);
      sh_pass <= 3'(pass);
      sh_blk <= 32'(blk);
      shed_blocks[beam*8+pass].push_back(blk);
      sheds_sent++;
      @(posedge clk);
      sh_valid <= 0;
    end
  endtask

  task automatic check_shed(logic [127:0] d);
    int k = int'(d[13:8]) * 8 + int'(d[125:123]);
    int count = int'(d[31:16]);
    shed_records++;
    if (int'(d[125:123]) == 5) shed_records_pass5++;
    if (!shed_blocks.exists(k) || shed_blocks[k].size() == 0 || count < 1 ||
        count > shed_blocks[k].size()) begin
      $error("shed summary for beam %0d pass %0d count %0d not expected", d[13:8], d[125:123],
             count);
      errors++;
      return;
    end
    if (d[111:80] != 32'(shed_blocks[k][0]) || d[7:0] != 8'h05 ||
        d[79:32] != 48'(native(int'(d[13:8]), int'(d[125:123]), shed_blocks[k][0], 0)) ||
        d[127:126] != 0 || d[122:112] != 0 || d[15:14] != 0) begin
      $error("shed summary fields wrong: %h (first block %0d)", d, shed_blocks[k][0]);
      errors++;
    end
    repeat (count) void'(shed_blocks[k].pop_front());
  endtask

  // RECORD MONITOR
  // Mode 2 stalls the output for 30,000 cycles and mode 7 for 100,000, many jobs long.
  function automatic bit long_stall();
    if (mode == 2) return $time > 40000 && $time < 100000;
    if (mode == 7) return cycle > 3000 && cycle < 103000;
    return 0;
  endfunction

  // Mode 9 enters a reset while a stalled record is on offer, and raises TREADY with it.
  bit reset_armed = 0;
  bit reset_fired = 0;

  always @(posedge clk) begin
    if (reset_armed && !reset_fired && rst_n && m_axis_cand_tvalid && !m_axis_cand_tready) begin
      m_axis_cand_tready <= 1;
      reset_fired <= 1;
    end else if (rst_n) begin
      m_axis_cand_tready <= $urandom_range(0, 99) >= out_stall_pct && !long_stall();
    end
  end

  // RESET MONITOR
  // Outgoing valids are low in every cycle with rst_n low, whatever the state.
  int reset_ready_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (m_axis_cand_tvalid !== 1'b0) begin
        $error("TVALID %b with rst_n low", m_axis_cand_tvalid);
        errors++;
      end
      if (jc_valid !== 1'b0 || cw_valid !== 1'b0) begin
        $error("jc_valid %b, cw_valid %b with rst_n low", jc_valid, cw_valid);
        errors++;
      end
      if (m_axis_cand_tready === 1'b1) reset_ready_cycles++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && m_axis_cand_tvalid && m_axis_cand_tready) begin
      record_t r;
      if (m_axis_cand_tdata[2]) begin
        check_shed(m_axis_cand_tdata);
      end else if (records.size() == 0) begin
        $error("unexpected record %h", m_axis_cand_tdata);
        errors++;
      end else begin
        r = records.pop_front();
        got_records[r.job].push_back(m_axis_cand_tdata);
        if (m_axis_cand_tdata !== r.data || m_axis_cand_tlast !== r.last) begin
          $error("record mismatch: got %h last %0d, want %h last %0d", m_axis_cand_tdata,
                 m_axis_cand_tlast, r.data, r.last);
          errors++;
        end
        if (r.last && r.data[1]) storms_seen++;
        if (r.last) jobs_summarized++;
        else cands_seen++;
      end
    end
  end

  // Candidate records by pass.
  int pass_cands[MODEL_PASSES];

  always @(posedge clk) begin
    if (rst_n && m_axis_cand_tvalid && m_axis_cand_tready && !m_axis_cand_tdata[0])
      pass_cands[m_axis_cand_tdata[125:123]]++;
  end

  // TWINS
  // A job and its twin differ in the beam and in how their rounds end, so their record groups
  // match apart from the beam field.
  task automatic check_twins();
    foreach (jobs[n]) begin
      automatic int m = jobs[n].twin;
      automatic int cands = 0;
      if (m < 0) continue;
      if (!got_records.exists(m) || !got_records.exists(n) ||
          got_records[m].size() != got_records[n].size()) begin
        $error("jobs %0d and %0d (twins): %0d and %0d records", m, n,
               got_records.exists(m) ? got_records[m].size() : 0,
               got_records.exists(n) ? got_records[n].size() : 0);
        errors++;
        continue;
      end
      foreach (got_records[n][k]) begin
        automatic logic [127:0] a = got_records[m][k];
        automatic logic [127:0] b = got_records[n][k];
        a[13:8] = '0;
        b[13:8] = '0;
        if (a !== b) begin
          $error("twin jobs %0d and %0d differ in record %0d: %h, %h", m, n, k, got_records[m][k],
                 got_records[n][k]);
          errors++;
        end
        if (!b[0]) cands++;
      end
      $display("twin jobs %0d and %0d (vend %0d, rounds to %0d and %0d): %0d candidates match", m,
               n, jobs[n].vend, round_last(m), round_last(n), cands);
    end
  endtask

  // Back pressure reached the input during the long stall.
  int input_stalled = 0;

  always @(posedge clk) begin
    if (rst_n && long_stall() && l2_valid && !l2_ready) input_stalled++;
  end

  function automatic bit all_stored();
    foreach (jobs[n]) begin
      if (tiles_sent(n) != 0 && !store_done[n]) return 0;
    end
    return 1;
  endfunction

  // RESET IN MID-TRAFFIC
  // Everything the testbench holds is dropped with the reset and planned again.
  task automatic restart();
    rst_n <= 0;
    repeat (2) @(posedge clk);
    epoch++;
    jobs.delete();
    pulses.delete();
    expected.delete();
    trials.delete();
    memory.delete();
    last_writer.delete();
    stored.delete();
    next_store.delete();
    store_done = '{default: 0};
    jc_seen = '{default: 0};
    kill_sent = '{default: 0};
    kill_requested = '{default: 0};
    kill_cycle.delete();
    round_cycle.delete();
    job_queue.delete();
    kill_queue.delete();
    carry_queue.delete();
    series_queue.delete();
    series_cache.delete();
    got_records.delete();
    records.delete();
    job_events.delete();
    job_cold.delete();
    job_mem_err.delete();
    shed_blocks.delete();
    jc_index = 0;
    end_index = 0;
    jobs_summarized = 0;
    samples_seen = 0;
    events_seen = 0;
    cands_seen = 0;
    storms_seen = 0;
    plan();
    start();
    early_go <= 1;
    @(posedge clk);
    rst_n <= 1;
    early_go <= 0;
    @(posedge clk);
  endtask

  task automatic start();
    automatic int my_epoch = epoch;
    foreach (jobs[n]) job_queue.push_back(n);
    fork
      gen_carries(my_epoch);
      gen_series(my_epoch);
      gen_sheds(my_epoch);
    join_none
  endtask

  // RUN
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MODE=%d", mode)) mode = 0;
    if (!$value$plusargs("VEND=%d", rate_vend)) rate_vend = 2047;
    void'($urandom(seed));
    out_stall_pct = mode == 8 || mode == 7 ? 0 : 30;
    sh_valid = 0;
    cfg_mem_base = {8'h12, 20'($urandom), 12'h000};
    plan();
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    start();
    if (mode == 9) begin
      repeat (2000 + $urandom_range(0, 6000)) @(posedge clk);
      reset_armed = 1;
      wait (reset_fired || cycle > 300000);
      if (!reset_fired) $fatal(1, "no stalled record offered before the reset");
      $display("reset with a record on offer at cycle %0d, %0d records", cycle,
               jobs_summarized + cands_seen);
      restart();
      if (reset_ready_cycles < 3) begin
        $error("TREADY high in %0d reset cycles only", reset_ready_cycles);
        errors++;
      end
    end
    if (mode == 6) begin
      repeat (9000 + $urandom_range(0, 3000)) @(posedge clk);
      $display("reset after %0d samples, %0d records", samples_seen, jobs_summarized + cands_seen);
      restart();
      if (!jd_valid || !l2_valid || !cr_valid) begin
        $error("no transfer offered in the first cycle after reset");
        errors++;
      end
    end
    fork
      begin
        while (!all_stored() || expected.size() != 0 || records.size() != 0 ||
               jc_index < jobs.size() || sheds_pending() || dt_end_valid)
          @(posedge clk);
      end
      begin
        repeat (mode == 7 ? 600000 : 400000) @(posedge clk);
        $display("detrend state %0d active %0d tag %0d, l2 %0d/%0d tag %0d, cr %0d/%0d, jd %0d/%0d",
                 u_detrend.state_reg, u_detrend.job_active_reg, u_detrend.job_tag_reg, l2_valid,
                 l2_ready, l2_tag, cr_valid, cr_ready, jd_valid, jd_ready);
        $fatal(1, "watchdog: %0d completions, %0d samples left, %0d records left", jc_index,
               expected.size(), records.size());
      end
    join_any
    repeat (10) @(posedge clk);
    begin
      automatic int live = 0;
      automatic int ends_due = 0;
      foreach (jobs[n]) if (jobs[n].any_live) live++;
      ends_due = end_index;
      while (ends_due < jobs.size() && !jobs[ends_due].any_live) ends_due++;
      if (ends_due != jobs.size()) begin
        $error("job ends reached job %0d of %0d (%0d with live rows)", end_index, jobs.size(),
               live);
        errors++;
      end
    end
    check_twins();
    if (mode == 10) begin
      foreach (pass_cands[p]) $display("pass %0d: %0d candidate records", p, pass_cands[p]);
      if (pass_cands[4] == 0 || pass_cands[5] == 0 || shed_records_pass5 == 0) begin
        $error("passes 4 and 5 left unexercised: %0d and %0d candidates, %0d pass-5 shed summaries",
               pass_cands[4], pass_cands[5], shed_records_pass5);
        errors++;
      end
    end
    if (mode == 7 && input_stalled == 0) begin
      $error("the output stall never reached the input");
      errors++;
    end
    if (mode == 8) begin
      automatic int rounds = 0;
      for (int n = 1; n < jobs.size(); n++) rounds += 4 * tiles_sent(n);
      $display("throughput: %0.1f cycles per round of %0d samples (%0d rounds)",
               real'(last_take - first_take) / real'(rounds), round_last(0) + 1, rounds);
      $display("hand-over: %0d descriptors taken while a job ran, %0d job changes in the series, %0.1f idle cycles each (at most %0d)",
               early_descriptors, job_changes,
               job_changes > 0 ? real'(change_gaps) / real'(job_changes) : 0.0, change_gap_max);
      if (early_descriptors == 0) begin
        $error("no descriptor was taken while a job ran");
        errors++;
      end
    end
    $display("mode %0d: samples %0d, events %0d, candidates %0d, jobs %0d, storms %0d, capped trials %0d, sheds %0d/%0d, killed writes %0d, errors %0d",
             mode, samples_seen, events_seen, cands_seen, jobs_summarized, storms_seen,
             capped_trials, shed_records, sheds_sent, killed_writes, errors);
    if (errors + izs_check_pkg::failures == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors and %0d assertion failures", errors, izs_check_pkg::failures);
    $finish;
  end

endmodule
