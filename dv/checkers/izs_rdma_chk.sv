// Assertions on the tile fetcher's read channels, fill port and carry stream.
`include "izs_defs.vh"

module izs_rdma_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  5:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  5:0] m_axi_rid,
    input logic         m_axi_rlast,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic         f_valid,
    input logic [ 10:0] f_pos,
    input logic         t2_lo_free,
    input logic         t2_hi_free,
    input logic [  6:0] t2_hi_limit,
    input logic         f_done,
    input logic         cr_valid,
    input logic         cr_ready,
    input logic [274:0] cr_meta,

    // KILLS
    input logic [ 15:0] hk_mask,
    input logic         kill_valid,
    input logic [  3:0] kill_tag,
    input logic         tc_valid,
    input logic         tc_ready,
    input logic [  3:0] tc_tag,
    input logic         issue_tile,
    input logic [  4:0] id_next,
    input logic         tile_q_valid,
    input logic [  3:0] tile_tag,
    input logic         r_tile_beat,
    input logic [  4:0] r_id,
    input logic [255:0] f_data,

    // COLD MARKS
    input logic [15:0] cold_mask,
    input logic        issue_carry,
    input logic [ 3:0] carry_tag,
    input logic [ 3:0] cr_tag,
    input logic        cr_cold,

    // CARRY FENCE
    input logic [15:0] wait_mask,
    input logic        carry_wait,

    // VALID RANGE
    input logic [`IZS_PASS_W-1:0] tc_pass,
    input logic [            4:0] tc_tile,
    input logic [           11:0] tc_vend,
    input logic [           11:0] tile_vend,
    input logic [            7:0] walk_group,
    input logic [            7:0] walk_end_group,
    input logic [           11:0] td_vend
);

  localparam int MAX_READS = 32;

  // OUTSTANDING READS
  logic [63:0] busy_ids;
  int          in_flight;
  int          beats_left     [64];
  int          in_flight_peak;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_ids <= '0;
      in_flight <= 0;
      in_flight_peak <= 0;
    end else begin
      logic [63:0] next_busy;
      int next_count;
      next_busy  = busy_ids;
      next_count = in_flight;
      if (m_axi_rvalid && m_axi_rready) begin
        assert (busy_ids[m_axi_rid])
        else begin
          izs_check_pkg::failures++;
          $error("read data for ID %0d with no read outstanding", m_axi_rid);
        end
        beats_left[m_axi_rid] = beats_left[m_axi_rid] - 1;
        assert (m_axi_rlast == (beats_left[m_axi_rid] == 0))
        else begin
          izs_check_pkg::failures++;
          $error("RLAST of ID %0d at the wrong beat", m_axi_rid);
        end
        if (m_axi_rlast) begin
          next_busy[m_axi_rid] = 1'b0;
          next_count = next_count - 1;
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        assert (!busy_ids[m_axi_arid])
        else begin
          izs_check_pkg::failures++;
          $error("read ID %0d reused while outstanding", m_axi_arid);
        end
        next_busy[m_axi_arid] = 1'b1;
        beats_left[m_axi_arid] = int'(m_axi_arlen) + 1;
        next_count = next_count + 1;
      end
      busy_ids  <= next_busy;
      in_flight <= next_count;
      if (next_count > in_flight_peak) in_flight_peak <= next_count;
    end
  end

  // READ ADDRESS CHANNEL
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: read address changed while stalled");
  end

  a_ar_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axi_arvalid)
  else begin
    izs_check_pkg::failures++;
    $error("%m: ARVALID high with rst_n low");
  end

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01)
  else begin
    izs_check_pkg::failures++;
    $error("%m: read size or burst type other than 32-byte INCR");
  end

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:0]} + ({5'd0, m_axi_arlen} + 13'd1) * 13'd32) <= 13'd4096)
  else begin
    izs_check_pkg::failures++;
    $error("%m: read burst crosses a 4 KiB boundary");
  end

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= MAX_READS)
  else begin
    izs_check_pkg::failures++;
    $error("%m: more than %0d reads outstanding", MAX_READS);
  end

  // FILL PORT
  a_fill_lo :
  assert property (@(posedge clk) disable iff (!rst_n) f_valid && !f_pos[10] |-> t2_lo_free)
  else begin
    izs_check_pkg::failures++;
    $error("%m: lower half filled while not free");
  end

  a_fill_hi :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_valid && f_pos[10] |-> t2_hi_free || f_pos[9:3] < t2_hi_limit)
  else begin
    izs_check_pkg::failures++;
    $error("%m: position %0d filled while not free (limit %0d)", f_pos, t2_hi_limit);
  end

  // The last read of a tile waits for the whole upper half, so the tile completes only once
  // tree2 has drained the buffer.
  a_last_hi :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_tile && walk_group[7] && walk_group == walk_end_group |-> t2_hi_free)
  else begin
    izs_check_pkg::failures++;
    $error("%m: last read of a tile issued before the upper half was free");
  end

  a_done_alone :
  assert property (@(posedge clk) disable iff (!rst_n) f_done |-> !f_valid)
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile done beside a fill beat");
  end

  // CARRY STREAM
  a_cr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cr_valid && !cr_ready |=> cr_valid && $stable(
      cr_meta
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: carry record changed while stalled");
  end

  // KILLED TAGS
  // A tag is killed from its hard shed until a command of it is accepted after the back end's
  // notice, which starts a new job. No tile read of a killed tag is issued, and every beat of
  // its tile from then on reaches the fill port as zeros. Each returning tile beat must belong
  // to the command being filled, so no read lands in another job's tile.
  logic [15:0] killed;
  logic [15:0] notified;
  logic [ 3:0] id_tag   [32];

  always @(posedge clk) begin
    if (!rst_n) begin
      killed   <= '0;
      notified <= '0;
    end else begin
      logic [15:0] next_killed;
      logic [15:0] next_notified;
      next_killed   = killed;
      next_notified = notified;
      if (tc_valid && tc_ready && notified[tc_tag]) begin
        next_killed[tc_tag]   = 1'b0;
        next_notified[tc_tag] = 1'b0;
      end
      if (kill_valid) begin
        next_killed[kill_tag]   = 1'b1;
        next_notified[kill_tag] = 1'b1;
      end
      killed   <= next_killed | hk_mask;
      notified <= next_notified;
      if (issue_tile) id_tag[id_next] <= tile_tag;
    end
  end

  wire head_killed = tile_q_valid && (killed[tile_tag] || hk_mask[tile_tag]);

  a_no_read_killed :
  assert property (@(posedge clk) disable iff (!rst_n) issue_tile |-> !head_killed)
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile read issued for killed tag %0d", tile_tag);
  end

  a_killed_beat_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_tile_beat && head_killed |=> f_valid && f_data == '0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: data of killed tag %0d reached the fill port", tile_tag);
  end

  a_beat_own_tile :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_tile_beat |-> tile_q_valid && id_tag[r_id] == tile_tag)
  else begin
    izs_check_pkg::failures++;
    $error("%m: read beat of tag %0d landed in the tile of tag %0d", id_tag[r_id], tile_tag);
  end

  cover_kill_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) r_tile_beat && head_killed);

  // COLD MARKS
  // The scheduler marks the started successor of a killed job cold before any record of it can
  // reach the head of the carry ring, because the killed job's last records wait there for its
  // last tile. From the mark on, no carry read of the job is issued and every record of it goes
  // out as a cold marker, including those whose reads were issued before the mark.
  a_no_read_cold :
  assert property (@(posedge clk) disable iff (!rst_n) issue_carry |-> !cold_mask[carry_tag])
  else begin
    izs_check_pkg::failures++;
    $error("%m: carry read issued for tag %0d marked cold", carry_tag);
  end

  a_cold_record :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid && cold_mask[cr_tag] |-> cr_cold)
  else begin
    izs_check_pkg::failures++;
    $error("%m: carry data of tag %0d marked cold reached the back end", cr_tag);
  end

  cover_cold_record :
  cover property (@(posedge clk) disable iff (!rst_n) cr_valid && cr_ready && cold_mask[cr_tag]);

  // CARRY FENCE
  // A job waiting for the previous job's carry writes issues no carry read.
  a_no_read_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) issue_carry |-> !wait_mask[carry_tag])
  else begin
    izs_check_pkg::failures++;
    $error("%m: carry read issued for tag %0d still waiting for its fence", carry_tag);
  end

  cover_carry_wait :
  cover property (@(posedge clk) disable iff (!rst_n) carry_wait);

  // VALID RANGE
  // Every job with tiles has vend in the upper half, and a later pass searches tiles 16 to 31.
  // The walk and the fill stop at the burst that holds vend, and td_vend names the command that
  // is still at the head of the queue at f_done.
  a_tc_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_valid |-> tc_vend >= 12'd1024 && tc_vend <= 12'd2047 && int'(tc_pass) < `IZS_PASSES &&
      (tc_pass == '0 || tc_tile >= 5'(`IZS_DEC_TILE_LOW)))
  else begin
    izs_check_pkg::failures++;
    $error("%m: tile %0d of pass %0d with vend %0d", tc_tile, tc_pass, tc_vend);
  end

  a_walk_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) issue_tile |-> walk_group <= walk_end_group)
  else begin
    izs_check_pkg::failures++;
    $error("%m: read of burst %0d past the burst of vend %0d", walk_group, tile_vend);
  end

  a_fill_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    f_valid |-> tile_q_valid && f_pos[10:3] <= walk_end_group)
  else begin
    izs_check_pkg::failures++;
    $error("%m: fill beat at %0d past the burst of vend %0d", f_pos, tile_vend);
  end

  a_td_vend :
  assert property (@(posedge clk) disable iff (!rst_n)
    f_done |-> tile_q_valid && td_vend == tile_vend)
  else begin
    izs_check_pkg::failures++;
    $error("%m: td_vend %0d for a tile with vend %0d", td_vend, tile_vend);
  end

endmodule

bind izs_rdma izs_rdma_chk u_rdma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_axi_arid(m_axi_arid),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arsize(m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid(m_axi_rid),
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .f_valid(f_valid),
    .f_pos(f_pos),
    .t2_lo_free(t2_lo_free),
    .t2_hi_free(t2_hi_free),
    .t2_hi_limit(t2_hi_limit),
    .f_done(f_done),
    .cr_valid(cr_valid),
    .cr_ready(cr_ready),
    .cr_meta({cr_tag, cr_tile, cr_trial, cr_beat, cr_err, cr_cold, cr_data}),
    .hk_mask(hk_mask),
    .kill_valid(kill_valid),
    .kill_tag(kill_tag),
    .tc_valid(tc_valid),
    .tc_ready(tc_ready),
    .tc_tag(tc_tag),
    .issue_tile(issue_tile),
    .id_next(id_next),
    .tile_q_valid(tile_q_valid),
    .tile_tag(tile_tag),
    .r_tile_beat(r_tile_beat),
    .r_id(r_id),
    .f_data(f_data),
    .cold_mask(cold_mask),
    .issue_carry(issue_carry),
    .carry_tag(carry_tag),
    .cr_tag(cr_tag),
    .cr_cold(cr_cold),
    .wait_mask(wait_mask),
    .carry_wait(carry_wait),
    .tc_pass(tc_pass),
    .tc_tile(tc_tile),
    .tc_vend(tc_vend),
    .tile_vend(tile_vend),
    .walk_group(walk_group),
    .walk_end_group(walk_end_group),
    .td_vend(td_vend)
);
