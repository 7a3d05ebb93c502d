// One level-2 tile buffer of 32 row banks, each split into four sample-interleaved sub-banks.
`include "izs_defs.vh"

module izs_tree2_buf (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      compute_claim,
    input  wire                      compute_release,
    input  wire [              31:0] compute_en,
    input  wire                      compute_we,
    input  wire [          32*9-1:0] compute_addr,
    input  wire [32*4*`IZS_L2_W-1:0] compute_wdata,
    input  wire                      fill_claim,
    input  wire                      fill_claim_half,
    input  wire [               1:0] fill_claim_bank,
    input  wire [              10:0] fill_pos,
    input  wire [  16*`IZS_L1_W-1:0] fill_data,
    input  wire [              31:0] drain_en,
    input  wire [               8:0] drain_addr,
    output wire [32*4*`IZS_L2_W-1:0] rdata
);

  localparam SAMPLE_W = `IZS_L2_W;
  localparam IN_W = `IZS_L1_W;
  localparam BANKS = 4;
  localparam WORD_W = BANKS * SAMPLE_W;
  localparam ROWS = 32;
  localparam HALF_ROWS = ROWS / 2;
  localparam WORDS = 512;
  localparam ADDR_W = 9;
  localparam TPOS_W = ADDR_W + 2;

  wire [ADDR_W-1:0] fill_word = fill_pos[TPOS_W-1:2];
  wire unused_fill_bank = ^fill_pos[1:0];

  // SUB-BANKS
  // A fill beat writes one sample of 16 rows, so each row touches one sub-bank only and
  // needs no write mask. The drain reads whole words and is kept off a half while the fill
  // writes there.
  //
  // Every sub-bank keeps its own copy of the port select, so that no single register fans
  // out to the 128 port muxes. The fill hit is decoded a cycle early from the beat that the
  // fill register takes. Compute ownership starts with the cycle after the start and ends one
  // cycle after the core's busy falls; the core drives no enable in that cycle, and neither
  // the fill nor the drain can reach a buffer in that cycle, since it is still marked under
  // compute.
  genvar row;
  genvar bank;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        reg own_reg;
        reg fill_hit_reg;

        always @(posedge clk) begin
          if (!rst_n) begin
            own_reg      <= 1'b0;
            fill_hit_reg <= 1'b0;
          end else begin
            if (compute_claim) begin
              own_reg <= 1'b1;
            end else if (compute_release) begin
              own_reg <= 1'b0;
            end
            fill_hit_reg <= fill_claim && fill_claim_half == (row >= HALF_ROWS) &&
                fill_claim_bank == bank;
          end
        end

        wire en = own_reg ? compute_en[row] : fill_hit_reg || drain_en[row];
        wire we = own_reg ? compute_we : fill_hit_reg;
        wire [ADDR_W-1:0] addr = own_reg ? compute_addr[row*ADDR_W+:ADDR_W] :
            fill_hit_reg ? fill_word : drain_addr;
        wire [SAMPLE_W-1:0] wdata = own_reg ?
            compute_wdata[row*WORD_W+bank*SAMPLE_W+:SAMPLE_W] :
            {{(SAMPLE_W - IN_W) {1'b0}}, fill_data[(row%HALF_ROWS)*IN_W+:IN_W]};

        izs_ram_sp #(
            .WIDTH(SAMPLE_W),
            .DEPTH(WORDS)
        ) u_ram (
            .clk  (clk),
            .en   (en),
            .we   (we),
            .addr (addr),
            .wdata(wdata),
            .rdata(rdata[row*WORD_W+bank*SAMPLE_W+:SAMPLE_W])
        );
      end
    end
  endgenerate

endmodule
