// Level-1 Taylor tree, stages 1 to 5 inside every 32-row subband.
`include "izs_defs.vh"

module izs_tree1 #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // ROW BEATS
    input  wire                   scr_valid,
    output wire                   scr_ready,
    input  wire [`IZS_BEAM_W-1:0] scr_beam,
    input  wire [`IZS_PASS_W-1:0] scr_pass,
    input  wire [ `IZS_BLK_W-1:0] scr_blk,
    input  wire [ `IZS_POS_W-1:0] scr_pos,
    input  wire [            6:0] scr_beat,
    input  wire                   scr_last,
    input  wire [           79:0] scr_rows,
    input  wire [            7:0] scr_live,
    input  wire                   scr_start,
    input  wire                   scr_start_cfg,
    input  wire                   scr_close,
    input  wire                   scr_close_any,
    input  wire [ `IZS_SNR_W-1:0] scr_snr_thr,
    input  wire [`IZS_LIVE_W-1:0] scr_live_count,

    // SUBBAND-TRIAL BEATS
    output wire                   t1_valid,
    input  wire                   t1_ready,
    output wire [`IZS_BEAM_W-1:0] t1_beam,
    output wire [`IZS_PASS_W-1:0] t1_pass,
    output wire [ `IZS_BLK_W-1:0] t1_blk,
    output wire [ `IZS_POS_W-1:0] t1_pos,
    output wire [            4:0] t1_trial,
    output wire                   t1_half,
    output wire [          255:0] t1_data,
    output wire                   t1_last,
    output wire                   t1_start,
    output wire                   t1_start_cfg,
    output wire                   t1_close,
    output wire                   t1_close_any,
    output wire [ `IZS_SNR_W-1:0] t1_snr_thr,
    output wire [`IZS_LIVE_W-1:0] t1_live_count,

    output wire busy_tree1,

    // STATUS
    output wire t1_idle
);

  // SIZES
  localparam LANES = 16;
  localparam VALUE_W = 14;  // stage inputs, up to 16 rows
  localparam OUT_W = 15;  // subband trial, 32 rows
  localparam WORD_W = LANES * VALUE_W;
  localparam [7:0] FULL_STEPS = 80;
  localparam [7:0] SKIP_STEPS = 48;
  localparam ENTRY_W = 20;
  localparam PAIR_W = 1 + 4 + 2 * LANES * OUT_W;
  localparam PAIR_DEPTH = 32;
  localparam CREDIT_W = 6;
  localparam DESC_DEPTH = 8;
  localparam AGE_W = 5;
  localparam PASSES = `IZS_PASSES;
  localparam PASS_W = `IZS_PASS_W;
  localparam BW = $clog2(MAX_BEAMS);
  localparam STREAMS = MAX_BEAMS * `IZS_PASS_ROWS;
  localparam STREAM_W = BW + PASS_W;

  // STEP TABLE
  // Steps run stage by stage with the groups of a stage interleaved, so a stage reads results of
  // the stage before at least four cycles after they were issued. Every pass above 0 runs only
  // the butterflies that feed subband trials 16 to 31.
  function [2:0] step_stage;
    input skip;
    input [6:0] pos;
    begin
      if (pos < 7'd16) step_stage = 3'd1;
      else if (!skip) step_stage = pos[6:4] + 3'd1;
      else step_stage = pos[5:3];
    end
  endfunction

  function [3:0] step_index;
    input skip;
    input [6:0] pos;
    begin
      step_index = skip && pos >= 7'd16 ? {1'b0, pos[2:0]} : pos[3:0];
    end
  endfunction

  function [3:0] step_group;
    input skip;
    input [6:0] pos;
    begin
      step_group = step_index(skip, pos) & (4'hF >> (step_stage(skip, pos) - 3'd1));
    end
  endfunction

  function [3:0] step_trial;
    input skip;
    input [6:0] pos;
    reg [2:0] stage;
    begin
      stage = step_stage(skip, pos);
      if (stage == 3'd1) step_trial = 4'd0;
      else if (!skip) step_trial = step_index(skip, pos) >> (3'd5 - stage);
      else step_trial = (4'd1 << (stage - 3'd2)) + (step_index(skip, pos) >> (3'd5 - stage));
    end
  endfunction

  // Ring of each upper stream, in samples of one parity: a power of two above trial / 2.
  function [1:0] ring_log;
    input [3:0] trial;
    begin
      if (trial < 4'd2) ring_log = 2'd0;
      else if (trial < 4'd4) ring_log = 2'd1;
      else if (trial < 4'd8) ring_log = 2'd2;
      else ring_log = 2'd3;
    end
  endfunction

  function [6:0] step_offset;
    input skip;
    input [7:0] pos;
    reg [7:0] i;
    begin
      step_offset = 7'd0;
      for (i = {7'd0, pos[0]}; i < pos; i = i + 8'd2) begin
        step_offset = step_offset + (7'd1 << ring_log(step_trial(skip, i[6:0])));
      end
    end
  endfunction

  function integer half_words;
    input skip;
    reg [7:0] steps;
    reg [6:0] even_words;
    reg [6:0] odd_words;
    begin
      steps = skip ? SKIP_STEPS : FULL_STEPS;
      even_words = step_offset(skip, steps);
      odd_words = step_offset(skip, steps + 8'd1);
      half_words = {25'd0, even_words > odd_words ? even_words : odd_words};
    end
  endfunction

  function [ENTRY_W-1:0] step_entry;
    input skip;
    input [6:0] pos;
    begin
      step_entry = {
        step_stage(skip, pos),
        step_group(skip, pos),
        step_trial(skip, pos),
        ring_log(step_trial(skip, pos)),
        step_offset(skip, {1'b0, pos})
      };
    end
  endfunction

  localparam FULL_HALF = half_words(1'b0);
  localparam SKIP_HALF = half_words(1'b1);
  localparam BEAM_WORDS = 2 * FULL_HALF + 2 * (PASSES - 1) * SKIP_HALF;
  localparam DEPTH = MAX_BEAMS * BEAM_WORDS;
  localparam ADDR_W = $clog2(DEPTH);
  localparam [ADDR_W-1:0] FULL_HALF_A = FULL_HALF[ADDR_W-1:0];
  localparam [ADDR_W-1:0] SKIP_HALF_A = SKIP_HALF[ADDR_W-1:0];
  localparam [ADDR_W-1:0] BEAM_WORDS_A = BEAM_WORDS[ADDR_W-1:0];

  // Delay lines of a beam: both halves of pass 0, then both halves of each later pass.
  function integer pass_offset;
    input integer pass;
    begin
      pass_offset = pass == 0 ? 0 : 2 * FULL_HALF + 2 * (pass - 1) * SKIP_HALF;
    end
  endfunction

  wire [ENTRY_W-1:0] step_table[0:FULL_STEPS+SKIP_STEPS-1];
  wire [ADDR_W-1:0] pass_base_table[0:`IZS_PASS_ROWS-1];  // rows past the last pass hold 0

  genvar gi;
  genvar gs;
  generate
    for (gi = 0; gi < FULL_STEPS; gi = gi + 1) begin : g_full_step
      assign step_table[gi] = step_entry(1'b0, gi);
    end
    for (gi = 0; gi < SKIP_STEPS; gi = gi + 1) begin : g_skip_step
      assign step_table[FULL_STEPS+gi] = step_entry(1'b1, gi);
    end
    for (gi = 0; gi < `IZS_PASS_ROWS; gi = gi + 1) begin : g_pass_base
      localparam integer OFFSET = gi < PASSES ? pass_offset(gi) : 0;
      assign pass_base_table[gi] = OFFSET[ADDR_W-1:0];
    end
  endgenerate

  // DESCRIPTORS
  localparam DESC_W = 2 + `IZS_BEAM_W + PASS_W + `IZS_BLK_W + `IZS_POS_W + 2 + `IZS_SNR_W +
      `IZS_LIVE_W;

  wire desc_s_valid;
  wire desc_s_ready;
  wire [DESC_W-1:0] desc_s_data;
  wire desc_m_valid;
  wire desc_m_ready;
  wire [DESC_W-1:0] desc_m_data;
  wire [$clog2(DESC_DEPTH+1)-1:0] desc_level;

  // INPUT SLOTS
  reg [1:0] slot_full_reg;
  reg wr_slot_reg;
  reg rd_slot_reg;
  reg slot_skip_reg[0:1];
  reg [ADDR_W-1:0] slot_base_reg[0:1];
  reg [3:0] slot_tau_reg[0:1];
  reg [AGE_W-1:0] slot_age_reg[0:1];
  reg slot_half_reg[0:1];

  // TREE STATE
  reg tree_info_reg;
  reg [`IZS_BEAM_W-1:0] tree_beam_reg;
  reg [PASS_W-1:0] tree_pass_reg;
  reg tree_start_reg;
  reg [3:0] tree_tau_reg;
  reg [AGE_W-1:0] tree_age_reg;
  reg [ADDR_W-1:0] tree_base_reg;
  reg [AGE_W-1:0] age_next_reg[0:STREAMS-1];

  // INPUT REGISTER
  // Row beats pass a register slice before any logic, because hold repair pads every input path
  // against the clock tree and leaves too little of the cycle behind the port. The data registers
  // load on internal state alone, so scr_valid reaches only the two valid flops and shares no
  // hold padding with the data inputs.
  localparam IN_W = `IZS_BEAM_W + PASS_W + `IZS_BLK_W + `IZS_POS_W + 7 + 80 + 4 + `IZS_SNR_W +
      `IZS_LIVE_W;

  wire in_ready;
  wire [`IZS_BEAM_W-1:0] in_beam;
  wire [PASS_W-1:0] in_pass;
  wire [`IZS_BLK_W-1:0] in_blk;
  wire [`IZS_POS_W-1:0] in_pos;
  wire [6:0] in_beat;
  wire [79:0] in_rows;
  wire in_start;
  wire in_start_cfg;
  wire in_close;
  wire in_close_any;
  wire [`IZS_SNR_W-1:0] in_snr_thr;
  wire [`IZS_LIVE_W-1:0] in_live_count;

  reg in_valid_reg;
  reg [IN_W-1:0] in_bundle_reg;
  reg spare_valid_reg;
  reg [IN_W-1:0] spare_bundle_reg;

  wire [IN_W-1:0] scr_bundle = {
    scr_beam,
    scr_pass,
    scr_blk,
    scr_pos,
    scr_beat,
    scr_rows,
    scr_start,
    scr_start_cfg,
    scr_close,
    scr_close_any,
    scr_snr_thr,
    scr_live_count
  };
  wire in_load = !in_valid_reg || in_ready;
  wire spare_load = in_valid_reg && !in_ready && !spare_valid_reg;

  assign scr_ready = !spare_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      spare_valid_reg <= 1'b0;
    end else if (in_load) begin
      in_valid_reg <= spare_valid_reg || scr_valid;
      spare_valid_reg <= 1'b0;
    end else if (!spare_valid_reg) begin
      spare_valid_reg <= scr_valid;
    end
  end

  always @(posedge clk) begin
    if (in_load) begin
      in_bundle_reg <= spare_valid_reg ? spare_bundle_reg : scr_bundle;
    end
    if (spare_load) begin
      spare_bundle_reg <= scr_bundle;
    end
  end

  wire in_valid = in_valid_reg;

  assign {in_beam, in_pass, in_blk, in_pos, in_beat, in_rows, in_start, in_start_cfg, in_close,
          in_close_any, in_snr_thr, in_live_count} = in_bundle_reg;

  // INPUT SLOT WRITE
  wire close_valid = in_valid && in_close;
  wire data_valid = in_valid && !in_close;
  wire first_beat = in_beat == 7'd0;
  wire data_ready = !slot_full_reg[wr_slot_reg] && (!first_beat || desc_s_ready);

  assign in_ready = in_close ? desc_s_ready : data_ready;

  wire close_accept = close_valid && desc_s_ready;
  wire data_accept = data_valid && data_ready;
  wire first_accept = data_accept && first_beat;
  wire half_accept = data_accept && in_beat[5:0] == 6'd63;

  assign desc_s_valid = close_valid || (data_valid && first_beat && !slot_full_reg[wr_slot_reg]);
  assign desc_s_data = {
    in_close,
    in_close_any,
    in_beam,
    in_pass,
    in_blk,
    in_pos,
    in_start,
    in_start_cfg,
    in_snr_thr,
    in_live_count
  };

  // Tree bookkeeping runs the cycle after beat 0, long before the half completes.
  wire [STREAM_W-1:0] tree_index = `IZS_STREAM(tree_beam_reg[BW-1:0], tree_pass_reg);
  wire [STREAM_W-1:0] close_index = `IZS_STREAM(in_beam[BW-1:0], in_pass);
  wire [AGE_W-1:0] tree_age_now = tree_start_reg ? {AGE_W{1'b0}} : age_next_reg[tree_index];
  wire [ADDR_W-1:0] pass_base = pass_base_table[tree_pass_reg];
  wire [ADDR_W-1:0] beam_base = {{(ADDR_W - `IZS_BEAM_W) {1'b0}}, tree_beam_reg} * BEAM_WORDS_A;

  always @(posedge clk) begin
    if (first_accept) begin
      tree_beam_reg  <= in_beam;
      tree_pass_reg  <= in_pass;
      tree_start_reg <= in_start;
      tree_tau_reg   <= in_pos[3:0];
    end
    if (tree_info_reg) begin
      tree_age_reg  <= tree_age_now;
      tree_base_reg <= beam_base + pass_base;
    end
  end

  integer ai;
  always @(posedge clk) begin
    if (!rst_n) begin
      tree_info_reg <= 1'b0;
      for (ai = 0; ai < STREAMS; ai = ai + 1) begin
        age_next_reg[ai] <= {AGE_W{1'b0}};
      end
    end else begin
      tree_info_reg <= first_accept;
      if (tree_info_reg) begin
        age_next_reg[tree_index] <= tree_age_now == {AGE_W{1'b1}} ? tree_age_now : tree_age_now + 1'b1;
      end
      if (close_accept) begin
        age_next_reg[close_index] <= {AGE_W{1'b0}};
      end
    end
  end

  // SEQUENCER
  reg q0_valid_reg;
  reg [6:0] q0_pos_reg;
  reg q0_skip_reg;
  reg q0_slot_reg;
  reg [ADDR_W-1:0] q0_base_reg;
  reg [3:0] q0_tau_reg;
  reg [AGE_W-1:0] q0_age_reg;
  reg q0_half_reg;
  reg [CREDIT_W-1:0] credit_reg;

  wire i_free;
  wire i_free_slot;
  wire pair_pop;

  wire next_skip = slot_skip_reg[rd_slot_reg];
  wire [CREDIT_W-1:0] next_need = next_skip ? 6'd8 : 6'd16;
  wire q0_last = {1'b0, q0_pos_reg} == (q0_skip_reg ? SKIP_STEPS - 8'd1 : FULL_STEPS - 8'd1);
  wire job_start = (!q0_valid_reg || q0_last) && slot_full_reg[rd_slot_reg] &&
      credit_reg >= next_need;

  always @(posedge clk) begin
    if (!rst_n) begin
      q0_valid_reg <= 1'b0;
      q0_pos_reg   <= 7'd0;
      rd_slot_reg  <= 1'b0;
      credit_reg   <= PAIR_DEPTH;
    end else begin
      if (job_start) begin
        q0_valid_reg <= 1'b1;
        q0_pos_reg   <= 7'd0;
        rd_slot_reg  <= !rd_slot_reg;
      end else if (q0_valid_reg && q0_last) begin
        q0_valid_reg <= 1'b0;
      end else if (q0_valid_reg) begin
        q0_pos_reg <= q0_pos_reg + 1'b1;
      end
      credit_reg <= credit_reg - (job_start ? next_need : 6'd0) + {5'd0, pair_pop};
    end
  end

  always @(posedge clk) begin
    if (job_start) begin
      q0_skip_reg <= next_skip;
      q0_slot_reg <= rd_slot_reg;
      q0_base_reg <= slot_base_reg[rd_slot_reg];
      q0_tau_reg  <= slot_tau_reg[rd_slot_reg];
      q0_age_reg  <= slot_age_reg[rd_slot_reg];
      q0_half_reg <= slot_half_reg[rd_slot_reg];
    end
  end

  // SLOT STATE
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_full_reg <= 2'b00;
      wr_slot_reg   <= 1'b0;
    end else begin
      if (half_accept) begin
        wr_slot_reg <= !wr_slot_reg;
      end
      if (half_accept) begin
        slot_full_reg[wr_slot_reg] <= 1'b1;
      end
      if (i_free) begin
        slot_full_reg[i_free_slot] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (half_accept) begin
      slot_skip_reg[wr_slot_reg] <= tree_pass_reg != {PASS_W{1'b0}};
      slot_base_reg[wr_slot_reg] <= in_beat[6] ?
          tree_base_reg + (tree_pass_reg != {PASS_W{1'b0}} ? SKIP_HALF_A : FULL_HALF_A) :
          tree_base_reg;
      slot_tau_reg[wr_slot_reg] <= tree_tau_reg;
      slot_age_reg[wr_slot_reg] <= tree_age_reg;
      slot_half_reg[wr_slot_reg] <= in_beat[6];
    end
  end

  // STEP LOOKUP
  reg q1_valid_reg;
  reg [ENTRY_W-1:0] q1_entry_reg;
  reg q1_parity_reg;
  reg q1_slot_reg;
  reg [ADDR_W-1:0] q1_base_reg;
  reg [3:0] q1_tau_reg;
  reg [AGE_W-1:0] q1_age_reg;
  reg q1_half_reg;

  wire [6:0] table_index = q0_skip_reg ? q0_pos_reg + FULL_STEPS[6:0] : q0_pos_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      q1_valid_reg <= 1'b0;
    end else begin
      q1_valid_reg <= q0_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (q0_valid_reg) begin
      q1_entry_reg  <= step_table[table_index];
      q1_parity_reg <= q0_pos_reg[0];
      q1_slot_reg   <= q0_slot_reg;
      q1_base_reg   <= q0_base_reg;
      q1_tau_reg    <= q0_tau_reg;
      q1_age_reg    <= q0_age_reg;
      q1_half_reg   <= q0_half_reg;
    end
  end

  // ADDRESSES
  wire [2:0] q1_stage = q1_entry_reg[19:17];
  wire [3:0] q1_group = q1_entry_reg[16:13];
  wire [3:0] q1_trial = q1_entry_reg[12:9];
  wire [1:0] q1_rlog = q1_entry_reg[8:7];
  wire [6:0] q1_offset = q1_entry_reg[6:0];

  wire [2:0] ring_mask = q1_rlog == 2'd0 ? 3'd0 : q1_rlog == 2'd1 ? 3'd1 : q1_rlog == 2'd2 ? 3'd3 : 3'd7;
  wire [3:0] even_sample = q1_tau_reg - q1_trial;
  wire [3:0] odd_sample = even_sample - 1'b1;
  wire [2:0] even_slot = even_sample[3:1] & ring_mask;
  wire [2:0] odd_slot = odd_sample[3:1] & ring_mask;
  wire unused_odd_bit = odd_sample[0];
  wire [2:0] write_slot = q1_tau_reg[3:1] & ring_mask;
  wire [ADDR_W-1:0] stream_base = q1_base_reg + {{(ADDR_W - 7) {1'b0}}, q1_offset};

  wire [4:0] group_shifted = {1'b0, q1_group} << q1_stage;
  wire [4:0] lo_index = group_shifted | {1'b0, q1_trial};
  wire [4:0] up_half = 5'd1 << (q1_stage - 1'b1);
  wire [4:0] result_index = group_shifted | {q1_trial, 1'b0};
  wire [AGE_W:0] trial_ext = {{(AGE_W - 3) {1'b0}}, q1_trial};

  // ISSUE
  reg i_valid_reg;
  reg i_parity_reg;
  reg i_slot_reg;
  reg [2:0] i_stage_reg;
  reg [3:0] i_group_reg;
  reg [4:0] i_lo_index_reg;
  reg [4:0] i_up_index_reg;
  reg [4:0] i_result_index_reg;
  reg [ADDR_W-1:0] i_even_addr_reg;
  reg [ADDR_W-1:0] i_odd_addr_reg;
  reg [ADDR_W-1:0] i_write_addr_reg;
  reg i_even_bank_reg;
  reg i_write_bank_reg;
  reg i_trial_zero_reg;
  reg i_even_ok_reg;
  reg i_odd_ok_reg;
  reg i_half_reg;
  reg [3:0] i_trial_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      i_valid_reg <= 1'b0;
    end else begin
      i_valid_reg <= q1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (q1_valid_reg) begin
      i_parity_reg       <= q1_parity_reg;
      i_slot_reg         <= q1_slot_reg;
      i_stage_reg        <= q1_stage;
      i_group_reg        <= q1_group;
      i_lo_index_reg     <= lo_index;
      i_up_index_reg     <= lo_index | up_half;
      i_result_index_reg <= result_index;
      i_even_addr_reg    <= stream_base + {{(ADDR_W - 3) {1'b0}}, even_slot};
      i_odd_addr_reg     <= stream_base + {{(ADDR_W - 3) {1'b0}}, odd_slot};
      i_write_addr_reg   <= stream_base + {{(ADDR_W - 3) {1'b0}}, write_slot};
      i_even_bank_reg    <= even_sample[0];
      i_write_bank_reg   <= q1_tau_reg[0];
      i_trial_zero_reg   <= q1_trial == 4'd0;
      i_even_ok_reg      <= q1_trial != 4'd0 && trial_ext <= {1'b0, q1_age_reg};
      i_odd_ok_reg       <= trial_ext + 1'b1 <= {1'b0, q1_age_reg};
      i_half_reg         <= q1_half_reg;
      i_trial_reg        <= q1_trial;
    end
  end

  // The slot is released after the last stage-1 read.
  assign i_free = i_valid_reg && i_stage_reg == 3'd1 && i_group_reg == 4'd15;
  assign i_free_slot = i_slot_reg;

  // EXECUTE
  reg e_valid_reg;
  reg e_parity_reg;
  reg [ADDR_W-1:0] e_write_addr_reg;
  reg e_write_bank_reg;
  reg e_even_bank_reg;
  reg e_trial_zero_reg;
  reg e_even_ok_reg;
  reg e_odd_ok_reg;
  reg [2:0] e_stage_reg;
  reg [4:0] e_result_index_reg;
  reg e_half_reg;
  reg [3:0] e_trial_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e_valid_reg <= 1'b0;
    end else begin
      e_valid_reg <= i_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (i_valid_reg) begin
      e_parity_reg       <= i_parity_reg;
      e_write_addr_reg   <= i_write_addr_reg;
      e_write_bank_reg   <= i_write_bank_reg;
      e_even_bank_reg    <= i_even_bank_reg;
      e_trial_zero_reg   <= i_trial_zero_reg;
      e_even_ok_reg      <= i_even_ok_reg;
      e_odd_ok_reg       <= i_odd_ok_reg;
      e_stage_reg        <= i_stage_reg;
      e_result_index_reg <= i_result_index_reg;
      e_half_reg         <= i_half_reg;
      e_trial_reg        <= i_trial_reg;
    end
  end

  // BUTTERFLY
  // The delay-line words are registered before the butterfly, because the read from the banks
  // spans the die and leaves no time for the adders in the same cycle.
  reg b_valid_reg;
  reg b_trial_zero_reg;
  reg [WORD_W-1:0] b_hist_even_reg;
  reg [WORD_W-1:0] b_hist_odd_reg;
  reg [2:0] b_stage_reg;
  reg [4:0] b_result_index_reg;
  reg b_half_reg;
  reg [3:0] b_trial_reg;

  wire [WORD_W-1:0] hist_even;
  wire [WORD_W-1:0] hist_odd;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
    end else begin
      b_valid_reg <= e_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (e_valid_reg) begin
      b_trial_zero_reg   <= e_trial_zero_reg;
      b_hist_even_reg    <= hist_even;
      b_hist_odd_reg     <= hist_odd;
      b_stage_reg        <= e_stage_reg;
      b_result_index_reg <= e_result_index_reg;
      b_half_reg         <= e_half_reg;
      b_trial_reg        <= e_trial_reg;
    end
  end

  // WRITE BACK
  reg w_valid_reg;
  reg [2:0] w_stage_reg;
  reg [4:0] w_result_index_reg;
  reg w_half_reg;
  reg [3:0] w_trial_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
    end else begin
      w_valid_reg <= b_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (b_valid_reg) begin
      w_stage_reg        <= b_stage_reg;
      w_result_index_reg <= b_result_index_reg;
      w_half_reg         <= b_half_reg;
      w_trial_reg        <= b_trial_reg;
    end
  end

  // DELAY LINE BANKS
  // Bank {parity, sample}: steps of even and odd position alternate, so the write of one step
  // and the two reads of the next always land in different banks.
  wire [WORD_W-1:0] up_word;
  wire [WORD_W-1:0] bank_rdata[0:3];

  generate
    for (gi = 0; gi < 4; gi = gi + 1) begin : g_bank
      wire read_even = i_valid_reg && !i_trial_zero_reg && i_parity_reg == gi[1] &&
          i_even_bank_reg == gi[0];
      wire read_odd = i_valid_reg && i_parity_reg == gi[1] && i_even_bank_reg != gi[0];
      wire write = e_valid_reg && e_parity_reg == gi[1] && e_write_bank_reg == gi[0];

      izs_ram_sp #(
          .WIDTH(WORD_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk(clk),
          .en(read_even || read_odd || write),
          .we(write),
          .addr(write ? e_write_addr_reg : read_even ? i_even_addr_reg : i_odd_addr_reg),
          .wdata(up_word),
          .rdata(bank_rdata[gi])
      );
    end
  endgenerate

  wire [WORD_W-1:0] even_word = e_even_bank_reg ? bank_rdata[{e_parity_reg, 1'b1}] :
      bank_rdata[{e_parity_reg, 1'b0}];
  wire [WORD_W-1:0] odd_word = e_even_bank_reg ? bank_rdata[{e_parity_reg, 1'b0}] :
      bank_rdata[{e_parity_reg, 1'b1}];
  assign hist_even = even_word & {WORD_W{e_even_ok_reg}};
  assign hist_odd  = odd_word & {WORD_W{e_odd_ok_reg}};

  // LANES
  wire [LANES*OUT_W-1:0] even_out;
  wire [LANES*OUT_W-1:0] odd_out;

  // Lane gi takes beats 4gi to 4gi+3 of a half. Every lane has one row RAM per slot, because a
  // half is written into one slot while the other is read. Stage-1 reads are issued from the
  // lookup stage so the beat is ready at issue.
  wire rows_read = q1_valid_reg && q1_stage == 3'd1;

  generate
    for (gi = 0; gi < LANES; gi = gi + 1) begin : g_lane
      wire [79:0] slot_beat[0:1];

      for (gs = 0; gs < 2; gs = gs + 1) begin : g_slot
        wire write = data_accept && wr_slot_reg == gs[0] && in_beat[5:2] == gi[3:0];
        wire read = rows_read && q1_slot_reg == gs[0];

        izs_ram_sp #(
            .WIDTH(80),
            .DEPTH(4)
        ) u_rows (
            .clk(clk),
            .en(write || read),
            .we(write),
            .addr(write ? in_beat[1:0] : q1_group[3:2]),
            .wdata(in_rows),
            .rdata(slot_beat[gs])
        );
      end

      wire [79:0] row_beat = slot_beat[i_slot_reg];
      wire [19:0] row_pair = row_beat[20*i_group_reg[1:0]+:20];

      izs_tree1_lane #(
          .VALUE_W(VALUE_W),
          .OUT_W  (OUT_W)
      ) u_lane (
          .clk(clk),
          .issue_valid(i_valid_reg),
          .issue_stage(i_stage_reg),
          .issue_lo_index(i_lo_index_reg),
          .issue_up_index(i_up_index_reg),
          .issue_row_lo(row_pair[9:0]),
          .issue_row_up(row_pair[19:10]),
          .up_value(up_word[gi*VALUE_W+:VALUE_W]),
          .exec_valid(e_valid_reg),
          .add_valid(b_valid_reg),
          .add_trial_zero(b_trial_zero_reg),
          .add_hist_even(b_hist_even_reg[gi*VALUE_W+:VALUE_W]),
          .add_hist_odd(b_hist_odd_reg[gi*VALUE_W+:VALUE_W]),
          .write_valid(w_valid_reg),
          .write_stage(w_stage_reg),
          .write_index(w_result_index_reg),
          .out_even(even_out[gi*OUT_W+:OUT_W]),
          .out_odd(odd_out[gi*OUT_W+:OUT_W])
      );
    end
  endgenerate

  // RESULT PAIRS
  wire pair_push = w_valid_reg && w_stage_reg == 3'd5;
  wire pair_s_ready;
  wire pair_m_valid;
  wire [PAIR_W-1:0] pair_m_data;
  wire [$clog2(PAIR_DEPTH+1)-1:0] pair_level;

  izs_fifo_ram #(
      .WIDTH(PAIR_W),
      .DEPTH(PAIR_DEPTH)
  ) u_pairs (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(pair_push),
      .s_ready(pair_s_ready),
      .s_data({w_half_reg, w_trial_reg, odd_out, even_out}),
      .m_valid(pair_m_valid),
      .m_ready(pair_pop),
      .m_data(pair_m_data),
      .level(pair_level)
  );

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

  // OUTPUT BEATS
  localparam OUT_PAYLOAD_W = `IZS_BEAM_W + PASS_W + `IZS_BLK_W + `IZS_POS_W + 5 + 1 + 256 + 5 +
      `IZS_SNR_W + `IZS_LIVE_W;

  reg odd_beat_reg;

  wire head_close = desc_m_data[DESC_W-1];
  wire head_close_any = desc_m_data[DESC_W-2];
  wire [`IZS_BEAM_W-1:0] head_beam = desc_m_data[DESC_W-3-:`IZS_BEAM_W];
  wire [PASS_W-1:0] head_pass = desc_m_data[DESC_W-3-`IZS_BEAM_W-:PASS_W];
  wire [`IZS_BLK_W-1:0] head_blk = desc_m_data[DESC_W-3-`IZS_BEAM_W-PASS_W-:`IZS_BLK_W];
  wire [`IZS_POS_W-1:0] head_pos = desc_m_data[`IZS_POS_W+2+`IZS_SNR_W+`IZS_LIVE_W-1-:`IZS_POS_W];
  wire head_start = desc_m_data[`IZS_SNR_W+`IZS_LIVE_W+1];
  wire head_start_cfg = desc_m_data[`IZS_SNR_W+`IZS_LIVE_W];
  wire [`IZS_SNR_W-1:0] head_snr = desc_m_data[`IZS_SNR_W+`IZS_LIVE_W-1-:`IZS_SNR_W];
  wire [`IZS_LIVE_W-1:0] head_live = desc_m_data[`IZS_LIVE_W-1:0];

  wire pair_half = pair_m_data[PAIR_W-1];
  wire [3:0] pair_trial = pair_m_data[PAIR_W-2-:4];
  wire [LANES*OUT_W-1:0] pair_values = odd_beat_reg ? pair_m_data[2*LANES*OUT_W-1:LANES*OUT_W] :
      pair_m_data[LANES*OUT_W-1:0];

  reg [255:0] beat_data;
  integer li;
  always @(*) begin
    for (li = 0; li < LANES; li = li + 1) begin
      beat_data[16*li+:16] = {1'b0, pair_values[OUT_W*li+:OUT_W]};
    end
  end

  wire fmt_valid = desc_m_valid && (head_close || pair_m_valid);
  wire fmt_last = head_close || (pair_half && pair_trial == 4'd15 && odd_beat_reg);
  wire out_s_ready;
  wire fmt_accept = fmt_valid && out_s_ready;

  assign pair_pop = fmt_accept && !head_close && odd_beat_reg;
  assign desc_m_ready = fmt_accept && fmt_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      odd_beat_reg <= 1'b0;
    end else if (fmt_accept && !head_close) begin
      odd_beat_reg <= !odd_beat_reg;
    end
  end

  wire [OUT_PAYLOAD_W-1:0] fmt_data = {
    head_beam,
    head_pass,
    head_blk,
    head_pos,
    head_close ? 5'd0 : {pair_trial, odd_beat_reg},
    head_close ? 1'b0 : pair_half,
    head_close ? 256'd0 : beat_data,
    fmt_last,
    head_start,
    head_start_cfg,
    head_close,
    head_close_any,
    head_snr,
    head_live
  };
  wire [OUT_PAYLOAD_W-1:0] out_data;
  wire [1:0] out_level;

  // A two-entry queue rather than a skid slice, so t1_ready moves only its pointers and not the
  // enables of every payload bit.
  izs_fifo #(
      .WIDTH(OUT_PAYLOAD_W),
      .DEPTH(2)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(fmt_valid),
      .s_ready(out_s_ready),
      .s_data(fmt_data),
      .m_valid(t1_valid),
      .m_ready(t1_ready),
      .m_data(out_data),
      .level(out_level)
  );

  assign {t1_beam, t1_pass, t1_blk, t1_pos, t1_trial, t1_half, t1_data, t1_last, t1_start,
          t1_start_cfg, t1_close, t1_close_any, t1_snr_thr, t1_live_count} = out_data;

  assign busy_tree1 = i_valid_reg;

  wire unused_inputs = &{1'b0, scr_last, scr_live, pair_s_ready, pair_level, desc_level, out_level};

  // STATUS
  reg t1_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t1_idle_reg <= 1'b1;
    end else begin
      t1_idle_reg <= !in_valid && !desc_m_valid && !t1_valid;
    end
  end

  assign t1_idle = t1_idle_reg;

endmodule
