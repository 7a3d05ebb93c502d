// Random reads and writes through the RAM wrapper at flop and macro shapes.

module ram_case #(
    parameter int WIDTH  = 16,
    parameter int DEPTH  = 64,
    parameter int CYCLES = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  izs_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // REFERENCE ARRAY
  logic [WIDTH-1:0] model[DEPTH];
  bit written[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known;
  bit read_seen;
  int cycle;
  int reads;

  initial begin
    done = 0;
    errors = 0;
    en = 0;
    we = 0;
    addr = '0;
    wdata = '0;
    cycle = 0;
    reads = 0;
    read_seen = 0;
    expected_known = 0;
    expected = '0;
  end

  // STIMULUS
  // The first part writes most addresses, the rest mixes reads, writes and idle cycles.
  always @(negedge clk) begin
    int roll;
    cycle <= cycle + 1;
    roll = $urandom % 100;
    en <= cycle < CYCLES / 4 ? roll < 90 : roll < 70;
    we <= cycle < CYCLES / 4 ? roll < 80 : roll < 30;
    addr <= ADDR_W'($urandom % DEPTH);
    wdata <= WIDTH'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    if (cycle >= CYCLES) done <= 1;
  end

  // CHECKS
  // Read data must appear the cycle after the read and hold through writes and idle cycles.
  always @(posedge clk) begin
    if (!done) begin
      if (read_seen && expected_known && rdata !== expected) begin
        $error("%m: rdata %h, expected %h", rdata, expected);
        errors++;
      end
      if (en && !we) begin
        read_seen = 1;
        expected_known = written[addr];
        expected = model[addr];
        reads++;
      end
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1;
      end
    end
  end

  always @(posedge done) begin
    if (reads < CYCLES / 10) begin
      $error("%m: only %0d reads", reads);
      errors++;
    end
  end

endmodule

module tb_izs_ram_sp;

  logic clk = 0;
  always #1 clk = !clk;

  localparam int CASES = 8;
  logic [CASES-1:0] done;
  int errors[CASES];

  // Flops
  ram_case #(
      .WIDTH(8),
      .DEPTH(16)
  ) c0 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  ram_case #(
      .WIDTH(32),
      .DEPTH(128)
  ) c1 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  ram_case #(
      .WIDTH(7),
      .DEPTH(100)
  ) c2 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  // Macros: one 2048x39, 12 rows of 256x128, 5 columns of 128x64, 4 of 256x256, 2048x39 two by two
  ram_case #(
      .WIDTH(18),
      .DEPTH(2048)
  ) c3 (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  ram_case #(
      .WIDTH(128),
      .DEPTH(3072)
  ) c4 (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  ram_case #(
      .WIDTH(300),
      .DEPTH(100)
  ) c5 (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );
  ram_case #(
      .WIDTH(256),
      .DEPTH(1024)
  ) c6 (
      .clk(clk),
      .done(done[6]),
      .errors(errors[6])
  );
  ram_case #(
      .WIDTH(40),
      .DEPTH(4000)
  ) c7 (
      .clk(clk),
      .done(done[7]),
      .errors(errors[7])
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
