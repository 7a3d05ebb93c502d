// Unit testbench of izs_rdma against a sparse AXI memory and a tree2 fill model.
`include "izs_defs.vh"

module tb_rdma;

  localparam int MAX_BEAMS = 8;
  localparam int DATA_W = `IZS_AXI_DATA_W;
  localparam int ADDR_W = `IZS_ADDR_W;
  localparam int ID_W = `IZS_AXI_ID_W;
  localparam int PASSES = `IZS_PASSES;
  localparam int PASS_W = `IZS_PASS_W;
  localparam logic [ADDR_W-1:0] MEM_BASE = 40'h12_3450_0000;
  localparam logic [ADDR_W-1:0] CARRY_BASE = MEM_BASE + MAX_BEAMS * (40'd1 << 25);

  typedef struct {
    logic [3:0] tag;
    logic [5:0] beam;
    logic [PASS_W-1:0] pass;
    logic [31:0] blk;
    logic [4:0] tile;
    logic [1:0] slot_prev;
    logic [1:0] slot_cur;
    logic [11:0] vstart;
    logic [11:0] vend;
    bit last_tile;
    bit cold;
    bit tile_err[256];  // injected error per tile burst
    bit carry_err[32];
    bit expect_err;
    int uid;
  } cmd_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT SIGNALS
  logic tc_valid;
  logic tc_ready;
  logic [3:0] tc_tag;
  logic [5:0] tc_beam;
  logic [PASS_W-1:0] tc_pass;
  logic [31:0] tc_blk;
  logic [4:0] tc_tile;
  logic [1:0] tc_slot_prev;
  logic [1:0] tc_slot_cur;
  logic [11:0] tc_vstart;
  logic [11:0] tc_vend;
  logic tc_last_tile;
  logic tc_cold;
  logic kill_valid = 1'b0;
  logic [3:0] kill_tag = 4'd0;
  logic [15:0] hk_mask = 16'd0;
  logic [15:0] cold_mask = 16'd0;
  logic [15:0] wait_mask = 16'd0;
  logic rf_valid;
  logic [3:0] rf_tag;
  logic rf_last_tile;
  logic rerr_valid;
  logic [3:0] rerr_tag;
  logic f_valid;
  logic [10:0] f_pos;
  logic f_half;
  logic [DATA_W-1:0] f_data;
  logic f_done;
  logic [3:0] td_tag;
  logic [4:0] td_tile;
  logic [11:0] td_vend;
  logic td_last_tile;
  logic td_rd_err;
  logic t2_lo_free;
  logic t2_hi_free;
  logic [6:0] t2_hi_limit;
  logic cr_valid;
  logic cr_ready;
  logic [3:0] cr_tag;
  logic [4:0] cr_tile;
  logic [4:0] cr_trial;
  logic [2:0] cr_beat;
  logic [DATA_W-1:0] cr_data;
  logic cr_err;
  logic cr_cold;
  logic [ID_W-1:0] arid;
  logic [ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arvalid;
  logic arready;
  logic [ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;
  logic ev_rd_err;
  logic awready_unused;
  logic wready_unused;
  logic [ID_W-1:0] bid_unused;
  logic [1:0] bresp_unused;
  logic bvalid_unused;

  izs_rdma #(
      .MAX_BEAMS(MAX_BEAMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mem_base(MEM_BASE),
      .tc_valid(tc_valid),
      .tc_ready(tc_ready),
      .tc_tag(tc_tag),
      .tc_beam(tc_beam),
      .tc_pass(tc_pass),
      .tc_blk(tc_blk),
      .tc_tile(tc_tile),
      .tc_slot_prev(tc_slot_prev),
      .tc_slot_cur(tc_slot_cur),
      .tc_vstart(tc_vstart),
      .tc_vend(tc_vend),
      .tc_last_tile(tc_last_tile),
      .tc_cold(tc_cold),
      .hk_mask(hk_mask),
      .cold_mask(cold_mask),
      .wait_mask(wait_mask),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .rf_valid(rf_valid),
      .rf_tag(rf_tag),
      .rf_last_tile(rf_last_tile),
      .rerr_valid(rerr_valid),
      .rerr_tag(rerr_tag),
      .f_valid(f_valid),
      .f_pos(f_pos),
      .f_half(f_half),
      .f_data(f_data),
      .f_done(f_done),
      .td_tag(td_tag),
      .td_tile(td_tile),
      .td_vend(td_vend),
      .td_last_tile(td_last_tile),
      .td_rd_err(td_rd_err),
      .t2_lo_free(t2_lo_free),
      .t2_hi_free(t2_hi_free),
      .t2_hi_limit(t2_hi_limit),
      .cr_valid(cr_valid),
      .cr_ready(cr_ready),
      .cr_tag(cr_tag),
      .cr_tile(cr_tile),
      .cr_trial(cr_trial),
      .cr_beat(cr_beat),
      .cr_data(cr_data),
      .cr_err(cr_err),
      .cr_cold(cr_cold),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot(arprot),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .ev_rd_err(ev_rd_err)
  );

  izs_axi_mem_model #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid('0),
      .awaddr('0),
      .awlen('0),
      .awsize(3'd5),
      .awburst(2'b01),
      .awvalid(1'b0),
      .awready(awready_unused),
      .wdata('0),
      .wstrb('1),
      .wlast(1'b0),
      .wvalid(1'b0),
      .wready(wready_unused),
      .bid(bid_unused),
      .bresp(bresp_unused),
      .bvalid(bvalid_unused),
      .bready(1'b1),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  // SETTINGS
  int seed = 1;
  bit random_mode = 0;
  bit reset_mid = 0;
  int resets = 0;
  int n_tiles = 12;
  int cr_ready_pct = 100;
  int tc_gap_pct = 0;
  int free_delay_max = 0;
  bit kill_mode = 0;
  bit cold_mode = 0;  // late cold marks of the job after a hard-shed one
  bit half_mode = 0;  // hard shed of the tile being fetched, ahead of the back end's notice
  bit free_hold = 0;  // tree2 keeps both halves busy
  bit cr_hold = 0;  // the back end takes no carry record
  bit vend_mode = 0;  // closed-block tiles with vend 1,024, 1,031, 1,536 and 2,047
  localparam int VEND_SLACK = 40;  // walker turnaround, address slice and fill pipeline
  int errors = 0;
  longint cycle = 0;

  // EXPECTATION QUEUES
  cmd_t sent_q[$];  // commands handed to the DUT, oldest first, until their fill completes
  cmd_t carry_q[$];  // commands whose carry records are still due
  bit seen[2048][2];
  int fill_count = 0;
  int tile_first_cycle = -1;
  longint tile_start_cycle = 0;
  longint fill_cycles_total = 0;
  longint fill_beats_total = 0;
  int tiles_done = 0;
  longint last_done_cycle = 0;
  int tile_log_pass[$];  // per tile: pass, vend, beats filled and cycles since the tile before
  int tile_log_vend[$];
  int tile_log_beats[$];
  longint tile_log_cycles[$];
  int carry_trial = 0;
  int carry_beat = 0;
  int rd_err_events = 0;
  int expected_rd_err_events = 0;

  // KILLS AND COLD MARKS
  bit killed_uid[int];
  bit issued[longint];  // uid * 512 + burst, or uid * 512 + 256 + trial
  int kill_edge = -1;
  longint kill_cycle = 0;
  int edge_count = 0;
  int kills_done = 0;
  int offers_at_kill = 0;  // hard sheds with a command of the job still on offer
  bit cold_uid[int];  // commands of a job marked cold
  int cold_edge = -1;
  logic [15:0] cold_prev = 16'd0;
  int cold_read_records = 0;  // records of a marked job whose read was issued before the mark
  int cold_skip_records = 0;  // records of a marked job never read

  // READ ADDRESS TURNS
  bit turns_mode = 0;
  cmd_t taken_q[$];  // every command taken, in order
  longint id_free_at[64];  // cycle of the last RLAST of each ID
  longint records_at[$];  // cycle in which each carry record was delivered
  longint free_low_at = 0;  // last cycle with a tree2 half not free
  int tile_reads = 0;
  int carry_reads = 0;
  bit prev_both = 0;
  bit prev_carry = 0;
  int pairs_checked = 0;
  int pairs_skipped = 0;

  // ADDRESSES
  // Block buffers and carry records as the specification places them: a pass-0 buffer holds
  // trial regions 0 to 31 at slot x 2 MiB, and a buffer of pass p above 0 holds regions 16 to 31
  // at (p + 1) x 4 MiB + slot x 1 MiB. Carry records of pass 0 are at T x 256, those of a later
  // pass at (p + 1) x 128 KiB + (T - 512) x 256.
  function automatic logic [ADDR_W-1:0] tile_addr(cmd_t c, int pos, int half);
    longint slot = longint'(pos < 1024 ? c.slot_prev : c.slot_cur);
    longint b = longint'(c.beam);
    longint p = longint'(c.pass);
    longint j = longint'(c.tile);
    longint s = longint'(pos % 1024);
    longint offset;
    if (p == 0) offset = b * (1 << 25) + slot * (1 << 21) + j * (1 << 16) + s * 64;
    else offset = b * (1 << 25) + (p + 1) * (1 << 22) + slot * (1 << 20) + (j - 16) * (1 << 16) + s * 64;
    return MEM_BASE + ADDR_W'(offset + longint'(half * 32));
  endfunction

  function automatic logic [ADDR_W-1:0] carry_addr(cmd_t c, int trial, int beat);
    longint b = longint'(c.beam);
    longint p = longint'(c.pass);
    longint t = longint'(c.tile) * 32 + longint'(trial);
    longint offset;
    if (p == 0) offset = b * (1 << 20) + t * 256;
    else offset = b * (1 << 20) + (p + 1) * (1 << 17) + (t - 512) * 256;
    return CARRY_BASE + ADDR_W'(offset + longint'(beat * 32));
  endfunction

  // Burst of a command's tile that a read address names, or -1.
  function automatic int tile_burst(cmd_t c, logic [ADDR_W-1:0] addr);
    for (int half = 0; half < 2; half++) begin
      logic [ADDR_W-1:0] base;
      logic [ADDR_W-1:0] delta;
      base  = tile_addr(c, 1024 * half, 0);
      delta = addr - base;
      if (delta < ADDR_W'(1 << 16) && delta[8:0] == 9'd0) return 128 * half + int'(delta >> 9);
    end
    return -1;
  endfunction

  // Carry record of a command that a read address names, or -1.
  function automatic int carry_record(cmd_t c, logic [ADDR_W-1:0] addr);
    logic [ADDR_W-1:0] delta;
    delta = addr - carry_addr(c, 0, 0);
    if (delta < ADDR_W'(32 * 256) && delta[7:0] == 8'd0) return int'(delta >> 8);
    return -1;
  endfunction

  // VALID RANGE
  // A tile is walked up to the burst that holds vend, and the overlap half always.
  function automatic int end_burst(cmd_t c);
    return int'(c.vend) / 8;
  endfunction

  function automatic int tile_beats(cmd_t c);
    return 16 * (end_burst(c) + 1);
  endfunction

  function automatic bit in_range(cmd_t c, int pos);
    return pos >= int'(c.vstart) && pos <= int'(c.vend);
  endfunction

  function automatic bit burst_read(cmd_t c, int g);
    return (8 * g + 7) >= int'(c.vstart) && (8 * g) <= int'(c.vend);
  endfunction

  function automatic cmd_t make_cmd(int index);
    cmd_t c;
    int   kind;
    c.tag = 4'($urandom);
    c.beam = 6'($urandom % MAX_BEAMS);
    c.pass = PASS_W'(random_mode ? $urandom % PASSES : index % PASSES);
    c.blk = $urandom;
    c.tile = c.pass == 0 ? 5'(index % 32) : 5'(`IZS_DEC_TILE_LOW + index % 16);
    c.slot_prev = 2'(c.blk - 1);
    c.slot_cur = 2'(c.blk);
    c.vstart = 12'd0;
    c.vend = 12'd2047;
    c.last_tile = ($urandom % 4) == 0;
    c.cold = random_mode && ($urandom % 5) == 0;
    if (random_mode) begin
      kind = $urandom % 8;
      case (kind)
        0: c.vstart = 12'(1024 + $urandom % 1024);
        1: c.vstart = 12'($urandom % 1024);
        2: c.vend = 12'(1024 + $urandom % 1024);
        3: begin
          c.vstart = 12'($urandom % 2048);
          c.vend   = 12'(1024 + $urandom % 1024);
        end
        4: c.vstart = 12'd1024;
        default: ;
      endcase
    end
    c.expect_err = 0;
    c.uid = index;
    for (int g = 0; g < 256; g++) c.tile_err[g] = 0;
    for (int t = 0; t < 32; t++) c.carry_err[t] = 0;
    if (random_mode && ($urandom % 3) == 0) begin
      int g = $urandom % 256;
      c.tile_err[g] = 1;
      if (burst_read(c, g)) begin
        c.expect_err = 1;
      end else begin
        c.tile_err[g] = 0;
      end
    end
    if (random_mode && !c.cold && ($urandom % 3) == 0) begin
      int t = $urandom % 32;
      c.carry_err[t] = 1;
    end
    return c;
  endfunction

  // A command of a kill, cold or wait round: no injected error, block and slots from the round.
  function automatic cmd_t round_cmd(int uid, logic [3:0] tag, logic [5:0] beam, int round,
                                     logic [4:0] tile, bit last_tile);
    cmd_t c;
    c = make_cmd(uid);
    c.tag = tag;
    c.beam = beam;
    c.blk = 32'(round);
    c.slot_prev = 2'(c.blk - 1);
    c.slot_cur = 2'(c.blk);
    c.tile = tile;
    c.pass = tile >= `IZS_DEC_TILE_LOW ? c.pass : '0;
    c.last_tile = last_tile;
    c.expect_err = 0;
    for (int g = 0; g < 256; g++) c.tile_err[g] = 0;
    for (int t = 0; t < 32; t++) c.carry_err[t] = 0;
    return c;
  endfunction

  // COMMAND DRIVER
  // With +XIDLE the command payload is X while tc_valid is low, as the scheduler leaving reset
  // from an unknown state drives it.
  cmd_t pending_q[$];
  bit x_idle = 0;

  task automatic tc_unknown();
    tc_tag <= 'x;
    tc_beam <= 'x;
    tc_pass <= 'x;
    tc_blk <= 'x;
    tc_tile <= 'x;
    tc_slot_prev <= 'x;
    tc_slot_cur <= 'x;
    tc_vstart <= 'x;
    tc_vend <= 'x;
    tc_last_tile <= 'x;
    tc_cold <= 'x;
  endtask

  initial begin
    x_idle = $test$plusargs("XIDLE");
    tc_valid = 0;
    tc_tag = 0;
    tc_beam = 0;
    tc_pass = 0;
    tc_blk = 0;
    tc_tile = 0;
    tc_slot_prev = 0;
    tc_slot_cur = 0;
    tc_vstart = 0;
    tc_vend = 0;
    tc_last_tile = 0;
    tc_cold = 0;
    if (x_idle) tc_unknown();
  end

  // READ ORDER
  // Outside the kill, cold and wait rounds every read is predicted when its command is taken:
  // the tile bursts in order up to the burst of vend, less those wholly outside the valid range,
  // then 32 carry records unless the job is cold. Each read address must be the next one
  // predicted for its kind, computed from the specification's formulas above.
  bit order_mode = 0;
  logic [ADDR_W-1:0] want_tile_q[$];
  logic [ADDR_W-1:0] want_carry_q[$];
  int want_tile_pass[$];
  int want_carry_pass[$];
  int tile_reads_by_pass[PASSES];
  int carry_reads_by_pass[PASSES];
  longint accept_cycle[int];

  function automatic void predict_reads(cmd_t c);
    for (int g = 0; g <= end_burst(c); g++) begin
      if (burst_read(c, g)) begin
        want_tile_q.push_back(tile_addr(c, 8 * g, 0));
        want_tile_pass.push_back(int'(c.pass));
      end
    end
    if (!c.cold) begin
      for (int t = 0; t < 32; t++) begin
        want_carry_q.push_back(carry_addr(c, t, 0));
        want_carry_pass.push_back(int'(c.pass));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && order_mode && arvalid && arready) begin
      if (arlen == 8'd15) begin
        if (want_tile_q.size() == 0) begin
          $error("tile read of %h not predicted", araddr);
          errors++;
        end else begin
          if (araddr !== want_tile_q[0]) begin
            $error("tile read of %h, expected %h (pass %0d)", araddr, want_tile_q[0],
                   want_tile_pass[0]);
            errors++;
          end
          tile_reads_by_pass[want_tile_pass[0]]++;
          void'(want_tile_q.pop_front());
          void'(want_tile_pass.pop_front());
        end
      end else begin
        if (want_carry_q.size() == 0) begin
          $error("carry read of %h not predicted", araddr);
          errors++;
        end else begin
          if (araddr !== want_carry_q[0]) begin
            $error("carry read of %h, expected %h (pass %0d)", araddr, want_carry_q[0],
                   want_carry_pass[0]);
            errors++;
          end
          carry_reads_by_pass[want_carry_pass[0]]++;
          void'(want_carry_q.pop_front());
          void'(want_carry_pass.pop_front());
        end
      end
    end
  end

  // Commands are offered through reset too, so one is taken in the first cycle after it.
  always @(posedge clk) begin
    begin
      if (rst_n && tc_valid && tc_ready) begin
        for (int g = 0; g < 256; g++) begin
          if (pending_q[0].tile_err[g]) begin
            u_mem.inject_rd_err(tile_addr(pending_q[0], 8 * g, 0), ($urandom % 2) ? 2'b10 : 2'b11);
          end
        end
        for (int t = 0; t < 32; t++) begin
          if (pending_q[0].carry_err[t]) u_mem.inject_rd_err(carry_addr(pending_q[0], t, 0), 2'b10);
        end
        if (order_mode) predict_reads(pending_q[0]);
        accept_cycle[pending_q[0].uid] = cycle;
        sent_q.push_back(pending_q[0]);
        carry_q.push_back(pending_q[0]);
        taken_q.push_back(pending_q[0]);
        pending_q.pop_front();
        tc_valid <= 0;
        if (x_idle) tc_unknown();
      end
      if (!tc_valid || tc_ready) begin
        if (pending_q.size() > 0 && int'($urandom % 100) >= tc_gap_pct) begin
          tc_valid <= 1;
          tc_tag <= pending_q[0].tag;
          tc_beam <= pending_q[0].beam;
          tc_pass <= pending_q[0].pass;
          tc_blk <= pending_q[0].blk;
          tc_tile <= pending_q[0].tile;
          tc_slot_prev <= pending_q[0].slot_prev;
          tc_slot_cur <= pending_q[0].slot_cur;
          tc_vstart <= pending_q[0].vstart;
          tc_vend <= pending_q[0].vend;
          tc_last_tile <= pending_q[0].last_tile;
          tc_cold <= pending_q[0].cold;
        end
      end
    end
  end

  // TREE2 FILL MODEL
  // While the upper half waits, its limit climbs as the last drain round would, by one read
  // burst at a time, and falls only at f_done.
  int lo_wait = 0;
  int hi_wait = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      t2_lo_free <= 0;
      t2_hi_free <= 0;
      t2_hi_limit <= '0;
      lo_wait = 5;
      hi_wait = 9;
    end else begin
      if (f_done) begin
        t2_lo_free <= 0;
        t2_hi_free <= 0;
        t2_hi_limit <= '0;
        lo_wait = free_delay_max > 0 ? int'($urandom % free_delay_max) : 0;
        hi_wait = lo_wait + (free_delay_max > 0 ? int'($urandom % free_delay_max) : 0);
      end else if (!free_hold) begin
        if (lo_wait > 0) lo_wait--;
        else t2_lo_free <= 1;
        if (hi_wait > 0) hi_wait--;
        else t2_hi_free <= 1;
        if (!t2_hi_free && t2_hi_limit != 7'd127 && $urandom_range(0, 3) == 0) begin
          t2_hi_limit <= t2_hi_limit + 7'd1;
        end
      end
    end
  end

  // CYCLE COUNT
  // The count steps on the falling edge, so every block that samples it on a rising edge reads
  // the same value whatever order the simulator runs them in.
  always @(negedge clk) begin
    if (rst_n) cycle++;
  end

  // FILL CHECK
  always @(posedge clk) begin
    if (rst_n) begin
      if (f_valid) begin
        cmd_t c;
        logic [DATA_W-1:0] expect_data;
        int pos;
        pos = int'(f_pos);
        if (sent_q.size() == 0) begin
          $error("fill beat with no tile command outstanding");
          errors++;
        end else begin
          c = sent_q[0];
          if (fill_count == 0) tile_first_cycle = int'(cycle);
          if (pos < 1024 && !t2_lo_free ||
              pos >= 1024 && !t2_hi_free && (pos - 1024) / 8 >= int'(t2_hi_limit)) begin
            $error("fill beat at %0d while its half is not free", pos);
            errors++;
          end
          if (seen[pos][f_half]) begin
            $error("fill beat %0d.%0d written twice", pos, f_half);
            errors++;
          end
          if (pos / 8 > end_burst(c)) begin
            $error("fill beat at %0d past the burst of vend %0d", pos, c.vend);
            errors++;
          end
          seen[pos][f_half] = 1;
          fill_count++;
          if (!in_range(c, pos) || zeroed(c, pos / 8) || late_killed(c)) expect_data = '0;
          else expect_data = u_mem.peek(tile_addr(c, pos, int'(f_half)));
          if (!c.tile_err[pos/8] && f_data !== expect_data &&
              !(killed_uid.exists(c.uid) && cycle <= kill_cycle + 1 && f_data == '0)) begin
            $error("fill data mismatch at tile %0d pos %0d half %0d", c.tile, pos, f_half);
            errors++;
          end
        end
      end
      if (f_done) begin
        cmd_t c;
        c = sent_q[0];
        if (fill_count != tile_beats(c)) begin
          $error("tile %0d with vend %0d filled %0d beats, %0d expected", c.tile, c.vend,
                 fill_count, tile_beats(c));
          errors++;
        end
        if (td_tag !== c.tag || td_tile !== c.tile || td_last_tile !== c.last_tile ||
            td_rd_err !== c.expect_err || td_vend !== c.vend) begin
          $error("tile descriptor mismatch: tag %0d/%0d tile %0d/%0d last %0d/%0d err %0d/%0d vend %0d/%0d",
                 td_tag, c.tag, td_tile, c.tile, td_last_tile, c.last_tile, td_rd_err,
                 c.expect_err, td_vend, c.vend);
          errors++;
        end
        if (!rf_valid || rf_tag !== c.tag || rf_last_tile !== c.last_tile) begin
          $error("rf pulse mismatch");
          errors++;
        end
        if (rerr_valid !== c.expect_err || (rerr_valid && rerr_tag !== c.tag)) begin
          $error("rerr mismatch: %0d, expected %0d", rerr_valid, c.expect_err);
          errors++;
        end
        if (c.expect_err) expected_rd_err_events++;
        fill_cycles_total += cycle - longint'(tile_first_cycle) + 1;
        fill_beats_total += longint'(fill_count);
        begin
          longint from;
          from = accept_cycle.exists(c.uid) && accept_cycle[c.uid] > last_done_cycle ?
              accept_cycle[c.uid] : last_done_cycle;
          tile_log_pass.push_back(int'(c.pass));
          tile_log_vend.push_back(int'(c.vend));
          tile_log_beats.push_back(fill_count);
          tile_log_cycles.push_back(cycle - from);
          last_done_cycle = cycle;
        end
        fill_count = 0;
        tiles_done++;
        for (int p = 0; p < 2048; p++) begin
          seen[p][0] = 0;
          seen[p][1] = 0;
        end
        sent_q.pop_front();
      end else if (rf_valid || rerr_valid) begin
        $error("rf or rerr without f_done");
        errors++;
      end
      if (ev_rd_err) rd_err_events++;
    end
  end

  // TURN MONITOR
  // +TURNS: a walker is surely ready for its next read while its current command has issued at
  // least one read and not all of them (256 tile bursts, 32 carry records). Two neighbouring reads
  // issued while both walkers were ready must differ in kind. A read can be chosen no earlier
  // than the RLAST that freed its ID, and the ready conditions that depend on time (tree2 halves
  // free, carry ring not full) are judged from that cycle.
  function automatic int records_by(longint at);
    int n = records_at.size();
    while (n > 0 && records_at[n-1] > at) n--;
    return n;
  endfunction

  always @(posedge clk) begin
    if (rst_n && turns_mode) begin
      if (!t2_lo_free || !t2_hi_free) free_low_at = cycle;
      if (rvalid && rready && rlast) id_free_at[rid] = cycle;
      if (cr_valid && cr_ready && cr_beat == 3'd7) records_at.push_back(cycle);
      if (arvalid && arready) begin
        bit is_carry;
        bit both;
        longint earliest;
        cmd_t c;
        is_carry = araddr >= CARRY_BASE;
        earliest = id_free_at[arid];
        both = tile_reads % 256 != 0 && carry_reads % 32 != 0;
        if (both && (earliest <= free_low_at || carry_reads - records_by(earliest) >= 32)) begin
          both = 0;
          pairs_skipped++;
        end
        if (both && prev_both) begin
          pairs_checked++;
          if (is_carry == prev_carry) begin
            $error("%s read follows a %s read while both kinds were ready (tile %0d, carry %0d)",
                   is_carry ? "carry" : "tile", prev_carry ? "carry" : "tile", tile_reads,
                   carry_reads);
            errors++;
          end
        end
        if (is_carry) begin
          c = taken_q[carry_reads/32];
          if (araddr != carry_addr(c, carry_reads % 32, 0) || c.cold) begin
            $error("carry read %0d at %h, expected %h", carry_reads, araddr,
                   carry_addr(c, carry_reads % 32, 0));
            errors++;
          end
          carry_reads++;
        end else begin
          c = taken_q[tile_reads/256];
          if (araddr != tile_addr(c, 8 * (tile_reads % 256), 0)) begin
            $error("tile read %0d at %h, expected %h", tile_reads, araddr,
                   tile_addr(c, 8 * (tile_reads % 256), 0));
            errors++;
          end
          tile_reads++;
        end
        prev_both = both;
        prev_carry = is_carry;
      end
    end
  end

  // CARRY CHECK
  always @(posedge clk) begin
    if (!rst_n) begin
      cr_ready <= 0;
    end else begin
      if (cr_valid && cr_ready) begin
        cmd_t c;
        if (carry_q.size() == 0) begin
          $error("carry beat with no command");
          errors++;
        end else begin
          c = carry_q[0];
          if (cr_tag !== c.tag || cr_tile !== c.tile || cr_trial !== 5'(carry_trial)) begin
            $error("carry record order: tag %0d/%0d tile %0d/%0d trial %0d/%0d", cr_tag, c.tag,
                   cr_tile, c.tile, cr_trial, carry_trial);
            errors++;
          end
          if (c.cold || c.carry_err[carry_trial] || skipped(c, carry_trial) ||
              cold_uid.exists(c.uid)) begin
            if (cr_beat !== 3'd7 ||
                cr_cold !== (c.cold || skipped(c, carry_trial) || cold_uid.exists(c.uid)) ||
                cr_err !== c.carry_err[carry_trial]) begin
              $error("short carry record wrong: beat %0d cold %0d err %0d", cr_beat, cr_cold,
                     cr_err);
              errors++;
            end
            if (cold_uid.exists(c.uid)) begin
              if (issued.exists(longint'(c.uid) * 512 + 256 + carry_trial)) cold_read_records++;
              else cold_skip_records++;
            end
            if (c.carry_err[carry_trial]) expected_rd_err_events++;
            carry_beat = 8;
          end else begin
            if (cr_beat !== 3'(carry_beat) || cr_cold || cr_err || cr_data !== u_mem.peek(
                    carry_addr(c, carry_trial, carry_beat)
                )) begin
              $error("carry beat wrong: trial %0d beat %0d/%0d", carry_trial, cr_beat, carry_beat);
              errors++;
            end
            carry_beat++;
          end
          if (carry_beat == 8) begin
            carry_beat = 0;
            carry_trial++;
            if (carry_trial == 32) begin
              carry_trial = 0;
              carry_q.pop_front();
            end
          end
        end
      end
      cr_ready <= !cr_hold && int'($urandom % 100) < cr_ready_pct;
    end
  end

  // KILL MODEL
  // A read counts as issued before the kill when its address handshake comes at most one edge
  // after the edge that samples the kill, which covers the address slice with ARREADY always
  // high. Every later read of a killed command is an error, and the burst or
  // record it would have read is expected as zeros or as a cold record. A carry read of a job
  // marked cold is judged against the mark in the same way, and every record of that job is
  // expected as a cold record.

  // Beats of a killed command that arrive after the kill are zeros, even from reads in flight.
  function automatic bit late_killed(cmd_t c);
    return killed_uid.exists(c.uid) && cycle > kill_cycle + 1;
  endfunction

  function automatic bit zeroed(cmd_t c, int g);
    return killed_uid.exists(c.uid) && !issued.exists(longint'(c.uid) * 512 + g);
  endfunction

  function automatic bit skipped(cmd_t c, int t);
    return killed_uid.exists(c.uid) && !issued.exists(longint'(c.uid) * 512 + 256 + t);
  endfunction

  always @(posedge clk) begin
    edge_count++;
    if (rst_n && kill_valid && !half_mode) begin
      kill_edge  = edge_count;
      kill_cycle = cycle;
      foreach (sent_q[i]) if (sent_q[i].tag == kill_tag) killed_uid[sent_q[i].uid] = 1;
      foreach (carry_q[i]) if (carry_q[i].tag == kill_tag) killed_uid[carry_q[i].uid] = 1;
    end
    if (rst_n && hk_mask != 16'd0) begin
      kill_edge  = edge_count;
      kill_cycle = cycle;
      foreach (sent_q[i]) if (hk_mask[sent_q[i].tag]) killed_uid[sent_q[i].uid] = 1;
      foreach (carry_q[i]) if (hk_mask[carry_q[i].tag]) killed_uid[carry_q[i].uid] = 1;
      foreach (pending_q[i]) if (hk_mask[pending_q[i].tag]) killed_uid[pending_q[i].uid] = 1;
    end
    if (rst_n && cold_mask != 16'd0) begin
      if ((cold_mask & ~cold_prev) != 16'd0) cold_edge = edge_count;
      foreach (carry_q[i]) if (cold_mask[carry_q[i].tag]) cold_uid[carry_q[i].uid] = 1;
      foreach (pending_q[i]) if (cold_mask[pending_q[i].tag]) cold_uid[pending_q[i].uid] = 1;
    end
    cold_prev = cold_mask;
    if ((kill_mode || cold_mode) && rst_n && arvalid && arready) begin
      int found;
      longint key;
      found = 0;
      if (arlen == 8'd7) begin
        foreach (carry_q[i]) begin
          int t;
          t = carry_record(carry_q[i], araddr);
          if (found == 0 && t >= 0) begin
            key = longint'(carry_q[i].uid) * 512 + 256 + t;
            found = 1;
            if (killed_uid.exists(carry_q[i].uid) && edge_count > kill_edge + 1) found = 2;
            if (cold_uid.exists(carry_q[i].uid) && edge_count > cold_edge + 1) found = 3;
          end
        end
      end else begin
        foreach (sent_q[i]) begin
          int g;
          g = tile_burst(sent_q[i], araddr);
          if (found == 0 && g >= 0) begin
            key = longint'(sent_q[i].uid) * 512 + g;
            found = 1;
            if (killed_uid.exists(sent_q[i].uid) && edge_count > kill_edge + 1) found = 2;
          end
        end
      end
      if (found == 0) begin
        $error("read of %h matches no command", araddr);
        errors++;
      end
      if (found == 2) begin
        $error("read of %h for a killed tag %0d cycles after the kill", araddr,
               edge_count - kill_edge);
        errors++;
      end
      if (found == 3) begin
        $error("carry read of %h for a job marked cold %0d cycles before", araddr,
               edge_count - cold_edge);
        errors++;
      end
      if (found == 1) issued[key] = 1;
    end
  end

  task automatic wait_drained();
    while (sent_q.size() > 0 || carry_q.size() > 0 || pending_q.size() > 0) @(posedge clk);
  endtask

  // tree2 keeps both halves busy and the back end takes no carry record
  task automatic hold_back_end(bit hold);
    free_hold = hold;
    cr_hold = hold;
  endtask

  task automatic kill_job(logic [3:0] tag);
    kill_valid <= 1'b1;
    kill_tag   <= tag;
    @(posedge clk);
    kill_valid <= 1'b0;
    kill_tag   <= 4'($urandom);
  endtask

  task automatic hard_kill(logic [3:0] tag);
    hk_mask <= 16'd1 << tag;
    @(posedge clk);
    hk_mask <= 16'd0;
  endtask

  // Each round queues two or three jobs of distinct beams behind busy tree2 halves and a held
  // carry stream, lets some bursts out in random mode, kills one job whose commands were all
  // accepted, and drains. Tags repeat across rounds, so a killed tag must read again later.
  task automatic kill_round(int round, ref int next_uid);
    int jobs;
    int tiles[3];
    logic [3:0] tags[3];
    int victim;
    int first;
    int accepted;
    cmd_t c;
    jobs = 2 + int'($urandom % 2);
    first = next_uid;
    for (int j = 0; j < jobs; j++) begin
      tags[j]  = 4'(j + 4 * (round % 2));
      tiles[j] = half_mode && j == 0 ? 3 : 1 + int'($urandom % 2);
      for (int k = 0; k < tiles[j]; k++) begin
        c = round_cmd(next_uid, tags[j], 6'(j), round, 5'(k), 0);
        next_uid++;
        pending_q.push_back(c);
      end
    end
    hold_back_end(1);
    repeat (50) @(posedge clk);
    if (half_mode) begin
      // The first job's first tile is part filled, reads are in flight, and its third command
      // is still on offer when the hard shed comes. The back end's notice follows once every
      // command of the job was accepted.
      logic [3:0] tag;
      int stop_at;
      hold_back_end(0);
      stop_at = 600 + int'($urandom % 2400);
      while (fill_count < stop_at) @(posedge clk);
      tag = sent_q[0].tag;
      if (tag != tags[0]) begin
        $error("round %0d: the first job is not the one being fetched", round);
        errors++;
      end
      if (tc_valid && tc_tag == tag) offers_at_kill++;
      hard_kill(tag);
      kills_done++;
      begin
        bit left;
        left = 1;
        while (left) begin
          @(posedge clk);
          left = tc_valid && tc_tag == tag;
          foreach (pending_q[i]) if (pending_q[i].tag == tag) left = 1;
        end
      end
      repeat (int'($urandom % 20)) @(posedge clk);
      kill_job(tag);
      wait_drained();
      return;
    end
    if (random_mode) begin
      hold_back_end(0);
      repeat (int'($urandom % 1500)) @(posedge clk);
      hold_back_end(1);
      @(posedge clk);
    end

    // victim: a job with every command accepted, none on offer
    accepted = next_uid - first - pending_q.size();
    victim = -1;
    begin
      int start;
      start = 0;
      for (int j = 0; j < jobs; j++) begin
        if (start + tiles[j] <= accepted && (victim < 0 || $urandom % 2 == 0)) victim = j;
        start += tiles[j];
      end
    end
    if (victim < 0) begin
      $error("round %0d: no job fully accepted (%0d commands)", round, accepted);
      errors++;
    end else begin
      kill_job(tags[victim]);
      kills_done++;
    end
    repeat (int'($urandom % 20)) @(posedge clk);
    hold_back_end(0);
    wait_drained();
  endtask

  // Each round sends a cold job of one tile and the job after it, then hard-sheds the first and
  // marks the second cold in the same cycle, as the scheduler does when the next job has
  // started. The first job's records are short, so a few of them leave the carry ring ahead of
  // its tile and the second job can issue carry reads before the mark. Even rounds mark before
  // the second job's first command is taken, odd rounds once some of its carry reads are out.
  task automatic cold_round(int round, ref int next_uid);
    logic [3:0] tag_a;
    logic [3:0] tag_b;
    int uid_b;
    int b_tiles;
    bit late;
    cmd_t c;
    tag_a = 4'(4 * (round % 2));
    tag_b = tag_a + 4'd1;
    late = round % 2 == 1;
    b_tiles = 1 + int'($urandom % 2);
    hold_back_end(1);
    for (int j = 0; j < 1 + b_tiles; j++) begin
      c = round_cmd(next_uid, j == 0 ? tag_a : tag_b, j == 0 ? 6'd0 : 6'd1, round,
                    j == 0 ? 5'd31 : 5'(j - 1), j == 0);
      c.cold = j == 0;
      if (j == 1) uid_b = next_uid;
      next_uid++;
      if (j == 0 || late) pending_q.push_back(c);
      else begin
        while (pending_q.size() > 0 || tc_valid) @(posedge clk);
        cold_shed(tag_a, tag_b);
        pending_q.push_back(c);
      end
    end
    if (late) begin
      while (!issued.exists(longint'(uid_b) * 512 + 256)) @(posedge clk);
      repeat (int'($urandom % 800)) @(posedge clk);
      cold_shed(tag_a, tag_b);
      if (!issued.exists(longint'(uid_b) * 512 + 256)) begin
        $error("round %0d: no carry read of the marked job before its mark", round);
        errors++;
      end
    end
    repeat (int'($urandom % 20)) @(posedge clk);
    kill_job(tag_a);
    hold_back_end(0);
    wait_drained();
    cold_mask <= 16'd0;
    @(posedge clk);
  endtask

  // CARRY FENCE
  // +WAIT: each round sends a warm job of one tile and a warm job after it whose tag waits for
  // the first job's carry writes, held 500 to 4,500 cycles (20,500 in round 5). No carry read of
  // the waiting job may reach the address channel until the cycle after the release, and its
  // tile reads must not wait. Odd rounds release the wait with the job marked cold in the same
  // cycle, as a fence with a write error does, and then no carry read of it is issued at all.
  bit wait_mode = 0;
  int wait_beam = 1;
  logic [3:0] wait_tag = 4'd0;
  bit wait_cold = 0;
  int wait_edge = -10;  // last edge that sampled the wait
  int wait_tile_reads = 0;  // tile reads of the waiting job issued during its wait
  int wait_carry_after = 0;  // carry reads of released warm jobs
  int wait_rounds_cold = 0;

  always @(posedge clk) begin
    if (rst_n && wait_mode) begin
      if (wait_mask[wait_tag]) wait_edge = edge_count;
      if (arvalid && arready) begin
        logic [ADDR_W-1:0] offset;
        if (araddr >= CARRY_BASE) begin
          offset = araddr - CARRY_BASE;
          if (int'(offset >> 20) == wait_beam) begin
            if (edge_count <= wait_edge + 1) begin
              $error("carry read of %h for a waiting job", araddr);
              errors++;
            end else if (wait_cold) begin
              $error("carry read of %h for a job released cold", araddr);
              errors++;
            end else begin
              wait_carry_after++;
            end
          end
        end else begin
          offset = araddr - MEM_BASE;
          if (int'(offset >> 25) == wait_beam && wait_mask[wait_tag]) wait_tile_reads++;
        end
      end
    end
  end

  task automatic wait_round(int round, ref int next_uid);
    logic [3:0] tag_a;
    int b_tiles;
    int hold;
    cmd_t c;
    tag_a = 4'(2 * (round % 4));
    wait_tag = tag_a + 4'd1;
    wait_cold = 0;
    b_tiles = 1 + int'($urandom % 2);
    hold = (round == 5 ? 20000 : 0) + 500 + int'($urandom % 4000);
    wait_mask <= 16'd1 << wait_tag;
    @(posedge clk);
    for (int j = 0; j < 1 + b_tiles; j++) begin
      c = round_cmd(next_uid, j == 0 ? tag_a : wait_tag, j == 0 ? 6'd0 : 6'(wait_beam), round,
                    j == 0 ? 5'd31 : 5'(j - 1), j == 0);
      c.cold = 0;
      next_uid++;
      pending_q.push_back(c);
    end
    repeat (hold) @(posedge clk);
    if (round % 2 == 1) begin
      cold_mask <= 16'd1 << wait_tag;
      wait_cold = 1;
      wait_rounds_cold++;
    end
    wait_mask <= 16'd0;
    wait_drained();
    cold_mask <= 16'd0;
    @(posedge clk);
    wait_cold = 0;
  endtask

  task automatic cold_shed(logic [3:0] tag_a, logic [3:0] tag_b);
    hk_mask   <= 16'd1 << tag_a;
    cold_mask <= 16'd1 << tag_b;
    @(posedge clk);
    hk_mask <= 16'd0;
  endtask

  // ROUNDS
  int round_uid = 0;  // uid of the next command of a round

  // Rounds of one kind, each under its own watchdog.
  task automatic run_rounds(string kind, int rounds);
    repeat (5) @(posedge clk);
    rst_n <= 1;
    for (int r = 0; r < rounds; r++) begin
      fork
        if (kind == "wait") wait_round(r, round_uid);
        else if (kind == "cold") cold_round(r, round_uid);
        else kill_round(r, round_uid);
        begin
          repeat (200000) @(posedge clk);
          $fatal(1, "watchdog: %s round %0d did not drain", kind, r);
        end
      join_any
      disable fork;
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic end_rounds();
    if (rd_err_events != expected_rd_err_events) errors++;
    if (u_mem.protocol_errors != 0) errors++;
    if (errors + izs_check_pkg::failures == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors and %0d assertion failures", errors, izs_check_pkg::failures);
    $finish;
  endtask

  // RUN
  initial begin
    longint limit;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($test$plusargs("RANDOM")) random_mode = 1;
    if ($test$plusargs("RESET")) reset_mid = 1;
    if ($test$plusargs("TURNS")) turns_mode = 1;
    void'($urandom(seed));
    if (random_mode) begin
      n_tiles = 24;
      cr_ready_pct = 70;
      tc_gap_pct = 30;
      free_delay_max = 600;
      u_mem.set_rd_latency(30, 700);
      u_mem.ar_ready_pct = 70;
      u_mem.r_valid_pct  = 80;
      u_mem.interleave   = 1;
    end else begin
      u_mem.interleave = 0;
    end
    kill_mode = $test$plusargs("KILL");
    half_mode = $test$plusargs("HALF");
    cold_mode = $test$plusargs("COLD");
    wait_mode = $test$plusargs("WAIT");
    if (wait_mode) begin
      int rounds;
      rounds = 8;
      tc_gap_pct = 0;
      run_rounds("wait", rounds);
      $display("rdma: %0d wait rounds (%0d released cold), %0d tiles, %0d tile reads during waits, %0d carry reads after warm releases",
               rounds, wait_rounds_cold, tiles_done, wait_tile_reads, wait_carry_after);
      if (wait_tile_reads == 0 || wait_carry_after == 0) begin
        $error("no tile read during a wait or no carry read after a release");
        errors++;
      end
      end_rounds();
    end
    if (cold_mode) begin
      int rounds;
      rounds = 8;
      tc_gap_pct = 0;
      u_mem.ar_ready_pct = 100;
      run_rounds("cold", rounds);
      $display("rdma: %0d cold rounds, %0d tiles, %0d cold records read before the mark, %0d never read",
               rounds, tiles_done, cold_read_records, cold_skip_records);
      if (cold_read_records == 0 || cold_skip_records == 0) begin
        $error("the marks did not meet both issued and unissued carry reads");
        errors++;
      end
      end_rounds();
    end
    if (kill_mode) begin
      int rounds;
      rounds = random_mode ? 12 : 4;
      cr_ready_pct = random_mode ? 70 : 100;
      tc_gap_pct = 0;
      u_mem.ar_ready_pct = 100;
      run_rounds("kill", rounds);
      $display("rdma: %0d kill rounds, %0d tiles, %0d kills, %0d read bursts", rounds, tiles_done,
               kills_done, u_mem.rd_bursts);
      if (kills_done != rounds) begin
        $error("%0d kills in %0d rounds", kills_done, rounds);
        errors++;
      end
      if (half_mode && offers_at_kill == 0) begin
        $error("no hard shed met a command of its job on offer");
        errors++;
      end
      end_rounds();
    end
    order_mode = 1;
    vend_mode = $test$plusargs("VEND");
    if (vend_mode) begin
      // Closed-block tiles of passes 0, 4 and 5, one after the other behind the fixed memory
      // latency. The jobs are cold, so no carry read shares the read IDs.
      int vends[4];
      int passes[3];
      vends = '{1024, 1031, 1536, 2047};
      passes = '{0, 4, 5};
      n_tiles = 0;
      foreach (passes[p]) begin
        foreach (vends[v]) begin
          cmd_t c;
          c = make_cmd(n_tiles);
          c.pass = PASS_W'(passes[p]);
          c.tile = passes[p] == 0 ? 5'(3 + v) : 5'(`IZS_DEC_TILE_LOW + 3 + v);
          c.vstart = 12'd0;
          c.vend = 12'(vends[v]);
          c.cold = 1;
          pending_q.push_back(c);
          n_tiles++;
        end
      end
    end else begin
      for (int i = 0; i < n_tiles; i++) pending_q.push_back(make_cmd(i));
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    limit = 20000 * longint'(n_tiles) + 10000;
    while (tiles_done < n_tiles || carry_q.size() > 0 || pending_q.size() > 0) begin
      @(posedge clk);
      if (reset_mid && resets < 3 && pending_q.size() > 2 && fill_count > 100 + 1000 * resets) begin
        // reset in mid-fill: everything in flight is lost, and the next command starts clean
        rst_n <= 0;
        repeat (3) @(posedge clk);
        u_mem.clear_injections();
        n_tiles -= sent_q.size();
        sent_q.delete();
        carry_q.delete();
        want_tile_q.delete();
        want_tile_pass.delete();
        want_carry_q.delete();
        want_carry_pass.delete();
        for (int p = 0; p < 2048; p++) begin
          seen[p][0] = 0;
          seen[p][1] = 0;
        end
        fill_count = 0;
        carry_trial = 0;
        carry_beat = 0;
        rd_err_events = 0;
        expected_rd_err_events = 0;
        resets++;
        while (!tc_valid) @(posedge clk);
        rst_n <= 1;
      end
      if (cycle > limit) begin
        $fatal(1, "watchdog: %0d of %0d tiles after %0d cycles", tiles_done, n_tiles, cycle);
      end
    end
    repeat (20) @(posedge clk);
    if (rd_err_events != expected_rd_err_events) begin
      $error("ev_rd_err pulses %0d, expected %0d", rd_err_events, expected_rd_err_events);
      errors++;
    end
    $display("rdma: %0d tiles, %0d fill beats in %0d fill cycles, %0.3f beats per cycle",
             tiles_done, fill_beats_total, fill_cycles_total,
             real'(fill_beats_total) / real'(fill_cycles_total));
    $display("rdma: peak reads outstanding %0d, read bursts %0d", u_mem.rd_outstanding_peak,
             u_mem.rd_bursts);
    if (reset_mid && resets == 0) begin
      $error("no reset happened in mid-fill");
      errors++;
    end
    if (want_tile_q.size() != 0 || want_carry_q.size() != 0) begin
      $error("%0d tile and %0d carry reads predicted and not issued", want_tile_q.size(),
             want_carry_q.size());
      errors++;
    end
    begin
      string line;
      line = "";
      for (int p = 0; p < PASSES; p++) begin
        line = {line, $sformatf(" %0d/%0d", tile_reads_by_pass[p], carry_reads_by_pass[p])};
      end
      $display("rdma: tile/carry reads at their predicted addresses by pass 0 to %0d:%s", PASSES - 1,
               line);
    end
    if (!random_mode && !vend_mode) begin
      for (int p = 0; p < PASSES; p++) begin
        if (tile_reads_by_pass[p] == 0 || carry_reads_by_pass[p] == 0) begin
          $error("no tile or no carry read of pass %0d checked", p);
          errors++;
        end
      end
    end

    // A tile takes at least one cycle per beat filled, and at most that plus one memory latency
    // and the walker's turnaround, because the reads of a tile start only after the tile before.
    if (vend_mode) begin
      foreach (tile_log_vend[i]) begin
        int bound;
        bound = tile_log_beats[i] + u_mem.rd_lat_max + VEND_SLACK;
        $display("rdma vend: pass %0d vend %0d: %0d beats (%0d for a whole tile), %0d cycles, bound %0d",
                 tile_log_pass[i], tile_log_vend[i], tile_log_beats[i], 4096, tile_log_cycles[i],
                 bound);
        if (tile_log_beats[i] != 16 * (tile_log_vend[i] / 8 + 1) ||
            tile_log_cycles[i] < longint'(tile_log_beats[i]) ||
            tile_log_cycles[i] > longint'(bound)) begin
          $error("pass %0d vend %0d: %0d beats in %0d cycles", tile_log_pass[i],
                 tile_log_vend[i], tile_log_beats[i], tile_log_cycles[i]);
          errors++;
        end
      end
      if (tile_log_vend.size() != n_tiles) begin
        $error("%0d of %0d vend tiles logged", tile_log_vend.size(), n_tiles);
        errors++;
      end
    end
    if (!random_mode && u_mem.rd_outstanding_peak != 32) begin
      $error("peak reads outstanding %0d, expected 32", u_mem.rd_outstanding_peak);
      errors++;
    end
    if (turns_mode) begin
      $display("rdma: %0d read pairs checked for turns, %0d reads not judged", pairs_checked,
               pairs_skipped);
      if (pairs_checked < 100) begin
        $error("too few reads under contention to check the rule");
        errors++;
      end
    end
    if (u_mem.protocol_errors != 0) errors++;
    if (errors + izs_check_pkg::failures == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors and %0d assertion failures", errors, izs_check_pkg::failures);
    $finish;
  end

endmodule
