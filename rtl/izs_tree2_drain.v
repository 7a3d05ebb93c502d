// Level-2 drain reading eight trials per round out of a computed tile onto the lane bundle.
`include "izs_defs.vh"

module izs_tree2_drain (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            start,
    input  wire [          `IZS_TAG_W+6:0] start_desc,
    input  wire [         `IZS_TPOS_W-1:0] start_vend,
    output wire                            idle,
    output wire                            issue_done,
    output wire [                     6:0] passed_groups,
    input  wire                            lower_blocked,
    input  wire                            upper_blocked,
    output wire [                    31:0] rd_en,
    output wire [                     8:0] rd_addr,
    input  wire [      32*4*`IZS_L2_W-1:0] rdata,
    output wire                            l2_valid,
    input  wire                            l2_ready,
    output wire [          `IZS_TAG_W-1:0] l2_tag,
    output wire [                     4:0] l2_tile,
    output wire [                     1:0] l2_round,
    output wire [          `IZS_POS_W-1:0] l2_pos,
    output wire                            l2_first,
    output wire                            l2_last,
    output wire [`IZS_LANES*`IZS_L2_W-1:0] l2_data,
    output wire                            l2_rd_err,
    output wire                            l2_last_tile
);

  localparam SAMPLE_W = `IZS_L2_W;
  localparam LANES = `IZS_LANES;
  localparam TAG_W = `IZS_TAG_W;
  localparam POS_W = `IZS_POS_W;
  localparam TILE_W = 5;
  localparam DESC_W = TAG_W + TILE_W + 2;
  localparam BANKS = 4;
  localparam WORD_W = BANKS * SAMPLE_W;
  localparam ROWS = 32;
  localparam WORD_IDX_W = POS_W - 2;
  localparam DATA_W = LANES * WORD_W;
  localparam END_W = 3;  // end-of-round flag and last sample
  localparam ENTRY_W = DESC_W + 2 + WORD_IDX_W + END_W + DATA_W;
  localparam OUT_W = DESC_W + 2 + POS_W + 2 + LANES * SAMPLE_W;
  localparam FIFO_DEPTH = 4;

  // LANE ROWS
  // Lane i of round r carries trial 8r + i, which the in-place tree leaves in row
  // bitrev5(8r + i). Even lanes sit in rows 0 to 15, odd lanes in rows 16 to 31.
  function integer lane_row;
    input integer lane;
    input integer round;
    begin
      lane_row = (lane & 1) << 4 | ((lane >> 1) & 1) << 3 | ((lane >> 2) & 1) << 2 |
          (round & 1) << 1 | ((round >> 1) & 1);
    end
  endfunction

  // ISSUE
  reg active_reg;
  reg [WORD_IDX_W-1:0] word_reg;
  reg [1:0] round_reg;
  reg lower_issued_reg;
  reg upper_issued_reg;
  reg [DESC_W-1:0] desc_reg;
  reg [WORD_IDX_W-1:0] end_word_reg;  // word of the last valid position
  reg [1:0] end_sample_reg;
  reg done_reg;

  // ASSEMBLY
  reg lower_pending_reg;
  reg upper_pending_reg;
  reg [1:0] lower_round_reg;
  reg [1:0] upper_round_reg;
  reg lower_full_reg;
  reg upper_full_reg;
  reg [WORD_W-1:0] assembly_reg[0:LANES-1];
  reg [WORD_IDX_W-1:0] push_word_reg;
  reg [1:0] push_round_reg;

  // A half is read only in a cycle without a fill beat into it, because the fill has no
  // ready and owns the sub-banks it writes.
  wire fifo_s_ready;
  wire push = lower_full_reg && upper_full_reg && fifo_s_ready;
  wire lower_free = !lower_pending_reg && (!lower_full_reg || push);
  wire upper_free = !upper_pending_reg && (!upper_full_reg || push);
  wire lower_issue = active_reg && !lower_issued_reg && !lower_blocked && lower_free;
  wire upper_issue = active_reg && !upper_issued_reg && !upper_blocked && upper_free;
  wire word_done = (lower_issued_reg || lower_issue) && (upper_issued_reg || upper_issue);
  // The round ends at or past its last word, so that the word never wraps inside a round and
  // the passed bursts below can only rise.
  wire end_word = word_reg >= end_word_reg;
  wire last_word = end_word && round_reg == 2'd3;
  wire push_end = push_word_reg == end_word_reg;
  wire unused_vend = ^start_vend[`IZS_TPOS_W-1:POS_W];

  wire [DATA_W-1:0] assembly_data;
  wire [ENTRY_W-1:0] fifo_m_data;
  wire fifo_m_valid;
  wire fifo_m_ready;
  wire [2:0] fifo_level;
  wire unused_level = ^fifo_level;

  // OUTPUT
  reg [1:0] sample_reg;
  wire skid_s_ready;
  wire [OUT_W-1:0] skid_s_data;
  wire [OUT_W-1:0] skid_m_data;

  assign idle = !active_reg && !lower_pending_reg && !upper_pending_reg && !lower_full_reg &&
      !upper_full_reg;
  assign issue_done = done_reg;
  assign rd_addr = {1'b1, word_reg};

  // Read bursts of the upper half (two words each) that the last round has read in both halves,
  // which the fill may overwrite.
  assign passed_groups = active_reg && round_reg == 2'd3 ? word_reg[WORD_IDX_W-1:1] : 7'd0;

  genvar row;
  genvar lane;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam [1:0] ROW_ROUND = {row[0], row[1]};  // round whose lane sits in this row
      assign rd_en[row] = (row >= ROWS / 2 ? upper_issue : lower_issue) && round_reg == ROW_ROUND;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg        <= 1'b0;
      word_reg          <= {WORD_IDX_W{1'b0}};
      round_reg         <= 2'd0;
      lower_issued_reg  <= 1'b0;
      upper_issued_reg  <= 1'b0;
      done_reg          <= 1'b0;
      lower_pending_reg <= 1'b0;
      upper_pending_reg <= 1'b0;
      lower_full_reg    <= 1'b0;
      upper_full_reg    <= 1'b0;
      push_word_reg     <= {WORD_IDX_W{1'b0}};
      push_round_reg    <= 2'd0;
    end else begin
      done_reg <= 1'b0;
      if (start && idle) begin
        active_reg <= 1'b1;
        word_reg   <= {WORD_IDX_W{1'b0}};
        round_reg  <= 2'd0;
      end else if (word_done) begin
        if (end_word) begin
          word_reg  <= {WORD_IDX_W{1'b0}};
          round_reg <= round_reg + 1'b1;
        end else begin
          word_reg <= word_reg + 1'b1;
        end
        if (last_word) begin
          active_reg <= 1'b0;
          done_reg   <= 1'b1;
        end
      end

      if (word_done) begin
        lower_issued_reg <= 1'b0;
        upper_issued_reg <= 1'b0;
      end else begin
        lower_issued_reg <= lower_issued_reg || lower_issue;
        upper_issued_reg <= upper_issued_reg || upper_issue;
      end

      lower_pending_reg <= lower_issue;
      upper_pending_reg <= upper_issue;
      lower_full_reg    <= lower_pending_reg || (lower_full_reg && !push);
      upper_full_reg    <= upper_pending_reg || (upper_full_reg && !push);

      if (push) begin
        if (push_end) begin
          push_word_reg  <= {WORD_IDX_W{1'b0}};
          push_round_reg <= push_round_reg + 1'b1;
        end else begin
          push_word_reg <= push_word_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start && idle) begin
      desc_reg       <= start_desc;
      end_word_reg   <= start_vend[POS_W-1:2];
      end_sample_reg <= start_vend[1:0];
    end
    if (lower_issue) begin
      lower_round_reg <= round_reg;
    end
    if (upper_issue) begin
      upper_round_reg <= round_reg;
    end
  end

  // CAPTURE
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      reg [WORD_W-1:0] word;
      integer round_index;

      always @(*) begin
        word = rdata[lane_row(lane, 0)*WORD_W+:WORD_W];
        for (round_index = 1; round_index < 4; round_index = round_index + 1) begin
          if ((lane % 2 == 0 ? lower_round_reg : upper_round_reg) == round_index[1:0]) begin
            word = rdata[lane_row(lane, round_index)*WORD_W+:WORD_W];
          end
        end
      end

      always @(posedge clk) begin
        if (lane % 2 == 0 ? lower_pending_reg : upper_pending_reg) begin
          assembly_reg[lane] <= word;
        end
      end

      assign assembly_data[lane*WORD_W+:WORD_W] = assembly_reg[lane];
    end
  endgenerate

  // WORD FIFO
  izs_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(fifo_s_ready),
      .s_data ({desc_reg, push_round_reg, push_word_reg, push_end, end_sample_reg, assembly_data}),
      .m_valid(fifo_m_valid),
      .m_ready(fifo_m_ready),
      .m_data (fifo_m_data),
      .level  (fifo_level)
  );

  // SERIALIZER
  wire    [        DESC_W-1:0] head_desc = fifo_m_data[ENTRY_W-1-:DESC_W];
  wire    [               1:0] head_round = fifo_m_data[DATA_W+END_W+WORD_IDX_W+:2];
  wire    [    WORD_IDX_W-1:0] head_word = fifo_m_data[DATA_W+END_W+:WORD_IDX_W];
  wire                         head_end = fifo_m_data[DATA_W+2];
  wire    [               1:0] head_end_sample = fifo_m_data[DATA_W+:2];
  wire                         head_last = head_end && sample_reg == head_end_sample;
  reg     [LANES*SAMPLE_W-1:0] head_samples;
  integer                      lane_index;

  always @(*) begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      head_samples[lane_index*SAMPLE_W+:SAMPLE_W] =
          fifo_m_data[lane_index*WORD_W+sample_reg*SAMPLE_W+:SAMPLE_W];
    end
  end

  // The word of the last valid position ends the round at that position.
  assign fifo_m_ready = skid_s_ready && (sample_reg == 2'd3 || head_last);
  assign skid_s_data = {
    head_desc,
    head_round,
    head_word,
    sample_reg,
    head_word == {WORD_IDX_W{1'b0}} && sample_reg == 2'd0,
    head_last,
    head_samples
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      sample_reg <= 2'd0;
    end else if (fifo_m_valid && skid_s_ready) begin
      sample_reg <= head_last ? 2'd0 : sample_reg + 1'b1;
    end
  end

  izs_skid #(
      .WIDTH(OUT_W)
  ) u_skid (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_m_valid),
      .s_ready(skid_s_ready),
      .s_data (skid_s_data),
      .m_valid(l2_valid),
      .m_ready(l2_ready),
      .m_data (skid_m_data)
  );

  assign {l2_tag, l2_tile, l2_last_tile, l2_rd_err, l2_round, l2_pos, l2_first, l2_last, l2_data} =
      skid_m_data;

endmodule
