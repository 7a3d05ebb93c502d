module izs_tree2_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         f_valid,
    input logic [ 10:0] f_pos,
    input logic         f_half,
    input logic [255:0] f_data,
    input logic         f_done,
    input logic [  4:0] td_tile,
    input logic [ 11:0] td_vend,
    input logic         t2_lo_free,
    input logic         t2_hi_free,
    input logic [  6:0] t2_hi_limit,
    input logic         l2_valid,
    input logic         l2_ready,
    input logic [  3:0] l2_tag,
    input logic [  4:0] l2_tile,
    input logic [  1:0] l2_round,
    input logic [  9:0] l2_pos,
    input logic         l2_first,
    input logic         l2_last,
    input logic [159:0] l2_data,
    input logic         l2_rd_err,
    input logic         l2_last_tile,
    input logic         busy_tree2,
    input logic         fill_valid_reg,
    input logic         fill_buf_reg,
    input logic         fill_half_reg,
    input logic         compute_buf_reg,
    input logic         drain_buf_reg,
    input logic [ 31:0] drain_en,
    input logic [ 10:0] fill_pos_reg,
    input logic [  2:0] fill_state,
    input logic         drain_active,
    input logic [  1:0] drain_round,
    input logic [  7:0] drain_word
);

  localparam logic [2:0] BufEmpty = 3'd0;
  localparam logic [2:0] BufDrain = 3'd4;

  localparam int SampleW = 20;
  localparam int Positions = 1024;
  localparam int Pending = 4;

  logic [184:0] l2_payload;
  assign l2_payload = {
    l2_tag, l2_tile, l2_round, l2_pos, l2_first, l2_last, l2_data, l2_rd_err, l2_last_tile
  };

  // LANE HANDSHAKE
  a_l2_hold :
  assert property (@(posedge clk) disable iff (!rst_n) l2_valid && !l2_ready |=> l2_valid)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: l2_valid dropped without l2_ready");
  end

  a_l2_stable :
  assert property (@(posedge clk) disable iff (!rst_n) l2_valid && !l2_ready |=> $stable(
      l2_payload
  ))
  else begin
    izs_check_pkg::failures++;
    $error("tree2: lane payload changed while stalled");
  end

  a_l2_known :
  assert property (@(posedge clk) disable iff (!rst_n) l2_valid |-> !$isunknown(l2_payload))
  else begin
    izs_check_pkg::failures++;
    $error("tree2: unknown lane payload");
  end

  // FILL RULES
  a_fill_lo_free :
  assert property (@(posedge clk) disable iff (!rst_n) f_valid && !f_pos[10] |-> t2_lo_free)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: fill wrote positions 0..1023 while not free");
  end

  a_fill_hi_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_valid && f_pos[10] |-> t2_hi_free || f_pos[9:3] < t2_hi_limit)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: fill wrote position %0d while not free (limit %0d)", f_pos, t2_hi_limit);
  end

  // The upper limit falls only behind f_done, except in the cycle after reset.
  a_hi_limit_hold :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && t2_hi_limit < $past(
      t2_hi_limit
  ) |-> $past(
      f_done
  ))
  else begin
    izs_check_pkg::failures++;
    $error("tree2: t2_hi_limit fell without f_done");
  end

  // An upper write into a buffer that is not empty lands behind the last drain round.
  a_fill_behind_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid_reg && fill_pos_reg[10] && fill_state != BufEmpty |->
      fill_state == BufDrain && fill_buf_reg == drain_buf_reg &&
      (!drain_active || drain_round == 2'd3 && fill_pos_reg[9:2] < drain_word))
  else begin
    izs_check_pkg::failures++;
    $error("tree2: fill wrote position %0d ahead of the drain (state %0d, round %0d, word %0d)",
           fill_pos_reg, fill_state, drain_round, drain_word);
  end

  // A level falls only behind f_done, except in the cycle after reset.
  a_lo_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      t2_lo_free
  ) && $past(
      rst_n
  ) |-> $past(
      f_done
  ))
  else begin
    izs_check_pkg::failures++;
    $error("tree2: t2_lo_free fell without f_done");
  end

  a_hi_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      t2_hi_free
  ) && $past(
      rst_n
  ) |-> $past(
      f_done
  ))
  else begin
    izs_check_pkg::failures++;
    $error("tree2: t2_hi_free fell without f_done");
  end

  a_done_hi_free :
  assert property (@(posedge clk) disable iff (!rst_n) f_done |-> t2_hi_free)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: f_done while the fill buffer was not free");
  end

  a_fill_not_compute :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid_reg && busy_tree2 |-> fill_buf_reg != compute_buf_reg)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: fill beat written into the buffer under compute");
  end

  a_fill_not_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid_reg && fill_buf_reg == drain_buf_reg |->
      (fill_half_reg ? drain_en[31:16] : drain_en[15:0]) == 16'd0)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: drain read and fill write met on one row bank");
  end

  // VALID RANGE
  // vend is given at f_done and must reach into the upper half. The tiles come out in fill
  // order, so a queue of the vends at f_done gives the last position of every round.
  localparam int FirstVend = 1024;
  localparam int LastVend = 2047;

  logic [9:0] vend_queue[Pending];
  int vend_wr;
  int vend_rd;
  int vend_count;
  logic tile_out_end;
  logic [9:0] round_end;

  a_vend_range :
  assert property (@(posedge clk) disable iff (!rst_n) f_done |-> !$isunknown(
      td_vend
  ) && td_vend >= 12'(FirstVend) && td_vend <= 12'(LastVend))
  else begin
    izs_check_pkg::failures++;
    $error("tree2: vend %0d at f_done out of range", td_vend);
  end

  assign tile_out_end = l2_valid && l2_ready && l2_last && l2_round == 2'd3;
  assign round_end = vend_queue[vend_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vend_wr    <= 0;
      vend_rd    <= 0;
      vend_count <= 0;
    end else begin
      if (f_done) begin
        vend_queue[vend_wr] <= td_vend[9:0];
        vend_wr <= (vend_wr + 1) % Pending;
      end
      if (tile_out_end) begin
        vend_rd <= (vend_rd + 1) % Pending;
      end
      vend_count <= vend_count + (f_done ? 1 : 0) - (tile_out_end ? 1 : 0);
    end
  end

  a_vend_pending :
  assert property (@(posedge clk) disable iff (!rst_n) l2_valid |-> vend_count > 0)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: lane output without a filled tile");
  end

  a_vend_pos :
  assert property (@(posedge clk) disable iff (!rst_n) l2_valid |-> l2_pos <= round_end)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: lane position %0d beyond the tile's vend position %0d", l2_pos, round_end);
  end

  a_vend_last :
  assert property (@(posedge clk) disable iff (!rst_n) l2_valid |-> l2_last == (l2_pos == round_end))
  else begin
    izs_check_pkg::failures++;
    $error("tree2: l2_last %0b at position %0d, the tile ends at %0d", l2_last, l2_pos, round_end);
  end

  a_vend_queue :
  assert property (@(posedge clk) disable iff (!rst_n) vend_count <= Pending)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: %0d tiles between fill and drain", vend_count);
  end

  // TRIAL 0 INVARIANT
  // Trial 0 of tile 0 must equal the plain sum of the 32 subband trial-0 series. The
  // checker keeps the half sums of every fill beat per buffer and takes a copy at f_done.
  logic [SampleW-1:0] half_sum        [      2][        2] [Positions];
  logic [SampleW-1:0] snapshot        [Pending][Positions];
  logic               fill_sel;
  int                 snap_wr;
  int                 snap_rd;
  int                 snap_count;
  logic [SampleW-1:0] beat_sum;
  logic               trial0_check;
  logic [SampleW-1:0] trial0_expected;

  always_comb begin
    beat_sum = '0;
    for (int subband = 0; subband < 16; subband++) begin
      beat_sum = beat_sum + SampleW'(f_data[16*subband+:16]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_sel   <= 1'b0;
      snap_wr    <= 0;
      snap_rd    <= 0;
      snap_count <= 0;
    end else begin
      if (f_valid && f_pos[10]) begin
        half_sum[fill_sel][f_half][f_pos[9:0]] <= beat_sum;
      end
      if (f_done) begin
        fill_sel <= !fill_sel;
        if (td_tile == 5'd0) begin
          for (int pos = 0; pos < Positions; pos++) begin
            snapshot[snap_wr][pos] <= half_sum[fill_sel][0][pos] + half_sum[fill_sel][1][pos];
          end
          snap_wr <= (snap_wr + 1) % Pending;
        end
      end
      if (trial0_check && l2_last) begin
        snap_rd <= (snap_rd + 1) % Pending;
      end
      snap_count <= snap_count + (f_done && td_tile == 5'd0 ? 1 : 0) -
          (trial0_check && l2_last ? 1 : 0);
    end
  end

  assign trial0_check = l2_valid && l2_ready && l2_tile == 5'd0 && l2_round == 2'd0;
  assign trial0_expected = snapshot[snap_rd][l2_pos];

  a_trial0_pending :
  assert property (@(posedge clk) disable iff (!rst_n) trial0_check |-> snap_count > 0)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: tile 0 output without a filled tile 0");
  end

  a_trial0_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      trial0_check |-> l2_data[SampleW-1:0] == trial0_expected)
  else begin
    izs_check_pkg::failures++;
    $error("tree2: trial 0 differs from the subband sum at position %0d", l2_pos);
  end

endmodule

bind izs_tree2 izs_tree2_chk u_tree2_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .f_valid        (f_valid),
    .f_pos          (f_pos),
    .f_half         (f_half),
    .f_data         (f_data),
    .f_done         (f_done),
    .td_tile        (td_tile),
    .td_vend        (td_vend),
    .t2_lo_free     (t2_lo_free),
    .t2_hi_free     (t2_hi_free),
    .t2_hi_limit    (t2_hi_limit),
    .l2_valid       (l2_valid),
    .l2_ready       (l2_ready),
    .l2_tag         (l2_tag),
    .l2_tile        (l2_tile),
    .l2_round       (l2_round),
    .l2_pos         (l2_pos),
    .l2_first       (l2_first),
    .l2_last        (l2_last),
    .l2_data        (l2_data),
    .l2_rd_err      (l2_rd_err),
    .l2_last_tile   (l2_last_tile),
    .busy_tree2     (busy_tree2),
    .fill_valid_reg (fill_valid_reg),
    .fill_buf_reg   (fill_buf_reg),
    .fill_half_reg  (fill_half_reg),
    .compute_buf_reg(compute_buf_reg),
    .drain_buf_reg  (drain_buf_reg),
    .drain_en       (drain_en),
    .fill_pos_reg   (fill_pos_reg),
    .fill_state     (state_reg[fill_buf_reg]),
    .drain_active   (u_drain.active_reg),
    .drain_round    (u_drain.round_reg),
    .drain_word     (u_drain.word_reg)
);
