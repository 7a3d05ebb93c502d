// Proof harness of the start, done and blocking contract of the level-2 drain.
`include "izs_defs.vh"

module izs_tree2_drain_formal (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   start,
    input wire [`IZS_TPOS_W-1:0] start_vend,
    input wire                   idle,
    input wire                   issue_done,
    input wire                   lower_blocked,
    input wire                   upper_blocked,
    input wire [           31:0] rd_en,
    input wire [            8:0] rd_addr,
    input wire [            6:0] passed_groups
);

  // RESET
  reg started_reg = 1'b0;
  reg checked_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    checked_reg <= started_reg && rst_n;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // VALID RANGE
  localparam [`IZS_TPOS_W-1:0] FIRST_VEND = 1024;
  localparam [`IZS_TPOS_W-1:0] LAST_VEND = 2047;

  // A tile handed to the drain reaches into the upper half.
  always @(*) begin
    if (start) begin
      assume (start_vend >= FIRST_VEND && start_vend <= LAST_VEND);
    end
  end

  // ISSUE WINDOW
  // A drain issues from the cycle after an accepted start up to its done pulse.
  reg issuing_reg;
  reg accepted_past_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      issuing_reg <= 1'b0;
    end else if (start && idle) begin
      issuing_reg <= 1'b1;
    end else if (issue_done) begin
      issuing_reg <= 1'b0;
    end
    accepted_past_reg <= start && idle;
  end

  // PASSED BURSTS
  reg [6:0] passed_past_reg;
  reg issuing_past_reg;

  always @(posedge clk) begin
    passed_past_reg  <= passed_groups;
    issuing_past_reg <= issuing_reg && !issue_done && !(start && idle);
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      drain_lower_blocked : assert (!lower_blocked || rd_en[15:0] == 16'd0);
      drain_upper_blocked : assert (!upper_blocked || rd_en[31:16] == 16'd0);
      drain_reads_in_window : assert (rd_en == 32'd0 || issuing_reg && !issue_done);
      drain_done_in_window : assert (!issue_done || issuing_reg);
      drain_busy_in_window : assert (!issuing_reg || !idle);
      drain_passed_in_window : assert (passed_groups == 7'd0 || issuing_reg && !issue_done);
      drain_reads_upper : assert (rd_en == 32'd0 || rd_addr[8]);
      drain_reads_ahead : assert (rd_en == 32'd0 || rd_addr[7:1] >= passed_groups);
    end
    if (rst_n && checked_reg) begin
      drain_leaves_idle : assert (!accepted_past_reg || !idle);
      drain_passed_rises :
      assert (!(issuing_past_reg && issuing_reg && !issue_done) || passed_groups >= passed_past_reg);
    end
  end

endmodule

bind izs_tree2_drain izs_tree2_drain_formal u_formal (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .start_vend   (start_vend),
    .idle         (idle),
    .issue_done   (issue_done),
    .lower_blocked(lower_blocked),
    .upper_blocked(upper_blocked),
    .rd_en        (rd_en),
    .rd_addr      (rd_addr),
    .passed_groups(passed_groups)
);
