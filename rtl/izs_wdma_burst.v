// Burst engine of the writer: packing flushes and carry records onto the AXI write channels.
`include "izs_defs.vh"

module izs_wdma_burst #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire [`IZS_ADDR_W-1:0] cfg_mem_base,

    // FLUSH COMMANDS
    input  wire                   cmd_valid,
    output wire                   cmd_ready,
    output wire                   flush_active,
    input  wire [`IZS_BEAM_W-1:0] cmd_beam,
    input  wire [`IZS_PASS_W-1:0] cmd_pass,
    input  wire [            1:0] cmd_slot,
    input  wire [ `IZS_POS_W-1:0] cmd_last_pos,
    input  wire [            2:0] cmd_lo,
    input  wire [            2:0] cmd_hi,
    input  wire                   cmd_prev_done,
    input  wire                   cmd_cur_done,
    input  wire                   cmd_marker,

    // PACKING BUFFER READ PORT
    output wire                                                   pack_read_want,
    input  wire                                                   pack_read,
    output wire [$clog2(MAX_BEAMS*(512+256*(`IZS_PASSES-1)))-1:0] pack_read_addr,
    input  wire [                            `IZS_AXI_DATA_W-1:0] pack_rdata,

    // STREAM RELEASE AND BUFFER COMPLETION
    output wire                   clear_valid,
    output wire [`IZS_BEAM_W-1:0] clear_beam,
    output wire [`IZS_PASS_W-1:0] clear_pass,
    output wire                   done_valid,
    output wire                   done_err,
    input  wire                   done_ready,

    // CARRY WRITE-BACK
    input  wire                       cw_valid,
    output wire                       cw_ready,
    input  wire [    `IZS_ADDR_W-1:0] cw_addr,
    input  wire [                2:0] cw_beat,
    input  wire [`IZS_AXI_DATA_W-1:0] cw_data,
    input  wire                       cw_last,
    output wire                       cwerr_valid,
    output wire [    `IZS_BEAM_W-1:0] cwerr_beam,
    output wire [    `IZS_PASS_W-1:0] cwerr_pass,

    // CARRY FENCE
    input  wire                  job_end_valid,
    output wire                  job_end_ready,
    input  wire [`IZS_TAG_W-1:0] job_end_tag,
    output wire                  fence_valid,
    output wire [`IZS_TAG_W-1:0] fence_tag,
    output wire                  fence_err,

    // MEMORY WRITE ADDRESS
    output wire [`IZS_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `IZS_ADDR_W-1:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,

    // MEMORY WRITE DATA
    output wire [`IZS_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [               31:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,

    // MEMORY WRITE RESPONSE
    input  wire [`IZS_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,

    output wire ev_wr_err
);

  `include "izs_mem_map.vh"

  // Pass of a carry record from its 128 KiB part of the beam's megabyte, the inverse of
  // izs_carry_record. Pass 0 takes parts 0 and 1, and pass p above 0 takes part p + 1.
  function [`IZS_PASS_W-1:0] carry_record_pass;
    input [2:0] part;  // record index bits 11:9
    begin
      if (part[2:1] == 2'b00) begin
        carry_record_pass = {`IZS_PASS_W{1'b0}};
      end else begin
        carry_record_pass = part - 3'd1;
      end
    end
  endfunction

  localparam ADDR_W = `IZS_ADDR_W;
  localparam DATA_W = `IZS_AXI_DATA_W;
  localparam BEAM_W = `IZS_BEAM_W;
  localparam POS_W = `IZS_POS_W;
  localparam PAGE_W = ADDR_W - 12;
  localparam PASS_W = `IZS_PASS_W;
  localparam BW = $clog2(MAX_BEAMS);
  localparam STREAMS = MAX_BEAMS * `IZS_PASS_ROWS;
  localparam BEAM_ENTRIES = 512 + 256 * (`IZS_PASSES - 1);
  localparam PACK_AW = $clog2(MAX_BEAMS * BEAM_ENTRIES);
  localparam [PACK_AW-1:0] BEAM_ENTRIES_A = BEAM_ENTRIES[PACK_AW-1:0];
  localparam [ADDR_W-1:0] CARRY_OFFSET = MAX_BEAMS * (40'd1 << `IZS_BEAM_REGION_SHIFT);
  localparam W_DEPTH = 4;
  localparam B_DEPTH = 32;

  // BASE ADDRESSES
  reg [PAGE_W-1:0] mem_page_reg;
  reg [PAGE_W-1:0] carry_page_reg;

  always @(posedge clk) begin
    mem_page_reg   <= cfg_mem_base[ADDR_W-1:12];
    carry_page_reg <= mem_page_reg + CARRY_OFFSET[ADDR_W-1:12];
  end

  wire unused_base = ^cfg_mem_base[11:0];

  // BURST ENGINE
  localparam ENG_BOUND = 2'd0;
  localparam ENG_BLOCK = 2'd1;
  localparam ENG_CARRY = 2'd2;

  reg [1:0] eng_state_reg;
  reg cmd_active_reg;
  reg [BEAM_W-1:0] fl_beam_reg;
  reg [PASS_W-1:0] fl_pass_reg;
  reg [PACK_AW-1:0] fl_base_reg;
  reg [3:0] fl_n1_reg;
  reg [3:0] fl_n2_reg;
  reg [POS_W-1:0] fl_s1_reg;
  reg [POS_W-1:0] fl_s2_reg;
  reg [2:0] fl_e1_reg;
  reg [2:0] fl_e2_reg;
  reg [1:0] fl_slot1_reg;
  reg [1:0] fl_slot2_reg;
  reg fl_prev_done_reg;
  reg fl_cur_done_reg;
  reg [3:0] fl_trial_reg;
  reg fl_seg2_reg;
  reg [PACK_AW-1:0] rd_addr_reg;
  reg [4:0] rd_left_reg;
  reg rd_inflight_reg;
  reg rd_last_reg;
  reg turn_carry_reg;

  // segment split at the 4 KiB page, which is also the block edge
  wire [3:0] q_count = {1'b0, cmd_hi - cmd_lo} + 4'd1;
  wire [POS_W-1:0] q_first = cmd_last_pos - {{(POS_W - 3) {1'b0}}, cmd_hi - cmd_lo};
  wire q_wrap = q_first > cmd_last_pos;
  wire [6:0] q_page_end = {1'b0, q_first[5:0]} + {3'b000, q_count} - 7'd1;
  wire q_split = q_first[5:0] != 6'd0 && q_page_end[6];
  wire [6:0] q_to_page = 7'd64 - {1'b0, q_first[5:0]};
  wire [3:0] q_n1 = q_split ? q_to_page[3:0] : q_count;
  wire [PACK_AW-1:0] cmd_beam_base = {{(PACK_AW - BW) {1'b0}}, cmd_beam[BW-1:0]} * BEAM_ENTRIES_A;
  wire [PASS_W+7:0] cmd_pass_off = cmd_pass == {PASS_W{1'b0}} ? {(PASS_W + 8) {1'b0}} :
      {cmd_pass + 1'b1, 8'd0};

  wire unused_page = ^{q_to_page[6:4], q_page_end[5:0]};

  // engine decisions
  wire aw_room;
  wire b_room;
  wire [2:0] w_level;
  wire fl_room = aw_room && b_room;
  wire at_bound = eng_state_reg == ENG_BOUND;
  wire carry_go = at_bound && cw_valid && fl_room && !rd_inflight_reg &&
                  (turn_carry_reg || !(cmd_active_reg || cmd_valid));
  wire cmd_load = at_bound && !cmd_active_reg && cmd_valid && b_room && !carry_go;
  wire block_go = at_bound && cmd_active_reg && fl_room && !carry_go;
  wire [3:0] seg_n = fl_seg2_reg ? fl_n2_reg : fl_n1_reg;
  wire [POS_W-1:0] seg_s = fl_seg2_reg ? fl_s2_reg : fl_s1_reg;
  wire [2:0] seg_e = fl_seg2_reg ? fl_e2_reg : fl_e1_reg;
  wire [1:0] seg_slot = fl_seg2_reg ? fl_slot2_reg : fl_slot1_reg;
  reg fl_hi_reg;  // upper sixteen trial regions of pass 0
  wire fl_pass0 = fl_pass_reg == {PASS_W{1'b0}};
  wire pack_hi = fl_pass0 && fl_hi_reg;
  wire [4:0] region = {!fl_pass0 || fl_hi_reg, fl_trial_reg};
  wire trials_end = fl_trial_reg == 4'd15 && (!fl_pass0 || fl_hi_reg);
  wire seg_end = fl_seg2_reg || fl_n2_reg == 4'd0;
  wire burst_last_buf = trials_end &&
      ((fl_prev_done_reg && !fl_seg2_reg) || (fl_cur_done_reg && seg_end));
  wire [12:0] buf_page = izs_buf_page(fl_pass_reg, seg_slot, region, seg_s[9:6]);
  wire [PAGE_W-1:0] burst_page = mem_page_reg +
      {{(PAGE_W - BEAM_W - 13) {1'b0}}, fl_beam_reg, buf_page};
  wire [PACK_AW-1:0] burst_base = fl_base_reg +
      {{(PACK_AW - 9) {1'b0}}, pack_hi, fl_trial_reg, seg_e, 1'b0};
  wire [3:0] seg_len = seg_n - 4'd1;

  assign pack_read_want = eng_state_reg == ENG_BLOCK && rd_left_reg != 5'd0 &&
                          ({1'b0, w_level} + {3'b000, rd_inflight_reg}) < W_DEPTH;
  assign pack_read_addr = rd_addr_reg;
  wire read_final = pack_read && rd_left_reg == 5'd1;
  wire flush_end = read_final && trials_end && seg_end;
  assign cmd_ready    = cmd_load;
  assign flush_active = cmd_active_reg;
  assign clear_valid  = flush_end;
  assign clear_beam   = fl_beam_reg;
  assign clear_pass   = fl_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_state_reg <= ENG_BOUND;
      cmd_active_reg <= 1'b0;
      rd_left_reg <= 5'd0;
      rd_inflight_reg <= 1'b0;
      turn_carry_reg <= 1'b0;
    end else begin
      rd_inflight_reg <= pack_read;
      if (cmd_load) begin
        cmd_active_reg <= !cmd_marker;
      end else if (flush_end) begin
        cmd_active_reg <= 1'b0;
      end
      case (eng_state_reg)
        ENG_BOUND: begin
          if (carry_go) begin
            eng_state_reg  <= ENG_CARRY;
            turn_carry_reg <= 1'b0;
          end else if (block_go) begin
            eng_state_reg  <= ENG_BLOCK;
            rd_left_reg    <= {seg_n, 1'b0};
            turn_carry_reg <= 1'b1;
          end
        end
        ENG_BLOCK: begin
          if (pack_read) begin
            rd_left_reg <= rd_left_reg - 1'b1;
          end
          if (read_final) begin
            eng_state_reg <= ENG_BOUND;
          end
        end
        default: begin
          if (cw_valid && cw_ready && cw_last) begin
            eng_state_reg <= ENG_BOUND;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cmd_load) begin
      fl_beam_reg <= cmd_beam;
      fl_pass_reg <= cmd_pass;
      fl_base_reg <= cmd_beam_base + {{(PACK_AW - PASS_W - 8) {1'b0}}, cmd_pass_off};
      fl_n1_reg <= q_n1;
      fl_n2_reg <= q_count - q_n1;
      fl_s1_reg <= q_first;
      fl_s2_reg <= q_first + {{(POS_W - 4) {1'b0}}, q_n1};
      fl_e1_reg <= cmd_lo;
      fl_e2_reg <= cmd_lo + q_n1[2:0];
      fl_slot1_reg <= q_wrap ? cmd_slot - 2'd1 : cmd_slot;
      fl_slot2_reg <= cmd_slot;
      fl_prev_done_reg <= cmd_prev_done;
      fl_cur_done_reg <= cmd_cur_done;
      fl_trial_reg <= 4'd0;
      fl_hi_reg <= 1'b0;
      fl_seg2_reg <= 1'b0;
    end else if (read_final) begin
      if (!seg_end) begin
        fl_seg2_reg <= 1'b1;
      end else begin
        fl_seg2_reg <= 1'b0;
        {fl_hi_reg, fl_trial_reg} <= {fl_hi_reg, fl_trial_reg} + 1'b1;
      end
    end
    if (block_go) begin
      rd_addr_reg <= burst_base;
    end else if (pack_read) begin
      rd_addr_reg <= rd_addr_reg + 1'b1;
    end
    if (pack_read) begin
      rd_last_reg <= rd_left_reg == 5'd1;
    end
  end

  // WRITE ADDRESS QUEUE
  localparam AW_W = ADDR_W + 8;
  wire [PAGE_W-1:0] carry_rel_page = cw_addr[ADDR_W-1:12] - carry_page_reg;
  wire [2:0] carry_part = carry_rel_page[7:5];
  wire [AW_W-1:0] aw_word = carry_go ? {cw_addr, 8'd7} :
                                       {burst_page, seg_s[5:0], 6'd0, 3'd0, seg_len, 1'b1};
  wire aw_m_valid;
  wire [AW_W-1:0] aw_m_data;
  wire [2:0] aw_level;

  izs_fifo #(
      .WIDTH(AW_W),
      .DEPTH(4)
  ) u_aw_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(carry_go || block_go),
      .s_ready(aw_room),
      .s_data(aw_word),
      .m_valid(aw_m_valid),
      .m_ready(m_axi_awready && rst_n),
      .m_data(aw_m_data),
      .level(aw_level)
  );

  wire unused_aw = ^{aw_level, carry_rel_page[PAGE_W-1:14], carry_rel_page[4:0], cw_beat};

  assign m_axi_awvalid = aw_m_valid && rst_n;
  assign m_axi_awid = {`IZS_AXI_ID_W{1'b0}};
  assign m_axi_awaddr = aw_m_data[AW_W-1:8];
  assign m_axi_awlen = aw_m_data[7:0];
  assign m_axi_awsize = 3'd5;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;

  // WRITE DATA QUEUE
  wire w_m_valid;
  wire [DATA_W:0] w_m_data;
  wire w_room;

  assign cw_ready = eng_state_reg == ENG_CARRY && w_level < W_DEPTH && rst_n;

  izs_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(W_DEPTH)
  ) u_w_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(rd_inflight_reg || (cw_valid && cw_ready)),
      .s_ready(w_room),
      .s_data(rd_inflight_reg ? {rd_last_reg, pack_rdata} : {cw_last, cw_data}),
      .m_valid(w_m_valid),
      .m_ready(m_axi_wready && rst_n),
      .m_data(w_m_data),
      .level(w_level)
  );

  wire unused_w = w_room;

  assign m_axi_wvalid = w_m_valid && rst_n;
  assign m_axi_wdata  = w_m_data[DATA_W-1:0];
  assign m_axi_wlast  = w_m_data[DATA_W];
  assign m_axi_wstrb  = {32{1'b1}};

  // RESPONSE TRACKING
  // {marker, carry, last_buf, beam, pass, slot}, with the tag in the beam field of a job end
  localparam BT_W = 3 + BEAM_W + PASS_W + 2;
  localparam TAG_W = `IZS_TAG_W;
  wire bt_valid;
  wire bt_pop;
  wire [BT_W-1:0] bt_head;
  wire [5:0] bt_level;
  reg [BT_W-1:0] bt_word;
  wire cmd_mark_push = cmd_load && cmd_marker;
  wire end_push = job_end_valid && b_room && !carry_go && !block_go && !cmd_mark_push && rst_n;

  assign job_end_ready = end_push;

  // The job end takes the last branch, so the carry input keeps a single select level on its way
  // to the queue. A marker that could load holds the queue's room, so it excludes a job end.
  wire mark_sel = at_bound && !cmd_active_reg && cmd_valid && cmd_marker;

  always @* begin
    if (carry_go) begin
      bt_word = {3'b010, carry_rel_page[13:8], carry_record_pass(carry_part), 2'b00};
    end else if (block_go) begin
      bt_word = {2'b00, burst_last_buf, fl_beam_reg, fl_pass_reg, seg_slot};
    end else if (mark_sel) begin
      bt_word = {3'b101, cmd_beam, cmd_pass, cmd_slot};
    end else begin
      bt_word = {3'b110, {(BEAM_W - TAG_W) {1'b0}}, job_end_tag, {(PASS_W + 2) {1'b0}}};
    end
  end

  izs_fifo #(
      .WIDTH(BT_W),
      .DEPTH(B_DEPTH)
  ) u_bt_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(carry_go || block_go || cmd_mark_push || (job_end_valid && b_room && rst_n)),
      .s_ready(b_room),
      .s_data(bt_word),
      .m_valid(bt_valid),
      .m_ready(bt_pop),
      .m_data(bt_head),
      .level(bt_level)
  );

  wire unused_bt = ^{bt_level, m_axi_bid, m_axi_bresp[0]};

  wire bt_marker = bt_head[BT_W-1];
  wire bt_carry = bt_head[BT_W-2];
  wire bt_last_buf = bt_head[BT_W-3];
  wire [BEAM_W-1:0] bt_beam = bt_head[BT_W-4-:BEAM_W];
  wire [PASS_W-1:0] bt_pass = bt_head[PASS_W+1:2];
  wire [1:0] bt_slot = bt_head[1:0];
  wire [BW+PASS_W+1:0] bt_buf = {`IZS_STREAM(bt_beam[BW-1:0], bt_pass), bt_slot};
  wire b_bad = m_axi_bresp[1];
  wire b_take = bt_valid && !bt_marker && m_axi_bvalid && (!bt_last_buf || done_ready);
  wire mark_take = bt_valid && bt_marker && !bt_carry && done_ready;
  wire end_take = bt_valid && bt_marker && bt_carry;

  assign m_axi_bready = bt_valid && !bt_marker && (!bt_last_buf || done_ready) && rst_n;
  assign bt_pop = b_take || mark_take || end_take;

  reg [STREAMS*4-1:0] buf_err_reg;
  wire buf_err = buf_err_reg[bt_buf] || (b_take && b_bad);
  assign done_valid = (b_take || mark_take) && bt_last_buf;
  assign done_err   = buf_err;

  reg ev_wr_err_reg;
  reg cwerr_valid_reg;
  reg [BEAM_W-1:0] cwerr_beam_reg;
  reg [PASS_W-1:0] cwerr_pass_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_err_reg <= {(STREAMS * 4) {1'b0}};
      ev_wr_err_reg <= 1'b0;
      cwerr_valid_reg <= 1'b0;
    end else begin
      ev_wr_err_reg   <= b_take && b_bad;
      cwerr_valid_reg <= b_take && b_bad && bt_carry;
      if (done_valid) begin
        buf_err_reg[bt_buf] <= 1'b0;
      end else if (b_take && b_bad && !bt_carry) begin
        buf_err_reg[bt_buf] <= 1'b1;
      end
    end
    cwerr_beam_reg <= bt_beam;
    cwerr_pass_reg <= bt_pass;
  end

  assign ev_wr_err   = ev_wr_err_reg;
  assign cwerr_valid = cwerr_valid_reg;
  assign cwerr_beam  = cwerr_beam_reg;
  assign cwerr_pass  = cwerr_pass_reg;

  // CARRY FENCE
  // Jobs reach the writer one after another, so the errors since the last job end are the job's.
  reg carry_err_reg;
  reg fence_valid_reg;
  reg [TAG_W-1:0] fence_tag_reg;
  reg fence_err_reg;
  wire carry_bad = b_take && b_bad && bt_carry;

  always @(posedge clk) begin
    if (!rst_n) begin
      carry_err_reg   <= 1'b0;
      fence_valid_reg <= 1'b0;
    end else begin
      fence_valid_reg <= end_take;
      if (end_take) begin
        carry_err_reg <= 1'b0;
      end else if (carry_bad) begin
        carry_err_reg <= 1'b1;
      end
    end
    fence_tag_reg <= bt_beam[TAG_W-1:0];
    fence_err_reg <= carry_err_reg;
  end

  assign fence_valid = fence_valid_reg;
  assign fence_tag   = fence_tag_reg;
  assign fence_err   = fence_err_reg;

endmodule
