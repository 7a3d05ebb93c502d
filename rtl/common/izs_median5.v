// Unsigned median of five in a three-stage compare network.
module izs_median5 #(
    parameter WIDTH = 16
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [5*WIDTH-1:0] in_data,
    output wire               out_valid,
    output wire [  WIDTH-1:0] out_data
);

  localparam LATENCY = 3;

  wire [  WIDTH-1:0] in0 = in_data[0*WIDTH+:WIDTH];
  wire [  WIDTH-1:0] in1 = in_data[1*WIDTH+:WIDTH];
  wire [  WIDTH-1:0] in2 = in_data[2*WIDTH+:WIDTH];
  wire [  WIDTH-1:0] in3 = in_data[3*WIDTH+:WIDTH];
  wire [  WIDTH-1:0] in4 = in_data[4*WIDTH+:WIDTH];

  reg  [LATENCY-1:0] valid_reg;

  reg  [  WIDTH-1:0] s1_low_a_reg;
  reg  [  WIDTH-1:0] s1_high_a_reg;
  reg  [  WIDTH-1:0] s1_mid_reg;
  reg  [  WIDTH-1:0] s1_low_b_reg;
  reg  [  WIDTH-1:0] s1_high_b_reg;

  reg  [  WIDTH-1:0] s2_x1_reg;
  reg  [  WIDTH-1:0] s2_x2_reg;
  reg  [  WIDTH-1:0] s2_x3_reg;

  reg  [  WIDTH-1:0] median_reg;

  // STAGE 1: SORT PAIRS
  always @(posedge clk) begin
    s1_low_a_reg  <= in0 < in1 ? in0 : in1;
    s1_high_a_reg <= in0 < in1 ? in1 : in0;
    s1_mid_reg    <= in2;
    s1_low_b_reg  <= in3 < in4 ? in3 : in4;
    s1_high_b_reg <= in3 < in4 ? in4 : in3;
  end

  // STAGE 2: DROP MINIMUM AND MAXIMUM OF THE PAIRS
  // The smaller low and the larger high lie on opposite sides of the median, so three values remain.
  always @(posedge clk) begin
    s2_x1_reg <= s1_low_a_reg < s1_low_b_reg ? s1_low_b_reg : s1_low_a_reg;
    s2_x2_reg <= s1_mid_reg;
    s2_x3_reg <= s1_high_a_reg < s1_high_b_reg ? s1_high_a_reg : s1_high_b_reg;
  end

  // STAGE 3: MEDIAN OF THREE
  wire [WIDTH-1:0] low_12 = s2_x1_reg < s2_x2_reg ? s2_x1_reg : s2_x2_reg;
  wire [WIDTH-1:0] high_12 = s2_x1_reg < s2_x2_reg ? s2_x2_reg : s2_x1_reg;
  wire [WIDTH-1:0] low_rest = high_12 < s2_x3_reg ? high_12 : s2_x3_reg;

  always @(posedge clk) begin
    median_reg <= low_12 < low_rest ? low_rest : low_12;
  end

  // VALID
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {LATENCY{1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:0], in_valid};
    end
  end

  assign out_valid = valid_reg[LATENCY-1];
  assign out_data  = median_reg;

endmodule
