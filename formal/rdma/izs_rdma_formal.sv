// Proof harness of the tile fetcher: read IDs, beat delivery and the fill levels of tree2.
`include "izs_defs.vh"

module izs_rdma_formal (
    input wire                       clk,
    input wire                       rst_n,
    input wire [  `IZS_AXI_ID_W-1:0] m_axi_arid,
    input wire [                7:0] m_axi_arlen,
    input wire                       m_axi_arvalid,
    input wire                       m_axi_arready,
    input wire [  `IZS_AXI_ID_W-1:0] m_axi_rid,
    input wire [`IZS_AXI_DATA_W-1:0] m_axi_rdata,
    input wire                       m_axi_rlast,
    input wire                       m_axi_rvalid,
    input wire                       m_axi_rready,
    input wire                       f_valid,
    input wire [               10:0] f_pos,
    input wire                       f_half,
    input wire [`IZS_AXI_DATA_W-1:0] f_data,
    input wire                       f_done,
    input wire                       t2_lo_free,
    input wire                       t2_hi_free,
    input wire [                6:0] t2_hi_limit,
    input wire                       r_valid,
    input wire [                4:0] r_id,
    input wire [               31:0] id_free
);

  localparam IDS = 32;

  // RESET
  reg started_reg = 1'b0;
  reg checked_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    checked_reg <= started_reg && rst_n;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // MEMORY MODEL
  // The memory answers only outstanding reads, ends each burst on its last beat, and is reset
  // with the block. Beats of different reads may interleave freely.
  reg     [IDS-1:0] outstanding_reg;
  reg     [    4:0] left_reg                                 [0:IDS-1];
  reg     [IDS-1:0] tile_reg;
  reg     [    3:0] beat_reg                                 [0:IDS-1];

  wire              ar_fire = m_axi_arvalid && m_axi_arready;
  wire              r_fire = m_axi_rvalid && m_axi_rready;
  wire    [    4:0] ar_slot = m_axi_arid[4:0];
  wire    [    4:0] r_slot = m_axi_rid[4:0];
  wire              r_tile = tile_reg[r_slot];
  wire    [    3:0] r_beat = beat_reg[r_slot];

  integer           index;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= {IDS{1'b0}};
    end else begin
      if (r_fire && m_axi_rlast) begin
        outstanding_reg[r_slot] <= 1'b0;
      end
      if (ar_fire) begin
        outstanding_reg[ar_slot] <= 1'b1;
      end
    end
    for (index = 0; index < IDS; index = index + 1) begin
      if (ar_fire && ar_slot == index) begin
        left_reg[index] <= {1'b0, m_axi_arlen[3:0]} + 5'd1;
        tile_reg[index] <= m_axi_arlen == 8'd15;
        beat_reg[index] <= 4'd0;
      end else if (r_fire && r_slot == index) begin
        left_reg[index] <= left_reg[index] - 5'd1;
        beat_reg[index] <= beat_reg[index] + 4'd1;
      end
    end
  end

  always @(*) begin
    if (!rst_n) begin
      assume (!m_axi_rvalid);
    end else if (m_axi_rvalid) begin
      assume (m_axi_rid[`IZS_AXI_ID_W-1:5] == 0 && outstanding_reg[r_slot]);
      assume (m_axi_rlast == (left_reg[r_slot] == 5'd1));
    end
  end

  // TREE2 LEVELS
  // A free level or the upper limit of tree2 falls only in the cycle after a tile closes, which
  // the tile buffer proof shows.
  reg lo_past_reg;
  reg hi_past_reg;
  reg [6:0] limit_past_reg;
  reg done_past_reg;
  reg lo_seen_reg;
  reg hi_seen_reg;

  always @(posedge clk) begin
    lo_past_reg <= t2_lo_free;
    hi_past_reg <= t2_hi_free;
    limit_past_reg <= t2_hi_limit;
    done_past_reg <= f_done;
    if (!rst_n || f_done) begin
      lo_seen_reg <= 1'b0;
      hi_seen_reg <= 1'b0;
    end else begin
      lo_seen_reg <= lo_seen_reg || t2_lo_free;
      hi_seen_reg <= hi_seen_reg || t2_hi_free;
    end
  end

  always @(*) begin
    if (!rst_n || !checked_reg) begin
      assume (!t2_lo_free && !t2_hi_free && t2_hi_limit == 7'd0);
    end else begin
      assume (!(lo_past_reg && !t2_lo_free) || done_past_reg);
      assume (!(hi_past_reg && !t2_hi_free) || done_past_reg);
      assume (t2_hi_limit >= limit_past_reg || done_past_reg);
    end
  end

  // BEAT PIPELINE
  reg                       tile_beat_1_reg;
  reg                       tile_beat_2_reg;
  reg [                3:0] beat_1_reg;
  reg [                3:0] beat_2_reg;
  reg [`IZS_AXI_DATA_W-1:0] data_1_reg;
  reg [`IZS_AXI_DATA_W-1:0] data_2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tile_beat_1_reg <= 1'b0;
      tile_beat_2_reg <= 1'b0;
    end else begin
      tile_beat_1_reg <= r_fire && r_tile;
      tile_beat_2_reg <= tile_beat_1_reg;
    end
    beat_1_reg <= r_beat;
    beat_2_reg <= beat_1_reg;
    data_1_reg <= m_axi_rdata;
    data_2_reg <= data_1_reg;
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      // read IDs
      ar_id_range : assert (!m_axi_arvalid || m_axi_arid < IDS);
      ar_id_distinct : assert (!ar_fire || !outstanding_reg[ar_slot]);
      ar_len_max : assert (!m_axi_arvalid || m_axi_arlen == 8'd15 || m_axi_arlen == 8'd7);
      id_held_to_last : assert (!r_valid || !id_free[r_id]);
      // beats
      tile_beat_filled : assert (!tile_beat_2_reg || f_valid);
`ifdef BEAT_PLACE
      tile_beat_place : assert (!tile_beat_2_reg || {f_pos[2:0], f_half} == beat_2_reg);
      tile_beat_data : assert (!tile_beat_2_reg || f_data == data_2_reg || f_data == 0);
`endif
`ifdef FILL_LEVELS
      // fill levels
      fill_lo_free : assert (!(f_valid && !f_pos[10]) || t2_lo_free);
      fill_hi_free : assert (!(f_valid && f_pos[10]) || t2_hi_free || f_pos[9:3] < t2_hi_limit);
      fill_close_free :
      assert (!f_done || (lo_seen_reg || t2_lo_free) && (hi_seen_reg || t2_hi_free));
`endif
    end
  end

endmodule

bind izs_rdma izs_rdma_formal u_formal (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .f_valid      (f_valid),
    .f_pos        (f_pos),
    .f_half       (f_half),
    .f_data       (f_data),
    .f_done       (f_done),
    .t2_lo_free   (t2_lo_free),
    .t2_hi_free   (t2_hi_free),
    .t2_hi_limit  (t2_hi_limit),
    .r_valid      (r_valid),
    .r_id         (r_id),
    .id_free      (id_free_reg)
);
