// Random traffic through the flop FIFO, the RAM FIFO and the register slice.

module fifo_case #(
    parameter int KIND = 0,  // 0 flop FIFO, 1 RAM FIFO, 2 register slice
    parameter int WIDTH = 16,
    parameter int DEPTH = 4,
    parameter int CYCLES = 20000,
    parameter int VALID_PCT = 60,
    parameter int READY_PCT = 60
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);
  localparam int CAPACITY = KIND == 2 ? 2 : DEPTH;

  logic               rst_n;
  logic               s_valid;
  logic               s_ready;
  logic [  WIDTH-1:0] s_data;
  logic               m_valid;
  logic               m_ready;
  logic [  WIDTH-1:0] m_data;
  logic [LEVEL_W-1:0] level;

  generate
    if (KIND == 0) begin : g_fifo
      izs_fifo #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) dut (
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
      ) dut (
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
      izs_skid #(
          .WIDTH(WIDTH)
      ) dut (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(s_valid),
          .s_ready(s_ready),
          .s_data(s_data),
          .m_valid(m_valid),
          .m_ready(m_ready),
          .m_data(m_data)
      );
      assign level = '0;
    end
  endgenerate

  // REFERENCE QUEUE
  logic [WIDTH-1:0] model[$];
  int cycle;
  int pops;
  int wait_cycles;
  int phase;
  int valid_pct;
  int ready_pct;
  int full_cycles;
  int full_pops;
  int peak;
  logic accepted;

  initial begin
    done = 0;
    errors = 0;
    rst_n = 0;
    s_valid = 0;
    s_data = '0;
    m_ready = 0;
    cycle = 0;
    pops = 0;
    wait_cycles = 0;
    phase = 0;
    full_cycles = 0;
    full_pops = 0;
    peak = 0;
    accepted = 0;
  end

  // STIMULUS
  // Phases: random, fill with a slow reader, drain with a slow writer, full rate, random with a reset.
  always @(negedge clk) begin
    bit reset_next;
    cycle <= cycle + 1;
    phase = cycle * 5 / CYCLES;
    case (phase)
      0: begin
        valid_pct = VALID_PCT;
        ready_pct = READY_PCT;
      end
      1: begin
        valid_pct = 90;
        ready_pct = cycle % 400 < 300 ? 5 : 95;
      end
      2: begin
        valid_pct = cycle % 400 < 300 ? 5 : 95;
        ready_pct = 90;
      end
      3: begin
        valid_pct = 100;
        ready_pct = 100;
      end
      default: begin
        valid_pct = VALID_PCT;
        ready_pct = READY_PCT;
      end
    endcase

    // The driver may offer a word in the first cycle after a reset.
    reset_next = cycle < 4 || (cycle >= CYCLES * 9 / 10 && cycle < CYCLES * 9 / 10 + 3);
    rst_n <= !reset_next;

    if (reset_next) begin
      s_valid <= 0;
    end else if (!s_valid || accepted || !rst_n) begin
      s_valid <= ($urandom % 100) < valid_pct;
      s_data  <= WIDTH'({$urandom, $urandom});
    end
    m_ready <= ($urandom % 100) < ready_pct;
    if (cycle >= CYCLES) done <= 1;
  end

  // CHECKS
  always @(posedge clk) begin
    accepted = 0;
    if (!rst_n) begin
      model.delete();
      wait_cycles = 0;
    end else if (!done) begin
      if (KIND != 2 && level !== LEVEL_W'(model.size())) begin
        $error("%m: level %0d, expected %0d", level, model.size());
        errors++;
      end
      if (s_ready !== (model.size() < CAPACITY)) begin
        $error("%m: s_ready %b with %0d held", s_ready, model.size());
        errors++;
      end
      if (KIND != 1 && m_valid !== (model.size() > 0)) begin
        $error("%m: m_valid %b with %0d held", m_valid, model.size());
        errors++;
      end
      if (KIND == 1 && m_valid !== 1'b0 && model.size() == 0) begin
        $error("%m: m_valid %b while empty", m_valid);
        errors++;
      end
      wait_cycles = (model.size() > 0 && m_valid !== 1'b1) ? wait_cycles + 1 : 0;
      if (wait_cycles > 3) begin
        $error("%m: data held for %0d cycles without m_valid", wait_cycles);
        errors++;
      end
      if (m_valid === 1'b1 && model.size() > 0 && m_data !== model[0]) begin
        $error("%m: m_data %h, expected %h", m_data, model[0]);
        errors++;
      end
      if (phase == 3 && cycle % (CYCLES / 5) >= 50) begin
        full_cycles++;
        if (m_valid && m_ready) full_pops++;
      end
      if (model.size() > peak) peak = model.size();
      if (s_valid && s_ready) begin
        model.push_back(s_data);
        accepted = 1;
      end
      if (m_valid && m_ready && model.size() > 0) begin
        void'(model.pop_front());
        pops++;
      end
    end
  end

  // THROUGHPUT
  always @(posedge done) begin
    // A single flop entry cannot be written while it is read, so it runs at half rate.
    if (full_pops != (KIND == 0 && DEPTH == 1 ? (full_cycles + 1) / 2 : full_cycles)) begin
      $error("%m: %0d words in %0d cycles at full rate", full_pops, full_cycles);
      errors++;
    end
    if (peak != CAPACITY) begin
      $error("%m: never full, peak %0d", peak);
      errors++;
    end
    if (pops < CYCLES / 5) begin
      $error("%m: only %0d words passed", pops);
      errors++;
    end
    $display("%m: %0d words, full rate %0d of %0d cycles", pops, full_pops, full_cycles);
  end

endmodule

module tb_izs_fifo;

  logic clk = 0;
  always #1 clk = !clk;

  localparam int CASES = 4;
  logic [CASES-1:0] done;
  int errors[CASES];

  fifo_case #(
      .KIND (0),
      .WIDTH(16),
      .DEPTH(1)
  ) c0 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  fifo_case #(
      .KIND (0),
      .WIDTH(8),
      .DEPTH(2)
  ) c1 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  fifo_case #(
      .KIND (0),
      .WIDTH(33),
      .DEPTH(5)
  ) c2 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  fifo_case #(
      .KIND (0),
      .WIDTH(16),
      .DEPTH(16)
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
        repeat (200000) @(posedge clk);
        $fatal(1, "watchdog: cases did not finish");
      end
    join_any
    repeat (2) @(posedge clk);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total + izs_check_pkg::failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d mismatches and %0d assertion failures", total, izs_check_pkg::failures);
    $finish;
  end

endmodule

module tb_izs_fifo_ram;

  logic clk = 0;
  always #1 clk = !clk;

  localparam int CASES = 4;
  logic [CASES-1:0] done;
  int errors[CASES];

  fifo_case #(
      .KIND (1),
      .WIDTH(16),
      .DEPTH(4)
  ) c0 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  fifo_case #(
      .KIND (1),
      .WIDTH(12),
      .DEPTH(22)
  ) c1 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  fifo_case #(
      .KIND (1),
      .WIDTH(64),
      .DEPTH(256)
  ) c2 (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  fifo_case #(
      .KIND  (1),
      .WIDTH (128),
      .DEPTH (3072),
      .CYCLES(40000)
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
        repeat (200000) @(posedge clk);
        $fatal(1, "watchdog: cases did not finish");
      end
    join_any
    repeat (2) @(posedge clk);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total + izs_check_pkg::failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d mismatches and %0d assertion failures", total, izs_check_pkg::failures);
    $finish;
  end

endmodule

module tb_izs_skid;

  logic clk = 0;
  always #1 clk = !clk;

  localparam int CASES = 2;
  logic [CASES-1:0] done;
  int errors[CASES];

  fifo_case #(
      .KIND (2),
      .WIDTH(16)
  ) c0 (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  fifo_case #(
      .KIND (2),
      .WIDTH(1)
  ) c1 (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  // WATCHDOG
  initial begin
    int total;
    fork
      wait (&done);
      begin
        repeat (200000) @(posedge clk);
        $fatal(1, "watchdog: cases did not finish");
      end
    join_any
    repeat (2) @(posedge clk);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total + izs_check_pkg::failures == 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d mismatches and %0d assertion failures", total, izs_check_pkg::failures);
    $finish;
  end

endmodule
