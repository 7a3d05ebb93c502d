// Simulation form of the FIFO and register slice proofs, bound to every instance.

module izs_fifo_formal_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int KIND = 0,  // 0 flop FIFO, 1 RAM FIFO, 2 register slice
    parameter int LATENCY = 0,  // cycles a held word may wait for m_valid
    parameter int FILL = 2,  // offered cycles before every cycle must push and pop, 0 for none
    parameter int LEVEL_W = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               s_valid,
    input logic               s_ready,
    input logic [  WIDTH-1:0] s_data,
    input logic               m_valid,
    input logic               m_ready,
    input logic [  WIDTH-1:0] m_data,
    input logic [LEVEL_W-1:0] level
);

  localparam int Slots = KIND == 2 ? 2 : DEPTH;

  logic push;
  logic pop;
  logic starved;
  logic offered;

  assign push = s_valid && s_ready;
  assign pop = m_valid && m_ready;
  assign offered = s_valid && m_ready;

  // SHADOW QUEUE
  // Every word is followed, which is the watched-word proof taken for all words at once.
  logic [WIDTH-1:0] ring[Slots+1];
  int unsigned wr_index;
  int unsigned rd_index;
  int unsigned held;
  int unsigned starved_run;

  assign starved = held != 0 && !m_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_index <= 0;
      rd_index <= 0;
      held <= 0;
      starved_run <= 0;
    end else begin
      if (push) begin
        ring[wr_index] <= s_data;
        wr_index <= wr_index == Slots ? 0 : wr_index + 1;
      end
      if (pop) begin
        rd_index <= rd_index == Slots ? 0 : rd_index + 1;
      end
      held <= held + 32'(push) - 32'(pop);
      starved_run <= starved ? starved_run + 1 : 0;
    end
  end

  // LEVEL
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= Slots)
  else begin
    izs_check_pkg::failures++;
    $error("%m: %0d words held, capacity %0d", held, Slots);
  end

  a_level_match :
  assert property (@(posedge clk) disable iff (!rst_n) KIND == 2 || level == LEVEL_W'(held))
  else begin
    izs_check_pkg::failures++;
    $error("%m: level %0d, %0d words held", level, held);
  end

  a_ready_unless_full :
  assert property (@(posedge clk) disable iff (!rst_n) s_ready == (held != Slots))
  else begin
    izs_check_pkg::failures++;
    $error("%m: ready %0b with %0d of %0d words held", s_ready, held, Slots);
  end

  a_valid_only_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> held != 0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: valid while empty");
  end

  // ORDER
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_data == ring[rd_index])
  else begin
    izs_check_pkg::failures++;
    $error("%m: output word %h, expected %h", m_data, ring[rd_index]);
  end

  a_output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready |=> m_valid && m_data == $past(
      m_data
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: output changed while stalled");
  end

  // PROGRESS
  a_latency_bound :
  assert property (@(posedge clk) disable iff (!rst_n) starved |-> starved_run < LATENCY)
  else begin
    izs_check_pkg::failures++;
    $error("%m: %0d words held without valid for %0d cycles", $sampled(held),
           $sampled(starved_run) + 1);
  end

  generate
    if (FILL > 0) begin : g_full_rate
      a_full_rate :
      assert property (@(posedge clk) disable iff (!rst_n) offered [* FILL] |-> push && pop)
      else begin
        izs_check_pkg::failures++;
        $error("%m: push %0b pop %0b after %0d offered cycles", push, pop, FILL);
      end
    end
  endgenerate

endmodule

bind izs_fifo izs_fifo_formal_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .KIND   (0),
    .LATENCY(0),
    .FILL   (DEPTH > 1 ? 2 : 0),
    .LEVEL_W($clog2(DEPTH + 1))
) u_izs_fifo_formal_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);

bind izs_fifo_ram izs_fifo_formal_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .KIND   (1),
    .LATENCY(1),
    .FILL   (6),
    .LEVEL_W($clog2(DEPTH + 1))
) u_izs_fifo_formal_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (level)
);

bind izs_skid izs_fifo_formal_chk #(
    .WIDTH  (WIDTH),
    .DEPTH  (2),
    .KIND   (2),
    .LATENCY(0),
    .FILL   (2),
    .LEVEL_W(1)
) u_izs_fifo_formal_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .level  (1'b0)
);
