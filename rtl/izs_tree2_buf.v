// One level-2 tile buffer of 32 row banks, each split into four sample-interleaved sub-banks.
`include "izs_defs.vh"

module izs_tree2_buf (
    input  wire                      clk,
    input  wire                      compute_own,
    input  wire [              31:0] compute_en,
    input  wire                      compute_we,
    input  wire [          32*9-1:0] compute_addr,
    input  wire [32*4*`IZS_L2_W-1:0] compute_wdata,
    input  wire                      fill_en,
    input  wire                      fill_half,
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
  wire [       1:0] fill_bank = fill_pos[1:0];

  // SUB-BANKS
  // A fill beat writes one sample of 16 rows, so each row touches one sub-bank only and
  // needs no write mask. The drain reads whole words and is kept off a half while the fill
  // writes there.
  genvar row;
  genvar bank;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        wire fill_hit = fill_en && fill_half == (row >= HALF_ROWS) && fill_bank == bank;
        wire en = compute_own ? compute_en[row] : fill_hit || drain_en[row];
        wire we = compute_own ? compute_we : fill_hit;
        wire [ADDR_W-1:0] addr = compute_own ? compute_addr[row*ADDR_W+:ADDR_W] :
            fill_hit ? fill_word : drain_addr;
        wire [SAMPLE_W-1:0] wdata = compute_own ?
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
