// Proof harness of the flop FIFO, the RAM FIFO and the register slice against one contract.

module izs_fifo_formal #(
    parameter KIND = 0,  // 0 flop FIFO, 1 RAM FIFO, 2 register slice
    parameter WIDTH = 2,
    parameter DEPTH = 4,
    parameter LATENCY = 0,  // cycles a held word may wait for m_valid
    parameter FILL = 1  // offered cycles before every cycle must push and pop
) (
    input wire             clk,
    input wire             rst_n,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready,
    input wire             pick
);

  localparam SLOTS = KIND == 2 ? 2 : DEPTH;
  localparam LEVEL_W = $clog2(SLOTS + 1);
  localparam COUNT_W = 4;

  wire               s_ready;
  wire               m_valid;
  wire [  WIDTH-1:0] m_data;
  wire [LEVEL_W-1:0] level;

  wire               push = s_valid && s_ready;
  wire               pop = m_valid && m_ready;

  // DESIGN
  generate
    if (KIND == 0) begin : g_fifo
      izs_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data(s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data(m_data),
          .level(level)
      );
    end else if (KIND == 1) begin : g_fifo_ram
      izs_fifo_ram #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_dut (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data(s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data(m_data),
          .level(level)
      );
    end else begin : g_skid
      reg [LEVEL_W-1:0] held_reg;

      izs_skid #(
          .WIDTH(WIDTH)
      ) u_dut (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data(s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data(m_data)
      );

      // The slice has no level output, so the harness counts what it holds.
      always @(posedge clk) begin
        if (!rst_n) begin
          held_reg <= {LEVEL_W{1'b0}};
        end else begin
          held_reg <= held_reg + push - pop;
        end
      end

      assign level = held_reg;
    end
  endgenerate

  // RESET
  // The first cycle is a reset, and the design starts from arbitrary register values.
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // PRODUCER RULE
  reg             stalled_reg;
  reg [WIDTH-1:0] stalled_data_reg;

  always @(posedge clk) begin
    stalled_reg      <= rst_n && s_valid && !s_ready;
    stalled_data_reg <= s_data;
  end

  always @(*) begin
    if (rst_n && stalled_reg) begin
      assume (s_valid && s_data == stalled_data_reg);
    end
  end

  // WATCHED WORD
  // One word, chosen freely, is followed from its push to its pop. Its position counts the
  // words ahead of it, so it must leave exactly when that count reaches zero.
  reg                watching_reg;
  reg  [  WIDTH-1:0] watch_data_reg;
  reg  [LEVEL_W-1:0] watch_ahead_reg;

  wire               watch_start = push && pick && (!watching_reg || pop && watch_ahead_reg == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      watching_reg <= 1'b0;
    end else if (watch_start) begin
      watching_reg    <= 1'b1;
      watch_data_reg  <= s_data;
      watch_ahead_reg <= level - pop;
    end else if (watching_reg && pop) begin
      watching_reg    <= watch_ahead_reg != 0;
      watch_ahead_reg <= watch_ahead_reg - 1'b1;
    end
  end

  // PROGRESS COUNTERS
  reg  [COUNT_W-1:0] wait_reg;
  reg  [COUNT_W-1:0] offered_reg;
  reg  [LEVEL_W-1:0] level_past_reg;
  reg                push_past_reg;
  reg                pop_past_reg;
  reg                out_stalled_reg;
  reg  [  WIDTH-1:0] out_data_reg;
  reg                checked_reg;

  wire               starved = level != 0 && !m_valid;
  wire               offered = s_valid && m_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_reg    <= {COUNT_W{1'b0}};
      offered_reg <= {COUNT_W{1'b0}};
      checked_reg <= 1'b0;
    end else begin
      wait_reg    <= starved ? wait_reg + (wait_reg != {COUNT_W{1'b1}}) : {COUNT_W{1'b0}};
      offered_reg <= offered ? offered_reg + (offered_reg != {COUNT_W{1'b1}}) : {COUNT_W{1'b0}};
      checked_reg <= 1'b1;
    end
    level_past_reg  <= level;
    push_past_reg   <= push;
    pop_past_reg    <= pop;
    out_stalled_reg <= rst_n && m_valid && !m_ready;
    out_data_reg    <= m_data;
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      level_bound : assert (level <= SLOTS);
      ready_unless_full : assert (s_ready == (level != SLOTS));
      valid_only_held : assert (!m_valid || level != 0);
      watch_inside : assert (!watching_reg || watch_ahead_reg < level);
      watch_order :
      assert (!(watching_reg && watch_ahead_reg == 0 && m_valid) || m_data == watch_data_reg);
      latency_bound : assert (!(starved && wait_reg >= LATENCY));
      full_rate : assert (!(offered && offered_reg >= FILL - 1) || push && pop);
    end
    if (rst_n && checked_reg) begin
      level_step : assert (level == level_past_reg + push_past_reg - pop_past_reg);
    end
    if (rst_n && out_stalled_reg) begin
      output_held : assert (m_valid && m_data == out_data_reg);
    end
  end

endmodule
