// One median-of-5 decimation chain with trailing interpolation, used for baseline and scale.
`include "izs_defs.vh"

module izs_detrend_chain #(
    parameter SIDE_W  = 8,
    parameter VALUE_W = 24,
    parameter STATE_W = 18 * VALUE_W + 63
) (
    input wire clk,
    input wire rst_n,
    input wire en,

    // INPUT ENTRY
    input wire               in_live,
    input wire               in_use,
    input wire [VALUE_W-1:0] in_value,
    input wire [ SIDE_W-1:0] in_side,

    // OUTPUT ENTRY
    output wire               out_live,
    output wire               out_use,
    output wire [ SIDE_W-1:0] out_side,
    output wire               out_have,
    output wire               out_settled,
    output wire [VALUE_W-1:0] out_value,

    // CARRY STATE
    input  wire               state_load,
    input  wire [STATE_W-1:0] state_in,
    output wire [STATE_W-1:0] state_out,
    output wire               state_empty
);

  // WIDTHS
  localparam SUM_W = VALUE_W + 4;
  localparam CNT_W = 3;
  localparam DIFF_W = VALUE_W + 1;
  localparam INC_W = DIFF_W + 14;
  localparam ACC_W = INC_W + 11;
  localparam PEND_W = 4 * VALUE_W;
  localparam DELAY = 14;
  localparam MEDIAN_LATENCY = 3;
  localparam ENTRY_W = 2 + 4 + SIDE_W;
  localparam [13:0] SLOPE_MUL = `IZS_DT_SLOPE_MUL;

  // LEVEL CODES
  localparam [1:0] LEVEL_1 = 2'd1;
  localparam [1:0] LEVEL_2 = 2'd2;
  localparam [1:0] LEVEL_3 = 2'd3;

  // CHAIN STATE
  reg  [  SUM_W-1:0] l0_sum_reg;
  reg  [        3:0] l0_cnt_reg;
  reg  [  CNT_W-1:0] cnt1_reg;
  reg  [  CNT_W-1:0] cnt2_reg;
  reg  [  CNT_W-1:0] cnt3_reg;
  reg  [ PEND_W-1:0] pend1_reg;
  reg  [ PEND_W-1:0] pend2_reg;
  reg  [ PEND_W-1:0] pend3_reg;

  // VIEW STATE
  reg  [        1:0] points_reg;  // L3 points seen, saturating at 2
  reg  [VALUE_W-1:0] prev_reg;
  reg  [VALUE_W-1:0] cur_reg;
  reg  [  INC_W-1:0] inc_reg;
  reg  [  ACC_W-1:0] acc_reg;
  reg  [VALUE_W-1:0] fb_reg;
  reg  [        1:0] fb_level_reg;
  reg                fb_have_reg;

  // LATEST POINTS
  reg  [VALUE_W-1:0] latest0_reg;
  reg  [VALUE_W-1:0] latest1_reg;
  reg  [VALUE_W-1:0] latest2_reg;
  reg  [VALUE_W-1:0] latest3_reg;
  reg  [  INC_W-1:0] latest3_inc_reg;

  // INPUT STAGE
  wire               in_take = en && in_live && in_use;
  wire [  SUM_W-1:0] sum_next = l0_sum_reg + {{(SUM_W - VALUE_W) {1'b0}}, in_value};
  wire               done0 = l0_cnt_reg == 4'd15;
  wire               done1 = done0 && cnt1_reg == 3'd4;
  wire               done2 = done1 && cnt2_reg == 3'd4;
  wire               done3 = done2 && cnt3_reg == 3'd4;

  reg                p0_valid_reg;
  reg  [VALUE_W-1:0] p0_reg;
  reg                p0_done1_reg;
  reg                p0_done2_reg;
  reg                p0_done3_reg;
  reg  [        1:0] p0_idx1_reg;
  reg  [        1:0] p0_idx2_reg;
  reg  [        1:0] p0_idx3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      p0_valid_reg <= 1'b0;
    end else begin
      p0_valid_reg <= in_take && done0;
    end
    p0_reg       <= sum_next[SUM_W-1:4];
    p0_done1_reg <= done1;
    p0_done2_reg <= done2;
    p0_done3_reg <= done3;
    p0_idx1_reg  <= cnt1_reg[1:0];
    p0_idx2_reg  <= cnt2_reg[1:0];
    p0_idx3_reg  <= cnt3_reg[1:0];
  end

  // SHARED MEDIAN
  // One median network serves the three levels because a chain never launches two in one cycle.
  reg [2*MEDIAN_LATENCY-1:0] med_level_reg;
  reg [MEDIAN_LATENCY-1:0] med_done_next_reg;
  reg [MEDIAN_LATENCY-1:0] med_done3_reg;
  reg [2*MEDIAN_LATENCY-1:0] med_idx_next_reg;
  reg [2*MEDIAN_LATENCY-1:0] med_idx3_reg;

  wire med_out_valid;
  wire [VALUE_W-1:0] med_out;
  wire [1:0] med_out_level = med_level_reg[2*MEDIAN_LATENCY-1-:2];
  wire med_out_done_next = med_done_next_reg[MEDIAN_LATENCY-1];
  wire med_out_done3 = med_done3_reg[MEDIAN_LATENCY-1];
  wire [1:0] med_out_idx_next = med_idx_next_reg[2*MEDIAN_LATENCY-1-:2];
  wire [1:0] med_out_idx3 = med_idx3_reg[2*MEDIAN_LATENCY-1-:2];

  wire l1_out = med_out_valid && med_out_level == LEVEL_1;
  wire l2_out = med_out_valid && med_out_level == LEVEL_2;
  wire l3_out = med_out_valid && med_out_level == LEVEL_3;

  wire launch1 = p0_valid_reg && p0_done1_reg;
  wire launch2 = l1_out && med_out_done_next;
  wire launch3 = l2_out && med_out_done_next;
  wire launch = launch1 || launch2 || launch3;

  reg [5*VALUE_W-1:0] med_in;
  reg [1:0] med_in_level;
  reg med_in_done_next;
  reg [1:0] med_in_idx_next;

  always @(*) begin
    med_in = {pend1_reg, p0_reg};
    med_in_level = LEVEL_1;
    med_in_done_next = p0_done2_reg;
    med_in_idx_next = p0_idx2_reg;
    if (launch2) begin
      med_in = {pend2_reg, med_out};
      med_in_level = LEVEL_2;
      med_in_done_next = med_out_done3;
      med_in_idx_next = med_out_idx3;
    end else if (launch3) begin
      med_in = {pend3_reg, med_out};
      med_in_level = LEVEL_3;
      med_in_done_next = 1'b0;
      med_in_idx_next = 2'd0;
    end
  end

  izs_median5 #(
      .WIDTH(VALUE_W)
  ) u_median (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(launch),
      .in_data(med_in),
      .out_valid(med_out_valid),
      .out_data(med_out)
  );

  always @(posedge clk) begin
    med_level_reg <= {med_level_reg[2*MEDIAN_LATENCY-3:0], med_in_level};
    med_done_next_reg <= {med_done_next_reg[MEDIAN_LATENCY-2:0], med_in_done_next};
    med_done3_reg <= {med_done3_reg[MEDIAN_LATENCY-2:0], launch1 && p0_done3_reg};
    med_idx_next_reg <= {med_idx_next_reg[2*(MEDIAN_LATENCY-1)-1:0], med_in_idx_next};
    med_idx3_reg <= {med_idx3_reg[2*(MEDIAN_LATENCY-1)-1:0], p0_idx3_reg};
  end

  // SLOPE
  // The increment is taken against the view's current point, which the previous level-3 event
  // set at least 2,000 inputs earlier.
  reg              slope_valid_reg;
  reg [DIFF_W-1:0] slope_diff_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slope_valid_reg <= 1'b0;
    end else begin
      slope_valid_reg <= l3_out;
    end
    slope_diff_reg <= {1'b0, med_out} - {1'b0, cur_reg};
  end

  // STATE UPDATE
  always @(posedge clk) begin
    if (!rst_n) begin
      l0_cnt_reg <= 4'd0;
      cnt1_reg   <= {CNT_W{1'b0}};
      cnt2_reg   <= {CNT_W{1'b0}};
      cnt3_reg   <= {CNT_W{1'b0}};
    end else if (state_load) begin
      l0_cnt_reg <= state_in[SUM_W+:4];
      cnt1_reg   <= state_in[SUM_W+4+:CNT_W];
      cnt2_reg   <= state_in[SUM_W+4+CNT_W+:CNT_W];
      cnt3_reg   <= state_in[SUM_W+4+2*CNT_W+:CNT_W];
    end else if (in_take) begin
      l0_cnt_reg <= done0 ? 4'd0 : l0_cnt_reg + 4'd1;
      if (done0) begin
        cnt1_reg <= done1 ? {CNT_W{1'b0}} : cnt1_reg + 1'b1;
      end
      if (done1) begin
        cnt2_reg <= done2 ? {CNT_W{1'b0}} : cnt2_reg + 1'b1;
      end
      if (done2) begin
        cnt3_reg <= done3 ? {CNT_W{1'b0}} : cnt3_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (state_load) begin
      l0_sum_reg <= state_in[0+:SUM_W];
    end else if (in_take) begin
      l0_sum_reg <= done0 ? {SUM_W{1'b0}} : sum_next;
    end
  end

  // PENDING POINTS
  localparam PEND1_LSB = SUM_W + 4 + 3 * CNT_W;
  localparam PEND2_LSB = PEND1_LSB + PEND_W;
  localparam PEND3_LSB = PEND2_LSB + PEND_W;

  always @(posedge clk) begin
    if (state_load) begin
      pend1_reg <= state_in[PEND1_LSB+:PEND_W];
      pend2_reg <= state_in[PEND2_LSB+:PEND_W];
      pend3_reg <= state_in[PEND3_LSB+:PEND_W];
    end else begin
      if (p0_valid_reg && !p0_done1_reg) begin
        pend1_reg[p0_idx1_reg*VALUE_W+:VALUE_W] <= p0_reg;
      end
      if (l1_out && !med_out_done_next) begin
        pend2_reg[med_out_idx_next*VALUE_W+:VALUE_W] <= med_out;
      end
      if (l2_out && !med_out_done_next) begin
        pend3_reg[med_out_idx_next*VALUE_W+:VALUE_W] <= med_out;
      end
    end
  end

  always @(posedge clk) begin
    if (p0_valid_reg) begin
      latest0_reg <= p0_reg;
    end
    if (l1_out) begin
      latest1_reg <= med_out;
    end
    if (l2_out) begin
      latest2_reg <= med_out;
    end
    if (l3_out) begin
      latest3_reg <= med_out;
    end
    if (slope_valid_reg) begin
      latest3_inc_reg <= $signed(slope_diff_reg) * $signed({1'b0, SLOPE_MUL});
    end
  end

  // DELAY LINE
  reg [ENTRY_W*DELAY-1:0] line_reg;
  wire [ENTRY_W-1:0] line_in = {in_live, in_use, done3, done2, done1, done0, in_side};
  wire [ENTRY_W-1:0] line_out = line_reg[ENTRY_W*(DELAY-1)+:ENTRY_W];
  always @(posedge clk) begin
    if (!rst_n) begin
      line_reg <= {ENTRY_W * DELAY{1'b0}};
    end else if (en) begin
      line_reg <= {line_reg[ENTRY_W*(DELAY-1)-1:0], in_live ? line_in : {ENTRY_W{1'b0}}};
    end
  end

  wire out_entry_live = line_out[ENTRY_W-1];
  wire out_entry_use = line_out[ENTRY_W-2];
  wire out_done3 = line_out[SIDE_W+3];
  wire out_done2 = line_out[SIDE_W+2];
  wire out_done1 = line_out[SIDE_W+1];
  wire out_done0 = line_out[SIDE_W];
  wire out_take = en && out_entry_live && out_entry_use;

  // OUTPUT VALUE
  // The low bits of the arithmetic shift are a plain slice.
  wire [VALUE_W-1:0] interp = prev_reg + acc_reg[`IZS_DT_SLOPE_SHIFT+:VALUE_W];

  reg [VALUE_W-1:0] view_value;
  reg view_have;

  always @(*) begin
    view_have  = 1'b1;
    view_value = interp;
    if (points_reg == 2'd1) begin
      view_value = cur_reg;
    end else if (points_reg == 2'd0) begin
      view_value = fb_reg;
      view_have  = fb_have_reg;
    end
  end

  reg               out_have_reg;
  reg               out_settled_reg;
  reg [VALUE_W-1:0] out_value_reg;
  reg               out_live_reg;
  reg               out_use_reg;
  reg [ SIDE_W-1:0] out_side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_live_reg <= 1'b0;
      out_use_reg  <= 1'b0;
    end else if (en) begin
      out_live_reg <= out_entry_live;
      out_use_reg  <= out_entry_use;
    end
    if (en) begin
      out_side_reg    <= line_out[SIDE_W-1:0];
      out_have_reg    <= view_have;
      out_settled_reg <= points_reg != 2'd0;
      out_value_reg   <= view_value;
    end
  end

  // VIEW UPDATE
  localparam POINTS_LSB = PEND3_LSB + PEND_W;
  localparam PREV_LSB = POINTS_LSB + 2;
  localparam CUR_LSB = PREV_LSB + VALUE_W;
  localparam INC_LSB = CUR_LSB + VALUE_W;
  localparam ACC_LSB = INC_LSB + INC_W;
  localparam FB_LSB = ACC_LSB + ACC_W;
  localparam FB_LEVEL_LSB = FB_LSB + VALUE_W;
  localparam FB_HAVE_LSB = FB_LEVEL_LSB + 2;

  always @(posedge clk) begin
    if (!rst_n) begin
      points_reg   <= 2'd0;
      fb_have_reg  <= 1'b0;
      fb_level_reg <= 2'd0;
    end else if (state_load) begin
      points_reg   <= state_in[POINTS_LSB+:2];
      fb_have_reg  <= state_in[FB_HAVE_LSB];
      fb_level_reg <= state_in[FB_LEVEL_LSB+:2];
    end else if (out_take) begin
      if (out_done3) begin
        points_reg <= points_reg == 2'd0 ? 2'd1 : 2'd2;
      end
      if (out_done0) begin
        fb_have_reg <= 1'b1;
      end
      if (out_done2 && fb_level_reg <= 2'd2) begin
        fb_level_reg <= 2'd2;
      end else if (out_done1 && fb_level_reg <= 2'd1) begin
        fb_level_reg <= 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (state_load) begin
      prev_reg <= state_in[PREV_LSB+:VALUE_W];
      cur_reg  <= state_in[CUR_LSB+:VALUE_W];
      inc_reg  <= state_in[INC_LSB+:INC_W];
      acc_reg  <= state_in[ACC_LSB+:ACC_W];
      fb_reg   <= state_in[FB_LSB+:VALUE_W];
    end else if (out_take) begin
      acc_reg <= acc_reg + {{(ACC_W - INC_W) {inc_reg[INC_W-1]}}, inc_reg};
      if (out_done3) begin
        prev_reg <= cur_reg;
        cur_reg  <= latest3_reg;
        inc_reg  <= latest3_inc_reg;
        acc_reg  <= {ACC_W{1'b0}};
      end
      if (out_done2 && fb_level_reg <= 2'd2) begin
        fb_reg <= latest2_reg;
      end else if (out_done1 && fb_level_reg <= 2'd1) begin
        fb_reg <= latest1_reg;
      end else if (out_done0 && fb_level_reg == 2'd0) begin
        fb_reg <= latest0_reg;
      end
    end
  end

  // OUTPUTS
  assign out_live = out_live_reg;
  assign out_use = out_use_reg;
  assign out_side = out_side_reg;
  assign out_have = out_have_reg;
  assign out_settled = out_settled_reg;
  assign out_value = out_value_reg;

  assign state_out = {
    fb_have_reg,
    fb_level_reg,
    fb_reg,
    acc_reg,
    inc_reg,
    cur_reg,
    prev_reg,
    points_reg,
    pend3_reg,
    pend2_reg,
    pend1_reg,
    cnt3_reg,
    cnt2_reg,
    cnt1_reg,
    l0_cnt_reg,
    l0_sum_reg
  };
  assign state_empty = l0_cnt_reg == 4'd0 && !fb_have_reg && points_reg == 2'd0;

endmodule
