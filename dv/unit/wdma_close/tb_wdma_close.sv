// Close walks of every stream of izs_wdma behind full data and carry traffic, at 64 beams.
`include "izs_defs.vh"

module tb_wdma_close;

  localparam int MAX_BEAMS = 64;
  localparam int DATA_W = `IZS_AXI_DATA_W;
  localparam int ADDR_W = `IZS_ADDR_W;
  localparam int ID_W = `IZS_AXI_ID_W;
  localparam int PASSES = `IZS_PASSES;
  localparam int PASS_W = `IZS_PASS_W;
  localparam int STREAMS = MAX_BEAMS * PASSES;
  localparam logic [ADDR_W-1:0] MEM_BASE = 40'h21_0000_0000;
  localparam logic [ADDR_W-1:0] CARRY_BASE = MEM_BASE + MAX_BEAMS * (40'd1 << 25);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] data_t;

  typedef struct {
    int blk;
    bit start_valid;
    int start_pos;
    bit start_cfg;
    int end_pos;
    int live;
    bit any_live;
    int snr;
    int beats;
    bit closed;
    longint close_at;  // cycle in which its close was taken
  } block_t;

  typedef struct {
    int beam;
    int pass;
    int blk;
    int pos;  // next position
    int last_blk;  // block and position of the latest sample
    int last_pos;
    bit have_block;
    block_t cur;
  } stream_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT SIGNALS
  logic t1_valid = 0;
  logic t1_ready;
  logic [5:0] t1_beam = 0;
  logic [PASS_W-1:0] t1_pass = 0;
  logic [31:0] t1_blk = 0;
  logic [9:0] t1_pos = 0;
  logic [4:0] t1_trial = 0;
  logic t1_half = 0;
  logic [DATA_W-1:0] t1_data = 0;
  logic t1_last = 0;
  logic t1_start = 0;
  logic t1_start_cfg = 0;
  logic t1_close = 0;
  logic t1_close_any = 0;
  logic [15:0] t1_snr_thr = 0;
  logic [10:0] t1_live_count = 0;
  logic wb_valid;
  logic wb_ready;
  logic wb_kind;
  logic [5:0] wb_beam;
  logic [PASS_W-1:0] wb_pass;
  logic [31:0] wb_blk;
  logic wb_start_valid;
  logic [9:0] wb_start_pos;
  logic wb_start_cfg;
  logic [9:0] wb_end_pos;
  logic [10:0] wb_live_count;
  logic wb_any_live;
  logic wb_wr_err;
  logic [15:0] wb_snr_thr;
  logic cw_valid = 0;
  logic cw_ready;
  logic [ADDR_W-1:0] cw_addr = 0;
  logic [2:0] cw_beat = 0;
  logic [DATA_W-1:0] cw_data = 0;
  logic cw_last = 0;
  logic cwerr_valid;
  logic [5:0] cwerr_beam;
  logic [PASS_W-1:0] cwerr_pass;
  logic job_end_ready;
  logic fence_valid;
  logic [3:0] fence_tag;
  logic fence_err;
  logic [ID_W-1:0] awid;
  logic [ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [DATA_W-1:0] wdata;
  logic [31:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic ev_wr_err;
  logic wd_idle;
  logic arready_unused;
  logic [ID_W-1:0] rid_unused;
  logic [DATA_W-1:0] rdata_unused;
  logic [1:0] rresp_unused;
  logic rlast_unused;
  logic rvalid_unused;

  izs_wdma #(
      .MAX_BEAMS(MAX_BEAMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mem_base(MEM_BASE),
      .t1_valid(t1_valid),
      .t1_ready(t1_ready),
      .t1_beam(t1_beam),
      .t1_pass(t1_pass),
      .t1_blk(t1_blk),
      .t1_pos(t1_pos),
      .t1_trial(t1_trial),
      .t1_half(t1_half),
      .t1_data(t1_data),
      .t1_last(t1_last),
      .t1_start(t1_start),
      .t1_start_cfg(t1_start_cfg),
      .t1_close(t1_close),
      .t1_close_any(t1_close_any),
      .t1_snr_thr(t1_snr_thr),
      .t1_live_count(t1_live_count),
      .wb_valid(wb_valid),
      .wb_ready(wb_ready),
      .wb_kind(wb_kind),
      .wb_beam(wb_beam),
      .wb_pass(wb_pass),
      .wb_blk(wb_blk),
      .wb_start_valid(wb_start_valid),
      .wb_start_pos(wb_start_pos),
      .wb_start_cfg(wb_start_cfg),
      .wb_end_pos(wb_end_pos),
      .wb_live_count(wb_live_count),
      .wb_any_live(wb_any_live),
      .wb_wr_err(wb_wr_err),
      .wb_snr_thr(wb_snr_thr),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_addr(cw_addr),
      .cw_beat(cw_beat),
      .cw_data(cw_data),
      .cw_last(cw_last),
      .cwerr_valid(cwerr_valid),
      .cwerr_beam(cwerr_beam),
      .cwerr_pass(cwerr_pass),
      .job_end_valid(1'b0),
      .job_end_ready(job_end_ready),
      .job_end_tag('0),
      .fence_valid(fence_valid),
      .fence_tag(fence_tag),
      .fence_err(fence_err),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awcache(awcache),
      .m_axi_awprot(awprot),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .ev_wr_err(ev_wr_err),
      .wd_idle(wd_idle)
  );

  izs_axi_mem_model #(
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid('0),
      .araddr('0),
      .arlen('0),
      .arsize(3'd5),
      .arburst(2'b01),
      .arvalid(1'b0),
      .arready(arready_unused),
      .rid(rid_unused),
      .rdata(rdata_unused),
      .rresp(rresp_unused),
      .rlast(rlast_unused),
      .rvalid(rvalid_unused),
      .rready(1'b1)
  );

  // SETTINGS
  int seed = 1;
  int lat_min = 400;
  int lat_max = 800;
  int fill_rounds = 24;
  int tail_rounds = 6;
  bit paced = 0;
  int errors = 0;
  longint cycle = 0;

  // SCOREBOARD
  stream_t streams[STREAMS];
  block_t done_q[MAX_BEAMS][PASSES][$];
  int open_q[MAX_BEAMS][PASSES][$];
  data_t image[addr_t];
  int row_owner[addr_t];  // row start -> (stream * 4 + slot) * 1024 + pos
  int row_group[addr_t];  // row start -> group number of its stream
  int acked[MAX_BEAMS][PASSES][4];
  longint last_b_at[MAX_BEAMS][PASSES][4];
  longint beats_sent = 0;
  addr_t aw_q[$];
  int aw_len_q[$];
  addr_t w_addr_q[$];
  int w_len_q[$];
  int w_beat = 0;
  int bad_beats = 0;
  int bursts_seen = 0;
  int error_responses = 0;
  int done_events = 0;
  int open_events = 0;

  // GROUPS
  // A group is numbered within its stream. A complete group counts as waiting from this many
  // cycles after its last beat was taken, which covers its way to the burst queue.
  localparam int GROUP_SLACK = 100;
  int group_count[STREAMS];
  bit group_open[STREAMS];
  int last_group[STREAMS];  // group of the stream's latest burst
  longint waiting[longint];  // complete group -> cycle its last beat was taken
  int passed_by[longint];  // complete group -> closed groups started while it waited
  bit closed_group[longint];
  bit started[longint];
  int order_errors = 0;
  int wait_errors = 0;
  int closed_groups = 0;
  int passed_worst = 0;

  // CLOSES
  int closes = 0;
  int closes_with_data = 0;
  int held_cycles = 0;  // cycles with a close on offer and t1_ready low
  int hold_worst = 0;
  int hold_worst_stream = -1;
  int hold_now = 0;
  int after_worst = 0;  // stall of the first beat after a close
  bit after_close = 0;
  longint data_stall = 0;
  longint flush_worst = 0;  // close to the last response of its block
  int flush_worst_stream = -1;
  longint release_worst = 0;  // that response, or the close, to the block's DONE
  int release_worst_stream = -1;
  longint walk_stall = 0;  // stall of beats of streams that did not return, in walk 1
  bit in_walk = 0;
  bit in_last_walk = 0;
  bit returning = 0;
  longint walk_begin[2];
  longint walk_end[2];
  int walk_closes = 0;  // close tokens of walk 2
  bit walk_done = 0;
  longint walk_done_worst = 0;  // last close token of walk 2 to the DONE of a block it closed
  int late_dones = 0;
  int returns = 0;
  int repeats = 0;  // second closes with no sample since the first

  // IDLE
  // Beats of each stream taken and acknowledged, and the count a close must see acknowledged
  // before the writer may report idle. wd_idle describes the cycle before, so a close counts as
  // owed only once it has been owed for three cycles.
  longint stream_beats[STREAMS];
  longint stream_acked[STREAMS];
  longint owed_to[STREAMS];
  int owed = 0;
  int owed_before = 0;
  int owed_before2 = 0;
  int owed_before3 = 0;
  int idle_errors = 0;
  bit idle_seen_end = 0;

  function automatic longint group_key(int s, int g);
    return longint'(s) * 65536 + g;
  endfunction

  // Byte address of the level-1 word of subband 0 or 16 of a row (External memory, Block buffers)
  function automatic addr_t block_addr(int beam, int pass, int slot, int trial, int pos, int half);
    addr_t a = MEM_BASE + addr_t'(beam) * (addr_t'(1) << 25) + addr_t'(pos) * 64 +
        addr_t'(half * 32);
    if (pass == 0) a += addr_t'(slot) * (addr_t'(1) << 21) + addr_t'(trial) * (addr_t'(1) << 16);
    else
      a += addr_t'(pass + 1) * (addr_t'(1) << 22) + addr_t'(slot) * (addr_t'(1) << 20) +
          addr_t'(trial - 16) * (addr_t'(1) << 16);
    return a;
  endfunction

  function automatic data_t random_beat();
    data_t d;
    for (int i = 0; i < DATA_W / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  // T1 DRIVER
  // The payload changes at the falling edge, and READY is read at the rising edge before any
  // register of the writer updates.
  task automatic put_beat(output int held);
    held = 0;
    t1_valid = 1;
    @(posedge clk);
    while (!t1_ready) begin
      held++;
      @(posedge clk);
    end
    t1_valid <= 0;
  endtask

  task automatic send_sample(int s, bit start, bit start_cfg, int live);
    stream_t st;
    int order[$];
    int snr;
    int held;
    longint tree_start;
    st = streams[s];
    for (int j = (st.pass == 0 ? 0 : 16); j < 32; j++) begin
      order.push_back(2 * j);
      order.push_back(2 * j + 1);
    end
    order.shuffle();
    snr = int'($urandom % 65536);
    if (!st.have_block) begin
      st.have_block = 1;
      st.cur.blk = st.blk;
      st.cur.start_valid = 0;
      st.cur.start_pos = 0;
      st.cur.start_cfg = 0;
      st.cur.snr = snr;
      st.cur.beats = 0;
      st.cur.live = live;
      st.cur.closed = 0;
      open_q[st.beam][st.pass].push_back(st.blk);
    end
    if (start) begin
      st.cur.start_valid = 1;
      st.cur.start_pos   = st.pos;
      st.cur.start_cfg   = start_cfg;
      st.cur.live        = live;
    end
    st.cur.end_pos  = st.pos;
    st.cur.any_live = st.cur.live != 0;
    if (!group_open[s]) begin
      group_count[s]++;
      group_open[s] = 1;
    end
    tree_start = cycle;
    for (int i = 0; i < order.size(); i++) begin
      data_t d = random_beat();
      addr_t a = block_addr(st.beam, st.pass, st.blk % 4, order[i] / 2, st.pos, order[i] % 2);
      @(negedge clk);
      t1_beam = 6'(st.beam);
      t1_pass = PASS_W'(st.pass);
      t1_blk = 32'(st.blk);
      t1_pos = 10'(st.pos);
      t1_trial = 5'(order[i] / 2);
      t1_half = order[i] % 2;
      t1_data = d;
      t1_last = i == order.size() - 1;
      t1_start = start;
      t1_start_cfg = start_cfg;
      t1_close = 0;
      t1_close_any = 0;
      t1_snr_thr = 16'(snr);
      t1_live_count = 11'(live);
      image[a] = d;
      row_owner[a&~addr_t'(63)] = (s * 4 + st.blk % 4) * 1024 + st.pos;
      row_group[a&~addr_t'(63)] = group_count[s];
      st.cur.beats++;
      beats_sent++;
      put_beat(held);
      stream_beats[s]++;
      data_stall += held;
      if (in_walk && !returning) walk_stall += held;
      if (after_close) begin
        if (held > after_worst) after_worst = held;
        after_close = 0;
      end
    end
    if ((st.pos - st.beam % 8 + 1024) % 8 == 7) begin
      waiting[group_key(s, group_count[s])] = cycle;
      group_open[s] = 0;
    end
    // +PACED: trees no faster than tree1 gives them (160 cycles pass 0, 96 decimated)
    if (paced) while (cycle < tree_start + (st.pass == 0 ? 160 : 96)) @(posedge clk);
    st.last_blk = st.blk;
    st.last_pos = st.pos;
    st.pos++;
    if (st.pos == 1024) begin
      done_q[st.beam][st.pass].push_back(st.cur);
      st.have_block = 0;
      st.pos = 0;
      st.blk++;
    end
    streams[s] = st;
  endtask

  // A close token names the stream's latest sample. Its close_any bit is low when that sample
  // ended its block, as scrunch sends it. After the close the stream may return at position 0 of
  // the block after the closed one.
  task automatic send_close(int s);
    stream_t st;
    int held;
    st = streams[s];
    @(negedge clk);
    t1_beam = 6'(st.beam);
    t1_pass = PASS_W'(st.pass);
    t1_blk = 32'(st.last_blk);
    t1_pos = 10'(st.last_pos);
    t1_trial = 0;
    t1_half = 0;
    t1_data = '0;
    t1_last = 1;
    t1_start = 0;
    t1_start_cfg = 0;
    t1_close = 1;
    t1_close_any = st.last_pos != 1023;
    t1_snr_thr = 0;
    t1_live_count = 0;
    put_beat(held);
    closes++;
    if (held > hold_worst) begin
      hold_worst = held;
      hold_worst_stream = s;
    end
    after_close = 1;
    if (group_open[s]) begin
      closed_group[group_key(s, group_count[s])] = 1;
      closed_groups++;
      group_open[s] = 0;
    end
    if (stream_acked[s] < stream_beats[s]) begin
      if (owed_to[s] <= stream_acked[s]) owed++;
      owed_to[s] = stream_beats[s];
    end
    if (st.have_block) begin
      st.cur.closed = 1;
      st.cur.close_at = cycle;
      done_q[st.beam][st.pass].push_back(st.cur);
      st.have_block = 0;
      closes_with_data++;
    end
    st.blk = st.last_blk + 1;
    st.pos = 0;
    streams[s] = st;
  endtask

  // CARRY DRIVER
  // Carry records of random streams, each address once, go on until the last walk ends.
  int carries = 0;
  int carry_acked = 0;
  bit carry_done = 0;
  bit carry_used[addr_t];

  // Byte address of a carry record (External memory, Carry records)
  function automatic addr_t carry_addr(int beam, int pass, int trial);
    addr_t a = CARRY_BASE + addr_t'(beam) * (addr_t'(1) << 20);
    if (pass == 0) a += addr_t'(trial) * 256;
    else a += addr_t'(pass + 1) * (addr_t'(1) << 17) + addr_t'(trial - 512) * 256;
    return a;
  endfunction

  task automatic send_carry();
    addr_t base;
    do begin
      int pass = $urandom % PASSES;
      base = carry_addr($urandom % MAX_BEAMS, pass, pass == 0 ? $urandom % 1024 : 512 + $urandom % 512);
    end while (carry_used.exists(base));
    carry_used[base] = 1;
    for (int beat = 0; beat < 8; beat++) begin
      data_t d = random_beat();
      @(negedge clk);
      cw_valid = 1;
      cw_addr = base;
      cw_beat = 3'(beat);
      cw_data = d;
      cw_last = beat == 7;
      image[base+addr_t'(beat*32)] = d;
      @(posedge clk);
      while (!cw_ready) @(posedge clk);
      cw_valid <= 0;
    end
    carries++;
  endtask

  // CLOSE HOLD MONITOR
  // Block closes: t1_ready is high in every cycle with a close token on offer.
  always @(posedge clk) begin
    if (rst_n && t1_valid && t1_close) begin
      if (!t1_ready) begin
        held_cycles++;
        hold_now++;
        if (held_cycles <= 10)
          $error("close of beam %0d pass %0d on offer with t1_ready low (%0d cycles so far)",
                 t1_beam, t1_pass, hold_now);
      end else begin
        hold_now = 0;
      end
    end
  end

  // RESPONSE MONITOR
  // Every beat must land on a word the testbench sent, a burst stays inside one group of one
  // trial region, and a stream's groups start in order.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      owed_before3 = owed_before2;
      owed_before2 = owed_before;
      owed_before = owed;
      if (awvalid && awready) begin
        addr_t row;
        row = awaddr & ~addr_t'(63);
        aw_q.push_back(awaddr);
        aw_len_q.push_back(int'(awlen) + 1);
        w_addr_q.push_back(awaddr);
        w_len_q.push_back(int'(awlen) + 1);
        bursts_seen++;
        if (awlen > 15) begin
          $error("burst at %h of %0d beats", awaddr, int'(awlen) + 1);
          errors++;
        end
        if (row_owner.exists(row)) begin
          int s;
          int g;
          longint key;
          s = row_owner[row] / 4096;
          g = row_group[row];
          key = group_key(s, g);
          if (g < last_group[s]) begin
            order_errors++;
            if (order_errors <= 5)
              $error("beam %0d pass %0d: burst of group %0d after one of group %0d", s / PASSES,
                     s % PASSES, g, last_group[s]);
          end
          last_group[s] = g;
          if (!started.exists(key)) begin
            started[key] = 1;
            if (closed_group.exists(key)) begin
              foreach (waiting[w]) begin
                if (waiting[w] + GROUP_SLACK <= cycle) begin
                  passed_by[w] = passed_by.exists(w) ? passed_by[w] + 1 : 1;
                  if (passed_by[w] > passed_worst) passed_worst = passed_by[w];
                  if (passed_by[w] == 2) begin
                    wait_errors++;
                    if (wait_errors <= 5)
                      $error("complete group %0d of beam %0d pass %0d waits for a second closed group",
                             w % 65536, w / 65536 / PASSES, w / 65536 % PASSES);
                  end
                end
              end
            end
            if (waiting.exists(key)) waiting.delete(key);
          end
        end
      end
      if (wvalid && wready) begin
        addr_t a;
        a = w_addr_q[0] + addr_t'(w_beat * 32);
        if (!image.exists(a) || (wstrb != '1)) begin
          bad_beats++;
          if (bad_beats <= 5) $error("beat to %h is no word the testbench sent", a);
        end else if (w_beat > 0 && a < CARRY_BASE) begin
          addr_t row0;
          addr_t row;
          row0 = w_addr_q[0] & ~addr_t'(63);
          row  = a & ~addr_t'(63);
          if (!row_owner.exists(row0) || row_owner[row0] / 1024 != row_owner[row] / 1024 ||
              row_group[row0] != row_group[row] || a[15:0] < w_addr_q[0][15:0]) begin
            bad_beats++;
            if (bad_beats <= 5) $error("burst at %h leaves its group at %h", w_addr_q[0], a);
          end
        end
        w_beat++;
        if (w_beat == w_len_q[0]) begin
          w_beat = 0;
          void'(w_addr_q.pop_front());
          void'(w_len_q.pop_front());
        end
      end
      if (bvalid && bready) begin
        addr_t a;
        int len;
        a   = aw_q.pop_front() & ~addr_t'(63);
        len = aw_len_q.pop_front();
        if (bresp != 2'b00) error_responses++;
        if (a >= CARRY_BASE) begin
          carry_acked++;
        end else if (!row_owner.exists(a)) begin
          $error("response to a burst at %h, no row the testbench wrote", a);
          errors++;
        end else begin
          int s;
          int slot;
          s = row_owner[a] / 4096;
          slot = (row_owner[a] / 1024) % 4;
          acked[s/PASSES][s%PASSES][slot] += len;
          last_b_at[s/PASSES][s%PASSES][slot] = cycle;
          if (stream_acked[s] < owed_to[s] && stream_acked[s] + len >= owed_to[s]) owed--;
          stream_acked[s] += len;
        end
      end

      // The writer reports idle only when every close has been worked and answered.
      if (wd_idle === 1'b1 && owed_before3 > 0 && owed_before2 > 0 && owed_before > 0 && owed > 0) begin
        idle_errors++;
        if (idle_errors <= 5) begin
          $error("writer idle with %0d closes not yet answered, %0d bursts unanswered", owed, aw_q.size());
          for (int s = 0; s < STREAMS; s++) begin
            if (stream_acked[s] < owed_to[s])
              $display("  beam %0d pass %0d: %0d of %0d beats answered, %0d sent", s / PASSES,
                       s % PASSES, stream_acked[s], owed_to[s], stream_beats[s]);
          end
        end
      end
    end
  end

  // EVENT MONITOR
  // A block's DONE releases its job, which must wait for every response of the block's bursts.
  always @(posedge clk) begin
    if (!rst_n) begin
      wb_ready <= 0;
    end else begin
      if (wb_valid && wb_ready) begin
        int b;
        int p;
        b = int'(wb_beam);
        p = int'(wb_pass);
        if (wb_kind == `IZS_WB_OPEN) begin
          open_events++;
          if (open_q[b][p].size() == 0 || open_q[b][p][0] != int'(wb_blk)) begin
            $error("unexpected OPEN beam %0d pass %0d block %0d", b, p, wb_blk);
            errors++;
          end else begin
            void'(open_q[b][p].pop_front());
          end
        end else begin
          block_t e;
          int slot;
          done_events++;
          if (done_q[b][p].size() == 0) begin
            $error("unexpected DONE beam %0d pass %0d block %0d", b, p, wb_blk);
            errors++;
          end else begin
            e = done_q[b][p].pop_front();
            slot = e.blk % 4;
            if (int'(wb_blk) != e.blk || wb_start_valid != e.start_valid ||
                (e.start_valid && (int'(wb_start_pos) != e.start_pos ||
                                   wb_start_cfg != e.start_cfg)) ||
                int'(wb_end_pos) != e.end_pos || int'(wb_live_count) != e.live ||
                wb_any_live != e.any_live || int'(wb_snr_thr) != e.snr || wb_wr_err) begin
              $error(
                  "DONE beam %0d pass %0d: blk %0d/%0d start %0d.%0d.%0d/%0d.%0d.%0d end %0d/%0d live %0d/%0d any %0d/%0d snr %0d/%0d err %0d",
                  b, p, wb_blk, e.blk, wb_start_valid, wb_start_pos, wb_start_cfg, e.start_valid,
                  e.start_pos, e.start_cfg, wb_end_pos, e.end_pos, wb_live_count, e.live,
                  wb_any_live, e.any_live, wb_snr_thr, e.snr, wb_wr_err);
              errors++;
            end
            if (acked[b][p][slot] != e.beats) begin
              $error("DONE beam %0d pass %0d block %0d with %0d of %0d beats acknowledged", b, p,
                     e.blk, acked[b][p][slot], e.beats);
              errors++;
            end else if (e.closed) begin
              longint answered;
              if (e.close_at >= walk_begin[1] && walk_done) begin
                if (cycle - walk_end[1] > walk_done_worst) walk_done_worst = cycle - walk_end[1];
                if (cycle - walk_end[1] > 2048 * walk_closes) begin
                  late_dones++;
                  if (late_dones <= 5)
                    $error("DONE of beam %0d pass %0d block %0d %0d cycles after the last close of a walk of %0d",
                           b, p, e.blk, cycle - walk_end[1], walk_closes);
                end
              end
              answered = last_b_at[b][p][slot] > e.close_at ? last_b_at[b][p][slot] : e.close_at;
              if (answered - e.close_at > flush_worst) begin
                flush_worst = answered - e.close_at;
                flush_worst_stream = b * PASSES + p;
              end
              if (cycle - answered > release_worst) begin
                release_worst = cycle - answered;
                release_worst_stream = b * PASSES + p;
              end
            end
            acked[b][p][slot] = 0;
          end
        end
      end
      wb_ready <= int'($urandom % 100) < 90 || in_last_walk;
    end
  end

  function automatic bit queues_empty();
    for (int b = 0; b < MAX_BEAMS; b++) begin
      for (int p = 0; p < PASSES; p++) begin
        if (done_q[b][p].size() != 0 || open_q[b][p].size() != 0) return 0;
      end
    end
    return 1;
  endfunction

  // SCENARIO
  // Every stream starts with a data start. Pass 0 runs through the whole test, and each
  // decimated stream sends its last 1 to 20 samples in the fill rounds, so the closes find
  // groups at every phase. Starting positions near 64-sample pages and block ends give closes
  // with split flushes and closes right after a block end.
  int first_round[STREAMS];

  function automatic int start_pos();
    case ($urandom % 4)
      0: return 1024 - 1 - int'($urandom % 30);
      1: return 64 * int'(1 + $urandom % 15) - int'($urandom % 12);
      default: return int'($urandom % 1024);
    endcase
  endfunction

  task automatic step(int s, int round);
    if (round < first_round[s]) return;
    send_sample(s, round == first_round[s], round == first_round[s] && $urandom % 2,
                ($urandom % 8 == 0) ? 0 : 1 + int'($urandom % 1024));
  endtask

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("FILL=%d", fill_rounds));
    paced = $test$plusargs("PACED");
    void'($urandom(seed));
    u_mem.wr_lat_min = lat_min;
    u_mem.wr_lat_max = lat_max;
    for (int b = 0; b < MAX_BEAMS; b++) begin
      for (int p = 0; p < PASSES; p++) begin
        automatic int s = b * PASSES + p;
        streams[s].beam = b;
        streams[s].pass = p;
        streams[s].blk = int'($urandom % 8);
        streams[s].have_block = 0;
        streams[s].last_blk = streams[s].blk - 1;
        streams[s].last_pos = 1023;
        first_round[s] = p == 0 ? 0 : fill_rounds - 1 - int'($urandom % 20);
        // some streams send their last sample at position 1,023, so the close finds no block
        if (s % 17 == 0)
          streams[s].pos = 1024 - (p == 0 ? fill_rounds + 1 + tail_rounds : fill_rounds - first_round[s]);
        else streams[s].pos = start_pos();
        group_count[s] = 0;
        group_open[s] = 0;
        last_group[s] = 0;
        stream_beats[s] = 0;
        stream_acked[s] = 0;
        owed_to[s] = 0;
        for (int k = 0; k < 4; k++) acked[b][p][k] = 0;
      end
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    fork
      begin
        // fill: every stream with data, the write channel backed up
        for (int r = 0; r < fill_rounds; r++) begin
          for (int b = 0; b < MAX_BEAMS; b++) begin
            for (int p = 0; p < PASSES; p++) step(b * PASSES + p, r);
          end
        end

        // walk 1: passes 1 to 5 of every beam close, as a PASS_EN change does, while pass 0 runs.
        // Every fourth beam returns at once in passes 1 to 5, as at the next activation.
        walk_begin[0] = cycle;
        in_walk = 1;
        for (int b = 0; b < MAX_BEAMS; b++) begin
          for (int p = 1; p < PASSES; p++) send_close(b * PASSES + p);
          step(b * PASSES, fill_rounds);
          if (b % 4 == 0) begin
            for (int p = 1; p < PASSES; p++) begin
              automatic int n = 1 + int'($urandom % 10);
              first_round[b*PASSES+p] = 0;
              returning = 1;
              for (int k = 0; k < n; k++) step(b * PASSES + p, k);
              returning = 0;
              returns++;
            end
          end
        end
        walk_end[0] = cycle;
        in_walk = 0;
        for (int r = 1; r <= tail_rounds; r++) begin
          for (int b = 0; b < MAX_BEAMS; b++) step(b * PASSES, fill_rounds + r);
        end

        // walk 2: pass 0 of every beam and the returned passes close right behind their data,
        // as STOP does. Passes 1 to 5 of every fourth beam close a second time, while the writer
        // may still be working their first close. No sample follows, and events are taken at
        // once, so every block of the walk must be done within 2,048 cycles per close.
        walk_begin[1] = cycle;
        in_last_walk = 1;
        walk_closes = closes;
        for (int b = 0; b < MAX_BEAMS; b++) begin
          send_close(b * PASSES);
          if (b % 4 == 0) for (int p = 1; p < PASSES; p++) send_close(b * PASSES + p);
          if (b % 4 == 2) begin
            for (int p = 1; p < PASSES; p++) send_close(b * PASSES + p);
            repeats += PASSES - 1;
          end
        end
        walk_end[1] = cycle;
        walk_closes = closes - walk_closes;
        walk_done = 1;
      end
      begin
        while (!walk_done) begin
          repeat (100 + $urandom % 200) @(posedge clk);
          send_carry();
        end
        carry_done = 1;
      end
      begin
        while (cycle < 4000000) @(posedge clk);
        $fatal(1, "watchdog: driver still running after %0d cycles", cycle);
      end
    join_any
    while (!carry_done) @(posedge clk);
    while (!queues_empty() || aw_q.size() != 0 || owed != 0) begin
      @(posedge clk);
      if (cycle > 4000000) $fatal(1, "watchdog: events still due after %0d cycles", cycle);
    end
    repeat (50) @(posedge clk);
    if (wd_idle !== 1'b1) begin
      $error("writer not idle after every close was answered");
      errors++;
    end

    // MEMORY IMAGE
    foreach (image[a]) begin
      if (u_mem.peek(a) !== image[a]) begin
        if (errors < 20) $error("memory at %h differs from the expected image", a);
        errors++;
      end
    end
    if (u_mem.wr_beats != beats_sent + 8 * carries || carry_acked != carries) begin
      $error("%0d beats written to memory, %0d sent with %0d carry records, %0d of them answered",
             u_mem.wr_beats, beats_sent, carries, carry_acked);
      errors++;
    end
    if (bad_beats != 0 || u_mem.protocol_errors != 0 || error_responses != 0) begin
      $error("%0d stray beats, %0d protocol errors, %0d error responses", bad_beats,
             u_mem.protocol_errors, error_responses);
      errors++;
    end
    if (closes != STREAMS + returns + repeats || closes_with_data < STREAMS * 3 / 4) begin
      $error("%0d closes, %0d with an open block", closes, closes_with_data);
      errors++;
    end
    errors += (held_cycles != 0) + (order_errors != 0) + (wait_errors != 0) + (idle_errors != 0) +
        (late_dones != 0);

    $display("wdma_close: %0d closes (%0d with an open block, %0d of returned streams, %0d repeated), close tokens held %0d cycles in all, longest %0d (beam %0d pass %0d), bound 0",
             closes, closes_with_data, returns, repeats, held_cycles, hold_worst,
             hold_worst_stream / PASSES, hold_worst_stream % PASSES);
    $display("wdma_close: walk of 320 closes and %0d returns with pass 0 running took %0d cycles, walk of %0d closes %0d cycles",
             returns, walk_end[0] - walk_begin[0], MAX_BEAMS + returns + repeats,
             walk_end[1] - walk_begin[1]);
    $display("wdma_close: blocks of walk 2 done at most %0d cycles after its last close, bound %0d (2,048 per close), %0d late",
             walk_done_worst, 2048 * walk_closes, late_dones);
    $display("wdma_close: %0d closed groups, a complete group passed by at most %0d of them (bound 1), %0d order errors, %0d idle errors",
             closed_groups, passed_worst, order_errors, idle_errors);
    $display("wdma_close: stall of the beat after a close max %0d, data beats stalled %0d cycles in all, %0d in walk 1 outside the returned streams",
             after_worst, data_stall, walk_stall);
    $display("wdma_close: closed block from its close to its last response at most %0d cycles (beam %0d pass %0d), from then to DONE at most %0d (beam %0d pass %0d)",
             flush_worst, flush_worst_stream / PASSES, flush_worst_stream % PASSES, release_worst,
             release_worst_stream / PASSES, release_worst_stream % PASSES);
    $display("wdma_close: %0d beats, %0d bursts, %0d carry records, %0d OPEN, %0d DONE, %0d cycles",
             beats_sent, bursts_seen, carries, open_events, done_events, cycle);
    if (errors + izs_check_pkg::failures == 0) $display("TEST PASSED");
    else
      $fatal(1, "TEST FAILED with %0d errors and %0d assertion failures", errors,
             izs_check_pkg::failures);
    $finish;
  end

endmodule
