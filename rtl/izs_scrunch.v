// Pass-0 pass-through and time decimation of the row beats by 2^p for passes 1 and up.
`include "izs_defs.vh"

module izs_scrunch #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // CONTROL
    input wire cfg_run_req,

    // ROW BEATS IN
    input  wire                     ing_valid,
    output wire                     ing_ready,
    input  wire [  `IZS_BEAM_W-1:0] ing_beam,
    input  wire [`IZS_SAMPLE_W-1:0] ing_sample,
    input  wire [              6:0] ing_beat,
    input  wire                     ing_last,
    input  wire [             79:0] ing_rows,
    input  wire [              7:0] ing_live,
    input  wire [  `IZS_PASSES-1:0] ing_start,
    input  wire [  `IZS_PASSES-1:0] ing_start_cfg,
    input  wire                     ing_close,
    input  wire [  `IZS_PASSES-1:0] ing_close_pass,
    input  wire [   `IZS_SNR_W-1:0] ing_snr_thr,
    input  wire [  `IZS_PASSES-1:0] ing_pass_en,
    input  wire [  `IZS_PASSES-1:1] ing_dec_sum,
    input  wire [  `IZS_LIVE_W-1:0] ing_live_count,

    // ROW BEATS OUT
    output wire                   scr_valid,
    input  wire                   scr_ready,
    output wire [`IZS_BEAM_W-1:0] scr_beam,
    output wire [`IZS_PASS_W-1:0] scr_pass,
    output wire [ `IZS_BLK_W-1:0] scr_blk,
    output wire [ `IZS_POS_W-1:0] scr_pos,
    output wire [            6:0] scr_beat,
    output wire                   scr_last,
    output wire [           79:0] scr_rows,
    output wire [            7:0] scr_live,
    output wire                   scr_start,
    output wire                   scr_start_cfg,
    output wire                   scr_close,
    output wire                   scr_close_any,
    output wire [ `IZS_SNR_W-1:0] scr_snr_thr,
    output wire [`IZS_LIVE_W-1:0] scr_live_count,

    // STATUS
    output wire scr_idle
);

  `include "izs_mem_map.vh"

  // SIZES
  localparam BEAM_BITS = $clog2(MAX_BEAMS);
  localparam PASSES = `IZS_PASSES;
  localparam DEC = `IZS_PASSES - 1;  // decimated passes
  localparam PASS_W = `IZS_PASS_W;
  localparam STEP_W = `IZS_PASS_W + 1;
  localparam MARK_W = `IZS_BLK_W + `IZS_POS_W;
  localparam BIAS_W = `IZS_POS_W + DEC;
  localparam SUM_W = MARK_W + DEC;
  localparam OUT_W = `IZS_BEAM_W + PASS_W + MARK_W + 7 + 1 + 80 + 8 + 4 + `IZS_SNR_W + `IZS_LIVE_W;
  localparam OUT_DEPTH = 8;
  localparam LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam [LEVEL_W-1:0] REPLAY_ROOM = OUT_DEPTH - 2;
  localparam [PASS_W-1:0] TOP_PASS = DEC;
  localparam [PASS_W-1:0] LAST_PASS = PASSES - 1;
  localparam [STEP_W-1:0] STEP_PASSES = PASSES;
  localparam [STEP_W-1:0] CHECK_APPLY = PASSES + 1;

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_CHECK = 3'd2;
  localparam [2:0] ST_STREAM = 3'd3;
  localparam [2:0] ST_REPLAY = 3'd4;
  localparam [2:0] ST_CLOSE = 3'd5;
  localparam [2:0] ST_CLOSE_END = 3'd6;

  reg [2:0] state_reg;
  reg [STEP_W-1:0] step_reg;  // pass walk of a close or a shut check

  // INPUT REGISTER
  // Row beats pass a register slice before any logic, because hold repair pads every input path
  // against the clock tree and leaves too little of the cycle behind the port. RUN is delayed by
  // the same cycle, so it keeps its place among the beats.
  localparam IN_W = `IZS_BEAM_W + SUM_W + 7 + 80 + 8 + 3 * PASSES + 1 + PASSES + `IZS_SNR_W + DEC +
      `IZS_LIVE_W;

  wire in_valid;
  wire in_ready;
  wire [IN_W-1:0] in_bundle;
  wire [`IZS_BEAM_W-1:0] in_beam;
  wire [SUM_W-1:0] in_sample;
  wire [6:0] in_beat;
  wire [79:0] in_rows;
  wire [7:0] in_live;
  wire [PASSES-1:0] in_start;
  wire [PASSES-1:0] in_start_cfg;
  wire in_close;
  wire [PASSES-1:0] in_close_pass;
  wire [`IZS_SNR_W-1:0] in_snr_thr;
  wire [PASSES-1:0] in_pass_en;
  wire [DEC:1] in_dec_sum;
  wire [`IZS_LIVE_W-1:0] in_live_count;
  reg run_req_reg;

  izs_skid #(
      .WIDTH(IN_W)
  ) u_in (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(ing_valid),
      .s_ready(ing_ready),
      .s_data({
        ing_beam,
        ing_sample[SUM_W-1:0],
        ing_beat,
        ing_rows,
        ing_live,
        ing_start,
        ing_start_cfg,
        ing_close,
        ing_close_pass,
        ing_snr_thr,
        ing_pass_en,
        ing_dec_sum,
        ing_live_count
      }),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data(in_bundle)
  );

  assign {in_beam, in_sample, in_beat, in_rows, in_live, in_start, in_start_cfg, in_close,
          in_close_pass, in_snr_thr, in_pass_en, in_dec_sum, in_live_count} = in_bundle;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_req_reg <= 1'b0;
    end else begin
      run_req_reg <= cfg_run_req;
    end
  end

  // One-hot mask of a pass, and the flag of a pass in a per-pass vector. Pass fields reach past
  // the last pass, so these selects read zero there.
  function [PASSES-1:0] pass_mask;
    input [PASS_W-1:0] pass;
    integer q;
    begin
      for (q = 0; q < PASSES; q = q + 1) begin
        pass_mask[q] = pass == q[PASS_W-1:0];
      end
    end
  endfunction

  function pass_flag;
    input [PASSES-1:0] flags;
    input [PASS_W-1:0] pass;
    begin
      pass_flag = |(flags & pass_mask(pass));
    end
  endfunction

  // Lowest decimated pass of a mask.
  function [PASS_W-1:0] lowest_pass;
    input [DEC:1] mask;
    integer q;
    begin
      lowest_pass = TOP_PASS;
      for (q = DEC; q >= 1; q = q - 1) begin
        if (mask[q]) lowest_pass = q[PASS_W-1:0];
      end
    end
  endfunction

  // Mark offset 1023 phi, so that (n + bias) >> p is the block mark k + c of the pass-p sample
  // that native n completes.
  function [BIAS_W-1:0] mark_bias;
    input [`IZS_BEAM_W-1:0] beam;
    input [PASS_W-1:0] pass;
    begin
      mark_bias = ({{DEC{1'b0}}, izs_block_phase(beam, pass)} << pass) -
          {{DEC{1'b0}}, izs_sample_phase(beam, pass)};
    end
  endfunction

  // SPECTRUM CAPTURE
  // The header is taken in the cycle before setup. After a replay this is the cycle of its last
  // read, so the next spectrum follows without a gap.
  reg [BEAM_BITS-1:0] beam_reg;
  reg [SUM_W-1:0] sample_reg;
  reg [DEC-1:0] offset_reg;  // (n - b) mod 32, the native's phase in every pass
  reg [BIAS_W-1:0] bias_reg[0:PASSES-1];
  reg [PASSES-1:0] start_in_reg;
  reg [PASSES-1:0] kind_in_reg;
  reg [PASSES-1:0] pass_en_reg;
  reg [DEC:1] dec_sum_reg;
  reg [`IZS_SNR_W-1:0] snr_reg;
  reg [`IZS_LIVE_W-1:0] live_count_reg;
  reg [PASSES-1:0] close_pass_reg;

  wire replay_last;
  wire head_take = in_valid && (state_reg == ST_IDLE || replay_last);
  wire [`IZS_POS_W-1:0] top_phase = izs_sample_phase(in_beam, TOP_PASS);
  wire [DEC-1:0] offset_in = in_sample[DEC-1:0] - top_phase[DEC-1:0];

  integer cp;
  always @(posedge clk) begin
    if (head_take) begin
      beam_reg       <= in_beam[BEAM_BITS-1:0];
      sample_reg     <= in_sample;
      offset_reg     <= offset_in;
      start_in_reg   <= in_start;
      kind_in_reg    <= in_start & ~in_start_cfg;
      pass_en_reg    <= in_pass_en;
      dec_sum_reg    <= in_dec_sum;
      snr_reg        <= in_snr_thr;
      live_count_reg <= in_live_count;
      close_pass_reg <= in_close_pass;
      for (cp = 0; cp < PASSES; cp = cp + 1) begin
        bias_reg[cp] <= mark_bias(in_beam, cp[PASS_W-1:0]);
      end
    end
  end

  // PER-BEAM FLAGS
  // Samples of pass p are tracked from their first native constituent: have (every constituent
  // arrived with the pass enabled), begins (a data start at the first constituent) and mixed (a
  // start after it).
  reg [DEC:1] have_reg[0:MAX_BEAMS-1];
  reg [DEC:1] begins_reg[0:MAX_BEAMS-1];
  reg [DEC:1] mixed_reg[0:MAX_BEAMS-1];
  reg [PASSES-1:0] carry_reg[0:MAX_BEAMS-1];  // next sent sample is a data start
  reg [PASSES-1:0] sent_reg[0:MAX_BEAMS-1];  // a sample was sent since the last close
  reg [PASSES-1:0] open_reg[0:MAX_BEAMS-1];  // the last sent sample did not end its block

  // A pass whose block was still open at its last close is shut until a sample outside that
  // block comes. Its close mark keeps the block, because nothing is sent while it is shut.
  reg [PASSES-1:0] shut_reg[0:MAX_BEAMS-1];

  // A kind bit marks a start of type start among the starts of the flag with the same name. Kinds
  // merge by OR, because a start of type start wins over a configuration start on one sample.
  reg [DEC:1] begins_kind_reg[0:MAX_BEAMS-1];
  reg [DEC:1] mixed_kind_reg[0:MAX_BEAMS-1];
  reg [PASSES-1:0] carry_kind_reg[0:MAX_BEAMS-1];

  // SETUP
  reg [DEC:1] first;
  reg [DEC:1] complete;
  reg [DEC:1] discard;
  reg [PASSES*MARK_W-1:0] marks_now;
  reg [PASSES-1:0] ends_now;
  reg [DEC-1:0] residue_mask;
  reg [SUM_W-1:0] mark_sum;
  reg [SUM_W-1:0] mark_shift;
  integer sp;

  always @(*) begin
    for (sp = 1; sp <= DEC; sp = sp + 1) begin
      residue_mask = {DEC{1'b1}} >> (DEC - sp);
      first[sp] = (offset_reg & residue_mask) == {DEC{1'b0}};
      complete[sp] = (offset_reg & residue_mask) == residue_mask;

      // A close discards the samples of a pass only when every pass above it closes too,
      // because the higher passes are built from them.
      discard[sp] = (close_pass_reg >> sp) == ({PASSES{1'b1}} >> sp);
    end
    for (sp = 0; sp < PASSES; sp = sp + 1) begin
      mark_sum = sample_reg + {{(SUM_W - BIAS_W) {1'b0}}, bias_reg[sp]};
      mark_shift = mark_sum >> sp;
      marks_now[sp*MARK_W+:MARK_W] = mark_shift[MARK_W-1:0];
      ends_now[sp] = mark_shift[`IZS_POS_W-1:0] == {`IZS_POS_W{1'b1}};
    end
  end

  // Clear have on every spectrum of a disabled pass, so the sample that straddles the enable is
  // never sent. Its data start of type start then moves on to the next sample.
  wire [DEC:1] have_now = (have_reg[beam_reg] | first) & pass_en_reg[DEC:1];
  wire [DEC:1] begins_now = first & start_in_reg[DEC:1] | ~first & begins_reg[beam_reg];
  wire [DEC:1] mixed_now = ~first & (mixed_reg[beam_reg] | start_in_reg[DEC:1]);
  wire [PASSES-1:0] carry_now = carry_reg[beam_reg];
  wire [DEC:1] exists = complete & have_now;
  wire [PASSES-1:0] send_now = {exists & pass_en_reg[DEC:1], pass_en_reg[0]};
  wire [PASSES-1:0] begins_all = {begins_now, start_in_reg[0]};
  wire [PASSES-1:0] mixed_all = {mixed_now, 1'b0};
  wire [PASSES-1:0] start_now = (begins_all | carry_now) & ~mixed_all;

  // SHUT BLOCKS
  // A shut pass sends nothing of its closed block, so a return inside the block keeps its carried
  // data start for the first sample of the next block.
  reg [PASSES-1:0] hold_reg;
  wire [PASSES-1:0] check_now = shut_reg[beam_reg] & send_now;
  wire check_apply = state_reg == ST_CHECK && step_reg == CHECK_APPLY;
  wire flag_update = state_reg == ST_SETUP && check_now == {PASSES{1'b0}} || check_apply;
  wire [PASSES-1:0] send_kept = send_now & ~(check_apply ? hold_reg : {PASSES{1'b0}});

  // A mixed sample is sent without data and hands its data start on to the next sample.
  wire [PASSES-1:0] carry_next = mixed_all | carry_now & ~(send_kept & start_now);

  // START KINDS
  wire [DEC:1] begins_kind_now = first & kind_in_reg[DEC:1] | ~first & begins_kind_reg[beam_reg];
  wire [DEC:1] mixed_kind_now = ~first & (mixed_kind_reg[beam_reg] | kind_in_reg[DEC:1]);
  wire [PASSES-1:0] carry_kind_now = carry_kind_reg[beam_reg];
  wire [PASSES-1:0] start_kind_now = ({begins_kind_now, kind_in_reg[0]} | carry_kind_now) &
      start_now;
  wire [PASSES-1:0] carry_kind_next = {mixed_kind_now, 1'b0} |
      carry_kind_now & ~(send_kept & start_now);

  // PLAN
  // Everything the output beats carry is held here from setup, so a capture during the last
  // replay read leaves the beats of the replay intact.
  reg [PASSES-1:0] send_reg;
  reg [PASSES-1:0] nodata_reg;
  reg [PASSES-1:0] out_start_reg;
  reg [PASSES-1:0] out_start_cfg_reg;
  reg [MARK_W-1:0] mark_reg[0:PASSES-1];
  reg [BEAM_BITS-1:0] out_beam_reg;
  reg [`IZS_SNR_W-1:0] out_snr_reg;
  reg [`IZS_LIVE_W-1:0] out_live_count_reg;

  integer pp;
  always @(posedge clk) begin
    if (state_reg == ST_SETUP) begin
      send_reg           <= send_now;
      nodata_reg         <= mixed_all;
      out_start_reg      <= start_now;
      out_start_cfg_reg  <= start_now & ~start_kind_now;
      out_beam_reg       <= beam_reg;
      out_snr_reg        <= snr_reg;
      out_live_count_reg <= live_count_reg;
      for (pp = 0; pp < PASSES; pp = pp + 1) begin
        mark_reg[pp] <= marks_now[pp*MARK_W+:MARK_W];
      end
    end else if (check_apply) begin
      send_reg <= send_kept;
    end
  end

  // OUTPUT QUEUE
  wire out_s_valid;
  wire out_s_ready;
  reg [OUT_W-1:0] out_s_data;
  wire [OUT_W-1:0] out_m_data;
  wire [LEVEL_W-1:0] out_level;

  // COUNTERS
  reg [6:0] beat_reg;
  reg [PASS_W-1:0] pass_reg;
  reg [DEC:1] replay_mask_reg;
  reg [PASS_W-1:0] table_pass_reg;
  reg table_done_reg;
  reg close_read_reg;

  wire stream_ready = state_reg == ST_STREAM && (!send_reg[0] || out_s_ready);
  wire stream_take = stream_ready && in_valid;
  wire close_take = state_reg == ST_CLOSE_END;
  assign in_ready = stream_ready || close_take;

  // DECIMATION STAGES
  // Stage p pairs pass-(p-1) samples into pass-p samples two cycles after they arrive. Each stage
  // carries the beam, phase and mode of its beats, so the next spectrum can start while the
  // last beats of a spectrum are still in the stages.
  wire stage_valid[0:DEC];
  wire [6:0] stage_beat[0:DEC];
  wire [BEAM_BITS-1:0] stage_beam[0:DEC];
  wire [DEC-1:0] stage_offset[0:DEC];
  wire [DEC:1] stage_sum[0:DEC];
  wire [79:0] stage_rows[0:DEC];
  wire [79:0] ready_rows[1:DEC];
  wire [DEC:1] ready_write;
  wire [DEC:1] stage_busy;
  wire replay_issue;

  assign stage_valid[0]  = stream_take;
  assign stage_beat[0]   = in_beat;
  assign stage_beam[0]   = beam_reg;
  assign stage_offset[0] = offset_reg;
  assign stage_sum[0]    = dec_sum_reg;
  assign stage_rows[0]   = in_rows;

  genvar gp;
  generate
    for (gp = 1; gp <= DEC; gp = gp + 1) begin : g_stage
      localparam [PASS_W-1:0] STAGE_PASS = gp;

      izs_scrunch_stage #(
          .MAX_BEAMS(MAX_BEAMS),
          .PASS(gp)
      ) u_stage (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(stage_valid[gp-1]),
          .in_beat(stage_beat[gp-1]),
          .in_beam(stage_beam[gp-1]),
          .in_offset(stage_offset[gp-1]),
          .in_sum(stage_sum[gp-1]),
          .in_rows(stage_rows[gp-1]),
          .out_valid(stage_valid[gp]),
          .out_beat(stage_beat[gp]),
          .out_beam(stage_beam[gp]),
          .out_offset(stage_offset[gp]),
          .out_sum(stage_sum[gp]),
          .out_rows(stage_rows[gp]),
          .replay_read(replay_issue && pass_reg == STAGE_PASS),
          .replay_beat(beat_reg),
          .replay_rows(ready_rows[gp]),
          .ready_write(ready_write[gp]),
          .busy(stage_busy[gp])
      );
    end
  endgenerate

  wire unused_last_stage = &{1'b0, stage_valid[DEC], stage_beat[DEC], stage_beam[DEC],
                             stage_offset[DEC], stage_sum[DEC], stage_rows[DEC]};

  // LIVE BITS
  // The live bit of a decimated row is that of the later sample, the spectrum just streamed.
  wire [7:0] live_rdata;

  izs_ram_sp #(
      .WIDTH(8),
      .DEPTH(`IZS_ROW_BEATS)
  ) u_live (
      .clk(clk),
      .en(stream_take || replay_issue),
      .we(stream_take),
      .addr(stream_take ? in_beat : beat_reg),
      .wdata(in_live),
      .rdata(live_rdata)
  );

  // CLOSE MARKS
  // Block and position of the last sample sent per (beam, pass), read back for close tokens.
  wire [PASS_W-1:0] step_pass = step_reg[PASS_W-1:0];
  wire step_in_passes = step_reg < STEP_PASSES;
  wire [PASSES-1:0] close_marks = close_pass_reg & sent_reg[beam_reg];
  wire table_send = pass_flag(send_reg, table_pass_reg);
  wire step_close = pass_flag(close_marks, step_pass);
  wire step_check = pass_flag(check_now, step_pass);
  wire mark_write = state_reg == ST_STREAM && table_send && !table_done_reg;
  wire mark_read = state_reg == ST_CLOSE && !close_read_reg && step_in_passes && step_close;
  wire check_read = state_reg == ST_CHECK && step_in_passes && step_check;
  wire [MARK_W-1:0] mark_rdata;

  // PASS SELECTS
  reg check_read_reg;
  reg [PASS_W-1:0] check_pass_reg;
  reg replay_push_reg;
  reg [6:0] replay_beat_reg;
  reg [PASS_W-1:0] replay_pass_reg;
  reg [MARK_W-1:0] table_mark;
  reg [`IZS_BLK_W-1:0] check_blk;
  reg [MARK_W-1:0] replay_mark;
  reg [79:0] replay_rows;
  integer sq;

  always @(*) begin
    table_mark  = {MARK_W{1'b0}};
    check_blk   = {`IZS_BLK_W{1'b0}};
    replay_mark = {MARK_W{1'b0}};
    replay_rows = 80'd0;
    for (sq = 0; sq < PASSES; sq = sq + 1) begin
      if (table_pass_reg == sq[PASS_W-1:0]) table_mark = mark_reg[sq];
      if (check_pass_reg == sq[PASS_W-1:0]) check_blk = mark_reg[sq][MARK_W-1:`IZS_POS_W];
      if (replay_pass_reg == sq[PASS_W-1:0]) replay_mark = mark_reg[sq];
    end
    for (sq = 1; sq <= DEC; sq = sq + 1) begin
      if (replay_pass_reg == sq[PASS_W-1:0]) replay_rows = ready_rows[sq];
    end
  end

  izs_ram_sp #(
      .WIDTH(MARK_W),
      .DEPTH(MAX_BEAMS * `IZS_PASS_ROWS)
  ) u_mark (
      .clk(clk),
      .en(mark_write || mark_read || check_read),
      .we(mark_write),
      .addr(mark_write ? `IZS_STREAM(beam_reg, table_pass_reg) : `IZS_STREAM(beam_reg, step_pass)),
      .wdata(table_mark),
      .rdata(mark_rdata)
  );

  // A sample of a shut pass is held when its block is the one closed.
  wire check_hit = check_read_reg && mark_rdata[MARK_W-1:`IZS_POS_W] == check_blk;

  always @(posedge clk) begin
    if (!rst_n) begin
      check_read_reg <= 1'b0;
      hold_reg <= {PASSES{1'b0}};
    end else begin
      check_read_reg <= check_read;
      if (state_reg == ST_SETUP) begin
        hold_reg <= {PASSES{1'b0}};
      end else if (check_hit) begin
        hold_reg <= hold_reg | pass_mask(check_pass_reg);
      end
    end
  end

  always @(posedge clk) begin
    check_pass_reg <= step_pass;
  end

  // REPLAY
  // Passes go out in rising order after the pass-0 beats of their spectrum. A read waits while
  // its stage writes, which happens only in the few cycles after the last beat comes in.
  wire [PASSES-1:0] replay_pass_mask = pass_mask(pass_reg);
  wire [DEC:1] mask_after = replay_mask_reg & ~replay_pass_mask[DEC:1];

  wire replay_port_busy = pass_flag({ready_write, 1'b0}, pass_reg);

  assign replay_issue = state_reg == ST_REPLAY && out_level < REPLAY_ROOM && !replay_port_busy;
  assign replay_last  = replay_issue && beat_reg == 7'd127 && mask_after == {DEC{1'b0}};

  always @(posedge clk) begin
    replay_beat_reg <= beat_reg;
    replay_pass_reg <= pass_reg;
  end

  // SEQUENCER
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      beat_reg <= 7'd0;
      pass_reg <= {PASS_W{1'b0}};
      replay_mask_reg <= {DEC{1'b0}};
      table_pass_reg <= {PASS_W{1'b0}};
      table_done_reg <= 1'b0;
      step_reg <= {STEP_W{1'b0}};
      close_read_reg <= 1'b0;
      replay_push_reg <= 1'b0;
    end else begin
      replay_push_reg <= replay_issue;
      case (state_reg)
        ST_IDLE: begin
          if (head_take) begin
            state_reg <= in_close ? ST_CLOSE : ST_SETUP;
            step_reg <= {STEP_W{1'b0}};
            close_read_reg <= 1'b0;
          end
        end
        ST_SETUP: begin
          state_reg <= check_now != {PASSES{1'b0}} ? ST_CHECK : ST_STREAM;
          step_reg <= {STEP_W{1'b0}};
          beat_reg <= 7'd0;
          table_pass_reg <= {PASS_W{1'b0}};
          table_done_reg <= 1'b0;
        end
        ST_CHECK: begin
          step_reg <= step_reg + 1'b1;
          if (check_apply) begin
            state_reg <= ST_STREAM;
          end
        end
        ST_STREAM: begin
          if (!table_done_reg) begin
            table_pass_reg <= table_pass_reg + 1'b1;
            table_done_reg <= table_pass_reg == LAST_PASS;
          end
          if (stream_take) begin
            beat_reg <= beat_reg + 1'b1;
            if (beat_reg == 7'd127) begin
              if (send_reg[DEC:1] != {DEC{1'b0}}) begin
                state_reg <= ST_REPLAY;
                replay_mask_reg <= send_reg[DEC:1];
                pass_reg <= lowest_pass(send_reg[DEC:1]);
              end else begin
                state_reg <= ST_IDLE;
              end
            end
          end
        end
        ST_REPLAY: begin
          if (replay_issue) begin
            beat_reg <= beat_reg + 1'b1;
            if (beat_reg == 7'd127) begin
              replay_mask_reg <= mask_after;
              pass_reg <= lowest_pass(mask_after);
            end
          end
          if (replay_last) begin
            state_reg <= !in_valid ? ST_IDLE : in_close ? ST_CLOSE : ST_SETUP;
            step_reg <= {STEP_W{1'b0}};
            close_read_reg <= 1'b0;
          end
        end
        ST_CLOSE: begin
          if (close_read_reg) begin
            if (out_s_ready) begin
              close_read_reg <= 1'b0;
              step_reg <= step_reg + 1'b1;
            end
          end else if (mark_read) begin
            close_read_reg <= 1'b1;
          end else if (step_reg == STEP_PASSES) begin
            state_reg <= ST_CLOSE_END;
          end else begin
            step_reg <= step_reg + 1'b1;
          end
        end
        default: begin
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // FLAG UPDATE
  integer bi;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (bi = 0; bi < MAX_BEAMS; bi = bi + 1) begin
        have_reg[bi] <= {DEC{1'b0}};
        begins_reg[bi] <= {DEC{1'b0}};
        mixed_reg[bi] <= {DEC{1'b0}};
        carry_reg[bi] <= {PASSES{1'b0}};
        begins_kind_reg[bi] <= {DEC{1'b0}};
        mixed_kind_reg[bi] <= {DEC{1'b0}};
        carry_kind_reg[bi] <= {PASSES{1'b0}};
        sent_reg[bi] <= {PASSES{1'b0}};
        open_reg[bi] <= {PASSES{1'b0}};
      end
    end else if (flag_update) begin
      have_reg[beam_reg] <= have_now;
      begins_reg[beam_reg] <= begins_now;
      mixed_reg[beam_reg] <= mixed_now;
      carry_reg[beam_reg] <= carry_next;
      begins_kind_reg[beam_reg] <= begins_kind_now;
      mixed_kind_reg[beam_reg] <= mixed_kind_now;
      carry_kind_reg[beam_reg] <= carry_kind_next;
      sent_reg[beam_reg] <= sent_reg[beam_reg] | send_kept;
      open_reg[beam_reg] <= open_reg[beam_reg] & ~send_kept | send_kept & ~ends_now;
    end else if (close_take) begin
      have_reg[beam_reg] <= have_reg[beam_reg] & ~discard;
      carry_reg[beam_reg] <= carry_reg[beam_reg] | close_pass_reg;
      carry_kind_reg[beam_reg] <= carry_kind_reg[beam_reg] | close_pass_reg;
      sent_reg[beam_reg] <= sent_reg[beam_reg] & ~close_pass_reg;
      open_reg[beam_reg] <= open_reg[beam_reg] & ~close_pass_reg;
    end
  end

  // RUN clears every shut flag, because block numbers start again and an old one could match.
  integer si;
  always @(posedge clk) begin
    if (!rst_n || run_req_reg) begin
      for (si = 0; si < MAX_BEAMS; si = si + 1) begin
        shut_reg[si] <= {PASSES{1'b0}};
      end
    end else if (flag_update) begin
      shut_reg[beam_reg] <= shut_reg[beam_reg] & ~send_kept;
    end else if (close_take) begin
      shut_reg[beam_reg] <= shut_reg[beam_reg] | close_pass_reg & open_reg[beam_reg];
    end
  end

  // OUTPUT BEATS
  wire stream_push = stream_take && send_reg[0];

  assign out_s_valid = stream_push || replay_push_reg || close_read_reg;

  always @(*) begin
    if (replay_push_reg) begin
      out_s_data = {
        {{(`IZS_BEAM_W - BEAM_BITS) {1'b0}}, out_beam_reg},
        replay_pass_reg,
        replay_mark,
        replay_beat_reg,
        replay_beat_reg == 7'd127,
        pass_flag(nodata_reg, replay_pass_reg) ? 80'd0 : replay_rows,
        live_rdata,
        pass_flag(out_start_reg, replay_pass_reg),
        pass_flag(out_start_cfg_reg, replay_pass_reg),
        1'b0,
        1'b0,
        out_snr_reg,
        out_live_count_reg
      };
    end else if (state_reg == ST_CLOSE) begin
      out_s_data = {
        {{(`IZS_BEAM_W - BEAM_BITS) {1'b0}}, beam_reg},
        step_pass,
        mark_rdata,
        7'd0,
        1'b1,
        80'd0,
        8'd0,
        1'b0,
        1'b0,
        1'b1,
        pass_flag(open_reg[beam_reg], step_pass),
        snr_reg,
        live_count_reg
      };
    end else begin
      out_s_data = {
        {{(`IZS_BEAM_W - BEAM_BITS) {1'b0}}, out_beam_reg},
        {PASS_W{1'b0}},
        mark_reg[0],
        in_beat,
        in_beat == 7'd127,
        in_rows,
        in_live,
        out_start_reg[0],
        out_start_cfg_reg[0],
        1'b0,
        1'b0,
        out_snr_reg,
        out_live_count_reg
      };
    end
  end

  izs_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(out_s_valid),
      .s_ready(out_s_ready),
      .s_data(out_s_data),
      .m_valid(scr_valid),
      .m_ready(scr_ready),
      .m_data(out_m_data),
      .level(out_level)
  );

  assign {scr_beam, scr_pass, scr_blk, scr_pos, scr_beat, scr_last, scr_rows, scr_live, scr_start,
          scr_start_cfg, scr_close, scr_close_any, scr_snr_thr, scr_live_count} = out_m_data;

  wire unused_bits = &{1'b0, ing_last, ing_sample[`IZS_SAMPLE_W-1:SUM_W], top_phase[`IZS_POS_W-1:DEC],
                       mark_shift[SUM_W-1:MARK_W], replay_pass_mask[0]};

  // STATUS
  reg scr_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scr_idle_reg <= 1'b1;
    end else begin
      scr_idle_reg <= !in_valid && state_reg == ST_IDLE && stage_busy == {DEC{1'b0}} &&
          !replay_push_reg && out_level == {LEVEL_W{1'b0}};
    end
  end

  assign scr_idle = scr_idle_reg;

endmodule
