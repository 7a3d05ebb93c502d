// Contents-free stand-in of the single-port RAM wrapper for control proofs.
module izs_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // Read data is left free, so no property may rest on what the tile holds.
  wire [WIDTH-1:0] free_data;

  wire unused_inputs = &{1'b0, clk, en, we, addr, wdata};

  assign rdata = free_data;

endmodule
