// Double-banked REMAP and MASK tables with background refill and reset clear.
`include "izs_defs.vh"

module izs_regs_tables #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // REGISTER SIDE
    input  wire        tbl_req,
    input  wire        tbl_write,
    input  wire        tbl_mask,
    input  wire [10:0] tbl_index,
    input  wire [31:0] tbl_wdata,
    output wire        tbl_ack,
    output wire [31:0] tbl_rdata,
    input  wire        tbl_swap,
    output wire        tbl_busy,

    // INGEST READ PORTS
    input  wire                                     remap_rd_en,
    input  wire [                              5:0] remap_rd_addr,
    output wire [`IZS_CHAN_PER_BEAT*`IZS_ROW_W-1:0] remap_rd_data,
    input  wire                                     mask_rd_en,
    input  wire [                  `IZS_BEAM_W-1:0] mask_rd_beam,
    input  wire [                              5:0] mask_rd_addr,
    output wire [           `IZS_CHAN_PER_BEAT-1:0] mask_rd_data
);

  localparam REMAP_W = `IZS_CHAN_PER_BEAT * `IZS_ROW_W;
  localparam REMAP_DEPTH = `IZS_SPEC_BEATS;
  localparam REMAP_AW = 6;
  localparam MASK_W = 4 * `IZS_CHAN_PER_BEAT;  // four beats per line
  localparam MASK_LINES = `IZS_SPEC_BEATS / 4;
  localparam MASK_DEPTH = MAX_BEAMS * MASK_LINES;
  localparam MASK_AW = $clog2(MASK_DEPTH);
  localparam [REMAP_AW-1:0] REMAP_LAST = REMAP_DEPTH - 1;
  localparam [MASK_AW-1:0] MASK_LAST = MASK_DEPTH - 1;

  // BANK STATE
  reg act_bank_reg;
  reg clear_busy_reg;
  reg [MASK_AW-1:0] clear_addr_reg;
  reg remap_fill_reg;
  reg [REMAP_AW-1:0] remap_fill_addr_reg;
  reg remap_copy_reg;
  reg [REMAP_AW-1:0] remap_copy_addr_reg;
  reg mask_fill_reg;
  reg [MASK_AW-1:0] mask_fill_addr_reg;
  reg mask_copy_reg;
  reg [MASK_AW-1:0] mask_copy_addr_reg;

  // REGISTER ACCESS STATE
  reg req_reg;
  reg req_write_reg;
  reg req_mask_reg;
  reg [3:0] req_lane_reg;
  reg req_half_reg;
  reg req_bank_reg;
  reg [MASK_AW-1:0] req_mask_addr_reg;
  reg [REMAP_AW-1:0] req_remap_addr_reg;
  reg [31:0] req_wdata_reg;

  // MASK LINE CACHE
  reg cache_valid_reg;
  reg [`IZS_BEAM_W-1:0] cache_beam_reg;
  reg [3:0] cache_line_reg;
  reg [MASK_W-1:0] cache_data_reg;
  reg mask_from_ram_reg;
  reg [1:0] mask_beat_reg;
  reg mask_bank_reg;
  reg remap_bank_reg;

  wire [REMAP_W-1:0] remap_rdata[0:1];
  wire [MASK_W-1:0] mask_rdata[0:1];

  wire shadow_bank = !act_bank_reg;
  wire [REMAP_W-1:0] remap_act_rdata = remap_rdata[act_bank_reg];
  wire [MASK_W-1:0] mask_act_rdata = mask_rdata[act_bank_reg];

  // INGEST REQUESTS
  wire [MASK_AW-1:0] ingest_beam = {{(MASK_AW - `IZS_BEAM_W) {1'b0}}, mask_rd_beam};
  wire [ MASK_AW-1:0] ingest_mask_addr =
      (ingest_beam << 3) + (ingest_beam << 2) + {{(MASK_AW - 4) {1'b0}}, mask_rd_addr[5:2]};
  wire                mask_hit = cache_valid_reg && cache_beam_reg == mask_rd_beam &&
      cache_line_reg == mask_rd_addr[5:2];
  wire mask_miss = mask_rd_en && !mask_hit;

  // REFILL READS
  // Ingest owns the active port, so a refill read only takes a cycle that ingest leaves free.
  wire remap_fill_fire = remap_fill_reg && !remap_rd_en;
  wire mask_fill_fire = mask_fill_reg && !mask_miss;

  // REGISTER ACCESS DECODE
  wire [REMAP_AW-1:0] tbl_remap_addr = tbl_index[9:4];
  wire [MASK_AW-1:0] tbl_mask_addr = tbl_index[MASK_AW:1];

  assign tbl_busy = clear_busy_reg || remap_fill_reg || remap_copy_reg || mask_fill_reg ||
      mask_copy_reg;

  // BANK SEQUENCING
  always @(posedge clk) begin
    if (!rst_n) begin
      act_bank_reg <= 1'b0;
      clear_busy_reg <= 1'b1;
      clear_addr_reg <= {MASK_AW{1'b0}};
      remap_fill_reg <= 1'b0;
      remap_fill_addr_reg <= {REMAP_AW{1'b0}};
      remap_copy_reg <= 1'b0;
      remap_copy_addr_reg <= {REMAP_AW{1'b0}};
      mask_fill_reg <= 1'b0;
      mask_fill_addr_reg <= {MASK_AW{1'b0}};
      mask_copy_reg <= 1'b0;
      mask_copy_addr_reg <= {MASK_AW{1'b0}};
    end else begin

      // reset clear
      if (clear_busy_reg) begin
        clear_addr_reg <= clear_addr_reg + 1'b1;
        if (clear_addr_reg == MASK_LAST) begin
          clear_busy_reg <= 1'b0;
        end
      end

      // activation swap
      if (tbl_swap) begin
        act_bank_reg <= !act_bank_reg;
        remap_fill_reg <= 1'b1;
        remap_fill_addr_reg <= {REMAP_AW{1'b0}};
        mask_fill_reg <= 1'b1;
        mask_fill_addr_reg <= {MASK_AW{1'b0}};
      end

      // remap refill
      remap_copy_reg <= remap_fill_fire;
      remap_copy_addr_reg <= remap_fill_addr_reg;
      if (remap_fill_fire) begin
        remap_fill_addr_reg <= remap_fill_addr_reg + 1'b1;
        if (remap_fill_addr_reg == REMAP_LAST) begin
          remap_fill_reg <= 1'b0;
        end
      end

      // mask refill
      mask_copy_reg <= mask_fill_fire;
      mask_copy_addr_reg <= mask_fill_addr_reg;
      if (mask_fill_fire) begin
        mask_fill_addr_reg <= mask_fill_addr_reg + 1'b1;
        if (mask_fill_addr_reg == MASK_LAST) begin
          mask_fill_reg <= 1'b0;
        end
      end
    end
  end

  // REGISTER ACCESS
  always @(posedge clk) begin
    if (!rst_n) begin
      req_reg <= 1'b0;
    end else begin
      req_reg <= tbl_req;
    end
  end

  always @(posedge clk) begin
    if (tbl_req) begin
      req_write_reg <= tbl_write;
      req_mask_reg <= tbl_mask;
      req_lane_reg <= tbl_index[3:0];
      req_half_reg <= tbl_index[0];
      req_bank_reg <= shadow_bank;
      req_mask_addr_reg <= tbl_mask_addr;
      req_remap_addr_reg <= tbl_remap_addr;
      req_wdata_reg <= tbl_wdata;
    end
  end

  wire [REMAP_W-1:0] req_remap_word = remap_rdata[req_bank_reg];
  wire [ MASK_W-1:0] req_mask_word = mask_rdata[req_bank_reg];
  reg  [REMAP_W-1:0] remap_merged;
  reg  [ MASK_W-1:0] mask_merged;

  always @(*) begin
    remap_merged = req_remap_word;
    remap_merged[req_lane_reg*`IZS_ROW_W+:`IZS_ROW_W] = req_wdata_reg[`IZS_ROW_W-1:0];
    mask_merged = req_mask_word;
    mask_merged[req_half_reg*32+:32] = req_wdata_reg;
  end

  assign tbl_ack = req_reg;
  assign tbl_rdata = req_mask_reg ? req_mask_word[req_half_reg*32+:32] :
      {{(32 - `IZS_ROW_W) {1'b0}}, req_remap_word[req_lane_reg*`IZS_ROW_W+:`IZS_ROW_W]};

  wire req_remap_write = req_reg && req_write_reg && !req_mask_reg;
  wire req_mask_write = req_reg && req_write_reg && req_mask_reg;

  // REMAP BANK PORTS
  wire remap_clear = clear_busy_reg && clear_addr_reg < REMAP_DEPTH;
  wire remap_act_en = remap_clear || remap_rd_en || remap_fill_fire;
  wire [REMAP_AW-1:0] remap_act_addr = remap_clear ? clear_addr_reg[REMAP_AW-1:0] :
      remap_rd_en ? remap_rd_addr : remap_fill_addr_reg;
  wire remap_sh_en = remap_clear || remap_copy_reg || req_remap_write || (tbl_req && !tbl_mask);
  wire remap_sh_we = remap_clear || remap_copy_reg || req_remap_write;
  wire [REMAP_AW-1:0] remap_sh_addr = remap_clear ? clear_addr_reg[REMAP_AW-1:0] :
      remap_copy_reg ? remap_copy_addr_reg : req_remap_write ? req_remap_addr_reg : tbl_remap_addr;
  wire [REMAP_W-1:0] remap_sh_wdata = remap_clear ? {REMAP_W{1'b0}} :
      remap_copy_reg ? remap_act_rdata : remap_merged;

  // MASK BANK PORTS
  wire mask_act_en = clear_busy_reg || mask_miss || mask_fill_fire;
  wire [MASK_AW-1:0] mask_act_addr = clear_busy_reg ? clear_addr_reg :
      mask_miss ? ingest_mask_addr : mask_fill_addr_reg;
  wire mask_sh_en = clear_busy_reg || mask_copy_reg || req_mask_write || (tbl_req && tbl_mask);
  wire mask_sh_we = clear_busy_reg || mask_copy_reg || req_mask_write;
  wire [MASK_AW-1:0] mask_sh_addr = clear_busy_reg ? clear_addr_reg :
      mask_copy_reg ? mask_copy_addr_reg : req_mask_write ? req_mask_addr_reg : tbl_mask_addr;
  wire [MASK_W-1:0] mask_sh_wdata = clear_busy_reg ? {MASK_W{1'b0}} :
      mask_copy_reg ? mask_act_rdata : mask_merged;

  // BANKS
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire is_act = act_bank_reg == bank;

      izs_ram_sp #(
          .WIDTH(REMAP_W),
          .DEPTH(REMAP_DEPTH)
      ) u_remap (
          .clk(clk),
          .en(is_act ? remap_act_en : remap_sh_en),
          .we(is_act ? remap_clear : remap_sh_we),
          .addr(is_act ? remap_act_addr : remap_sh_addr),
          .wdata(is_act ? {REMAP_W{1'b0}} : remap_sh_wdata),
          .rdata(remap_rdata[bank])
      );

      izs_ram_sp #(
          .WIDTH(MASK_W),
          .DEPTH(MASK_DEPTH)
      ) u_mask (
          .clk(clk),
          .en(is_act ? mask_act_en : mask_sh_en),
          .we(is_act ? clear_busy_reg : mask_sh_we),
          .addr(is_act ? mask_act_addr : mask_sh_addr),
          .wdata(is_act ? {MASK_W{1'b0}} : mask_sh_wdata),
          .rdata(mask_rdata[bank])
      );
    end
  endgenerate

  // INGEST READ DATA
  always @(posedge clk) begin
    if (!rst_n) begin
      cache_valid_reg   <= 1'b0;
      mask_from_ram_reg <= 1'b0;
    end else begin
      mask_from_ram_reg <= mask_miss;
      if (tbl_swap || clear_busy_reg) begin
        cache_valid_reg <= 1'b0;
      end else if (mask_miss) begin
        cache_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    remap_bank_reg <= act_bank_reg;
    if (mask_rd_en) begin
      mask_beat_reg <= mask_rd_addr[1:0];
      mask_bank_reg <= act_bank_reg;
    end
    if (mask_miss) begin
      cache_beam_reg <= mask_rd_beam;
      cache_line_reg <= mask_rd_addr[5:2];
    end
    if (mask_from_ram_reg) begin
      cache_data_reg <= mask_rdata[mask_bank_reg];
    end
  end

  wire [MASK_W-1:0] mask_line = mask_from_ram_reg ? mask_rdata[mask_bank_reg] : cache_data_reg;

  assign remap_rd_data = remap_rdata[remap_bank_reg];
  assign mask_rd_data  = mask_line[mask_beat_reg*`IZS_CHAN_PER_BEAT+:`IZS_CHAN_PER_BEAT];

endmodule
