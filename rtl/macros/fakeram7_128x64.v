// Simulation model of the ASAP7 fakeram7_128x64 single-port macro.
module fakeram7_128x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 6:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  localparam WIDTH = 64;
  localparam DEPTH = 128;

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
