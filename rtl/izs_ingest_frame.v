// Frame tracking, dead fill, configuration boundaries and close tokens of ingest.
`include "izs_defs.vh"

module izs_ingest_frame #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // DESCRIPTORS
    input  wire                              desc_valid,
    output wire                              desc_ready,
    output wire                              desc_skip,
    input  wire [                       1:0] desc_kind,
    input  wire [           `IZS_BEAM_W-1:0] desc_beam,
    input  wire [`IZS_SLOT_W(MAX_BEAMS)-1:0] desc_slot,
    input  wire [                       5:0] desc_last_beat,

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

    // JOBS
    output wire                              job_valid,
    input  wire                              job_ready,
    output wire [                       1:0] job_kind,
    output wire                              job_dead,
    output wire [           `IZS_BEAM_W-1:0] job_beam,
    output wire [`IZS_SLOT_W(MAX_BEAMS)-1:0] job_slot,
    output wire [                       5:0] job_last_beat,
    output wire [         `IZS_SAMPLE_W-1:0] job_sample,
    output wire [           `IZS_PASSES-1:0] job_start,
    output wire [           `IZS_PASSES-1:0] job_start_cfg,
    output wire [           `IZS_PASSES-1:0] job_close_pass,
    output wire                              job_zdm_en,
    output wire [                       7:0] job_zdm_level,
    output wire [            `IZS_SNR_W-1:0] job_snr_thr,
    output wire [           `IZS_PASSES-1:0] job_pass_en,
    output wire [           `IZS_PASSES-1:1] job_dec_sum,
    input  wire                              spec_idle,
    output wire                              frame_idle,

    // EVENTS
    output wire                     ev_missing,
    output wire                     ev_bad_beam,
    output wire [`IZS_SAMPLE_W-1:0] frame_count
);

  localparam SLOT_W = `IZS_SLOT_W(MAX_BEAMS);
  localparam integer LAST_BEAM_INDEX = MAX_BEAMS - 1;
  localparam [`IZS_BEAM_W-1:0] LAST_BEAM = LAST_BEAM_INDEX[`IZS_BEAM_W-1:0];
  localparam [`IZS_PASSES-1:0] ALL_PASSES = {`IZS_PASSES{1'b1}};

  // DESCRIPTOR KINDS
  localparam [1:0] KIND_DATA = 2'd0;
  localparam [1:0] KIND_DROP = 2'd1;

  // JOB KINDS
  localparam [1:0] JOB_SPECTRUM = 2'd0;
  localparam [1:0] JOB_CLOSE = 2'd1;
  localparam [1:0] JOB_DISCARD = 2'd2;

  // STATES
  localparam [2:0] ST_FRAME = 3'd0;
  localparam [2:0] ST_ACTIVATE = 3'd1;
  localparam [2:0] ST_CHANGE_CLOSE = 3'd2;
  localparam [2:0] ST_STOP_CLOSE = 3'd3;
  localparam [2:0] ST_BOUNDARY = 3'd4;

  reg [2:0] state_reg;
  reg active_reg;
  reg stop_reg;
  reg open_reg;
  reg begun_reg;  // head spectrum began the open frame and is not yet taken
  reg [`IZS_BEAM_CNT_W-1:0] next_beam_reg;
  reg [`IZS_SAMPLE_W-1:0] frame_reg;
  reg [`IZS_SAMPLE_W-1:0] count_reg;
  reg [`IZS_BEAM_W-1:0] close_beam_reg;
  reg [`IZS_BEAM_CNT_W-1:0] close_old_reg;
  reg [`IZS_BEAM_CNT_W-1:0] close_new_reg;
  reg [`IZS_PASSES-1:0] close_off_reg;
  reg [MAX_BEAMS*`IZS_PASSES-1:0] start_reg;
  reg [MAX_BEAMS*`IZS_PASSES-1:0] start_kind_reg;  // a start of type start is pending
  reg boundary_reg;
  reg missing_reg;
  reg bad_reg;

  // JOB REGISTER
  reg job_valid_reg;
  reg [1:0] job_kind_reg;
  reg job_dead_reg;
  reg [`IZS_BEAM_W-1:0] job_beam_reg;
  reg [SLOT_W-1:0] job_slot_reg;
  reg [5:0] job_last_beat_reg;
  reg [`IZS_SAMPLE_W-1:0] job_sample_reg;
  reg [`IZS_PASSES-1:0] job_start_reg;
  reg [`IZS_PASSES-1:0] job_start_cfg_reg;
  reg [`IZS_PASSES-1:0] job_close_pass_reg;
  reg job_zdm_en_reg;
  reg [7:0] job_zdm_level_reg;
  reg [`IZS_SNR_W-1:0] job_snr_thr_reg;
  reg [`IZS_PASSES-1:0] job_pass_en_reg;
  reg [`IZS_PASSES-1:1] job_dec_sum_reg;

  wire slot_free = !job_valid_reg || job_ready;

  // The tables may swap at a boundary only once every earlier spectrum has read them.
  wire tables_quiet = spec_idle && !job_valid_reg;
  wire at_boundary = count_reg[9:0] == 10'd0;

  // FRAME DECISION
  wire [`IZS_BEAM_CNT_W-1:0] beam_wide = {1'b0, desc_beam};
  wire desc_bad = (desc_kind != KIND_DATA && desc_kind != KIND_DROP) || beam_wide >= cfg_beams;
  wire new_frame = !open_reg || beam_wide < next_beam_reg;
  wire tail_left = open_reg && next_beam_reg < cfg_beams;
  wire [`IZS_BEAM_W-1:0] next_beam = next_beam_reg[`IZS_BEAM_W-1:0];

  // CLOSE DECISION AT A CHANGE
  wire [`IZS_BEAM_CNT_W-1:0] close_beam_wide = {1'b0, close_beam_reg};
  wire removed = close_beam_wide >= close_new_reg && close_beam_wide < close_old_reg;
  wire kept = close_beam_wide < close_new_reg && close_beam_wide < close_old_reg;
  wire [`IZS_PASSES-1:0] change_close = removed ? ALL_PASSES : kept ? close_off_reg :
      {`IZS_PASSES{1'b0}};
  wire [`IZS_BEAM_CNT_W-1:0] stop_last = cfg_beams - 1'b1;

  // ACTIONS
  reg emit;
  reg [1:0] emit_kind;
  reg emit_dead;
  reg [`IZS_BEAM_W-1:0] emit_beam;
  reg [`IZS_PASSES-1:0] emit_close;
  reg pop;
  reg skip;
  reg fill;
  reg start_frame;
  reg take;
  reg count_bad;

  always @(*) begin
    emit = 1'b0;
    emit_kind = JOB_SPECTRUM;
    emit_dead = 1'b1;
    emit_beam = next_beam;
    emit_close = {`IZS_PASSES{1'b0}};
    pop = 1'b0;
    skip = 1'b0;
    fill = 1'b0;
    start_frame = 1'b0;
    take = 1'b0;
    count_bad = 1'b0;
    if (state_reg == ST_FRAME && slot_free) begin
      if (stop_reg) begin
        // The spectrum that began the frame stays at the head until its slot comes, so a STOP
        // that lands between the frame start and the take must still take it.
        if (begun_reg && desc_valid && beam_wide == next_beam_reg) begin
          pop = 1'b1;
          take = 1'b1;
          emit = 1'b1;
          emit_dead = desc_kind != KIND_DATA;
          emit_beam = desc_beam;
        end else if (tail_left) begin
          emit = 1'b1;
          fill = 1'b1;
        end
      end else if (desc_valid) begin
        if (!active_reg || desc_bad) begin
          // A dropped slot was counted when its spectrum arrived, so a bad one counts nothing.
          pop = 1'b1;
          skip = !active_reg;
          count_bad = active_reg && desc_kind != KIND_DROP;
          emit = desc_kind == KIND_DATA;
          emit_kind = JOB_DISCARD;
        end else if (new_frame && tail_left) begin
          emit = 1'b1;
          fill = 1'b1;
        end else if (new_frame) begin
          start_frame = !at_boundary || tables_quiet;
        end else if (beam_wide > next_beam_reg) begin
          emit = 1'b1;
          fill = 1'b1;
        end else begin
          pop = 1'b1;
          take = 1'b1;
          emit = 1'b1;
          emit_dead = desc_kind != KIND_DATA;
          emit_beam = desc_beam;
        end
      end
    end else if (state_reg == ST_CHANGE_CLOSE && slot_free) begin
      emit = change_close != {`IZS_PASSES{1'b0}};
      emit_kind = JOB_CLOSE;
      emit_beam = close_beam_reg;
      emit_close = change_close;
    end else if (state_reg == ST_STOP_CLOSE && slot_free) begin
      emit = 1'b1;
      emit_kind = JOB_CLOSE;
      emit_beam = close_beam_reg;
      emit_close = ALL_PASSES;
    end
  end

  assign desc_ready = pop;
  assign desc_skip = skip;

  // FRAME STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_FRAME;
      active_reg <= 1'b0;
      stop_reg <= 1'b0;
      open_reg <= 1'b0;
      begun_reg <= 1'b0;
      next_beam_reg <= {`IZS_BEAM_CNT_W{1'b0}};
      frame_reg <= {`IZS_SAMPLE_W{1'b0}};
      count_reg <= {`IZS_SAMPLE_W{1'b0}};
      close_beam_reg <= {`IZS_BEAM_W{1'b0}};
      close_old_reg <= {`IZS_BEAM_CNT_W{1'b0}};
      close_new_reg <= {`IZS_BEAM_CNT_W{1'b0}};
      close_off_reg <= {`IZS_PASSES{1'b0}};
      boundary_reg <= 1'b0;
    end else begin
      boundary_reg <= 1'b0;
      if (cfg_run_req) begin
        active_reg <= 1'b1;
        open_reg <= 1'b0;
        begun_reg <= 1'b0;
        next_beam_reg <= {`IZS_BEAM_CNT_W{1'b0}};
        count_reg <= {`IZS_SAMPLE_W{1'b0}};
      end
      if (cfg_stop_req && active_reg) begin
        stop_reg <= 1'b1;
      end

      case (state_reg)
        ST_FRAME: begin
          if (fill || take) begin
            next_beam_reg <= {1'b0, emit_beam} + 1'b1;
          end
          if (pop) begin
            begun_reg <= 1'b0;
          end
          if (start_frame) begin
            open_reg <= 1'b1;
            begun_reg <= 1'b1;
            next_beam_reg <= {`IZS_BEAM_CNT_W{1'b0}};
            frame_reg <= count_reg;
            count_reg <= count_reg + 1'b1;
            if (at_boundary) begin
              boundary_reg <= 1'b1;
              state_reg <= ST_BOUNDARY;
            end
          end
          if (stop_reg && slot_free && !tail_left) begin
            close_beam_reg <= {`IZS_BEAM_W{1'b0}};
            if (cfg_beams != {`IZS_BEAM_CNT_W{1'b0}}) begin
              state_reg <= ST_STOP_CLOSE;
            end else begin
              stop_reg   <= 1'b0;
              active_reg <= 1'b0;
              open_reg   <= 1'b0;
            end
          end
        end
        ST_BOUNDARY: begin
          state_reg <= ST_ACTIVATE;
        end
        ST_ACTIVATE: begin
          state_reg <= ST_FRAME;
          if (cfg_activate) begin
            close_beam_reg <= {`IZS_BEAM_W{1'b0}};
            close_old_reg  <= cfg_beams_old;
            close_new_reg  <= cfg_beams;
            close_off_reg  <= cfg_pass_en_old & ~cfg_pass_en;
            if (cfg_beams < cfg_beams_old || (cfg_pass_en_old & ~cfg_pass_en) != 0) begin
              state_reg <= ST_CHANGE_CLOSE;
            end
          end
        end
        ST_CHANGE_CLOSE: begin
          if (slot_free) begin
            close_beam_reg <= close_beam_reg + 1'b1;
            if (close_beam_reg == LAST_BEAM) begin
              state_reg <= ST_FRAME;
            end
          end
        end
        ST_STOP_CLOSE: begin
          if (slot_free) begin
            close_beam_reg <= close_beam_reg + 1'b1;
            if ({1'b0, close_beam_reg} == stop_last) begin
              state_reg  <= ST_FRAME;
              stop_reg   <= 1'b0;
              active_reg <= 1'b0;
              open_reg   <= 1'b0;
            end
          end
        end
        default: state_reg <= ST_FRAME;
      endcase
    end
  end

  // DATA STARTS
  // Every (beam, pass) restarts its data at RUN, and at an activation that adds the beam,
  // changes its row content, enables the pass or changes the decimation feeding it.
  wire [`IZS_PASSES-1:0] dec_change;
  wire [`IZS_PASSES-1:0] pass_added = cfg_pass_en & ~cfg_pass_en_old;
  wire [`IZS_PASSES-1:0] pass_change = pass_added | dec_change;
  wire row_change_all = cfg_chg_remap || cfg_chg_zdm;
  wire apply_change = state_reg == ST_ACTIVATE && cfg_activate;

  // Pass p is built from pass p - 1, so a decimation change of pass q reaches every pass from q.
  assign dec_change[0] = 1'b0;

  genvar pass;
  generate
    for (pass = 1; pass < `IZS_PASSES; pass = pass + 1) begin : g_dec_change
      assign dec_change[pass] = |cfg_chg_dec[pass:1];
    end
  endgenerate

  genvar beam;
  generate
    for (beam = 0; beam < MAX_BEAMS; beam = beam + 1) begin : g_start
      wire [`IZS_BEAM_CNT_W-1:0] index = beam;
      wire added = index >= cfg_beams_old && index < cfg_beams;
      wire taken = emit && emit_kind == JOB_SPECTRUM && emit_beam == beam;
      always @(posedge clk) begin
        if (!rst_n) begin
          start_reg[beam*`IZS_PASSES+:`IZS_PASSES] <= {`IZS_PASSES{1'b0}};
          start_kind_reg[beam*`IZS_PASSES+:`IZS_PASSES] <= {`IZS_PASSES{1'b0}};
        end else if (cfg_run_req) begin
          start_reg[beam*`IZS_PASSES+:`IZS_PASSES] <= ALL_PASSES;
          start_kind_reg[beam*`IZS_PASSES+:`IZS_PASSES] <= ALL_PASSES;
        end else if (apply_change) begin
          start_reg[beam*`IZS_PASSES+:`IZS_PASSES] <=
              start_reg[beam*`IZS_PASSES+:`IZS_PASSES] | pass_change |
              (added || row_change_all || cfg_chg_mask[beam] ? ALL_PASSES : {`IZS_PASSES{1'b0}});
          start_kind_reg[beam*`IZS_PASSES+:`IZS_PASSES] <=
              start_kind_reg[beam*`IZS_PASSES+:`IZS_PASSES] | pass_added |
              (added ? ALL_PASSES : {`IZS_PASSES{1'b0}});
        end else if (taken) begin
          start_reg[beam*`IZS_PASSES+:`IZS_PASSES] <= {`IZS_PASSES{1'b0}};
          start_kind_reg[beam*`IZS_PASSES+:`IZS_PASSES] <= {`IZS_PASSES{1'b0}};
        end
      end
    end
  endgenerate

  // JOB OUTPUT
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid_reg <= 1'b0;
    end else if (slot_free) begin
      job_valid_reg <= emit;
    end
  end

  always @(posedge clk) begin
    if (slot_free && emit) begin
      job_kind_reg <= emit_kind;
      job_dead_reg <= emit_dead;
      job_beam_reg <= emit_beam;
      job_slot_reg <= desc_slot;
      job_last_beat_reg <= desc_last_beat;
      job_sample_reg <= frame_reg;
      job_start_reg <= start_reg[emit_beam*`IZS_PASSES+:`IZS_PASSES];
      job_start_cfg_reg <= start_reg[emit_beam*`IZS_PASSES+:`IZS_PASSES] &
          ~start_kind_reg[emit_beam*`IZS_PASSES+:`IZS_PASSES];
      job_close_pass_reg <= emit_close;
      job_zdm_en_reg <= cfg_zdm_en;
      job_zdm_level_reg <= cfg_zdm_level;
      job_snr_thr_reg <= cfg_snr_thr;
      job_pass_en_reg <= cfg_pass_en;
      job_dec_sum_reg <= cfg_dec_sum;
    end
  end

  // EVENTS
  always @(posedge clk) begin
    if (!rst_n) begin
      missing_reg <= 1'b0;
      bad_reg <= 1'b0;
    end else begin
      missing_reg <= fill;
      bad_reg <= count_bad;
    end
  end

  assign ing_boundary = boundary_reg;
  assign job_valid = job_valid_reg;
  assign job_kind = job_kind_reg;
  assign job_dead = job_dead_reg;
  assign job_beam = job_beam_reg;
  assign job_slot = job_slot_reg;
  assign job_last_beat = job_last_beat_reg;
  assign job_sample = job_sample_reg;
  assign job_start = job_start_reg;
  assign job_start_cfg = job_start_cfg_reg;
  assign job_close_pass = job_close_pass_reg;
  assign job_zdm_en = job_zdm_en_reg;
  assign job_zdm_level = job_zdm_level_reg;
  assign job_snr_thr = job_snr_thr_reg;
  assign job_pass_en = job_pass_en_reg;
  assign job_dec_sum = job_dec_sum_reg;
  assign ev_missing = missing_reg;
  assign ev_bad_beam = bad_reg;
  assign frame_count = count_reg;

  // A STOP request counts as work in its own cycle, so the registered idle status stays low
  // from the next cycle until the tail fill and closes it starts have left.
  assign frame_idle = state_reg == ST_FRAME && !stop_reg && !(cfg_stop_req && active_reg) &&
      !job_valid_reg;

endmodule
