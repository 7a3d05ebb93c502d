// Pipelined restoring divider, one quotient bit per stage.
module izs_div #(
    parameter NUM_W = 32,
    parameter DEN_W = 16,
    parameter QUO_W = 16,
    parameter TAG_W = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    input  wire [NUM_W-1:0] in_num,
    input  wire [DEN_W-1:0] in_den,
    input  wire [TAG_W-1:0] in_tag,
    output wire             out_valid,
    output wire [QUO_W-1:0] out_quo,
    output wire [TAG_W-1:0] out_tag
);

  localparam REM_W = DEN_W + QUO_W;
  localparam SUB_W = DEN_W + 2;
  localparam SEGMENTS = SUB_W >= 16 ? 4 : 1;
  localparam SEGMENT_W = (SUB_W + SEGMENTS - 1) / SEGMENTS;
  localparam HEAD_LOW_W = DEN_W / 2;
  localparam [QUO_W-1:0] QUO_ONE = 1;

  // INPUT REGISTERS
  reg             in_valid_reg;
  reg [NUM_W-1:0] num_reg;
  reg [DEN_W-1:0] den_reg;
  reg [TAG_W-1:0] tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= in_valid;
    end
    num_reg <= in_num;
    den_reg <= in_den;
    tag_reg <= in_tag;
  end

  // OVERFLOW
  // The quotient fits in QUO_W bits exactly when num < den * 2^QUO_W, which a zero divisor never
  // meets. The compare of the head of the numerator with the divisor is split in two halves
  // here and joined in the next cycle, beside the first trial subtract.
  wire [REM_W-1:0] rem_first;
  wire             num_beyond;

  generate
    if (NUM_W > REM_W) begin : g_wide_num
      assign num_beyond = num_reg[NUM_W-1:REM_W] != {(NUM_W - REM_W) {1'b0}};
      assign rem_first  = num_reg[REM_W-1:0];
    end else if (NUM_W == REM_W) begin : g_equal_num
      assign num_beyond = 1'b0;
      assign rem_first  = num_reg;
    end else begin : g_narrow_num
      assign num_beyond = 1'b0;
      assign rem_first  = {{(REM_W - NUM_W) {1'b0}}, num_reg};
    end
  endgenerate

  wire [DEN_W-1:0] head = rem_first[REM_W-1:QUO_W];

  reg              forced_reg;
  reg              head_above_reg;
  reg              head_match_reg;
  reg              tail_reach_reg;

  always @(posedge clk) begin
    forced_reg     <= num_beyond || den_reg == {DEN_W{1'b0}};
    head_above_reg <= head[DEN_W-1:HEAD_LOW_W] > den_reg[DEN_W-1:HEAD_LOW_W];
    head_match_reg <= head[DEN_W-1:HEAD_LOW_W] == den_reg[DEN_W-1:HEAD_LOW_W];
    tail_reach_reg <= head[HEAD_LOW_W-1:0] >= den_reg[HEAD_LOW_W-1:0];
  end

  wire overflow = forced_reg || head_above_reg || (head_match_reg && tail_reach_reg);

  // STAGE CHAINS
  // Entry s is the input of stage s, which decides quotient bit QUO_W-1-s.
  wire [REM_W*QUO_W-1:0] rem_chain;
  wire [DEN_W*QUO_W-1:0] den_chain;
  wire [QUO_W*(QUO_W+1)-1:0] quo_chain;
  wire [TAG_W*(QUO_W+1)-1:0] tag_chain;
  wire [QUO_W:0] valid_chain;
  wire [QUO_W:1] overflow_chain;

  assign rem_chain[0+:REM_W] = rem_first;
  assign den_chain[0+:DEN_W] = den_reg;
  assign quo_chain[0+:QUO_W] = {QUO_W{1'b0}};
  assign tag_chain[0+:TAG_W] = tag_reg;
  assign valid_chain[0] = in_valid_reg;
  assign overflow_chain[1] = overflow;

  genvar s;
  genvar k;
  generate
    for (s = 0; s < QUO_W; s = s + 1) begin : g_stage
      localparam BIT = QUO_W - 1 - s;
      localparam [QUO_W-1:0] BIT_MASK = QUO_ONE << BIT;
      localparam [REM_W-1:0] PARTIAL_MASK = {REM_W{1'b1}} >> (QUO_W - 1) << BIT;

      wire [REM_W-1:0] rem_in = rem_chain[s*REM_W+:REM_W];
      wire [DEN_W-1:0] den_in = den_chain[s*DEN_W+:DEN_W];
      wire [QUO_W-1:0] quo_in = quo_chain[s*QUO_W+:QUO_W];

      // TRIAL SUBTRACT
      // The subtract is built of segments whose upper ones are computed for both borrows, so
      // a wide divisor does not put one long borrow chain into the stage.
      wire [DEN_W:0] partial = rem_in[BIT+:DEN_W+1];
      wire [SUB_W-1:0] minuend = {1'b0, partial};
      wire [SUB_W-1:0] subtrahend = {2'b00, den_in};
      wire [SUB_W-1:0] difference;
      wire [SEGMENTS:0] borrow;

      assign borrow[0] = 1'b0;

      for (k = 0; k < SEGMENTS; k = k + 1) begin : g_segment
        localparam LOW = k * SEGMENT_W;
        localparam WIDTH = SUB_W - LOW < SEGMENT_W ? SUB_W - LOW : SEGMENT_W;

        wire [WIDTH:0] clear = {1'b0, minuend[LOW+:WIDTH]} - {1'b0, subtrahend[LOW+:WIDTH]};

        if (k == 0) begin : g_first
          assign difference[LOW+:WIDTH] = clear[WIDTH-1:0];
          assign borrow[k+1] = clear[WIDTH];
        end else begin : g_select
          wire [WIDTH:0] taken = {1'b0, minuend[LOW+:WIDTH]} + {1'b1, ~subtrahend[LOW+:WIDTH]};

          assign difference[LOW+:WIDTH] = borrow[k] ? taken[WIDTH-1:0] : clear[WIDTH-1:0];
          assign borrow[k+1] = borrow[k] ? taken[WIDTH] : clear[WIDTH];
        end
      end

      wire unused_borrow = borrow[SEGMENTS];
      wire take = !difference[DEN_W+1];

      reg [QUO_W-1:0] quo_reg;
      reg [TAG_W-1:0] stage_tag_reg;
      reg valid_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          valid_reg <= 1'b0;
        end else begin
          valid_reg <= valid_chain[s];
        end
        quo_reg       <= take ? quo_in | BIT_MASK : quo_in;
        stage_tag_reg <= tag_chain[s*TAG_W+:TAG_W];
      end

      assign quo_chain[(s+1)*QUO_W+:QUO_W] = quo_reg;
      assign tag_chain[(s+1)*TAG_W+:TAG_W] = stage_tag_reg;
      assign valid_chain[s+1] = valid_reg;

      // The first stage holds the split compare in place of the flag.
      if (s > 0) begin : g_overflow
        reg overflow_reg;

        always @(posedge clk) begin
          overflow_reg <= overflow_chain[s];
        end

        assign overflow_chain[s+1] = overflow_reg;
      end

      // The last stage leaves no remainder behind.
      if (s < QUO_W - 1) begin : g_carry
        wire [DEN_W-1:0] partial_next = take ? difference[DEN_W-1:0] : partial[DEN_W-1:0];
        wire [REM_W-1:0] partial_placed = {{QUO_W{1'b0}}, partial_next} << BIT;
        wire [REM_W-1:0] rem_next = (rem_in & ~PARTIAL_MASK) | partial_placed;
        reg  [REM_W-1:0] rem_reg;
        reg  [DEN_W-1:0] stage_den_reg;

        always @(posedge clk) begin
          rem_reg       <= rem_next;
          stage_den_reg <= den_in;
        end

        assign rem_chain[(s+1)*REM_W+:REM_W] = rem_reg;
        assign den_chain[(s+1)*DEN_W+:DEN_W] = stage_den_reg;
      end else begin : g_last
        wire unused_rem = &{1'b0, rem_in[REM_W-1:DEN_W+1]};
      end
    end
  endgenerate

  // SATURATION
  reg             out_valid_reg;
  reg [QUO_W-1:0] out_quo_reg;
  reg [TAG_W-1:0] out_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= valid_chain[QUO_W];
    end
    out_quo_reg <= overflow_chain[QUO_W] ? {QUO_W{1'b1}} : quo_chain[QUO_W*QUO_W+:QUO_W];
    out_tag_reg <= tag_chain[QUO_W*TAG_W+:TAG_W];
  end

  assign out_valid = out_valid_reg;
  assign out_quo   = out_quo_reg;
  assign out_tag   = out_tag_reg;

endmodule
