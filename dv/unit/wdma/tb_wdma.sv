// Unit testbench of izs_wdma: memory image, burst layout, block events and carry writes.
`include "izs_defs.vh"

module tb_wdma;

  localparam int MAX_BEAMS = 8;
  localparam int DATA_W = `IZS_AXI_DATA_W;
  localparam int ADDR_W = `IZS_ADDR_W;
  localparam int ID_W = `IZS_AXI_ID_W;
  localparam int PASSES = `IZS_PASSES;
  localparam int PASS_W = `IZS_PASS_W;
  localparam logic [ADDR_W-1:0] MEM_BASE = 40'h34_0000_0000;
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
    int last_live;
    bit seen_live;    // some sample of the block, data or not, had live rows
    int snr;
    int beats;
  } block_t;

  typedef struct {
    int beam;
    int pass;
    bit running;
    int blk;
    int pos;  // next position
    int left;  // samples left in the episode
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
  logic job_end_valid = 0;
  logic job_end_ready;
  logic [3:0] job_end_tag = 0;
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
      .job_end_valid(job_end_valid),
      .job_end_ready(job_end_ready),
      .job_end_tag(job_end_tag),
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
      .ev_wr_err(ev_wr_err)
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

  // SETTINGS AND SCOREBOARD
  int seed = 1;
  bit random_mode = 0;
  int errors = 0;
  longint cycle = 0;
  bit rate_mode = 0;
  int w_ready_rate = 100;
  longint offered = 0;  // cycles with a beat on offer
  longint taken = 0;
  int t1_gap_pct = 0;
  int wb_ready_pct = 100;
  int n_carry = 0;
  bit x_idle = 0;
  bit wb_hold = 0;
  bit turns_mode = 0;
  bit rows_mode = 0;
  int carry_gap_pct = 20;
  int rows_blocks = 0;  // blocks whose job count is not that of their last sample
  int rows_skips = 0;  // skipped blocks with a live sample

  stream_t streams[$];
  block_t done_q[MAX_BEAMS][PASSES][$];
  int open_q[MAX_BEAMS][PASSES][$];
  data_t image[addr_t];
  longint beats_sent = 0;
  int acked[MAX_BEAMS][PASSES][4];
  bit err_acc[MAX_BEAMS][PASSES][4];
  int cwerr_q[$];

  // ADDRESS OWNERS
  // Every row start and carry record the testbench wrote, by its address from the formulas of
  // the specification. A burst address must be one of them.
  int row_owner[addr_t];  // ((beam * PASSES + pass) * 4 + slot) * 1024 + pos
  int carry_owner[addr_t];  // beam * PASSES + pass
  int pass_bursts[PASSES];
  int pass_carries[PASSES];
  int pass_cwerrs[PASSES];

  // CARRY FENCE MODEL
  // Carry records are numbered in the order their last beat is taken. A job end covers every
  // record numbered before it, and its fence must follow the last of their responses with the
  // OR of their errors.
  typedef struct {
    int tag;
    int first;
    int count;
  } job_end_t;
  job_end_t fence_q[$];
  bit carry_b_err[$];  // error of each carry record's response, in order
  int carry_taken = 0;  // carry records with their last beat taken
  int job_first = 0;  // first record of the job being sent
  int job_ends = 0;
  int fences = 0;
  int fence_errs = 0;
  int next_job_tag = 0;
  bit fence_mode = 0;
  int job_end_pct = 0;
  int wr_err_b = 0;
  int wr_err_events = 0;
  int done_events = 0;
  int open_events = 0;
  int carry_sent = 0;
  bit driver_done = 0;
  bit reset_mid = 0;
  bit carry_pause = 0;
  bit carry_busy = 0;
  int resets = 0;
  longint wr_beats_base = 0;
  bit carry_done = 0;
  addr_t aw_q[$];
  int aw_len_q[$];

  // WRITE ADDRESS TURNS
  // A group's command reaches the burst engine a few cycles after its last beat is taken, so a
  // group counts as waiting only this many cycles after it is complete.
  localparam int TURN_SLACK = 100;
  int open_group[int];  // (beam, pass) -> group being filled
  int open_pages[int];
  int open_page[int];
  int group_bursts[int];  // complete groups not yet fully on the address channel
  longint group_done_at[int];
  longint carry_end_q[$];  // cycle in which each carry record's last beat was taken
  bit carry_stop = 0;
  int aw_carries = 0;
  bit prev_aw_carry = 0;
  bit prev_aw_seen = 0;
  int cur_group = -1;
  int cur_left = 0;
  int turns_taken = 0;
  int starts_checked = 0;
  int mid_group_carries = 0;

  // Byte address of level-1 word 0 of a row (External memory, Block buffers)
  function automatic addr_t block_addr(int beam, int pass, int slot, int trial, int pos, int half);
    int part = pass + 1;
    int region = trial - 16;
    addr_t a = MEM_BASE + addr_t'(beam) * (addr_t'(1) << 25) + addr_t'(pos) * 64 +
        addr_t'(half * 32);
    if (pass == 0) a += addr_t'(slot) * (addr_t'(1) << 21) + addr_t'(trial) * (addr_t'(1) << 16);
    else
      a += addr_t'(part) * (addr_t'(1) << 22) + addr_t'(slot) * (addr_t'(1) << 20) +
          addr_t'(region) * (addr_t'(1) << 16);
    return a;
  endfunction

  // Byte address of a carry record (External memory, Carry records)
  function automatic addr_t carry_addr(int beam, int pass, int trial);
    int part = pass + 1;
    int record = trial - 512;
    addr_t a = CARRY_BASE + addr_t'(beam) * (addr_t'(1) << 20);
    if (pass == 0) a += addr_t'(trial) * 256;
    else a += addr_t'(part) * (addr_t'(1) << 17) + addr_t'(record) * 256;
    return a;
  endfunction

  function automatic int group_id(int beam, int pass, int slot, int pos);
    int k = (slot * 1024 + pos - beam % 8 + 4096) % 4096;
    return ((beam * PASSES + pass) << 9) | (k >> 3);
  endfunction

  task automatic group_complete(int stream);
    int id = open_group[stream];
    group_bursts[id] = (stream % PASSES == 0 ? 32 : 16) * open_pages[stream];
    group_done_at[id] = cycle;
    open_group.delete(stream);
  endtask

  task automatic group_sample(int beam, int pass, int slot, int pos);
    int stream = beam * PASSES + pass;
    int id = group_id(beam, pass, slot, pos);
    int page = (slot * 1024 + pos) >> 6;
    if (!open_group.exists(stream)) begin
      open_group[stream] = id;
      open_pages[stream] = 1;
      open_page[stream]  = page;
    end else if (open_group[stream] != id) begin
      $fatal(1, "testbench lost track of the group of beam %0d pass %0d", beam, pass);
    end else if (open_page[stream] != page) begin
      open_pages[stream]++;
      open_page[stream] = page;
    end
    if ((pos - beam % 8 + 8) % 8 == 7) group_complete(stream);
  endtask

  function automatic data_t random_beat();
    data_t d;
    for (int i = 0; i < DATA_W / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  // T1 DRIVER
  // Inputs change at the falling edge and READY is sampled there, so the handshake does not
  // depend on the simulator's ordering at the rising edge.
  task automatic t1_slot();
    @(negedge clk);
    while (int'($urandom % 100) < t1_gap_pct) @(negedge clk);
  endtask

  // t1_ready follows the beat on offer within the cycle, so it is read only after the
  // writer has seen the new beat.
  task automatic put_beat();
    t1_valid = 1;
    #0;
    while (!t1_ready) @(negedge clk);
    @(posedge clk);
    t1_valid <= 0;
    if (x_idle) t1_unknown();
  endtask

  // UNKNOWN PAYLOAD
  // With +XIDLE every payload is X while its valid is low, as an upstream unit leaving reset
  // from an unknown state drives it.
  task automatic t1_unknown();
    t1_beam <= 'x;
    t1_pass <= 'x;
    t1_blk <= 'x;
    t1_pos <= 'x;
    t1_trial <= 'x;
    t1_half <= 'x;
    t1_data <= 'x;
    t1_last <= 'x;
    t1_start <= 'x;
    t1_start_cfg <= 'x;
    t1_close <= 'x;
    t1_close_any <= 'x;
    t1_snr_thr <= 'x;
    t1_live_count <= 'x;
  endtask

  task automatic cw_unknown();
    cw_addr <= 'x;
    cw_beat <= 'x;
    cw_data <= 'x;
    cw_last <= 'x;
  endtask

  function automatic int random_live();
    return ($urandom % 4 == 0) ? 0 : int'($urandom % 1025);
  endfunction

  function automatic void block_done(int beam, int pass, block_t b);
    done_q[beam][pass].push_back(b);
    if (b.live != b.last_live) rows_blocks++;
    if (!b.any_live && b.seen_live) rows_skips++;
  endfunction

  task automatic send_sample(int index, bit start, bit start_cfg, int live);
    stream_t st;
    int order[$];
    int first;
    int snr;
    st = streams[index];
    first = st.pass == 0 ? 0 : 16;
    for (int j = first; j < 32; j++) begin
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
      st.cur.seen_live = 0;
      open_q[st.beam][st.pass].push_back(st.blk);
    end

    // Every stream begins with a data start, so the block's data samples run from its latest
    // data start or, without one, from its first sample. The job takes the first one's count.
    if (start) begin
      st.cur.start_valid = 1;
      st.cur.start_pos   = st.pos;
      st.cur.start_cfg   = start_cfg;
      st.cur.live        = live;
    end
    st.cur.end_pos   = st.pos;
    st.cur.any_live  = st.cur.live != 0;
    st.cur.last_live = live;
    st.cur.seen_live = st.cur.seen_live || live != 0;
    for (int i = 0; i < order.size(); i++) begin
      data_t d = random_beat();
      t1_slot();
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
      image[block_addr(st.beam, st.pass, st.blk%4, order[i]/2, st.pos, order[i]%2)] = d;
      row_owner[block_addr(st.beam, st.pass, st.blk%4, order[i]/2, st.pos, 0)] =
          ((st.beam * PASSES + st.pass) * 4 + st.blk % 4) * 1024 + st.pos;
      st.cur.beats++;
      beats_sent++;
      put_beat();
    end
    if (turns_mode) group_sample(st.beam, st.pass, st.blk % 4, st.pos);
    st.pos++;
    if (st.pos == 1024) begin
      block_done(st.beam, st.pass, st.cur);
      st.have_block = 0;
      st.pos = 0;
      st.blk++;
    end
    streams[index] = st;
  endtask

  task automatic send_close(int index);
    stream_t st;
    st = streams[index];
    t1_slot();
    t1_beam = 6'(st.beam);
    t1_pass = PASS_W'(st.pass);
    t1_blk = 32'(st.have_block ? st.blk : st.blk - 1);
    t1_pos = 10'(st.pos == 0 ? 1023 : st.pos - 1);
    t1_trial = 0;
    t1_half = 0;
    t1_last = 1;
    t1_start = 0;
    t1_close = 1;
    t1_close_any = 1;
    put_beat();
    if (turns_mode && open_group.exists(st.beam * PASSES + st.pass)) begin
      group_complete(st.beam * PASSES + st.pass);
    end
    if (st.have_block) begin
      block_done(st.beam, st.pass, st.cur);
      st.have_block = 0;
    end
    st.running = 0;
    st.blk += 2;
    streams[index] = st;
  endtask

  task automatic start_episode(int index, int pos, int length);
    streams[index].running = 1;
    streams[index].pos = pos;
    streams[index].left = length;
    send_sample(index, 1, $urandom % 2, random_live());
    streams[index].left--;
  endtask

  task automatic step(int index);
    if (!streams[index].running) return;
    if (streams[index].left == 0) begin
      send_close(index);
    end else begin
      bit mid_start = random_mode && ($urandom % 50) == 0;
      send_sample(index, mid_start, mid_start, random_live());
      streams[index].left--;
    end
  endtask

  function automatic void add_stream(int beam, int pass, int blk);
    stream_t st;
    st.beam = beam;
    st.pass = pass;
    st.running = 0;
    st.blk = blk;
    st.pos = 0;
    st.left = 0;
    st.have_block = 0;
    streams.push_back(st);
  endfunction

  // LIVE ROWS SCENARIO
  // +ROWS: blocks whose live-row count changes inside them, with and without data starts
  task automatic rows_samples(int index, int count, bit start, bit start_cfg, int live);
    streams[index].running = 1;
    for (int i = 0; i < count; i++) send_sample(index, start && i == 0, start_cfg && i == 0, live);
  endtask

  task automatic rows_scenario();
    add_stream(1, 1, 1);
    add_stream(2, 0, 0);
    add_stream(3, 2, 4);
    add_stream(4, 3, 2);
    add_stream(5, 0, 0);
    add_stream(6, 5, 3);
    add_stream(7, 4, 1);

    // full block whose last sample has the next configuration's count, then a return
    streams[0].pos = 1000;
    rows_samples(0, 24, 1, 0, 740);
    rows_samples(0, 1023, 0, 0, 740);
    rows_samples(0, 1, 0, 0, 572);
    rows_samples(0, 10, 1, 1, 572);
    send_close(0);
    streams[0].pos = 5;
    rows_samples(0, 1, 1, 0, 123);
    rows_samples(0, 5, 0, 0, 456);
    send_close(0);

    // no live rows until the last sample before a close
    streams[1].pos = 900;
    rows_samples(1, 124, 1, 1, 0);
    rows_samples(1, 50, 0, 0, 0);
    rows_samples(1, 1, 0, 0, 300);
    send_close(1);

    // data start with no live rows in mid-block
    streams[2].pos = 100;
    rows_samples(2, 100, 1, 0, 500);
    rows_samples(2, 100, 1, 1, 0);
    rows_samples(2, 1, 0, 0, 800);
    send_close(2);

    // data start with live rows in mid-block
    streams[3].pos = 10;
    rows_samples(3, 50, 1, 0, 0);
    rows_samples(3, 40, 1, 1, 629);
    rows_samples(3, 1, 0, 0, 0);
    send_close(3);

    // one-sample block, then a block whose last sample has no live rows
    streams[4].pos = 1023;
    rows_samples(4, 1, 1, 0, 77);
    rows_samples(4, 6, 0, 0, 88);
    rows_samples(4, 1, 0, 0, 0);
    send_close(4);

    // three data starts in one block, the latest with no live rows
    streams[5].pos = 200;
    rows_samples(5, 100, 1, 0, 10);
    rows_samples(5, 100, 1, 1, 20);
    rows_samples(5, 1, 1, 1, 0);
    rows_samples(5, 10, 0, 0, 30);
    send_close(5);

    // data start at position 0 of a running stream
    streams[6].pos = 1020;
    rows_samples(6, 4, 1, 0, 40);
    rows_samples(6, 1, 1, 1, 50);
    rows_samples(6, 20, 0, 0, 60);
    send_close(6);
  endtask

  // CARRY DRIVER
  // Every fourth record is of the highest pass, and every other one of those gets an error
  // response in the random runs, so the write-response tracking decodes the top of the carry map.
  int top_carries = 0;

  task automatic send_carry();
    int beam = $urandom % MAX_BEAMS;
    int pass = carry_sent % 4 == 0 ? PASSES - 1 : $urandom % PASSES;
    int trial = pass == 0 ? $urandom % 1024 : 512 + $urandom % 512;
    addr_t base = carry_addr(beam, pass, trial);
    carry_owner[base] = beam * PASSES + pass;
    if (pass == PASSES - 1) begin
      if (random_mode && top_carries % 2 == 0) u_mem.inject_wr_err(base, 2'b10);
      top_carries++;
    end
    for (int beat = 0; beat < 8; beat++) begin
      data_t d = random_beat();
      @(negedge clk);
      while (int'($urandom % 100) < carry_gap_pct) @(negedge clk);
      cw_valid = 1;
      cw_addr = base;
      cw_beat = 3'(beat);
      cw_data = d;
      cw_last = beat == 7;
      image[base+addr_t'(beat*32)] = d;
      beats_sent++;
      while (!cw_ready) @(negedge clk);
      @(posedge clk);
      cw_valid <= 0;
      if (x_idle) cw_unknown();
    end
    carry_end_q.push_back(cycle);
    carry_sent++;
    carry_taken++;
  endtask

  // JOB END DRIVER
  task automatic send_job_end();
    job_end_t e;
    @(negedge clk);
    job_end_valid = 1;
    job_end_tag = 4'(next_job_tag);
    // ready depends on valid, so it is sampled at the clock edge
    do @(posedge clk); while (!job_end_ready);
    job_end_valid <= 0;
    if (x_idle) job_end_tag <= 'x;
    e.tag = next_job_tag;
    e.first = job_first;
    e.count = carry_taken - job_first;
    fence_q.push_back(e);
    job_first = carry_taken;
    next_job_tag = (next_job_tag + 1) % 16;
    job_ends++;
  endtask

  // RESET IN MID-TRAFFIC
  // Bursts and responses are still in flight when reset is asserted. Everything before it is
  // forgotten, and the first beat after it is offered while reset is still low.
  task automatic mid_reset();
    carry_pause = 1;
    while (carry_busy) @(posedge clk);
    for (int n = 0; n < 500 && aw_q.size() == 0; n++) @(posedge clk);
    rst_n <= 0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < streams.size(); i++) begin
      streams[i].running = 0;
      streams[i].have_block = 0;
      streams[i].blk += 4;
    end
    for (int b = 0; b < MAX_BEAMS; b++) begin
      for (int p = 0; p < PASSES; p++) begin
        done_q[b][p].delete();
        open_q[b][p].delete();
        for (int k = 0; k < 4; k++) begin
          acked[b][p][k]   = 0;
          err_acc[b][p][k] = 0;
        end
      end
    end
    cwerr_q.delete();
    fence_q.delete();
    carry_b_err.delete();
    carry_taken = 0;
    job_first = 0;
    aw_q.delete();
    aw_len_q.delete();
    wr_err_b = 0;
    wr_err_events = 0;
    beats_sent = 0;
    image.delete();
    wr_beats_base = u_mem.wr_beats;
    resets++;
    fork
      begin
        while (!t1_valid) @(posedge clk);
        @(posedge clk);
        rst_n <= 1;
      end
    join_none
    start_episode(0, 1000, 40);
    carry_pause = 0;
  endtask

  // RESPONSE MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (t1_valid) offered++;
      if (t1_valid && t1_ready) taken++;
      if (awvalid && awready) begin
        aw_q.push_back(awaddr);
        aw_len_q.push_back(int'(awlen) + 1);
      end
      if (bvalid && bready) begin
        addr_t a;
        int len;
        a   = aw_q.pop_front();
        len = aw_len_q.pop_front();
        if (bresp[1]) wr_err_b++;
        if (a >= CARRY_BASE) begin
          if (!carry_owner.exists(a)) begin
            $error("carry burst at %h is no record the testbench wrote", a);
            errors++;
          end else begin
            pass_carries[carry_owner[a]%PASSES]++;
            if (bresp[1]) cwerr_q.push_back(carry_owner[a]);
          end
          carry_b_err.push_back(bresp[1]);
        end else if (!row_owner.exists(a)) begin
          $error("block burst at %h starts at no row the testbench wrote", a);
          errors++;
        end else begin
          int stream;
          int pass;
          int slot;
          stream = row_owner[a] / 4096;
          pass = stream % PASSES;
          slot = (row_owner[a] / 1024) % 4;
          acked[stream/PASSES][pass][slot] += len;
          pass_bursts[pass]++;
          if (bresp[1]) err_acc[stream/PASSES][pass][slot] = 1;
        end
      end
      if (ev_wr_err) wr_err_events++;
      if (fence_valid) begin
        if (fence_q.size() == 0) begin
          $error("fence event with no job end");
          errors++;
        end else begin
          job_end_t e;
          bit err;
          e = fence_q.pop_front();
          err = 0;
          if (carry_b_err.size() < e.first + e.count) begin
            $error("fence of tag %0d before the last response of its %0d records", e.tag,
                   e.count);
            errors++;
          end else begin
            for (int k = e.first; k < e.first + e.count; k++) err |= carry_b_err[k];
          end
          if (int'(fence_tag) != e.tag || fence_err !== err) begin
            $error("fence tag %0d error %0d, expected tag %0d error %0d", fence_tag, fence_err,
                   e.tag, err);
            errors++;
          end
          fences++;
          if (fence_err) fence_errs++;
        end
      end
      if (cwerr_valid) begin
        int expect_bp;
        if (cwerr_q.size() == 0) begin
          $error("cwerr with no failed carry write");
          errors++;
        end else begin
          expect_bp = cwerr_q.pop_front();
          if (int'(cwerr_beam) != expect_bp / PASSES || int'(cwerr_pass) != expect_bp % PASSES)
          begin
            $error("cwerr for beam %0d pass %0d, expected beam %0d pass %0d", cwerr_beam,
                   cwerr_pass, expect_bp / PASSES, expect_bp % PASSES);
            errors++;
          end
          pass_cwerrs[expect_bp%PASSES]++;
        end
      end
    end
  end

  // TURN MONITOR
  // +TURNS: carry records are on offer back to back for the whole run. After a carry record a
  // waiting block burst must come next, and a new group must not start straight after the
  // previous group while a carry record waits.
  always @(posedge clk) begin
    if (rst_n && turns_mode && awvalid && awready) begin
      if (awaddr >= CARRY_BASE) begin
        if (prev_aw_seen && prev_aw_carry) begin
          longint prev_end;
          bit block_waiting;
          prev_end = carry_end_q[aw_carries-1];
          block_waiting = cur_group >= 0;
          foreach (group_done_at[id]) begin
            if (group_done_at[id] + TURN_SLACK <= prev_end) block_waiting = 1;
          end
          if (block_waiting) begin
            $error("carry record %0d follows a carry record while block bursts wait", aw_carries);
            errors++;
          end
        end else if (prev_aw_seen && cur_group < 0) begin
          bit block_waiting;
          block_waiting = 0;
          foreach (group_done_at[id]) begin
            if (group_done_at[id] + TURN_SLACK <= cycle) block_waiting = 1;
          end
          if (block_waiting) turns_taken++;
        end
        if (cur_group >= 0) mid_group_carries++;
        aw_carries++;
        prev_aw_carry = 1;
      end else begin
        int owner;
        int id;
        owner = row_owner.exists(awaddr) ? row_owner[awaddr] : 0;
        id = group_id(owner / 4096 / PASSES, owner / 4096 % PASSES, (owner / 1024) % 4,
                      owner % 1024);
        if (cur_group >= 0 && id != cur_group) begin
          $error("burst of group %h inside group %h", id, cur_group);
          errors++;
        end else if (cur_group < 0) begin
          if (!group_bursts.exists(id)) begin
            $error("burst at %h belongs to no complete group", awaddr);
            errors++;
          end else begin
            if (prev_aw_seen && !prev_aw_carry && !carry_stop) begin
              $error("group %h starts right after the previous group while a carry record waits", id);
              errors++;
            end
            if (prev_aw_seen && prev_aw_carry) starts_checked++;
            cur_group = id;
            cur_left = group_bursts[id];
            group_bursts.delete(id);
            group_done_at.delete(id);
          end
        end
        if (cur_group >= 0) begin
          cur_left--;
          if (cur_left == 0) cur_group = -1;
        end
        prev_aw_carry = 0;
      end
      prev_aw_seen = 1;
    end
  end

  // EVENT MONITOR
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
                wb_any_live != e.any_live || int'(wb_snr_thr) != e.snr) begin
              $error(
                  "DONE beam %0d pass %0d: blk %0d/%0d start %0d.%0d.%0d/%0d.%0d.%0d end %0d/%0d live %0d/%0d any %0d/%0d snr %0d/%0d",
                  b, p, wb_blk, e.blk, wb_start_valid, wb_start_pos, wb_start_cfg, e.start_valid,
                  e.start_pos, e.start_cfg, wb_end_pos, e.end_pos, wb_live_count, e.live,
                  wb_any_live, e.any_live, wb_snr_thr, e.snr);
              errors++;
            end
            if (acked[b][p][slot] != e.beats) begin
              $error("DONE beam %0d pass %0d block %0d with %0d of %0d beats acknowledged", b, p,
                     e.blk, acked[b][p][slot], e.beats);
              errors++;
            end
            if (wb_wr_err != err_acc[b][p][slot]) begin
              $error("DONE beam %0d pass %0d block %0d write error %0d, expected %0d", b, p, e.blk,
                     wb_wr_err, err_acc[b][p][slot]);
              errors++;
            end
            acked[b][p][slot]   = 0;
            err_acc[b][p][slot] = 0;
          end
        end
      end
      // +WB_HOLD: events are refused for 3,900 of every 4,000 cycles, so both event queues fill
      wb_ready <= int'($urandom % 100) < wb_ready_pct && (!wb_hold || cycle % 4000 >= 3900);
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

  // RUN
  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if ($test$plusargs("RANDOM")) random_mode = 1;
    if ($test$plusargs("RESET")) reset_mid = 1;
    if ($test$plusargs("RATE")) rate_mode = 1;
    if (!$value$plusargs("W_READY=%d", w_ready_rate)) w_ready_rate = 100;
    if ($test$plusargs("XIDLE")) x_idle = 1;
    if ($test$plusargs("WB_HOLD")) wb_hold = 1;
    if ($test$plusargs("TURNS")) turns_mode = 1;
    if ($test$plusargs("FENCE")) fence_mode = 1;
    if ($test$plusargs("ROWS")) rows_mode = 1;
    void'($urandom(seed));
    if (x_idle) begin
      t1_unknown();
      cw_unknown();
    end
    if (rate_mode) u_mem.w_ready_pct = w_ready_rate;
    if (turns_mode) begin
      // the write data channel runs at half rate, so complete groups queue up behind it
      carry_gap_pct = 0;
      u_mem.aw_ready_pct = 70;
      u_mem.w_ready_pct = 40;
    end
    if (random_mode) begin
      t1_gap_pct = 30;
      wb_ready_pct = 80;
      n_carry = 60;
      u_mem.aw_ready_pct = 60;
      u_mem.w_ready_pct = 70;
      u_mem.wr_lat_min = 5;
      u_mem.wr_lat_max = 300;
      u_mem.wr_err_pct = 3;
      job_end_pct = 30;
    end
    if (fence_mode) begin
      // +FENCE: write responses held up to 3,000 cycles and frequent errors, with a job end after
      // most records and some job ends with no record at all (a killed job)
      n_carry = 120;
      job_end_pct = 60;
      u_mem.wr_lat_min = 200;
      u_mem.wr_lat_max = 3000;
      u_mem.wr_err_pct = 15;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    fork
      begin
        if (rows_mode) begin
          rows_scenario();
        end else if (rate_mode) begin
          // every beam in pass 0 with beats offered back to back
          for (int b = 0; b < MAX_BEAMS; b++) begin
            add_stream(b, 0, 0);
            start_episode(b, 1000, 2000);
          end
        end else if (turns_mode) begin
          // groups of six streams end at different phases and queue up behind the slow channel
          add_stream(0, 0, 0);
          add_stream(1, 0, 1);
          add_stream(2, 1, 3);
          add_stream(3, 0, 2);
          add_stream(5, 4, 0);
          add_stream(7, 5, 1);
          for (int i = 0; i < 6; i++) start_episode(i, i == 2 ? 1000 : 0, 150);
        end else if (!random_mode) begin
          add_stream(5, 0, 0);
          add_stream(3, 1, 7);
          add_stream(0, 3, 2);
          add_stream(6, 2, 0);
          add_stream(2, 4, 3);
          add_stream(7, 5, 6);
          start_episode(0, 1020, 1030);
          start_episode(1, 1000, 40);
          start_episode(2, 1020, 20);
          start_episode(3, 1021, 11);
          start_episode(4, 1010, 30);
          start_episode(5, 1019, 9);
        end else begin
          for (int b = 0; b < MAX_BEAMS; b++) begin
            for (int p = 0; p < PASSES; p++) begin
              if ($urandom % 2) add_stream(b, p, $urandom % 8);
            end
          end
          // every pass has a stream
          for (int p = 0; p < PASSES; p++) begin
            bit found;
            found = 0;
            foreach (streams[i]) found |= streams[i].pass == p;
            if (!found) add_stream($urandom % MAX_BEAMS, p, $urandom % 8);
          end
        end
        for (int rounds = 0; rounds < (rows_mode ? 0 : random_mode ? 900 : 1100); rounds++) begin
          int i;
          if (reset_mid && rounds == 450) mid_reset();
          i = $urandom % streams.size();
          if (random_mode && !streams[i].running && ($urandom % 4) == 0) begin
            int pos;
            pos = ($urandom % 2) ? 1024 - 1 - int'($urandom % 24) : int'($urandom % 1024);
            start_episode(i, pos, 1 + $urandom % 60);
          end else if (!random_mode) begin
            for (int k = 0; k < streams.size(); k++) step(k);
            if (rate_mode && rounds == 60) break;
          end else begin
            step(i);
          end
        end
        for (int i = 0; i < streams.size(); i++) begin
          if (streams[i].running) send_close(i);
        end
        driver_done = 1;
      end
      begin
        while (turns_mode && !carry_stop) begin
          send_carry();
          carry_stop = driver_done && open_group.size() == 0 && group_bursts.size() == 0 &&
                       cur_group < 0;
        end
        for (int i = 0; i < n_carry; i++) begin
          repeat ($urandom % 200) @(posedge clk);
          while (carry_pause) @(posedge clk);
          carry_busy = 1;
          if (fence_mode && ($urandom % 8) == 0) send_job_end();
          send_carry();
          if (int'($urandom % 100) < job_end_pct || (i == n_carry - 1 && job_end_pct > 0)) begin
            send_job_end();
          end
          carry_busy = 0;
        end
        carry_done = 1;
      end
      begin
        while (cycle < 3000000) @(posedge clk);
        $fatal(1, "watchdog: driver %0d carry %0d after %0d cycles", driver_done, carry_done,
               cycle);
      end
    join_any
    while (!(driver_done && carry_done)) @(posedge clk);
    while (!queues_empty() || aw_q.size() != 0 || fence_q.size() != 0) begin
      @(posedge clk);
      if (cycle > 3000000) $fatal(1, "watchdog: events still due after %0d cycles", cycle);
    end
    repeat (50) @(posedge clk);

    // final memory image
    foreach (image[a]) begin
      if (u_mem.peek(a) !== image[a]) begin
        $error("memory at %h differs from the expected image", a);
        errors++;
      end
    end
    if (reset_mid && resets == 0) begin
      $error("no reset happened in mid-traffic");
      errors++;
    end
    if (u_mem.wr_beats - wr_beats_base != beats_sent) begin
      $error("%0d beats written to memory, %0d sent", u_mem.wr_beats - wr_beats_base, beats_sent);
      errors++;
    end
    if (wr_err_events != wr_err_b || cwerr_q.size() != 0) begin
      $error("ev_wr_err %0d, error responses %0d, cwerr left %0d", wr_err_events, wr_err_b,
             cwerr_q.size());
      errors++;
    end
    if (u_mem.protocol_errors != 0) errors++;
    for (int p = 0; p < PASSES; p++) begin
      $display("wdma: pass %0d: %0d block bursts, %0d carry records, %0d carry errors", p,
               pass_bursts[p], pass_carries[p], pass_cwerrs[p]);
    end
    if (!rate_mode && (pass_bursts[PASSES-2] == 0 || pass_bursts[PASSES-1] == 0)) begin
      $error("no block burst of pass %0d or %0d was answered", PASSES - 2, PASSES - 1);
      errors++;
    end
    if (random_mode && pass_cwerrs[PASSES-1] == 0) begin
      $error("no carry write error of pass %0d was reported", PASSES - 1);
      errors++;
    end
    if (job_end_pct > 0 && (job_ends < 10 || fences != job_ends)) begin
      $error("%0d job ends, %0d fence events", job_ends, fences);
      errors++;
    end
    if (fence_mode && fence_errs == 0) begin
      $error("no fence event with an error");
      errors++;
    end
    if (fence_mode) $display("wdma: %0d job ends, %0d fences, %0d with an error", job_ends, fences,
                             fence_errs);
    if (turns_mode) begin
      $display("wdma: %0d carry turns between groups, %0d group starts after a carry, %0d carry records inside a group",
               turns_taken, starts_checked, mid_group_carries);
      if (turns_taken < 10 || starts_checked < 10) begin
        $error("too few turns under contention to check the rule");
        errors++;
      end
    end
    $display(
        "wdma: %0d blocks with a job count other than their last sample's, %0d skipped with a live sample",
        rows_blocks, rows_skips);
    if (rows_mode && (rows_blocks == 0 || rows_skips == 0)) begin
      $error("no block tells the first data sample from the last");
      errors++;
    end
    $display("wdma: tree1 beats accepted on %0d of %0d offered cycles (%0.3f per cycle)", taken,
             offered, real'(taken) / real'(offered));
    // A pass-0 tree of tree1 gives 64 beats in 160 cycles.
    if (rate_mode && w_ready_rate == 100 && real'(taken) / real'(offered) < 0.4) begin
      $error("writer takes fewer beats per cycle than tree1 gives");
      errors++;
    end
    $display(
        "wdma: %0d beats, %0d bursts, %0d OPEN, %0d DONE, %0d carry records, %0d write errors, %0d cycles",
        beats_sent, u_mem.wr_bursts, open_events, done_events, carry_sent, wr_err_b, cycle);
    if (errors + izs_check_pkg::failures == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors and %0d assertion failures", errors, izs_check_pkg::failures);
    $finish;
  end

endmodule
