// Simulation form of the level-2 tile buffer proofs and of the engine contracts they rest on.
`include "izs_defs.vh"

module izs_tree2_formal_chk #(
    parameter int DESC_W = `IZS_TAG_W + 7
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   f_valid,
    input logic [   `IZS_POS_W:0] f_pos,
    input logic                   f_done,
    input logic [ `IZS_TAG_W-1:0] td_tag,
    input logic [            4:0] td_tile,
    input logic                   td_last_tile,
    input logic                   td_rd_err,
    input logic [`IZS_TPOS_W-1:0] td_vend,
    input logic                   t2_lo_free,
    input logic                   t2_hi_free,
    input logic [            6:0] t2_hi_limit,
    input logic [            2:0] state0,
    input logic [            2:0] state1,
    input logic                   fill_sel,
    input logic                   compute_sel,
    input logic                   compute_buf,
    input logic                   drain_sel,
    input logic                   drain_buf,
    input logic                   core_start,
    input logic                   core_busy,
    input logic                   core_done,
    input logic [            4:0] core_tile,
    input logic [`IZS_TPOS_W-1:0] core_vend,
    input logic                   drain_start,
    input logic                   drain_done,
    input logic                   drain_idle,
    input logic [     DESC_W-1:0] drain_desc,
    input logic [`IZS_TPOS_W-1:0] drain_vend,
    input logic [           31:0] drain_en,
    input logic                   write_valid,
    input logic                   write_buf,
    input logic                   write_half,
    input logic [   `IZS_POS_W:0] write_pos,
    input logic                   drain_active,
    input logic [            6:0] drain_passed
);

  localparam logic [2:0] BufEmpty = 3'd0;
  localparam logic [2:0] BufFull = 3'd1;
  localparam logic [2:0] BufCompute = 3'd2;
  localparam logic [2:0] BufComputed = 3'd3;
  localparam logic [2:0] BufDrain = 3'd4;
  localparam logic [1:0] TileIdle = 2'd0;
  localparam logic [1:0] TileFilled = 2'd1;
  localparam logic [1:0] TileCompute = 2'd2;
  localparam logic [1:0] TileDrain = 2'd3;
  localparam logic [`IZS_TPOS_W-1:0] FirstVend = 1024;
  localparam logic [`IZS_TPOS_W-1:0] LastVend = 2047;

  logic [2:0] fill_state;
  logic [2:0] write_state;
  logic fill_lo_ok;
  logic drain_rows_hit;

  assign fill_state = fill_sel ? state1 : state0;
  assign write_state = write_buf ? state1 : state0;
  assign fill_lo_ok = fill_state inside {BufEmpty, BufComputed, BufDrain};
  assign drain_rows_hit = write_half ? |drain_en[31:16] : |drain_en[15:0];

  // TILE PHASES
  // Each buffer holds at most one tile, so every tile is followed by the phase of its buffer.
  logic [1:0] phase[2];
  logic [DESC_W-1:0] desc[2];
  logic [`IZS_TPOS_W-1:0] vend[2];
  logic lo_seen;
  logic hi_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase[0] <= TileIdle;
      phase[1] <= TileIdle;
    end else begin
      if (f_done) begin
        phase[fill_sel] <= TileFilled;
        desc[fill_sel]  <= {td_tag, td_tile, td_last_tile, td_rd_err};
        vend[fill_sel]  <= td_vend;
      end
      if (core_start) phase[compute_sel] <= TileCompute;
      if (drain_start) phase[drain_sel] <= TileDrain;
      if (drain_done) phase[drain_buf] <= TileIdle;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || f_done) begin
      lo_seen <= 1'b0;
      hi_seen <= 1'b0;
    end else begin
      lo_seen <= lo_seen || t2_lo_free;
      hi_seen <= hi_seen || t2_hi_free;
    end
  end

  // FILL CONTRACT
  a_env_lo_write :
  assert property (@(posedge clk) disable iff (!rst_n) f_valid && !f_pos[`IZS_POS_W] |-> t2_lo_free)
  else begin
    izs_check_pkg::failures++;
    $error("%m: lower half written while not free");
  end

  a_env_hi_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_valid && f_pos[`IZS_POS_W] |-> t2_hi_free || f_pos[`IZS_POS_W-1:3] < t2_hi_limit)
  else begin
    izs_check_pkg::failures++;
    $error("%m: upper position %0d written while not free", f_pos);
  end

  a_env_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_done |-> (lo_seen || t2_lo_free) && (hi_seen || t2_hi_free))
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile closed before both halves were free");
  end

  a_env_vend :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_done |-> td_vend >= FirstVend && td_vend <= LastVend)
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile closed with vend %0d", td_vend);
  end

  // OWNERSHIP
  a_compute_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_valid && core_busy && write_buf == compute_buf))
  else begin
    izs_check_pkg::failures++;
    $error("%m: fill beat into the buffer under compute");
  end

  a_compute_not_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(core_busy && |drain_en && drain_buf == compute_buf))
  else begin
    izs_check_pkg::failures++;
    $error("%m: drain read from the buffer under compute");
  end

  a_drain_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(write_valid && write_buf == drain_buf && drain_rows_hit))
  else begin
    izs_check_pkg::failures++;
    $error("%m: drain read and fill beat on the same sub-banks");
  end

  a_fill_hi_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_valid && f_pos[`IZS_POS_W] |->
      fill_state == BufEmpty || fill_state == BufDrain && fill_sel == drain_buf)
  else begin
    izs_check_pkg::failures++;
    $error("%m: upper half written into a buffer in state %0d", fill_state);
  end

  a_fill_behind_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && write_pos[`IZS_POS_W] && write_buf == drain_buf && drain_active |->
      write_pos[`IZS_POS_W-1:3] < drain_passed)
  else begin
    izs_check_pkg::failures++;
    $error("%m: upper position %0d written ahead of the drain (%0d bursts passed)", write_pos,
           drain_passed);
  end

  a_fill_lo_free :
  assert property (@(posedge clk) disable iff (!rst_n) f_valid && !f_pos[`IZS_POS_W] |-> fill_lo_ok)
  else begin
    izs_check_pkg::failures++;
    $error("%m: lower half written into a buffer in state %0d", fill_state);
  end

  a_write_not_computing :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> write_state != BufCompute)
  else begin
    izs_check_pkg::failures++;
    $error("%m: fill beat into a computing buffer");
  end

  a_compute_owns :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_busy |-> (compute_buf ? state1 : state0) == BufCompute)
  else begin
    izs_check_pkg::failures++;
    $error("%m: compute runs on a buffer not in compute");
  end

  a_drain_owns :
  assert property (@(posedge clk) disable iff (!rst_n)
      |drain_en |-> (drain_buf ? state1 : state0) == BufDrain)
  else begin
    izs_check_pkg::failures++;
    $error("%m: drain reads a buffer not in drain");
  end

  // ORDER
  a_tile_not_refilled :
  assert property (@(posedge clk) disable iff (!rst_n) f_done |-> phase[fill_sel] == TileIdle)
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile closed into a buffer still holding one");
  end

  a_tile_computed_once :
  assert property (@(posedge clk) disable iff (!rst_n) core_start |-> phase[compute_sel] == TileFilled)
  else begin
    izs_check_pkg::failures++;
    $error("%m: compute started on a buffer in phase %0d", phase[compute_sel]);
  end

  a_tile_compute_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
      core_start |-> core_tile == desc[compute_sel][6:2])
  else begin
    izs_check_pkg::failures++;
    $error("%m: compute of tile %0d, buffer holds tile %0d", core_tile, desc[compute_sel][6:2]);
  end

  a_tile_compute_vend :
  assert property (@(posedge clk) disable iff (!rst_n) core_start |-> core_vend == vend[compute_sel])
  else begin
    izs_check_pkg::failures++;
    $error("%m: compute over vend %0d, buffer holds vend %0d", core_vend, vend[compute_sel]);
  end

  a_tile_compute_ends :
  assert property (@(posedge clk) disable iff (!rst_n) core_done |-> phase[compute_buf] == TileCompute)
  else begin
    izs_check_pkg::failures++;
    $error("%m: compute ended on a buffer in phase %0d", phase[compute_buf]);
  end

  a_tile_drained_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_start |-> phase[drain_sel] == TileCompute)
  else begin
    izs_check_pkg::failures++;
    $error("%m: drain started on a buffer in phase %0d", phase[drain_sel]);
  end

  a_tile_drain_desc :
  assert property (@(posedge clk) disable iff (!rst_n) drain_start |-> drain_desc == desc[drain_sel])
  else begin
    izs_check_pkg::failures++;
    $error("%m: drain descriptor %h, buffer holds %h", drain_desc, desc[drain_sel]);
  end

  a_tile_drain_vend :
  assert property (@(posedge clk) disable iff (!rst_n) drain_start |-> drain_vend == vend[drain_sel])
  else begin
    izs_check_pkg::failures++;
    $error("%m: drain to vend %0d, buffer holds vend %0d", drain_vend, vend[drain_sel]);
  end

  a_tile_drain_ends :
  assert property (@(posedge clk) disable iff (!rst_n) drain_done |-> phase[drain_buf] == TileDrain)
  else begin
    izs_check_pkg::failures++;
    $error("%m: drain ended on a buffer in phase %0d", phase[drain_buf]);
  end

  // HAND-OVER
  a_compute_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !core_busy && (state0 == BufFull || state1 == BufFull) |-> core_start)
  else begin
    izs_check_pkg::failures++;
    $error("%m: a filled buffer waits while compute is idle");
  end

  a_drain_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_idle && (state0 == BufComputed || state1 == BufComputed) |-> drain_start)
  else begin
    izs_check_pkg::failures++;
    $error("%m: a computed buffer waits while the drain is idle");
  end

  a_hi_level_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> t2_hi_free == (fill_state == BufEmpty))
  else begin
    izs_check_pkg::failures++;
    $error("%m: upper level %0b, fill buffer state %0d", t2_hi_free, fill_state);
  end

  a_lo_level_exact :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> t2_lo_free == fill_lo_ok)
  else begin
    izs_check_pkg::failures++;
    $error("%m: lower level %0b, fill buffer state %0d", t2_lo_free, fill_state);
  end

  a_lo_falls_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(t2_lo_free) |-> $past(f_done))
  else begin
    izs_check_pkg::failures++;
    $error("%m: lower level fell without a closed tile");
  end

  a_hi_falls_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(t2_hi_free) |-> $past(f_done))
  else begin
    izs_check_pkg::failures++;
    $error("%m: upper level fell without a closed tile");
  end

  a_limit_falls_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && t2_hi_limit < $past(
      t2_hi_limit
  ) |-> $past(
      f_done
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: upper limit fell without a closed tile");
  end

endmodule

module izs_tree2_core_formal_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        busy,
    input logic        done,
    input logic [31:0] ram_en
);

  a_core_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> ram_en == 32'd0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: RAM enabled while idle");
  end

  a_core_starts :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && start |=> busy)
  else begin
    izs_check_pkg::failures++;
    $error("%m: start not taken");
  end

  a_core_stays_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && !start |=> !busy)
  else begin
    izs_check_pkg::failures++;
    $error("%m: busy without start");
  end

  a_core_done_on_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> done == $fell(busy))
  else begin
    izs_check_pkg::failures++;
    $error("%m: done %0b with busy falling %0b", done, $fell(busy));
  end

