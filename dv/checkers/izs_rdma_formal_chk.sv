// Simulation form of the tile fetcher proofs: read IDs, beat delivery and fill levels.
`include "izs_defs.vh"

module izs_rdma_formal_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic [  `IZS_AXI_ID_W-1:0] m_axi_arid,
    input logic [                7:0] m_axi_arlen,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [  `IZS_AXI_ID_W-1:0] m_axi_rid,
    input logic [`IZS_AXI_DATA_W-1:0] m_axi_rdata,
    input logic                       m_axi_rlast,
    input logic                       m_axi_rvalid,
    input logic                       m_axi_rready,
    input logic                       f_valid,
    input logic [               10:0] f_pos,
    input logic                       f_half,
    input logic [`IZS_AXI_DATA_W-1:0] f_data,
    input logic                       f_done,
    input logic                       t2_lo_free,
    input logic                       t2_hi_free,
    input logic [                6:0] t2_hi_limit,
    input logic                       r_valid,
    input logic [                4:0] r_id,
    input logic [               31:0] id_free
);

  localparam int Ids = 32;

  logic ar_fire;
  logic r_fire;
  logic [4:0] ar_slot;
  logic [4:0] r_slot;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire  = m_axi_rvalid && m_axi_rready;
  assign ar_slot = m_axi_arid[4:0];
  assign r_slot  = m_axi_rid[4:0];

  // OUTSTANDING READS
  logic [Ids-1:0] outstanding;
  logic [Ids-1:0] tile_read;
  logic [3:0] beat[Ids];
  logic lo_seen;
  logic hi_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      if (r_fire && m_axi_rlast) outstanding[r_slot] <= 1'b0;
      if (ar_fire) outstanding[ar_slot] <= 1'b1;
    end
    if (r_fire) begin
      beat[r_slot] <= beat[r_slot] + 4'd1;
    end
    if (ar_fire) begin
      tile_read[ar_slot] <= m_axi_arlen == 8'd15;
      beat[ar_slot] <= 4'd0;
    end
    if (!rst_n || f_done) begin
      lo_seen <= 1'b0;
      hi_seen <= 1'b0;
    end else begin
      lo_seen <= lo_seen || t2_lo_free;
      hi_seen <= hi_seen || t2_hi_free;
    end
  end

  logic [3:0] r_beat;

  assign r_beat = beat[r_slot];

  // READ IDS
  a_ar_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_arid < Ids)
  else begin
    izs_check_pkg::failures++;
    $error("%m: read ID %0d", m_axi_arid);
  end

  a_ar_id_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !outstanding[ar_slot])
  else begin
    izs_check_pkg::failures++;
    $error("%m: read ID %0d issued while outstanding", ar_slot);
  end

  a_ar_len_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen == 8'd15 || m_axi_arlen == 8'd7)
  else begin
    izs_check_pkg::failures++;
    $error("%m: read length %0d", m_axi_arlen);
  end

  a_id_held_to_last :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> !id_free[r_id])
  else begin
    izs_check_pkg::failures++;
    $error("%m: beat of ID %0d after the ID was freed", r_id);
  end

  // BEATS
  a_tile_beat_filled :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire && tile_read[r_slot] |-> ##2 f_valid)
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile beat not passed to the fill port");
  end

  a_tile_beat_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && tile_read[r_slot] |-> ##2 {f_pos[2:0], f_half} == $past(
      r_beat, 2
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile beat placed at %0d of its burst", {f_pos[2:0], f_half});
  end

  a_tile_beat_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && tile_read[r_slot] |-> ##2 f_data == $past(
      m_axi_rdata, 2
  ) || f_data == '0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile beat data changed on its way to the fill port");
  end

  // FILL LEVELS
  a_fill_lo_free :
  assert property (@(posedge clk) disable iff (!rst_n) f_valid && !f_pos[10] |-> t2_lo_free)
  else begin
    izs_check_pkg::failures++;
    $error("%m: lower half filled while not free");
  end

  a_fill_hi_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_valid && f_pos[10] |-> t2_hi_free || f_pos[9:3] < t2_hi_limit)
  else begin
    izs_check_pkg::failures++;
    $error("%m: upper position %0d filled while not free", f_pos);
  end

  a_fill_close_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_done |-> (lo_seen || t2_lo_free) && (hi_seen || t2_hi_free))
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile closed before both halves were free");
  end

endmodule

bind izs_rdma izs_rdma_formal_chk u_izs_rdma_formal_chk (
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
