// Pass-0 pass-through and time decimation by 2, 4 and 8 of the row beats.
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
    input  wire [              3:0] ing_start,
    input  wire [              3:0] ing_start_cfg,
    input  wire                     ing_close,
    input  wire [              3:0] ing_close_pass,
    input  wire [   `IZS_SNR_W-1:0] ing_snr_thr,
    input  wire [              3:0] ing_pass_en,
    input  wire [              3:1] ing_dec_sum,
    input  wire [  `IZS_LIVE_W-1:0] ing_live_count,

    // ROW BEATS OUT
    output wire                   scr_valid,
    input  wire                   scr_ready,
    output wire [`IZS_BEAM_W-1:0] scr_beam,
    output wire [            1:0] scr_pass,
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

  // SIZES
  localparam BEAM_BITS = $clog2(MAX_BEAMS);
  localparam ACC_DEPTH = MAX_BEAMS * `IZS_ROW_BEATS;
  localparam ACC_ADDR_W = BEAM_BITS + 7;
  localparam SAMPLE_W = `IZS_SAMPLE_W;
  localparam MARK_W = `IZS_BLK_W + `IZS_POS_W;
  localparam OUT_W = `IZS_BEAM_W + 2 + MARK_W + 7 + 1 + 80 + 8 + 4 + `IZS_SNR_W + `IZS_LIVE_W;
  localparam OUT_DEPTH = 8;
  localparam LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam [LEVEL_W-1:0] REPLAY_ROOM = OUT_DEPTH - 2;
  localparam DRAIN_CYCLES = 4'd8;

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_STREAM = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_REPLAY = 3'd4;
  localparam [2:0] ST_CLOSE = 3'd5;
  localparam [2:0] ST_CLOSE_END = 3'd6;
  localparam [2:0] ST_CHECK = 3'd7;
  localparam [2:0] CHECK_APPLY = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] step_reg;  // pass walk of a close or a shut check

  // SPECTRUM REGISTERS
  reg [BEAM_BITS-1:0] beam_reg;
  reg [SAMPLE_W-1:0] sample_reg;
  reg [13:0] bias1_reg;
  reg [13:0] bias2_reg;
  reg [13:0] bias3_reg;
  reg [3:0] start_in_reg;
  reg [3:0] kind_in_reg;
  reg [3:0] pass_en_reg;
  reg [3:1] dec_sum_reg;
  reg [`IZS_SNR_W-1:0] snr_reg;
  reg [`IZS_LIVE_W-1:0] live_count_reg;
  reg [3:0] close_pass_reg;

  // PER-BEAM FLAGS
  // Samples of pass p are tracked from their first native constituent: have (every constituent
  // arrived with the pass enabled), begins (a data start at the first constituent) and mixed (a
  // start after it).
  reg [3:1] have_reg[0:MAX_BEAMS-1];
  reg [3:1] begins_reg[0:MAX_BEAMS-1];
  reg [3:1] mixed_reg[0:MAX_BEAMS-1];
  reg [3:0] carry_reg[0:MAX_BEAMS-1];  // next sent sample is a data start
  reg [3:0] sent_reg[0:MAX_BEAMS-1];  // a sample was sent since the last close
  reg [3:0] open_reg[0:MAX_BEAMS-1];  // the last sent sample did not end its block

  // A pass whose block was still open at its last close is shut until a sample outside that
  // block comes. Its close mark keeps the block, because nothing is sent while it is shut.
  reg [3:0] shut_reg[0:MAX_BEAMS-1];

  // A kind bit marks a start of type start among the starts of the flag with the same name. Kinds
  // merge by OR, because a start of type start wins over a configuration start on one sample.
  reg [3:1] begins_kind_reg[0:MAX_BEAMS-1];
  reg [3:1] mixed_kind_reg[0:MAX_BEAMS-1];
  reg [3:0] carry_kind_reg[0:MAX_BEAMS-1];

  // PLAN
  reg [3:0] send_reg;
  reg [3:0] nodata_reg;
  reg [3:0] out_start_reg;
  reg [3:0] out_start_cfg_reg;
  reg [3:1] store_reg;
  reg [3:1] combine_reg;
  reg [MARK_W-1:0] mark_reg[0:3];

  // SETUP
  wire [2:0] phase = sample_reg[2:0] - beam_reg[2:0];
  wire [3:1] first = {phase == 3'd0, phase[1:0] == 2'd0, !phase[0]};
  wire [3:1] complete = {phase == 3'd7, phase[1:0] == 2'd3, phase[0]};
  wire [3:1] store = {phase == 3'd3, phase[1:0] == 2'd1, !phase[0]};

  // Clear have on every spectrum of a disabled pass, so the sample that straddles the enable is
  // never sent. Its data start of type start then moves on to the next sample.
  wire [3:1] have_now = (have_reg[beam_reg] | first) & pass_en_reg[3:1];
  wire [3:1] begins_now = first & start_in_reg[3:1] | ~first & begins_reg[beam_reg];
  wire [3:1] mixed_now = ~first & (mixed_reg[beam_reg] | start_in_reg[3:1]);
  wire [3:0] carry_now = carry_reg[beam_reg];
  wire [3:1] exists = complete & have_now;
  wire [3:0] send_now = {exists & pass_en_reg[3:1], pass_en_reg[0]};
  wire [3:0] begins_all = {begins_now, start_in_reg[0]};
  wire [3:0] mixed_all = {mixed_now, 1'b0};
  wire [3:0] start_now = (begins_all | carry_now) & ~mixed_all;

  // SHUT BLOCKS
  // A shut pass sends nothing of its closed block, so a return inside the block keeps its carried
  // data start for the first sample of the next block.
  reg [3:0] hold_reg;
  wire [3:0] check_now = shut_reg[beam_reg] & send_now;
  wire check_apply = state_reg == ST_CHECK && step_reg == CHECK_APPLY;
  wire flag_update = state_reg == ST_SETUP && check_now == 4'd0 || check_apply;
  wire [3:0] send_kept = send_now & ~(check_apply ? hold_reg : 4'd0);

  // A mixed sample is sent without data and hands its data start on to the next sample.
  wire [3:0] carry_next = mixed_all | carry_now & ~(send_kept & start_now);

  // START KINDS
  wire [3:1] begins_kind_now = first & kind_in_reg[3:1] | ~first & begins_kind_reg[beam_reg];
  wire [3:1] mixed_kind_now = ~first & (mixed_kind_reg[beam_reg] | kind_in_reg[3:1]);
  wire [3:0] carry_kind_now = carry_kind_reg[beam_reg];
  wire [3:0] start_kind_now = ({begins_kind_now, kind_in_reg[0]} | carry_kind_now) & start_now;
  wire [3:0] carry_kind_next = {mixed_kind_now, 1'b0} | carry_kind_now & ~(send_kept & start_now);

  // Block mark of the completed sample: k + c = (n + 1023 phi + 1 - 2^p) >> p.
  // The offsets are taken from the beam at capture, so setup holds a single wide add.
  wire [13:0] bias1_in = {3'd0, ing_beam[0], 10'd0} - {13'd0, ing_beam[0]} - 14'd1;
  wire [13:0] bias2_in = {2'd0, ing_beam[1:0], 10'd0} - {12'd0, ing_beam[1:0]} - 14'd3;
  wire [13:0] bias3_in = {1'd0, ing_beam[2:0], 10'd0} - {11'd0, ing_beam[2:0]} - 14'd7;
  wire [SAMPLE_W-1:0] sum1 = sample_reg + {{(SAMPLE_W - 14) {bias1_reg[13]}}, bias1_reg};
  wire [SAMPLE_W-1:0] sum2 = sample_reg + {{(SAMPLE_W - 14) {bias2_reg[13]}}, bias2_reg};
  wire [SAMPLE_W-1:0] sum3 = sample_reg + {{(SAMPLE_W - 14) {bias3_reg[13]}}, bias3_reg};
  wire [MARK_W-1:0] mark0 = sample_reg[MARK_W-1:0];
  wire [MARK_W-1:0] mark1 = sum1[MARK_W:1];
  wire [MARK_W-1:0] mark2 = sum2[MARK_W+1:2];
  wire [MARK_W-1:0] mark3 = sum3[MARK_W+2:3];
  wire unused_sums = &{1'b0, sum1[SAMPLE_W-1:MARK_W+1], sum1[0], sum2[SAMPLE_W-1:MARK_W+2],
                       sum2[1:0], sum3[SAMPLE_W-1:MARK_W+3], sum3[2:0], sample_reg[SAMPLE_W-1:MARK_W]};

  // OUTPUT QUEUE
  wire out_s_valid;
  wire out_s_ready;
  reg [OUT_W-1:0] out_s_data;
  wire [OUT_W-1:0] out_m_data;
  wire [LEVEL_W-1:0] out_level;

  // COUNTERS
  reg [7:0] beat_reg;
  reg [3:0] drain_reg;
  reg [1:0] pass_reg;
  reg [3:1] replay_mask_reg;
  reg [1:0] table_pass_reg;
  reg table_done_reg;
  reg close_read_reg;

  wire stream_ready = state_reg == ST_STREAM && (!send_reg[0] || out_s_ready);
  wire stream_take = stream_ready && ing_valid;
  wire close_take = state_reg == ST_CLOSE_END;
  assign ing_ready = stream_ready || close_take;

  // ACCUMULATOR PIPELINE
  // Accumulator p is touched only in stage 2p-2, so one access per cycle suffices in each RAM.
  reg [5:0] pipe_valid_reg;
  reg [6:0] pipe_beat_reg[0:5];
  reg [79:0] rows0_reg;
  reg [79:0] rows1_reg;
  reg [79:0] rows1_hold_reg;
  reg [79:0] rows2_reg;
  reg [79:0] rows2_hold_reg;
  reg [79:0] rows3_reg;
  wire [79:0] acc_rdata[1:3];

  function [79:0] combine;
    input [79:0] early;
    input [79:0] late;
    input sum_mode;
    integer i;
    reg [10:0] total;
    begin
      for (i = 0; i < 8; i = i + 1) begin
        total = {1'b0, early[10*i+:10]} + {1'b0, late[10*i+:10]};
        if (sum_mode) combine[10*i+:10] = total[10] ? 10'h3FF : total[9:0];
        else combine[10*i+:10] = total[10:1] + {9'd0, total[0]};
      end
    end
  endfunction

  wire [79:0] rows1_next = combine(acc_rdata[1], rows0_reg, dec_sum_reg[1]);
  wire [79:0] rows2_next = combine(acc_rdata[2], rows1_hold_reg, dec_sum_reg[2]);
  wire [79:0] rows3_next = combine(acc_rdata[3], rows2_hold_reg, dec_sum_reg[3]);

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid_reg <= 6'd0;
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[4:0], stream_take};
    end
  end

  always @(posedge clk) begin
    pipe_beat_reg[0] <= ing_beat;
    pipe_beat_reg[1] <= pipe_beat_reg[0];
    pipe_beat_reg[2] <= pipe_beat_reg[1];
    pipe_beat_reg[3] <= pipe_beat_reg[2];
    pipe_beat_reg[4] <= pipe_beat_reg[3];
    pipe_beat_reg[5] <= pipe_beat_reg[4];
    rows0_reg <= ing_rows;
    rows1_reg <= rows1_next;
    rows1_hold_reg <= rows1_reg;
    rows2_reg <= rows2_next;
    rows2_hold_reg <= rows2_reg;
    rows3_reg <= rows3_next;
  end

  wire [ACC_ADDR_W-1:0] acc_addr[1:3];
  wire acc_en[1:3];
  wire acc_we[1:3];
  wire [79:0] acc_wdata[1:3];

  assign acc_en[1] = stream_take && (store_reg[1] || combine_reg[1]);
  assign acc_we[1] = store_reg[1];
  assign acc_addr[1] = {beam_reg, ing_beat};
  assign acc_wdata[1] = ing_rows;

  assign acc_en[2] = pipe_valid_reg[1] && (store_reg[2] || combine_reg[2]);
  assign acc_we[2] = store_reg[2];
  assign acc_addr[2] = {beam_reg, pipe_beat_reg[1]};
  assign acc_wdata[2] = rows1_reg;

  assign acc_en[3] = pipe_valid_reg[3] && (store_reg[3] || combine_reg[3]);
  assign acc_we[3] = store_reg[3];
  assign acc_addr[3] = {beam_reg, pipe_beat_reg[3]};
  assign acc_wdata[3] = rows2_reg;

  genvar gp;
  generate
    for (gp = 1; gp <= 3; gp = gp + 1) begin : g_acc
      izs_ram_sp #(
          .WIDTH(80),
          .DEPTH(ACC_DEPTH)
      ) u_acc (
          .clk(clk),
          .en(acc_en[gp]),
          .we(acc_we[gp]),
          .addr(acc_addr[gp]),
          .wdata(acc_wdata[gp]),
          .rdata(acc_rdata[gp])
      );
    end
  endgenerate

  // READY SPECTRA
  // Decimated samples completed by this spectrum wait here until its pass-0 beats are out.
  wire replay_issue;
  wire [6:0] replay_addr = beat_reg[6:0];
  wire [79:0] ready_rdata[0:3];
  wire [7:0] live_rdata;

  assign ready_rdata[0] = 80'd0;

  wire ready_we[1:3];
  wire [6:0] ready_waddr[1:3];
  wire [79:0] ready_wdata[1:3];

  assign ready_we[1] = pipe_valid_reg[1] && combine_reg[1];
  assign ready_waddr[1] = pipe_beat_reg[1];
  assign ready_wdata[1] = rows1_reg;
  assign ready_we[2] = pipe_valid_reg[3] && combine_reg[2];
  assign ready_waddr[2] = pipe_beat_reg[3];
  assign ready_wdata[2] = rows2_reg;
  assign ready_we[3] = pipe_valid_reg[5] && combine_reg[3];
  assign ready_waddr[3] = pipe_beat_reg[5];
  assign ready_wdata[3] = rows3_reg;

  generate
    for (gp = 1; gp <= 3; gp = gp + 1) begin : g_ready
      wire read = replay_issue && pass_reg == gp;
      izs_ram_sp #(
          .WIDTH(80),
          .DEPTH(`IZS_ROW_BEATS)
      ) u_ready (
          .clk(clk),
          .en(ready_we[gp] || read),
          .we(ready_we[gp]),
          .addr(ready_we[gp] ? ready_waddr[gp] : replay_addr),
          .wdata(ready_wdata[gp]),
          .rdata(ready_rdata[gp])
      );
    end
  endgenerate

  izs_ram_sp #(
      .WIDTH(8),
      .DEPTH(`IZS_ROW_BEATS)
  ) u_live (
      .clk(clk),
      .en(stream_take || replay_issue),
      .we(stream_take),
      .addr(stream_take ? ing_beat : replay_addr),
      .wdata(ing_live),
      .rdata(live_rdata)
  );

  // CLOSE MARKS
  // Block and position of the last sample sent per (beam, pass), read back for close tokens.
  wire mark_write = state_reg == ST_STREAM && send_reg[table_pass_reg] && !table_done_reg;
  wire mark_read = state_reg == ST_CLOSE && !close_read_reg && close_pass_reg[step_reg[1:0]] &&
      sent_reg[beam_reg][step_reg[1:0]] && step_reg[2] == 1'b0;
  wire check_read = state_reg == ST_CHECK && check_now[step_reg[1:0]] && step_reg[2] == 1'b0;
  wire [MARK_W-1:0] mark_rdata;

  izs_ram_sp #(
      .WIDTH(MARK_W),
      .DEPTH(MAX_BEAMS * 4)
  ) u_mark (
      .clk(clk),
      .en(mark_write || mark_read || check_read),
      .we(mark_write),
      .addr(mark_write ? {beam_reg, table_pass_reg} : {beam_reg, step_reg[1:0]}),
      .wdata(mark_reg[table_pass_reg]),
      .rdata(mark_rdata)
  );

  // A sample of a shut pass is held when its block is the one closed.
  reg check_read_reg;
  reg [1:0] check_pass_reg;
  wire check_hit = check_read_reg &&
      mark_rdata[MARK_W-1:`IZS_POS_W] == mark_reg[check_pass_reg][MARK_W-1:`IZS_POS_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      check_read_reg <= 1'b0;
      hold_reg <= 4'd0;
    end else begin
      check_read_reg <= check_read;
      if (state_reg == ST_SETUP) begin
        hold_reg <= 4'd0;
      end else if (check_hit) begin
        hold_reg[check_pass_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    check_pass_reg <= step_reg[1:0];
  end

  // REPLAY
  reg replay_push_reg;
  reg [6:0] replay_beat_reg;
  reg [1:0] replay_pass_reg;

  // The replay moves to the next pending pass, skipping the one just finished.
  wire [2:1] mask_after = replay_mask_reg[2:1] & ~(2'b01 << (pass_reg - 1'b1));
  wire [1:0] next_pass_after = mask_after[1] ? 2'd1 : mask_after[2] ? 2'd2 : 2'd3;

  assign replay_issue = state_reg == ST_REPLAY && replay_mask_reg != 3'd0 &&
      out_level < REPLAY_ROOM;

  // SEQUENCER
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      beat_reg <= 8'd0;
      drain_reg <= 4'd0;
      pass_reg <= 2'd0;
      replay_mask_reg <= 3'd0;
      table_pass_reg <= 2'd0;
      table_done_reg <= 1'b0;
      step_reg <= 3'd0;
      close_read_reg <= 1'b0;
      replay_push_reg <= 1'b0;
    end else begin
      replay_push_reg <= replay_issue;
      case (state_reg)
        ST_IDLE: begin
          if (ing_valid) begin
            state_reg <= ing_close ? ST_CLOSE : ST_SETUP;
            step_reg <= 3'd0;
            close_read_reg <= 1'b0;
          end
        end
        ST_SETUP: begin
          state_reg <= check_now != 4'd0 ? ST_CHECK : ST_STREAM;
          step_reg <= 3'd0;
          beat_reg <= 8'd0;
          table_pass_reg <= 2'd0;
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
            table_done_reg <= table_pass_reg == 2'd3;
          end
          if (stream_take) begin
            beat_reg <= beat_reg + 1'b1;
            if (beat_reg == 8'd127) begin
              state_reg <= ST_DRAIN;
              drain_reg <= DRAIN_CYCLES;
            end
          end
        end
        ST_DRAIN: begin
          drain_reg <= drain_reg - 1'b1;
          if (drain_reg == 4'd1) begin
            state_reg <= ST_REPLAY;
            replay_mask_reg <= send_reg[3:1];
            pass_reg <= send_reg[1] ? 2'd1 : send_reg[2] ? 2'd2 : 2'd3;
            beat_reg <= 8'd0;
          end
        end
        ST_REPLAY: begin
          if (replay_issue) begin
            beat_reg <= beat_reg + 1'b1;
            if (beat_reg == 8'd127) begin
              beat_reg <= 8'd0;
              replay_mask_reg[pass_reg] <= 1'b0;
              pass_reg <= next_pass_after;
            end
          end
          if (replay_mask_reg == 3'd0 && !replay_push_reg) begin
            state_reg <= ST_IDLE;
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
          end else if (step_reg == 3'd4) begin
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


  always @(posedge clk) begin
    replay_beat_reg <= replay_addr;
    replay_pass_reg <= pass_reg;
  end

  // SPECTRUM CAPTURE
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && ing_valid) begin
      beam_reg       <= ing_beam[BEAM_BITS-1:0];
      sample_reg     <= ing_sample;
      bias1_reg      <= bias1_in;
      bias2_reg      <= bias2_in;
      bias3_reg      <= bias3_in;
      start_in_reg   <= ing_start;
      kind_in_reg    <= ing_start & ~ing_start_cfg;
      pass_en_reg    <= ing_pass_en;
      dec_sum_reg    <= ing_dec_sum;
      snr_reg        <= ing_snr_thr;
      live_count_reg <= ing_live_count;
      close_pass_reg <= ing_close_pass;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_SETUP) begin
      send_reg          <= send_now;
      nodata_reg        <= mixed_all;
      out_start_reg     <= start_now;
      out_start_cfg_reg <= start_now & ~start_kind_now;
      store_reg         <= store;
      combine_reg       <= complete;
      mark_reg[0]       <= mark0;
      mark_reg[1]       <= mark1;
      mark_reg[2]       <= mark2;
      mark_reg[3]       <= mark3;
    end else if (check_apply) begin
      send_reg <= send_kept;
    end
  end

  // FLAG UPDATE
  integer bi;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (bi = 0; bi < MAX_BEAMS; bi = bi + 1) begin
        have_reg[bi] <= 3'd0;
        begins_reg[bi] <= 3'd0;
        mixed_reg[bi] <= 3'd0;
        carry_reg[bi] <= 4'd0;
        begins_kind_reg[bi] <= 3'd0;
        mixed_kind_reg[bi] <= 3'd0;
        carry_kind_reg[bi] <= 4'd0;
        sent_reg[bi] <= 4'd0;
        open_reg[bi] <= 4'd0;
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
      open_reg[beam_reg] <= open_reg[beam_reg] & ~send_kept |
          send_kept & {mark3[9:0] != 10'h3FF, mark2[9:0] != 10'h3FF, mark1[9:0] != 10'h3FF,
                       mark0[9:0] != 10'h3FF};
    end else if (close_take) begin
      // A close discards the samples of a pass only when every pass above it closes too, because
      // the higher passes are built from them.
      have_reg[beam_reg]  <= have_reg[beam_reg] & ~{close_pass_reg[3],
                                                     &close_pass_reg[3:2], &close_pass_reg[3:1]};
      carry_reg[beam_reg] <= carry_reg[beam_reg] | close_pass_reg;
      carry_kind_reg[beam_reg] <= carry_kind_reg[beam_reg] | close_pass_reg;
      sent_reg[beam_reg] <= sent_reg[beam_reg] & ~close_pass_reg;
      open_reg[beam_reg] <= open_reg[beam_reg] & ~close_pass_reg;
    end
  end

  // RUN clears every shut flag, because block numbers start again and an old one could match.
  integer si;
  always @(posedge clk) begin
    if (!rst_n || cfg_run_req) begin
      for (si = 0; si < MAX_BEAMS; si = si + 1) begin
        shut_reg[si] <= 4'd0;
      end
    end else if (flag_update) begin
      shut_reg[beam_reg] <= shut_reg[beam_reg] & ~send_kept;
    end else if (close_take) begin
      shut_reg[beam_reg] <= shut_reg[beam_reg] | close_pass_reg & open_reg[beam_reg];
    end
  end

  // OUTPUT BEATS
  wire stream_push = stream_take && send_reg[0];
  wire [1:0] close_pass = step_reg[1:0];

  assign out_s_valid = stream_push || replay_push_reg || close_read_reg;

  always @(*) begin
    if (state_reg == ST_CLOSE) begin
      out_s_data = {
        {{(`IZS_BEAM_W - BEAM_BITS) {1'b0}}, beam_reg},
        close_pass,
        mark_rdata,
        7'd0,
        1'b1,
        80'd0,
        8'd0,
        1'b0,
        1'b0,
        1'b1,
        open_reg[beam_reg][close_pass],
        snr_reg,
        live_count_reg
      };
    end else if (replay_push_reg) begin
      out_s_data = {
        {{(`IZS_BEAM_W - BEAM_BITS) {1'b0}}, beam_reg},
        replay_pass_reg,
        mark_reg[replay_pass_reg],
        replay_beat_reg,
        replay_beat_reg == 7'd127,
        nodata_reg[replay_pass_reg] ? 80'd0 : ready_rdata[replay_pass_reg],
        live_rdata,
        out_start_reg[replay_pass_reg],
        out_start_cfg_reg[replay_pass_reg],
        1'b0,
        1'b0,
        snr_reg,
        live_count_reg
      };
    end else begin
      out_s_data = {
        {{(`IZS_BEAM_W - BEAM_BITS) {1'b0}}, beam_reg},
        2'd0,
        mark_reg[0],
        ing_beat,
        ing_beat == 7'd127,
        ing_rows,
        ing_live,
        out_start_reg[0],
        out_start_cfg_reg[0],
        1'b0,
        1'b0,
        snr_reg,
        live_count_reg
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

  wire unused_inputs = &{1'b0, ing_last, ing_beam};

  // STATUS
  reg scr_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scr_idle_reg <= 1'b1;
    end else begin
      scr_idle_reg <= state_reg == ST_IDLE && pipe_valid_reg == 6'd0 && !replay_push_reg &&
          out_level == {LEVEL_W{1'b0}};
    end
  end

  assign scr_idle = scr_idle_reg;

endmodule