endmodule

module izs_tree2_drain_formal_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        start,
    input logic        idle,
    input logic        issue_done,
    input logic        lower_blocked,
    input logic        upper_blocked,
    input logic [31:0] rd_en,
    input logic [ 8:0] rd_addr,
    input logic [ 6:0] passed_groups
);

  logic issuing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
    end else if (start && idle) begin
      issuing <= 1'b1;
    end else if (issue_done) begin
      issuing <= 1'b0;
    end
  end

  a_drain_lower_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) lower_blocked |-> rd_en[15:0] == 16'd0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: lower rows read while blocked");
  end

  a_drain_upper_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) upper_blocked |-> rd_en[31:16] == 16'd0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: upper rows read while blocked");
  end

  a_drain_reads_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) |rd_en |-> issuing && !issue_done)
  else begin
    izs_check_pkg::failures++;
    $error("%m: read outside a drain");
  end

  a_drain_passed_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      passed_groups != 7'd0 |-> issuing && !issue_done)
  else begin
    izs_check_pkg::failures++;
    $error("%m: passed bursts outside a drain");
  end

  a_drain_reads_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      |rd_en |-> rd_addr[8] && rd_addr[7:1] >= passed_groups)
  else begin
    izs_check_pkg::failures++;
    $error("%m: read of word %0d behind %0d passed bursts", rd_addr, passed_groups);
  end

  a_drain_passed_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
      issuing && !issue_done && !(start && idle) ##1 issuing && !issue_done |->
      passed_groups >= $past(
      passed_groups
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: passed bursts fell within a drain");
  end

  a_drain_done_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) issue_done |-> issuing)
  else begin
    izs_check_pkg::failures++;
    $error("%m: done outside a drain");
  end

  a_drain_busy_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) issuing |-> !idle)
  else begin
    izs_check_pkg::failures++;
    $error("%m: idle while issuing");
  end

  a_drain_leaves_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start && idle |=> !idle)
  else begin
    izs_check_pkg::failures++;
    $error("%m: start not taken");
  end

