// Corner-turn writer packing level-1 trial series into 512-byte bursts of block buffers.
`include "izs_defs.vh"

module izs_wdma #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire [`IZS_ADDR_W-1:0] cfg_mem_base,

    // SUBBAND-TRIAL BEATS
    input  wire                       t1_valid,
    output wire                       t1_ready,
    input  wire [    `IZS_BEAM_W-1:0] t1_beam,
    input  wire [    `IZS_PASS_W-1:0] t1_pass,
    input  wire [     `IZS_BLK_W-1:0] t1_blk,
    input  wire [     `IZS_POS_W-1:0] t1_pos,
    input  wire [                4:0] t1_trial,
    input  wire                       t1_half,
    input  wire [`IZS_AXI_DATA_W-1:0] t1_data,
    input  wire                       t1_last,
    input  wire                       t1_start,
    input  wire                       t1_start_cfg,
    input  wire                       t1_close,
    input  wire                       t1_close_any,
    input  wire [     `IZS_SNR_W-1:0] t1_snr_thr,
    input  wire [    `IZS_LIVE_W-1:0] t1_live_count,

    // BLOCK EVENTS
    output wire                   wb_valid,
    input  wire                   wb_ready,
    output wire                   wb_kind,
    output wire [`IZS_BEAM_W-1:0] wb_beam,
    output wire [`IZS_PASS_W-1:0] wb_pass,
    output wire [ `IZS_BLK_W-1:0] wb_blk,
    output wire                   wb_start_valid,
    output wire [ `IZS_POS_W-1:0] wb_start_pos,
    output wire                   wb_start_cfg,
    output wire [ `IZS_POS_W-1:0] wb_end_pos,
    output wire [`IZS_LIVE_W-1:0] wb_live_count,
    output wire                   wb_any_live,
    output wire                   wb_wr_err,
    output wire [ `IZS_SNR_W-1:0] wb_snr_thr,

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

    output wire ev_wr_err,

    // STATUS
    output wire wd_idle
);

  localparam DATA_W = `IZS_AXI_DATA_W;
  localparam BEAM_W = `IZS_BEAM_W;
  localparam BLK_W = `IZS_BLK_W;
  localparam POS_W = `IZS_POS_W;
  localparam SNR_W = `IZS_SNR_W;
  localparam LIVE_W = `IZS_LIVE_W;
  localparam PASS_W = `IZS_PASS_W;
  localparam PASSES = `IZS_PASSES;
  localparam BW = $clog2(MAX_BEAMS);
  localparam STREAM_W = BW + PASS_W;
  localparam STREAMS = MAX_BEAMS * `IZS_PASS_ROWS;  // rows of the per-stream arrays
  localparam BEAM_ENTRIES = 512 + 256 * (PASSES - 1);  // packing words: 512 for pass 0, 256 above
  localparam PACK_DEPTH = MAX_BEAMS * BEAM_ENTRIES;
  localparam PACK_AW = $clog2(PACK_DEPTH);
  localparam [PACK_AW-1:0] BEAM_ENTRIES_A = BEAM_ENTRIES[PACK_AW-1:0];
  localparam DESC_DEPTH = 8;

  // BLOCK DESCRIPTOR
  // {start_valid, start_pos, start_cfg, snr_thr, live_count, any_live}
  localparam INFO_W = 1 + POS_W + 1 + SNR_W + LIVE_W + 1;
  // {beam, pass, blk, info, end_pos}
  localparam DESC_W = BEAM_W + PASS_W + BLK_W + INFO_W + POS_W;
  // {kind, desc, wr_err}
  localparam EVENT_W = 1 + DESC_W + 1;

  // STREAM STATE
  // {open, cur_blk, last_pos, grp_act, grp_lo, cur_info, prev_pend, prev_info, prev_end}
  localparam STATE_W = 1 + BLK_W + POS_W + 1 + 3 + INFO_W + 1 + INFO_W + POS_W;

  // INPUT SLICE
  localparam IN_W = PACK_AW + BEAM_W + PASS_W + BLK_W + POS_W + 5 + 1 + DATA_W + 3 + SNR_W + LIVE_W;

  wire [PACK_AW-1:0] t1_beam_base = {{(PACK_AW - BW) {1'b0}}, t1_beam[BW-1:0]} * BEAM_ENTRIES_A;
  wire in_valid;
  wire in_ready;
  wire t1_skid_ready;
  reg [STREAMS-1:0] close_wait_reg;  // closes taken and not yet worked

  // Close tokens never enter the slice. They are taken at once and worked later from their
  // stream's wait flag, and a sample beat of a stream whose close still waits is held here.
  wire [STREAM_W-1:0] t1_stream = `IZS_STREAM(t1_beam[BW-1:0], t1_pass);
  wire close_take = t1_valid && t1_close && rst_n;
  wire t1_held = t1_valid && !t1_close && close_wait_reg[t1_stream];

  assign t1_ready = rst_n && (close_take || (t1_skid_ready && !t1_held));
  wire [IN_W-1:0] in_word;
  wire unused_close_token = ^{t1_close_any};

  izs_skid #(
      .WIDTH(IN_W)
  ) u_in_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(t1_valid && !t1_close && !t1_held && rst_n),
      .s_ready(t1_skid_ready),
      .s_data({
        t1_beam_base,
        t1_beam,
        t1_pass,
        t1_blk,
        t1_pos,
        t1_trial,
        t1_half,
        t1_data,
        t1_last,
        t1_start,
        t1_start_cfg,
        t1_snr_thr,
        t1_live_count
      }),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data(in_word)
  );

  wire [PACK_AW-1:0] in_beam_base = in_word[IN_W-1-:PACK_AW];
  wire [BEAM_W-1:0] in_beam = in_word[IN_W-PACK_AW-1-:BEAM_W];
  wire [PASS_W-1:0] in_pass = in_word[IN_W-PACK_AW-BEAM_W-1-:PASS_W];
  wire [BLK_W-1:0] in_blk = in_word[IN_W-PACK_AW-BEAM_W-PASS_W-1-:BLK_W];
  wire [POS_W-1:0] in_pos = in_word[IN_W-PACK_AW-BEAM_W-PASS_W-BLK_W-1-:POS_W];
  wire [4:0] in_trial = in_word[IN_W-PACK_AW-BEAM_W-PASS_W-BLK_W-POS_W-1-:5];
  wire in_half = in_word[DATA_W+3+SNR_W+LIVE_W];
  wire [DATA_W-1:0] in_data = in_word[DATA_W+3+SNR_W+LIVE_W-1-:DATA_W];
  wire in_last = in_word[2+SNR_W+LIVE_W];
  wire in_start = in_word[1+SNR_W+LIVE_W];
  wire in_start_cfg = in_word[SNR_W+LIVE_W];
  wire [SNR_W-1:0] in_snr = in_word[SNR_W+LIVE_W-1:LIVE_W];
  wire [LIVE_W-1:0] in_live = in_word[LIVE_W-1:0];

  // BEAT STAGE
  wire [STREAM_W-1:0] in_stream = `IZS_STREAM(in_beam[BW-1:0], in_pass);
  wire [2:0] in_slot_e = in_pos[2:0] - in_beam[2:0];
  wire in_group_end = in_last && in_slot_e == 3'd7;
  wire in_pass0 = in_pass == {PASS_W{1'b0}};
  wire [PASS_W+7:0] in_pass_off = in_pass0 ? {(PASS_W + 8) {1'b0}} : {in_pass + 1'b1, 8'd0};
  wire [8:0] in_local = in_pass0 ? {in_trial, in_slot_e, in_half} :
                                   {1'b0, in_trial[3:0], in_slot_e, in_half};
  wire [PACK_AW-1:0] in_pack_addr = in_beam_base +
      {{(PACK_AW - PASS_W - 8) {1'b0}}, in_pass_off | {{(PASS_W - 1) {1'b0}}, in_local}};

  reg [STREAMS-1:0] busy_reg;
  wire ev_room;
  wire [PACK_AW-1:0] read_addr;
  wire pack_write_want = in_valid && !busy_reg[in_stream] && (!in_last || ev_room);
  wire pack_read_want;
  reg pack_turn_read_reg;
  wire bank_clash = pack_write_want && pack_read_want && in_pack_addr[0] == read_addr[0];
  wire pack_write = pack_write_want && !(bank_clash && pack_turn_read_reg);
  wire pack_read = pack_read_want && !(bank_clash && !pack_turn_read_reg);

  assign in_ready = pack_write;

  always @(posedge clk) begin
    if (!rst_n) begin
      pack_turn_read_reg <= 1'b0;
    end else if (bank_clash) begin
      pack_turn_read_reg <= !pack_turn_read_reg;
    end
  end

  // SAMPLE EVENTS
  // {beam, pass, blk, pos, start, start_cfg, snr_thr, live_count}
  localparam SEV_W = BEAM_W + PASS_W + BLK_W + POS_W + 2 + SNR_W + LIVE_W;
  wire sev_valid;
  wire sev_pop;
  wire [SEV_W-1:0] sev_word;
  wire [2:0] sev_level;
  wire sev_push = in_ready && in_last;

  izs_fifo #(
      .WIDTH(SEV_W),
      .DEPTH(4)
  ) u_sev_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(sev_push),
      .s_ready(ev_room),
      .s_data({in_beam, in_pass, in_blk, in_pos, in_start, in_start_cfg, in_snr, in_live}),
      .m_valid(sev_valid),
      .m_ready(sev_pop),
      .m_data(sev_word),
      .level(sev_level)
  );

  wire unused_sev_level = ^sev_level;

  // PACKING BUFFER
  // The two halves of a row sit in separate banks, so a burst read, which alternates halves,
  // and a tree1 write meet in one bank at most every other cycle.
  wire [DATA_W-1:0] pack_rdata_even;
  wire [DATA_W-1:0] pack_rdata_odd;
  reg read_bank_reg;
  wire write_even = pack_write && !in_pack_addr[0];
  wire write_odd = pack_write && in_pack_addr[0];
  wire read_even = pack_read && !read_addr[0];
  wire read_odd = pack_read && read_addr[0];
  wire [DATA_W-1:0] pack_rdata = read_bank_reg ? pack_rdata_odd : pack_rdata_even;

  always @(posedge clk) begin
    if (pack_read) begin
      read_bank_reg <= read_addr[0];
    end
  end

  izs_ram_sp #(
      .WIDTH(DATA_W),
      .DEPTH(PACK_DEPTH / 2)
  ) u_pack_even (
      .clk(clk),
      .en(write_even || read_even),
      .we(write_even),
      .addr(write_even ? in_pack_addr[PACK_AW-1:1] : read_addr[PACK_AW-1:1]),
      .wdata(in_data),
      .rdata(pack_rdata_even)
  );

  izs_ram_sp #(
      .WIDTH(DATA_W),
      .DEPTH(PACK_DEPTH / 2)
  ) u_pack_odd (
      .clk(clk),
      .en(write_odd || read_odd),
      .we(write_odd),
      .addr(write_odd ? in_pack_addr[PACK_AW-1:1] : read_addr[PACK_AW-1:1]),
      .wdata(in_data),
      .rdata(pack_rdata_odd)
  );

  // CONTROL
  localparam CTL_IDLE = 2'd0;
  localparam CTL_READ = 2'd1;
  localparam CTL_CALC = 2'd2;
  localparam CTL_WRITE = 2'd3;

  reg [1:0] ctl_state_reg;
  reg ctl_close_reg;  // the event in work is a close
  reg [STREAMS-1:0] known_reg;  // first-use flags of the stream state RAM
  reg [STATE_W-1:0] st_word;  // state of the event's stream as read
  reg [STATE_W-1:0] st_next_reg;
  reg known_hit_reg;
  wire [STATE_W-1:0] st_rdata;

  // CLOSE SCAN
  // The scan stops on a waiting close and leaves it only once the close has been worked.
  reg [BW-1:0] scan_beam_reg;
  reg [PASS_W-1:0] scan_pass_reg;
  wire [STREAM_W-1:0] scan_stream = `IZS_STREAM(scan_beam_reg, scan_pass_reg);
  wire scan_hit = close_wait_reg[scan_stream];
  wire ctl_idle = ctl_state_reg == CTL_IDLE;
  wire ev_is_close = ctl_idle ? !sev_valid : ctl_close_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_beam_reg <= {BW{1'b0}};
      scan_pass_reg <= {PASS_W{1'b0}};
    end else if (ctl_idle && !scan_hit) begin
      if (scan_pass_reg == PASSES - 1) begin
        scan_beam_reg <= scan_beam_reg + 1'b1;
        scan_pass_reg <= {PASS_W{1'b0}};
      end else begin
        scan_pass_reg <= scan_pass_reg + 1'b1;
      end
    end
  end

  wire [BEAM_W-1:0] ev_beam = ev_is_close ? {{(BEAM_W - BW) {1'b0}}, scan_beam_reg} :
                                            sev_word[SEV_W-1-:BEAM_W];
  wire [PASS_W-1:0] ev_pass = ev_is_close ? scan_pass_reg : sev_word[SEV_W-BEAM_W-1-:PASS_W];
  wire [BLK_W-1:0] ev_blk = sev_word[SEV_W-BEAM_W-PASS_W-1-:BLK_W];
  wire [POS_W-1:0] ev_pos = sev_word[SEV_W-BEAM_W-PASS_W-BLK_W-1-:POS_W];
  wire ev_start = sev_word[SNR_W+LIVE_W+1];
  wire ev_start_cfg = sev_word[SNR_W+LIVE_W];
  wire ev_close = ctl_close_reg;
  wire [SNR_W-1:0] ev_snr = sev_word[SNR_W+LIVE_W-1:LIVE_W];
  wire [LIVE_W-1:0] ev_live = sev_word[LIVE_W-1:0];
  wire [STREAM_W-1:0] ev_stream = `IZS_STREAM(ev_beam[BW-1:0], ev_pass);

  // state fields
  wire st_open = st_word[STATE_W-1];
  wire [BLK_W-1:0] st_blk = st_word[STATE_W-2-:BLK_W];
  wire [POS_W-1:0] st_last_pos = st_word[STATE_W-BLK_W-2-:POS_W];
  wire st_grp_act = st_word[STATE_W-BLK_W-POS_W-2];
  wire [2:0] st_grp_lo = st_word[STATE_W-BLK_W-POS_W-3-:3];
  wire [INFO_W-1:0] st_cur = st_word[2*INFO_W+POS_W-:INFO_W];
  wire st_prev_pend = st_word[INFO_W+POS_W];
  wire [INFO_W-1:0] st_prev = st_word[INFO_W+POS_W-1-:INFO_W];
  wire [POS_W-1:0] st_prev_end = st_word[POS_W-1:0];

  wire cur_start_valid = st_cur[INFO_W-1];
  wire [POS_W-1:0] cur_start_pos = st_cur[INFO_W-2-:POS_W];
  wire cur_start_cfg = st_cur[INFO_W-POS_W-2];
  wire [SNR_W-1:0] cur_snr = st_cur[SNR_W+LIVE_W:LIVE_W+1];
  wire [LIVE_W-1:0] cur_live = st_cur[LIVE_W:1];
  wire cur_any_live = st_cur[0];

  // next state
  wire [2:0] ev_slot_e = ev_pos[2:0] - ev_beam[2:0];
  wire new_blk = !st_open || ev_blk != st_blk;
  wire roll = new_blk && st_open && st_grp_act;
  wire live_nonzero = ev_live != {LIVE_W{1'b0}};
  wire [INFO_W-1:0] info_fresh = {ev_start, ev_pos, ev_start_cfg, ev_snr, ev_live, live_nonzero};
  wire [INFO_W-1:0] info_cont = {
    ev_start || cur_start_valid,
    ev_start ? ev_pos : cur_start_pos,
    ev_start ? ev_start_cfg : cur_start_cfg,
    cur_snr,
    ev_start ? ev_live : cur_live,
    ev_start ? live_nonzero : cur_any_live
  };
  wire [INFO_W-1:0] cur_next = new_blk ? info_fresh : info_cont;
  wire prev_pend_next = roll || st_prev_pend;
  wire [INFO_W-1:0] prev_next = roll ? st_cur : st_prev;
  wire [POS_W-1:0] prev_end_next = roll ? st_last_pos : st_prev_end;
  wire [2:0] grp_lo_next = st_grp_act ? st_grp_lo : ev_slot_e;
  wire sample_flush = ev_slot_e == 3'd7;
  wire block_full = ev_pos == {POS_W{1'b1}};

  reg [STATE_W-1:0] st_calc;
  reg cmd_push;
  reg cmd_marker;
  reg [1:0] cmd_slot;
  reg [POS_W-1:0] cmd_last_pos;
  reg [2:0] cmd_lo;
  reg [2:0] cmd_hi;
  reg cmd_prev_done;
  reg cmd_cur_done;
  reg close_lock;
  reg desc_prev_push;
  reg desc_cur_push;
  reg [DESC_W-1:0] desc_prev;
  reg [DESC_W-1:0] desc_cur;
  reg open_push;

  always @* begin
    st_calc = st_word;
    cmd_push = 1'b0;
    cmd_marker = 1'b0;
    cmd_slot = st_blk[1:0];
    cmd_last_pos = st_last_pos;
    cmd_lo = st_grp_lo;
    cmd_hi = st_last_pos[2:0] - ev_beam[2:0];
    cmd_prev_done = st_prev_pend;
    cmd_cur_done = st_open;
    close_lock = 1'b0;
    desc_prev_push = 1'b0;
    desc_cur_push = 1'b0;
    desc_prev = {ev_beam, ev_pass, st_blk - 1'b1, st_prev, st_prev_end};
    desc_cur = {ev_beam, ev_pass, st_blk, st_cur, st_last_pos};
    open_push = 1'b0;
    if (ev_close) begin
      // close flushes the open group and completes every block it still holds
      cmd_push = st_grp_act || st_open;
      cmd_marker = !st_grp_act;
      close_lock = st_grp_act;
      desc_prev_push = st_prev_pend;
      desc_cur_push = st_open;
      st_calc = {1'b0, st_blk, st_last_pos, 1'b0, st_grp_lo, st_cur, 1'b0, st_prev, st_prev_end};
    end else begin
      open_push = new_blk;
      cmd_slot = ev_blk[1:0];
      cmd_last_pos = ev_pos;
      cmd_lo = grp_lo_next;
      cmd_hi = 3'd7;
      cmd_prev_done = prev_pend_next;
      cmd_cur_done = block_full;
      desc_prev = {ev_beam, ev_pass, ev_blk - 1'b1, prev_next, prev_end_next};
      desc_cur = {ev_beam, ev_pass, ev_blk, cur_next, ev_pos};
      if (sample_flush) begin
        cmd_push = 1'b1;
        desc_prev_push = prev_pend_next;
        desc_cur_push = block_full;
        st_calc = {
          !block_full, ev_blk, ev_pos, 1'b0, grp_lo_next, cur_next, 1'b0, prev_next, prev_end_next
        };
      end else begin
        st_calc = {
          1'b1,
          ev_blk,
          ev_pos,
          1'b1,
          grp_lo_next,
          cur_next,
          prev_pend_next,
          prev_next,
          prev_end_next
        };
      end
    end
  end

  // resource check before a stream is read
  // A sample event needs flush room only at a group end. A close is worked only while no beat,
  // event or flush of any stream waits ahead of it, and leaves descriptor room for two flushes.
  wire cmd_room;
  wire cmd_valid;
  wire flush_active;
  wire [3:0] desc_level;
  wire open_room;
  wire ev_flush_room = cmd_room && desc_level <= DESC_DEPTH - 2;
  wire ctl_start_sample = ctl_idle && sev_valid && open_room && (!sample_flush || ev_flush_room);
  wire ctl_start_close = ctl_idle && !sev_valid && scan_hit && !in_valid && !cmd_valid &&
                         !flush_active && desc_level <= DESC_DEPTH - 4;
  wire ctl_start = ctl_start_sample || ctl_start_close;
  wire ctl_calc = ctl_state_reg == CTL_CALC;
  reg desc_cur_pend_reg;
  reg [DESC_W-1:0] desc_cur_reg;

  assign sev_pop = ctl_state_reg == CTL_WRITE && !ctl_close_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_state_reg <= CTL_IDLE;
      ctl_close_reg <= 1'b0;
      known_reg <= {STREAMS{1'b0}};
      desc_cur_pend_reg <= 1'b0;
    end else begin
      case (ctl_state_reg)
        CTL_IDLE: begin
          if (ctl_start) begin
            ctl_state_reg <= CTL_READ;
            ctl_close_reg <= ctl_start_close;
          end
        end
        CTL_READ: begin
          ctl_state_reg <= CTL_CALC;
        end
        CTL_CALC: begin
          ctl_state_reg <= CTL_WRITE;
        end
        default: begin
          ctl_state_reg <= CTL_IDLE;
          known_reg[ev_stream] <= 1'b1;
        end
      endcase
      desc_cur_pend_reg <= ctl_calc && desc_cur_push;
    end
  end

  always @(posedge clk) begin
    if (ctl_state_reg == CTL_READ) begin
      known_hit_reg <= known_reg[ev_stream];
    end
    if (ctl_calc) begin
      st_next_reg  <= st_calc;
      desc_cur_reg <= desc_cur;
    end
  end

  // A stream never seen since reset reads as closed and empty, whatever the RAM holds.
  always @* begin
    st_word = known_hit_reg ? st_rdata : {STATE_W{1'b0}};
  end

  izs_ram_sp #(
      .WIDTH(STATE_W),
      .DEPTH(STREAMS)
  ) u_state_ram (
      .clk(clk),
      .en(ctl_start || ctl_state_reg == CTL_WRITE),
      .we(ctl_state_reg == CTL_WRITE),
      .addr(ev_stream),
      .wdata(st_next_reg),
      .rdata(st_rdata)
  );

  // FLUSH COMMANDS
  // {beam, pass, slot, last_pos, lo, hi, prev_done, cur_done, marker}
  localparam CMD_W = BEAM_W + PASS_W + 2 + POS_W + 3 + 3 + 3;
  wire cmd_pop;
  wire [CMD_W-1:0] cmd_word;
  wire [1:0] cmd_level;

  izs_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(2)
  ) u_cmd_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ctl_calc && cmd_push),
      .s_ready(cmd_room),
      .s_data({
        ev_beam,
        ev_pass,
        cmd_slot,
        cmd_last_pos,
        cmd_lo,
        cmd_hi,
        cmd_prev_done,
        cmd_cur_done,
        cmd_marker
      }),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data(cmd_word),
      .level(cmd_level)
  );

  wire unused_cmd_level = ^cmd_level;

  // PENDING DESCRIPTORS
  // Blocks wait here in the order their last bursts go out, so B responses pop them in order.
  wire desc_valid;
  wire desc_pop;
  wire [DESC_W-1:0] desc_head;
  wire desc_room;

  izs_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid((ctl_calc && desc_prev_push) || desc_cur_pend_reg),
      .s_ready(desc_room),
      .s_data(desc_cur_pend_reg ? desc_cur_reg : desc_prev),
      .m_valid(desc_valid),
      .m_ready(desc_pop),
      .m_data(desc_head),
      .level(desc_level)
  );

  wire unused_desc = ^{desc_room, desc_valid};

  // OPEN EVENTS
  wire open_valid;
  wire open_pop;
  wire [BEAM_W+PASS_W+BLK_W-1:0] open_head;
  wire [2:0] open_level;

  izs_fifo #(
      .WIDTH(BEAM_W + PASS_W + BLK_W),
      .DEPTH(4)
  ) u_open_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ctl_calc && open_push),
      .s_ready(open_room),
      .s_data({ev_beam, ev_pass, ev_blk}),
      .m_valid(open_valid),
      .m_ready(open_pop),
      .m_data(open_head),
      .level(open_level)
  );

  wire unused_open_level = ^open_level;

  // BURST ENGINE
  wire clear_valid;
  wire [BEAM_W-1:0] clear_beam;
  wire [PASS_W-1:0] clear_pass;
  wire done_push;
  wire done_err;
  wire done_room;

  izs_wdma_burst #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mem_base(cfg_mem_base),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_pop),
      .flush_active(flush_active),
      .cmd_beam(cmd_word[CMD_W-1-:BEAM_W]),
      .cmd_pass(cmd_word[CMD_W-BEAM_W-1-:PASS_W]),
      .cmd_slot(cmd_word[CMD_W-BEAM_W-PASS_W-1-:2]),
      .cmd_last_pos(cmd_word[CMD_W-BEAM_W-PASS_W-3-:POS_W]),
      .cmd_lo(cmd_word[8:6]),
      .cmd_hi(cmd_word[5:3]),
      .cmd_prev_done(cmd_word[2]),
      .cmd_cur_done(cmd_word[1]),
      .cmd_marker(cmd_word[0]),
      .pack_read_want(pack_read_want),
      .pack_read(pack_read),
      .pack_read_addr(read_addr),
      .pack_rdata(pack_rdata),
      .clear_valid(clear_valid),
      .clear_beam(clear_beam),
      .clear_pass(clear_pass),
      .done_valid(done_push),
      .done_err(done_err),
      .done_ready(done_room),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_addr(cw_addr),
      .cw_beat(cw_beat),
      .cw_data(cw_data),
      .cw_last(cw_last),
      .cwerr_valid(cwerr_valid),
      .cwerr_beam(cwerr_beam),
      .cwerr_pass(cwerr_pass),
      .job_end_valid(job_end_valid),
      .job_end_ready(job_end_ready),
      .job_end_tag(job_end_tag),
      .fence_valid(fence_valid),
      .fence_tag(fence_tag),
      .fence_err(fence_err),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .ev_wr_err(ev_wr_err)
  );

  assign desc_pop = done_push;

  wire [ BEAM_W-1:0] unused_clear_beam = clear_beam;

  // BUSY FLAGS
  // A stream's packing slots stay locked from its group end, or from the working of a close that
  // flushes a group, until the flush has read them. The set vectors are decoded under their
  // enables, because a shift by the idle beat's unknown stream would spread X into every flag.
  reg  [STREAMS-1:0] busy_clear;
  reg  [STREAMS-1:0] busy_set;
  always @* begin
    busy_set = {STREAMS{1'b0}};
    if (in_ready && in_group_end) begin
      busy_set[in_stream] = 1'b1;
    end
    if (ctl_calc && close_lock) begin
      busy_set[ev_stream] = 1'b1;
    end
    busy_clear = {STREAMS{1'b0}};
    if (clear_valid) begin
      busy_clear[`IZS_STREAM(clear_beam[BW-1:0], clear_pass)] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= {STREAMS{1'b0}};
    end else begin
      busy_reg <= (busy_reg & ~busy_clear) | busy_set;
    end
  end

  // CLOSE WAIT FLAGS
  // A second close of a stream before the first is worked is absorbed by the same flag.
  reg [STREAMS-1:0] close_set;
  reg [STREAMS-1:0] close_clear;
  always @* begin
    close_set = {STREAMS{1'b0}};
    if (close_take) begin
      close_set[t1_stream] = 1'b1;
    end
    close_clear = {STREAMS{1'b0}};
    if (ctl_state_reg == CTL_WRITE && ctl_close_reg) begin
      close_clear[ev_stream] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      close_wait_reg <= {STREAMS{1'b0}};
    end else begin
      close_wait_reg <= (close_wait_reg & ~close_clear) | close_set;
    end
  end

  // DONE EVENTS
  wire done_valid;
  wire done_pop;
  wire [DESC_W:0] done_head;
  wire [2:0] done_level;

  izs_fifo #(
      .WIDTH(DESC_W + 1),
      .DEPTH(4)
  ) u_done_q (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(done_push),
      .s_ready(done_room),
      .s_data({desc_head, done_err}),
      .m_valid(done_valid),
      .m_ready(done_pop),
      .m_data(done_head),
      .level(done_level)
  );

  wire unused_done_level = ^done_level;

  // EVENT OUTPUT
  reg turn_open_reg;
  wire ev_out_ready;
  wire pick_open = open_valid && (!done_valid || turn_open_reg);
  wire [EVENT_W-1:0] ev_out = pick_open ?
      {`IZS_WB_OPEN, open_head, {(INFO_W + POS_W + 1) {1'b0}}} : {`IZS_WB_DONE, done_head};

  assign open_pop = pick_open && ev_out_ready;
  assign done_pop = !pick_open && done_valid && ev_out_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_open_reg <= 1'b0;
    end else if (open_valid && done_valid && ev_out_ready) begin
      turn_open_reg <= !turn_open_reg;
    end
  end

  wire wb_m_valid;
  wire [EVENT_W-1:0] wb_word;

  izs_skid #(
      .WIDTH(EVENT_W)
  ) u_wb_skid (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(open_valid || done_valid),
      .s_ready(ev_out_ready),
      .s_data(ev_out),
      .m_valid(wb_m_valid),
      .m_ready(wb_ready),
      .m_data(wb_word)
  );

  assign wb_valid = wb_m_valid && rst_n;
  assign wb_kind = wb_word[EVENT_W-1];
  assign wb_beam = wb_word[EVENT_W-2-:BEAM_W];
  assign wb_pass = wb_word[EVENT_W-BEAM_W-2-:PASS_W];
  assign wb_blk = wb_word[EVENT_W-BEAM_W-PASS_W-2-:BLK_W];
  assign wb_start_valid = wb_word[INFO_W+POS_W];
  assign wb_start_pos = wb_word[INFO_W+POS_W-1-:POS_W];
  assign wb_start_cfg = wb_word[INFO_W-1];
  assign wb_snr_thr = wb_word[INFO_W-2-:SNR_W];
  assign wb_live_count = wb_word[LIVE_W+POS_W+1:POS_W+2];
  assign wb_any_live = wb_word[POS_W+1];
  assign wb_end_pos = wb_word[POS_W:1];
  assign wb_wr_err = wb_word[0];

  // STATUS
  // Bursts between their address handshake and their write response are counted here.
  reg [5:0] bursts_open_reg;
  reg wd_idle_reg;
  wire aw_take = m_axi_awvalid && m_axi_awready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      bursts_open_reg <= 6'd0;
      wd_idle_reg <= 1'b1;
    end else begin
      if (aw_take && !b_take) begin
        bursts_open_reg <= bursts_open_reg + 6'd1;
      end else if (b_take && !aw_take) begin
        bursts_open_reg <= bursts_open_reg - 6'd1;
      end
      wd_idle_reg <= !in_valid && !sev_valid && ctl_state_reg == CTL_IDLE && !desc_cur_pend_reg &&
          !cmd_valid && desc_level == 4'd0 && !open_valid && !done_valid && !wb_m_valid &&
          busy_reg == {STREAMS{1'b0}} && close_wait_reg == {STREAMS{1'b0}} &&
          !m_axi_awvalid && !m_axi_wvalid &&
          bursts_open_reg == 6'd0 && !aw_take;
    end
  end

  assign wd_idle = wd_idle_reg;

endmodule
