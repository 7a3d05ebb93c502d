// Two passes over each spectrum: statistics and remap order first, then masked channel beats.
`include "izs_defs.vh"

module izs_ingest_spec #(
    parameter MAX_BEAMS  = 64,
    parameter BUF_AW     = 12,
    parameter BEAT_DEPTH = 8
) (
    input wire clk,
    input wire rst_n,

    // JOBS
    input  wire                              job_valid,
    output wire                              job_ready,
    input  wire [                       1:0] job_kind,
    input  wire                              job_dead,
    input  wire [           `IZS_BEAM_W-1:0] job_beam,
    input  wire [`IZS_SLOT_W(MAX_BEAMS)-1:0] job_slot,
    input  wire [                       5:0] job_last_beat,
    input  wire [         `IZS_SAMPLE_W-1:0] job_sample,
    input  wire [           `IZS_PASSES-1:0] job_start,
    input  wire [           `IZS_PASSES-1:0] job_start_cfg,
    input  wire [           `IZS_PASSES-1:0] job_close_pass,
    input  wire                              job_zdm_en,
    input  wire [                       7:0] job_zdm_level,
    input  wire [            `IZS_SNR_W-1:0] job_snr_thr,
    input  wire [           `IZS_PASSES-1:0] job_pass_en,
    input  wire [           `IZS_PASSES-1:1] job_dec_sum,
    output wire                              spec_idle,
    output wire                              spec_empty,

    // SPECTRUM BUFFER
    output wire              buf_rd_req,
    output wire              buf_rd_bank,
    output wire [BUF_AW-1:0] buf_rd_addr,
    input  wire              buf_rd_grant,
    input  wire [     127:0] buf_rdata0,
    input  wire [     127:0] buf_rdata1,
    output wire              slot_free,

    // TABLE READ PORTS
    output wire                                     remap_rd_en,
    output wire [                              5:0] remap_rd_addr,
    input  wire [`IZS_CHAN_PER_BEAT*`IZS_ROW_W-1:0] remap_rd_data,
    output wire                                     mask_rd_en,
    output wire [                  `IZS_BEAM_W-1:0] mask_rd_beam,
    output wire [                              5:0] mask_rd_addr,
    input  wire [           `IZS_CHAN_PER_BEAT-1:0] mask_rd_data,

    // CHANNEL BEATS
    output wire                                     bt_valid,
    output wire [         `IZS_CHAN_PER_BEAT*8-1:0] bt_value,
    output wire [           `IZS_CHAN_PER_BEAT-1:0] bt_lane_live,
    output wire [`IZS_CHAN_PER_BEAT*`IZS_ROW_W-1:0] bt_rows,
    output wire [                              6:0] bt_top,
    output wire                                     bt_any,
    output wire                                     bt_last,
    input  wire                                     bt_pop,

    // SPECTRUM INFO
    output wire                     info_valid,
    input  wire                     info_ready,
    output wire                     info_close,
    output wire [  `IZS_PASSES-1:0] info_close_pass,
    output wire [  `IZS_BEAM_W-1:0] info_beam,
    output wire [`IZS_SAMPLE_W-1:0] info_sample,
    output wire [  `IZS_PASSES-1:0] info_start,
    output wire [  `IZS_PASSES-1:0] info_start_cfg,
    output wire [   `IZS_SNR_W-1:0] info_snr_thr,
    output wire [  `IZS_PASSES-1:0] info_pass_en,
    output wire [  `IZS_PASSES-1:1] info_dec_sum,
    output wire [  `IZS_LIVE_W-1:0] info_live_count
);

  localparam LANES = `IZS_CHAN_PER_BEAT;
  localparam ROW_W = `IZS_ROW_W;
  localparam SUM_W = 18;  // 768 x 255
  localparam COUNT_W = 10;  // 0..768
  localparam RECIP_W = 25;
  localparam CREDIT_W = $clog2(BEAT_DEPTH + 1);
  localparam [CREDIT_W-1:0] CREDITS = BEAT_DEPTH;
  localparam [5:0] LAST_BEAT = `IZS_SPEC_BEATS - 1;
  localparam [ROW_W-1:0] ROW_TOP = {ROW_W{1'b1}};

  // JOB KINDS
  localparam [1:0] JOB_SPECTRUM = 2'd0;
  localparam [1:0] JOB_CLOSE = 2'd1;

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PASS_A = 3'd1;
  localparam [2:0] ST_DRAIN_A = 3'd2;
  localparam [2:0] ST_ZDM = 3'd3;
  localparam [2:0] ST_INFO = 3'd4;
  localparam [2:0] ST_PASS_B = 3'd5;
  localparam [2:0] ST_CLOSE = 3'd6;

  reg [2:0] state_reg;
  reg [5:0] step_reg;
  reg [5:0] back_step_reg;  // LAST_BEAT - step_reg in pass B
  reg head_reg;  // pass A step that fetches REMAP[767]
  reg [1:0] zdm_step_reg;
  reg [CREDIT_W-1:0] credit_reg;
  reg free_reg;

  // JOB COPY
  reg dead_reg;
  reg [`IZS_BEAM_W-1:0] beam_reg;
  reg [BUF_AW-1:0] base_reg;
  reg [5:0] last_beat_reg;
  reg [`IZS_SAMPLE_W-1:0] sample_reg;
  reg [`IZS_PASSES-1:0] start_reg;
  reg [`IZS_PASSES-1:0] start_cfg_reg;
  reg [`IZS_PASSES-1:0] close_pass_reg;
  reg zdm_en_reg;
  reg [7:0] zdm_level_reg;
  reg [`IZS_SNR_W-1:0] snr_thr_reg;
  reg [`IZS_PASSES-1:0] pass_en_reg;
  reg [`IZS_PASSES-1:1] dec_sum_reg;
  reg close_reg;

  // SPECTRUM STATISTICS
  reg [ROW_W-1:0] last_row_reg;  // REMAP[767]
  reg up_reg;
  reg [ROW_W-1:0] run_max_reg;
  reg [ROW_W-1:0] run_min_reg;
  reg prev_valid_reg;
  reg [ROW_W-1:0] prev_row_reg;
  reg [SUM_W-1:0] sum_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [`IZS_LIVE_W-1:0] live_count_reg;
  reg [`IZS_SPEC_BEATS*LANES-1:0] break_reg;

  // ZERO-DM
  reg [RECIP_W-1:0] recip_reg;
  reg [21:0] part_hh_reg;  // S x R in four partial products
  reg [20:0] part_hl_reg;
  reg [21:0] part_lh_reg;
  reg [20:0] part_ll_reg;
  reg [8:0] round_reg;  // S x R bits 31:23
  reg [7:0] mean_reg;
  reg signed [9:0] delta_reg;
  reg zdm_on_reg;
  wire [RECIP_W-1:0] recip;

  // ISSUE STAGE
  wire in_a = state_reg == ST_PASS_A;
  wire in_b = state_reg == ST_PASS_B;
  wire credit_ok = credit_reg != CREDITS;
  wire [5:0] beat_a = head_reg ? LAST_BEAT : step_reg;
  wire [5:0] beat_b = up_reg ? step_reg : back_step_reg;
  wire [5:0] beat = in_a ? beat_a : beat_b;
  wire want_data = !dead_reg && beat <= last_beat_reg && !(in_a && head_reg);
  wire issue = in_a || (in_b && credit_ok);
  wire fire = issue && (!want_data || buf_rd_grant);
  wire last_step = step_reg == LAST_BEAT && !head_reg;

  assign buf_rd_req = issue && want_data;
  assign buf_rd_bank = beat[0];
  assign buf_rd_addr = base_reg + {{(BUF_AW - 5) {1'b0}}, beat[5:1]};
  assign remap_rd_en = issue;
  assign remap_rd_addr = beat;
  assign mask_rd_en = issue && !(in_a && head_reg);
  assign mask_rd_beam = beam_reg;
  assign mask_rd_addr = beat;

  // BREAK FLAGS OF THE BEAT
  reg [LANES-1:0] beat_break;
  integer break_beat;

  always @(*) begin
    beat_break = {LANES{1'b0}};
    for (break_beat = 0; break_beat < `IZS_SPEC_BEATS; break_beat = break_beat + 1) begin
      if (beat == break_beat[5:0]) begin
        beat_break = break_reg[break_beat*LANES+:LANES];
      end
    end
  end

  // TOKEN STAGE
  reg                   t1_valid_reg;
  reg                   t1_b_reg;
  reg                   t1_head_reg;
  reg                   t1_zero_reg;
  reg                   t1_bank_reg;
  reg [            5:0] t1_beat_reg;
  reg                   t1_last_reg;
  reg [      LANES-1:0] t1_break_reg;

  // CAPTURE STAGE
  reg                   cap_valid_reg;
  reg                   cap_b_reg;
  reg                   cap_head_reg;
  reg [            5:0] cap_beat_reg;
  reg                   cap_last_reg;
  reg [    LANES*8-1:0] cap_x_reg;
  reg [      LANES-1:0] cap_mask_reg;
  reg [LANES*ROW_W-1:0] cap_rows_reg;
  reg [      LANES-1:0] cap_break_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_valid_reg  <= 1'b0;
      cap_valid_reg <= 1'b0;
    end else begin
      t1_valid_reg  <= fire;
      cap_valid_reg <= t1_valid_reg;
    end
  end

  always @(posedge clk) begin
    t1_b_reg <= in_b;
    t1_head_reg <= in_a && head_reg;
    t1_zero_reg <= !want_data;
    t1_bank_reg <= beat[0];
    t1_beat_reg <= beat;
    t1_last_reg <= last_step;
    t1_break_reg <= beat_break;
    cap_b_reg <= t1_b_reg;
    cap_head_reg <= t1_head_reg;
    cap_beat_reg <= t1_beat_reg;
    cap_last_reg <= t1_last_reg;
    cap_x_reg <= t1_zero_reg ? {LANES * 8{1'b0}} : t1_bank_reg ? buf_rdata1 : buf_rdata0;
    cap_mask_reg <= mask_rd_data;
    cap_rows_reg <= remap_rd_data;
    cap_break_reg <= t1_break_reg;
  end

  // PASS A STAGE 1: LANE PREFIXES OVER FOUR
  // The prefix tree is split after span 2 to keep two compare levels per cycle.
  localparam SPLIT_SPAN = 4;

  wire cap_a = cap_valid_reg && !cap_b_reg && !cap_head_reg;
  reg [LANES*ROW_W-1:0] near_max;
  reg [LANES*ROW_W-1:0] near_min;
  integer lane;
  integer span;

  always @(*) begin
    near_max = cap_rows_reg;
    near_min = cap_rows_reg;
    for (span = 1; span < SPLIT_SPAN; span = span * 2) begin
      for (lane = LANES - 1; lane >= span; lane = lane - 1) begin
        if (near_max[(lane-span)*ROW_W+:ROW_W] > near_max[lane*ROW_W+:ROW_W]) begin
          near_max[lane*ROW_W+:ROW_W] = near_max[(lane-span)*ROW_W+:ROW_W];
        end
        if (near_min[(lane-span)*ROW_W+:ROW_W] < near_min[lane*ROW_W+:ROW_W]) begin
          near_min[lane*ROW_W+:ROW_W] = near_min[(lane-span)*ROW_W+:ROW_W];
        end
      end
    end
  end

  reg                   a1_valid_reg;
  reg [            5:0] a1_beat_reg;
  reg [      LANES-1:0] a1_live_reg;
  reg [    LANES*8-1:0] a1_x_reg;
  reg [LANES*ROW_W-1:0] a1_rows_reg;
  reg [LANES*ROW_W-1:0] a1_max_reg;
  reg [LANES*ROW_W-1:0] a1_min_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a1_valid_reg <= 1'b0;
    end else begin
      a1_valid_reg <= cap_a;
    end
  end

  always @(posedge clk) begin
    a1_beat_reg <= cap_beat_reg;
    a1_live_reg <= ~cap_mask_reg;
    a1_x_reg    <= cap_x_reg;
    a1_rows_reg <= cap_rows_reg;
    a1_max_reg  <= near_max;
    a1_min_reg  <= near_min;
  end

  // PASS A STAGE 2: LANE PREFIXES
  reg [LANES*ROW_W-1:0] pre_max;
  reg [LANES*ROW_W-1:0] pre_min;

  always @(*) begin
    pre_max = a1_max_reg;
    pre_min = a1_min_reg;
    for (span = SPLIT_SPAN; span < LANES; span = span * 2) begin
      for (lane = LANES - 1; lane >= span; lane = lane - 1) begin
        if (pre_max[(lane-span)*ROW_W+:ROW_W] > pre_max[lane*ROW_W+:ROW_W]) begin
          pre_max[lane*ROW_W+:ROW_W] = pre_max[(lane-span)*ROW_W+:ROW_W];
        end
        if (pre_min[(lane-span)*ROW_W+:ROW_W] < pre_min[lane*ROW_W+:ROW_W]) begin
          pre_min[lane*ROW_W+:ROW_W] = pre_min[(lane-span)*ROW_W+:ROW_W];
        end
      end
    end
  end

  reg                   a2_valid_reg;
  reg [            5:0] a2_beat_reg;
  reg [      LANES-1:0] a2_live_reg;
  reg [    LANES*8-1:0] a2_x_reg;
  reg [LANES*ROW_W-1:0] a2_rows_reg;
  reg [LANES*ROW_W-1:0] a2_max_reg;
  reg [LANES*ROW_W-1:0] a2_min_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a2_valid_reg <= 1'b0;
    end else begin
      a2_valid_reg <= a1_valid_reg;
    end
  end

  always @(posedge clk) begin
    a2_beat_reg <= a1_beat_reg;
    a2_live_reg <= a1_live_reg;
    a2_x_reg <= a1_x_reg;
    a2_rows_reg <= a1_rows_reg;
    a2_max_reg <= pre_max;
    a2_min_reg <= pre_min;
    if (cap_valid_reg && cap_head_reg) begin
      last_row_reg <= cap_rows_reg[(LANES-1)*ROW_W+:ROW_W];
    end
    if (cap_a && cap_beat_reg == 6'd0) begin
      up_reg <= cap_rows_reg[ROW_W-1:0] <= last_row_reg;
    end
  end

  // PASS A STAGE 3: SUMS AND BREAKS
  reg [SUM_W-1:0] beat_sum;
  reg [4:0] beat_count;
  reg [LANES-1:0] broken;
  wire [ROW_W-1:0] beat_max = a2_max_reg[(LANES-1)*ROW_W+:ROW_W];
  wire [ROW_W-1:0] beat_min = a2_min_reg[(LANES-1)*ROW_W+:ROW_W];
  wire [LANES*ROW_W-1:0] earlier_max = {a2_max_reg[(LANES-1)*ROW_W-1:0], {ROW_W{1'b0}}};
  wire [LANES*ROW_W-1:0] earlier_min = {a2_min_reg[(LANES-1)*ROW_W-1:0], ROW_TOP};

  always @(*) begin
    beat_sum   = {SUM_W{1'b0}};
    beat_count = 5'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (a2_live_reg[lane]) begin
        beat_sum   = beat_sum + {{(SUM_W - 8) {1'b0}}, a2_x_reg[lane*8+:8]};
        beat_count = beat_count + 1'b1;
      end
      if (up_reg) begin
        broken[lane] = a2_rows_reg[lane*ROW_W+:ROW_W] < run_max_reg ||
            a2_rows_reg[lane*ROW_W+:ROW_W] < earlier_max[lane*ROW_W+:ROW_W];
      end else begin
        broken[lane] = a2_rows_reg[lane*ROW_W+:ROW_W] > run_min_reg ||
            a2_rows_reg[lane*ROW_W+:ROW_W] > earlier_min[lane*ROW_W+:ROW_W];
      end
    end
  end

  reg                   a3_valid_reg;
  reg [      LANES-1:0] a3_use_reg;
  reg [LANES*ROW_W-1:0] a3_rows_reg;
  reg [      SUM_W-1:0] a3_sum_reg;
  reg [            4:0] a3_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a3_valid_reg <= 1'b0;
    end else begin
      a3_valid_reg <= a2_valid_reg;
    end
  end

  always @(posedge clk) begin
    a3_use_reg   <= a2_live_reg & ~broken;
    a3_rows_reg  <= a2_rows_reg;
    a3_sum_reg   <= beat_sum;
    a3_count_reg <= beat_count;
    if (a2_valid_reg) begin
      break_reg[a2_beat_reg*LANES+:LANES] <= broken;
    end
  end

  // PASS A STAGE 4: NEW ROWS WITHIN THE BEAT
  reg [LANES-1:0] local_new;
  reg seen;
  reg [ROW_W-1:0] seen_row;
  reg [ROW_W-1:0] first_row;

  always @(*) begin
    seen = 1'b0;
    seen_row = {ROW_W{1'b0}};
    local_new = {LANES{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (a3_use_reg[lane]) begin
        local_new[lane] = seen && a3_rows_reg[lane*ROW_W+:ROW_W] != seen_row;
        seen = 1'b1;
        seen_row = a3_rows_reg[lane*ROW_W+:ROW_W];
      end
    end
    first_row = {ROW_W{1'b0}};
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      if (a3_use_reg[lane]) begin
        first_row = a3_rows_reg[lane*ROW_W+:ROW_W];
      end
    end
  end

  reg             a4_valid_reg;
  reg [LANES-1:0] a4_new_reg;
  reg             a4_any_reg;
  reg [ROW_W-1:0] a4_first_reg;
  reg [ROW_W-1:0] a4_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a4_valid_reg <= 1'b0;
    end else begin
      a4_valid_reg <= a3_valid_reg;
    end
  end

  always @(posedge clk) begin
    a4_new_reg   <= local_new;
    a4_any_reg   <= seen;
    a4_first_reg <= first_row;
    a4_last_reg  <= seen_row;
  end

  // PASS A STAGE 5: NEW ROW COUNT
  reg [4:0] new_count;

  always @(*) begin
    new_count = {4'd0, a4_any_reg && (!prev_valid_reg || a4_first_reg != prev_row_reg)};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      new_count = new_count + {4'd0, a4_new_reg[lane]};
    end
  end

  reg       a5_valid_reg;
  reg [4:0] a5_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      a5_valid_reg <= 1'b0;
    end else begin
      a5_valid_reg <= a4_valid_reg;
    end
  end

  always @(posedge clk) begin
    a5_count_reg <= new_count;
  end

  // PASS A ACCUMULATORS
  wire job_take = job_valid && state_reg == ST_IDLE;
  wire [BUF_AW-1:0] slot_wide = {{(BUF_AW - `IZS_SLOT_W(MAX_BEAMS)) {1'b0}}, job_slot};
  wire [BUF_AW-1:0] slot_base = (slot_wide << 4) + (slot_wide << 3);

  always @(posedge clk) begin
    if (job_take) begin
      run_max_reg <= {ROW_W{1'b0}};
      run_min_reg <= ROW_TOP;
      prev_valid_reg <= 1'b0;
      sum_reg <= {SUM_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      live_count_reg <= {`IZS_LIVE_W{1'b0}};
    end else begin
      if (a2_valid_reg) begin
        if (beat_max > run_max_reg) begin
          run_max_reg <= beat_max;
        end
        if (beat_min < run_min_reg) begin
          run_min_reg <= beat_min;
        end
      end
      if (a3_valid_reg) begin
        sum_reg   <= sum_reg + a3_sum_reg;
        count_reg <= count_reg + {{(COUNT_W - 5) {1'b0}}, a3_count_reg};
      end
      if (a4_valid_reg && a4_any_reg) begin
        prev_valid_reg <= 1'b1;
        prev_row_reg   <= a4_last_reg;
      end
      if (a5_valid_reg) begin
        live_count_reg <= live_count_reg + {{(`IZS_LIVE_W - 5) {1'b0}}, a5_count_reg};
      end
    end
  end

  wire drained = !t1_valid_reg && !cap_valid_reg && !a1_valid_reg && !a2_valid_reg && !a3_valid_reg &&
      !a4_valid_reg && !a5_valid_reg;

  // ZERO-DM MEAN
  izs_zdm_recip u_recip (
      .count(count_reg),
      .recip(recip)
  );

  // The mean pipeline runs freely and settles before pass B reads the offset.
  // The product stays below 2^32, so the bits above it are zero.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [42:0] prod_sum = {part_hh_reg, 21'd0} + {9'd0, part_lh_reg, 12'd0} +
      {13'd0, part_hl_reg, 9'd0} + {22'd0, part_ll_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    recip_reg   <= recip;
    part_hh_reg <= sum_reg[SUM_W-1:9] * recip_reg[RECIP_W-1:12];
    part_hl_reg <= sum_reg[SUM_W-1:9] * recip_reg[11:0];
    part_lh_reg <= sum_reg[8:0] * recip_reg[RECIP_W-1:12];
    part_ll_reg <= sum_reg[8:0] * recip_reg[11:0];
    round_reg   <= prod_sum[31:23];
    mean_reg    <= round_reg[8:1] + {7'd0, round_reg[0]};
    delta_reg   <= $signed({2'b00, zdm_level_reg}) - $signed({2'b00, mean_reg});
    zdm_on_reg  <= zdm_en_reg && !dead_reg && count_reg != {COUNT_W{1'b0}};
  end

  // CONTROL
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      step_reg <= 6'd0;
      back_step_reg <= LAST_BEAT;
      head_reg <= 1'b0;
      zdm_step_reg <= 2'd0;
      free_reg <= 1'b0;
    end else begin
      free_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (job_valid) begin
            step_reg <= 6'd0;
            head_reg <= 1'b1;
            if (job_kind == JOB_SPECTRUM) begin
              state_reg <= ST_PASS_A;
            end else if (job_kind == JOB_CLOSE) begin
              state_reg <= ST_CLOSE;
            end else begin
              free_reg <= 1'b1;
            end
          end
        end
        ST_PASS_A: begin
          if (fire) begin
            head_reg <= 1'b0;
            if (!head_reg) begin
              step_reg <= step_reg + 1'b1;
            end
            if (last_step) begin
              state_reg <= ST_DRAIN_A;
            end
          end
        end
        ST_DRAIN_A: begin
          zdm_step_reg <= 2'd0;
          if (drained) begin
            state_reg <= ST_ZDM;
          end
        end
        ST_ZDM: begin
          zdm_step_reg <= zdm_step_reg + 1'b1;
          if (zdm_step_reg == 2'd2) begin
            state_reg <= ST_INFO;
          end
        end
        ST_INFO: begin
          step_reg <= 6'd0;
          back_step_reg <= LAST_BEAT;
          if (info_ready) begin
            state_reg <= ST_PASS_B;
          end
        end
        ST_PASS_B: begin
          if (fire) begin
            step_reg <= step_reg + 1'b1;
            back_step_reg <= back_step_reg - 1'b1;
            if (last_step) begin
              state_reg <= ST_IDLE;
              free_reg  <= !dead_reg;
            end
          end
        end
        default: begin
          if (info_ready) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      dead_reg <= job_dead;
      beam_reg <= job_beam;
      base_reg <= slot_base;
      last_beat_reg <= job_last_beat;
      sample_reg <= job_sample;
      start_reg <= job_start;
      start_cfg_reg <= job_start_cfg;
      close_pass_reg <= job_close_pass;
      zdm_en_reg <= job_zdm_en;
      zdm_level_reg <= job_zdm_level;
      snr_thr_reg <= job_snr_thr;
      pass_en_reg <= job_pass_en;
      dec_sum_reg <= job_dec_sum;
      close_reg <= job_kind == JOB_CLOSE;
    end
  end

  assign job_ready = state_reg == ST_IDLE;
  assign spec_idle = state_reg == ST_IDLE;
  assign spec_empty = state_reg == ST_IDLE && credit_reg == {CREDIT_W{1'b0}};
  assign slot_free = free_reg;

  // BEAT CREDITS
  always @(posedge clk) begin
    if (!rst_n) begin
      credit_reg <= {CREDIT_W{1'b0}};
    end else begin
      credit_reg <= credit_reg + (fire && in_b) - bt_pop;
    end
  end

  // PASS B STAGE 2: MASK, BREAKS AND ZERO-DM
  reg [LANES*8-1:0] value;
  reg [LANES-1:0] use_lane;
  reg [LANES*8-1:0] value_ordered;
  reg [LANES-1:0] use_ordered;
  reg [LANES*ROW_W-1:0] rows_ordered;
  reg signed [10:0] shifted;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      use_lane[lane] = !cap_mask_reg[lane] && !cap_break_reg[lane];
      shifted = $signed({3'b000, cap_x_reg[lane*8+:8]}) + delta_reg;
      if (!use_lane[lane]) begin
        value[lane*8+:8] = 8'h00;
      end else if (!zdm_on_reg) begin
        value[lane*8+:8] = cap_x_reg[lane*8+:8];
      end else if (shifted < 0) begin
        value[lane*8+:8] = 8'h00;
      end else if (shifted > 255) begin
        value[lane*8+:8] = 8'hFF;
      end else begin
        value[lane*8+:8] = shifted[7:0];
      end
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (up_reg) begin
        value_ordered[lane*8+:8] = value[lane*8+:8];
        use_ordered[lane] = use_lane[lane];
        rows_ordered[lane*ROW_W+:ROW_W] = cap_rows_reg[lane*ROW_W+:ROW_W];
      end else begin
        value_ordered[lane*8+:8] = value[(LANES-1-lane)*8+:8];
        use_ordered[lane] = use_lane[LANES-1-lane];
        rows_ordered[lane*ROW_W+:ROW_W] = cap_rows_reg[(LANES-1-lane)*ROW_W+:ROW_W];
      end
    end
  end

  reg                   b2_valid_reg;
  reg                   b2_last_reg;
  reg [    LANES*8-1:0] b2_value_reg;
  reg [      LANES-1:0] b2_use_reg;
  reg [LANES*ROW_W-1:0] b2_rows_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b2_valid_reg <= 1'b0;
    end else begin
      b2_valid_reg <= cap_valid_reg && cap_b_reg;
    end
  end

  always @(posedge clk) begin
    b2_last_reg  <= cap_last_reg;
    b2_value_reg <= value_ordered;
    b2_use_reg   <= use_ordered;
    b2_rows_reg  <= rows_ordered;
  end

  // PASS B STAGE 3: HIGHEST ROW BEAT
  reg [6:0] top;

  always @(*) begin
    top = 7'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (b2_use_reg[lane]) begin
        top = b2_rows_reg[lane*ROW_W+3+:7];
      end
    end
  end

  reg                   b3_valid_reg;
  reg                   b3_last_reg;
  reg [    LANES*8-1:0] b3_value_reg;
  reg [      LANES-1:0] b3_use_reg;
  reg [LANES*ROW_W-1:0] b3_rows_reg;
  reg [            6:0] b3_top_reg;
  reg                   b3_any_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      b3_valid_reg <= 1'b0;
    end else begin
      b3_valid_reg <= b2_valid_reg;
    end
  end

  always @(posedge clk) begin
    b3_last_reg  <= b2_last_reg;
    b3_value_reg <= b2_value_reg;
    b3_use_reg   <= b2_use_reg;
    b3_rows_reg  <= b2_rows_reg;
    b3_top_reg   <= top;
    b3_any_reg   <= |b2_use_reg;
  end

  assign bt_valid = b3_valid_reg;
  assign bt_value = b3_value_reg;
  assign bt_lane_live = b3_use_reg;
  assign bt_rows = b3_rows_reg;
  assign bt_top = b3_top_reg;
  assign bt_any = b3_any_reg;
  assign bt_last = b3_last_reg;

  // SPECTRUM INFO
  assign info_valid = state_reg == ST_INFO || state_reg == ST_CLOSE;
  assign info_close = close_reg;
  assign info_close_pass = close_pass_reg;
  assign info_beam = beam_reg;
  assign info_sample = sample_reg;
  assign info_start = start_reg;
  assign info_start_cfg = start_cfg_reg;
  assign info_snr_thr = snr_thr_reg;
  assign info_pass_en = pass_en_reg;
  assign info_dec_sum = dec_sum_reg;
  assign info_live_count = live_count_reg;

endmodule
