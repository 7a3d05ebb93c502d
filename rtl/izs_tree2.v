// Level-2 Taylor tree over double-buffered tiles of 32 subbands by 2,048 samples.
`include "izs_defs.vh"

module izs_tree2 #(
    parameter MAX_BEAMS = 64
) (
    input  wire                            clk,
    input  wire                            rst_n,
    // fill from rdma
    input  wire                            f_valid,
    input  wire [            `IZS_POS_W:0] f_pos,
    input  wire                            f_half,
    input  wire [     `IZS_AXI_DATA_W-1:0] f_data,
    input  wire                            f_done,
    input  wire [          `IZS_TAG_W-1:0] td_tag,
    input  wire [                     4:0] td_tile,
    input  wire                            td_last_tile,
    input  wire                            td_rd_err,
    input  wire [         `IZS_TPOS_W-1:0] td_vend,
    output wire                            t2_lo_free,
    output wire                            t2_hi_free,
    output wire [                     6:0] t2_hi_limit,
    // lanes to detrend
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
    output wire                            l2_last_tile,
    output wire                            busy_tree2,

    // STATUS
    output wire t2_idle
);

  localparam SAMPLE_W = `IZS_L2_W;
  localparam TAG_W = `IZS_TAG_W;
  localparam POS_W = `IZS_POS_W;
  localparam TILE_W = 5;
  localparam DESC_W = TAG_W + TILE_W + 2;
  localparam TPOS_W = POS_W + 1;
  localparam VEND_W = `IZS_TPOS_W;
  localparam FILL_W = `IZS_AXI_DATA_W;
  localparam ROWS = 32;
  localparam WORD_W = 4 * SAMPLE_W;
  localparam ADDR_W = 9;

  // BUFFER STATES
  localparam [2:0] BUF_EMPTY = 3'd0;  // fillable, both halves
  localparam [2:0] BUF_FULL = 3'd1;  // filled, waiting for compute
  localparam [2:0] BUF_COMPUTE = 3'd2;
  localparam [2:0] BUF_COMPUTED = 3'd3;  // waiting for drain, lower half fillable
  localparam [2:0] BUF_DRAIN = 3'd4;  // lower half fillable

  reg [2:0] state_reg[0:1];
  reg [2:0] state_next[0:1];
  reg [DESC_W-1:0] desc_reg[0:1];
  reg [VEND_W-1:0] vend_reg[0:1];  // last valid tile position
  reg fill_sel_reg;
  reg compute_sel_reg;
  reg compute_buf_reg;
  reg drain_sel_reg;
  reg drain_buf_reg;
  reg lo_free_reg;
  reg hi_free_reg;
  reg [6:0] hi_limit_reg;  // upper read bursts below this one are free

  // FILL STAGE
  reg fill_valid_reg;
  reg fill_buf_reg;
  reg fill_half_reg;
  reg [TPOS_W-1:0] fill_pos_reg;
  reg [FILL_W-1:0] fill_data_reg;

  // ENGINES
  wire core_busy;
  wire core_done;
  wire core_start;
  wire [VEND_W-1:0] core_vend = vend_reg[compute_sel_reg];
  wire [ROWS-1:0] core_en;
  wire core_we;
  wire [ROWS*ADDR_W-1:0] core_addr;
  wire [ROWS*WORD_W-1:0] core_wdata;
  wire [ROWS*WORD_W-1:0] core_rdata;

  wire drain_idle;
  wire drain_start;
  wire drain_done;
  wire [6:0] drain_passed_groups;
  wire [VEND_W-1:0] drain_vend = vend_reg[drain_sel_reg];
  wire [ROWS-1:0] drain_en;
  wire [ADDR_W-1:0] drain_addr;
  wire [ROWS*WORD_W-1:0] drain_rdata;
  wire drain_fill_conflict = fill_valid_reg && fill_buf_reg == drain_buf_reg;

  wire [ROWS*WORD_W-1:0] buf_rdata[0:1];

  wire unused_beams = MAX_BEAMS == 0;

  assign t2_lo_free  = lo_free_reg;
  assign t2_hi_free  = hi_free_reg;
  assign t2_hi_limit = hi_limit_reg;
  assign busy_tree2  = core_busy;

  assign core_start  = !core_busy && state_reg[compute_sel_reg] == BUF_FULL;
  assign drain_start = drain_idle && state_reg[drain_sel_reg] == BUF_COMPUTED;

  // FILL REGISTER
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_reg <= 1'b0;
    end else begin
      fill_valid_reg <= f_valid;
    end
  end

  always @(posedge clk) begin
    fill_buf_reg  <= fill_sel_reg;
    fill_half_reg <= f_half;
    fill_pos_reg  <= f_pos;
    fill_data_reg <= f_data;
  end

  // BUFFER SEQUENCE
  // Tiles are filled, computed and drained in the same order, so each step keeps its own
  // pointer that alternates between the two buffers.
  integer buf_index;

  always @(*) begin
    for (buf_index = 0; buf_index < 2; buf_index = buf_index + 1) begin
      state_next[buf_index] = state_reg[buf_index];
      if (f_done && fill_sel_reg == buf_index[0]) begin
        state_next[buf_index] = BUF_FULL;
      end
      if (core_start && compute_sel_reg == buf_index[0]) begin
        state_next[buf_index] = BUF_COMPUTE;
      end
      if (core_done && compute_buf_reg == buf_index[0]) begin
        state_next[buf_index] = BUF_COMPUTED;
      end
      if (drain_start && drain_sel_reg == buf_index[0]) begin
        state_next[buf_index] = BUF_DRAIN;
      end
      if (drain_done && drain_buf_reg == buf_index[0]) begin
        state_next[buf_index] = BUF_EMPTY;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg[0]    <= BUF_EMPTY;
      state_reg[1]    <= BUF_EMPTY;
      fill_sel_reg    <= 1'b0;
      compute_sel_reg <= 1'b0;
      compute_buf_reg <= 1'b0;
      drain_sel_reg   <= 1'b0;
      drain_buf_reg   <= 1'b0;
      lo_free_reg     <= 1'b0;
      hi_free_reg     <= 1'b0;
      hi_limit_reg    <= 7'd0;
    end else begin
      state_reg[0] <= state_next[0];
      state_reg[1] <= state_next[1];
      if (f_done) begin
        fill_sel_reg <= !fill_sel_reg;
      end
      if (core_start) begin
        compute_buf_reg <= compute_sel_reg;
        compute_sel_reg <= !compute_sel_reg;
      end
      if (drain_start) begin
        drain_buf_reg <= drain_sel_reg;
        drain_sel_reg <= !drain_sel_reg;
      end
      lo_free_reg <= state_next[fill_sel_reg^f_done] == BUF_EMPTY ||
          state_next[fill_sel_reg^f_done] == BUF_COMPUTED ||
          state_next[fill_sel_reg^f_done] == BUF_DRAIN;
      hi_free_reg <= state_next[fill_sel_reg^f_done] == BUF_EMPTY;

      // The limit follows the last drain round through the fill buffer and holds after it until
      // the buffer empties, so that it never falls while the fill relies on it.
      if (f_done) begin
        hi_limit_reg <= 7'd0;
      end else if (drain_buf_reg == fill_sel_reg && state_reg[fill_sel_reg] == BUF_DRAIN &&
                   drain_passed_groups > hi_limit_reg) begin
        hi_limit_reg <= drain_passed_groups;
      end
    end
  end

  // TILE DESCRIPTORS
  always @(posedge clk) begin
    if (f_done) begin
      desc_reg[fill_sel_reg] <= {td_tag, td_tile, td_last_tile, td_rd_err};
      vend_reg[fill_sel_reg] <= td_vend;
    end
  end

  // TILE BUFFERS
  genvar buffer;
  generate
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin : g_buffer
      localparam BUFFER_ID = buffer;
      wire drain_own = drain_buf_reg == BUFFER_ID[0];

      izs_tree2_buf u_buf (
          .clk            (clk),
          .rst_n          (rst_n),
          .compute_claim  (core_start && compute_sel_reg == BUFFER_ID[0]),
          .compute_release(core_done),
          .compute_en     (core_en),
          .compute_we     (core_we),
          .compute_addr   (core_addr),
          .compute_wdata  (core_wdata),
          .fill_claim     (f_valid && fill_sel_reg == BUFFER_ID[0]),
          .fill_claim_half(f_half),
          .fill_claim_bank(f_pos[1:0]),
          .fill_pos       (fill_pos_reg),
          .fill_data      (fill_data_reg),
          .drain_en       (drain_own ? drain_en : {ROWS{1'b0}}),
          .drain_addr     (drain_addr),
          .rdata          (buf_rdata[buffer])
      );
    end
  endgenerate

  assign core_rdata  = buf_rdata[compute_buf_reg];
  assign drain_rdata = buf_rdata[drain_buf_reg];

  // COMPUTE
  izs_tree2_core u_core (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (core_start),
      .tile     (desc_reg[compute_sel_reg][DESC_W-TAG_W-1-:TILE_W]),
      .vend     (core_vend),
      .busy     (core_busy),
      .done     (core_done),
      .ram_en   (core_en),
      .ram_we   (core_we),
      .ram_addr (core_addr),
      .ram_wdata(core_wdata),
      .ram_rdata(core_rdata)
  );

  // DRAIN
  izs_tree2_drain u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (drain_start),
      .start_desc   (desc_reg[drain_sel_reg]),
      .start_vend   (drain_vend),
      .idle         (drain_idle),
      .issue_done   (drain_done),
      .passed_groups(drain_passed_groups),
      .lower_blocked(drain_fill_conflict && !fill_half_reg),
      .upper_blocked(drain_fill_conflict && fill_half_reg),
      .rd_en        (drain_en),
      .rd_addr      (drain_addr),
      .rdata        (drain_rdata),
      .l2_valid     (l2_valid),
      .l2_ready     (l2_ready),
      .l2_tag       (l2_tag),
      .l2_tile      (l2_tile),
      .l2_round     (l2_round),
      .l2_pos       (l2_pos),
      .l2_first     (l2_first),
      .l2_last      (l2_last),
      .l2_data      (l2_data),
      .l2_rd_err    (l2_rd_err),
      .l2_last_tile (l2_last_tile)
  );

  // STATUS
  reg t2_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t2_idle_reg <= 1'b1;
    end else begin
      t2_idle_reg <= state_reg[0] == BUF_EMPTY && state_reg[1] == BUF_EMPTY && !fill_valid_reg &&
          drain_idle && !l2_valid;
    end
  end

  assign t2_idle = t2_idle_reg;

endmodule
