// Bound checker of izs_ingest: row stream handshake, spectrum shape, close tokens and the order.
`include "izs_defs.vh"

module izs_ingest_chk #(
    parameter MAX_BEAMS = 64
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_axis_spec_tready,
    input logic                   ing_valid,
    input logic                   ing_ready,
    input logic [            5:0] ing_beam,
    input logic [           47:0] ing_sample,
    input logic [            6:0] ing_beat,
    input logic                   ing_last,
    input logic [           79:0] ing_rows,
    input logic [            7:0] ing_live,
    input logic [`IZS_PASSES-1:0] ing_start,
    input logic [`IZS_PASSES-1:0] ing_start_cfg,
    input logic                   ing_close,
    input logic [`IZS_PASSES-1:0] ing_close_pass,
    input logic [           15:0] ing_snr_thr,
    input logic [`IZS_PASSES-1:0] ing_pass_en,
    input logic [`IZS_PASSES-1:1] ing_dec_sum,
    input logic [           10:0] ing_live_count,
    input logic                   ing_boundary,
    input logic                   cfg_run_req,
    input logic                   cfg_stop_req,
    input logic                   desc_push,
    input logic                   run_flush,
    input logic                   desc_s_valid,
    input logic                   desc_s_ready,
    input logic                   head_valid_reg,
    input logic                   head_run,
    input logic [            5:0] head_beam_reg,
    input logic [            5:0] head_top,
    input logic                   first_arrival,       // first beat of a spectrum while RUNNING
    input logic                   store_over,          // more spectra stored than the FIFO holds
    input logic                   arrival_drop_reg,
    input logic                   ev_dropped,
    input logic [           16:0] owed_missing_reg,
    input logic                   run_valid_reg,
    input logic [            5:0] run_last_reg,
    input logic [            5:0] run_top_reg,
    input logic                   ing_idle
);

  // HANDSHAKE
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axis_spec_tready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: TREADY high with rst_n low");
  end
  a_ready_out_of_reset :
  assert property (@(posedge clk) rst_n |-> s_axis_spec_tready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: TREADY low outside reset");
  end
  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid && !ing_ready |=> ing_valid &&
      $stable(
      {ing_beam, ing_sample, ing_beat, ing_last, ing_rows, ing_live, ing_start, ing_start_cfg, ing_close,
               ing_close_pass, ing_snr_thr, ing_pass_en, ing_dec_sum, ing_live_count}
  ))
  else begin
    izs_check_pkg::failures++;
    $error("%m: row beat changed while stalled");
  end

  // SPECTRUM SHAPE
  localparam logic [`IZS_PASSES-1:0] ALL_PASSES = '1;

  logic [6:0] next_beat_reg;
  logic [5:0] beam_reg;
  logic [`IZS_PASSES-1:0] start_reg;
  logic [`IZS_PASSES-1:0] start_cfg_reg;
  logic [10:0] count_reg;
  logic [MAX_BEAMS-1:0] closed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_beat_reg <= 7'd0;
      closed_reg <= '0;
    end else begin
      if (ing_valid && ing_ready && !ing_close) begin
        next_beat_reg <= ing_beat + 7'd1;
        beam_reg <= ing_beam;
        start_reg <= ing_start;
        start_cfg_reg <= ing_start_cfg;
        count_reg <= ing_live_count;
      end
      if (cfg_run_req) begin
        closed_reg <= '0;
      end else if (cfg_stop_req) begin
        closed_reg <= '0;
      end else if (ing_valid && ing_ready && ing_close && ing_close_pass == ALL_PASSES) begin
        closed_reg[ing_beam] <= 1'b1;
      end else if (ing_valid && ing_ready && !ing_close) begin
        closed_reg[ing_beam] <= 1'b0;
      end
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid && !ing_close |->
      ing_beat == next_beat_reg)
  else begin
    izs_check_pkg::failures++;
    $error("%m: row beat %0d out of order", ing_beat);
  end
  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid && !ing_close |->
      ing_last == (ing_beat == 7'd127))
  else begin
    izs_check_pkg::failures++;
    $error("%m: last flag off beat 127");
  end
  a_close_between_spectra :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid && ing_close |->
      next_beat_reg == 7'd0 && ing_last && ing_beat == 7'd0 && ing_close_pass != '0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: close token inside a spectrum");
  end
  a_close_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid && ing_close |->
      ing_rows == '0 && ing_live == '0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: close token with rows");
  end
  a_spectrum_constant :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid && !ing_close && ing_beat != 0
      |-> ing_beam == beam_reg && ing_start == start_reg && ing_start_cfg == start_cfg_reg &&
      ing_live_count == count_reg)
  else begin
    izs_check_pkg::failures++;
    $error("%m: beats of one spectrum disagree on beam, starts or live count");
  end
  a_start_cfg_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid && !ing_close |->
      (ing_start_cfg & ~ing_start) == '0)
  else begin
    izs_check_pkg::failures++;
    $error("%m: configuration start without a data start");
  end
  a_dead_rows_zero :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid && !ing_close |->
      (ing_rows[9:0] == 0 || ing_live[0]) && (ing_rows[79:70] == 0 || ing_live[7]))
  else begin
    izs_check_pkg::failures++;
    $error("%m: a dead row carries a value");
  end
  // one full close per beam between RUN and the next STOP or removal
  a_one_close :
  assert property (@(posedge clk) disable iff (!rst_n) ing_valid && ing_ready && ing_close &&
      ing_close_pass == ALL_PASSES |-> !closed_reg[ing_beam])
  else begin
    izs_check_pkg::failures++;
    $error("%m: second full close of beam %0d", ing_beam);
  end

  // BOUNDARY
  a_boundary_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ing_boundary |=> !ing_boundary)
  else begin
    izs_check_pkg::failures++;
    $error("%m: boundary held for two cycles");
  end

  // DESCRIPTOR ORDER
  // Nothing enters the order without room, so a spectrum is lost only through the run.
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) desc_s_valid |-> desc_s_ready)
  else begin
    izs_check_pkg::failures++;
    $error("%m: descriptor offered to a full order");
  end
  a_order_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(desc_push && run_flush))
  else begin
    izs_check_pkg::failures++;
    $error("%m: descriptor push beside a run flush");
  end
  a_run_within_top :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid_reg && head_run |->
      head_beam_reg <= head_top)
  else begin
    izs_check_pkg::failures++;
    $error("%m: run head beam above its top beam");
  end

  // SPECTRUM STORE
  a_store_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !store_over)
  else begin
    izs_check_pkg::failures++;
    $error("%m: more spectra stored than the FIFO holds");
  end

  // DROP COUNT
  // The drop pulse at arrival is the only CNT_DROPPED event, so every dropped spectrum is counted
  // once, whatever becomes of its slot.
  a_drop_event_at_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) ev_dropped == arrival_drop_reg)
  else begin
    izs_check_pkg::failures++;
    $error("%m: drop event apart from the arrival drop");
  end
  a_drop_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_drop_reg |-> $past(first_arrival))
  else begin
    izs_check_pkg::failures++;
    $error("%m: arrival drop without a first beat");
  end
  a_run_last_within_top :
  assert property (@(posedge clk) disable iff (!rst_n) run_valid_reg |-> run_last_reg <= run_top_reg)
  else begin
    izs_check_pkg::failures++;
    $error("%m: run last beam above its top beam");
  end
  // a saturated count of walked beams would lose CNT_MISSING events
  a_walked_count_room :
  assert property (@(posedge clk) disable iff (!rst_n) owed_missing_reg != '1)
  else begin
    izs_check_pkg::failures++;
    $error("%m: count of walked beams saturated");
  end

  // IDLE STATUS
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ing_idle |-> !ing_valid)
  else begin
    izs_check_pkg::failures++;
    $error("%m: idle with a beat on offer");
  end

endmodule

bind izs_ingest izs_ingest_chk #(
    .MAX_BEAMS(MAX_BEAMS)
) u_ingest_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axis_spec_tready(s_axis_spec_tready),
    .ing_valid(ing_valid),
    .ing_ready(ing_ready),
    .ing_beam(ing_beam),
    .ing_sample(ing_sample),
    .ing_beat(ing_beat),
    .ing_last(ing_last),
    .ing_rows(ing_rows),
    .ing_live(ing_live),
    .ing_start(ing_start),
    .ing_start_cfg(ing_start_cfg),
    .ing_close(ing_close),
    .ing_close_pass(ing_close_pass),
    .ing_snr_thr(ing_snr_thr),
    .ing_pass_en(ing_pass_en),
    .ing_dec_sum(ing_dec_sum),
    .ing_live_count(ing_live_count),
    .ing_boundary(ing_boundary),
    .cfg_run_req(cfg_run_req),
    .cfg_stop_req(cfg_stop_req),
    .desc_push(desc_push),
    .run_flush(run_flush),
    .desc_s_valid(desc_s_valid),
    .desc_s_ready(desc_s_ready),
    .head_valid_reg(head_valid_reg),
    .head_run(head_run),
    .head_beam_reg(head_beam_reg),
    .head_top(head_top),
    .first_arrival(first && first_live),
    .store_over(used_reg > SLOTS),
    .arrival_drop_reg(arrival_drop_reg),
    .ev_dropped(ev_dropped),
    .owed_missing_reg(owed_missing_reg),
    .run_valid_reg(run_valid_reg),
    .run_last_reg(run_last_reg),
    .run_top_reg(run_top_reg),
    .ing_idle(ing_idle)
);
