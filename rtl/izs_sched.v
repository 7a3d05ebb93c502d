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
    input  wire [            1:0] wb_pass,
    input  wire [ `IZS_BLK_W-1:0] wb_blk,
    input  wire                   wb_start_valid,
    input  wire [ `IZS_POS_W-1:0] wb_start_pos,
    input  wire                   wb_start_cfg,
    input  wire [ `IZS_POS_W-1:0] wb_end_pos,
    input  wire [`IZS_LIVE_W-1:0] wb_live_count,
    input  wire                   wb_any_live,
    input  wire                   wb_wr_err,
    input  wire [ `IZS_SNR_W-1:0] wb_snr_thr,

    // CARRY WRITE ERRORS
    input wire                   cwerr_valid,
    input wire [`IZS_BEAM_W-1:0] cwerr_beam,
    input wire [            1:0] cwerr_pass,

    // TILE COMMANDS
    output wire                   tc_valid,
    input  wire                   tc_ready,
    output wire [ `IZS_TAG_W-1:0] tc_tag,
    output wire [`IZS_BEAM_W-1:0] tc_beam,
    output wire [            1:0] tc_pass,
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
    input wire                  rerr_valid,
    input wire [`IZS_TAG_W-1:0] rerr_tag,

    // JOB DESCRIPTORS
    output wire                   jd_valid,
    input  wire                   jd_ready,
    output wire [ `IZS_TAG_W-1:0] jd_tag,
    output wire [`IZS_BEAM_W-1:0] jd_beam,
    output wire [            1:0] jd_pass,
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
    output wire [            1:0] sh_pass,
    output wire [ `IZS_BLK_W-1:0] sh_blk,
    output wire                   kill_valid,
    output wire [ `IZS_TAG_W-1:0] kill_tag
);

  localparam BEAM_W = `IZS_BEAM_W;
  localparam BLK_W = `IZS_BLK_W;
  localparam POS_W = `IZS_POS_W;
  localparam TPOS_W = `IZS_TPOS_W;
  localparam SNR_W = `IZS_SNR_W;
  localparam LIVE_W = `IZS_LIVE_W;
  localparam TAG_W = `IZS_TAG_W;
  localparam TAGS = 16;
  localparam BW = $clog2(MAX_BEAMS);
  localparam SP_W = BW + 2;
  localparam STREAMS = MAX_BEAMS * 4;
  localparam JS_W = SP_W + 2;
  localparam JOBS = STREAMS * 4;  // one job slot per ring buffer
  localparam REL_DEPTH = STREAMS * 4;
  localparam REL_LEVEL_W = $clog2(REL_DEPTH + 1);
  localparam SH_DEPTH = 4;
  localparam STOP_SETTLE = 12'd4095;  // quiet cycles before a stop counts as drained
  localparam OPEN_W = 8;

  // job slot states
  localparam JOB_NONE = 2'd0;
  localparam JOB_QUEUED = 2'd1;
  localparam JOB_ACTIVE = 2'd2;  // dequeued, buffers held until the last tile is filled
  localparam JOB_FILLED = 2'd3;

  // RELEASE RECORD
  // {beam, pass, blk, vstart, vend, mem_err, partial, cfg_edge, fresh, snr_thr, live, any_live}
  localparam REL_W = BEAM_W + 2 + BLK_W + 2 * TPOS_W + 4 + SNR_W + LIVE_W + 1;

  // SHED NOTICE
  // {kill, tag, beam, pass, blk}
  localparam SH_W = 1 + TAG_W + BEAM_W + 2 + BLK_W;

  // STATE
  reg [1:0] job_state_reg[0:JOBS-1];
  reg [1:0] job_gen_reg[0:JOBS-1];
  reg [1:0] job_age_reg[0:JOBS-1];

  reg [1:0] rel_slot_reg[0:STREAMS-1];
  reg [STREAMS-1:0] cold_next_reg;
  reg [STREAMS-1:0] prev_known_reg;
  reg [1:0] prev_blk_reg[0:STREAMS-1];
  reg [STREAMS-1:0] prev_start_reg;
  reg [POS_W-1:0] prev_start_pos_reg[0:STREAMS-1];
  reg [STREAMS-1:0] prev_start_cfg_reg;
  reg [STREAMS-1:0] prev_wr_err_reg;

  reg [TAGS-1:0] tag_busy_reg;
  reg [TAGS-1:0] tag_killed_reg;
  reg [JS_W-1:0] tag_job_reg[0:TAGS-1];
  reg [1:0] tag_gen_reg[0:TAGS-1];
  reg [2:0] tag_tiles_reg[0:TAGS-1];  // tiles dispatched and not yet filled

  // EVENT DECODE
  wire [SP_W-1:0] wb_sp = {wb_beam[BW-1:0], wb_pass};
  wire [1:0] wb_slot = wb_blk[1:0];
  wire [BLK_W-1:0] old_cur_blk = wb_blk - 32'd4;  // job reading this slot as its own block
  wire [BLK_W-1:0] old_prev_blk = wb_blk - 32'd3;  // job reading this slot as its overlap
  wire [JS_W-1:0] old_cur_job = {wb_sp, wb_slot};
  wire [JS_W-1:0] old_prev_job = {wb_sp, wb_slot + 2'd1};

  wire unused_wb_beam = ^{1'b0, wb_beam};

  function holds;
    input [1:0] state;
    input [1:0] gen;
    input [1:0] want;
    begin
      holds = (state == JOB_QUEUED || state == JOB_ACTIVE) && gen == want;
    end
  endfunction

  wire shed_cur = holds(job_state_reg[old_cur_job], job_gen_reg[old_cur_job], old_cur_blk[3:2]);
  wire shed_prev = holds(job_state_reg[old_prev_job], job_gen_reg[old_prev_job], old_prev_blk[3:2]);

  // release fields of a DONE event
  wire prev_is_last = prev_known_reg[wb_sp] && prev_blk_reg[wb_sp] == wb_blk[1:0] - 2'd1;
  wire start_here = wb_start_valid;
  wire start_before = !start_here && prev_is_last && prev_start_reg[wb_sp];
  wire no_prev = !start_here && !prev_is_last;
  wire [TPOS_W-1:0] rel_vstart = start_here ? {2'b01, wb_start_pos} :
                                 start_before ? {2'b00, prev_start_pos_reg[wb_sp]} :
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
  wire [REL_LEVEL_W-1:0] rel_level;
  wire rel_ready;
  wire [2:0] sh_level;
  wire sh_room = sh_level <= SH_DEPTH - 2;
  wire ev_take = wb_valid && !open_second_reg && sh_room;
  wire take_open = ev_take && wb_kind == `IZS_WB_OPEN;
  wire take_done = ev_take && wb_kind == `IZS_WB_DONE;
  wire rel_push = take_done && rel_ready;
  wire rel_overflow = take_done && !rel_ready;

  assign wb_ready = !open_second_reg && sh_room && rst_n;

  // hard shed targets and their tags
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
      if (tag_busy_reg[t] && !tag_killed_reg[t] && tag_job_reg[t] == old_cur_job &&
          tag_gen_reg[t] == old_cur_blk[3:2]) begin
        kill_cur_hit = 1'b1;
        kill_cur_tag = t[TAG_W-1:0];
      end
      if (tag_busy_reg[t] && !tag_killed_reg[t] && tag_job_reg[t] == old_prev_job &&
          tag_gen_reg[t] == old_prev_blk[3:2]) begin
        kill_prev_hit = 1'b1;
        kill_prev_tag = t[TAG_W-1:0];
      end
    end
  end

  wire [SH_W-1:0] sh_cur_word = {kill_cur_hit, kill_cur_tag, wb_beam, wb_pass, old_cur_blk};
  wire [SH_W-1:0] sh_prev_word = {kill_prev_hit, kill_prev_tag, wb_beam, wb_pass, old_prev_blk};
  wire [SH_W-1:0] sh_overflow_word = {1'b0, {TAG_W{1'b0}}, wb_beam, wb_pass, wb_blk};
  wire open_shed_any = take_open && (shed_cur || shed_prev);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_second_reg <= 1'b0;
    end else begin
      open_second_reg <= take_open && shed_cur && shed_prev;
    end
    open_second_word_reg <= sh_prev_word;
  end

  // SOFT SHED WALKER
  // After each native boundary the walker visits every beam once and sheds the queued job of
  // the highest pass of each overdue beam.
  localparam WALK_IDLE = 2'd0;
  localparam WALK_LOOK = 2'd1;
  localparam WALK_READ = 2'd2;
  localparam WALK_SHED = 2'd3;

  reg [1:0] walk_state_reg;
  reg [BW-1:0] walk_beam_reg;
  reg [1:0] walk_pass_reg;
  reg [1:0] walk_slot_reg;
  reg walk_found;
  reg walk_overdue;
  reg [1:0] walk_pass;
  reg [1:0] walk_slot;
  integer p;
  integer k;

  always @* begin
    walk_overdue = 1'b0;
    walk_found = 1'b0;
    walk_pass = 2'd0;
    walk_slot = 2'd0;
    for (p = 0; p < 4; p = p + 1) begin
      for (k = 0; k < 4; k = k + 1) begin
        if (job_state_reg[{walk_beam_reg, p[1:0], k[1:0]}] != JOB_NONE &&
            job_age_reg[{walk_beam_reg, p[1:0], k[1:0]}] >= 2'd2) begin
          walk_overdue = 1'b1;
        end
      end
    end
    for (p = 0; p < 4; p = p + 1) begin
      for (k = 4; k >= 1; k = k - 1) begin
        if (job_state_reg[{walk_beam_reg, p[1:0], rel_slot_reg[{walk_beam_reg, p[1:0]}] + k[1:0]}]
            == JOB_QUEUED) begin
          walk_found = 1'b1;
          walk_pass  = p[1:0];
          walk_slot  = rel_slot_reg[{walk_beam_reg, p[1:0]}] + k[1:0];
        end
      end
    end
  end

  wire walk_quiet = !ev_take && !open_second_reg;
  wire [SP_W-1:0] walk_sp = {walk_beam_reg, walk_pass_reg};
  wire [JS_W-1:0] walk_job = {walk_sp, walk_slot_reg};
  wire [BLK_W-1:0] rel_blk_rdata;
  wire [BLK_W-1:0] walk_last_blk = rel_blk_rdata;
  wire [3:0] walk_back = walk_last_blk[3:0] - {job_gen_reg[walk_job], walk_slot_reg};
  wire [BLK_W-1:0] walk_blk = walk_last_blk - {{(BLK_W - 4) {1'b0}}, walk_back};
  wire walk_still = job_state_reg[walk_job] == JOB_QUEUED;
  wire walk_shed = walk_state_reg == WALK_SHED && walk_quiet && walk_still;
  wire walk_read = walk_state_reg == WALK_LOOK && walk_quiet && walk_overdue && walk_found;
  reg boundary_pending_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_state_reg <= WALK_IDLE;
      walk_beam_reg <= {BW{1'b0}};
      boundary_pending_reg <= 1'b0;
    end else begin
      if (ing_boundary) begin
        boundary_pending_reg <= 1'b1;
      end
      case (walk_state_reg)
        WALK_IDLE: begin
          if (boundary_pending_reg) begin
            boundary_pending_reg <= 1'b0;
            walk_state_reg <= WALK_LOOK;
            walk_beam_reg <= {BW{1'b0}};
          end
        end
        WALK_LOOK: begin
          if (walk_read) begin
            walk_state_reg <= WALK_READ;
          end else if (walk_quiet) begin
            walk_beam_reg <= walk_beam_reg + 1'b1;
            if (&walk_beam_reg) begin
              walk_state_reg <= WALK_IDLE;
            end
          end
        end
        WALK_READ: begin
          walk_state_reg <= WALK_SHED;
        end
        default: begin
          if (walk_quiet) begin
            walk_state_reg <= WALK_LOOK;
            walk_beam_reg  <= walk_beam_reg + 1'b1;
            if (&walk_beam_reg) begin
              walk_state_reg <= WALK_IDLE;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_read) begin
      walk_pass_reg <= walk_pass;
      walk_slot_reg <= walk_slot;
    end
  end

  // Last released block per stream, read back only to name a soft-shed block.
  izs_ram_sp #(
      .WIDTH(BLK_W),
      .DEPTH(STREAMS)
  ) u_rel_blk_ram (
      .clk(clk),
      .en(rel_push || walk_read),
      .we(rel_push),
      .addr(rel_push ? wb_sp : {walk_beam_reg, walk_pass}),
      .wdata(wb_blk),
      .rdata(rel_blk_rdata)
  );

  // SHED NOTICE QUEUE
  wire [BEAM_W-1:0] walk_beam_full;

  generate
    if (BW < BEAM_W) begin : g_beam_pad
      assign walk_beam_full = {{(BEAM_W - BW) {1'b0}}, walk_beam_reg};
    end else begin : g_beam_full
      assign walk_beam_full = walk_beam_reg;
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
      sh_word = shed_cur ? sh_cur_word : sh_prev_word;
    end else if (rel_overflow) begin
      sh_word = sh_overflow_word;
    end else begin
      sh_push = walk_shed;
      sh_word = {1'b0, {TAG_W{1'b0}}, walk_beam_full, walk_pass_reg, walk_blk};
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
  assign kill_valid = sh_valid && sh_q_data[SH_W-1];
  assign kill_tag = sh_q_data[SH_W-2-:TAG_W];
  assign sh_beam = sh_q_data[SH_W-TAG_W-2-:BEAM_W];
  assign sh_pass = sh_q_data[BLK_W+1:BLK_W];
  assign sh_blk = sh_q_data[BLK_W-1:0];
  assign ev_shed = sh_valid;

  // kills made this cycle
  wire kill_now = (open_second_reg && open_second_word_reg[SH_W-1]) ||
                  (!open_second_reg && open_shed_any && sh_word[SH_W-1]);
  wire [TAG_W-1:0] kill_now_tag = sh_word[SH_W-2-:TAG_W];

  // RELEASE QUEUE
  wire rel_valid;
  wire rel_pop;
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
      .m_ready(rel_pop),
      .m_data(rel_head),
      .level(rel_level)
  );

  wire [BEAM_W-1:0] head_beam = rel_head[REL_W-1-:BEAM_W];
  wire [1:0] head_pass = rel_head[REL_W-BEAM_W-1-:2];
  wire [BLK_W-1:0] head_blk = rel_head[REL_W-BEAM_W-3-:BLK_W];
  wire [TPOS_W-1:0] head_vstart = rel_head[REL_W-BEAM_W-BLK_W-3-:TPOS_W];
  wire [TPOS_W-1:0] head_vend = rel_head[REL_W-BEAM_W-BLK_W-TPOS_W-3-:TPOS_W];
  wire head_mem_err = rel_head[SNR_W+LIVE_W+4];
  wire head_partial = rel_head[SNR_W+LIVE_W+3];
  wire head_cfg_edge = rel_head[SNR_W+LIVE_W+2];
  wire head_fresh = rel_head[SNR_W+LIVE_W+1];
  wire [SNR_W-1:0] head_snr = rel_head[SNR_W+LIVE_W:LIVE_W+1];
  wire [LIVE_W-1:0] head_live = rel_head[LIVE_W:1];
  wire head_any_live = rel_head[0];
  wire [SP_W-1:0] head_sp = {head_beam[BW-1:0], head_pass};
  wire [JS_W-1:0] head_job = {head_sp, head_blk[1:0]};
  wire head_live_job = job_state_reg[head_job] == JOB_QUEUED &&
                       job_gen_reg[head_job] == head_blk[3:2];

  // DISPATCH
  reg tc_valid_reg;
  reg [TAG_W-1:0] next_tag_reg;
  reg [TAG_W-1:0] cur_tag_reg;
  reg [BEAM_W-1:0] cur_beam_reg;
  reg [1:0] cur_pass_reg;
  reg [BLK_W-1:0] cur_blk_reg;
  reg [4:0] cur_tile_reg;
  reg [TPOS_W-1:0] cur_vstart_reg;
  reg [TPOS_W-1:0] cur_vend_reg;
  reg cur_cold_reg;
  wire jd_room;
  wire head_cold = cold_next_reg[head_sp] || head_fresh;
  wire cur_killed = tag_killed_reg[cur_tag_reg] || (kill_now && kill_now_tag == cur_tag_reg);
  wire start_job = !tc_valid_reg && rel_valid && head_live_job && jd_room &&
                   !tag_busy_reg[next_tag_reg] && walk_state_reg != WALK_SHED && !ev_take &&
                   !open_second_reg;
  wire drop_stale = !tc_valid_reg && rel_valid && !head_live_job;
  wire tile_sent = tc_valid_reg && tc_ready;
  wire job_sent = tile_sent && (cur_tile_reg == 5'd31 || cur_killed);

  assign rel_pop = start_job || drop_stale;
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

  // A killed job stops after the command on offer, because an offered command is never taken back.
  wire unused_rerr = ^{rerr_valid, rerr_tag};

  always @(posedge clk) begin
    if (!rst_n) begin
      tc_valid_reg <= 1'b0;
      next_tag_reg <= {TAG_W{1'b0}};
    end else begin
      if (start_job) begin
        tc_valid_reg <= 1'b1;
        next_tag_reg <= next_tag_reg + 1'b1;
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
      cur_tile_reg <= head_pass == 2'd0 ? 5'd0 : 5'd16;
      cur_vstart_reg <= head_vstart;
      cur_vend_reg <= head_vend;
      cur_cold_reg <= head_cold;
    end else if (tile_sent) begin
      cur_tile_reg <= cur_tile_reg + 1'b1;
    end
  end

  // JOB DESCRIPTORS
  localparam JD_W = TAG_W + BEAM_W + 2 + BLK_W + SNR_W + LIVE_W + 1 + 8 + 2 * TPOS_W + 5;
  reg [7:0] head_flags;
  always @* begin
    head_flags = 8'd0;
    head_flags[`IZS_FLAG_MEM_ERR] = head_mem_err;
    head_flags[`IZS_FLAG_COLD] = head_cold;
    head_flags[`IZS_FLAG_PARTIAL] = head_partial;
    head_flags[`IZS_FLAG_CFG_EDGE] = head_cfg_edge;
  end

  wire jd_q_valid;
  wire [JD_W-1:0] jd_q_data;
  wire [2:0] jd_level;

  izs_fifo #(
      .WIDTH(JD_W),
      .DEPTH(4)
  ) u_jd_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(start_job),
      .s_ready(jd_room),
      .s_data({
        next_tag_reg,
        head_beam,
        head_pass,
        head_blk,
        head_snr,
        head_live,
        head_any_live,
        head_flags,
        head_vstart,
        head_vend,
        head_pass == 2'd0 ? 5'd0 : 5'd16
      }),
      .m_valid(jd_q_valid),
      .m_ready(jd_ready),
      .m_data(jd_q_data),
      .level(jd_level)
  );

  wire unused_jd_level = ^jd_level;

  assign jd_valid = jd_q_valid && rst_n;
  assign jd_tag = jd_q_data[JD_W-1-:TAG_W];
  assign jd_beam = jd_q_data[JD_W-TAG_W-1-:BEAM_W];
  assign jd_pass = jd_q_data[JD_W-TAG_W-BEAM_W-1-:2];
  assign jd_blk = jd_q_data[JD_W-TAG_W-BEAM_W-3-:BLK_W];
  assign jd_snr_thr = jd_q_data[JD_W-TAG_W-BEAM_W-BLK_W-3-:SNR_W];
  assign jd_live_count = jd_q_data[LIVE_W+2*TPOS_W+13-:LIVE_W];
  assign jd_any_live = jd_q_data[2*TPOS_W+13];
  assign jd_flags = jd_q_data[2*TPOS_W+12-:8];
  assign jd_vstart = jd_q_data[2*TPOS_W+4-:TPOS_W];
  assign jd_vend = jd_q_data[TPOS_W+4-:TPOS_W];
  assign jd_first_tile = jd_q_data[4:0];

  // TAGS
  // A killed job keeps its tag until its dispatched tiles have been filled.
  reg [TAGS-1:0] tag_free;
  reg [TAGS-1:0] tag_fill_dec;
  integer g;

  always @* begin
    tag_free = {TAGS{1'b0}};
    tag_fill_dec = {TAGS{1'b0}};
    if (jc_valid) begin
      tag_free[jc_tag] = 1'b1;
    end
    if (rf_valid) begin
      tag_fill_dec[rf_tag] = 1'b1;
    end
    for (g = 0; g < TAGS; g = g + 1) begin
      if (tag_killed_reg[g] && tag_tiles_reg[g] == 3'd0 &&
          !(tc_valid_reg && cur_tag_reg == g[TAG_W-1:0])) begin
        tag_free[g] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_busy_reg   <= {TAGS{1'b0}};
      tag_killed_reg <= {TAGS{1'b0}};
    end else begin
      for (g = 0; g < TAGS; g = g + 1) begin
        if (tag_free[g]) begin
          tag_busy_reg[g]   <= 1'b0;
          tag_killed_reg[g] <= 1'b0;
        end
      end
      if (kill_now) begin
        tag_killed_reg[kill_now_tag] <= 1'b1;
      end
      if (start_job) begin
        tag_busy_reg[next_tag_reg]   <= 1'b1;
        tag_killed_reg[next_tag_reg] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < TAGS; g = g + 1) begin
      if (start_job && next_tag_reg == g[TAG_W-1:0]) begin
        tag_tiles_reg[g] <= 3'd0;
      end else if (tile_sent && cur_tag_reg == g[TAG_W-1:0] && !tag_fill_dec[g]) begin
        tag_tiles_reg[g] <= tag_tiles_reg[g] + 1'b1;
      end else if (tag_fill_dec[g] && !(tile_sent && cur_tag_reg == g[TAG_W-1:0])) begin
        tag_tiles_reg[g] <= tag_tiles_reg[g] - 1'b1;
      end
    end
    if (start_job) begin
      tag_job_reg[next_tag_reg] <= head_job;
      tag_gen_reg[next_tag_reg] <= head_blk[3:2];
    end
  end

  // JOB SLOTS
  wire [JS_W-1:0] rf_job = tag_job_reg[rf_tag];
  wire [JS_W-1:0] jc_job = tag_job_reg[jc_tag];
  wire rf_fills = rf_valid && rf_last_tile && !tag_killed_reg[rf_tag] &&
                  job_state_reg[rf_job] == JOB_ACTIVE && job_gen_reg[rf_job] == tag_gen_reg[rf_tag];
  wire jc_ends = jc_valid && job_state_reg[jc_job] == JOB_FILLED &&
                 job_gen_reg[jc_job] == tag_gen_reg[jc_tag];
  integer j;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (j = 0; j < JOBS; j = j + 1) begin
        job_state_reg[j] <= JOB_NONE;
        job_age_reg[j]   <= 2'd0;
      end
    end else begin
      if (ing_boundary) begin
        for (j = 0; j < JOBS; j = j + 1) begin
          if (job_state_reg[j] != JOB_NONE && job_age_reg[j] != 2'd3) begin
            job_age_reg[j] <= job_age_reg[j] + 1'b1;
          end
        end
      end
      if (rf_fills) begin
        job_state_reg[rf_job] <= JOB_FILLED;
      end
      if (jc_ends) begin
        job_state_reg[jc_job] <= JOB_NONE;
      end
      if (rel_push) begin
        job_state_reg[{wb_sp, wb_slot}] <= JOB_QUEUED;
        job_gen_reg[{wb_sp, wb_slot}]   <= wb_blk[3:2];
        job_age_reg[{wb_sp, wb_slot}]   <= 2'd0;
      end
      if (take_open && shed_cur) begin
        job_state_reg[old_cur_job] <= JOB_NONE;
      end
      if (take_open && shed_prev) begin
        job_state_reg[old_prev_job] <= JOB_NONE;
      end
      if (start_job) begin
        job_state_reg[head_job] <= JOB_ACTIVE;
      end
      if (walk_shed) begin
        job_state_reg[walk_job] <= JOB_NONE;
      end
    end
  end

  // STREAM HISTORY
  always @(posedge clk) begin
    if (!rst_n) begin
      cold_next_reg  <= {STREAMS{1'b0}};
      prev_known_reg <= {STREAMS{1'b0}};
    end else begin
      if (start_job) begin
        cold_next_reg[head_sp] <= 1'b0;
      end
      if (cwerr_valid) begin
        cold_next_reg[{cwerr_beam[BW-1:0], cwerr_pass}] <= 1'b1;
      end
      if (open_shed_any || rel_overflow) begin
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
      prev_start_pos_reg[wb_sp] <= wb_start_pos;
      prev_start_cfg_reg[wb_sp] <= wb_start_cfg;
      prev_wr_err_reg[wb_sp] <= wb_wr_err;
    end
    if (rel_push) begin
      rel_slot_reg[wb_sp] <= wb_slot;
    end
  end

  wire unused_cwerr_beam = ^{1'b0, cwerr_beam};

  // OPEN BLOCKS AND STOP
  // Blocks opened and not yet done are counted, so a stop waits for every close to land.
  reg [OPEN_W+BW-1:0] open_count_reg;
  reg stopping_reg;
  reg [11:0] settle_reg;
  reg stopped_reg;
  wire idle = !rel_valid && tag_busy_reg == {TAGS{1'b0}} && !tc_valid_reg &&
              open_count_reg == {(OPEN_W + BW) {1'b0}} && !sh_q_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_count_reg <= {(OPEN_W + BW) {1'b0}};
      stopping_reg <= 1'b0;
      settle_reg <= 12'd0;
      stopped_reg <= 1'b0;
    end else begin
      if (take_open && !take_done) begin
        open_count_reg <= open_count_reg + 1'b1;
      end else if (take_done && open_count_reg != {(OPEN_W + BW) {1'b0}}) begin
        open_count_reg <= open_count_reg - 1'b1;
      end
      stopped_reg <= 1'b0;
      if (cfg_stop_req) begin
        stopping_reg <= 1'b1;
        settle_reg   <= 12'd0;
      end else if (stopping_reg) begin
        if (!idle) begin
          settle_reg <= 12'd0;
        end else if (settle_reg == STOP_SETTLE) begin
          stopping_reg <= 1'b0;
          stopped_reg  <= 1'b1;
        end else begin
          settle_reg <= settle_reg + 1'b1;
        end
      end
    end
  end

  wire unused_rel_level = ^rel_level;

  assign st_drained  = idle;
  assign st_stopping = stopping_reg;
  assign ev_stopped  = stopped_reg;

endmodule
