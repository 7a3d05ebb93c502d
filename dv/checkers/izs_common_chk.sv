// Bound checkers of the shared FIFOs and the register slice.

module izs_fifo_chk #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_valid,
    input logic                       s_ready,
    input logic [          WIDTH-1:0] s_data,
    input logic                       m_valid,
    input logic                       m_ready,
    input logic [          WIDTH-1:0] m_data,
    input logic [$clog2(DEPTH+1)-1:0] level
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // LEVEL BOUNDS
  assert_level_max :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH)
  else begin
    izs_check_pkg::failures++;
    $error("%m: level %0d above depth %0d", level, DEPTH);
  end

  assert_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) level == DEPTH |-> !s_ready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: ready while full");
  end

  assert_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) level == 0 |-> !m_valid)
  else begin
    izs_check_pkg::failures++;
    $error("%m: valid while empty");
  end

  assert_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> level == $past(
      level
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: level does not follow pushes and pops");
  end

  // HANDSHAKES
  assert_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready |=> m_valid && m_data == $past(
      m_data
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: output changed while stalled");
  end

  assert_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_ready |=> s_valid && s_data == $past(
      s_data
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: producer changed a stalled input");
  end

endmodule

module izs_skid_chk #(
    parameter WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data
);

  // OCCUPANCY
  int unsigned held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 0;
    end else begin
      held <= held + (s_valid && s_ready) - (m_valid && m_ready);
    end
  end

  assert_held_max :
  assert property (@(posedge clk) disable iff (!rst_n) held <= 2)
  else begin
    izs_check_pkg::failures++;
    $error("%m: more than two entries held");
  end

  assert_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) held == 2 |-> !s_ready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: ready while full");
  end

  assert_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) held == 0 |-> !m_valid)
  else begin
    izs_check_pkg::failures++;
    $error("%m: valid while empty");
  end

  // HANDSHAKES
  assert_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready |=> m_valid && m_data == $past(
      m_data
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: output changed while stalled");
  end

  assert_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && !s_ready |=> s_valid && s_data == $past(
      s_data
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: producer changed a stalled input");
  end

endmodule

bind izs_fifo izs_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_izs_fifo_chk (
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

bind izs_fifo_ram izs_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_izs_fifo_chk (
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

bind izs_skid izs_skid_chk #(
    .WIDTH(WIDTH)
) u_izs_skid_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data(s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data(m_data)
);

module izs_fifo_ram_chk #(
    parameter DEPTH = 1024
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [      $clog2(DEPTH+1)-1:0] level,
    input logic [                      3:0] out_count,
    input logic [$clog2(DEPTH / 2 + 1)-1:0] lines,
    input logic                             flight,
    input logic                             pend_valid,
    input logic                             gather_valid
);

  // STORAGE ACCOUNTING
  assert_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= 8)
  else begin
    izs_check_pkg::failures++;
    $error("%m: output buffer holds %0d words", out_count);
  end

  assert_lines_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lines <= DEPTH / 2)
  else begin
    izs_check_pkg::failures++;
    $error("%m: array holds %0d lines", lines);
  end

  assert_words_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      level == out_count + 2 * flight + 2 * lines + 2 * pend_valid + gather_valid)
  else begin
    izs_check_pkg::failures++;
    $error("%m: level %0d differs from the words held", level);
  end

endmodule

bind izs_fifo_ram izs_fifo_ram_chk #(
    .DEPTH(DEPTH)
) u_izs_fifo_ram_chk (
    .clk(clk),
    .rst_n(rst_n),
    .level(level),
    .out_count(out_count_reg),
    .lines(lines_reg),
    .flight(flight_reg),
    .pend_valid(pend_valid_reg),
    .gather_valid(gather_valid_reg)
);
