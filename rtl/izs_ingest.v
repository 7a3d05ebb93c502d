// Spectrum ingest: framing, spectrum buffer, row formation and the row stream to scrunch.
`include "izs_defs.vh"

module izs_ingest #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // SPECTRUM STREAM
    input  wire         s_axis_spec_tvalid,
    output wire         s_axis_spec_tready,
    input  wire [127:0] s_axis_spec_tdata,
    input  wire [  7:0] s_axis_spec_tuser,
    input  wire         s_axis_spec_tlast,

    // CONFIGURATION
    input  wire [`IZS_BEAM_CNT_W-1:0] cfg_beams,
    input  wire [    `IZS_PASSES-1:0] cfg_pass_en,
    input  wire [     `IZS_SNR_W-1:0] cfg_snr_thr,
    input  wire                       cfg_zdm_en,
    input  wire [                7:0] cfg_zdm_level,
    input  wire [    `IZS_PASSES-1:1] cfg_dec_sum,
    input  wire                       cfg_stop_req,
    input  wire                       cfg_run_req,
    input  wire                       cfg_activate,
    input  wire                       cfg_chg_remap,
    input  wire                       cfg_chg_zdm,
    input  wire [      MAX_BEAMS-1:0] cfg_chg_mask,
    input  wire [    `IZS_PASSES-1:1] cfg_chg_dec,
    input  wire [`IZS_BEAM_CNT_W-1:0] cfg_beams_old,
    input  wire [    `IZS_PASSES-1:0] cfg_pass_en_old,
    output wire                       ing_boundary,

    // TABLE READ PORTS
    output wire                                     remap_rd_en,
    output wire [                              5:0] remap_rd_addr,
    input  wire [`IZS_CHAN_PER_BEAT*`IZS_ROW_W-1:0] remap_rd_data,
    output wire                                     mask_rd_en,
    output wire [                  `IZS_BEAM_W-1:0] mask_rd_beam,
    output wire [                              5:0] mask_rd_addr,
    input  wire [           `IZS_CHAN_PER_BEAT-1:0] mask_rd_data,

    // EVENTS
    output wire                     ev_dropped,
    output wire                     ev_short,
    output wire                     ev_long,
    output wire                     ev_bad_beam,
    output wire                     ev_missing,
    output wire [`IZS_SAMPLE_W-1:0] ing_frame,

    // ROW STREAM
    output wire                                     ing_valid,
    input  wire                                     ing_ready,
    output wire [                  `IZS_BEAM_W-1:0] ing_beam,
    output wire [                `IZS_SAMPLE_W-1:0] ing_sample,
    output wire [                              6:0] ing_beat,
    output wire                                     ing_last,
    output wire [`IZS_ROWS_PER_BEAT*`IZS_ROW_W-1:0] ing_rows,
    output wire [           `IZS_ROWS_PER_BEAT-1:0] ing_live,
    output wire [                  `IZS_PASSES-1:0] ing_start,
    output wire [                  `IZS_PASSES-1:0] ing_start_cfg,
    output wire                                     ing_close,
    output wire [                  `IZS_PASSES-1:0] ing_close_pass,
    output wire [                   `IZS_SNR_W-1:0] ing_snr_thr,
    output wire [                  `IZS_PASSES-1:0] ing_pass_en,
    output wire [                  `IZS_PASSES-1:1] ing_dec_sum,
    output wire [                  `IZS_LIVE_W-1:0] ing_live_count,

    // STATUS
    output wire ing_idle
);

  localparam DATA_W = 128;
  localparam SLOT_W = `IZS_SLOT_W(MAX_BEAMS);
  localparam SLOT_CNT_W = SLOT_W + 1;
  localparam BUF_DEPTH = `IZS_BUF_SLOTS(MAX_BEAMS) * `IZS_SPEC_BEATS / 2;
  localparam BUF_AW = $clog2(BUF_DEPTH);
  localparam DESC_DEPTH = 2 * MAX_BEAMS;
  localparam RUN_W = 16;  // slots of a run less one
  localparam RUN_HIGH_W = RUN_W - SLOT_W;
  localparam DESC_W = 2 + `IZS_BEAM_W + SLOT_W + 6 + RUN_HIGH_W;
  localparam STEP_W = $clog2(MAX_BEAMS) + 1;  // beams a run moves at one arrival, up to MAX_BEAMS
  localparam OWED_W = 8;
  localparam WALK_W = RUN_W + 1;  // walked beams owed to CNT_MISSING
  localparam [5:0] LAST_BEAT = `IZS_SPEC_BEATS - 1;
  localparam [SLOT_CNT_W-1:0] SLOTS = `IZS_BUF_SLOTS(MAX_BEAMS);
  localparam [7:0] BEAM_LIMIT = MAX_BEAMS;

  // DESCRIPTOR KINDS
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_DROP = 2'd1;
  localparam [1:0] KIND_BAD = 2'd2;
  localparam [1:0] KIND_RUN = 2'd3;

  // INPUT STAGE
  reg                    in_valid_reg;
  reg  [     DATA_W-1:0] in_data_reg;
  reg  [            7:0] in_user_reg;
  reg                    in_last_reg;

  // SPECTRUM STATE
  reg                    run_reg;
  reg                    busy_reg;
  reg                    drain_reg;
  reg                    live_reg;
  reg                    store_reg;
  reg                    lost_reg;
  reg  [            1:0] kind_reg;
  reg  [`IZS_BEAM_W-1:0] beam_reg;
  reg  [            5:0] beat_reg;
  reg  [     SLOT_W-1:0] slot_reg;
  reg  [     BUF_AW-1:0] base_reg;
  reg  [     SLOT_W-1:0] next_slot_reg;
  reg  [ SLOT_CNT_W-1:0] used_reg;
  reg                    short_reg;
  reg                    long_reg;
  reg  [     OWED_W-1:0] owed_bad_reg;
  reg  [     WALK_W-1:0] owed_missing_reg;
  reg                    bad_reg;
  reg                    missing_reg;

  // RUN OF DROPPED SPECTRA
  reg                    run_valid_reg;
  reg  [`IZS_BEAM_W-1:0] run_first_reg;
  reg  [`IZS_BEAM_W-1:0] run_last_reg;
  reg  [`IZS_BEAM_W-1:0] run_top_reg;
  reg  [      RUN_W-1:0] run_count_reg;

  wire                   desc_s_ready;
  wire                   desc_m_valid;
  wire                   desc_m_ready;
  wire [     DESC_W-1:0] desc_m_data;
  wire                   slot_free;
  wire                   frame_missing;
  wire                   frame_bad;
  wire                   frame_idle;
  wire                   spec_empty;
  wire                   rows_idle;

  wire                   buf_rd_req;
  wire                   buf_rd_bank;
  wire [     BUF_AW-1:0] buf_rd_addr;
  wire [     DATA_W-1:0] buf_rdata     [0:1];

  assign s_axis_spec_tready = rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_axis_spec_tvalid;
    end
  end

  always @(posedge clk) begin
    in_data_reg <= s_axis_spec_tdata;
    in_user_reg <= s_axis_spec_tuser;
    in_last_reg <= s_axis_spec_tlast;
  end

  // SPECTRUM ADMISSION
  wire beat_in = in_valid_reg && !drain_reg;
  wire first = beat_in && !busy_reg;
  wire [5:0] beat = first ? 6'd0 : beat_reg;
  wire first_live = run_reg && !cfg_stop_req;
  wire first_lost = !desc_s_ready || run_valid_reg;
  wire first_bad = in_user_reg >= BEAM_LIMIT;
  wire first_full = used_reg == SLOTS;
  wire [1:0] first_kind = first_bad ? KIND_BAD : first_full ? KIND_DROP : KIND_DATA;
  wire first_store = first_live && !first_lost && first_kind == KIND_DATA;

  wire now_live = first ? first_live : live_reg && !cfg_stop_req;
  wire now_lost = first ? first_lost : lost_reg;
  wire now_store = first ? first_store : store_reg;
  wire [1:0] now_kind = first ? first_kind : kind_reg;
  wire [`IZS_BEAM_W-1:0] now_beam = first ? in_user_reg[`IZS_BEAM_W-1:0] : beam_reg;
  wire [SLOT_W-1:0] now_slot = first ? next_slot_reg : slot_reg;
  wire [BUF_AW-1:0] slot_wide = {{(BUF_AW - SLOT_W) {1'b0}}, next_slot_reg};
  wire [BUF_AW-1:0] slot_base = (slot_wide << 4) + (slot_wide << 3);
  wire [BUF_AW-1:0] now_base = first ? slot_base : base_reg;

  wire spec_end = beat_in && (in_last_reg || beat == LAST_BEAT);
  wire desc_push = spec_end && now_live && !now_lost;
  wire alloc = first && first_store;
  wire release_slot = cfg_stop_req && busy_reg && store_reg;

  // BUFFER WRITE
  wire buf_we = beat_in && now_store;
  wire buf_wr_bank = beat[0];
  wire [BUF_AW-1:0] buf_wr_addr = now_base + {{(BUF_AW - 5) {1'b0}}, beat[5:1]};
  wire buf_rd_grant = !(buf_we && buf_wr_bank == buf_rd_bank);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
      busy_reg <= 1'b0;
      drain_reg <= 1'b0;
      live_reg <= 1'b0;
      store_reg <= 1'b0;
      next_slot_reg <= {SLOT_W{1'b0}};
      used_reg <= {SLOT_CNT_W{1'b0}};
      short_reg <= 1'b0;
      long_reg <= 1'b0;
    end else begin
      if (cfg_run_req) begin
        run_reg <= 1'b1;
      end else if (cfg_stop_req) begin
        run_reg <= 1'b0;
      end

      if (in_valid_reg && drain_reg && in_last_reg) begin
        drain_reg <= 1'b0;
      end
      if (beat_in) begin
        busy_reg  <= !spec_end;
        beat_reg  <= beat + 1'b1;
        live_reg  <= now_live;
        store_reg <= now_store && !spec_end;
        if (beat == LAST_BEAT && !in_last_reg) begin
          drain_reg <= 1'b1;
        end
      end else if (cfg_stop_req) begin
        live_reg  <= 1'b0;
        store_reg <= 1'b0;
      end

      short_reg <= spec_end && now_live && in_last_reg && beat != LAST_BEAT;
      long_reg <= spec_end && now_live && !in_last_reg;

      next_slot_reg <= next_slot_reg + alloc - release_slot;
      used_reg <= used_reg + alloc - slot_free - release_slot;
    end
  end

  always @(posedge clk) begin
    if (first) begin
      lost_reg <= first_lost;
      kind_reg <= first_kind;
      beam_reg <= in_user_reg[`IZS_BEAM_W-1:0];
      slot_reg <= next_slot_reg;
      base_reg <= slot_base;
    end
  end

  // RUN OF DROPPED SPECTRA
  // A spectrum that finds the order full, or a run still waiting for room, is dropped. One of a
  // beam below BEAMS joins the run, which walks the slots up to its beam, so the frame side sees
  // every slot in order.
  wire lost_now = first && first_live && first_lost;
  wire lost_bad = lost_now && first_bad;
  wire [`IZS_BEAM_W-1:0] lost_beam = in_user_reg[`IZS_BEAM_W-1:0];
  wire lost_in_beams = {1'b0, lost_beam} < cfg_beams;
  wire run_take = lost_now && !first_bad && lost_in_beams;
  wire run_up = lost_beam > run_last_reg;
  wire run_beyond = lost_beam > run_top_reg;
  wire [`IZS_BEAM_W-1:0] beams_top = cfg_beams[`IZS_BEAM_W-1:0] - 1'b1;
  wire [STEP_W-1:0] up_step = {1'b0, lost_beam - run_last_reg};
  wire [STEP_W-1:0] wrap_step = {1'b0, run_top_reg - run_last_reg} + {1'b0, lost_beam} + 1'b1;
  wire [STEP_W-1:0] run_step = run_up ? up_step : wrap_step;
  wire [RUN_W:0] run_sum = {1'b0, run_count_reg} + {{(RUN_W - STEP_W + 1) {1'b0}}, run_step};
  wire run_fits = !run_beyond && !run_sum[RUN_W];

  wire run_flush = run_valid_reg && desc_s_ready;
  wire run_begin = run_take && (!run_valid_reg || run_flush);
  wire run_join = run_take && run_valid_reg && !run_flush && run_fits;

  // Runs still waiting at STOP are discarded like the queued spectra. Their drops and walked
  // beams were counted as they arrived.
  always @(posedge clk) begin
    if (!rst_n) begin
      run_valid_reg <= 1'b0;
    end else if (cfg_stop_req) begin
      run_valid_reg <= 1'b0;
    end else if (run_begin) begin
      run_valid_reg <= 1'b1;
    end else if (run_flush) begin
      run_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (run_begin) begin
      run_first_reg <= lost_beam;
      run_last_reg  <= lost_beam;
      run_top_reg   <= beams_top;
      run_count_reg <= {RUN_W{1'b0}};
    end else if (run_join) begin
      run_last_reg  <= lost_beam;
      run_count_reg <= run_sum[RUN_W-1:0];
    end
  end

  // DROP AT ARRIVAL
  // Pulses once for each spectrum whose first beat finds no slot or no room in the order, and
  // is the only source of CNT_DROPPED. The testbench also reads it to tie a drop to its spectrum.
  reg arrival_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrival_drop_reg <= 1'b0;
    end else begin
      arrival_drop_reg <= first && first_live && !first_bad && (first_lost || first_full);
    end
  end

  // LATE COUNTS
  // A bad spectrum that finds no room, and the beams a run walks past, are counted once the
  // frame side leaves the event free. Walked beams are owed as a count, since one arrival can
  // walk past up to MAX_BEAMS - 1 of them.
  wire owed_bad_out = owed_bad_reg != {OWED_W{1'b0}} && !frame_bad;
  wire owed_missing_out = owed_missing_reg != {WALK_W{1'b0}} && !frame_missing;
  wire [STEP_W-1:0] walked = run_join ? run_step - 1'b1 : {STEP_W{1'b0}};
  wire [WALK_W:0] owed_missing_sum = {1'b0, owed_missing_reg} +
      {{(WALK_W - STEP_W + 1) {1'b0}}, walked} - {{WALK_W{1'b0}}, owed_missing_out};

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_bad_reg <= {OWED_W{1'b0}};
      owed_missing_reg <= {WALK_W{1'b0}};
      bad_reg <= 1'b0;
      missing_reg <= 1'b0;
    end else begin
      bad_reg <= frame_bad || owed_bad_out;
      missing_reg <= frame_missing || owed_missing_out;
      if (lost_bad && !owed_bad_out && owed_bad_reg != {OWED_W{1'b1}}) begin
        owed_bad_reg <= owed_bad_reg + 1'b1;
      end else if (!lost_bad && owed_bad_out) begin
        owed_bad_reg <= owed_bad_reg - 1'b1;
      end
      owed_missing_reg <= owed_missing_sum[WALK_W] ? {WALK_W{1'b1}} : owed_missing_sum[WALK_W-1:0];
    end
  end

  assign ev_dropped  = arrival_drop_reg;
  assign ev_bad_beam = bad_reg;
  assign ev_missing  = missing_reg;
  assign ev_short    = short_reg;
  assign ev_long     = long_reg;

  // DESCRIPTOR QUEUE
  // A run descriptor carries its first beam, its top beam in the last-beat field and its slot
  // count less one in the slot and high fields.
  wire [5:0] last_beat = beat;
  wire [DESC_W-1:0] spec_desc = {now_kind, now_beam, last_beat, now_slot, {RUN_HIGH_W{1'b0}}};
  wire [DESC_W-1:0] run_desc = {KIND_RUN, run_first_reg, run_top_reg, run_count_reg};
  wire desc_s_valid = desc_push || run_flush;
  wire [DESC_W-1:0] desc_s_data = run_flush ? run_desc : spec_desc;
  // The queue is checked for room at the first beat of a spectrum, so its level is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(DESC_DEPTH+1)-1:0] desc_level;
  /* verilator lint_on UNUSEDSIGNAL */

  izs_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(desc_s_valid),
      .s_ready(desc_s_ready),
      .s_data(desc_s_data),
      .m_valid(desc_m_valid),
      .m_ready(desc_m_ready),
      .m_data(desc_m_data),
      .level(desc_level)
  );

  // RUN REPLAY
  // The head register hands a run to the frame side as one dropped spectrum per slot.
  reg                    head_valid_reg;
  reg  [            1:0] head_kind_reg;
  reg  [`IZS_BEAM_W-1:0] head_beam_reg;
  reg  [     SLOT_W-1:0] head_slot_reg;
  reg  [            5:0] head_last_beat_reg;
  reg  [      RUN_W-1:0] head_left_reg;

  wire                   desc_ready;
  wire                   desc_skip;
  wire                   head_run = head_kind_reg == KIND_RUN;
  wire [`IZS_BEAM_W-1:0] head_top = head_last_beat_reg;
  wire                   head_step = desc_ready && !desc_skip && head_run &&
      head_left_reg != {RUN_W{1'b0}};
  wire                   head_load = !head_valid_reg || (desc_ready && !head_step);

  assign desc_m_ready = head_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_valid_reg <= 1'b0;
    end else if (head_load) begin
      head_valid_reg <= desc_m_valid;
    end
  end

  always @(posedge clk) begin
    if (head_load) begin
      {head_kind_reg, head_beam_reg, head_last_beat_reg, head_slot_reg} <=
          desc_m_data[DESC_W-1:RUN_HIGH_W];
      head_left_reg <= desc_m_data[RUN_W-1:0];
    end else if (head_step) begin
      head_beam_reg <= head_beam_reg == head_top ? {`IZS_BEAM_W{1'b0}} : head_beam_reg + 1'b1;
      head_left_reg <= head_left_reg - 1'b1;
    end
  end

  wire [1:0] desc_kind = head_run ? KIND_DROP : head_kind_reg;

  // SPECTRUM BUFFER
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_buf
      wire wr_here = buf_we && buf_wr_bank == bank;
      wire rd_here = buf_rd_req && buf_rd_bank == bank && buf_rd_grant;
      izs_ram_sp #(
          .WIDTH(DATA_W),
          .DEPTH(BUF_DEPTH)
      ) u_ram (
          .clk(clk),
          .en(wr_here || rd_here),
          .we(wr_here),
          .addr(wr_here ? buf_wr_addr : buf_rd_addr),
          .wdata(in_data_reg),
          .rdata(buf_rdata[bank])
      );
    end
  endgenerate

  // FRAMING
  wire                     job_valid;
  wire                     job_ready;
  wire [              1:0] job_kind;
  wire                     job_dead;
  wire [  `IZS_BEAM_W-1:0] job_beam;
  wire [       SLOT_W-1:0] job_slot;
  wire [              5:0] job_last_beat;
  wire [`IZS_SAMPLE_W-1:0] job_sample;
  wire [  `IZS_PASSES-1:0] job_start;
  wire [  `IZS_PASSES-1:0] job_start_cfg;
  wire [  `IZS_PASSES-1:0] job_close_pass;
  wire                     job_zdm_en;
  wire [              7:0] job_zdm_level;
  wire [   `IZS_SNR_W-1:0] job_snr_thr;
  wire [  `IZS_PASSES-1:0] job_pass_en;
  wire [  `IZS_PASSES-1:1] job_dec_sum;
  wire                     spec_idle;

  izs_ingest_frame #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .desc_valid(head_valid_reg),
      .desc_ready(desc_ready),
      .desc_skip(desc_skip),
      .desc_kind(desc_kind),
      .desc_beam(head_beam_reg),
      .desc_slot(head_slot_reg),
      .desc_last_beat(head_last_beat_reg),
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
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_kind(job_kind),
      .job_dead(job_dead),
      .job_beam(job_beam),
      .job_slot(job_slot),
      .job_last_beat(job_last_beat),
      .job_sample(job_sample),
      .job_start(job_start),
      .job_start_cfg(job_start_cfg),
      .job_close_pass(job_close_pass),
      .job_zdm_en(job_zdm_en),
      .job_zdm_level(job_zdm_level),
      .job_snr_thr(job_snr_thr),
      .job_pass_en(job_pass_en),
      .job_dec_sum(job_dec_sum),
      .spec_idle(spec_idle),
      .frame_idle(frame_idle),
      .ev_missing(frame_missing),
      .ev_bad_beam(frame_bad),
      .frame_count(ing_frame)
  );

  // SPECTRUM PASSES
  wire                                     bt_valid;
  wire [         `IZS_CHAN_PER_BEAT*8-1:0] bt_value;
  wire [           `IZS_CHAN_PER_BEAT-1:0] bt_lane_live;
  wire [`IZS_CHAN_PER_BEAT*`IZS_ROW_W-1:0] bt_rows;
  wire [                              6:0] bt_top;
  wire                                     bt_any;
  wire                                     bt_last;
  wire                                     bt_pop;
  wire                                     info_valid;
  wire                                     info_ready;
  wire                                     info_close;
  wire [                  `IZS_PASSES-1:0] info_close_pass;
  wire [                  `IZS_BEAM_W-1:0] info_beam;
  wire [                `IZS_SAMPLE_W-1:0] info_sample;
  wire [                  `IZS_PASSES-1:0] info_start;
  wire [                  `IZS_PASSES-1:0] info_start_cfg;
  wire [                   `IZS_SNR_W-1:0] info_snr_thr;
  wire [                  `IZS_PASSES-1:0] info_pass_en;
  wire [                  `IZS_PASSES-1:1] info_dec_sum;
  wire [                  `IZS_LIVE_W-1:0] info_live_count;

  izs_ingest_spec #(
      .MAX_BEAMS(MAX_BEAMS),
      .BUF_AW(BUF_AW)
  ) u_spec (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_kind(job_kind),
      .job_dead(job_dead),
      .job_beam(job_beam),
      .job_slot(job_slot),
      .job_last_beat(job_last_beat),
      .job_sample(job_sample),
      .job_start(job_start),
      .job_start_cfg(job_start_cfg),
      .job_close_pass(job_close_pass),
      .job_zdm_en(job_zdm_en),
      .job_zdm_level(job_zdm_level),
      .job_snr_thr(job_snr_thr),
      .job_pass_en(job_pass_en),
      .job_dec_sum(job_dec_sum),
      .spec_idle(spec_idle),
      .spec_empty(spec_empty),
      .buf_rd_req(buf_rd_req),
      .buf_rd_bank(buf_rd_bank),
      .buf_rd_addr(buf_rd_addr),
      .buf_rd_grant(buf_rd_grant),
      .buf_rdata0(buf_rdata[0]),
      .buf_rdata1(buf_rdata[1]),
      .slot_free(slot_free),
      .remap_rd_en(remap_rd_en),
      .remap_rd_addr(remap_rd_addr),
      .remap_rd_data(remap_rd_data),
      .mask_rd_en(mask_rd_en),
      .mask_rd_beam(mask_rd_beam),
      .mask_rd_addr(mask_rd_addr),
      .mask_rd_data(mask_rd_data),
      .bt_valid(bt_valid),
      .bt_value(bt_value),
      .bt_lane_live(bt_lane_live),
      .bt_rows(bt_rows),
      .bt_top(bt_top),
      .bt_any(bt_any),
      .bt_last(bt_last),
      .bt_pop(bt_pop),
      .info_valid(info_valid),
      .info_ready(info_ready),
      .info_close(info_close),
      .info_close_pass(info_close_pass),
      .info_beam(info_beam),
      .info_sample(info_sample),
      .info_start(info_start),
      .info_start_cfg(info_start_cfg),
      .info_snr_thr(info_snr_thr),
      .info_pass_en(info_pass_en),
      .info_dec_sum(info_dec_sum),
      .info_live_count(info_live_count)
  );

  // ROW ASSEMBLY
  izs_ingest_rows u_rows (
      .clk(clk),
      .rst_n(rst_n),
      .bt_valid(bt_valid),
      .bt_value(bt_value),
      .bt_lane_live(bt_lane_live),
      .bt_rows(bt_rows),
      .bt_top(bt_top),
      .bt_any(bt_any),
      .bt_last(bt_last),
      .bt_pop(bt_pop),
      .info_valid(info_valid),
      .info_ready(info_ready),
      .info_close(info_close),
      .info_close_pass(info_close_pass),
      .info_beam(info_beam),
      .info_sample(info_sample),
      .info_start(info_start),
      .info_start_cfg(info_start_cfg),
      .info_snr_thr(info_snr_thr),
      .info_pass_en(info_pass_en),
      .info_dec_sum(info_dec_sum),
      .info_live_count(info_live_count),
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
      .rows_idle(rows_idle)
  );

  // IDLE STATUS
  wire input_quiet = !(in_valid_reg && run_reg) && !(busy_reg && live_reg) &&
      used_reg == {SLOT_CNT_W{1'b0}};
  wire queue_quiet = !run_valid_reg && !desc_m_valid && !head_valid_reg &&
      owed_bad_reg == {OWED_W{1'b0}} && owed_missing_reg == {WALK_W{1'b0}};
  reg idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_reg <= 1'b0;
    end else begin
      idle_reg <= input_quiet && queue_quiet && frame_idle && spec_empty && rows_idle;
    end
  end

  assign ing_idle = idle_reg;

endmodule