endmodule

bind izs_tree2 izs_tree2_formal_chk u_izs_tree2_formal_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .f_valid     (f_valid),
    .f_pos       (f_pos),
    .f_done      (f_done),
    .td_tag      (td_tag),
    .td_tile     (td_tile),
    .td_last_tile(td_last_tile),
    .td_rd_err   (td_rd_err),
    .td_vend     (td_vend),
    .t2_lo_free  (t2_lo_free),
    .t2_hi_free  (t2_hi_free),
    .t2_hi_limit (t2_hi_limit),
    .state0      (state_reg[0]),
    .state1      (state_reg[1]),
    .fill_sel    (fill_sel_reg),
    .compute_sel (compute_sel_reg),
    .compute_buf (compute_buf_reg),
    .drain_sel   (drain_sel_reg),
    .drain_buf   (drain_buf_reg),
    .core_start  (core_start),
    .core_busy   (core_busy),
    .core_done   (core_done),
    .core_tile   (desc_reg[compute_sel_reg][DESC_W-TAG_W-1-:TILE_W]),
    .core_vend   (core_vend),
    .drain_start (drain_start),
    .drain_done  (drain_done),
    .drain_idle  (drain_idle),
    .drain_desc  (desc_reg[drain_sel_reg]),
    .drain_vend  (drain_vend),
    .drain_en    (drain_en),
    .write_valid (fill_valid_reg),
    .write_buf   (fill_buf_reg),
    .write_half  (fill_half_reg),
    .write_pos   (fill_pos_reg),
    .drain_active(u_drain.active_reg),
    .drain_passed(drain_passed_groups)
);

bind izs_tree2_core izs_tree2_core_formal_chk u_izs_tree2_core_formal_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .start (start),
    .busy  (busy),
    .done  (done),
    .ram_en(ram_en)
);

bind izs_tree2_drain izs_tree2_drain_formal_chk u_izs_tree2_drain_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (start),
    .idle         (idle),
    .issue_done   (issue_done),
    .lower_blocked(lower_blocked),
    .upper_blocked(upper_blocked),
    .rd_en        (rd_en),
    .rd_addr      (rd_addr),
    .passed_groups(passed_groups)
);
