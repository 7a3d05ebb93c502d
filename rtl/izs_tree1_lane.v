// One level-1 butterfly lane with the stage register files of its subband.
module izs_tree1_lane #(
    parameter VALUE_W = 14,
    parameter OUT_W   = 15
) (
    input wire clk,

    // ISSUE
    input  wire               issue_valid,
    input  wire [        2:0] issue_stage,
    input  wire [        4:0] issue_lo_index,
    input  wire [        4:0] issue_up_index,
    input  wire [        9:0] issue_row_lo,
    input  wire [        9:0] issue_row_up,
    output wire [VALUE_W-1:0] up_value,

    // EXECUTE
    input wire exec_valid,

    // BUTTERFLY
    input wire               add_valid,
    input wire               add_trial_zero,
    input wire [VALUE_W-1:0] add_hist_even,
    input wire [VALUE_W-1:0] add_hist_odd,

    // WRITE BACK
    input  wire             write_valid,
    input  wire [      2:0] write_stage,
    input  wire [      4:0] write_index,
    output wire [OUT_W-1:0] out_even,
    output wire [OUT_W-1:0] out_odd
);

  localparam A_W = VALUE_W - 1;  // stage 1 and 3 results
  localparam B_W = VALUE_W;  // stage 2 and 4 results

  reg [A_W-1:0] a_mem[0:31];
  reg [B_W-1:0] b_mem[0:31];
  reg [VALUE_W-1:0] lo_reg;
  reg [VALUE_W-1:0] up_reg;
  reg [VALUE_W-1:0] add_lo_reg;
  reg [VALUE_W-1:0] add_up_reg;
  reg [OUT_W-1:0] even_reg;
  reg [OUT_W-1:0] odd_reg;

  // OPERAND READ
  reg [VALUE_W-1:0] lo_next;
  reg [VALUE_W-1:0] up_next;

  always @(*) begin
    case (issue_stage)
      3'd1: begin
        lo_next = {{(VALUE_W - 10) {1'b0}}, issue_row_lo};
        up_next = {{(VALUE_W - 10) {1'b0}}, issue_row_up};
      end
      3'd2, 3'd4: begin
        lo_next = {1'b0, a_mem[issue_lo_index]};
        up_next = {1'b0, a_mem[issue_up_index]};
      end
      default: begin
        lo_next = b_mem[issue_lo_index];
        up_next = b_mem[issue_up_index];
      end
    endcase
  end

  always @(posedge clk) begin
    if (issue_valid) begin
      lo_reg <= lo_next;
      up_reg <= up_next;
    end
  end

  assign up_value = up_reg;

  // OPERAND HOLD
  // The operands wait here while the delay-line words are read and registered.
  always @(posedge clk) begin
    if (exec_valid) begin
      add_lo_reg <= lo_reg;
      add_up_reg <= up_reg;
    end
  end

  // BUTTERFLY
  wire [VALUE_W-1:0] upper_even = add_trial_zero ? add_up_reg : add_hist_even;

  always @(posedge clk) begin
    if (add_valid) begin
      even_reg <= {1'b0, add_lo_reg} + {1'b0, upper_even};
      odd_reg  <= {1'b0, add_lo_reg} + {1'b0, add_hist_odd};
    end
  end

  assign out_even = even_reg;
  assign out_odd  = odd_reg;

  // RESULT WRITE
  wire [4:0] write_index_odd = write_index | 5'd1;

  always @(posedge clk) begin
    if (write_valid && (write_stage == 3'd1 || write_stage == 3'd3)) begin
      a_mem[write_index]     <= even_reg[A_W-1:0];
      a_mem[write_index_odd] <= odd_reg[A_W-1:0];
    end
    if (write_valid && (write_stage == 3'd2 || write_stage == 3'd4)) begin
      b_mem[write_index]     <= even_reg[B_W-1:0];
      b_mem[write_index_odd] <= odd_reg[B_W-1:0];
    end
  end

  wire unused_msb = &{1'b0, even_reg[OUT_W-1:B_W], odd_reg[OUT_W-1:B_W]};

endmodule
