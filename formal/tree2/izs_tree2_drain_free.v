// Stand-in of the level-2 drain that keeps only its start, idle, done and blocking contract.
`include "izs_defs.vh"

module izs_tree2_drain (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire                            start,
    input  wire [          `IZS_TAG_W+6:0] start_desc,
    input  wire [         `IZS_TPOS_W-1:0] start_vend,
    output wire                            idle,
    output wire                            issue_done,
    output wire [                     6:0] passed_groups,
    input  wire                            lower_blocked,
    input  wire                            upper_blocked,
    output wire [                    31:0] rd_en,
    output wire [                     8:0] rd_addr,
    input  wire [      32*4*`IZS_L2_W-1:0] rdata,
    output wire                            l2_valid,
    input  wire                            l2_ready,
    output wire [          `IZS_TAG_W-1:0] l2_tag,
    output wire [                     4:0] l2_tile,
    output wire [                     1:0] l2_round,
    output wire [          `IZS_POS_W-1:0] l2_pos,
    output wire                            l2_first,
    output wire                            l2_last,
    output wire [`IZS_LANES*`IZS_L2_W-1:0] l2_data,
    output wire                            l2_rd_err,
    output wire                            l2_last_tile
);

  // Reads go out in any pattern while issuing but never into a blocked half. The output tail
  // may keep the drain busy for any time after its last read.
  wire finish;
  wire linger;
  wire [31:0] free_en;
  wire [8:0] free_addr;
  wire [6:0] free_passed;
  wire [`IZS_TAG_W+`IZS_POS_W+`IZS_LANES*`IZS_L2_W+12:0] free_out;

  reg active_reg;
  reg done_reg;
  reg tail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      done_reg   <= 1'b0;
      tail_reg   <= 1'b0;
    end else begin
      done_reg <= active_reg && finish;
      if (start && idle) begin
        active_reg <= 1'b1;
      end else if (active_reg && finish) begin
        active_reg <= 1'b0;
      end
      tail_reg <= !active_reg && linger;
    end
  end

  // The passed count is zero outside a drain and never falls within one, and no read goes to
  // an upper burst below it.
  reg active_past_reg;
  reg [6:0] passed_past_reg;

  always @(posedge clk) begin
    active_past_reg <= active_reg;
    passed_past_reg <= free_passed;
  end

  always @(*) begin
    if (!active_reg) begin
      assume (free_passed == 7'd0);
    end else if (active_past_reg) begin
      assume (free_passed >= passed_past_reg);
    end
    if (|free_en) begin
      assume (free_addr[8] && free_addr[7:1] >= free_passed);
    end
  end

  assign passed_groups = free_passed;
  assign idle = !active_reg && !tail_reg;
  assign issue_done = done_reg;
  assign rd_en = active_reg ? free_en & {{16{!upper_blocked}}, {16{!lower_blocked}}} : 32'd0;
  assign rd_addr = free_addr;
  assign {l2_valid, l2_tag, l2_tile, l2_round, l2_pos, l2_first, l2_last, l2_data, l2_rd_err,
          l2_last_tile} = free_out;

  wire unused_inputs = &{1'b0, start_desc, start_vend, rdata, l2_ready};

endmodule
