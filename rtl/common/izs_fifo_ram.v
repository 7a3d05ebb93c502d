// RAM-based FIFO with first-word fall-through and a full-rate single-port array.
module izs_fifo_ram #(
    parameter WIDTH = 32,
    parameter DEPTH = 1024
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

  // The array stores lines of two words, so one write and one read every second cycle keep up
  // with a push and a pop every cycle on a single port.
  localparam LINES = DEPTH / 2;
  localparam LINE_W = 2 * WIDTH;
  localparam LINE_PTR_W = $clog2(LINES);
  localparam LINE_CNT_W = $clog2(LINES + 1);
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam OUT_DEPTH = 8;
  localparam OUT_PTR_W = 3;
  localparam OUT_CNT_W = 4;
  localparam integer LAST_INDEX = LINES - 1;
  localparam [LINE_PTR_W-1:0] LAST_LINE = LAST_INDEX[LINE_PTR_W-1:0];
  localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];
  localparam [OUT_CNT_W-1:0] OUT_FULL = OUT_DEPTH;

  generate
    if (DEPTH % 2 != 0 || DEPTH < 4) begin : g_bad_depth
      izs_fifo_ram_depth_must_be_even_and_at_least_4 u_check ();
    end
  endgenerate

  reg  [   LEVEL_W-1:0] level_reg;
  reg                   gather_valid_reg;
  reg  [     WIDTH-1:0] gather_data_reg;
  reg                   pend_valid_reg;
  reg  [    LINE_W-1:0] pend_data_reg;
  reg  [LINE_PTR_W-1:0] line_wr_ptr_reg;
  reg  [LINE_PTR_W-1:0] line_rd_ptr_reg;
  reg  [LINE_CNT_W-1:0] lines_reg;
  reg                   flight_reg;
  reg  [     WIDTH-1:0] out_mem                   [0:OUT_DEPTH-1];
  reg  [ OUT_PTR_W-1:0] out_wr_ptr_reg;
  reg  [ OUT_PTR_W-1:0] out_rd_ptr_reg;
  reg  [ OUT_CNT_W-1:0] out_count_reg;
  wire [    LINE_W-1:0] ram_rdata;

  wire                  push = s_valid && s_ready;
  wire                  pop = m_valid && m_ready;

  assign s_ready = level_reg != FULL;
  assign m_valid = out_count_reg != {OUT_CNT_W{1'b0}};
  assign m_data  = out_mem[out_rd_ptr_reg];
  assign level   = level_reg;

  // ARRAY ACCESS
  // A pending line is written first, which happens at most every second cycle.
  wire [OUT_CNT_W-1:0] out_claimed = out_count_reg + (flight_reg ? 4'd4 : 4'd2);
  wire out_room = out_claimed <= OUT_FULL;
  wire do_write = pend_valid_reg;
  wire do_read = !pend_valid_reg && lines_reg != {LINE_CNT_W{1'b0}} && out_room;

  izs_ram_sp #(
      .WIDTH(LINE_W),
      .DEPTH(LINES)
  ) u_ram (
      .clk(clk),
      .en(do_write || do_read),
      .we(do_write),
      .addr(do_write ? line_wr_ptr_reg : line_rd_ptr_reg),
      .wdata(pend_data_reg),
      .rdata(ram_rdata)
  );

  // GATHER
  // A lone word bypasses the array once everything older has left it.
  wire drain = gather_valid_reg && !pend_valid_reg && !flight_reg &&
      lines_reg == {LINE_CNT_W{1'b0}} && out_count_reg != OUT_FULL;
  wire line_done = gather_valid_reg && !drain && push;

  always @(posedge clk) begin
    if (!rst_n) begin
      gather_valid_reg <= 1'b0;
      pend_valid_reg   <= 1'b0;
    end else begin
      pend_valid_reg <= line_done;
      if (push) begin
        gather_valid_reg <= !line_done;
      end else if (drain) begin
        gather_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (push && !line_done) begin
      gather_data_reg <= s_data;
    end
    if (line_done) begin
      pend_data_reg <= {s_data, gather_data_reg};
    end
  end

  // LINE POINTERS
  always @(posedge clk) begin
    if (!rst_n) begin
      line_wr_ptr_reg <= {LINE_PTR_W{1'b0}};
      line_rd_ptr_reg <= {LINE_PTR_W{1'b0}};
      lines_reg       <= {LINE_CNT_W{1'b0}};
      flight_reg      <= 1'b0;
    end else begin
      flight_reg <= do_read;
      if (do_write) begin
        line_wr_ptr_reg <= line_wr_ptr_reg == LAST_LINE ? {LINE_PTR_W{1'b0}} : line_wr_ptr_reg + 1'b1;
      end
      if (do_read) begin
        line_rd_ptr_reg <= line_rd_ptr_reg == LAST_LINE ? {LINE_PTR_W{1'b0}} : line_rd_ptr_reg + 1'b1;
      end
      if (do_write && !do_read) begin
        lines_reg <= lines_reg + 1'b1;
      end else if (do_read && !do_write) begin
        lines_reg <= lines_reg - 1'b1;
      end
    end
  end

  // OUTPUT BUFFER
  wire [OUT_PTR_W-1:0] out_wr_next = out_wr_ptr_reg + 1'b1;

  always @(posedge clk) begin
    if (flight_reg) begin
      out_mem[out_wr_ptr_reg] <= ram_rdata[WIDTH-1:0];
      out_mem[out_wr_next]    <= ram_rdata[LINE_W-1:WIDTH];
    end else if (drain) begin
      out_mem[out_wr_ptr_reg] <= gather_data_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_wr_ptr_reg <= {OUT_PTR_W{1'b0}};
      out_rd_ptr_reg <= {OUT_PTR_W{1'b0}};
      out_count_reg  <= {OUT_CNT_W{1'b0}};
    end else begin
      if (flight_reg) begin
        out_wr_ptr_reg <= out_wr_ptr_reg + 3'd2;
      end else if (drain) begin
        out_wr_ptr_reg <= out_wr_next;
      end
      if (pop) begin
        out_rd_ptr_reg <= out_rd_ptr_reg + 1'b1;
      end
      out_count_reg <= out_count_reg + (flight_reg ? 4'd2 : {3'd0, drain}) - {3'd0, pop};
    end
  end

  // LEVEL
  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= {LEVEL_W{1'b0}};
    end else if (push && !pop) begin
      level_reg <= level_reg + 1'b1;
    end else if (pop && !push) begin
      level_reg <= level_reg - 1'b1;
    end
  end

endmodule
