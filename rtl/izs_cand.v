// Candidate selection across widths, samples and trials, and the record stream.
`include "izs_defs.vh"

module izs_cand #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // JOB FROM BOXCAR
    input  wire                   bx_jd_valid,
    output wire                   bx_jd_ready,
    input  wire [ `IZS_TAG_W-1:0] bx_jd_tag,
    input  wire [`IZS_BEAM_W-1:0] bx_jd_beam,
    input  wire [            1:0] bx_jd_pass,
    input  wire [ `IZS_BLK_W-1:0] bx_jd_blk,
    input  wire [`IZS_LIVE_W-1:0] bx_jd_live_count,
    input  wire                   bx_jd_any_live,
    input  wire [            7:0] bx_jd_flags,

    // EVENTS
    input  wire                             bx_valid,
    output wire                             bx_ready,
    input  wire [           `IZS_TAG_W-1:0] bx_tag,
    input  wire [                      4:0] bx_tile,
    input  wire [                      1:0] bx_round,
    input  wire [           `IZS_POS_W-1:0] bx_pos,
    input  wire                             bx_first,
    input  wire                             bx_last,
    input  wire                             bx_last_tile,
    input  wire                             bx_job_first,
    input  wire                             bx_rd_err,
    input  wire                             bx_cold,
    input  wire [           `IZS_LANES-1:0] bx_event,
    input  wire [         `IZS_LANES*4-1:0] bx_width,
    input  wire [`IZS_LANES*`IZS_SNR_W-1:0] bx_snr,

    // SCHEDULER
    input  wire                   kill_valid,
    input  wire [ `IZS_TAG_W-1:0] kill_tag,
    input  wire                   sh_valid,
    input  wire [`IZS_BEAM_W-1:0] sh_beam,
    input  wire [            1:0] sh_pass,
    input  wire [ `IZS_BLK_W-1:0] sh_blk,
    output wire                   jc_valid,
    output wire [ `IZS_TAG_W-1:0] jc_tag,

    // RECORD STREAM
    output wire                  m_axis_cand_tvalid,
    input  wire                  m_axis_cand_tready,
    output wire [`IZS_REC_W-1:0] m_axis_cand_tdata,
    output wire                  m_axis_cand_tlast,

    // COUNTER EVENTS
    output wire ev_cand,
    output wire ev_storm,
    output wire ev_job_done
);

  // WIDTHS
  localparam LANES = `IZS_LANES;
  localparam SNR_W = `IZS_SNR_W;
  localparam POS_W = `IZS_POS_W;
  localparam TAG_W = `IZS_TAG_W;
  localparam PEAKS = `IZS_PEAKS_PER_TRIAL;
  localparam CAP = `IZS_CAND_CAP;
  localparam ENTRY_W = 31;
  localparam BANK_W = ENTRY_W * PEAKS;
  localparam TOP_W = SNR_W + 10 + POS_W + 4 + 1;
  localparam JD_W = TAG_W + `IZS_BEAM_W + 2 + `IZS_BLK_W + `IZS_LIVE_W + 1 + 8;
  localparam LEVELS = `IZS_WIDTHS;
  localparam SHED_SLOTS = MAX_BEAMS * 4;
  localparam SHED_IDX_W = $clog2(SHED_SLOTS);
  localparam SAMPLE_W = `IZS_SAMPLE_W;

  // JOB QUEUE
  wire jq_valid;
  wire jq_pop;
  wire [JD_W-1:0] jq_data;
  wire [1:0] jq_level;

  izs_fifo #(
      .WIDTH(JD_W),
      .DEPTH(2)
  ) u_job_queue (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(bx_jd_valid),
      .s_ready(bx_jd_ready),
      .s_data({
        bx_jd_tag, bx_jd_beam, bx_jd_pass, bx_jd_blk, bx_jd_live_count, bx_jd_any_live, bx_jd_flags
      }),
      .m_valid(jq_valid),
      .m_ready(jq_pop),
      .m_data(jq_data),
      .level(jq_level)
  );

  wire unused_jq = ^{jq_level, jq_valid};

  wire [TAG_W-1:0] jq_tag = jq_data[JD_W-1-:TAG_W];
  wire [`IZS_BEAM_W-1:0] jq_beam = jq_data[JD_W-TAG_W-1-:`IZS_BEAM_W];
  wire [1:0] jq_pass = jq_data[JD_W-TAG_W-`IZS_BEAM_W-1-:2];
  wire [`IZS_BLK_W-1:0] jq_blk = jq_data[`IZS_LIVE_W+9+:`IZS_BLK_W];
  wire [`IZS_LIVE_W-1:0] jq_live = jq_data[9+:`IZS_LIVE_W];
  wire jq_any_live = jq_data[8];
  wire [7:0] jq_flags = jq_data[7:0];

  // NATIVE SAMPLE INDEX OF A BLOCK START
  function [SAMPLE_W-1:0] block_k0;
    input [2:0] beam;
    input [1:0] pass;
    input [`IZS_BLK_W-1:0] blk;
    reg [2:0] phi;
    reg [SAMPLE_W-1:0] c;
    begin
      phi = beam[2:0] & ((3'd1 << pass) - 3'd1);
      c = {{(SAMPLE_W - 3) {1'b0}}, phi} << (4'd10 - {2'b00, pass});
      block_k0 = {{(SAMPLE_W - `IZS_BLK_W - 10) {1'b0}}, blk, 10'd0} - c;
    end
  endfunction

  function [SAMPLE_W-1:0] block_native;
    input [2:0] beam;
    input [1:0] pass;
    input [SAMPLE_W-1:0] k0;
    begin
      block_native = (k0 << pass) | {{(SAMPLE_W - 3) {1'b0}}, beam[2:0] & ((3'd1 << pass) - 3'd1)};
    end
  endfunction

  // CURRENT JOB
  reg                    job_active_reg;
  reg  [      TAG_W-1:0] job_tag_reg;
  reg  [`IZS_BEAM_W-1:0] job_beam_reg;
  reg  [            1:0] job_pass_reg;
  reg  [ `IZS_BLK_W-1:0] job_blk_reg;
  reg  [`IZS_LIVE_W-1:0] job_live_reg;
  reg                    job_any_live_reg;
  reg  [            7:0] job_flags_reg;
  reg                    job_killed_reg;
  reg                    job_storm_reg;
  reg  [   SAMPLE_W-1:0] job_k0_reg;
  reg  [ (1<<TAG_W)-1:0] kill_pending_reg;

  // STEP CONTROL
  wire                   step;
  wire [      LANES-1:0] lane_conf_empty;
  wire                   conf_empty = &lane_conf_empty;
  reg  [     LEVELS-1:0] ctl_valid_reg;
  reg                    round_end_reg;
  reg                    job_end_reg;
  wire                   sv_idle;
  wire                   job_close_killed;

  wire                   accept_ok = !(bx_job_first && job_active_reg);
  assign bx_ready = step && accept_ok;
  wire take = bx_valid && bx_ready;
  wire job_start = take && bx_job_first;
  assign jq_pop = job_start;

  assign step   = conf_empty && sv_idle && !round_end_reg;

  // CONTROL PIPELINE
  reg [8:0] ctl_reg[0:LEVELS-1];  // tile, round, round end, job end
  integer s;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_valid_reg <= {LEVELS{1'b0}};
    end else if (step) begin
      ctl_valid_reg <= {ctl_valid_reg[LEVELS-2:0], take};
    end
    if (step) begin
      ctl_reg[0] <= {bx_tile, bx_round, bx_last, bx_last && bx_last_tile && bx_round == 2'd3};
      for (s = 1; s < LEVELS; s = s + 1) begin
        ctl_reg[s] <= ctl_reg[s-1];
      end
    end
  end

  wire                    decide = step && ctl_valid_reg[LEVELS-1];
  wire [             8:0] decide_ctl = ctl_reg[LEVELS-1];
  wire                    decide_round_end = decide && decide_ctl[1];

  wire                    unused_ctl = ^{bx_tag, bx_first, bx_pos[0]};

  // LANES
  wire                    bank_shift;
  wire                    bank_clear = job_start;
  wire [       LANES-1:0] lane_overflow;
  wire [LANES*BANK_W-1:0] r0_bank;
  wire [     LANES*5-1:0] r0_count;
  wire [LANES*BANK_W-1:0] r1_bank;
  wire [     LANES*5-1:0] r1_count;
  wire [LANES*BANK_W-1:0] r2_bank;
  wire [     LANES*5-1:0] r2_count;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      izs_cand_lane #(
          .KEEP_OLDER(g >= LANES - 2 ? 1 : 0)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .step(step),
          .in_valid(take),
          .in_event(bx_event[g]),
          .in_width(bx_width[g*4+:4]),
          .in_snr(bx_snr[g*SNR_W+:SNR_W]),
          .in_pos(bx_pos),
          .bank_shift(bank_shift),
          .bank_clear(bank_clear),
          .conf_empty(lane_conf_empty[g]),
          .overflow(lane_overflow[g]),
          .r0_entries(r0_bank[g*BANK_W+:BANK_W]),
          .r0_count(r0_count[g*5+:5]),
          .r1_entries(r1_bank[g*BANK_W+:BANK_W]),
          .r1_count(r1_count[g*5+:5]),
          .r2_entries(r2_bank[g*BANK_W+:BANK_W]),
          .r2_count(r2_count[g*5+:5])
      );
    end
  endgenerate

  // ROUND BOOKKEEPING
  localparam [2:0] SV_IDLE = 3'd0;
  localparam [2:0] SV_SCAN = 3'd1;
  localparam [2:0] SV_SHIFT = 3'd2;
  localparam [2:0] SV_FINAL = 3'd3;

  reg [2:0] sv_state_reg;
  wire sv_start_ack = sv_state_reg == SV_IDLE && round_end_reg && conf_empty;

  reg [6:0] r0_base_reg;  // tile and round of the newest complete round
  reg [6:0] r1_base_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      round_end_reg <= 1'b0;
      job_end_reg   <= 1'b0;
    end else begin
      if (decide_round_end) begin
        round_end_reg <= 1'b1;
        job_end_reg   <= decide_ctl[0];
      end else if (sv_start_ack) begin
        round_end_reg <= 1'b0;
      end
    end
    if (decide_round_end) begin
      r0_base_reg <= decide_ctl[8:2];
    end
    if (bank_shift) begin
      r1_base_reg <= r0_base_reg;
    end
  end

  // SURVIVAL ENGINE
  reg        sv_second_reg;
  reg        sv_job_end_reg;
  reg  [2:0] sv_lane_reg;
  reg  [4:0] sv_index_reg;
  wire       list_busy;

  assign sv_idle = sv_state_reg == SV_IDLE;

  wire [4:0] scan_count = r1_count[sv_lane_reg*5+:5];
  wire scan_here = sv_state_reg == SV_SCAN && !list_busy && sv_index_reg < scan_count;
  wire scan_next_lane = sv_state_reg == SV_SCAN && !list_busy && sv_index_reg >= scan_count;
  wire scan_done = scan_next_lane && sv_lane_reg == 3'd7;

  // Candidate and its neighbour lists, taken from the banks
  reg [BANK_W*4-1:0] near_bank;
  reg [5*4-1:0] near_count;
  integer d;
  integer n;

  always @(*) begin
    for (d = 0; d < 4; d = d + 1) begin
      n = {29'd0, sv_lane_reg};
      n = n + (d < 2 ? d - 2 : d - 1);
      if (n < 0) begin
        near_bank[d*BANK_W+:BANK_W] = r2_bank[(n+LANES)*BANK_W+:BANK_W];
        near_count[d*5+:5] = r2_count[(n+LANES)*5+:5];
      end else if (n >= LANES) begin
        near_bank[d*BANK_W+:BANK_W] = r0_bank[(n-LANES)*BANK_W+:BANK_W];
        near_count[d*5+:5] = r0_count[(n-LANES)*5+:5];
      end else begin
        near_bank[d*BANK_W+:BANK_W] = r1_bank[n*BANK_W+:BANK_W];
        near_count[d*5+:5] = r1_count[n*5+:5];
      end
    end
  end

  wire [  BANK_W-1:0] scan_bank = r1_bank[sv_lane_reg*BANK_W+:BANK_W];
  wire [ ENTRY_W-1:0] scan_entry = scan_bank[sv_index_reg[3:0]*ENTRY_W+:ENTRY_W];

  reg                 ca_valid_reg;
  reg  [ ENTRY_W-1:0] ca_entry_reg;
  reg  [         9:0] ca_trial_reg;
  reg  [BANK_W*4-1:0] ca_near_reg;
  reg  [     5*4-1:0] ca_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ca_valid_reg <= 1'b0;
    end else begin
      ca_valid_reg <= scan_here;
    end
    if (scan_here) begin
      ca_entry_reg <= scan_entry;
      ca_trial_reg <= {r1_base_reg, sv_lane_reg};
      ca_near_reg  <= near_bank;
      ca_count_reg <= near_count;
    end
  end

  // Entry fields: pos, width, snr, edge
  wire [POS_W-1:0] ca_pos = ca_entry_reg[ENTRY_W-1-:POS_W];
  wire [3:0] ca_width = ca_entry_reg[ENTRY_W-POS_W-1-:4];
  wire [SNR_W-1:0] ca_snr = ca_entry_reg[SNR_W:1];
  wire [10:0] ca_reach = 11'd1 << ca_width;

  reg ca_beaten;
  reg [POS_W-1:0] near_pos;
  reg [SNR_W-1:0] near_snr;
  reg [10:0] distance;
  integer e;

  always @(*) begin
    ca_beaten = 1'b0;
    for (d = 0; d < 4; d = d + 1) begin
      for (e = 0; e < PEAKS; e = e + 1) begin
        near_pos = ca_near_reg[d*BANK_W+e*ENTRY_W+ENTRY_W-1-:POS_W];
        near_snr = ca_near_reg[d*BANK_W+e*ENTRY_W+1+:SNR_W];
        distance = near_pos > ca_pos ? {1'b0, near_pos - ca_pos} : {1'b0, ca_pos - near_pos};
        if (e < ca_count_reg[d*5+:5] && distance <= ca_reach &&
            (near_snr > ca_snr || (d < 2 && near_snr == ca_snr))) begin
          ca_beaten = 1'b1;
        end
      end
    end
  end

  reg             sur_valid_reg;
  reg [TOP_W-1:0] sur_entry_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sur_valid_reg <= 1'b0;
    end else begin
      sur_valid_reg <= ca_valid_reg && !ca_beaten;
    end
    sur_entry_reg <= {ca_snr, ca_trial_reg, ca_pos, ca_width, ca_entry_reg[0]};
  end

  wire sv_pipe_empty = !ca_valid_reg && !sur_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sv_state_reg   <= SV_IDLE;
      sv_second_reg  <= 1'b0;
      sv_job_end_reg <= 1'b0;
      sv_lane_reg    <= 3'd0;
      sv_index_reg   <= 5'd0;
    end else begin
      case (sv_state_reg)
        SV_IDLE: begin
          if (sv_start_ack) begin
            sv_state_reg   <= SV_SCAN;
            sv_second_reg  <= 1'b0;
            sv_job_end_reg <= job_end_reg;
            sv_lane_reg    <= 3'd0;
            sv_index_reg   <= 5'd0;
          end
        end
        SV_SCAN: begin
          if (scan_here) begin
            sv_index_reg <= sv_index_reg + 5'd1;
          end else if (scan_next_lane) begin
            sv_lane_reg  <= sv_lane_reg + 3'd1;
            sv_index_reg <= 5'd0;
            if (scan_done) begin
              sv_state_reg <= SV_SHIFT;
            end
          end
        end
        SV_SHIFT: begin
          if (sv_job_end_reg && !sv_second_reg) begin
            sv_state_reg  <= SV_SCAN;
            sv_second_reg <= 1'b1;
          end else if (sv_job_end_reg) begin
            sv_state_reg <= SV_FINAL;
          end else begin
            sv_state_reg <= SV_IDLE;
          end
        end
        SV_FINAL: begin
          if (sv_pipe_empty && !list_busy) begin
            sv_state_reg <= SV_IDLE;
          end
        end
        default: sv_state_reg <= SV_IDLE;
      endcase
    end
  end

  assign bank_shift = sv_state_reg == SV_SHIFT;
  wire job_finish = sv_state_reg == SV_FINAL && sv_pipe_empty && !list_busy;

  // JOB TOP LIST
  // Survivors sorted by S/N, then lower trial, earlier sample and smaller width.
  reg [TOP_W-1:0] top_reg[0:CAP-1];
  reg [5:0] top_count_reg;
  reg top_storm_reg;
  reg [CAP-1:0] top_beaten;
  integer t;

  function [TOP_W-2:0] top_key;
    input [TOP_W-2:0] fields;
    begin
      top_key = {fields[TOP_W-2-:SNR_W], ~fields[TOP_W-SNR_W-2:0]};
    end
  endfunction

  always @(*) begin
    for (t = 0; t < CAP; t = t + 1) begin
      top_beaten[t] = t >= top_count_reg ||
          top_key(sur_entry_reg[TOP_W-1:1]) > top_key(top_reg[t][TOP_W-1:1]);
    end
  end

  wire top_insert = sur_valid_reg;

  always @(posedge clk) begin
    if (top_insert) begin
      for (t = 0; t < CAP; t = t + 1) begin
        if (top_beaten[t]) begin
          top_reg[t] <= t == 0 || !top_beaten[t-1] ? sur_entry_reg : top_reg[t-1];
        end
      end
    end
  end

  // OUTPUT SIDE
  localparam [2:0] OUT_IDLE = 3'd0;
  localparam [2:0] OUT_REC = 3'd1;
  localparam [2:0] OUT_SUM = 3'd2;
  localparam [2:0] OUT_DROP = 3'd3;
  localparam [2:0] OUT_SHED_PICK = 3'd4;
  localparam [2:0] OUT_SHED_READ = 3'd5;
  localparam [2:0] OUT_SHED_LOAD = 3'd6;

  localparam [1:0] KIND_CAND = 2'd0;
  localparam [1:0] KIND_SUMMARY = 2'd1;
  localparam [1:0] KIND_SHED = 2'd2;

  reg [2:0] out_state_reg;
  reg [1:0] out_kind_reg;
  reg tvalid_reg;
  reg summary_pending_reg;
  reg rs_valid_reg;
  wire out_free = !tvalid_reg || m_axis_cand_tready;
  wire out_handshake = tvalid_reg && m_axis_cand_tready;
  wire drop_done = out_free && !rs_valid_reg;
  reg out_owned_reg;  // top list belongs to the output
  reg out_killed_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg [`IZS_BEAM_W-1:0] out_beam_reg;
  reg [1:0] out_pass_reg;
  reg [`IZS_BLK_W-1:0] out_blk_reg;
  reg [`IZS_LIVE_W-1:0] out_live_reg;
  reg [7:0] out_flags_reg;
  reg [5:0] out_count_reg;
  reg [SAMPLE_W-1:0] out_base_reg;
  reg [5:0] out_index_reg;

  assign list_busy = out_owned_reg;

  // JOB STATE UPDATE
  wire kill_current = kill_valid && job_active_reg && kill_tag == job_tag_reg;
  wire kill_output = kill_valid && out_owned_reg && kill_tag == out_tag_reg;
  wire job_killed_now = job_killed_reg || kill_current;
  wire [(1<<TAG_W)-1:0] kill_bit = {{((1 << TAG_W) - 1) {1'b0}}, 1'b1} << kill_tag;
  wire [(1<<TAG_W)-1:0] start_bit = {{((1 << TAG_W) - 1) {1'b0}}, 1'b1} << jq_tag;

  assign job_close_killed = job_active_reg && job_killed_reg && bx_valid && bx_job_first &&
      ctl_valid_reg == {LEVELS{1'b0}} && conf_empty && sv_idle && !round_end_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      job_active_reg   <= 1'b0;
      job_killed_reg   <= 1'b0;
      job_storm_reg    <= 1'b0;
      kill_pending_reg <= {(1 << TAG_W) {1'b0}};
    end else begin
      if (kill_valid && !kill_current && !kill_output) begin
        kill_pending_reg <= kill_pending_reg | kill_bit;
      end
      if (job_start) begin
        job_active_reg <= 1'b1;
        job_killed_reg <= kill_pending_reg[jq_tag] || (kill_valid && kill_tag == jq_tag);
        job_storm_reg <= 1'b0;
        kill_pending_reg <= kill_pending_reg & ~start_bit;
      end else begin
        if (kill_current) begin
          job_killed_reg <= 1'b1;
        end
        if (job_finish || job_close_killed) begin
          job_active_reg <= 1'b0;
        end
        if (bank_shift && |lane_overflow) begin
          job_storm_reg <= 1'b1;
        end
        if (top_insert && top_count_reg == CAP) begin
          job_storm_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (job_start) begin
      job_tag_reg      <= jq_tag;
      job_beam_reg     <= jq_beam;
      job_pass_reg     <= jq_pass;
      job_blk_reg      <= jq_blk;
      job_live_reg     <= jq_live;
      job_any_live_reg <= jq_any_live;
      job_flags_reg    <= jq_flags | (bx_cold ? 8'h10 : 8'h00) | (bx_rd_err ? 8'h08 : 8'h00);
      job_k0_reg       <= block_k0(jq_beam[2:0], jq_pass, jq_blk);
    end else if (take) begin
      job_flags_reg <= job_flags_reg | (bx_cold ? 8'h10 : 8'h00) | (bx_rd_err ? 8'h08 : 8'h00);
    end
  end

  // TOP LIST COUNT
  wire hand_over = job_finish && !job_killed_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      top_count_reg <= 6'd0;
      top_storm_reg <= 1'b0;
    end else if (job_start || job_close_killed || (job_finish && job_killed_now)) begin
      top_count_reg <= 6'd0;
    end else if (out_state_reg == OUT_SUM && m_axis_cand_tvalid && m_axis_cand_tready &&
                 out_kind_reg == KIND_SUMMARY) begin
      top_count_reg <= 6'd0;
    end else if (out_state_reg == OUT_DROP && drop_done) begin
      top_count_reg <= 6'd0;
    end else if (top_insert && top_count_reg != CAP) begin
      top_count_reg <= top_count_reg + 6'd1;
    end
    top_storm_reg <= 1'b0;
  end

  wire unused_top_storm = top_storm_reg;

  // RECORD REGISTER
  reg [`IZS_REC_W-1:0] tdata_reg;
  reg tlast_reg;

  // Record stage: one list entry with its boxcar start offset
  reg [TOP_W-1:0] rs_entry_reg;
  reg [13:0] rs_offset_reg;

  wire [TOP_W-1:0] list_entry = top_reg[out_index_reg[4:0]];
  wire [POS_W-1:0] list_pos = list_entry[POS_W+4:5];
  wire [3:0] list_width = list_entry[4:1];
  wire [10:0] list_start = {1'b0, list_pos} - (11'd1 << list_width) + 11'd1;
  wire [13:0] list_offset = {{3{list_start[10]}}, list_start} << out_pass_reg;

  wire rs_move = rs_valid_reg && out_free && out_state_reg == OUT_REC;
  wire rs_load = out_state_reg == OUT_REC && !out_killed_reg && out_index_reg < out_count_reg &&
      (!rs_valid_reg || rs_move);

  wire unused_rs = ^rs_entry_reg[14:5];
  wire [SAMPLE_W-1:0] rs_sample = out_base_reg + {{(SAMPLE_W - 14) {rs_offset_reg[13]}}, rs_offset_reg};

  reg [`IZS_REC_W-1:0] cand_record;
  reg [`IZS_REC_W-1:0] summary_record;

  always @(*) begin
    cand_record = {`IZS_REC_W{1'b0}};
    cand_record[`IZS_FLAG_EDGE] = rs_entry_reg[0];
    cand_record[`IZS_REC_BEAM] = out_beam_reg;
    cand_record[`IZS_REC_PASS] = out_pass_reg;
    cand_record[`IZS_REC_TRIAL] = rs_entry_reg[TOP_W-SNR_W-1-:10];
    cand_record[`IZS_REC_WIDTH] = rs_entry_reg[4:1];
    cand_record[`IZS_REC_SAMPLE] = rs_sample;
    cand_record[`IZS_REC_SNR] = rs_entry_reg[TOP_W-1-:SNR_W];
    cand_record[`IZS_REC_LIVE] = out_live_reg;

    summary_record = {`IZS_REC_W{1'b0}};
    summary_record[`IZS_REC_FLAGS] = out_flags_reg;
    summary_record[`IZS_REC_BEAM] = out_beam_reg;
    summary_record[`IZS_REC_PASS] = out_pass_reg;
    summary_record[`IZS_REC_COUNT] = {10'd0, out_count_reg};
    summary_record[`IZS_REC_SAMPLE] = out_base_reg;
    summary_record[`IZS_REC_BLOCK] = out_blk_reg;
    summary_record[`IZS_REC_LIVE] = out_live_reg;
  end

  // SHED COUNTERS
  reg [15:0] shed_count_reg[0:SHED_SLOTS-1];
  reg [`IZS_BLK_W-1:0] shed_first_reg[0:SHED_SLOTS-1];
  reg [SHED_SLOTS-1:0] shed_pending_reg;
  reg [SHED_IDX_W-1:0] shed_pick_reg;
  reg [15:0] shed_count_cap_reg;
  reg [`IZS_BLK_W-1:0] shed_first_cap_reg;
  reg [SAMPLE_W-1:0] shed_k0_reg;

  wire [SHED_IDX_W-1:0] sh_index = {sh_beam[SHED_IDX_W-3:0], sh_pass};
  wire shed_capture = out_state_reg == OUT_SHED_READ;
  wire sh_hits_capture = sh_valid && shed_capture && sh_index == shed_pick_reg;

  reg [SHED_IDX_W-1:0] shed_first_set;
  integer q;

  always @(*) begin
    shed_first_set = {SHED_IDX_W{1'b0}};
    for (q = SHED_SLOTS - 1; q >= 0; q = q - 1) begin
      if (shed_pending_reg[q]) begin
        shed_first_set = q[SHED_IDX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shed_pending_reg <= {SHED_SLOTS{1'b0}};
    end else begin
      if (shed_capture && !sh_hits_capture) begin
        shed_pending_reg[shed_pick_reg] <= 1'b0;
      end
      if (sh_valid) begin
        shed_pending_reg[sh_index] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (sh_valid) begin
      if (!shed_pending_reg[sh_index] || sh_hits_capture) begin
        shed_count_reg[sh_index] <= 16'd1;
        shed_first_reg[sh_index] <= sh_blk;
      end else if (shed_count_reg[sh_index] != 16'hFFFF) begin
        shed_count_reg[sh_index] <= shed_count_reg[sh_index] + 16'd1;
      end
    end
    if (out_state_reg == OUT_SHED_PICK) begin
      shed_pick_reg <= shed_first_set;
    end
    if (shed_capture) begin
      shed_count_cap_reg <= shed_count_reg[shed_pick_reg];
      shed_first_cap_reg <= shed_first_reg[shed_pick_reg];
      shed_k0_reg <= block_k0(
          shed_pick_reg[4:2], shed_pick_reg[1:0], shed_first_reg[shed_pick_reg]
      );
    end
  end

  wire [`IZS_BEAM_W-1:0] shed_beam = {
    {(`IZS_BEAM_W - SHED_IDX_W + 2) {1'b0}}, shed_pick_reg[SHED_IDX_W-1:2]
  };
  wire [1:0] shed_pass = shed_pick_reg[1:0];

  reg [`IZS_REC_W-1:0] shed_record;

  always @(*) begin
    shed_record = {`IZS_REC_W{1'b0}};
    shed_record[`IZS_FLAG_SUMMARY] = 1'b1;
    shed_record[`IZS_FLAG_SHED] = 1'b1;
    shed_record[`IZS_REC_BEAM] = shed_beam;
    shed_record[`IZS_REC_PASS] = shed_pass;
    shed_record[`IZS_REC_COUNT] = shed_count_cap_reg;
    shed_record[`IZS_REC_SAMPLE] = block_native(shed_beam[2:0], shed_pass, shed_k0_reg);
    shed_record[`IZS_REC_BLOCK] = shed_first_cap_reg;
  end

  // OUTPUT SEQUENCE
  wire summary_sent = out_handshake && out_kind_reg == KIND_SUMMARY;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_state_reg  <= OUT_IDLE;
      out_owned_reg  <= 1'b0;
      out_killed_reg <= 1'b0;
      out_index_reg  <= 6'd0;
      rs_valid_reg   <= 1'b0;
    end else begin
      if (kill_output) begin
        out_killed_reg <= 1'b1;
      end
      if (hand_over) begin
        out_owned_reg  <= 1'b1;
        out_killed_reg <= 1'b0;
      end
      if (rs_load) begin
        rs_valid_reg  <= 1'b1;
        out_index_reg <= out_index_reg + 6'd1;
      end else if (rs_move || out_state_reg == OUT_DROP) begin
        rs_valid_reg <= 1'b0;
      end
      case (out_state_reg)
        OUT_IDLE: begin
          out_index_reg <= 6'd0;
          if (shed_pending_reg != {SHED_SLOTS{1'b0}}) begin
            out_state_reg <= OUT_SHED_PICK;
          end else if (out_owned_reg) begin
            out_state_reg <= OUT_REC;
          end
        end
        OUT_REC: begin
          if (out_killed_reg || kill_output) begin
            out_state_reg <= OUT_DROP;
          end else if (out_index_reg >= out_count_reg && !rs_valid_reg) begin
            out_state_reg <= OUT_SUM;
          end
        end
        OUT_SUM: begin
          if (summary_sent) begin
            out_state_reg <= OUT_IDLE;
            out_owned_reg <= 1'b0;
          end else if ((out_killed_reg || kill_output) && out_kind_reg != KIND_SUMMARY) begin
            out_state_reg <= OUT_DROP;
          end
        end
        OUT_DROP: begin
          if (drop_done) begin
            out_state_reg <= OUT_IDLE;
            out_owned_reg <= 1'b0;
          end
        end
        OUT_SHED_PICK: out_state_reg <= OUT_SHED_READ;
        OUT_SHED_READ: out_state_reg <= OUT_SHED_LOAD;
        OUT_SHED_LOAD: if (out_free) out_state_reg <= OUT_IDLE;
        default: out_state_reg <= OUT_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rs_load) begin
      rs_entry_reg  <= list_entry;
      rs_offset_reg <= list_offset;
    end
    if (hand_over) begin
      out_tag_reg <= job_tag_reg;
      out_beam_reg <= job_beam_reg;
      out_pass_reg <= job_pass_reg;
      out_blk_reg <= job_blk_reg;
      out_live_reg <= job_live_reg;
      out_count_reg <= job_any_live_reg ? top_count_reg : 6'd0;
      out_flags_reg <= (job_flags_reg & 8'b0111_1000) | 8'b0000_0001 |
          ((job_any_live_reg && job_storm_reg) ? 8'b0000_0010 : 8'b0000_0000);
      out_base_reg <= block_native(job_beam_reg[2:0], job_pass_reg, job_k0_reg);
    end
  end

  // RECORD REGISTER UPDATE
  wire load_cand = rs_move;
  wire load_summary = out_state_reg == OUT_SUM && out_free && !summary_pending_reg &&
      !out_killed_reg && !kill_output;
  wire load_shed = out_state_reg == OUT_SHED_LOAD && out_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      summary_pending_reg <= 1'b0;
    end else if (load_summary) begin
      summary_pending_reg <= 1'b1;
    end else if (out_state_reg != OUT_SUM) begin
      summary_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg   <= 1'b0;
      tlast_reg    <= 1'b0;
      out_kind_reg <= KIND_CAND;
    end else if (out_free) begin
      tvalid_reg <= load_cand || load_summary || load_shed;
      tlast_reg <= load_summary || load_shed;
      out_kind_reg <= load_summary ? KIND_SUMMARY : load_shed ? KIND_SHED : KIND_CAND;
    end
    if (out_free) begin
      tdata_reg <= load_summary ? summary_record : load_shed ? shed_record : cand_record;
    end
  end

  assign m_axis_cand_tvalid = tvalid_reg;
  assign m_axis_cand_tdata  = tdata_reg;
  assign m_axis_cand_tlast  = tlast_reg;

  // COMPLETION
  reg jc_valid_reg;
  reg ev_cand_reg;
  reg ev_storm_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      jc_valid_reg <= 1'b0;
      ev_cand_reg  <= 1'b0;
      ev_storm_reg <= 1'b0;
    end else begin
      jc_valid_reg <= summary_sent;
      ev_cand_reg  <= out_handshake && out_kind_reg == KIND_CAND;
      ev_storm_reg <= summary_sent && tdata_reg[`IZS_FLAG_STORM];
    end
  end

  reg [TAG_W-1:0] jc_tag_reg;

  always @(posedge clk) begin
    if (summary_sent) begin
      jc_tag_reg <= out_tag_reg;
    end
  end

  assign jc_valid = jc_valid_reg;
  assign jc_tag = jc_tag_reg;
  assign ev_cand = ev_cand_reg;
  assign ev_storm = ev_storm_reg;
  assign ev_job_done = jc_valid_reg;

endmodule
