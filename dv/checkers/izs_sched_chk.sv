// Assertions on the scheduler's handshakes and the ownership of ring buffers.
module izs_sched_chk #(
    parameter int MAX_BEAMS = 64
) (
    input logic        clk,
    input logic        rst_n,
    input logic        wb_valid,
    input logic        wb_ready,
    input logic        wb_kind,
    input logic [ 5:0] wb_beam,
    input logic [ 1:0] wb_pass,
    input logic [31:0] wb_blk,
    input logic        tc_valid,
    input logic        tc_ready,
    input logic [ 3:0] tc_tag,
    input logic [ 5:0] tc_beam,
    input logic [ 1:0] tc_pass,
    input logic [31:0] tc_blk,
    input logic [ 4:0] tc_tile,
    input logic [ 1:0] tc_slot_prev,
    input logic [ 1:0] tc_slot_cur,
    input logic [11:0] tc_vstart,
    input logic [11:0] tc_vend,
    input logic        tc_last_tile,
    input logic        tc_cold,
    input logic        jd_valid,
    input logic        jd_ready,
    input logic [ 3:0] jd_tag,
    input logic [31:0] jd_blk,
    input logic        jd_any_live,
    input logic        jc_valid,
    input logic [ 3:0] jc_tag,
    input logic        rf_valid,
    input logic [ 3:0] rf_tag,
    input logic        rf_last_tile,
    input logic        kill_valid,
    input logic [ 3:0] kill_tag,
    input logic [ 5:0] kill_tiles
);

  localparam int BUFFERS = MAX_BEAMS * 16;

  // HANDSHAKES
  a_tc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid && !tc_ready |=> tc_valid && $stable(
      {tc_tag, tc_beam, tc_pass, tc_blk, tc_tile, tc_slot_prev, tc_slot_cur, tc_vstart, tc_vend,
         tc_last_tile, tc_cold}
  ));

  a_jd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    jd_valid && !jd_ready |=> jd_valid && $stable(
      {jd_tag, jd_blk, jd_any_live}
  ));

  a_tile_after_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) tc_valid |-> !jd_valid);

  a_kill_after_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid && jd_valid |-> kill_tag != jd_tag);

  a_kill_tiles_range :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |-> kill_tiles <= 6'd32);

  a_tc_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid |-> tc_slot_cur == tc_blk[1:0] && tc_slot_prev == tc_slot_cur - 2'd1);

  // BUFFER OWNERSHIP
  // A buffer is read only as the block the writer last opened in it, and only after that
  // block's done event, which the writer sends after its last write response.
  int opened[BUFFERS];
  int cut[MAX_BEAMS * 4];  // blocks at or below this were shed by a writer's open
  int released[BUFFERS];
  bit killed[16];
  int last_fills[16];
  bit tag_open[16];  // descriptor taken, job end not yet seen
  bit tag_live[16];
  int tag_tiles[16];
  bit tc_valid_prev;
  bit jd_valid_prev;

  function automatic int buffer(logic [5:0] beam, logic [1:0] pass, logic [1:0] slot);
    return (int'(beam) * 4 + int'(pass)) * 4 + int'(slot);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < BUFFERS; i++) begin
        opened[i]   = -1;
        released[i] = -1;
      end
      for (int i = 0; i < MAX_BEAMS * 4; i++) cut[i] = -1;
      for (int t = 0; t < 16; t++) begin
        killed[t] = 1'b0;
        last_fills[t] = 0;
        tag_open[t] = 1'b0;
        tag_live[t] = 1'b0;
        tag_tiles[t] = 0;
      end
      tc_valid_prev = 1'b0;
      jd_valid_prev = 1'b0;
    end else begin
      // TAG LIFETIME
      if (jd_valid && jd_ready) begin
        assert (!tag_open[jd_tag])
        else $error("tag %0d reused before its job end", jd_tag);
        tag_open[jd_tag] = 1'b1;
        tag_live[jd_tag] = jd_any_live;
      end
      if (jd_valid && !jd_valid_prev) tag_tiles[jd_tag] = 0;
      jd_valid_prev = jd_valid;
      if (tc_valid && tc_ready) begin
        assert (tag_open[tc_tag] && tag_live[tc_tag])
        else $error("tile command for tag %0d without a searched job", tc_tag);
        tag_tiles[tc_tag]++;
      end
      if (kill_valid) begin
        assert (int'(kill_tiles) == tag_tiles[kill_tag])
        else $error("kill of tag %0d counts %0d tiles, %0d accepted", kill_tag, kill_tiles,
                    tag_tiles[kill_tag]);
      end
      if (jc_valid) tag_open[jc_tag] = 1'b0;

      if (tc_valid && !tc_valid_prev) begin
        killed[tc_tag] = 1'b0;
        last_fills[tc_tag] = 0;
      end
      tc_valid_prev = tc_valid;
      // A job shed by the writer may still take the command on offer, which is never withdrawn.
      if (tc_valid && tc_ready && !killed[tc_tag] &&
          int'(tc_blk) > cut[int'(tc_beam) * 4 + int'(tc_pass)]) begin
        assert (opened[buffer(
            tc_beam, tc_pass, tc_slot_cur
        )] == int'(tc_blk) && released[buffer(
            tc_beam, tc_pass, tc_slot_cur
        )] == int'(tc_blk))
        else $error("tile of block %0d read from a buffer not released to it", tc_blk);
        if (tc_vstart < 12'd1024) begin
          assert (opened[buffer(
              tc_beam, tc_pass, tc_slot_prev
          )] == int'(tc_blk) - 1 && released[buffer(
              tc_beam, tc_pass, tc_slot_prev
          )] == int'(tc_blk) - 1)
          else $error("overlap of block %0d read from a buffer not released to it", tc_blk);
        end
      end
      if (kill_valid) killed[kill_tag] = 1'b1;
      if (wb_valid && wb_ready) begin
        if (wb_kind == 1'b0) begin
          // Only a job already released can have a command on offer when its buffers go.
          opened[buffer(wb_beam, wb_pass, wb_blk[1:0])] = int'(wb_blk);
          if (released[buffer(wb_beam, wb_pass, wb_blk[1:0]+2'd1)] == int'(wb_blk) - 3)
            cut[int'(wb_beam)*4+int'(wb_pass)] = int'(wb_blk) - 3;
          else if (released[buffer(wb_beam, wb_pass, wb_blk[1:0])] == int'(wb_blk) - 4)
            cut[int'(wb_beam)*4+int'(wb_pass)] = int'(wb_blk) - 4;
        end else begin
          assert (opened[buffer(wb_beam, wb_pass, wb_blk[1:0])] == int'(wb_blk))
          else $error("block %0d done in a buffer the writer did not open for it", wb_blk);
          released[buffer(wb_beam, wb_pass, wb_blk[1:0])] = int'(wb_blk);
        end
      end

      if (rf_valid && rf_last_tile) begin
        last_fills[rf_tag]++;
        assert (last_fills[rf_tag] == 1)
        else $error("buffers of tag %0d freed twice", rf_tag);
      end
    end
  end

endmodule

bind izs_sched izs_sched_chk #(
    .MAX_BEAMS(MAX_BEAMS)
) u_sched_chk (
    .clk(clk),
    .rst_n(rst_n),
    .wb_valid(wb_valid),
    .wb_ready(wb_ready),
    .wb_kind(wb_kind),
    .wb_beam(wb_beam),
    .wb_pass(wb_pass),
    .wb_blk(wb_blk),
    .tc_valid(tc_valid),
    .tc_ready(tc_ready),
    .tc_tag(tc_tag),
    .tc_beam(tc_beam),
    .tc_pass(tc_pass),
    .tc_blk(tc_blk),
    .tc_tile(tc_tile),
    .tc_slot_prev(tc_slot_prev),
    .tc_slot_cur(tc_slot_cur),
    .tc_vstart(tc_vstart),
    .tc_vend(tc_vend),
    .tc_last_tile(tc_last_tile),
    .tc_cold(tc_cold),
    .jd_valid(jd_valid),
    .jd_ready(jd_ready),
    .jd_tag(jd_tag),
    .jd_blk(jd_blk),
    .jd_any_live(jd_any_live),
    .jc_valid(jc_valid),
    .jc_tag(jc_tag),
    .rf_valid(rf_valid),
    .rf_tag(rf_tag),
    .rf_last_tile(rf_last_tile),
    .kill_valid(kill_valid),
    .kill_tag(kill_tag),
    .kill_tiles(kill_tiles)
);
