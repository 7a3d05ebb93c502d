// Assertions on the tile fetcher's read channels, fill port and carry stream.
module izs_rdma_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  5:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  5:0] m_axi_rid,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         f_valid,
    input logic [ 10:0] f_pos,
    input logic         t2_lo_free,
    input logic         t2_hi_free,
    input logic         f_done,
    input logic         cr_valid,
    input logic         cr_ready,
    input logic [274:0] cr_meta
);

  localparam int MAX_READS = 32;

  // OUTSTANDING READS
  logic [63:0] busy_ids;
  int          in_flight;
  int          beats_left     [64];
  int          in_flight_peak;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_ids <= '0;
      in_flight <= 0;
      in_flight_peak <= 0;
    end else begin
      logic [63:0] next_busy;
      int next_count;
      next_busy  = busy_ids;
      next_count = in_flight;
      if (m_axi_rvalid && m_axi_rready) begin
        assert (busy_ids[m_axi_rid])
        else $error("read data for ID %0d with no read outstanding", m_axi_rid);
        beats_left[m_axi_rid] = beats_left[m_axi_rid] - 1;
        assert (m_axi_rlast == (beats_left[m_axi_rid] == 0))
        else $error("RLAST of ID %0d at the wrong beat", m_axi_rid);
        if (m_axi_rlast) begin
          next_busy[m_axi_rid] = 1'b0;
          next_count = next_count - 1;
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        assert (!busy_ids[m_axi_arid])
        else $error("read ID %0d reused while outstanding", m_axi_arid);
        next_busy[m_axi_arid] = 1'b1;
        beats_left[m_axi_arid] = int'(m_axi_arlen) + 1;
        next_count = next_count + 1;
      end
      busy_ids  <= next_busy;
      in_flight <= next_count;
      if (next_count > in_flight_peak) in_flight_peak <= next_count;
    end
  end

  // READ ADDRESS CHANNEL
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ));

  a_ar_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid);

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01);

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:0]} + ({5'd0, m_axi_arlen} + 13'd1) * 13'd32) <= 13'd4096);

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= MAX_READS);

  // FILL PORT
  a_fill_lo :
  assert property (@(posedge clk) disable iff (!rst_n) f_valid && !f_pos[10] |-> t2_lo_free);

  a_fill_hi :
  assert property (@(posedge clk) disable iff (!rst_n) f_valid && f_pos[10] |-> t2_hi_free);

  a_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) f_done |-> !f_valid);

  // CARRY STREAM
  a_cr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cr_valid && !cr_ready |=> cr_valid && $stable(
      cr_meta
  ));

endmodule

bind izs_rdma izs_rdma_chk u_rdma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .f_valid(f_valid),
    .f_pos(f_pos),
    .t2_lo_free(t2_lo_free),
    .t2_hi_free(t2_hi_free),
    .f_done(f_done),
    .cr_valid(cr_valid),
    .cr_ready(cr_ready),
    .cr_meta({cr_tag, cr_tile, cr_trial, cr_beat, cr_err, cr_cold, cr_data})
);
