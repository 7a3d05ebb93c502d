// Divider against integer division over random and corner operands.

module div_case #(
    parameter int NUM_W  = 32,
    parameter int DEN_W  = 16,
    parameter int QUO_W  = 16,
    parameter int TAG_W  = 4,
    parameter int CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int LATENCY = QUO_W + 2;

  logic             rst_n;
  logic             in_valid;
  logic [NUM_W-1:0] in_num;
  logic [DEN_W-1:0] in_den;
  logic [TAG_W-1:0] in_tag;
  logic             out_valid;
  logic [QUO_W-1:0] out_quo;
  logic [TAG_W-1:0] out_tag;

  izs_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .QUO_W(QUO_W),
      .TAG_W(TAG_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_num(in_num),
      .in_den(in_den),
      .in_tag(in_tag),
      .out_valid(out_valid),
      .out_quo(out_quo),
      .out_tag(out_tag)
  );

  // REFERENCE
  function automatic logic [QUO_W-1:0] reference(logic [NUM_W-1:0] num, logic [DEN_W-1:0] den);
    longint unsigned quotient;
    longint unsigned limit;
    limit = (64'd1 << QUO_W) - 1;
    if (den == 0) return QUO_W'(limit);
    quotient = 64'(num) / 64'(den);
    return QUO_W'(quotient > limit ? limit : quotient);
  endfunction

  function automatic logic [NUM_W-1:0] random_num();
    return NUM_W'({$urandom, $urandom});
  endfunction

  function automatic logic [DEN_W-1:0] random_den();
    logic [DEN_W-1:0] value;
    value = DEN_W'({$urandom, $urandom});
    // Short divisors as often as long ones
    return value >> ($urandom % DEN_W);
  endfunction

  // Operands near the quotient limit and the extremes
  function automatic void corner(int pick, output logic [NUM_W-1:0] num,
                                 output logic [DEN_W-1:0] den);
    logic [127:0] product;
    den = random_den();
    case (pick % 12)
      0: begin
        num = '0;
      end
      1: begin
        num = '1;
      end
      2: begin
        num = random_num();
        den = '0;
      end
      3: begin
        num = random_num();
        den = 1;
      end
      4: begin
        num = random_num();
        den = '1;
      end
      5, 6, 7: begin
        product = 128'(den) << QUO_W;
        num = NUM_W'(product - (pick % 3));
        if (product - (pick % 3) > {NUM_W{1'b1}}) num = '1;
      end
      8, 9: begin
        product = 128'(den) * 128'($urandom % (1 << QUO_W)) + (pick % 2);
        num = NUM_W'(product);
      end
      10: begin
        num = '1;
        den = 1;
      end
      default: begin
        num = '0;
        den = '0;
      end
    endcase
  endfunction

  logic [QUO_W-1:0] expected_quo[$];
  logic [TAG_W-1:0] expected_tag[$];
  int expected_cycle[$];
  int cycle;
  int results;

  initial begin
    done = 0;
    errors = 0;
    rst_n = 0;
    in_valid = 0;
    in_num = '0;
    in_den = '0;
    in_tag = '0;
    cycle = 0;
    results = 0;
  end

  // STIMULUS
  always @(negedge clk) begin
    bit reset_next;
    logic [NUM_W-1:0] num;
    logic [DEN_W-1:0] den;
    cycle <= cycle + 1;
    reset_next = cycle < 3 || (cycle >= CYCLES / 2 && cycle < CYCLES / 2 + 2);
    rst_n <= !reset_next;
    in_valid <= !reset_next && cycle < CYCLES && ($urandom % 100) < (cycle < CYCLES / 4 ? 50 : 100);
    if ($urandom % 3 == 0) corner($urandom % 12, num, den);
    else begin
      num = random_num();
      den = random_den();
    end
    in_num <= num;
    in_den <= den;
    in_tag <= TAG_W'($urandom);
    if (cycle >= CYCLES + LATENCY + 4) done <= 1;
  end

  // CHECKS
  always @(posedge clk) begin
    if (!rst_n) begin
      expected_quo.delete();
      expected_tag.delete();
      expected_cycle.delete();
    end else begin
      if (out_valid !== (expected_cycle.size() > 0 && expected_cycle[0] == cycle)) begin
        $error("%m: out_valid %b at cycle %0d", out_valid, cycle);
        errors++;
      end
      if (out_valid === 1'b1 && expected_quo.size() > 0) begin
        if (out_quo !== expected_quo[0] || out_tag !== expected_tag[0]) begin
          $error("%m: quotient %h tag %h, expected %h tag %h", out_quo, out_tag, expected_quo[0],
                 expected_tag[0]);
          errors++;
        end
        void'(expected_quo.pop_front());
        void'(expected_tag.pop_front());
        void'(expected_cycle.pop_front());
        results++;
      end
      if (in_valid) begin
        expected_quo.push_back(reference(in_num, in_den));
        expected_tag.push_back(in_tag);
        expected_cycle.push_back(cycle + LATENCY);
      end
    end
  end

  always @(posedge done) begin
    if (results < CYCLES / 2 || expected_quo.size() != 0) begin
      $error("%m: %0d results, %0d missing", results, expected_quo.size());
      errors++;
    end
    $display("%m: %0d quotients", results);
  end

endmodule

module tb_izs_div;

  logic clk = 0;
  always #1 clk = !clk;

  localparam int CASES = 4;
  logic [CASES-1:0] done;
  int errors[CASES];

  div_case #(
      .NUM_W(32),
      .DEN_W(16),
      .QUO_W(16),
      .TAG_W(4)
  ) c0 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  div_case #(
      .NUM_W(56),
      .DEN_W(32),
      .QUO_W(16),
      .TAG_W(8)
  ) c1 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  div_case #(
      .NUM_W(8),
      .DEN_W(12),
      .QUO_W(10),
      .TAG_W(1)
  ) c2 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  div_case #(
      .NUM_W(24),
      .DEN_W(8),
      .QUO_W(16),
      .TAG_W(2)
  ) c3 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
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
