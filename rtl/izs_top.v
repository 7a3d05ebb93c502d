// Single-pulse search engine top level, ports only until the units are joined.
`include "izs_defs.vh"

module izs_top #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // SPECTRUM STREAM
    input  wire         s_axis_spec_tvalid,
    output wire         s_axis_spec_tready,
    input  wire         s_axis_spec_tlast,
    input  wire [127:0] s_axis_spec_tdata,
    input  wire [  7:0] s_axis_spec_tuser,

    // MEMORY WRITE ADDRESS
    output wire [`IZS_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `IZS_ADDR_W-1:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,

    // MEMORY WRITE DATA
    output wire [`IZS_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [               31:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,

    // MEMORY WRITE RESPONSE
    input  wire [`IZS_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,

    // MEMORY READ ADDRESS
    output wire [`IZS_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `IZS_ADDR_W-1:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,

    // MEMORY READ DATA
    input  wire [  `IZS_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`IZS_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // CANDIDATE STREAM
    output wire                  m_axis_cand_tvalid,
    input  wire                  m_axis_cand_tready,
    output wire [`IZS_REC_W-1:0] m_axis_cand_tdata,
    output wire                  m_axis_cand_tlast,

    // REGISTERS
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire irq
);

  // TIE-OFFS
  assign s_axis_spec_tready = 1'b0;

  assign m_axi_awid = {`IZS_AXI_ID_W{1'b0}};
  assign m_axi_awaddr = {`IZS_ADDR_W{1'b0}};
  assign m_axi_awlen = 8'd0;
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awvalid = 1'b0;

  assign m_axi_wdata = {`IZS_AXI_DATA_W{1'b0}};
  assign m_axi_wstrb = {32{1'b1}};
  assign m_axi_wlast = 1'b0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b1;

  assign m_axi_arid = {`IZS_AXI_ID_W{1'b0}};
  assign m_axi_araddr = {`IZS_ADDR_W{1'b0}};
  assign m_axi_arlen = 8'd0;
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = 1'b1;

  assign m_axis_cand_tvalid = 1'b0;
  assign m_axis_cand_tdata = {`IZS_REC_W{1'b0}};
  assign m_axis_cand_tlast = 1'b0;

  assign s_apb_prdata = 32'd0;
  assign s_apb_pready = 1'b1;
  assign s_apb_pslverr = 1'b0;

  assign irq = 1'b0;

endmodule
