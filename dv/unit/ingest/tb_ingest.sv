`include "izs_defs.vh"

module tb_ingest;

  localparam MAX_BEAMS = 64;
  localparam int SLOTS = 2 * MAX_BEAMS;  // spectra the input FIFO holds
  localparam CH = 768;
  localparam ROWS = 1024;
  localparam PASSES = `IZS_PASSES;
  localparam int ALL_PASSES = (1 << PASSES) - 1;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = 16'h0;
  logic [31:0] pwdata = 32'h0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // STREAM
  logic s_valid = 1'b0;
  wire s_ready;
  logic [127:0] s_data = '0;
  logic [7:0] s_user = 8'h0;
  logic s_last = 1'b0;

  // ROW STREAM
  wire ing_valid;
  logic ing_ready = 1'b0;
  wire [5:0] ing_beam;
  wire [47:0] ing_sample;
  wire [6:0] ing_beat;
  wire ing_last;
  wire [79:0] ing_rows;
  wire [7:0] ing_live;
  wire [PASSES-1:0] ing_start;
  wire [PASSES-1:0] ing_start_cfg;
  wire ing_close;
  wire [PASSES-1:0] ing_close_pass;
  wire [15:0] ing_snr_thr;
  wire [PASSES-1:0] ing_pass_en;
  wire [PASSES-1:1] ing_dec_sum;
  wire [10:0] ing_live_count;
  wire ing_idle;

  // JOINING WIRES
  wire cfg_running;
  wire [6:0] cfg_beams;
  wire [PASSES-1:0] cfg_pass_en;
  wire [15:0] cfg_snr_thr;
  wire cfg_zdm_en;
  wire [7:0] cfg_zdm_level;
  wire [PASSES-1:1] cfg_dec_sum;
  wire [39:0] cfg_mem_base;
  wire cfg_stop_req;
  wire cfg_run_req;
  wire cfg_activate;
  wire cfg_chg_remap;
  wire cfg_chg_zdm;
  wire [MAX_BEAMS-1:0] cfg_chg_mask;
  wire [PASSES-1:1] cfg_chg_dec;
  wire [6:0] cfg_beams_old;
  wire [PASSES-1:0] cfg_pass_en_old;
  wire ing_boundary;
  wire remap_rd_en;
  wire [5:0] remap_rd_addr;
  wire [159:0] remap_rd_data;
  wire mask_rd_en;
  wire [5:0] mask_rd_beam;
  wire [5:0] mask_rd_addr;
  wire [15:0] mask_rd_data;
  wire ev_dropped;
  wire ev_short;
  wire ev_long;
  wire ev_bad_beam;
  wire ev_missing;
  wire [47:0] ing_frame;
  logic ev_stopped = 1'b0;
  wire irq;

  izs_regs #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(4'hF),
      .s_apb_pprot(3'h0),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .cfg_running(cfg_running),
      .cfg_beams(cfg_beams),
      .cfg_pass_en(cfg_pass_en),
      .cfg_snr_thr(cfg_snr_thr),
      .cfg_zdm_en(cfg_zdm_en),
      .cfg_zdm_level(cfg_zdm_level),
      .cfg_dec_sum(cfg_dec_sum),
      .cfg_mem_base(cfg_mem_base),
      .cfg_stop_req(cfg_stop_req),
      .cfg_run_req(cfg_run_req),
      .cfg_activate(cfg_activate),
      .cfg_chg_remap(cfg_chg_remap),
      .cfg_chg_zdm(cfg_chg_zdm),
      .cfg_chg_mask(cfg_chg_mask),
      .cfg_chg_dec(cfg_chg_dec),
      .cfg_beams_old(cfg_beams_old),
      .cfg_pass_en_old(cfg_pass_en_old),
      .ing_boundary(ing_boundary),
      .remap_rd_en(remap_rd_en),
      .remap_rd_addr(remap_rd_addr),
      .remap_rd_data(remap_rd_data),
      .mask_rd_en(mask_rd_en),
      .mask_rd_beam(mask_rd_beam),
      .mask_rd_addr(mask_rd_addr),
      .mask_rd_data(mask_rd_data),
      .ev_dropped(ev_dropped),
      .ev_short(ev_short),
      .ev_long(ev_long),
      .ev_bad_beam(ev_bad_beam),
      .ev_missing(ev_missing),
      .ev_shed(1'b0),
      .ev_rd_err(1'b0),
      .ev_wr_err(1'b0),
      .ev_cand(1'b0),
      .ev_storm(1'b0),
      .ev_job_done(1'b0),
      .busy_tree1(1'b0),
      .busy_tree2(1'b0),
      .busy_back(1'b0),
      .ev_stopped(ev_stopped),
      .st_drained(1'b0),
      .st_stopping(1'b0),
      .ing_frame(ing_frame),
      .irq(irq)
  );

  izs_ingest #(
      .MAX_BEAMS(MAX_BEAMS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_spec_tvalid(s_valid),
      .s_axis_spec_tready(s_ready),
      .s_axis_spec_tdata(s_data),
      .s_axis_spec_tuser(s_user),
      .s_axis_spec_tlast(s_last),
      .cfg_beams(cfg_beams),
      .cfg_pass_en(cfg_pass_en),
      .cfg_snr_thr(cfg_snr_thr),
      .cfg_zdm_en(cfg_zdm_en),
      .cfg_zdm_level(cfg_zdm_level),
      .cfg_dec_sum(cfg_dec_sum),
      .cfg_stop_req(cfg_stop_req),
      .cfg_run_req(cfg_run_req),
      .cfg_activate(cfg_activate),
      .cfg_chg_remap(cfg_chg_remap),
      .cfg_chg_zdm(cfg_chg_zdm),
      .cfg_chg_mask(cfg_chg_mask),
      .cfg_chg_dec(cfg_chg_dec),
      .cfg_beams_old(cfg_beams_old),
      .cfg_pass_en_old(cfg_pass_en_old),
      .ing_boundary(ing_boundary),
      .remap_rd_en(remap_rd_en),
      .remap_rd_addr(remap_rd_addr),
      .remap_rd_data(remap_rd_data),
      .mask_rd_en(mask_rd_en),
      .mask_rd_beam(mask_rd_beam),
      .mask_rd_addr(mask_rd_addr),
      .mask_rd_data(mask_rd_data),
      .ev_dropped(ev_dropped),
      .ev_short(ev_short),
      .ev_long(ev_long),
      .ev_bad_beam(ev_bad_beam),
      .ev_missing(ev_missing),
      .ing_frame(ing_frame),
      .ing_valid(ing_valid),
      .ing_ready(ing_ready),
      .ing_beam(ing_beam),
      .ing_sample(ing_sample),
      .ing_beat(ing_beat),
      .ing_last(ing_last),
      .ing_rows(ing_rows),
      .ing_live(ing_live),
      .ing_start(ing_start),
      .ing_start_cfg(ing_start_cfg),
      .ing_close(ing_close),
      .ing_close_pass(ing_close_pass),
      .ing_snr_thr(ing_snr_thr),
      .ing_pass_en(ing_pass_en),
      .ing_dec_sum(ing_dec_sum),
      .ing_live_count(ing_live_count),
      .ing_idle(ing_idle)
  );

  // MODEL TYPES
  class Spectrum;
    int user;
    int beats;  // beats sent
    bit tlast;  // TLAST on the last beat sent
    bit dropped;
    bit walked;  // a slot a run walks past, with no spectrum of its own
    byte unsigned data[CH];
  endclass

  class Expect;
    bit close;
    int close_pass;
    int beam;
    longint sample;
    int start;
    int start_cfg;
    int rows[ROWS];
    bit live[ROWS];
    int live_count;
    int snr;
    int pass_en;
    int dec;
  endclass

  // MODEL CONFIGURATION, ACTIVE AND SHADOW
  int remap_act[CH];
  int remap_sh[CH];
  bit mask_act[MAX_BEAMS][CH];
  bit mask_sh[MAX_BEAMS][CH];
  int zdm_act, level_act, dec_act, beams_act, pass_act, snr_act;
  int zdm_sh, level_sh, dec_sh, beams_sh, pass_sh, snr_sh;
  bit written_remap, written_ctrl;
  bit chg_forced = 0;  // change flags driven by the testbench
  logic [PASSES-1:1] chg_dec_forced = '0;
  bit written_mask[MAX_BEAMS];
  bit model_pending;
  bit model_running;

  // MODEL FRAMING
  bit open_frame;
  bit draining;
  int next_beam;
  longint frame;
  int start_bits[MAX_BEAMS];
  int start_kind[MAX_BEAMS];  // passes with a pending start of type start
  int n_short, n_long, n_bad, n_missing, n_dropped;
  int arrival_drops = 0;  // spectra that find no slot or no room as they arrive

  Expect exp_q[$];
  Spectrum send_q[$];
  bit sending = 0;
  int errors = 0;
  int cycle = 0;
  int watchdog = 3000000;
  int ready_pct = 100;
  int gap_pct = 0;
  bit line_rate = 0;  // next spectrum on the cycle after the last beat
  int spectra_out = 0;
  int cfg_starts_out = 0;  // spectra with a start of type configuration
  int mixed_starts_out = 0;  // and of type start in another pass
  int closes_out = 0;
  int pass_closes_out = 0;  // closes of some passes only
  string mode;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog) begin
      $fatal(1, "watchdog: %0d cycles, %0d outputs pending", cycle, exp_q.size());
    end
  end

  task automatic fail(input string what);
    errors++;
    $error("%s (cycle %0d)", what, cycle);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ROWS OF ONE SPECTRUM
  function automatic void form_rows(Expect e, int beam, Spectrum s);
    bit use_ch[CH];
    int x[CH];
    int n;
    int sum;
    int high;
    int low;
    bit up;
    for (int r = 0; r < ROWS; r++) begin
      e.rows[r] = 0;
      e.live[r] = 0;
    end
    n   = 0;
    sum = 0;
    for (int c = 0; c < CH; c++) begin
      x[c] = (s == null) ? 0 : s.data[c];
      if (s != null && c >= 16 * s.beats) x[c] = 0;
      if (!mask_act[beam][c]) begin
        n++;
        sum += x[c];
      end
    end
    if (zdm_act && n > 0 && s != null) begin
      longint recip;
      longint mean;
      recip = ((64'd1 << 25) + n) / (2 * n);
      mean  = (sum * recip + (64'd1 << 23)) >> 24;
      for (int c = 0; c < CH; c++) begin
        if (!mask_act[beam][c]) begin
          int v;
          v = x[c] - int'(mean) + level_act;
          x[c] = v < 0 ? 0 : v > 255 ? 255 : v;
        end
      end
    end
    up   = remap_act[0] <= remap_act[CH-1];
    high = remap_act[0];
    low  = remap_act[0];
    for (int c = 0; c < CH; c++) begin
      bit broken;
      broken = up ? remap_act[c] < high : remap_act[c] > low;
      if (remap_act[c] > high) high = remap_act[c];
      if (remap_act[c] < low) low = remap_act[c];
      if (!mask_act[beam][c] && !broken) begin
        e.rows[remap_act[c]] += x[c];
        e.live[remap_act[c]] = 1;
      end
    end
    e.live_count = 0;
    for (int r = 0; r < ROWS; r++) begin
      if (e.rows[r] > 1023) e.rows[r] = 1023;
      if (e.live[r]) e.live_count++;
    end
  endfunction

  function automatic void expect_spectrum(int beam, Spectrum s);
    Expect e;
    e = new();
    e.close = 0;
    e.beam = beam;
    e.sample = frame;
    e.start = start_bits[beam];
    e.start_cfg = start_bits[beam] & ~start_kind[beam];
    start_bits[beam] = 0;
    start_kind[beam] = 0;
    e.snr = snr_act;
    e.pass_en = pass_act;
    e.dec = dec_act;
    form_rows(e, beam, s);
    exp_q.push_back(e);
  endfunction

  function automatic void expect_close(int beam, int passes);
    Expect e;
    e = new();
    e.close = 1;
    e.beam = beam;
    e.close_pass = passes;
    exp_q.push_back(e);
  endfunction

  function automatic void dead_fill(int upto);
    while (next_beam < upto) begin
      n_missing++;
      expect_spectrum(next_beam, null);
      next_beam++;
    end
  endfunction

  function automatic void model_activate(bit at_boundary);
    int beams_old;
    int pass_old;
    int dec_written;
    int dec_change;
    bit rows_by_ctrl;
    beams_old  = beams_act;
    pass_old   = pass_act;
    remap_act  = remap_sh;
    mask_act   = mask_sh;
    // A CTRL write marks every DEC_SUMq written and the rows of every beam changed. With
    // chg_forced set, the testbench drives the change flags of ingest itself instead.
    dec_written = written_ctrl ? ALL_PASSES & ~1 : 0;
    rows_by_ctrl = written_ctrl;
    if (chg_forced) begin
      dec_written  = int'(chg_dec_forced) << 1;
      rows_by_ctrl = 0;
    end
    // pass p is decimated from pass p - 1, so it changes with the decimation of any pass q <= p
    dec_change = 0;
    for (int p = 1; p < PASSES; p++) begin
      for (int q = 1; q <= p; q++) begin
        if (dec_written[q]) dec_change |= 1 << p;
      end
    end
    zdm_act = zdm_sh;
    level_act = level_sh;
    dec_act = dec_sh;
    beams_act = beams_sh;
    pass_act = pass_sh;
    snr_act = snr_sh;
    model_pending = 0;
    if (at_boundary) begin
      for (int b = 0; b < MAX_BEAMS; b++) begin
        if (b >= beams_old && b < beams_act) begin
          start_bits[b] = ALL_PASSES;
          start_kind[b] = ALL_PASSES;
        end
        if (written_remap || rows_by_ctrl || written_mask[b]) start_bits[b] = ALL_PASSES;
        start_bits[b] |= (pass_act & ~pass_old) | dec_change;
        start_kind[b] |= pass_act & ~pass_old;
      end
      for (int b = 0; b < MAX_BEAMS; b++) begin
        if (b >= beams_act && b < beams_old) expect_close(b, ALL_PASSES);
        else if (b < beams_act && b < beams_old && (pass_old & ~pass_act) != 0)
          expect_close(b, pass_old & ~pass_act);
      end
    end
    written_remap = 0;
    written_ctrl  = 0;
    for (int b = 0; b < MAX_BEAMS; b++) written_mask[b] = 0;
  endfunction

  // MODEL FEED IN ARRIVAL ORDER
  function automatic void model_feed(Spectrum s);
    bit is_long;
    is_long = s.beats > 48 || (s.beats == 48 && !s.tlast);
    if (draining) begin
      draining = !s.tlast;
      return;
    end
    if (s.beats == 48 && !s.tlast) draining = 1;
    if (!model_running) return;
    if (s.beats < 48) n_short++;
    if (is_long) n_long++;
    if (s.beats > 48) s.beats = 48;

    // drops and walked slots counted as they arrive, bad beams as they are processed
    if (s.walked) n_missing++;
    else if (s.dropped) n_dropped++;
    if (s.user >= beams_act) begin
      if (!s.dropped) n_bad++;
      return;
    end
    if (!open_frame || s.user < next_beam) begin
      if (open_frame) dead_fill(beams_act);
      frame = open_frame ? frame + 1 : 0;
      open_frame = 1;
      next_beam = 0;
      if (frame % 1024 == 0 && model_pending) model_activate(1);
      if (s.user >= beams_act) begin
        if (!s.dropped) n_bad++;
        return;
      end
    end
    dead_fill(s.user);
    if (s.dropped) begin
      expect_spectrum(s.user, null);
    end else begin
      expect_spectrum(s.user, s);
    end
    next_beam = s.user + 1;
  endfunction

  // MODEL OF A RUN OF DROPPED SPECTRA
  // Once the order is full, a spectrum of beam x below BEAMS extends the run to x, slot by slot,
  // up to the top beam BEAMS - 1 and on from beam 0. Every slot the run passes is processed as a
  // dropped spectrum of that beam, and one with no spectrum of its own counts as missing. With
  // run_lazy set, the slots wait in run_backlog and are fed as the output drains, to keep the
  // expected queue short.
  localparam int RUN_LIMIT = 65536;
  localparam int WALKED = 256;  // backlog flag of a walked slot
  int run_last;
  int run_top;
  int run_beams;  // BEAMS active in ingest as the run grows
  int run_slots;
  int run_extra_slots;  // slots passed that no spectrum of the run filled
  int run_no_place;
  bit run_lazy = 0;
  int run_backlog[$];
  int fill_sent;  // spectra sent in beam order before the run began

  function automatic void feed_dropped(int beam, bit walked);
    Spectrum d;
    if (run_lazy) begin
      run_backlog.push_back(walked ? beam + WALKED : beam);
      return;
    end
    d = new_spectrum(beam, 48, 1, 0);
    d.dropped = 1;
    d.walked = walked;
    model_feed(d);
  endfunction

  // Dead slots carry no data, so the spectra fed here draw no random numbers.
  task automatic feed_backlog(int ahead);
    while (run_backlog.size() != 0) begin
      while (run_backlog.size() != 0 && exp_q.size() < ahead) begin
        Spectrum d;
        int slot;
        slot = run_backlog.pop_front();
        d = new();
        d.user = slot % WALKED;
        d.walked = slot >= WALKED;
        d.beats = 48;
        d.tlast = 1;
        d.dropped = 1;
        model_feed(d);
      end
      @(negedge clk);
    end
  endtask

  function automatic void model_run_start(int beam);
    run_last = beam;
    run_top = beams_act - 1;
    run_beams = beams_act;
    run_slots = 1;
  endfunction

  function automatic void model_run_feed(Spectrum s);
    int step;
    if (s.user < MAX_BEAMS) arrival_drops++;
    if (s.user >= MAX_BEAMS) begin
      n_bad++;
      return;
    end
    step = s.user > run_last ? s.user - run_last : run_top - run_last + s.user + 1;
    if (s.user >= run_beams || s.user > run_top || run_slots + step > RUN_LIMIT) begin
      n_dropped++;
      run_no_place++;
      return;
    end
    run_slots += step;
    run_extra_slots += step - 1;
    for (int i = 1; i <= step; i++) feed_dropped((run_last + i) % (run_top + 1), i < step);
    run_last = s.user;
  endfunction

  // APB
  task automatic apb(input bit write, input [15:0] addr, input [31:0] wdata, output [31:0] rdata,
                     output bit err);
    int waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (pready !== 1'b1) begin
      @(negedge clk);
      if (++waits > 10000) $fatal(1, "PREADY never came for %h", addr);
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input [15:0] addr, input [31:0] data);
    bit [31:0] unused;
    bit err;
    apb(1'b1, addr, data, unused, err);
    if (err) fail($sformatf("write %h = %h refused", addr, data));
  endtask

  task automatic rd(input [15:0] addr, output [31:0] data);
    bit err;
    apb(1'b0, addr, 32'h0, data, err);
    if (err) fail($sformatf("read %h refused", addr));
  endtask

  task automatic set_remap(int c, int row);
    remap_sh[c]   = row;
    written_remap = 1;
    wr(16'(`IZS_REG_REMAP_BASE + 4 * c), row);
  endtask

  task automatic set_mask_word(int beam, int w, bit [31:0] bits);
    for (int i = 0; i < 32; i++) mask_sh[beam][32*w+i] = bits[i];
    written_mask[beam] = 1;
    wr(16'(`IZS_REG_MASK_BASE + 4 * (24 * beam + w)), bits);
  endtask

  task automatic set_ctrl(int zdm, int level, int dec);
    zdm_sh = zdm;
    level_sh = level;
    dec_sh = dec;
    written_ctrl = 1;
    wr(`IZS_REG_CTRL, (dec << 17) | (level << 8) | zdm);
  endtask

  task automatic set_scalars(int beams, int pass_en, int snr);
    beams_sh = beams;
    pass_sh  = pass_en;
    snr_sh   = snr;
    wr(`IZS_REG_BEAMS, beams);
    wr(`IZS_REG_PASS_EN, pass_en);
    wr(`IZS_REG_SNR_THR, snr);
  endtask

  task automatic commit();
    bit [31:0] status;
    wr(`IZS_REG_CMD, `IZS_CMD_COMMIT);
    if (model_running) begin
      model_pending = 1;
    end else begin
      model_activate(0);
      do rd(`IZS_REG_STATUS, status); while (status[2]);
    end
  endtask

  task automatic run();
    wr(`IZS_REG_CMD, `IZS_CMD_RUN);
    model_running = 1;
    open_frame = 0;
    next_beam = 0;
    frame = 0;
    for (int b = 0; b < MAX_BEAMS; b++) begin
      start_bits[b] = ALL_PASSES;
      start_kind[b] = ALL_PASSES;
    end
  endtask

  task automatic wait_outputs();
    while (send_q.size() != 0 || sending || exp_q.size() != 0) @(negedge clk);
  endtask

  // Emulates the drained report of the scheduler once the closes are out.
  task automatic stop();
    bit [31:0] status;
    wait_outputs();
    wr(`IZS_REG_CMD, `IZS_CMD_STOP);
    if (open_frame) dead_fill(beams_act);
    for (int b = 0; b < beams_act; b++) expect_close(b, ALL_PASSES);
    model_running = 0;
    wait_outputs();
    @(negedge clk);
    pulse_stopped();
    rd(`IZS_REG_STATUS, status);
    if (status[0]) fail("still RUNNING after the stop");
    if (!ing_idle) fail("ingest not idle after the stop");
  endtask

  // TABLE PATTERNS
  // Rows climb in steps of 0 to 3, so up to four channels share a row at the low end.
  task automatic make_remap(bit up, int broken_entries, int max_run);
    int row;
    int run_len;
    int t[CH];
    row = $urandom_range(20);
    run_len = 1;
    for (int c = 0; c < CH; c++) begin
      t[c] = row;
      if (c < 256) begin
        if (run_len < max_run && $urandom_range(99) < 70) begin
          run_len++;
        end else begin
          row++;
          run_len = 1;
        end
      end else if (c < 512) begin
        row += 1;
      end else begin
        row += $urandom_range(1, 2);
      end
      if (row > 1023) row = 1023;
    end
    for (int i = 0; i < broken_entries; i++) begin
      t[$urandom_range(1, CH-2)] = $urandom_range(1023);
    end
    for (int c = 0; c < CH; c++) begin
      set_remap(c, up ? t[c] : t[CH-1-c]);
    end
  endtask

  task automatic make_random_remap();
    for (int c = 0; c < CH; c++) set_remap(c, $urandom_range(1023));
  endtask

  task automatic make_masks(int beams, int dead_pct, int all_dead_beam);
    for (int b = 0; b < beams; b++) begin
      for (int w = 0; w < 24; w++) begin
        bit [31:0] bits;
        for (int i = 0; i < 32; i++) bits[i] = $urandom_range(99) < dead_pct;
        if (b == all_dead_beam) bits = 32'hFFFF_FFFF;
        set_mask_word(b, w, bits);
      end
    end
  endtask

  // SPECTRUM GENERATION
  function automatic Spectrum new_spectrum(int user, int beats, bit tlast, int base);
    Spectrum s;
    s = new();
    s.user = user;
    s.beats = beats;
    s.tlast = tlast;
    s.dropped = 0;
    s.walked = 0;
    for (int c = 0; c < CH; c++) begin
      int v;
      v = base + $urandom_range(120) - 60;
      s.data[c] = v < 0 ? 0 : v > 255 ? 255 : v;
    end
    return s;
  endfunction

  task automatic send(Spectrum s);
    Spectrum copy;
    copy = new s;
    if (s.dropped) arrival_drops++;
    send_q.push_back(s);
    model_feed(copy);
  endtask

  task automatic send_beams(int first, int last);
    for (int b = first; b <= last; b++) send(new_spectrum(b, 48, 1, $urandom_range(40, 200)));
  endtask

  task automatic send_frame(int beams, int skip_pct);
    for (int b = 0; b < beams; b++) begin
      if ($urandom_range(99) >= skip_pct) send(new_spectrum(b, 48, 1, $urandom_range(40, 200)));
    end
  endtask

  // Holds the generator until the backlog is small, so the spectrum FIFO never fills.
  task automatic throttle(int limit);
    while (exp_q.size() > limit || send_q.size() > limit) @(negedge clk);
  endtask

  // STREAM DRIVER

  initial begin
    Spectrum s;
    forever begin
      if (!line_rate || send_q.size() == 0) @(negedge clk);
      s_valid = 1'b0;
      s_last  = 1'b0;
      if (send_q.size() != 0 && rst_n) begin
        s = send_q.pop_front();
        sending = 1;
        for (int beat = 0; beat < s.beats && rst_n; beat++) begin
          while ($urandom_range(
              99
          ) < gap_pct) begin
            s_valid = 1'b0;
            @(negedge clk);
          end
          s_valid = 1'b1;
          s_user  = 8'(s.user);
          s_last  = s.tlast && beat == s.beats - 1;
          for (int i = 0; i < 16; i++) begin
            s_data[8*i+:8] = (16 * beat + i < CH) ? s.data[16*beat+i] : 8'($urandom);
          end
          @(negedge clk);
        end
        s_valid = 1'b0;
        s_last  = 1'b0;
        sending = 0;
      end
    end
  end

  // BEATS OF THE SPECTRUM IN FLIGHT
  int beats_in = 0;
  int arrival_cycles[$];  // first beats at line rate

  always @(posedge clk) begin
    if (!rst_n) beats_in <= 0;
    else if (s_valid && s_ready) beats_in <= s_last ? 0 : beats_in + 1;
    if (rst_n && line_rate && s_valid && s_ready && beats_in == 0) arrival_cycles.push_back(cycle);
  end

  // ROW STREAM MONITOR
  // With loose set, beats are counted and not compared, for a STOP whose fills depend on how far
  // processing has come.
  int hold_ready = 0;
  bit loose = 0;
  int loose_beats = 0;
  int loose_closes = 0;

  initial begin
    Expect e;
    forever begin
      @(negedge clk);
      ing_ready = hold_ready == 0 && $urandom_range(99) < ready_pct;
      if (rst_n && ing_valid && ing_ready && loose) begin
        loose_beats++;
        if (ing_close) loose_closes++;
      end else if (rst_n && ing_valid && ing_ready) begin
        if (exp_q.size() == 0) begin
          fail($sformatf(
               "unexpected beat: beam %0d beat %0d close %b", ing_beam, ing_beat, ing_close));
        end else begin
          e = exp_q[0];
          if (e.close) begin
            if (!ing_close || ing_beam != e.beam || ing_close_pass != e.close_pass) begin
              fail($sformatf(
                   "expected close of beam %0d passes %h, got close %b beam %0d %h",
                   e.beam,
                   e.close_pass,
                   ing_close,
                   ing_beam,
                   ing_close_pass
                   ));
            end
            void'(exp_q.pop_front());
            closes_out++;
            if (e.close_pass != ALL_PASSES) pass_closes_out++;
          end else begin
            if (ing_close || ing_beam != e.beam || ing_sample != e.sample ||
                ing_start != e.start || ing_start_cfg != e.start_cfg ||
                ing_live_count != e.live_count ||
                ing_snr_thr != e.snr || ing_pass_en != e.pass_en || ing_dec_sum != e.dec) begin
              fail($sformatf(
                   "spectrum fields: close %b beam %0d/%0d sample %0d/%0d start %h/%h cfg %h/%h live %0d/%0d pass_en %h/%h dec %h/%h",
                   ing_close,
                   ing_beam,
                   e.beam,
                   ing_sample,
                   e.sample,
                   ing_start,
                   e.start,
                   ing_start_cfg,
                   e.start_cfg,
                   ing_live_count,
                   e.live_count,
                   ing_pass_en,
                   e.pass_en,
                   ing_dec_sum,
                   e.dec
                   ));
            end
            for (int i = 0; i < 8; i++) begin
              int r;
              r = 8 * ing_beat + i;
              if (ing_rows[10*i+:10] != e.rows[r] || ing_live[i] != e.live[r]) begin
                fail($sformatf(
                     "beam %0d sample %0d row %0d: %0d live %b, expected %0d live %b",
                     e.beam,
                     e.sample,
                     r,
                     ing_rows[10*i+:10],
                     ing_live[i],
                     e.rows[r],
                     e.live[r]
                     ));
              end
            end
            if (ing_beat == 127) begin
              void'(exp_q.pop_front());
              spectra_out++;
              if (e.start_cfg != 0) cfg_starts_out++;
              if (e.start_cfg != 0 && e.start != e.start_cfg) mixed_starts_out++;
            end
          end
        end
      end
    end
  end

  // IDLE STATUS
  // Idle must stay low while an expected output is not out yet and the driver has sent all it
  // holds. The registered status may trail the first beat of a spectrum by a cycle.
  int idle_early = 0;

  always @(negedge clk) begin
    if (rst_n && ing_idle && exp_q.size() != 0 && send_q.size() == 0 && !sending) begin
      idle_early++;
      if (idle_early == 4) fail($sformatf("idle with %0d outputs pending", exp_q.size()));
    end else begin
      idle_early = 0;
    end
  end

  // From the cycle after a STOP request until its fills and closes are out, idle stays low.
  int stop_age = -1;

  always @(negedge clk) begin
    if (!rst_n) begin
      stop_age = -1;
    end else if (cfg_stop_req) begin
      stop_age = 0;
    end else if (stop_age >= 0) begin
      stop_age++;
      if (ing_idle && exp_q.size() != 0) fail("idle before the STOP fills and closes are out");
      if (exp_q.size() == 0 && stop_age > 2) stop_age = -1;
    end
  end

  // DROPS AT ARRIVAL
  int arrival_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && dut.arrival_drop_reg) arrival_pulses <= arrival_pulses + 1;
  end

  task automatic check_arrival_drops();
    repeat (4) @(negedge clk);
    if (arrival_pulses != arrival_drops)
      fail($sformatf("%0d drop pulses at arrival, expected %0d", arrival_pulses, arrival_drops));
  endtask

  // COUNTERS
  task automatic check_counter(int index, string name, int expected, string when);
    bit [31:0] value;
    rd(16'(`IZS_REG_CNT_BASE + 4 * index), value);
    if (value != expected) fail($sformatf("%s %0d%s, expected %0d", name, value, when, expected));
  endtask

  task automatic check_counters();
    check_counter(`IZS_CNT_SHORT, "CNT_SHORT", n_short, "");
    check_counter(`IZS_CNT_LONG, "CNT_LONG", n_long, "");
    check_counter(`IZS_CNT_BAD_BEAM, "CNT_BAD_BEAM", n_bad, "");
    check_counter(`IZS_CNT_MISSING, "CNT_MISSING", n_missing, "");
    check_counter(`IZS_CNT_DROPPED, "CNT_DROPPED", n_dropped, "");
  endtask

  function automatic void clear_counts();
    n_short = 0;
    n_long = 0;
    n_bad = 0;
    n_missing = 0;
    n_dropped = 0;
  endfunction

  // The fills of a STOP with a run waiting depend on how far processing had come, so the
  // counters restart after it.
  task automatic clear_counters();
    for (int c = 0; c < `IZS_COUNTERS; c++) wr(16'(`IZS_REG_CNT_BASE + 4 * c), 32'h0);
    clear_counts();
  endtask

  // SCENARIO STEPS
  task automatic wait_sent();
    while (send_q.size() != 0 || sending) @(negedge clk);
  endtask

  task automatic pulse_stopped();
    ev_stopped = 1'b1;
    @(negedge clk);
    ev_stopped = 1'b0;
  endtask

  task automatic send_frames(int beams, int count, int skip_pct, int limit);
    for (int f = 0; f < count; f++) begin
      send_frame(beams, skip_pct);
      throttle(limit);
    end
  endtask

  task automatic check_frame_and_counters();
    check_frame_count(frame + 1);
    check_counters();
  endtask

  task automatic frames_then_stop(int beams, int count);
    send_frames(beams, count, 0, 8);
    stop();
    check_frame_and_counters();
  endtask

  // Tables, CTRL and scalars of the run scenarios, then COMMIT and RUN.
  task automatic start_run(int beams, int pass_en, int zdm);
    make_remap(1, 0, 2);
    make_masks(beams, 5, -1);
    set_ctrl(zdm, 128, 0);
    set_scalars(beams, pass_en, 16'h0800);
    commit();
    run();
  endtask

  task automatic check_run_held(int settle);
    wait_sent();
    repeat (settle) @(negedge clk);
    if (!dut.run_valid_reg) fail("the run entered the order with the row stream held");
  endtask

  task automatic release_rows();
    hold_ready = 0;
    wait_outputs();
    check_frame_and_counters();
  endtask

  // Beam of a spectrum sent into a waiting run, by percentile: the beam after the run's last, one
  // two to skip_max + 2 beams after it, any beam below beams, one from beams to MAX_BEAMS - 1, or
  // one at or above MAX_BEAMS.
  function automatic int run_arrival(int beams, int next_pct, int skip_pct, int any_pct,
                                     int high_pct, int skip_max);
    int kind;
    kind = $urandom_range(99);
    if (kind < next_pct) return (run_last + 1) % beams;
    if (kind < skip_pct) return (run_last + 2 + $urandom_range(skip_max)) % beams;
    if (kind < any_pct) return $urandom_range(beams - 1);
    if (kind < high_pct) return $urandom_range(beams, MAX_BEAMS - 1);
    return $urandom_range(MAX_BEAMS, 255);
  endfunction

  // SCENARIOS
  task automatic scenario_rows();
    // rising remap, masks, zero-DM
    make_remap(1, 0, 4);
    make_masks(4, 15, 3);
    set_ctrl(1, $urandom_range(60, 200), 0);
    set_scalars(4, 6'b101011, 16'h0900);
    commit();
    run();
    send_frames(4, 10, 0, 12);
    stop();
    // falling remap with entries off the direction, more than four channels per row
    make_remap(0, 12, 7);
    make_masks(4, 30, -1);
    set_ctrl($urandom_range(1), $urandom_range(255), 5'b10101);
    commit();
    run();
    send_frames(4, 10, 0, 12);
    stop();
    // random table, mostly broken entries
    make_random_remap();
    set_ctrl(0, 128, 0);
    commit();
    run();
    send_frames(4, 4, 0, 12);
    stop();
  endtask

  task automatic scenario_framing();
    make_remap(1, 3, 3);
    make_masks(6, 10, -1);
    set_ctrl(1, 128, 0);
    set_scalars(6, 4'b0001, 16'h0800);
    commit();
    run();
    for (int f = 0; f < 14; f++) begin
      for (int b = 0; b < 6; b++) begin
        int kind;
        kind = $urandom_range(99);
        if (kind < 15) begin
          // missing beam
        end else if (kind < 25) begin
          send(new_spectrum(b, $urandom_range(1, 47), 1, 120));
        end else if (kind < 33) begin
          send(new_spectrum(b, $urandom_range(49, 60), 1, 120));
        end else if (kind < 36) begin
          send(new_spectrum(b, 48, 0, 120));
          send(new_spectrum(b, 5, 1, 120));
        end else begin
          send(new_spectrum(b, 48, 1, 120));
        end
        if ($urandom_range(99) < 10) send(new_spectrum($urandom_range(6, 255), 48, 1, 50));
      end
      throttle(10);
    end
    // stop in the middle of a frame
    send(new_spectrum(0, 48, 1, 90));
    send(new_spectrum(2, 48, 1, 90));
    stop();
    check_counters();
    // spectra while stopped are discarded and not counted
    send(new_spectrum(0, 10, 1, 90));
    send(new_spectrum(9, 48, 1, 90));
    repeat (400) @(negedge clk);
    if (exp_q.size() != 0) fail("output while stopped");
    check_counters();
  endtask

  task automatic scenario_drop();
    start_run(8, 4'b0001, 0);
    hold_ready = 1;
    for (int i = 0; i < SLOTS + 8; i++) begin
      Spectrum s;
      s = new_spectrum(i % 8, 48, 1, 100);
      s.dropped = i >= SLOTS;
      send(s);
    end
    wait_sent();
    repeat (200) @(negedge clk);
    check_arrival_drops();
    hold_ready = 0;
    stop();
    check_counters();
  endtask

  // Frame 0 comes at t0 and frame k within the k-th interval of 31,457 cycles after it, all at
  // line rate. Frame 1 ends with its interval and frame 2 begins with the next, the longest burst
  // the arrival rule allows, and frame 3 begins its interval. At 52% the consumer takes a
  // spectrum in about 245 cycles, so 64 beams are worked in about half a sample time and the
  // backlog passes one frame. Nothing may drop. Then, with the consumer stalled, one spectrum more
  // than the FIFO holds arrives, and that one alone is dropped.
  localparam int INTERVAL = 31457;
  localparam int FRAME_CYCLES = MAX_BEAMS * 48;

  task automatic send_frame_at(int at);
    while (cycle < at) @(negedge clk);
    send_frame(MAX_BEAMS, 0);
  endtask

  task automatic scenario_two_frames();
    int t0;
    int first[4];
    int peak;
    start_run(MAX_BEAMS, ALL_PASSES, 0);
    ready_pct = 52;
    line_rate = 1;
    arrival_cycles.delete();

    // the burst
    send_frame(MAX_BEAMS, 0);
    while (arrival_cycles.size() == 0) @(negedge clk);
    t0 = arrival_cycles[0];
    send_frame_at(t0 + 2 * INTERVAL - FRAME_CYCLES - 1);
    send_frame_at(t0 + 2 * INTERVAL);
    peak = 0;
    while (arrival_cycles.size() < 3 * MAX_BEAMS || sending) begin
      @(negedge clk);
      if (arrival_cycles.size() - spectra_out > peak) peak = arrival_cycles.size() - spectra_out;
    end
    send_frame_at(t0 + 3 * INTERVAL);
    wait_outputs();

    // arrival times against the rule
    for (int f = 0; f < 4; f++) begin
      first[f] = arrival_cycles[f*MAX_BEAMS] - t0;
      if (arrival_cycles[(f+1)*MAX_BEAMS-1] - t0 - first[f] != FRAME_CYCLES - 48)
        fail($sformatf("frame %0d not at line rate", f));
      if (f > 0 && (first[f] < f * INTERVAL || first[f] + FRAME_CYCLES > (f + 1) * INTERVAL))
        fail($sformatf("frame %0d from t0 + %0d, outside its interval", f, first[f]));
    end
    $display("frames from t0 + %0d, %0d, %0d and %0d, up to %0d spectra waiting", first[0],
             first[1], first[2], first[3], peak);
    if (first[2] - first[1] - FRAME_CYCLES > 4)
      fail($sformatf(
           "frame 2 came %0d cycles after frame 1 ended", first[2] - first[1] - FRAME_CYCLES));
    if (peak <= MAX_BEAMS)
      fail($sformatf("%0d spectra waiting at most, not more than a frame", peak));
    check_arrival_drops();
    check_counters();
    check_irq(0, 0);

    // one spectrum more than the FIFO holds, the last of them dropped
    hold_ready = 1;
    for (int i = 0; i <= SLOTS; i++) begin
      Spectrum s;
      s = new_spectrum(i % MAX_BEAMS, 48, 1, $urandom_range(40, 200));
      s.dropped = i == SLOTS;
      send(s);
    end
    wait_sent();
    repeat (200) @(negedge clk);
    check_arrival_drops();
    check_counters();
    if (n_dropped != 1) fail($sformatf("model counts %0d dropped, expected 1", n_dropped));
    check_irq(1, 0);
    release_rows();
    send_beams(1, MAX_BEAMS - 1);
    stop();
    check_frame_and_counters();
  endtask

  // Row stream held back until the descriptor order is full. Spectra in beam order fill the
  // buffer, then the order, then start a run. While the run waits, skipped beams, beams out of
  // order, beams above the run's top and beams above MAX_BEAMS arrive.
  task automatic scenario_queue_full();
    localparam int BEAMS = 8;
    int sent;
    int after_run;
    int beam;
    start_run(BEAMS, 4'b0011, 1);
    hold_ready = 1;

    // in beam order until a run has wrapped
    sent = 0;
    after_run = 0;
    while (after_run < 2 * BEAMS) begin
      Spectrum s;
      s = new_spectrum(sent % BEAMS, 48, 1, $urandom_range(40, 200));
      s.dropped = sent >= SLOTS;
      send(s);
      wait_sent();
      @(negedge clk);
      if (dut.run_valid_reg) after_run++;
      sent++;
      if (sent > 6 * MAX_BEAMS) $fatal(1, "no run after %0d spectra", sent);
    end
    if (sent - after_run <= 2 * MAX_BEAMS) fail($sformatf("run began after %0d spectra", sent - after_run));
    model_run_start((sent - 1) % BEAMS);
    run_slots = after_run;

    // irregular arrivals into the run
    for (int i = 0; i < 80; i++) begin
      beam = run_arrival(BEAMS, 55, 70, 82, 90, 1);
      send_into_run(beam);
    end
    check_run_held(20);
    if (run_extra_slots == 0 || run_no_place == 0) fail("no skipped slot or no spectrum without a place");
    check_arrival_drops();
    $display("run began after %0d spectra, %0d skipped slots, %0d without a place, %0d dropped",
             sent - after_run, run_extra_slots, run_no_place, n_dropped);

    // release, then frames in order again
    release_rows();
    frames_then_stop(BEAMS, 3);

    // STOP with the order full and a long run queued. Everything queued is discarded, and a run
    // is dropped whole rather than slot by slot. The buffer holds the first SLOTS spectra, and
    // every later one is counted as dropped when it arrives.
    run();
    hold_ready = 1;
    for (int i = 0; i < 3 * MAX_BEAMS + 400; i++) send_q.push_back(new_spectrum(i % BEAMS, 48, 1, 90));
    n_dropped += 3 * MAX_BEAMS + 400 - SLOTS;
    wait_sent();
    if (!dut.run_valid_reg) fail("no run before the STOP");
    loose = 1;
    hold_ready = 0;
    while (dut.run_valid_reg) @(negedge clk);
    hold_ready = 1;
    loose_beats = 0;
    loose_closes = 0;
    wr(`IZS_REG_CMD, `IZS_CMD_STOP);
    model_running = 0;
    hold_ready = 0;
    while (loose_closes < BEAMS) @(negedge clk);
    begin
      int wait_cycles;
      wait_cycles = 0;
      while (!ing_idle) begin
        @(negedge clk);
        if (++wait_cycles > 4 * MAX_BEAMS) begin
          fail($sformatf("not idle %0d cycles after the STOP closes", wait_cycles));
          break;
        end
      end
      $display("idle %0d cycles after the STOP closes, %0d beats while stopping", wait_cycles,
               loose_beats);
    end
    repeat (200) @(negedge clk);
    if (loose_closes != BEAMS) fail($sformatf("%0d closes at the STOP", loose_closes));
    if (loose_beats > BEAMS * `IZS_ROW_BEATS + BEAMS) fail($sformatf("%0d beats at the STOP", loose_beats));
    check_counter(`IZS_CNT_DROPPED, "CNT_DROPPED", n_dropped, " after the STOP");
    pulse_stopped();
    loose = 0;

    clear_counters();
    run();
    frames_then_stop(BEAMS, 3);
  endtask

  // A run grown to its limit of 65,536 slots with the row stream held. Spectra of the top beam
  // add a frame each. Near the limit a spectrum that needs more slots than are left is refused,
  // smaller steps bring the run to exactly the limit, and a spectrum of one slot and one of a
  // frame then find it full. The refused ones are counted with no place. The run is then
  // replayed slot by slot and normal frames follow.
  task automatic scenario_run_limit();
    int sent;
    int left;
    int refused;
    start_run(MAX_BEAMS, 4'b0001, 0);
    hold_ready = 1;

    // in beam order until a run begins
    fill_until_run(MAX_BEAMS, -1, -1);
    sent = fill_sent;
    run_lazy = 1;

    // up to the top beam, then a frame per spectrum
    if (run_last != MAX_BEAMS - 1) send_into_run(MAX_BEAMS - 1);
    while (RUN_LIMIT - run_slots >= MAX_BEAMS) send_into_run(MAX_BEAMS - 1);
    left = RUN_LIMIT - run_slots;
    refused = left > 0;
    if (left > 0) send_into_run(MAX_BEAMS - 1);
    if (left == 1) begin
      send_into_run(0);
    end else if (left > 1) begin
      send_into_run(left - 2);
      send_into_run(left - 1);
    end
    if (run_slots != RUN_LIMIT || run_no_place != refused)
      fail($sformatf("model run of %0d slots, %0d without a place", run_slots, run_no_place));

    // full
    send_into_run((run_last + 1) % MAX_BEAMS);
    send_into_run(MAX_BEAMS - 1);
    if (run_no_place != refused + 2)
      fail($sformatf("%0d spectra without a place, expected %0d", run_no_place, refused + 2));
    check_run_held(20);
    if (dut.run_count_reg != 16'hFFFF)
      fail($sformatf("run of %0d slots, expected %0d", dut.run_count_reg + 1, RUN_LIMIT));
    check_arrival_drops();
    $display("run began after %0d spectra and holds %0d slots (%0d left before the last steps), %0d spectra without a place, cycle %0d",
             sent, run_slots, left, run_no_place, cycle);

    // release and replay
    hold_ready = 0;
    feed_backlog(64);
    run_lazy = 0;
    wait_outputs();
    check_frame_and_counters();
    frames_then_stop(MAX_BEAMS, 2);
  endtask

  // Buffer and order filled in beam order with the row stream held, until a run waits. The
  // buffer takes the first SLOTS spectra, so every later one is dropped. At SLOTS + stray_at a
  // spectrum of beam stray_beam is sent, which finds no slot but room in the order.
  task automatic fill_until_run(int beams, int stray_at, int stray_beam);
    int sent;
    bit stray_sent;
    sent = 0;
    stray_sent = stray_beam < 0;
    while (!dut.run_valid_reg) begin
      Spectrum s;
      bit stray;
      stray = !stray_sent && sent == SLOTS + stray_at;
      s = new_spectrum(stray ? stray_beam : sent % beams, 48, 1, $urandom_range(40, 200));
      s.dropped = stray || sent >= SLOTS;
      send(s);
      wait_sent();
      @(negedge clk);
      if (stray) stray_sent = 1;
      else sent++;
      if (sent > 6 * MAX_BEAMS) $fatal(1, "no run after %0d spectra", sent);
    end
    model_run_start((sent - 1) % beams);
    fill_sent = sent;
  endtask

  task automatic check_irq(bit drop, bit framing);
    bit [31:0] value;
    rd(`IZS_REG_IRQ_STATUS, value);
    if (value[`IZS_IRQ_DROP] != drop || value[`IZS_IRQ_FRAMING] != framing)
      fail($sformatf("IRQ_STATUS %h, expected DROP %b FRAMING %b", value, drop, framing));
  endtask

  // BEAMS 48 on 64. A run begins inside a frame and crosses the top beam three times, with
  // spectra of beams 48 to 63 dropped into it and one dropped for want of a buffer slot before
  // it. None of them moves the run, and no slot of beams 48 to 63 is walked, so no bad beam or
  // missing beam is counted and FRAMING stays low.
  task automatic scenario_run_beams();
    localparam int BEAMS = 48;
    int beam;
    start_run(BEAMS, 4'b0001, 0);
    hold_ready = 1;
    fill_until_run(BEAMS, 0, BEAMS + 7);
    beam = run_last;
    for (int i = 0; i < 3 * BEAMS + 14; i++) begin
      int next;
      if (i % 41 == 3) begin
        next = $urandom_range(BEAMS, MAX_BEAMS - 1);
      end else begin
        beam = (beam + 1) % BEAMS;
        next = beam;
      end
      send_into_run(next);
    end
    check_run_held(20);
    if (run_no_place != 4) fail($sformatf("%0d spectra without a place, expected 4", run_no_place));
    check_arrival_drops();
    $display("run of %0d slots, %0d spectra without a place, %0d dropped", run_slots, run_no_place,
             n_dropped);

    release_rows();
    if (n_bad != 0 || n_missing != 0) fail("model counts a bad or missing beam");
    check_irq(1, 0);
    frames_then_stop(BEAMS, 2);
  endtask

  // BEAMS 6. STOP is written while a run waits in the order with the row stream held. The run
  // holds spectra in order, skipped beams, beams 6 to 63 and one above MAX_BEAMS. Every drop was
  // counted as it arrived, and so was every walked beam, so the counts before the STOP are exact
  // and CNT_DROPPED stays exact after it although the run is discarded.
  task automatic scenario_drop_stop();
    localparam int BEAMS = 6;
    int walked_before;
    bit [31:0] value;
    start_run(BEAMS, 4'b0001, 0);
    hold_ready = 1;
    fill_until_run(BEAMS, -1, -1);
    wr(`IZS_REG_IRQ_STATUS, 32'h7F);

    // The waiting run is never replayed, so its slots are only counted.
    run_lazy = 1;
    for (int i = 0; i < 40; i++) send_into_run(run_arrival(BEAMS, 55, 75, 85, 95, 2));
    foreach (run_backlog[i]) begin
      if (run_backlog[i] >= WALKED) n_missing++;
      else n_dropped++;
    end
    run_backlog.delete();
    run_lazy = 0;
    check_run_held(200);
    if (run_extra_slots == 0) fail("no walked beam in the run");
    check_arrival_drops();
    check_counters();
    check_irq(1, run_extra_slots != 0 || n_bad != 0);
    walked_before = n_missing;
    $display("run of %0d slots, %0d walked, %0d without a place, %0d dropped, at the STOP",
             run_slots, run_extra_slots, run_no_place, n_dropped);

    // STOP with the run waiting. The fills of the open frame depend on how far processing has
    // come, so the output is counted, not compared.
    loose = 1;
    loose_closes = 0;
    wr(`IZS_REG_CMD, `IZS_CMD_STOP);
    model_running = 0;
    exp_q.delete();
    if (dut.run_valid_reg) fail("the run outlived the STOP");
    hold_ready = 0;
    while (loose_closes < BEAMS) @(negedge clk);
    repeat (200) @(negedge clk);
    if (!ing_idle) fail("ingest not idle after the STOP");
    loose = 0;
    pulse_stopped();
    check_counter(`IZS_CNT_DROPPED, "CNT_DROPPED", n_dropped, " after the STOP");
    check_counter(`IZS_CNT_BAD_BEAM, "CNT_BAD_BEAM", n_bad, " after the STOP");
    rd(16'(`IZS_REG_CNT_BASE + 4 * `IZS_CNT_MISSING), value);
    if (value < walked_before || value > walked_before + BEAMS)
      fail($sformatf("CNT_MISSING %0d after the STOP, expected %0d plus a tail fill", value,
                     walked_before));

    // a normal run after it
    clear_counters();
    run();
    frames_then_stop(BEAMS, 3);
  endtask

  // BEAMS 4 falls to 2 at frame 1,024 while a run waits. The row stream is held from frame
  // 1,020, so ingest still works under BEAMS 4 when the run begins and takes beam 3 as its top,
  // while the spectra are processed under BEAMS 2. Slots of beams 2 and 3, dropped or walked,
  // then take no place and count nothing more.
  task automatic scenario_run_boundary();
    localparam int BEAMS = 4;
    localparam int BEAMS_AFTER = 2;
    int walked_high;
    start_run(BEAMS, 4'b0001, 0);
    send_frames(BEAMS, 1020, 0, 20);
    wait_outputs();
    hold_ready = 1;
    set_scalars(BEAMS_AFTER, 4'b0001, 16'h0800);
    commit();
    fill_until_run(BEAMS, -1, -1);
    if (frame < 1024) fail($sformatf("the run began in frame %0d, before the boundary", frame));
    run_top = BEAMS - 1;
    run_beams = BEAMS;

    // in order, with beams skipped above and below the new count
    walked_high = 0;
    for (int i = 0; i < 24; i++) begin
      if (i % 6 == 2 && (run_last + 1) % BEAMS >= BEAMS_AFTER) walked_high++;
      send_into_run((run_last + (i % 6 == 2 ? 2 : 1)) % BEAMS);
    end
    check_run_held(20);
    if (walked_high == 0) fail("no walked beam at or above the new count");
    check_arrival_drops();
    $display("run of %0d slots, %0d walked (%0d at or above BEAMS %0d), frame %0d", run_slots,
             run_extra_slots, walked_high, BEAMS_AFTER, frame);

    release_rows();
    frames_then_stop(BEAMS_AFTER, 3);
  endtask

  task automatic send_into_run(int beam);
    Spectrum s;
    s = new_spectrum(beam, 48, 1, 100);
    send_q.push_back(s);
    model_run_feed(s);
  endtask

  // Variant 0 removes a beam and disables pass 1 with new tables and CTRL. Variant 1 adds a
  // beam, enables passes 1 and 2, disables pass 0 and changes one beam's mask only. Variant 2
  // removes three of six beams and disables pass 1, so every beam gets a close token. Variant 3
  // runs passes 0, 1 and 4 with DEC_SUM4, then enables pass 5, disables pass 4 and moves the
  // saturating sum from DEC_SUM4 to DEC_SUM5.
  task automatic scenario_boundary(int variant);
    int beams_old;
    int beams_new;
    int beams_max;
    beams_old = variant == 1 ? 2 : variant == 2 ? 6 : 3;
    beams_new = variant == 0 ? 2 : 3;
    beams_max = variant == 2 ? 6 : 3;
    ready_pct = 100;
    make_remap(1, 0, 3);
    make_masks(beams_max, 10, -1);
    set_ctrl(0, 128, variant == 3 ? 5'b01000 : 0);
    set_scalars(beams_old, variant == 1 ? 6'b000001 : variant == 3 ? 6'b010011 : 6'b000011,
                16'h0800);
    commit();
    run();
    send_frames(beams_old, 1020, 0, 20);
    // Shadow writes, then a backlog across the boundary, then COMMIT with the backlog queued.
    // The model takes the pending state before it sees frame 1024, as the DUT will.
    hold_ready = 1;
    if (variant == 0) begin
      for (int i = 0; i < 20; i++) set_remap($urandom_range(CH - 1), $urandom_range(1023));
      set_ctrl(1, 100, 3'b010);
      set_scalars(beams_new, 4'b0001, 16'h0A00);
    end else if (variant == 2) begin
      set_scalars(beams_new, 4'b0001, 16'h0A00);
    end else if (variant == 3) begin
      set_ctrl(0, 128, 5'b10000);
      set_scalars(beams_new, 6'b100011, 16'h0A00);
    end else begin
      set_scalars(beams_new, 4'b0110, 16'h0A00);
    end
    set_mask_word(1, 5, 32'hFFFF_0000);
    model_pending = 1;
    for (int f = 1020; f < 1024; f++) send_frame(beams_old, 0);
    for (int f = 1024; f < 1028; f++) send_frame(3, 0);
    wait_sent();
    repeat (50) @(negedge clk);
    if (exp_q.size() < 20) fail("backlog too small for the boundary check");
    wr(`IZS_REG_CMD, `IZS_CMD_COMMIT);
    hold_ready = 0;
    send_frames(3, 6, 0, 20);
    stop();
    check_counters();
  endtask

  // The decimation rule alone, with the change flags of ingest driven by the testbench, because
  // a CTRL write also changes the rows of every beam and so restarts every pass. Boundary q
  // (1 to 5) marks the decimation of pass q changed and sets DEC_SUMq alone. Passes q to 5 must
  // restart with a start of type configuration, and passes below q must not restart.
  task automatic scenario_boundary_dec();
    localparam int BEAMS = 2;
    int sent;
    chg_forced = 1;
    force cfg_chg_zdm = 1'b0;
    force cfg_chg_dec = chg_dec_forced;
    start_run(BEAMS, ALL_PASSES, 0);
    sent = 0;
    for (int pass = 1; pass < PASSES; pass++) begin
      // up to four frames before boundary q, then a held backlog across it
      for (int stage = 0; stage < 2; stage++) begin
        int frames;
        frames = stage == 0 ? 1024 * pass - 4 - sent : 8;
        send_frames(BEAMS, frames, 0, stage == 0 ? 20 : 8 * BEAMS);
        sent += frames;
        if (stage == 0) begin
          wait_outputs();
          hold_ready = 1;
          set_ctrl(0, 128, 1 << (pass - 1));
          chg_dec_forced = 1 << (pass - 1);
          model_pending  = 1;
        end
      end
      wait_sent();
      repeat (50) @(negedge clk);
      if (exp_q.size() < 6 * BEAMS) fail("backlog too small for the boundary check");
      wr(`IZS_REG_CMD, `IZS_CMD_COMMIT);
      hold_ready = 0;
    end
    send_frames(BEAMS, 6, 0, 20);
    wait_outputs();
    release cfg_chg_zdm;
    release cfg_chg_dec;
    chg_forced = 0;
    stop();
    check_counters();
  endtask

  task automatic check_frame_count(longint expected);
    bit [31:0] value;
    rd(`IZS_REG_FRAME_LO, value);
    if (value != expected) fail($sformatf("FRAME_LO %0d, expected %0d", value, expected));
  endtask

  // Frames 0 to 2 whole, frame 3 ends at beam 40, true frame 4 loses beams 0 to 49, then
  // frames 5 to 7 whole. The later frames must carry the sample index of the true frame less one.
  // Every send goes through one call site to keep the coverage build small, since Verilator
  // inlines the model at each call.
  task automatic scenario_merged_frame();
    localparam int MERGED = 3;
    localparam int TRUE_FRAMES = 8;
    make_remap(1, 2, 3);
    make_masks(MAX_BEAMS, 10, -1);
    set_ctrl(1, 128, 0);
    set_scalars(MAX_BEAMS, 4'b0011, 16'h0800);
    commit();
    run();
    for (int true_frame = 0; true_frame < TRUE_FRAMES; true_frame++) begin
      int first;
      int last;
      first = true_frame == MERGED + 1 ? 50 : 0;
      last  = true_frame == MERGED ? 40 : MAX_BEAMS - 1;
      send_beams(first, last);
      throttle(4);

      // model against the framing rule as written
      if (frame != (true_frame <= MERGED ? true_frame : true_frame - 1))
        fail($sformatf("model frame %0d for true frame %0d", frame, true_frame));
    end
    if (n_missing != 9) fail($sformatf("model counts %0d missing, the merge gives 9", n_missing));

    wait_outputs();
    check_frame_and_counters();
    stop();
    check_frame_and_counters();
  endtask

  // STOP completes after beat 8 of the in-flight spectrum and before its last beat. That spectrum
  // is not fed to the model. It counts as queued at STOP and is discarded with no count and no
  // slot. A short one is read the same way, because its TLAST arrives while STOPPING.
  task automatic stop_during_spectrum(int in_flight_beam, int beats);
    Spectrum s;
    bit [31:0] status;
    int users[$];
    int lengths[$];
    wait_outputs();
    s = new_spectrum(in_flight_beam, beats, 1, 100);
    send_q.push_back(s);
    while (beats_in < 8) @(negedge clk);
    wr(`IZS_REG_CMD, `IZS_CMD_STOP);
    if (!sending || beats_in == 0) fail("STOP completed outside the spectrum");

    // model STOP
    if (open_frame) dead_fill(beams_act);
    for (int b = 0; b < beams_act; b++) expect_close(b, ALL_PASSES);
    model_running = 0;

    // short, bad and good arrivals while STOPPING
    users   = '{0, 200, beams_act - 1};
    lengths = '{20, 48, 48};
    foreach (users[i]) send(new_spectrum(users[i], lengths[i], 1, 90));
    wait_outputs();
    repeat (200) @(negedge clk);
    if (exp_q.size() != 0) fail("output after the STOP closes");
    rd(`IZS_REG_STATUS, status);
    if (!status[0]) fail("RUNNING cleared before the drain report");
    check_counters();

    // drain report
    pulse_stopped();
    rd(`IZS_REG_STATUS, status);
    if (status[0]) fail("still RUNNING after the stop");
  endtask

  // Round 0 stops in the middle of a frame, round 1 on the first spectrum of a new frame (short),
  // round 2 checks that a normal run follows.
  task automatic scenario_stop_midspectrum();
    make_remap(1, 0, 3);
    make_masks(8, 10, -1);
    set_ctrl(0, 128, 0);
    set_scalars(8, 6'b110101, 16'h0800);
    commit();
    for (int round = 0; round < 3; round++) begin
      run();
      send_frames(8, round == 1 ? 2 : 3, 0, 8);
      if (round == 0) send_beams(0, 2);
      if (round < 2) stop_during_spectrum(round == 0 ? 3 : 0, round == 0 ? 48 : 30);
      else stop();
      check_frame_and_counters();
    end
  endtask

  // MODEL DEFAULTS AFTER RESET
  function automatic void model_reset();
    for (int c = 0; c < CH; c++) begin
      remap_sh[c] = 0;
      for (int b = 0; b < MAX_BEAMS; b++) mask_sh[b][c] = 0;
    end
    zdm_sh = 0;
    level_sh = 128;
    dec_sh = 0;
    beams_sh = 0;
    pass_sh = 1;
    snr_sh = 16'h800;
    written_remap = 0;
    written_ctrl = 0;
    model_running = 0;
    model_pending = 0;
    draining = 0;
    open_frame = 0;
    model_activate(0);
    clear_counts();
  endfunction

  // Reset in mid-traffic, then a register write and a stream beat in the first cycle after it.
  task automatic scenario_reset();
    scenario_setup_rows(4);
    send_frames(4, 6, 10, 12);
    send_frame(4, 0);
    repeat ($urandom_range(100, 600)) @(negedge clk);
    rst_n = 1'b0;
    send_q.delete();
    exp_q.delete();
    model_reset();
    repeat (3) @(negedge clk);
    if (s_ready !== 1'b0) fail("TREADY high in reset");
    fork
      wr(`IZS_REG_SNR_THR, 32'h0C00);
      begin
        repeat (2) @(negedge clk);
        rst_n   = 1'b1;
        s_valid = 1'b1;
        s_user  = 8'd0;
        s_last  = 1'b1;
        @(negedge clk);
        s_valid = 1'b0;
        s_last  = 1'b0;
      end
    join
    snr_sh = 16'h0C00;
    repeat (20) @(negedge clk);
    if (exp_q.size() != 0) fail("output after reset");
    scenario_setup_rows(3);
    send_frames(3, 6, 20, 12);
    stop();
    check_counters();
  endtask

  task automatic scenario_setup_rows(int beams);
    make_remap($urandom_range(1), 4, 4);
    make_masks(beams, 20, -1);
    set_ctrl(1, $urandom_range(255), 0);
    set_scalars(beams, 4'b0011, snr_sh);
    commit();
    run();
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("MODE=%s", mode)) mode = "rows";
    void'($value$plusargs("READY=%d", ready_pct));
    void'($value$plusargs("GAP=%d", gap_pct));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    case (mode)
      "rows": scenario_rows();
      "framing": scenario_framing();
      "drop": scenario_drop();
      "two_frames": scenario_two_frames();
      "boundary": scenario_boundary(0);
      "boundary_add": scenario_boundary(1);
      "boundary_close": scenario_boundary(2);
      "boundary_passes": scenario_boundary(3);
      "boundary_dec": scenario_boundary_dec();
      "reset": scenario_reset();
      "merged_frame": scenario_merged_frame();
      "stop_midspectrum": scenario_stop_midspectrum();
      "queue_full": scenario_queue_full();
      "run_limit": scenario_run_limit();
      "run_beams": scenario_run_beams();
      "drop_stop": scenario_drop_stop();
      "run_boundary": scenario_run_boundary();
      default: $fatal(1, "unknown MODE %s", mode);
    endcase
    if (spectra_out == 0) fail("no spectrum came out");
    if (mode == "boundary" && cfg_starts_out == 0) fail("no start of type configuration");
    if (mode == "boundary_add" && mixed_starts_out == 0) fail("no spectrum with both start types");
    if (mode == "boundary_passes" && (mixed_starts_out != 3 || pass_closes_out != 3))
      fail($sformatf(
           "%0d spectra with both start types and %0d closes of pass 4, expected 3 each",
           mixed_starts_out,
           pass_closes_out
           ));
    if (mode == "boundary_dec" && cfg_starts_out != 2 * (PASSES - 1))
      fail($sformatf(
           "%0d spectra with configuration starts, expected %0d", cfg_starts_out, 2 * (PASSES - 1)
           ));
    if (errors + izs_check_pkg::failures == 0) begin
      $display("TEST PASSED: %0d spectra (%0d with configuration starts, %0d mixed), %0d closes, %0d cycles",
               spectra_out, cfg_starts_out, mixed_starts_out, closes_out, cycle);
    end else begin
      $display("TEST FAILED: %0d errors, %0d assertion failures", errors, izs_check_pkg::failures);
    end
    $finish;
  end

endmodule
