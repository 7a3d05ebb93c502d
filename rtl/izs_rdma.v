// Tile and carry fetcher with 32 reads in flight, placing returned beats by AXI ID.
`include "izs_defs.vh"

module izs_rdma #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire [`IZS_ADDR_W-1:0] cfg_mem_base,

    // TILE COMMANDS
    input  wire                   tc_valid,
    output wire                   tc_ready,
    input  wire [ `IZS_TAG_W-1:0] tc_tag,
    input  wire [`IZS_BEAM_W-1:0] tc_beam,
    input  wire [`IZS_PASS_W-1:0] tc_pass,
    input  wire [ `IZS_BLK_W-1:0] tc_blk,
    input  wire [            4:0] tc_tile,
    input  wire [            1:0] tc_slot_prev,
    input  wire [            1:0] tc_slot_cur,
    input  wire [`IZS_TPOS_W-1:0] tc_vstart,
    input  wire [`IZS_TPOS_W-1:0] tc_vend,
    input  wire                   tc_last_tile,
    input  wire                   tc_cold,

    // HARD SHED
    input wire [(1<<`IZS_TAG_W)-1:0] hk_mask,
    input wire [(1<<`IZS_TAG_W)-1:0] cold_mask,
    input wire [(1<<`IZS_TAG_W)-1:0] wait_mask,
    input wire                       kill_valid,
    input wire [     `IZS_TAG_W-1:0] kill_tag,

    // TILE STATUS TO SCHEDULER
    output wire                  rf_valid,
    output wire [`IZS_TAG_W-1:0] rf_tag,
    output wire                  rf_last_tile,
    output wire                  rerr_valid,
    output wire [`IZS_TAG_W-1:0] rerr_tag,

    // TILE FILL
    output wire                       f_valid,
    output wire [               10:0] f_pos,
    output wire                       f_half,
    output wire [`IZS_AXI_DATA_W-1:0] f_data,
    output wire                       f_done,
    output wire [     `IZS_TAG_W-1:0] td_tag,
    output wire [                4:0] td_tile,
    output wire [    `IZS_TPOS_W-1:0] td_vend,
    output wire                       td_last_tile,
    output wire                       td_rd_err,
    input  wire                       t2_lo_free,
    input  wire                       t2_hi_free,
    input  wire [                6:0] t2_hi_limit,

    // CARRY RECORDS
    output wire                       cr_valid,
    input  wire                       cr_ready,
    output wire [     `IZS_TAG_W-1:0] cr_tag,
    output wire [                4:0] cr_tile,
    output wire [                4:0] cr_trial,
    output wire [                2:0] cr_beat,
    output wire [`IZS_AXI_DATA_W-1:0] cr_data,
    output wire                       cr_err,
    output wire                       cr_cold,

    // MEMORY READ ADDRESS
    output wire [`IZS_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `IZS_ADDR_W-1:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,

    // MEMORY READ DATA
    input  wire [  `IZS_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`IZS_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    output wire ev_rd_err,

    // STATUS
    output wire rd_idle
);

  localparam ADDR_W = `IZS_ADDR_W;
  localparam DATA_W = `IZS_AXI_DATA_W;
  localparam TAG_W = `IZS_TAG_W;
  localparam TPOS_W = `IZS_TPOS_W;
  localparam BEAM_W = `IZS_BEAM_W;
  localparam PASS_W = `IZS_PASS_W;
  localparam AXI_ID_W = `IZS_AXI_ID_W;
  localparam IDS = 32;
  localparam ID_W = 5;
  localparam GROUP_W = 8;  // burst index within a tile
  localparam BEAT_CNT_W = 13;
  localparam RECORDS = 32;  // carry ring slots, one tile
  localparam SLOT_W = 5;
  localparam integer LAST_RECORD_INT = RECORDS - 1;
  localparam [SLOT_W-1:0] LAST_RECORD = LAST_RECORD_INT[SLOT_W-1:0];
  localparam PAGE_W = ADDR_W - 12;
  localparam HOLDOFF = 2'd2;  // cycles after f_done before the free levels are trusted
  localparam [ADDR_W-1:0] CARRY_OFFSET = MAX_BEAMS * (40'd1 << `IZS_BEAM_REGION_SHIFT);
  localparam CMD_W = TAG_W + BEAM_W + PASS_W + 5 + 2 + 2 + 2 * TPOS_W + 2;
  localparam AR_W = ID_W + ADDR_W + 8;
  localparam CR_W = TAG_W + 5 + 5 + 3 + DATA_W + 2;
  localparam CR_DEPTH = 4;
  localparam TAGS = 1 << TAG_W;

  `include "izs_mem_map.vh"

  wire [1:0] unused_level_1;
  wire [1:0] unused_level_2;
  wire [1:0] unused_level_3;
  wire [2:0] unused_level_4;

  // COMMAND QUEUES
  // Every tile command feeds both the data walker and the carry walker, so it enters both queues.
  wire [CMD_W-1:0] tc_word = {
    tc_tag,
    tc_beam,
    tc_pass,
    tc_tile,
    tc_slot_prev,
    tc_slot_cur,
    tc_vstart,
    tc_vend,
    tc_last_tile,
    tc_cold
  };
  wire tile_q_ready;
  wire carry_q_ready;
  wire tile_q_valid;
  wire carry_q_valid;
  wire [CMD_W-1:0] tile_q_data;
  wire [CMD_W-1:0] carry_q_data;
  wire tile_q_pop;
  wire carry_q_pop;

  assign tc_ready = tile_q_ready && carry_q_ready && rst_n;

  izs_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2)
  ) u_tile_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(tc_valid && carry_q_ready),
      .s_ready(tile_q_ready),
      .s_data(tc_word),
      .m_valid(tile_q_valid),
      .m_ready(tile_q_pop),
      .m_data(tile_q_data),
      .level(unused_level_1)
  );

  izs_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2)
  ) u_carry_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(tc_valid && tile_q_ready),
      .s_ready(carry_q_ready),
      .s_data(tc_word),
      .m_valid(carry_q_valid),
      .m_ready(carry_q_pop),
      .m_data(carry_q_data),
      .level(unused_level_2)
  );

  // COMMAND FIELDS
  wire [TAG_W-1:0] tile_tag = tile_q_data[CMD_W-1-:TAG_W];
  wire [BEAM_W-1:0] tile_beam = tile_q_data[CMD_W-TAG_W-1-:BEAM_W];
  wire [PASS_W-1:0] tile_pass = tile_q_data[CMD_W-TAG_W-BEAM_W-1-:PASS_W];
  wire [4:0] tile_index = tile_q_data[CMD_W-TAG_W-BEAM_W-PASS_W-1-:5];
  wire [1:0] tile_slot_prev = tile_q_data[2*TPOS_W+5:2*TPOS_W+4];
  wire [1:0] tile_slot_cur = tile_q_data[2*TPOS_W+3:2*TPOS_W+2];
  wire [TPOS_W-1:0] tile_vstart = tile_q_data[2*TPOS_W+1:TPOS_W+2];
  wire [TPOS_W-1:0] tile_vend = tile_q_data[TPOS_W+1:2];
  wire tile_last = tile_q_data[1];

  wire [TAG_W-1:0] carry_tag = carry_q_data[CMD_W-1-:TAG_W];
  wire [BEAM_W-1:0] carry_beam = carry_q_data[CMD_W-TAG_W-1-:BEAM_W];
  wire [PASS_W-1:0] carry_pass = carry_q_data[CMD_W-TAG_W-BEAM_W-1-:PASS_W];
  wire [4:0] carry_tile = carry_q_data[CMD_W-TAG_W-BEAM_W-PASS_W-1-:5];
  wire carry_cold = carry_q_data[0];

  // The fetch addresses need only the ring slots, so the block index and the unused command
  // bits stay unread.
  wire unused_cmd = ^{tc_blk, tile_q_data[0], carry_q_data[2*TPOS_W+5:1]};

  // KILLED TAGS
  // A killed job's tiles still fill tree2 and send their carry records, but from zeros and cold
  // starts, because the writer may already be refilling the buffers they would read. The hard
  // shed mask arrives before the back end's notice, and a command on offer at that moment may
  // still be accepted, so a tag stays killed until its first command after the notice. The
  // scheduler reuses a tag only after the job end, which the back end sends once the last tile
  // of the killed job has passed, so that command starts a new job.
  reg [TAGS-1:0] killed_reg;
  reg [TAGS-1:0] notified_reg;  // back end told, the next command of the tag is a new job
  reg [TAGS-1:0] killed_next;
  reg [TAGS-1:0] notified_next;

  always @* begin
    killed_next   = killed_reg;
    notified_next = notified_reg;
    if (tc_valid && tc_ready && notified_reg[tc_tag]) begin
      killed_next[tc_tag]   = 1'b0;
      notified_next[tc_tag] = 1'b0;
    end
    if (kill_valid) begin
      killed_next[kill_tag]   = 1'b1;
      notified_next[kill_tag] = 1'b1;
    end
    killed_next = killed_next | hk_mask;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      killed_reg   <= {TAGS{1'b0}};
      notified_reg <= {TAGS{1'b0}};
    end else begin
      killed_reg   <= killed_next;
      notified_reg <= notified_next;
    end
  end

  wire tile_killed = killed_reg[tile_tag] || hk_mask[tile_tag];
  wire carry_killed = killed_reg[carry_tag] || hk_mask[carry_tag];
  wire carry_skip = carry_cold || carry_killed || cold_mask[carry_tag];

  // A warm job's carry reads wait for the previous job's carry writes. The wait is tested after
  // the skip, so a cold or killed job never waits.
  wire carry_wait = wait_mask[carry_tag] && !carry_skip;

  // BASE ADDRESSES
  reg [PAGE_W-1:0] mem_page_reg;
  reg [PAGE_W-1:0] carry_page_reg;

  always @(posedge clk) begin
    mem_page_reg   <= cfg_mem_base[ADDR_W-1:12];
    carry_page_reg <= mem_page_reg + CARRY_OFFSET[ADDR_W-1:12];
  end

  // ID POOL
  reg     [ IDS-1:0] id_free_reg;
  reg     [  ID_W:0] id_pick;
  wire               id_avail = id_pick[ID_W];
  wire    [ID_W-1:0] id_next = id_pick[ID_W-1:0];
  integer            k;

  always @* begin
    id_pick = {(ID_W + 1) {1'b0}};
    for (k = IDS - 1; k >= 0; k = k - 1) begin
      if (id_free_reg[k]) begin
        id_pick = {1'b1, k[ID_W-1:0]};
      end
    end
  end

  // READ ADDRESS QUEUE
  wire            ar_ready;
  wire            ar_push;
  reg  [AR_W-1:0] ar_word;
  wire            ar_m_valid;
  wire [AR_W-1:0] ar_m_data;

  izs_fifo #(
      .WIDTH(AR_W),
      .DEPTH(2)
  ) u_ar_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ar_push),
      .s_ready(ar_ready),
      .s_data(ar_word),
      .m_valid(ar_m_valid),
      .m_ready(m_axi_arready && rst_n),
      .m_data(ar_m_data),
      .level(unused_level_3)
  );

  assign m_axi_arvalid = ar_m_valid && rst_n;
  assign m_axi_arid = {{(AXI_ID_W - ID_W) {1'b0}}, ar_m_data[AR_W-1-:ID_W]};
  assign m_axi_araddr = ar_m_data[ADDR_W+7:8];
  assign m_axi_arlen = ar_m_data[7:0];
  assign m_axi_arsize = 3'd5;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;

  // TILE WALKER
  // The walk ends with the burst that holds vend. A range that ends in the overlap half is
  // outside what the scheduler sends, and such a command walks the whole tile.
  //
  // Upper bursts below tree2's limit go out while the last drain round is still reading the
  // buffer. The last burst of a walk waits for the whole upper half, so the tile is done only
  // once the drain has left its buffer.
  reg [GROUP_W:0] walk_group_reg;  // next burst, 256 once all are issued
  reg [1:0] holdoff_reg;
  wire [GROUP_W-1:0] walk_group = walk_group_reg[GROUP_W-1:0];
  wire [GROUP_W-1:0] walk_end_group = tile_vend[TPOS_W-1:TPOS_W-2] == 2'b01 ?
      tile_vend[TPOS_W-2:3] : {GROUP_W{1'b1}};
  wire walk_upper = walk_group[GROUP_W-1];
  wire walk_hi_ahead = walk_group != walk_end_group && walk_group[GROUP_W-2:0] < t2_hi_limit;
  wire walk_half_free = walk_upper ? t2_hi_free || walk_hi_ahead : t2_lo_free;
  wire walk_on = tile_q_valid && !walk_group_reg[GROUP_W] && holdoff_reg == 2'd0 && walk_half_free;
  wire [TPOS_W-1:0] walk_first = {1'b0, walk_group, 3'b000};
  wire [TPOS_W-1:0] walk_last = {1'b0, walk_group, 3'b111};
  wire walk_outside = walk_last < tile_vstart || walk_first > tile_vend;
  wire walk_zero = walk_outside || tile_killed;
  reg [7:0] walk_zmask;
  integer i;

  always @* begin
    for (i = 0; i < 8; i = i + 1) begin
      walk_zmask[i] = ({1'b0, walk_group, i[2:0]} < tile_vstart) ||
          ({1'b0, walk_group, i[2:0]} > tile_vend);
    end
  end

  // ZERO BURSTS
  wire zq_ready;
  wire zq_valid;
  wire [GROUP_W-1:0] zq_group;
  wire zq_pop;

  izs_fifo #(
      .WIDTH(GROUP_W),
      .DEPTH(4)
  ) u_zero_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(walk_on && walk_zero),
      .s_ready(zq_ready),
      .s_data(walk_group),
      .m_valid(zq_valid),
      .m_ready(zq_pop),
      .m_data(zq_group),
      .level(unused_level_4)
  );

  // CARRY WALKER
  reg [SLOT_W:0] carry_idx_reg;  // next record of the head command
  reg [SLOT_W:0] ring_count_reg;
  reg [SLOT_W-1:0] ring_wr_reg;
  wire carry_on = carry_q_valid && !carry_idx_reg[SLOT_W] && !ring_count_reg[SLOT_W];

  // READ ISSUE
  // Tile and carry reads share the ID pool and the address queue, and take turns when both wait.
  wire tile_req = walk_on && !walk_zero && id_avail && ar_ready;
  wire carry_req = carry_on && !carry_skip && !carry_wait && id_avail && ar_ready;
  reg turn_carry_reg;
  wire issue_tile = tile_req && !(carry_req && turn_carry_reg);
  wire issue_carry = carry_req && !issue_tile;
  wire walk_step = issue_tile || (walk_on && walk_zero && zq_ready);
  wire carry_step = issue_carry || (carry_on && carry_skip);

  assign ar_push = issue_tile || issue_carry;

  wire [1:0] walk_slot = walk_upper ? tile_slot_cur : tile_slot_prev;
  wire [12:0] buf_page = izs_buf_page(tile_pass, walk_slot, tile_index, walk_group[6:3]);
  wire [11:0] carry_record = izs_carry_record(carry_pass, {carry_tile, carry_idx_reg[4:0]});
  wire [PAGE_W-1:0] tile_page = mem_page_reg + {{(PAGE_W - 19) {1'b0}}, tile_beam, buf_page};
  wire [PAGE_W-1:0] carry_page = carry_page_reg +
      {{(PAGE_W - 14) {1'b0}}, carry_beam, carry_record[11:4]};

  always @* begin
    if (issue_tile) begin
      ar_word = {id_next, tile_page, walk_group[2:0], 3'b000, 6'b000000, 8'd15};
    end else begin
      ar_word = {id_next, carry_page, carry_record[3:0], 8'h00, 8'd7};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_carry_reg <= 1'b0;
    end else if (tile_req && carry_req) begin
      turn_carry_reg <= !turn_carry_reg;
    end
  end

  // ID TABLE
  reg               id_carry_reg[0:IDS-1];
  reg [GROUP_W-1:0] id_group_reg[0:IDS-1];
  reg [        7:0] id_zmask_reg[0:IDS-1];
  reg [ SLOT_W-1:0] id_slot_reg [0:IDS-1];
  reg [        3:0] id_beat_reg [0:IDS-1];
  reg               id_err_reg  [0:IDS-1];

  // READ DATA SLICE
  localparam R_W = ID_W + DATA_W + 2;
  wire           r_valid;
  wire [R_W-1:0] r_data;

  izs_skid #(
      .WIDTH(R_W)
  ) u_r_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(m_axi_rvalid && rst_n),
      .s_ready(m_axi_rready),
      .s_data({m_axi_rid[ID_W-1:0], m_axi_rdata, m_axi_rresp[1], m_axi_rlast}),
      .m_valid(r_valid),
      .m_ready(1'b1),
      .m_data(r_data)
  );

  // The ID field is five bits wide inside, and only tile/carry IDs 0..31 are ever issued.
  wire unused_rid = ^{m_axi_rid[AXI_ID_W-1:ID_W], m_axi_rresp[0], cfg_mem_base[11:0]};

  wire [ID_W-1:0] r_id = r_data[R_W-1-:ID_W];
  wire [DATA_W-1:0] r_payload = r_data[DATA_W+1:2];
  wire r_bad = r_data[1];
  wire r_last = r_data[0];
  wire r_carry = id_carry_reg[r_id];
  wire [3:0] r_beat = id_beat_reg[r_id];
  wire r_err_burst = id_err_reg[r_id] || r_bad;
  wire r_tile_beat = r_valid && !r_carry;
  wire r_carry_beat = r_valid && r_carry;
  // Every tile read in flight belongs to the head command, so a kill also blanks its late beats.
  wire r_zero = id_zmask_reg[r_id][r_beat[3:1]] || r_bad || tile_killed;

  always @(posedge clk) begin
    if (!rst_n) begin
      id_free_reg <= {IDS{1'b1}};
    end else begin
      if (ar_push) begin
        id_free_reg[id_next] <= 1'b0;
      end
      if (r_valid && r_last) begin
        id_free_reg[r_id] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_push) begin
      id_carry_reg[id_next] <= issue_carry;
      id_group_reg[id_next] <= walk_group;
      id_zmask_reg[id_next] <= walk_zmask;
      id_slot_reg[id_next]  <= ring_wr_reg;
      id_beat_reg[id_next]  <= 4'd0;
      id_err_reg[id_next]   <= 1'b0;
    end
    if (r_valid) begin
      id_beat_reg[r_id] <= r_beat + 1'b1;
      id_err_reg[r_id]  <= r_err_burst;
    end
  end

  // ZERO BEATS
  reg zero_active_reg;
  reg [GROUP_W-1:0] zero_group_reg;
  reg [3:0] zero_beat_reg;
  wire zero_beat = zero_active_reg && !r_tile_beat;

  assign zq_pop = !zero_active_reg || (zero_beat && zero_beat_reg == 4'd15);

  always @(posedge clk) begin
    if (!rst_n) begin
      zero_active_reg <= 1'b0;
      zero_beat_reg   <= 4'd0;
    end else begin
      if (zq_pop) begin
        zero_active_reg <= zq_valid;
        zero_beat_reg   <= 4'd0;
      end else if (zero_beat) begin
        zero_beat_reg <= zero_beat_reg + 1'b1;
      end
    end
    if (zq_pop) begin
      zero_group_reg <= zq_group;
    end
  end

  // FILL OUTPUT
  reg                   f_valid_reg;
  reg  [          10:0] f_pos_reg;
  reg                   f_half_reg;
  reg  [    DATA_W-1:0] f_data_reg;
  reg  [BEAT_CNT_W-1:0] fill_count_reg;
  reg                   tile_err_reg;
  reg                   fill_end_reg;
  reg                   f_done_reg;
  reg                   done_err_reg;
  reg  [     TAG_W-1:0] done_tag_reg;
  reg  [           4:0] done_tile_reg;
  reg  [    TPOS_W-1:0] done_vend_reg;
  reg                   done_last_reg;
  reg                   rd_err_event_reg;

  wire                  fill_beat = r_tile_beat || zero_beat;
  wire                  fill_end = fill_beat && fill_count_reg == {1'b0, walk_end_group, 4'hf};

  always @(posedge clk) begin
    if (!rst_n) begin
      f_valid_reg <= 1'b0;
      fill_count_reg <= {BEAT_CNT_W{1'b0}};
      tile_err_reg <= 1'b0;
      fill_end_reg <= 1'b0;
      f_done_reg <= 1'b0;
      rd_err_event_reg <= 1'b0;
    end else begin
      f_valid_reg <= fill_beat;
      fill_end_reg <= fill_end;
      f_done_reg <= fill_end_reg;
      rd_err_event_reg <= r_valid && r_last && r_err_burst;
      if (fill_end) begin
        fill_count_reg <= {BEAT_CNT_W{1'b0}};
        tile_err_reg   <= 1'b0;
      end else begin
        if (fill_beat) begin
          fill_count_reg <= fill_count_reg + 1'b1;
        end
        if (r_tile_beat && r_bad) begin
          tile_err_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (r_tile_beat) begin
      f_pos_reg  <= {id_group_reg[r_id], r_beat[3:1]};
      f_half_reg <= r_beat[0];
      f_data_reg <= r_zero ? {DATA_W{1'b0}} : r_payload;
    end else begin
      f_pos_reg  <= {zero_group_reg, zero_beat_reg[3:1]};
      f_half_reg <= zero_beat_reg[0];
      f_data_reg <= {DATA_W{1'b0}};
    end
    if (fill_end) begin
      done_err_reg  <= tile_err_reg || (r_tile_beat && r_bad);
      done_tag_reg  <= tile_tag;
      done_tile_reg <= tile_index;
      done_vend_reg <= tile_vend;
      done_last_reg <= tile_last;
    end
  end

  assign f_valid = f_valid_reg;
  assign f_pos = f_pos_reg;
  assign f_half = f_half_reg;
  assign f_data = f_data_reg;
  assign f_done = f_done_reg;
  assign td_tag = done_tag_reg;
  assign td_tile = done_tile_reg;
  assign td_vend = done_vend_reg;
  assign td_last_tile = done_last_reg;
  assign td_rd_err = done_err_reg;
  assign rf_valid = f_done_reg;
  assign rf_tag = done_tag_reg;
  assign rf_last_tile = done_last_reg;
  assign rerr_valid = f_done_reg && done_err_reg;
  assign rerr_tag = done_tag_reg;
  assign ev_rd_err = rd_err_event_reg;

  // WALKER STATE
  // The tile command leaves its queue when its fill completes, and the walker then waits for
  // tree2 to present the free levels of the other buffer.
  assign tile_q_pop = f_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_group_reg <= {(GROUP_W + 1) {1'b0}};
      holdoff_reg <= 2'd0;
    end else begin
      if (f_done_reg) begin
        walk_group_reg <= {(GROUP_W + 1) {1'b0}};
        holdoff_reg <= HOLDOFF;
      end else begin
        if (walk_step) begin
          walk_group_reg <= walk_group == walk_end_group ? {1'b1, {GROUP_W{1'b0}}} :
              walk_group_reg + 1'b1;
        end
        if (holdoff_reg != 2'd0) begin
          holdoff_reg <= holdoff_reg - 1'b1;
        end
      end
    end
  end

  // CARRY RING
  // One slot per record of a tile, so the ring slot of a record is also its trial index.
  reg [RECORDS-1:0] slot_done_reg;
  reg [RECORDS-1:0] slot_err_reg;
  reg [RECORDS-1:0] slot_cold_reg;
  reg [TAG_W-1:0] slot_tag_reg[0:RECORDS-1];
  reg [4:0] slot_tile_reg[0:RECORDS-1];
  reg [SLOT_W-1:0] ring_rd_reg;
  reg [2:0] out_beat_reg;
  reg ram_read_reg;
  reg [CR_W-DATA_W-1:0] ram_meta_reg;
  wire [DATA_W-1:0] ram_rdata;
  wire cr_q_ready;
  wire [$clog2(CR_DEPTH+1)-1:0] cr_q_level;
  wire cr_q_valid;
  wire [CR_W-1:0] cr_q_data;

  wire head_done = slot_done_reg[ring_rd_reg];
  wire head_short = slot_err_reg[ring_rd_reg] || slot_cold_reg[ring_rd_reg];
  wire room = {1'b0, cr_q_level} + {3'b000, ram_read_reg} < CR_DEPTH;
  wire short_push = head_done && head_short && room && !ram_read_reg;
  wire ram_read = head_done && !head_short && room && !r_carry_beat;
  wire slot_free = short_push || (ram_read && out_beat_reg == 3'd7);
  wire [CR_W-DATA_W-1:0] head_meta = {
    slot_tag_reg[ring_rd_reg],
    slot_tile_reg[ring_rd_reg],
    ring_rd_reg,
    short_push ? 3'd7 : out_beat_reg,
    slot_err_reg[ring_rd_reg],
    slot_cold_reg[ring_rd_reg]
  };

  assign carry_q_pop = carry_step && carry_idx_reg[SLOT_W-1:0] == LAST_RECORD;

  // LATE COLD MARKS
  // A job marked cold after some of its carry reads were issued must still start cold, so the
  // records already read for it go out as cold markers too. The head record is left alone once
  // its output has begun, so that a record is never cut short.
  reg [RECORDS-1:0] slot_mark;
  integer s;

  always @* begin
    for (s = 0; s < RECORDS; s = s + 1) begin
      slot_mark[s] = cold_mask[slot_tag_reg[s]] &&
          !(ring_rd_reg == s[SLOT_W-1:0] && (ram_read || out_beat_reg != 3'd0));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_idx_reg <= {(SLOT_W + 1) {1'b0}};
      ring_count_reg <= {(SLOT_W + 1) {1'b0}};
      ring_wr_reg <= {SLOT_W{1'b0}};
      ring_rd_reg <= {SLOT_W{1'b0}};
      out_beat_reg <= 3'd0;
      ram_read_reg <= 1'b0;
      slot_done_reg <= {RECORDS{1'b0}};
    end else begin
      ram_read_reg <= ram_read;
      if (carry_q_pop) begin
        carry_idx_reg <= {(SLOT_W + 1) {1'b0}};
      end else if (carry_step) begin
        carry_idx_reg <= carry_idx_reg + 1'b1;
      end
      if (carry_step) begin
        ring_wr_reg <= ring_wr_reg + 1'b1;
      end
      if (carry_step && !slot_free) begin
        ring_count_reg <= ring_count_reg + 1'b1;
      end else if (slot_free && !carry_step) begin
        ring_count_reg <= ring_count_reg - 1'b1;
      end
      if (ram_read) begin
        out_beat_reg <= out_beat_reg + 1'b1;
      end
      if (slot_free) begin
        ring_rd_reg <= ring_rd_reg + 1'b1;
        slot_done_reg[ring_rd_reg] <= 1'b0;
      end
      if (carry_step && carry_skip) begin
        slot_done_reg[ring_wr_reg] <= 1'b1;
      end
      if (r_carry_beat && r_last) begin
        slot_done_reg[id_slot_reg[r_id]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    slot_cold_reg <= slot_cold_reg | slot_mark;
    if (carry_step) begin
      slot_tag_reg[ring_wr_reg]  <= carry_tag;
      slot_tile_reg[ring_wr_reg] <= carry_tile;
      slot_cold_reg[ring_wr_reg] <= carry_skip;
      slot_err_reg[ring_wr_reg]  <= 1'b0;
    end
    if (r_carry_beat && r_last) begin
      slot_err_reg[id_slot_reg[r_id]] <= r_err_burst;
    end
    if (ram_read) begin
      ram_meta_reg <= head_meta;
    end
  end

  // Carry writes from the read channel take the port first, so a pending output read waits.
  izs_ram_sp #(
      .WIDTH(DATA_W),
      .DEPTH(RECORDS * 8)
  ) u_carry_ram (
      .clk(clk),
      .en(r_carry_beat || ram_read),
      .we(r_carry_beat),
      .addr(r_carry_beat ? {id_slot_reg[r_id], r_beat[2:0]} : {ring_rd_reg, out_beat_reg}),
      .wdata(r_payload),
      .rdata(ram_rdata)
  );

  izs_fifo #(
      .WIDTH(CR_W),
      .DEPTH(CR_DEPTH)
  ) u_cr_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ram_read_reg || short_push),
      .s_ready(cr_q_ready),
      .s_data(ram_read_reg ? {ram_meta_reg[CR_W-DATA_W-1:2], ram_rdata, 2'b00} :
                             {head_meta[CR_W-DATA_W-1:2], {DATA_W{1'b0}}, head_meta[1:0]}),
      .m_valid(cr_q_valid),
      .m_ready(cr_ready),
      .m_data(cr_q_data),
      .level(cr_q_level)
  );

  wire unused_cr = ^{cr_q_ready, ram_meta_reg[1:0]};

  assign cr_valid = cr_q_valid && rst_n;
  assign cr_tag   = cr_q_data[CR_W-1-:TAG_W];
  assign cr_tile  = cr_q_data[CR_W-TAG_W-1-:5];
  assign cr_trial = cr_q_data[CR_W-TAG_W-6-:5];
  assign cr_beat  = cr_q_data[CR_W-TAG_W-11-:3];
  assign cr_data  = cr_q_data[DATA_W+1:2];
  assign cr_err   = cr_q_data[1];
  assign cr_cold  = cr_q_data[0];

  // STATUS
  reg rd_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_idle_reg <= 1'b1;
    end else begin
      rd_idle_reg <= !tile_q_valid && !carry_q_valid && id_free_reg == {IDS{1'b1}} &&
          !ar_m_valid && !r_valid && !zq_valid && !zero_active_reg && !f_valid_reg &&
          !fill_end_reg && !f_done_reg && ring_count_reg == {(SLOT_W + 1) {1'b0}} &&
          !ram_read_reg && !cr_q_valid;
    end
  end

  assign rd_idle = rd_idle_reg;

endmodule
