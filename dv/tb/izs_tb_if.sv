// Bus interfaces between the testbench classes and the engine's ports.
interface izs_spec_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic         tlast;
  logic [127:0] tdata;
  logic [  7:0] tuser;
endinterface

interface izs_cand_if (
    input logic clk
);
  logic         tvalid;
  logic         tready;
  logic [127:0] tdata;
  logic         tlast;
endinterface

interface izs_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface

interface izs_axi_if (
    input logic clk
);
  logic [  5:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [255:0] wdata;
  logic [ 31:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  5:0] bid;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;
  logic [  5:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         arvalid;
  logic         arready;
  logic [  5:0] rid;
  logic [255:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         rvalid;
  logic         rready;
endinterface

interface izs_rst_if (
    input logic clk
);
  logic rst_n;
  logic [39:0] mem_base;
  logic irq;
endinterface
