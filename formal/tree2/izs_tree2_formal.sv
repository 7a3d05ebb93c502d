// Proof harness of the level-2 tile buffer sequence: ownership, order and hand-over.
`include "izs_defs.vh"

module izs_tree2_formal #(
    parameter DESC_W = `IZS_TAG_W + 7
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   f_valid,
    input wire [   `IZS_POS_W:0] f_pos,
    input wire                   f_done,
    input wire [ `IZS_TAG_W-1:0] td_tag,
    input wire [            4:0] td_tile,
    input wire                   td_last_tile,
    input wire                   td_rd_err,
    input wire [`IZS_TPOS_W-1:0] td_vend,
    input wire                   t2_lo_free,
    input wire                   t2_hi_free,
    input wire [            6:0] t2_hi_limit,
    input wire [            2:0] state0,
    input wire [            2:0] state1,
    input wire                   fill_sel,
    input wire                   compute_sel,
    input wire                   compute_buf,
    input wire                   drain_sel,
    input wire                   drain_buf,
    input wire                   core_start,
    input wire                   core_busy,
    input wire                   core_done,
    input wire [            4:0] core_tile,
    input wire [`IZS_TPOS_W-1:0] core_vend,
    input wire                   drain_start,
    input wire                   drain_done,
    input wire                   drain_idle,
    input wire [     DESC_W-1:0] drain_desc,
    input wire [`IZS_TPOS_W-1:0] drain_vend,
    input wire [           31:0] drain_en,
    input wire                   write_valid,
    input wire                   write_buf,
    input wire                   write_half,
    input wire [   `IZS_POS_W:0] write_pos,
    input wire                   drain_active,
    input wire [            6:0] drain_passed
);

  localparam [2:0] BUF_EMPTY = 3'd0;
  localparam [2:0] BUF_FULL = 3'd1;
  localparam [2:0] BUF_COMPUTE = 3'd2;
  localparam [2:0] BUF_COMPUTED = 3'd3;
  localparam [2:0] BUF_DRAIN = 3'd4;
  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_FILLED = 2'd1;
  localparam [1:0] W_COMPUTE = 2'd2;
  localparam [1:0] W_DRAIN = 2'd3;
  localparam [`IZS_TPOS_W-1:0] FIRST_VEND = 1024;
  localparam [`IZS_TPOS_W-1:0] LAST_VEND = 2047;

  // The watched tile is chosen by a free signal, which the proof leaves undriven.
  wire pick;

  wire [2:0] fill_state = fill_sel ? state1 : state0;
  wire [2:0] write_state = write_buf ? state1 : state0;
  wire fill_lo_ok = fill_state == BUF_EMPTY || fill_state == BUF_COMPUTED ||
      fill_state == BUF_DRAIN;
  wire drain_rows_hit = write_half ? |drain_en[31:16] : |drain_en[15:0];

  // RESET
  reg started_reg = 1'b0;
  reg checked_reg;

  always @(posedge clk) begin
    started_reg <= 1'b1;
    checked_reg <= started_reg && rst_n;
  end

  always @(*) begin
    if (!started_reg) begin
      assume (!rst_n);
    end
  end

  // FILL CONTRACT
  // A half is written only while its level is high, or an upper read burst below the limit,
  // and a tile is closed only after both halves were offered since the last close.
  reg lo_seen_reg;
  reg hi_seen_reg;

  always @(posedge clk) begin
    if (!rst_n || f_done) begin
      lo_seen_reg <= 1'b0;
      hi_seen_reg <= 1'b0;
    end else begin
      lo_seen_reg <= lo_seen_reg || t2_lo_free;
      hi_seen_reg <= hi_seen_reg || t2_hi_free;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!(f_valid && !f_pos[`IZS_POS_W]) || t2_lo_free);
      assume (!(f_valid && f_pos[`IZS_POS_W]) || t2_hi_free || f_pos[`IZS_POS_W-1:3] < t2_hi_limit);
      assume (!f_done || (lo_seen_reg || t2_lo_free) && (hi_seen_reg || t2_hi_free));
      assume (!f_done || td_vend >= FIRST_VEND && td_vend <= LAST_VEND);
    end else begin
      assume (!f_valid && !f_done);
    end
  end

  // WATCHED TILE
  // One tile, chosen freely when its fill completes, is followed through compute and drain.
  reg [1:0] phase_reg;
  reg watch_buf_reg;
  reg [DESC_W-1:0] watch_desc_reg;
  reg [`IZS_TPOS_W-1:0] watch_vend_reg;

  wire watch_compute = core_start && compute_sel == watch_buf_reg;
  wire watch_computed = core_done && compute_buf == watch_buf_reg;
  wire watch_drain = drain_start && drain_sel == watch_buf_reg;
  wire watch_drained = drain_done && drain_buf == watch_buf_reg;
  wire watch_fill = f_done && fill_sel == watch_buf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= W_IDLE;
    end else begin
      case (phase_reg)
        W_IDLE: begin
          if (f_done && pick) begin
            phase_reg      <= W_FILLED;
            watch_buf_reg  <= fill_sel;
            watch_desc_reg <= {td_tag, td_tile, td_last_tile, td_rd_err};
            watch_vend_reg <= td_vend;
          end
        end
        W_FILLED: begin
          if (watch_compute) begin
            phase_reg <= W_COMPUTE;
          end
        end
        W_COMPUTE: begin
          if (watch_drain) begin
            phase_reg <= W_DRAIN;
          end
        end
        default: begin
          if (watch_drained) begin
            phase_reg <= W_IDLE;
          end
        end
      endcase
    end
  end

  // LEVEL HISTORY
  reg lo_free_past_reg;
  reg hi_free_past_reg;
  reg f_done_past_reg;
  reg [6:0] hi_limit_past_reg;

  always @(posedge clk) begin
    lo_free_past_reg  <= t2_lo_free;
    hi_free_past_reg  <= t2_hi_free;
    f_done_past_reg   <= f_done;
    hi_limit_past_reg <= t2_hi_limit;
  end

  // PROPERTIES
  always @(*) begin
    if (rst_n) begin
      // ownership
      compute_not_filled : assert (!(write_valid && core_busy && write_buf == compute_buf));
      compute_not_drained : assert (!(core_busy && |drain_en && drain_buf == compute_buf));
      drain_not_filled : assert (!(write_valid && write_buf == drain_buf && drain_rows_hit));
      fill_hi_free :
      assert (!(f_valid && f_pos[`IZS_POS_W]) || fill_state == BUF_EMPTY ||
              fill_state == BUF_DRAIN && fill_sel == drain_buf);
      fill_behind_drain :
      assert (!(write_valid && write_pos[`IZS_POS_W] && write_buf == drain_buf && drain_active) ||
              write_pos[`IZS_POS_W-1:3] < drain_passed);
      fill_lo_free : assert (!(f_valid && !f_pos[`IZS_POS_W]) || fill_lo_ok);
      write_not_computing : assert (!write_valid || write_state != BUF_COMPUTE);
      compute_owns : assert (!core_busy || (compute_buf ? state1 : state0) == BUF_COMPUTE);
      drain_owns : assert (!(|drain_en) || (drain_buf ? state1 : state0) == BUF_DRAIN);
      // watched tile
      watch_not_refilled : assert (phase_reg == W_IDLE || !watch_fill);
      watch_computed_once :
      assert (!(watch_compute && phase_reg != W_FILLED && phase_reg != W_IDLE));
      watch_compute_tile :
      assert (!(watch_compute && phase_reg == W_FILLED) || core_tile == watch_desc_reg[6:2]);
      watch_compute_vend :
      assert (!(watch_compute && phase_reg == W_FILLED) || core_vend == watch_vend_reg);
      watch_compute_ends :
      assert (!watch_computed || phase_reg == W_COMPUTE || phase_reg == W_IDLE);
      watch_drained_once : assert (!(watch_drain && phase_reg != W_COMPUTE && phase_reg != W_IDLE));
      watch_drain_desc :
      assert (!(watch_drain && phase_reg == W_COMPUTE) || drain_desc == watch_desc_reg);
      watch_drain_vend :
      assert (!(watch_drain && phase_reg == W_COMPUTE) || drain_vend == watch_vend_reg);
      watch_drain_ends : assert (!watch_drained || phase_reg == W_DRAIN || phase_reg == W_IDLE);
      // hand-over without idle cycles
      compute_no_idle :
      assert (!(!core_busy && (state0 == BUF_FULL || state1 == BUF_FULL)) || core_start);
      drain_no_idle :
      assert (!(drain_idle && (state0 == BUF_COMPUTED || state1 == BUF_COMPUTED)) || drain_start);
    end
    if (rst_n && checked_reg) begin
      hi_level_exact : assert (t2_hi_free == (fill_state == BUF_EMPTY));
      lo_level_exact : assert (t2_lo_free == fill_lo_ok);
      lo_falls_on_done : assert (!(lo_free_past_reg && !t2_lo_free) || f_done_past_reg);
      hi_falls_on_done : assert (!(hi_free_past_reg && !t2_hi_free) || f_done_past_reg);
      limit_falls_on_done : assert (t2_hi_limit >= hi_limit_past_reg || f_done_past_reg);
    end
  end

  // REACHABILITY
  always @(*) begin
    if (rst_n) begin
      cover_fill_computed : cover (fill_state == BUF_COMPUTED);
      cover_fill_drain : cover (fill_state == BUF_DRAIN && f_valid);
      cover_drain_blocked : cover (write_valid && write_buf == drain_buf && |drain_en);
      cover_fill_ahead : cover (write_valid && write_pos[`IZS_POS_W] && fill_state == BUF_DRAIN);
      cover_compute_drain : cover (core_busy && |drain_en);
      cover_watch_drained : cover (watch_drained && phase_reg == W_DRAIN);
    end
  end

endmodule

bind izs_tree2 izs_tree2_formal u_formal (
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
