// Baseline and robust scale of one trial series, one sample per enabled cycle.
`include "izs_defs.vh"

module izs_detrend_lane #(
    parameter STATE_W = 1024
) (
    input wire clk,
    input wire rst_n,
    input wire en,

    // SAMPLE IN
    input wire                 in_live,
    input wire                 in_data,
    input wire [`IZS_L2_W-1:0] in_x,

    // SAMPLE OUT
    output wire                 out_live,
    output wire                 out_search,
    output wire                 out_cold,
    output wire [`IZS_L2_W+4:0] out_y,
    output wire [`IZS_L2_W+4:0] out_sigma,

    // CARRY STATE
    input  wire               state_load,
    input  wire [STATE_W-1:0] state_in,
    output wire [STATE_W-1:0] state_out,
    output wire               state_empty
);

  // WIDTHS
  localparam VALUE_W = `IZS_L2_W + 4;
  localparam Y_W = VALUE_W + 1;
  localparam SIGMA_W = VALUE_W + 1;
  localparam CHAIN_W = 18 * VALUE_W + 63;
  localparam GAUSS_W = 15;
  localparam PROD_W = VALUE_W + GAUSS_W;
  localparam [GAUSS_W-1:0] GAUSS = `IZS_DT_GAUSS_Q14;
  localparam [SIGMA_W-1:0] SIGMA_FLOOR = `IZS_DT_SIGMA_FLOOR;

  // INPUT STAGE
  reg                 in_live_reg;
  reg                 in_data_reg;
  reg [`IZS_L2_W-1:0] in_x_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_live_reg <= 1'b0;
    end else if (en) begin
      in_live_reg <= in_live;
    end
    if (en) begin
      in_data_reg <= in_data;
      in_x_reg    <= in_x;
    end
  end

  // BASELINE CHAIN
  wire                 base_live;
  wire                 base_data;
  wire [`IZS_L2_W-1:0] base_x;
  wire                 base_have;
  wire                 base_settled;
  wire [  VALUE_W-1:0] base_value;
  wire [  CHAIN_W-1:0] base_state;
  wire                 base_empty;

  izs_detrend_chain #(
      .SIDE_W (`IZS_L2_W),
      .VALUE_W(VALUE_W),
      .STATE_W(CHAIN_W)
  ) u_base (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_live(in_live_reg),
      .in_use(in_data_reg),
      .in_value({in_x_reg, 4'b0000}),
      .in_side(in_x_reg),
      .out_live(base_live),
      .out_use(base_data),
      .out_side(base_x),
      .out_have(base_have),
      .out_settled(base_settled),
      .out_value(base_value),
      .state_load(state_load),
      .state_in(state_in[0+:CHAIN_W]),
      .state_out(base_state),
      .state_empty(base_empty)
  );

  // DEVIATION
  reg           dev_live_reg;
  reg           dev_data_reg;
  reg           dev_have_reg;
  reg           dev_settled_reg;
  reg [Y_W-1:0] dev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dev_live_reg <= 1'b0;
    end else if (en) begin
      dev_live_reg <= base_live;
    end
    if (en) begin
      dev_data_reg    <= base_data;
      dev_have_reg    <= base_have;
      dev_settled_reg <= base_settled;
      dev_reg         <= {1'b0, base_x, 4'b0000} - {1'b0, base_value};
    end
  end

  reg               abs_live_reg;
  reg               abs_data_reg;
  reg               abs_have_reg;
  reg               abs_settled_reg;
  reg [    Y_W-1:0] abs_dev_reg;
  reg [VALUE_W-1:0] abs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      abs_live_reg <= 1'b0;
    end else if (en) begin
      abs_live_reg <= dev_live_reg;
    end
    if (en) begin
      abs_data_reg    <= dev_data_reg;
      abs_have_reg    <= dev_have_reg;
      abs_settled_reg <= dev_settled_reg;
      abs_dev_reg     <= dev_reg;
      abs_reg         <= dev_reg[Y_W-1] ? ~dev_reg[VALUE_W-1:0] + 1'b1 : dev_reg[VALUE_W-1:0];
    end
  end

  // SCALE CHAIN
  localparam SIDE_W = Y_W + 3;

  wire               scale_live;
  wire               scale_use;
  wire [ SIDE_W-1:0] scale_side;
  wire               scale_have;
  wire               scale_settled;
  wire [VALUE_W-1:0] scale_value;
  wire [CHAIN_W-1:0] scale_state;
  wire               scale_empty;

  izs_detrend_chain #(
      .SIDE_W (SIDE_W),
      .VALUE_W(VALUE_W),
      .STATE_W(CHAIN_W)
  ) u_scale (
      .clk(clk),
      .rst_n(rst_n),
      .en(en),
      .in_live(abs_live_reg),
      .in_use(abs_data_reg && abs_have_reg),
      .in_value(abs_reg),
      .in_side({abs_data_reg, abs_have_reg, abs_settled_reg, abs_dev_reg}),
      .out_live(scale_live),
      .out_use(scale_use),
      .out_side(scale_side),
      .out_have(scale_have),
      .out_settled(scale_settled),
      .out_value(scale_value),
      .state_load(state_load),
      .state_in(state_in[CHAIN_W+:CHAIN_W]),
      .state_out(scale_state),
      .state_empty(scale_empty)
  );

  // SIGMA
  reg               prod_live_reg;
  reg               prod_search_reg;
  reg               prod_cold_reg;
  reg  [   Y_W-1:0] prod_y_reg;
  reg  [PROD_W-1:0] prod_reg;

  wire              side_data = scale_side[SIDE_W-1];
  wire              side_have = scale_side[SIDE_W-2];
  wire              side_settled = scale_side[SIDE_W-3];

  always @(posedge clk) begin
    if (!rst_n) begin
      prod_live_reg <= 1'b0;
    end else if (en) begin
      prod_live_reg <= scale_live;
    end
    if (en) begin
      prod_search_reg <= side_data && side_have && scale_use && scale_have;
      prod_cold_reg   <= !side_settled || !scale_settled;
      prod_y_reg      <= scale_side[Y_W-1:0];
      prod_reg        <= scale_value * GAUSS;
    end
  end

  reg                out_live_reg;
  reg                out_search_reg;
  reg                out_cold_reg;
  reg  [    Y_W-1:0] out_y_reg;
  reg  [SIGMA_W-1:0] out_sigma_reg;

  wire [SIGMA_W-1:0] sigma_raw = prod_reg[PROD_W-1:14];

  always @(posedge clk) begin
    if (!rst_n) begin
      out_live_reg <= 1'b0;
    end else if (en) begin
      out_live_reg <= prod_live_reg;
    end
    if (en) begin
      out_search_reg <= prod_search_reg;
      out_cold_reg   <= prod_search_reg && prod_cold_reg;
      out_y_reg      <= prod_y_reg;
      out_sigma_reg  <= sigma_raw < SIGMA_FLOOR ? SIGMA_FLOOR : sigma_raw;
    end
  end

  assign out_live = out_live_reg;
  assign out_search = out_search_reg;
  assign out_cold = out_cold_reg;
  assign out_y = out_y_reg;
  assign out_sigma = out_sigma_reg;

  // CARRY STATE
  assign state_out = {{(STATE_W - 2 * CHAIN_W) {1'b0}}, scale_state, base_state};
  assign state_empty = base_empty && scale_empty;

  wire unused_state = ^{state_in[STATE_W-1:2*CHAIN_W], prod_reg[13:0]};

endmodule
