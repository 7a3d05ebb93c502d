// Median of five against a sort of the same five values.

module median_case #(
    parameter int WIDTH  = 16,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int LATENCY = 3;

  logic               rst_n;
  logic               in_valid;
  logic [5*WIDTH-1:0] in_data;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;

  izs_median5 #(
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_data(out_data)
  );

  // REFERENCE
  function automatic logic [WIDTH-1:0] reference(logic [5*WIDTH-1:0] data);
    logic [WIDTH-1:0] values[5];
    logic [WIDTH-1:0] swap;
    for (int i = 0; i < 5; i++) values[i] = data[i*WIDTH+:WIDTH];
    for (int i = 1; i < 5; i++) begin
      for (int j = i; j > 0 && values[j-1] > values[j]; j--) begin
        swap = values[j];
        values[j] = values[j-1];
        values[j-1] = swap;
      end
    end
    return values[2];
  endfunction

  logic [WIDTH-1:0] expected[$];
  int expected_cycle[$];
  int cycle;
  int results;

  initial begin
    done = 0;
    errors = 0;
    rst_n = 0;
    in_valid = 0;
    in_data = '0;
    cycle = 0;
    results = 0;
  end

  // STIMULUS
  // Values come from a narrow range half of the time, so ties are common.
  always @(negedge clk) begin
    bit reset_next;
    logic [5*WIDTH-1:0] data;
    int unsigned span;
    cycle <= cycle + 1;
    reset_next = cycle < 3 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2);
    rst_n <= !reset_next;
    in_valid <= !reset_next && cycle < CYCLES && ($urandom % 100) < (cycle < CYCLES / 4 ? 40 : 100);
    span = $urandom % 2 ? 4 : 0;
    for (int i = 0; i < 5; i++) begin
      data[i*WIDTH+:WIDTH] = span != 0 ? WIDTH'($urandom % span) : WIDTH'($urandom);
    end
    if ($urandom % 20 == 0) data = '1;
    in_data <= data;
    if (cycle >= CYCLES + LATENCY + 4) done <= 1;
  end

  // CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
      expected_cycle.delete();
    end else begin
      if (out_valid !== (expected_cycle.size() > 0 && expected_cycle[0] == cycle)) begin
        $error("%m: out_valid %b at cycle %0d", out_valid, cycle);
        errors++;
      end
      if (out_valid === 1'b1 && expected.size() > 0) begin
        if (out_data !== expected[0]) begin
          $error("%m: median %h, expected %h", out_data, expected[0]);
          errors++;
        end
        void'(expected.pop_front());
        void'(expected_cycle.pop_front());
        results++;
      end
      if (in_valid) begin
        expected.push_back(reference(in_data));
        expected_cycle.push_back(cycle + LATENCY);
      end
    end
  end

  always @(posedge done) begin
    if (results < CYCLES / 2 || expected.size() != 0) begin
      $error("%m: %0d results, %0d missing", results, expected.size());
      errors++;
    end
    $display("%m: %0d medians", results);
  end

endmodule

module tb_izs_median5;

  logic clk = 0;
  always #1 clk = !clk;

  localparam int CASES = 3;
  logic [CASES-1:0] done;
  int errors[CASES];

  median_case #(
      .WIDTH(16)
  ) c0 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  median_case #(
      .WIDTH(3)
  ) c1 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  median_case #(
      .WIDTH(20)
  ) c2 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  // WATCHDOG
  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (100000) @(posedge clk);
        $fatal(1, "watchdog: cases did not finish");
      end
    join_any
    repeat (2) @(posedge clk);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("TEST PASSED");
    else $error("%0d mismatches", total);
    $finish;
  end

endmodule
