// Simulation model of the ASAP7 fakeram7_256x256 single-port macro.
module fakeram7_256x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  7:0] addr_in,
    input  wire [255:0] wd_in,
    output reg  [255:0] rd_out
);

  localparam WIDTH = 256;
  localparam DEPTH = 256;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Read data is only defined after a read, so writes and idle cycles leave it unknown.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out <= {WIDTH{1'bx}};
      end else begin
        rd_out <= mem[addr_in];
      end
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
