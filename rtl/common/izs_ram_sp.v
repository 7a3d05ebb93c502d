// Single-port RAM wrapper, flops up to 4,096 bits and ASAP7 macros above.
module izs_ram_sp #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_LIMIT = 4096;
  localparam MACROS = 8;
  localparam TILE_PENALTY = 400;

  // MACRO TABLE
  // Cost is the footprint in um^2 with a 2 um halo plus a fixed charge per macro, because many
  // small macros crowd the floorplan and the pin access.
  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 2048;
        1: macro_depth = 256;
        2: macro_depth = 64;
        3: macro_depth = 256;
        4: macro_depth = 256;
        5: macro_depth = 256;
        6: macro_depth = 128;
        default: macro_depth = 512;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 39;
        1: macro_width = 256;
        2: macro_width = 256;
        3: macro_width = 128;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 64;
        default: macro_width = 8;
      endcase
    end
  endfunction

  function integer macro_cost;
    input integer kind;
    begin
      case (kind)
        0: macro_cost = 4151;
        1: macro_cost = 3278;
        2: macro_cost = 1892;
        3: macro_cost = 1823;
        4: macro_cost = 953;
        5: macro_cost = 569;
        6: macro_cost = 530;
        default: macro_cost = 376;
      endcase
    end
  endfunction

  function integer pick_macro;
    input integer width;
    input integer depth;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      pick_macro = 0;
      best_cost  = 0;
      for (kind = 0; kind < MACROS; kind = kind + 1) begin
        cost = ((depth + macro_depth(kind) - 1) / macro_depth(kind)) *
            ((width + macro_width(kind) - 1) / macro_width(kind)) *
            (macro_cost(kind) + TILE_PENALTY);
        if (kind == 0 || cost < best_cost) begin
          pick_macro = kind;
          best_cost  = cost;
        end
      end
    end
  endfunction

  generate
    if (WIDTH * DEPTH <= FLOP_LIMIT) begin : g_flops

      // FLOP ARRAY
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;

    end else begin : g_macros

      localparam KIND = pick_macro(WIDTH, DEPTH);
      localparam TILE_DEPTH = macro_depth(KIND);
      localparam TILE_WIDTH = macro_width(KIND);
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_W = ROWS > 1 ? $clog2(ROWS) : 1;
      localparam PAD_W = COLUMNS * TILE_WIDTH;

      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [ROW_W-1:0] row;
      wire [PAD_W-1:0] wdata_pad;
      wire [PAD_W*ROWS-1:0] rdata_tiles;
      reg [ROW_W-1:0] row_reg;
      reg read_reg;
      reg [WIDTH-1:0] hold_reg;
      wire [PAD_W-1:0] rdata_row;

      // ADDRESS SPLIT
      if (ROWS > 1) begin : g_rows
        assign tile_addr = addr[TILE_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:TILE_ADDR_W];
      end else if (TILE_ADDR_W > ADDR_W) begin : g_short
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = 1'b0;
      end else begin : g_one_row
        assign tile_addr = addr;
        assign row = 1'b0;
      end

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      // TILES
      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          izs_ram_macro #(
              .WIDTH(TILE_WIDTH),
              .DEPTH(TILE_DEPTH)
          ) u_tile (
              .clk(clk),
              .ce(en && row == r),
              .we(we),
              .addr(tile_addr),
              .wdata(wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .rdata(rdata_tiles[r*PAD_W+c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // READ HOLD
      // The macro output is undefined after a write or an idle cycle, so the last read is kept here.
      always @(posedge clk) begin
        read_reg <= en && !we;
        if (en && !we) begin
          row_reg <= row;
        end
        if (read_reg) begin
          hold_reg <= rdata_row[WIDTH-1:0];
        end
      end

      // ROW SELECT
      // Rows past the last one read as zero.
      reg [PAD_W-1:0] rdata_select;
      integer select_row;
      always @(*) begin
        rdata_select = {PAD_W{1'b0}};
        for (select_row = 0; select_row < ROWS; select_row = select_row + 1) begin
          if (row_reg == select_row[ROW_W-1:0]) begin
            rdata_select = rdata_tiles[select_row*PAD_W+:PAD_W];
          end
        end
      end

      assign rdata_row = rdata_select;

      if (PAD_W > WIDTH) begin : g_pad_unused
        wire unused_pad = &{1'b0, rdata_row[PAD_W-1:WIDTH]};
      end
      assign rdata = read_reg ? rdata_row[WIDTH-1:0] : hold_reg;

    end
  endgenerate

endmodule
