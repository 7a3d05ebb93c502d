// Bound checker of izs_tree1: handshakes, beat counts, bank use and the trial-0 invariant.
`include "izs_defs.vh"

module izs_tree1_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         scr_valid,
    input logic         scr_ready,
    input logic [  5:0] scr_beam,
    input logic [  2:0] scr_pass,
    input logic [ 31:0] scr_blk,
    input logic [  9:0] scr_pos,
    input logic [  6:0] scr_beat,
    input logic         scr_last,
    input logic [ 79:0] scr_rows,
    input logic [  7:0] scr_live,
    input logic         scr_start,
    input logic         scr_start_cfg,
    input logic         scr_close,
    input logic         scr_close_any,
    input logic [ 15:0] scr_snr_thr,
    input logic [ 10:0] scr_live_count,
    input logic         t1_valid,
    input logic         t1_ready,
    input logic [  5:0] t1_beam,
    input logic [  2:0] t1_pass,
    input logic [ 31:0] t1_blk,
    input logic [  9:0] t1_pos,
    input logic [  4:0] t1_trial,
    input logic         t1_half,
    input logic [255:0] t1_data,
    input logic         t1_last,
    input logic         t1_start,
    input logic         t1_start_cfg,
    input logic         t1_close,
    input logic         t1_close_any,
    input logic [ 15:0] t1_snr_thr,
    input logic [ 10:0] t1_live_count,
    input logic         in_valid,
    input logic         in_ready,
    input logic [168:0] in_bundle,
    input logic         issue_valid,
    input logic         issue_parity,
    input logic [  2:0] issue_stage,
    input logic [  4:0] issue_lo_index,
    input logic [  4:0] issue_up_index,
    input logic         exec_valid,
    input logic         exec_parity,
    input logic [  2:0] exec_stage,
    input logic [  4:0] exec_result_index,
    input logic         add_valid,
    input logic [  2:0] add_stage,
    input logic [  4:0] add_result_index,
    input logic         write_valid,
    input logic [  2:0] write_stage,
    input logic [  4:0] write_result_index
);

  wire scr_fire = scr_valid && scr_ready;
  wire t1_fire = t1_valid && t1_ready;

  // HANDSHAKES
  assert_input_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_valid && !scr_ready |=> scr_valid && $stable(
      {scr_beam, scr_pass, scr_blk, scr_pos, scr_beat, scr_last, scr_rows, scr_live, scr_start,
       scr_start_cfg, scr_close, scr_close_any, scr_snr_thr, scr_live_count}
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: row beat changed while stalled");
  end

  assert_output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_valid && !t1_ready |=> t1_valid && $stable(
      {t1_beam, t1_pass, t1_blk, t1_pos, t1_trial, t1_half, t1_data, t1_last, t1_start, t1_start_cfg,
       t1_close, t1_close_any, t1_snr_thr, t1_live_count}
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: output beat changed while stalled");
  end

  // INPUT REGISTER
  // The slice holds at most two beats and hands them on unchanged and in order.
  wire [168:0] scr_bundle = {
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
  logic [168:0] slice_queue[$];

  izs_skid_chk #(
      .WIDTH(169)
  ) u_slice_chk (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(scr_valid),
      .s_ready(scr_ready),
      .s_data(scr_bundle),
      .m_valid(in_valid),
      .m_ready(in_ready),
      .m_data(in_bundle)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_queue.delete();
    end else begin
      if (in_valid && in_ready) void'(slice_queue.pop_front());
      if (scr_fire) slice_queue.push_back(scr_bundle);
    end
  end

  assert_slice_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid |-> slice_queue.size() != 0 && in_bundle == slice_queue[0])
  else begin
    izs_check_pkg::failures++;
    $error("%m: row beat left the input register out of order or changed");
  end

  // PASS RANGE
  assert_pass_range :
  assert property (@(posedge clk) disable iff (!rst_n) scr_valid |-> scr_pass < 3'(`IZS_PASSES))
  else begin
    izs_check_pkg::failures++;
    $error("%m: row beat of pass %0d", scr_pass);
  end

  // DELAY LINE BANKS
  assert_bank_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && exec_valid |-> issue_parity != exec_parity)
  else begin
    izs_check_pkg::failures++;
    $error("%m: delay-line read and write in one bank group");
  end

  // STAGE RESULTS
  // A step reads the results of the stage before from the lane register files at issue, so no
  // step still in execute, butterfly or write-back may write an entry that it reads. Stages 1 and
  // 3 write the file that stages 2 and 4 read, and stages 2 and 4 the one that 3 and 5 read.
  function automatic logic pending_write(logic valid, logic [2:0] stage, logic [4:0] index,
                                         logic [2:0] read_stage, logic [4:0] read_index);
    pending_write = valid && stage != 3'd5 && stage[0] != read_stage[0] &&
        index[4:1] == read_index[4:1];
  endfunction

  function automatic logic read_blocked(logic [4:0] read_index);
    read_blocked = pending_write(exec_valid, exec_stage, exec_result_index, issue_stage,
                                 read_index) ||
        pending_write(add_valid, add_stage, add_result_index, issue_stage, read_index) ||
        pending_write(write_valid, write_stage, write_result_index, issue_stage, read_index);
  endfunction

  logic result_pending;
  always_comb result_pending = read_blocked(issue_lo_index) || read_blocked(issue_up_index);

  assert_result_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid && issue_stage != 3'd1 |-> !result_pending)
  else begin
    izs_check_pkg::failures++;
    $error("%m: stage-%0d step reads a result that is not yet written", $sampled(issue_stage));
  end

  // INPUT BEATS
  logic [7:0] in_beat;
  logic [10:0] in_live;
  logic [14:0] in_sum[32];
  logic [239:0] sum_queue[$];

  function automatic logic [10:0] live_bits(logic [7:0] live);
    live_bits = 11'(live[0]) + 11'(live[1]) + 11'(live[2]) + 11'(live[3]) + 11'(live[4]) +
        11'(live[5]) + 11'(live[6]) + 11'(live[7]);
  endfunction

  function automatic logic [14:0] beat_sum(logic [79:0] rows);
    beat_sum = 15'(rows[9:0]) + 15'(rows[19:10]) + 15'(rows[29:20]) + 15'(rows[39:30]) +
        15'(rows[49:40]) + 15'(rows[59:50]) + 15'(rows[69:60]) + 15'(rows[79:70]);
  endfunction

  logic dead_rows_zero;
  always_comb begin
    dead_rows_zero = 1'b1;
    for (int i = 0; i < 8; i++) begin
      if (!scr_live[i] && scr_rows[10*i+:10] != 10'd0) dead_rows_zero = 1'b0;
    end
  end

  assert_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_fire && !scr_close |-> scr_beat == in_beat[6:0] && scr_last == (scr_beat == 7'd127))
  else begin
    izs_check_pkg::failures++;
    $error("%m: row beat %0d out of order, expected %0d", scr_beat, in_beat);
  end

  assert_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_fire && scr_close |-> in_beat == 8'd0 && scr_last)
  else begin
    izs_check_pkg::failures++;
    $error("%m: close token inside a spectrum");
  end

  assert_dead_rows_zero :
  assert property (@(posedge clk) disable iff (!rst_n) scr_fire && !scr_close |-> dead_rows_zero)
  else begin
    izs_check_pkg::failures++;
    $error("%m: a dead row carries a value");
  end

  assert_live_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      scr_fire && !scr_close && scr_last |-> in_live + live_bits(
      scr_live
  ) == scr_live_count)
  else begin
    izs_check_pkg::failures++;
    $error("%m: live bits do not add up to the live-row count");
  end

  logic [239:0] half_sums;
  always_comb begin
    for (int i = 0; i < 15; i++) begin
      half_sums[15*i+:15] = in_sum[{scr_beat[6], i[3:0]}];
    end
    half_sums[15*15+:15] = in_sum[{scr_beat[6], 4'd15}] + beat_sum(scr_rows);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_beat <= 8'd0;
      in_live <= 11'd0;
    end else if (scr_fire && !scr_close) begin
      in_beat <= scr_last ? 8'd0 : in_beat + 8'd1;
      in_live <= scr_last ? 11'd0 : in_live + live_bits(scr_live);
      in_sum[scr_beat[6:2]] <= (scr_beat[1:0] == 2'd0 ? 15'd0 : in_sum[scr_beat[6:2]]) + beat_sum(
          scr_rows
      );
    end
  end

  // Row sums of each pass-0 half, in input order, until its trial 0 leaves.
  wire trial0_fire = t1_fire && !t1_close && t1_trial == 5'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_queue.delete();
    end else begin
      if (trial0_fire) void'(sum_queue.pop_front());
      if (scr_fire && !scr_close && scr_pass == 3'd0 && scr_beat[5:0] == 6'd63) begin
        sum_queue.push_back(half_sums);
      end
    end
  end

  // OUTPUT BEATS
  logic [6:0] out_beats;
  logic out_inside;
  logic [5:0] head_beam;
  logic [2:0] head_pass;
  logic [31:0] head_blk;
  logic [9:0] head_pos;
  wire [6:0] tree_beats = t1_pass == 3'd0 ? 7'd64 : 7'd32;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_beats  <= 7'd0;
      out_inside <= 1'b0;
    end else if (t1_fire) begin
      out_beats  <= t1_last ? 7'd0 : out_beats + 7'd1;
      out_inside <= !t1_last;
      head_beam  <= t1_beam;
      head_pass  <= t1_pass;
      head_blk   <= t1_blk;
      head_pos   <= t1_pos;
    end
  end

  assert_tree_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_fire && !t1_close |-> t1_last == (out_beats + 7'd1 == tree_beats))
  else begin
    izs_check_pkg::failures++;
    $error("%m: last flag on beat %0d", out_beats);
  end

  assert_close_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_fire && t1_close |-> t1_last && out_beats == 7'd0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: close token inside a tree");
  end

  assert_header_constant :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_fire && out_inside |->
      {t1_beam, t1_pass, t1_blk, t1_pos} == {head_beam, head_pass, head_blk, head_pos})
  else begin
    izs_check_pkg::failures++;
    $error("%m: beats of one tree disagree on beam, pass or sample");
  end

  assert_skipped_trials :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_fire && !t1_close && t1_pass != 3'd0 |-> t1_trial >= 5'd16)
  else begin
    izs_check_pkg::failures++;
    $error("%m: decimated tree sent subband trial %0d", t1_trial);
  end

  // TRIAL ZERO
  logic trial0_ok;
  always_comb begin
    trial0_ok = sum_queue.size() != 0;
    if (trial0_ok) begin
      for (int i = 0; i < 16; i++) begin
        if (t1_data[16*i+:16] != {1'b0, sum_queue[0][15*i+:15]}) trial0_ok = 1'b0;
      end
    end
  end

  assert_trial0_sum :
  assert property (@(posedge clk) disable iff (!rst_n) trial0_fire |-> trial0_ok)
  else begin
    izs_check_pkg::failures++;
    $error("%m: subband trial 0 differs from the plain row sum (beam %0d half %0d)", t1_beam,
           t1_half);
  end

endmodule

bind izs_tree1 izs_tree1_chk u_izs_tree1_chk (
    .clk(clk),
    .rst_n(rst_n),
    .scr_valid(scr_valid),
    .scr_ready(scr_ready),
    .scr_beam(scr_beam),
    .scr_pass(scr_pass),
    .scr_blk(scr_blk),
    .scr_pos(scr_pos),
    .scr_beat(scr_beat),
    .scr_last(scr_last),
    .scr_rows(scr_rows),
    .scr_live(scr_live),
    .scr_start(scr_start),
    .scr_start_cfg(scr_start_cfg),
    .scr_close(scr_close),
    .scr_close_any(scr_close_any),
    .scr_snr_thr(scr_snr_thr),
    .scr_live_count(scr_live_count),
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
    .in_valid(in_valid_reg),
    .in_ready(in_ready),
    .in_bundle(in_bundle_reg),
    .issue_valid(i_valid_reg),
    .issue_parity(i_parity_reg),
    .issue_stage(i_stage_reg),
    .issue_lo_index(i_lo_index_reg),
    .issue_up_index(i_up_index_reg),
    .exec_valid(e_valid_reg),
    .exec_parity(e_parity_reg),
    .exec_stage(e_stage_reg),
    .exec_result_index(e_result_index_reg),
    .add_valid(b_valid_reg),
    .add_stage(b_stage_reg),
    .add_result_index(b_result_index_reg),
    .write_valid(w_valid_reg),
    .write_stage(w_stage_reg),
    .write_result_index(w_result_index_reg)
);
