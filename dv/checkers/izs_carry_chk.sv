// Bound checker of the carry records at the memory port: no record is read while its write waits.
`include "izs_defs.vh"

module izs_carry_chk #(
    parameter int MAX_BEAMS = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [`IZS_ADDR_W-1:0] cfg_mem_base,
    input logic [`IZS_ADDR_W-1:0] m_axi_awaddr,
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic [`IZS_ADDR_W-1:0] m_axi_araddr,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready
);

  localparam logic [`IZS_ADDR_W-1:0] CarryOffset = MAX_BEAMS * (40'd1 << `IZS_BEAM_REGION_SHIFT);

  // WRITES WITHOUT A RESPONSE
  // Every write uses ID 0, so responses return in address order and the oldest write is answered
  // first. Block and carry bursts share the queue, and only carry addresses are compared.
  logic [`IZS_ADDR_W-1:0] open_q[$];

  function automatic bit in_carry(logic [`IZS_ADDR_W-1:0] addr);
    return addr - cfg_mem_base >= CarryOffset;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      open_q.delete();
    end else begin
      if (m_axi_arvalid && m_axi_arready && in_carry(m_axi_araddr)) begin
        foreach (open_q[i]) begin
          assert (open_q[i] != m_axi_araddr)
          else $error("%m: carry record %h read before the response of its write", m_axi_araddr);
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (open_q.size() == 0) $error("%m: write response with no write outstanding");
        else void'(open_q.pop_front());
      end
      if (m_axi_awvalid && m_axi_awready) open_q.push_back(m_axi_awaddr);
    end
  end

endmodule

bind izs_top izs_carry_chk #(
    .MAX_BEAMS(MAX_BEAMS)
) u_carry_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_mem_base(cfg_mem_base),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready)
);
