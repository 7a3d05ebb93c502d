// Job scheduler owning the block buffer rings, the job queue, tile dispatch and shedding.
`include "izs_defs.vh"

module izs_sched #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // CONTROL
    input  wire cfg_stop_req,
    input  wire ing_boundary,
    output wire st_drained,
    output wire st_stopping,
    output wire ev_stopped,
    output wire ev_shed,

    // BLOCK EVENTS
    input  wire                   wb_valid,
    output wire                   wb_ready,
    input  wire                   wb_kind,
    input  wire [`IZS_BEAM_W-1:0] wb_beam,
    input  wire [`IZS_PASS_W-1:0] wb_pass,
    input  wire [ `IZS_BLK_W-1:0] wb_blk,
    input  wire                   wb_start_valid,
    input  wire [ `IZS_POS_W-1:0] wb_start_pos,
    input  wire                   wb_start_cfg,
    input  wire [ `IZS_POS_W-1:0] wb_end_pos,
    input  wire [`IZS_LIVE_W-1:0] wb_live_count,
    input  wire                   wb_any_live,
    input  wire                   wb_wr_err,
    input  wire [ `IZS_SNR_W-1:0] wb_snr_thr,

    // CARRY FENCE
    input wire                  fence_valid,
    input wire [`IZS_TAG_W-1:0] fence_tag,
    input wire                  fence_err,

    // TILE COMMANDS
    output wire                   tc_valid,
    input  wire                   tc_ready,
    output wire [ `IZS_TAG_W-1:0] tc_tag,
    output wire [`IZS_BEAM_W-1:0] tc_beam,
    output wire [`IZS_PASS_W-1:0] tc_pass,
    output wire [ `IZS_BLK_W-1:0] tc_blk,
    output wire [            4:0] tc_tile,
    output wire [            1:0] tc_slot_prev,
    output wire [            1:0] tc_slot_cur,
    output wire [`IZS_TPOS_W-1:0] tc_vstart,
    output wire [`IZS_TPOS_W-1:0] tc_vend,
    output wire                   tc_last_tile,
    output wire                   tc_cold,

    // FILL STATUS
    input wire                  rf_valid,
    input wire [`IZS_TAG_W-1:0] rf_tag,
    input wire                  rf_last_tile,

    // JOB DESCRIPTORS
    output wire                   jd_valid,
    input  wire                   jd_ready,
    output wire [ `IZS_TAG_W-1:0] jd_tag,
    output wire [`IZS_BEAM_W-1:0] jd_beam,
    output wire [`IZS_PASS_W-1:0] jd_pass,
    output wire [ `IZS_BLK_W-1:0] jd_blk,
    output wire [ `IZS_SNR_W-1:0] jd_snr_thr,
    output wire [`IZS_LIVE_W-1:0] jd_live_count,
    output wire                   jd_any_live,
    output wire [            7:0] jd_flags,
    output wire [`IZS_TPOS_W-1:0] jd_vstart,
    output wire [`IZS_TPOS_W-1:0] jd_vend,
    output wire [            4:0] jd_first_tile,
    input  wire                   jc_valid,
    input  wire [ `IZS_TAG_W-1:0] jc_tag,

    // SHED NOTICES
    output wire                   sh_valid,
    output wire [`IZS_BEAM_W-1:0] sh_beam,
    output wire [`IZS_PASS_W-1:0] sh_pass,
    output wire [ `IZS_BLK_W-1:0] sh_blk,
    output wire                   kill_valid,
    output wire [ `IZS_TAG_W-1:0] kill_tag,
    output wire [            5:0] kill_tiles,

    // HARD SHED TO THE FETCHER
    output wire [(1<<`IZS_TAG_W)-1:0] hk_mask,
    output wire [(1<<`IZS_TAG_W)-1:0] cold_mask,
    output wire [(1<<`IZS_TAG_W)-1:0] wait_mask,

    // UNIT STATUS
    input wire ing_idle,
    input wire scr_idle,
    input wire t1_idle,
    input wire wd_idle,
    input wire rd_idle,
    input wire t2_idle,
    input wire dt_idle,
    input wire bx_idle,
    input wire cd_idle
);

  localparam BEAM_W = `IZS_BEAM_W;
  localparam BLK_W = `IZS_BLK_W;
  localparam POS_W = `IZS_POS_W;
  localparam TPOS_W = `IZS_TPOS_W;
  localparam SNR_W = `IZS_SNR_W;
  localparam LIVE_W = `IZS_LIVE_W;
  localparam TAG_W = `IZS_TAG_W;
  localparam PASS_W = `IZS_PASS_W;
  localparam PASSES = `IZS_PASSES;
  localparam TAGS = 16;
  localparam TILE_CNT_W = 6;
  localparam BW = $clog2(MAX_BEAMS);
  localparam STREAMS = MAX_BEAMS * `IZS_PASS_ROWS;
  localparam SP_W = $clog2(STREAMS);
  localparam JS_W = SP_W + 2;
  localparam REL_DEPTH = MAX_BEAMS * PASSES * 4;  // one entry per job slot of a used pass
  localparam REL_LEVEL_W = $clog2(REL_DEPTH + 1);
  localparam SH_DEPTH = 4;
  localparam OPEN_W = 8;
  localparam integer DEC_TILE_LOW_INT = `IZS_DEC_TILE_LOW;
  localparam [4:0] DEC_TILE_LOW = DEC_TILE_LOW_INT[4:0];

  // RELEASE RECORD
  // {beam, pass, blk, vstart, vend, mem_err, partial, cfg_edge, fresh, snr_thr, live, any_live}
  localparam REL_W = BEAM_W + PASS_W + BLK_W + 2 * TPOS_W + 4 + SNR_W + LIVE_W + 1;

  // SHED NOTICE
  // {beam, pass, blk}
  localparam SH_W = BEAM_W + PASS_W + BLK_W;

  // STREAM HISTORY
  reg [STREAMS-1:0] cold_next_reg;
  reg [STREAMS-1:0] prev_known_reg;
  reg [1:0] prev_blk_reg[0:STREAMS-1];
  reg [STREAMS-1:0] prev_start_reg;
  // The data start of each stream's last done block, one word per beam with a slice per pass,
  // so that the array holds the streams that exist (MAX_BEAMS x PASSES x POS_W bits, 3,840 at
  // 64 beams) and stays in flops under the RAM limit of 4,096 bits.
  reg [PASSES*POS_W-1:0] prev_start_pos_reg[0:MAX_BEAMS-1];
  reg [STREAMS-1:0] prev_start_cfg_reg;
  reg [STREAMS-1:0] prev_wr_err_reg;

  // TAG STATE
  reg [TAGS-1:0] tag_busy_reg;  // started and its job end not yet seen
  reg [TAGS-1:0] tag_run_reg;  // holding its buffers, tiles still to fill
  reg [TAGS-1:0] tag_killed_reg;
  reg [TAGS-1:0] kill_pend_reg;
  reg [TAGS-1:0] owed_reg;  // fence event still to come
  reg [JS_W-1:0] tag_job_reg[0:TAGS-1];
  reg [1:0] tag_gen_reg[0:TAGS-1];
  reg [TILE_CNT_W-1:0] tag_sent_reg[0:TAGS-1];  // tile commands accepted

  // EVENT DECODE
  wire [SP_W-1:0] wb_sp = `IZS_STREAM(wb_beam[BW-1:0], wb_pass);
  wire [PASS_W-1:0] wb_pass_slice = wb_pass < PASSES ? wb_pass : {PASS_W{1'b0}};
  wire [PASSES*POS_W-1:0] prev_start_word = prev_start_pos_reg[wb_beam[BW-1:0]];
  wire [PASSES*POS_W-1:0] prev_start_shift = prev_start_word >> (wb_pass_slice * POS_W);
  wire unused_prev_start_shift = ^{1'b0, prev_start_shift[PASSES*POS_W-1:POS_W]};
  wire [PASSES*POS_W-1:0] prev_start_mask =
      {{(PASSES-1)*POS_W{1'b0}}, {POS_W{1'b1}}} << (wb_pass_slice * POS_W);
  wire [PASSES*POS_W-1:0] prev_start_put =
      {{(PASSES-1)*POS_W{1'b0}}, wb_start_pos} << (wb_pass_slice * POS_W);
  wire [PASSES*POS_W-1:0] prev_start_next = (prev_start_word & ~prev_start_mask) | prev_start_put;
  wire [1:0] wb_slot = wb_blk[1:0];
  wire [BLK_W-1:0] old_cur_blk = wb_blk - 32'd4;  // job reading this slot as its own block
  wire [BLK_W-1:0] old_prev_blk = wb_blk - 32'd3;  // job reading this slot as its overlap
  wire [JS_W-1:0] old_cur_job = {wb_sp, wb_slot};
  wire [JS_W-1:0] old_prev_job = {wb_sp, wb_slot + 2'd1};

  wire unused_wb_beam = ^{1'b0, wb_beam};

  // release fields of a DONE event
  wire prev_is_last = prev_known_reg[wb_sp] && prev_blk_reg[wb_sp] == wb_blk[1:0] - 2'd1;
  wire start_here = wb_start_valid;
  wire start_before = !start_here && prev_is_last && prev_start_reg[wb_sp];
  wire no_prev = !start_here && !prev_is_last;
  wire [TPOS_W-1:0] rel_vstart = start_here ? {2'b01, wb_start_pos} :
                                 start_before ? {2'b00, prev_start_shift[POS_W-1:0]} :
                                 no_prev ? 12'd1024 : 12'd0;
  wire rel_cfg_start = start_here ? wb_start_cfg : start_before && prev_start_cfg_reg[wb_sp];
  wire [TPOS_W-1:0] rel_vend = {2'b01, wb_end_pos};
  wire rel_mem_err = wb_wr_err || (prev_is_last && prev_wr_err_reg[wb_sp]);
  wire rel_partial = (rel_vstart != 12'd0 && !rel_cfg_start) || wb_end_pos != {POS_W{1'b1}};
  wire rel_cfg_edge = rel_vstart != 12'd0 && rel_cfg_start;
  wire [REL_W-1:0] rel_word = {
    wb_beam,
    wb_pass,
    wb_blk,
    rel_vstart,
    rel_vend,
    rel_mem_err,
    rel_partial,
    rel_cfg_edge,
    start_here,
    wb_snr_thr,
    wb_live_count,
    wb_any_live
  };

  // EVENT STAGE
  // An OPEN that finds both older jobs of its slot alive takes a second cycle for the second
  // notice, because the notice queue takes one entry per cycle.
  reg open_second_reg;
  reg [SH_W-1:0] open_second_word_reg;
  wire rel_ready;
  wire [2:0] sh_level;
  wire sh_room = sh_level <= SH_DEPTH - 2;
  wire ev_take = wb_valid && !open_second_reg && sh_room;
  wire take_open = ev_take && wb_kind == `IZS_WB_OPEN;
  wire take_done = ev_take && wb_kind == `IZS_WB_DONE;
  wire rel_lost;
  wire rel_push = take_done && rel_ready && !rel_lost;
  wire rel_shed = take_done && (!rel_ready || rel_lost);
  wire shed_cur;
  wire shed_prev;

  assign wb_ready = !open_second_reg && sh_room && rst_n;

  // running jobs among the hard shed targets
  reg kill_cur_hit;
  reg [TAG_W-1:0] kill_cur_tag;
  reg kill_prev_hit;
  reg [TAG_W-1:0] kill_prev_tag;
  integer t;

  always @* begin
    kill_cur_hit  = 1'b0;
    kill_cur_tag  = {TAG_W{1'b0}};
    kill_prev_hit = 1'b0;
    kill_prev_tag = {TAG_W{1'b0}};
    for (t = 0; t < TAGS; t = t + 1) begin
      if (tag_run_reg[t] && tag_job_reg[t] == old_cur_job &&
          tag_gen_reg[t] == old_cur_blk[3:2]) begin
        kill_cur_hit = 1'b1;
        kill_cur_tag = t[TAG_W-1:0];
      end
      if (tag_run_reg[t] && tag_job_reg[t] == old_prev_job &&
          tag_gen_reg[t] == old_prev_blk[3:2]) begin
        kill_prev_hit = 1'b1;
        kill_prev_tag = t[TAG_W-1:0];
      end
    end
  end

  wire open_shed_any = take_open && (shed_cur || shed_prev);
  wire kill_cur_now = take_open && shed_cur && kill_cur_hit;
  wire kill_prev_now = take_open && shed_prev && kill_prev_hit;
  reg [TAGS-1:0] kill_now_mask;

  always @* begin
    kill_now_mask = {TAGS{1'b0}};
    if (kill_cur_now) begin
      kill_now_mask[kill_cur_tag] = 1'b1;
    end
    if (kill_prev_now) begin
      kill_now_mask[kill_prev_tag] = 1'b1;
    end
  end

  // started successor of the latest shed job
  wire [3:0] succ_blk = shed_prev ? wb_blk[3:0] - 4'd2 : wb_blk[3:0] - 4'd3;
  wire [JS_W-1:0] succ_job = {wb_sp, succ_blk[1:0]};
  reg succ_hit;
  reg [TAG_W-1:0] succ_tag;

  always @* begin
    succ_hit = 1'b0;
    succ_tag = {TAG_W{1'b0}};
    for (t = 0; t < TAGS; t = t + 1) begin
      if (tag_run_reg[t] && tag_job_reg[t] == succ_job && tag_gen_reg[t] == succ_blk[3:2]) begin
        succ_hit = 1'b1;
        succ_tag = t[TAG_W-1:0];
      end
    end
  end

  wire succ_late_cold = open_shed_any && (kill_cur_now || kill_prev_now) && succ_hit;

  // REOPENED OVERLAPS
  // The writer may open block m + 3 while block m is still open, which takes the buffer that
  // job m would read as its overlap. The buffer of block m is marked, and its release becomes
  // a shed, because no hard shed can reach a job that is not yet released.
  reg [STREAMS*4-1:0] overlap_lost_reg;
  wire [JS_W-1:0] wb_buffer = {wb_sp, wb_slot};

  // REOPENED BUFFERS
  // The writer may also open block m + 4 before the last write response of block m, so every
  // buffer keeps bits 3:2 of the block last opened in it. A DONE that does not match them is
  // shed. The writer cannot hold 16 undone blocks of one stream, so two bits are enough.
  reg [1:0] opened_gen_reg[0:STREAMS*4-1];
  wire rel_reopened = opened_gen_reg[wb_buffer] != wb_blk[3:2];
  integer b;

  assign rel_lost = overlap_lost_reg[wb_buffer] || rel_reopened;

  always @(posedge clk) begin
    if (!rst_n) begin
      overlap_lost_reg <= {(STREAMS * 4) {1'b0}};
      for (b = 0; b < STREAMS * 4; b = b + 1) begin
        opened_gen_reg[b] <= 2'd0;
      end
    end else if (take_open) begin
      overlap_lost_reg[wb_buffer] <= 1'b0;
      overlap_lost_reg[old_prev_job] <= 1'b1;
      opened_gen_reg[wb_buffer] <= wb_blk[3:2];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_second_reg <= 1'b0;
    end else begin
      open_second_reg <= take_open && shed_cur && shed_prev;
    end
    open_second_word_reg <= {wb_beam, wb_pass, old_prev_blk};
  end

  // JOB SLOTS AND SOFT SHED
  reg stopping_reg;
  wire walk_quiet = !ev_take && !open_second_reg;
  wire walk_hold;
  wire walk_shed;
  wire [SP_W-1:0] walk_sp;
  wire [BW-1:0] walk_beam;
  wire [PASS_W-1:0] walk_pass;
  wire [BLK_W-1:0] walk_blk;
  wire [JS_W-1:0] head_job;
  wire [1:0] head_gen;
  wire head_queued;
  wire start_job;
  wire start_skip;
  wire [JS_W-1:0] rf_job = tag_job_reg[rf_tag];
  wire [JS_W-1:0] jc_job = tag_job_reg[jc_tag];
  wire rf_fills = rf_valid && rf_last_tile && tag_run_reg[rf_tag];
  wire jc_ends = jc_valid && !tag_killed_reg[jc_tag];

  izs_sched_ring #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_ring (
      .clk(clk),
      .rst_n(rst_n),
      .ing_boundary(ing_boundary),
      .walk_enable(!stopping_reg),
      .quiet(walk_quiet),
      .ev_open(take_open),
      .ev_release(rel_push),
      .ev_sp(wb_sp),
      .ev_blk(wb_blk),
      .shed_cur(shed_cur),
      .shed_prev(shed_prev),
      .head_job(head_job),
      .head_gen(head_gen),
      .head_queued(head_queued),
      .start_job(start_job),
      .start_skip(start_skip),
      .fill_valid(rf_fills),
      .fill_job(rf_job),
      .fill_gen(tag_gen_reg[rf_tag]),
      .end_valid(jc_ends),
      .end_job(jc_job),
      .end_gen(tag_gen_reg[jc_tag]),
      .walk_hold(walk_hold),
      .walk_shed(walk_shed),
      .walk_sp(walk_sp),
      .walk_beam(walk_beam),
      .walk_pass(walk_pass),
      .walk_blk(walk_blk)
  );

  // SHED NOTICE QUEUE
  wire [BEAM_W-1:0] walk_beam_full;

  generate
    if (BW < BEAM_W) begin : g_beam_pad
      assign walk_beam_full = {{(BEAM_W - BW) {1'b0}}, walk_beam};
    end else begin : g_beam_full
      assign walk_beam_full = walk_beam;
    end
  endgenerate

  reg sh_push;
  reg [SH_W-1:0] sh_word;
  wire sh_q_valid;
  wire [SH_W-1:0] sh_q_data;
  wire sh_q_ready;

  always @* begin
    sh_push = 1'b1;
    if (open_second_reg) begin
      sh_word = open_second_word_reg;
    end else if (open_shed_any) begin
      sh_word = {wb_beam, wb_pass, shed_cur ? old_cur_blk : old_prev_blk};
    end else if (rel_shed) begin
      sh_word = {wb_beam, wb_pass, wb_blk};
    end else begin
      sh_push = walk_shed;
      sh_word = {walk_beam_full, walk_pass, walk_blk};
    end
  end

  izs_fifo #(
      .WIDTH(SH_W),
      .DEPTH(SH_DEPTH)
  ) u_sh_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(sh_push),
      .s_ready(sh_q_ready),
      .s_data(sh_word),
      .m_valid(sh_q_valid),
      .m_ready(1'b1),
      .m_data(sh_q_data),
      .level(sh_level)
  );

  wire unused_sh = sh_q_ready;

  assign sh_valid = sh_q_valid && rst_n;
  assign sh_beam  = sh_q_data[SH_W-1-:BEAM_W];
  assign sh_pass  = sh_q_data[BLK_W+PASS_W-1:BLK_W];
  assign sh_blk   = sh_q_data[BLK_W-1:0];
  assign ev_shed  = sh_valid;

  // RELEASE QUEUE
  wire rel_valid;
  wire drop_stale;
  wire [REL_LEVEL_W-1:0] rel_level;
  wire [REL_W-1:0] rel_head;

  izs_fifo_ram #(
      .WIDTH(REL_W),
      .DEPTH(REL_DEPTH)
  ) u_rel_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(rel_push),
      .s_ready(rel_ready),
      .s_data(rel_word),
      .m_valid(rel_valid),
      .m_ready(start_job || drop_stale),
      .m_data(rel_head),
      .level(rel_level)
  );

  wire rel_empty = rel_level == {REL_LEVEL_W{1'b0}};

  wire [BEAM_W-1:0] head_beam = rel_head[REL_W-1-:BEAM_W];
  wire [PASS_W-1:0] head_pass = rel_head[REL_W-BEAM_W-1-:PASS_W];
  wire [BLK_W-1:0] head_blk = rel_head[REL_W-BEAM_W-PASS_W-1-:BLK_W];
  wire [TPOS_W-1:0] head_vstart = rel_head[REL_W-BEAM_W-PASS_W-BLK_W-1-:TPOS_W];
  wire [TPOS_W-1:0] head_vend = rel_head[REL_W-BEAM_W-PASS_W-BLK_W-TPOS_W-1-:TPOS_W];
  wire head_mem_err = rel_head[SNR_W+LIVE_W+4];
  wire head_partial = rel_head[SNR_W+LIVE_W+3];
  wire head_cfg_edge = rel_head[SNR_W+LIVE_W+2];
  wire head_fresh = rel_head[SNR_W+LIVE_W+1];
  wire [SNR_W-1:0] head_snr = rel_head[SNR_W+LIVE_W:LIVE_W+1];
  wire [LIVE_W-1:0] head_live = rel_head[LIVE_W:1];
  wire head_any_live = rel_head[0];
  wire [SP_W-1:0] head_sp = `IZS_STREAM(head_beam[BW-1:0], head_pass);
  wire head_cold = cold_next_reg[head_sp] || head_fresh;
  wire [4:0] head_first_tile = head_pass == {PASS_W{1'b0}} ? 5'd0 : DEC_TILE_LOW;

  assign head_job = {head_sp, head_blk[1:0]};
  assign head_gen = head_blk[3:2];

  // DISPATCH
  // A job starts by offering its descriptor, and its tiles follow once the descriptor is taken.
  // A skipped job offers its descriptor only.
  reg jd_valid_reg;
  reg tc_valid_reg;
  reg [TAG_W-1:0] next_tag_reg;
  reg [TAG_W-1:0] cur_tag_reg;
  reg [BEAM_W-1:0] cur_beam_reg;
  reg [PASS_W-1:0] cur_pass_reg;
  reg [BLK_W-1:0] cur_blk_reg;
  reg [4:0] cur_tile_reg;
  reg [TPOS_W-1:0] cur_vstart_reg;
  reg [TPOS_W-1:0] cur_vend_reg;
  reg cur_cold_reg;
  reg cur_any_live_reg;
  reg [SNR_W-1:0] cur_snr_reg;
  reg [LIVE_W-1:0] cur_live_reg;
  reg [7:0] cur_flags_reg;
  reg [4:0] cur_first_tile_reg;

  assign drop_stale = !jd_valid_reg && !tc_valid_reg && rel_valid && !head_queued;
  wire cur_killed = tag_killed_reg[cur_tag_reg] || kill_now_mask[cur_tag_reg];
  wire jd_taken = jd_valid_reg && jd_ready;
  wire tile_sent = tc_valid_reg && tc_ready;
  wire job_sent = tile_sent && (cur_tile_reg == 5'd31 || cur_killed);

  assign start_job = !jd_valid_reg && !tc_valid_reg && rel_valid && head_queued &&
                     !tag_busy_reg[next_tag_reg] && !owed_reg[next_tag_reg] && !walk_hold &&
                     !ev_take && !open_second_reg && !fence_valid;
  assign start_skip = !head_any_live;

  reg [7:0] head_flags;
  always @* begin
    head_flags = 8'd0;
    head_flags[`IZS_FLAG_MEM_ERR] = head_mem_err;
    head_flags[`IZS_FLAG_COLD] = head_cold && head_any_live;
    head_flags[`IZS_FLAG_PARTIAL] = head_partial;
    head_flags[`IZS_FLAG_CFG_EDGE] = head_cfg_edge;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      jd_valid_reg <= 1'b0;
      tc_valid_reg <= 1'b0;
      next_tag_reg <= {TAG_W{1'b0}};
    end else begin
      if (start_job) begin
        jd_valid_reg <= 1'b1;
        next_tag_reg <= next_tag_reg + 1'b1;
      end else if (jd_taken) begin
        jd_valid_reg <= 1'b0;
        tc_valid_reg <= cur_any_live_reg && !cur_killed;
      end else if (job_sent) begin
        tc_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start_job) begin
      cur_tag_reg <= next_tag_reg;
      cur_beam_reg <= head_beam;
      cur_pass_reg <= head_pass;
      cur_blk_reg <= head_blk;
      cur_tile_reg <= head_first_tile;
      cur_first_tile_reg <= head_first_tile;
      cur_vstart_reg <= head_vstart;
      cur_vend_reg <= head_vend;
      cur_cold_reg <= head_cold;
      cur_any_live_reg <= head_any_live;
      cur_snr_reg <= head_snr;
      cur_live_reg <= head_live;
      cur_flags_reg <= head_flags;
    end else if (tile_sent) begin
      cur_tile_reg <= cur_tile_reg + 1'b1;
    end
  end

  // TILE COMMANDS
  assign tc_valid = tc_valid_reg && rst_n;
  assign tc_tag = cur_tag_reg;
  assign tc_beam = cur_beam_reg;
  assign tc_pass = cur_pass_reg;
  assign tc_blk = cur_blk_reg;
  assign tc_tile = cur_tile_reg;
  assign tc_slot_prev = cur_blk_reg[1:0] - 2'd1;
  assign tc_slot_cur = cur_blk_reg[1:0];
  assign tc_vstart = cur_vstart_reg;
  assign tc_vend = cur_vend_reg;
  assign tc_last_tile = cur_tile_reg == 5'd31;
  assign tc_cold = cur_cold_reg;

  // JOB DESCRIPTORS
  assign jd_valid = jd_valid_reg && rst_n;
  assign jd_tag = cur_tag_reg;
  assign jd_beam = cur_beam_reg;
  assign jd_pass = cur_pass_reg;
  assign jd_blk = cur_blk_reg;
  assign jd_snr_thr = cur_snr_reg;
  assign jd_live_count = cur_live_reg;
  assign jd_any_live = cur_any_live_reg;
  assign jd_flags = cur_flags_reg;
  assign jd_vstart = cur_vstart_reg;
  assign jd_vend = cur_vend_reg;
  assign jd_first_tile = cur_first_tile_reg;

  // TAGS
  // A tag is reused only after its job end, which the back end sends for killed jobs too.
  reg [TAGS-1:0] tag_start_mask;
  reg [TAGS-1:0] tag_end_mask;
  reg [TAGS-1:0] tag_fill_mask;
  integer g;

  always @* begin
    tag_start_mask = {TAGS{1'b0}};
    tag_end_mask   = {TAGS{1'b0}};
    tag_fill_mask  = {TAGS{1'b0}};
    if (start_job) begin
      tag_start_mask[next_tag_reg] = 1'b1;
    end
    if (jc_valid) begin
      tag_end_mask[jc_tag] = 1'b1;
    end
    if (rf_valid && rf_last_tile) begin
      tag_fill_mask[rf_tag] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_busy_reg   <= {TAGS{1'b0}};
      tag_run_reg    <= {TAGS{1'b0}};
      tag_killed_reg <= {TAGS{1'b0}};
    end else begin
      tag_busy_reg <= (tag_busy_reg & ~tag_end_mask) | tag_start_mask;
      tag_run_reg <= (tag_run_reg & ~tag_fill_mask & ~kill_now_mask) |
          (start_skip ? {TAGS{1'b0}} : tag_start_mask);
      tag_killed_reg <= (tag_killed_reg & ~tag_start_mask) | kill_now_mask;
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < TAGS; g = g + 1) begin
      if (tag_start_mask[g]) begin
        tag_sent_reg[g] <= {TILE_CNT_W{1'b0}};
      end else if (tile_sent && cur_tag_reg == g[TAG_W-1:0]) begin
        tag_sent_reg[g] <= tag_sent_reg[g] + 1'b1;
      end
    end
    if (start_job) begin
      tag_job_reg[next_tag_reg] <= head_job;
      tag_gen_reg[next_tag_reg] <= head_gen;
    end
  end

  // KILL NOTICES
  // A kill goes out once its job has neither a descriptor nor a tile command on offer, so the
  // back end holds the descriptor first and the count it carries is final.
  reg kill_pick_any;
  reg [TAG_W-1:0] kill_pick;
  reg kill_valid_reg;
  reg [TAG_W-1:0] kill_tag_reg;
  reg [TILE_CNT_W-1:0] kill_tiles_reg;

  always @* begin
    kill_pick_any = 1'b0;
    kill_pick = {TAG_W{1'b0}};
    for (g = TAGS - 1; g >= 0; g = g - 1) begin
      if (kill_pend_reg[g] && !((jd_valid_reg || tc_valid_reg) && cur_tag_reg == g[TAG_W-1:0])) begin
        kill_pick_any = 1'b1;
        kill_pick = g[TAG_W-1:0];
      end
    end
  end

  reg [TAGS-1:0] kill_pend_next;

  always @* begin
    kill_pend_next = kill_pend_reg;
    if (kill_pick_any) begin
      kill_pend_next[kill_pick] = 1'b0;
    end
    kill_pend_next = kill_pend_next | kill_now_mask;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_pend_reg  <= {TAGS{1'b0}};
      kill_valid_reg <= 1'b0;
    end else begin
      kill_pend_reg  <= kill_pend_next;
      kill_valid_reg <= kill_pick_any;
    end
    kill_tag_reg   <= kill_pick;
    kill_tiles_reg <= tag_sent_reg[kill_pick];
  end

  assign kill_valid = kill_valid_reg;
  assign kill_tag   = kill_tag_reg;
  assign kill_tiles = kill_tiles_reg;

  // HARD KILL MASK
  // The fetcher hears of a hard shed in the next cycle, ahead of the back end's notice, so that
  // no further read of the job is issued and a command on offer is filled with zeros.
  reg [TAGS-1:0] hk_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hk_mask_reg <= {TAGS{1'b0}};
    end else begin
      hk_mask_reg <= kill_now_mask;
    end
  end

  assign hk_mask = hk_mask_reg;

  // CARRY FENCE
  // A tag whose job has live rows owes a fence event, sent once every carry write of the job has
  // its response. A job that starts warm while job m - 1 of its stream owes one waits on that tag,
  // and the fence event either releases it or, after a write error, makes it cold.
  reg [TAGS-1:0] succ_seen_reg;  // a later job of the tag's stream has started
  reg [TAGS-1:0] wait_reg;
  reg [TAG_W-1:0] wait_on_reg[0:TAGS-1];
  wire [3:0] pred_blk = head_blk[3:0] - 4'd1;
  wire [JS_W-1:0] pred_job = {head_sp, pred_blk[1:0]};
  reg pred_hit;
  reg [TAG_W-1:0] pred_tag;
  reg [TAGS-1:0] stream_owed;

  always @* begin
    pred_hit = 1'b0;
    pred_tag = {TAG_W{1'b0}};
    for (t = 0; t < TAGS; t = t + 1) begin
      stream_owed[t] = owed_reg[t] && tag_job_reg[t][JS_W-1:2] == head_sp;
      if (owed_reg[t] && tag_job_reg[t] == pred_job && tag_gen_reg[t] == pred_blk[3:2]) begin
        pred_hit = 1'b1;
        pred_tag = t[TAG_W-1:0];
      end
    end
  end

  wire start_wait = start_job && !start_skip && !head_cold && pred_hit;
  wire fence_bad = fence_valid && fence_err;
  wire [SP_W-1:0] fence_sp = tag_job_reg[fence_tag][JS_W-1:2];
  reg [TAGS-1:0] fence_mask;
  reg [TAGS-1:0] fence_release;

  always @* begin
    fence_mask = {TAGS{1'b0}};
    if (fence_valid) begin
      fence_mask[fence_tag] = 1'b1;
    end
    for (t = 0; t < TAGS; t = t + 1) begin
      fence_release[t] = fence_valid && wait_reg[t] && wait_on_reg[t] == fence_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {TAGS{1'b0}};
      succ_seen_reg <= {TAGS{1'b0}};
      wait_reg <= {TAGS{1'b0}};
    end else begin
      owed_reg <= (owed_reg & ~fence_mask) | (start_skip ? {TAGS{1'b0}} : tag_start_mask);
      succ_seen_reg <= (succ_seen_reg & ~tag_start_mask) | (start_job ? stream_owed : {TAGS{1'b0}});
      wait_reg <= (wait_reg & ~fence_release & ~tag_start_mask) |
          (start_wait ? tag_start_mask : {TAGS{1'b0}});
    end
    if (start_wait) begin
      wait_on_reg[next_tag_reg] <= pred_tag;
    end
  end

  assign wait_mask = wait_reg;

  // LATE COLD STARTS
  // A kill can come after the next job of the same stream has started warm. That job is marked
  // here, and the fetcher skips every carry read of it that is not yet issued. The stream's
  // cold flag is then left alone, because it belongs to the job after the marked one.
  reg [TAGS-1:0] cold_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cold_mask_reg <= {TAGS{1'b0}};
    end else begin
      cold_mask_reg <= (cold_mask_reg & ~tag_start_mask) |
          (fence_err ? fence_release : {TAGS{1'b0}});
      if (succ_late_cold) begin
        cold_mask_reg[succ_tag] <= 1'b1;
      end
    end
  end

  assign cold_mask = cold_mask_reg;

  // STREAM HISTORY
  always @(posedge clk) begin
    if (!rst_n) begin
      cold_next_reg  <= {STREAMS{1'b0}};
      prev_known_reg <= {STREAMS{1'b0}};
    end else begin
      if (start_job) begin
        cold_next_reg[head_sp] <= start_skip;
      end
      if (fence_bad && !succ_seen_reg[fence_tag]) begin
        cold_next_reg[fence_sp] <= 1'b1;
      end
      if ((open_shed_any && !succ_late_cold) || rel_shed) begin
        cold_next_reg[wb_sp] <= 1'b1;
      end
      if (walk_shed) begin
        cold_next_reg[walk_sp] <= 1'b1;
      end
      if (take_done) begin
        prev_known_reg[wb_sp] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_done) begin
      prev_blk_reg[wb_sp] <= wb_blk[1:0];
      prev_start_reg[wb_sp] <= wb_start_valid;
      prev_start_pos_reg[wb_beam[BW-1:0]] <= prev_start_next;
      prev_start_cfg_reg[wb_sp] <= wb_start_cfg;
      prev_wr_err_reg[wb_sp] <= wb_wr_err;
    end
  end

  // OPEN BLOCKS AND STOP
  // Every opened block is counted until its DONE, and every started job holds its tag until its
  // job end. The units report their own emptiness one cycle late, so the scheduler's own state
  // is registered as well and all levels describe the same cycle. A release is counted by the
  // queue's level, because it spends up to two cycles in the queue before its valid rises, and
  // in the first of them the open count has already dropped.
  reg [OPEN_W+BW-1:0] open_count_reg;
  reg own_idle_reg;
  reg stopped_reg;
  wire own_idle = rel_empty && tag_busy_reg == {TAGS{1'b0}} && !jd_valid_reg &&
      !tc_valid_reg && open_count_reg == {(OPEN_W + BW) {1'b0}} && !sh_q_valid &&
      kill_pend_reg == {TAGS{1'b0}} && !kill_valid_reg && hk_mask_reg == {TAGS{1'b0}} &&
      !open_second_reg && owed_reg == {TAGS{1'b0}};
  wire all_idle = own_idle_reg && ing_idle && scr_idle && t1_idle && wd_idle && rd_idle &&
      t2_idle && dt_idle && bx_idle && cd_idle;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_count_reg <= {(OPEN_W + BW) {1'b0}};
      own_idle_reg <= 1'b1;
      stopping_reg <= 1'b0;
      stopped_reg <= 1'b0;
    end else begin
      own_idle_reg <= own_idle;
      if (take_open) begin
        open_count_reg <= open_count_reg + 1'b1;
      end else if (take_done && open_count_reg != {(OPEN_W + BW) {1'b0}}) begin
        open_count_reg <= open_count_reg - 1'b1;
      end
      stopped_reg <= 1'b0;
      if (cfg_stop_req) begin
        stopping_reg <= 1'b1;
      end else if (stopping_reg && all_idle) begin
        stopping_reg <= 1'b0;
        stopped_reg  <= 1'b1;
      end
    end
  end

  assign st_drained  = all_idle;
  assign st_stopping = stopping_reg;
  assign ev_stopped  = stopped_reg;

endmodule
