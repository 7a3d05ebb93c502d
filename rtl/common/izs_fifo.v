// Flop FIFO with first-word fall-through.
module izs_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [          WIDTH-1:0] s_data,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [          WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH+1)-1:0] level
);

  localparam PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];
  localparam integer DEPTH_COUNT = DEPTH;
  localparam [LEVEL_W-1:0] FULL = DEPTH_COUNT[LEVEL_W-1:0];

  reg  [  WIDTH-1:0] mem                       [0:DEPTH-1];
  reg  [  PTR_W-1:0] wr_ptr_reg;
  reg  [  PTR_W-1:0] rd_ptr_reg;
  reg  [LEVEL_W-1:0] level_reg;

  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;

  assign s_ready = level_reg != FULL;
  assign m_valid = level_reg != {LEVEL_W{1'b0}};
  assign m_data  = mem[rd_ptr_reg];
  assign level   = level_reg;

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_reg] <= s_data;
    end
  end

  // POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg == LAST ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg <= rd_ptr_reg == LAST ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (push && !pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (pop && !push) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

endmodule
