// Detrending of eight trial series at a time, with carry load and store per round.
`include "izs_defs.vh"

module izs_detrend #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire [`IZS_ADDR_W-1:0] cfg_mem_base,

    // JOB DESCRIPTORS
    input  wire                   jd_valid,
    output wire                   jd_ready,
    input  wire [ `IZS_TAG_W-1:0] jd_tag,
    input  wire [`IZS_BEAM_W-1:0] jd_beam,
    input  wire [`IZS_PASS_W-1:0] jd_pass,
    input  wire [ `IZS_BLK_W-1:0] jd_blk,
    input  wire [ `IZS_SNR_W-1:0] jd_snr_thr,
    input  wire [`IZS_LIVE_W-1:0] jd_live_count,
    input  wire                   jd_any_live,
    input  wire [            7:0] jd_flags,
    input  wire [`IZS_TPOS_W-1:0] jd_vstart,
    input  wire [`IZS_TPOS_W-1:0] jd_vend,
    input  wire [            4:0] jd_first_tile,

    // KILLS
    input wire                  kill_valid,
    input wire [`IZS_TAG_W-1:0] kill_tag,
    input wire [           5:0] kill_tiles,

    // CARRY RECORDS IN
    input  wire                       cr_valid,
    output wire                       cr_ready,
    input  wire [     `IZS_TAG_W-1:0] cr_tag,
    input  wire [                4:0] cr_tile,
    input  wire [                4:0] cr_trial,
    input  wire [                2:0] cr_beat,
    input  wire [`IZS_AXI_DATA_W-1:0] cr_data,
    input  wire                       cr_err,
    input  wire                       cr_cold,

    // TRIAL SERIES
    input  wire                            l2_valid,
    output wire                            l2_ready,
    input  wire [          `IZS_TAG_W-1:0] l2_tag,
    input  wire [                     4:0] l2_tile,
    input  wire [                     1:0] l2_round,
    input  wire [          `IZS_POS_W-1:0] l2_pos,
    input  wire                            l2_first,
    input  wire                            l2_last,
    input  wire [`IZS_LANES*`IZS_L2_W-1:0] l2_data,
    input  wire                            l2_rd_err,
    input  wire                            l2_last_tile,

    // JOB TO BOXCAR
    output wire                   dt_jd_valid,
    input  wire                   dt_jd_ready,
    output wire [ `IZS_TAG_W-1:0] dt_jd_tag,
    output wire [`IZS_BEAM_W-1:0] dt_jd_beam,
    output wire [`IZS_PASS_W-1:0] dt_jd_pass,
    output wire [ `IZS_BLK_W-1:0] dt_jd_blk,
    output wire [`IZS_LIVE_W-1:0] dt_jd_live_count,
    output wire                   dt_jd_any_live,
    output wire [            7:0] dt_jd_flags,

    // DETRENDED SAMPLES
    output wire                                dt_valid,
    input  wire                                dt_ready,
    output wire [              `IZS_TAG_W-1:0] dt_tag,
    output wire [                         4:0] dt_tile,
    output wire [                         1:0] dt_round,
    output wire [              `IZS_POS_W-1:0] dt_pos,
    output wire                                dt_first,
    output wire                                dt_last,
    output wire                                dt_last_tile,
    output wire                                dt_job_first,
    output wire                                dt_rd_err,
    output wire                                dt_cold,
    output wire [              `IZS_SNR_W-1:0] dt_snr_thr,
    output wire [              `IZS_LANES-1:0] dt_search,
    output wire [`IZS_LANES*(`IZS_L2_W+5)-1:0] dt_y,
    output wire [`IZS_LANES*(`IZS_L2_W+5)-1:0] dt_sigma,

    // CARRY LOAD TO BOXCAR
    output wire                       dt_cr_valid,
    input  wire                       dt_cr_ready,
    output wire [                2:0] dt_cr_lane,
    output wire [                1:0] dt_cr_beat,
    output wire [`IZS_AXI_DATA_W-1:0] dt_cr_data,

    // CARRY STORE TO BOXCAR
    output wire                       dt_cw_valid,
    input  wire                       dt_cw_ready,
    output wire [    `IZS_ADDR_W-1:0] dt_cw_addr,
    output wire [                2:0] dt_cw_lane,
    output wire [                1:0] dt_cw_beat,
    output wire [`IZS_AXI_DATA_W-1:0] dt_cw_data,
    output wire                       dt_cw_drop,

    // JOB END TO THE WRITER
    output wire                  dt_end_valid,
    input  wire                  dt_end_ready,
    output wire [`IZS_TAG_W-1:0] dt_end_tag,

    output wire busy_back,

    // STATUS
    output wire dt_idle
);

  `include "izs_mem_map.vh"

  // WIDTHS
  localparam LANES = `IZS_LANES;
  localparam X_W = `IZS_L2_W;
  localparam Y_W = `IZS_L2_W + 5;
  localparam BEAT_W = `IZS_AXI_DATA_W;
  localparam LANE_STATE_W = 4 * BEAT_W;
  localparam LANE_LATENCY = 35;
  localparam CTL_W = `IZS_TAG_W + 5 + 2 + `IZS_POS_W + 6;
  localparam INFLIGHT_W = 7;
  localparam [`IZS_ADDR_W-1:0] CARRY_OFFSET = MAX_BEAMS << `IZS_BEAM_REGION_SHIFT;
  localparam RECORD_W = `IZS_CARRY_BEAM_SHIFT - `IZS_CARRY_SHIFT;

  // STATES
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_RUN = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_STORE = 3'd4;

  reg  [            2:0] state_reg;
  reg  [            2:0] state_next;

  // PIPELINE ENABLE
  wire                   out_valid;
  wire                   en = !out_valid || dt_ready;

  // CURRENT JOB
  reg                    job_active_reg;
  reg  [ `IZS_TAG_W-1:0] job_tag_reg;
  reg  [ `IZS_SNR_W-1:0] job_snr_thr_reg;
  reg  [`IZS_TPOS_W-1:0] job_vstart_reg;
  reg  [`IZS_TPOS_W-1:0] job_vend_reg;
  reg  [`IZS_ADDR_W-1:0] job_base_reg;  // carry region of the beam
  reg  [`IZS_PASS_W-1:0] job_pass_reg;
  reg                    job_first_reg;
  reg  [            5:0] job_tiles_reg;  // tiles taken so far
  reg                    round_job_end_reg;
  wire                   job_killed;
  wire                   job_kill_done;
  wire                   store_done;
  wire                   job_end;
  reg                    end_pend_reg;  // job end owed to the writer

  // NEXT JOB
  // The next descriptor is taken while a job runs, so that the scheduler sends its tiles to the
  // fetcher early. It waits here and starts once the job before has ended.
  reg                    next_valid_reg;
  reg  [ `IZS_TAG_W-1:0] next_tag_reg;
  reg  [`IZS_BEAM_W-1:0] next_beam_reg;
  reg  [`IZS_PASS_W-1:0] next_pass_reg;
  reg  [ `IZS_BLK_W-1:0] next_blk_reg;
  reg  [ `IZS_SNR_W-1:0] next_snr_thr_reg;
  reg  [`IZS_LIVE_W-1:0] next_live_count_reg;
  reg                    next_any_live_reg;
  reg  [            7:0] next_flags_reg;
  reg  [`IZS_TPOS_W-1:0] next_vstart_reg;
  reg  [`IZS_TPOS_W-1:0] next_vend_reg;

  assign jd_ready = !next_valid_reg && rst_n;
  wire next_load = jd_valid && jd_ready;

  // Every descriptor passes on to the candidate unit; only a job with live rows waits for tiles.
  assign dt_jd_valid = next_valid_reg && !job_active_reg && !end_pend_reg && state_reg == ST_IDLE;
  wire job_start = dt_jd_valid && dt_jd_ready;

  assign dt_jd_tag = next_tag_reg;
  assign dt_jd_beam = next_beam_reg;
  assign dt_jd_pass = next_pass_reg;
  assign dt_jd_blk = next_blk_reg;
  assign dt_jd_live_count = next_live_count_reg;
  assign dt_jd_any_live = next_any_live_reg;
  assign dt_jd_flags = next_flags_reg;

  wire unused_jd = ^{jd_first_tile};

  always @(posedge clk) begin
    if (!rst_n) begin
      next_valid_reg <= 1'b0;
    end else if (next_load) begin
      next_valid_reg <= 1'b1;
    end else if (job_start) begin
      next_valid_reg <= 1'b0;
    end
    if (next_load) begin
      next_tag_reg        <= jd_tag;
      next_beam_reg       <= jd_beam;
      next_pass_reg       <= jd_pass;
      next_blk_reg        <= jd_blk;
      next_snr_thr_reg    <= jd_snr_thr;
      next_live_count_reg <= jd_live_count;
      next_any_live_reg   <= jd_any_live;
      next_flags_reg      <= jd_flags;
      next_vstart_reg     <= jd_vstart;
      next_vend_reg       <= jd_vend;
    end
  end

  wire head_first = l2_valid && l2_first;
  wire head_same_job = job_active_reg && l2_tag == job_tag_reg;
  wire tile_end = l2_valid && l2_ready && l2_last && l2_round == 2'd3;

  wire [`IZS_ADDR_W-1:0] next_region = CARRY_OFFSET |
      ({{(`IZS_ADDR_W - `IZS_BEAM_W) {1'b0}}, next_beam_reg} << `IZS_CARRY_BEAM_SHIFT);

  always @(posedge clk) begin
    if (!rst_n) begin
      job_active_reg <= 1'b0;
      job_first_reg  <= 1'b0;
      job_tiles_reg  <= 6'd0;
    end else begin
      if (job_start) begin
        job_active_reg <= next_any_live_reg;
        job_first_reg  <= 1'b1;
        job_tiles_reg  <= 6'd0;
      end else begin
        if (l2_valid && l2_ready) begin
          job_first_reg <= 1'b0;
        end
        if (tile_end) begin
          job_tiles_reg <= job_tiles_reg + 6'd1;
        end
        if (job_end) begin
          job_active_reg <= 1'b0;
        end
      end
    end
    if (job_start) begin
      job_tag_reg     <= next_tag_reg;
      job_snr_thr_reg <= next_snr_thr_reg;
      job_vstart_reg  <= next_vstart_reg;
      job_vend_reg    <= next_vend_reg;
      job_base_reg    <= cfg_mem_base + next_region;
      job_pass_reg    <= next_pass_reg;
    end
  end

  // KILL TABLE
  // A kill can come before the job's descriptor, so it is kept by tag until the job ends here.
  localparam TAGS = 1 << `IZS_TAG_W;

  reg [TAGS-1:0] kill_reg;
  reg [5:0] kill_tiles_reg[0:TAGS-1];

  assign job_killed = kill_reg[job_tag_reg];
  assign job_kill_done = job_active_reg && job_killed && state_reg == ST_IDLE &&
      job_tiles_reg == kill_tiles_reg[job_tag_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      kill_reg <= {TAGS{1'b0}};
    end else begin
      if (job_kill_done) begin
        kill_reg[job_tag_reg] <= 1'b0;
      end
      if (job_start && !next_any_live_reg) begin
        kill_reg[next_tag_reg] <= 1'b0;
      end
      if (kill_valid) begin
        kill_reg[kill_tag] <= 1'b1;
      end
    end
    if (kill_valid) begin
      kill_tiles_reg[kill_tag] <= kill_tiles;
    end
  end

  // JOB END
  // The end goes to the writer after boxcar has taken the last beat of the job's last record,
  // which the writer accepts only once that record's burst is queued, so the end follows every
  // carry write of the job in the writer's response order.
  assign job_end = (store_done && round_job_end_reg) || job_kill_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      end_pend_reg <= 1'b0;
    end else if (job_end) begin
      end_pend_reg <= 1'b1;
    end else if (dt_end_ready) begin
      end_pend_reg <= 1'b0;
    end
  end

  assign dt_end_valid = end_pend_reg;
  assign dt_end_tag   = job_tag_reg;

  // ROUND
  reg [4:0] round_tile_reg;
  reg [1:0] round_index_reg;
  reg round_cold_reg;
  reg [LANES*13-1:0] round_start_reg;  // first data tile position per lane

  wire round_open = state_reg == ST_IDLE && head_first && head_same_job && !job_kill_done;

  integer lane;

  always @(posedge clk) begin
    if (round_open) begin
      round_tile_reg    <= l2_tile;
      round_index_reg   <= l2_round;
      round_job_end_reg <= l2_last_tile && l2_round == 2'd3;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        round_start_reg[lane*13+:13] <= {1'b0, job_vstart_reg} +
            {3'b000, l2_tile, l2_round, lane[2:0]};
      end
    end
  end

  // CARRY LOAD
  reg [2:0] load_lane_reg;
  reg [2:0] load_zero_reg;

  wire load_state = state_reg == ST_LOAD;
  wire load_zeroing = load_state && load_zero_reg != 3'd0;
  wire cr_stale = cr_tag != job_tag_reg;
  wire cr_cold_record = cr_cold || cr_err;
  wire cr_own = load_state && !load_zeroing && cr_valid && !cr_stale;
  wire cr_forward = cr_own && !cr_cold_record && cr_beat[2];
  wire cr_lane_beat = cr_own && !cr_cold_record && !cr_beat[2];
  wire cr_lane_cold = cr_own && cr_cold_record;

  assign cr_ready = load_state && !load_zeroing &&
      (cr_stale || cr_cold_record || !cr_beat[2] || dt_cr_ready);
  assign dt_cr_valid = load_zeroing || cr_forward;
  assign dt_cr_lane = load_lane_reg;
  assign dt_cr_beat = load_zeroing ? 2'd0 - load_zero_reg[1:0] : cr_beat[1:0];
  assign dt_cr_data = load_zeroing ? {BEAT_W{1'b0}} : cr_data;

  wire load_lane_done = (load_zeroing && dt_cr_ready && load_zero_reg == 3'd1) ||
      (cr_forward && dt_cr_ready && cr_beat == 3'd7);
  wire load_done = load_lane_done && load_lane_reg == 3'd7;

  wire unused_cr = ^{cr_tile, cr_trial};

  always @(posedge clk) begin
    if (!rst_n) begin
      load_lane_reg <= 3'd0;
      load_zero_reg <= 3'd0;
    end else begin
      if (round_open) begin
        load_lane_reg <= 3'd0;
      end else if (load_lane_done) begin
        load_lane_reg <= load_lane_reg + 3'd1;
      end
      if (cr_lane_cold) begin
        load_zero_reg <= 3'd4;
      end else if (load_zeroing && dt_cr_ready) begin
        load_zero_reg <= load_zero_reg - 3'd1;
      end
    end
  end

  // LANE STATE ACCESS
  wire [LANES*LANE_STATE_W-1:0] lane_state;
  wire [             LANES-1:0] lane_empty;
  reg  [LANES*LANE_STATE_W-1:0] lane_state_in;
  reg  [             LANES-1:0] lane_state_load;

  always @(*) begin
    lane_state_in = lane_state;
    lane_state_load = {LANES{1'b0}};
    lane_state_in[load_lane_reg*LANE_STATE_W+cr_beat[1:0]*BEAT_W+:BEAT_W] = cr_data;
    if (cr_lane_cold) begin
      lane_state_in[load_lane_reg*LANE_STATE_W+:LANE_STATE_W] = {LANE_STATE_W{1'b0}};
    end
    if (cr_lane_beat || cr_lane_cold) begin
      lane_state_load[load_lane_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (round_open) begin
      round_cold_reg <= 1'b0;
    end else if (load_done) begin
      round_cold_reg <= |lane_empty;
    end
  end

  // SAMPLE INPUT
  wire l2_take = l2_valid && l2_ready;
  reg [LANES-1:0] in_data;
  wire [`IZS_TPOS_W:0] in_tpos = {3'b001, l2_pos};

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      in_data[lane] = !l2_rd_err && in_tpos >= round_start_reg[lane*13+:13] &&
          in_tpos <= {1'b0, job_vend_reg};
    end
  end

  assign l2_ready  = state_reg == ST_RUN && en;
  assign busy_back = l2_take;

  // CONTROL DELAY
  reg [LANE_LATENCY-1:0] ctl_live_reg;
  reg [CTL_W*LANE_LATENCY-1:0] ctl_reg;
  wire [CTL_W-1:0] ctl_in = {
    l2_tag,
    l2_tile,
    l2_round,
    l2_pos,
    l2_first,
    l2_last,
    l2_last_tile,
    job_first_reg,
    l2_rd_err,
    l2_first && round_cold_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl_live_reg <= {LANE_LATENCY{1'b0}};
    end else if (en) begin
      ctl_live_reg <= {ctl_live_reg[LANE_LATENCY-2:0], l2_take};
    end
    if (en) begin
      ctl_reg <= {ctl_reg[CTL_W*(LANE_LATENCY-1)-1:0], ctl_in};
    end
  end

  wire [CTL_W-1:0] ctl_out = ctl_reg[CTL_W*(LANE_LATENCY-1)+:CTL_W];
  assign out_valid = ctl_live_reg[LANE_LATENCY-1];

  // LANES
  wire [LANES-1:0] lane_live;
  wire [LANES-1:0] lane_cold;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      izs_detrend_lane #(
          .STATE_W(LANE_STATE_W)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .en(en),
          .in_live(l2_take),
          .in_data(in_data[g]),
          .in_x(l2_data[g*X_W+:X_W]),
          .out_live(lane_live[g]),
          .out_search(dt_search[g]),
          .out_cold(lane_cold[g]),
          .out_y(dt_y[g*Y_W+:Y_W]),
          .out_sigma(dt_sigma[g*Y_W+:Y_W]),
          .state_load(lane_state_load[g]),
          .state_in(lane_state_in[g*LANE_STATE_W+:LANE_STATE_W]),
          .state_out(lane_state[g*LANE_STATE_W+:LANE_STATE_W]),
          .state_empty(lane_empty[g])
      );
    end
  endgenerate

  wire unused_live = ^lane_live;

  // OUTPUTS
  assign dt_valid = out_valid;
  assign dt_tag = ctl_out[CTL_W-1-:`IZS_TAG_W];
  assign dt_tile = ctl_out[CTL_W-`IZS_TAG_W-1-:5];
  assign dt_round = ctl_out[CTL_W-`IZS_TAG_W-6-:2];
  assign dt_pos = ctl_out[6+:`IZS_POS_W];
  assign dt_first = ctl_out[5];
  assign dt_last = ctl_out[4];
  assign dt_last_tile = ctl_out[3];
  assign dt_job_first = ctl_out[2];
  assign dt_rd_err = ctl_out[1];
  assign dt_cold = (ctl_out[0] && !ctl_out[1]) || |lane_cold;
  assign dt_snr_thr = job_snr_thr_reg;

  // IN FLIGHT
  reg [INFLIGHT_W-1:0] inflight_reg;
  wire dt_take = dt_valid && dt_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight_reg <= {INFLIGHT_W{1'b0}};
    end else if (l2_take && !dt_take) begin
      inflight_reg <= inflight_reg + 1'b1;
    end else if (dt_take && !l2_take) begin
      inflight_reg <= inflight_reg - 1'b1;
    end
  end

  // CARRY STORE
  // Rounds of a killed job still pass through the store, marked so that boxcar drops them.
  reg [2:0] store_lane_reg;
  reg [1:0] store_beat_reg;
  reg store_drop_reg;

  wire store_state = state_reg == ST_STORE;
  wire store_take = store_state && dt_cw_ready;
  assign store_done = store_take && store_lane_reg == 3'd7 && store_beat_reg == 2'd3;

  always @(posedge clk) begin
    if (state_reg == ST_DRAIN) begin
      store_drop_reg <= job_killed || (kill_valid && kill_tag == job_tag_reg);
    end
  end

  assign dt_cw_drop = store_drop_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      store_lane_reg <= 3'd0;
      store_beat_reg <= 2'd0;
    end else if (store_take) begin
      store_beat_reg <= store_beat_reg + 2'd1;
      if (store_beat_reg == 2'd3) begin
        store_lane_reg <= store_lane_reg + 3'd1;
      end
    end
  end

  // Record address of the round's first trial, formed while the round loads. The eight records
  // of a round are consecutive and start 2 KiB aligned above a 4 KiB aligned base, so the lane
  // goes into the low address bits without an add.
  localparam GROUP_LSB = `IZS_CARRY_SHIFT + 3;

  reg [`IZS_ADDR_W-1:GROUP_LSB] round_addr_reg;
  wire [RECORD_W-1:0] round_record = izs_carry_record(
      job_pass_reg, {round_tile_reg, round_index_reg, 3'b000}
  );
  wire [`IZS_ADDR_W-1:0] round_addr = job_base_reg +
      ({{(`IZS_ADDR_W - RECORD_W) {1'b0}}, round_record} << `IZS_CARRY_SHIFT);

  always @(posedge clk) begin
    if (load_state) begin
      round_addr_reg <= round_addr[`IZS_ADDR_W-1:GROUP_LSB];
    end
  end

  wire unused_round_addr = ^round_addr[GROUP_LSB-1:0];

  assign dt_cw_valid = store_state;
  assign dt_cw_addr  = {round_addr_reg, store_lane_reg, {`IZS_CARRY_SHIFT{1'b0}}};
  assign dt_cw_lane  = store_lane_reg;
  assign dt_cw_beat  = store_beat_reg;
  assign dt_cw_data  = lane_state[store_lane_reg*LANE_STATE_W+store_beat_reg*BEAT_W+:BEAT_W];

  // SEQUENCE
  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:  if (round_open) state_next = ST_LOAD;
      ST_LOAD:  if (load_done) state_next = ST_RUN;
      ST_RUN:   if (l2_take && l2_last) state_next = ST_DRAIN;
      ST_DRAIN: if (inflight_reg == {INFLIGHT_W{1'b0}}) state_next = ST_STORE;
      ST_STORE: if (store_done) state_next = ST_IDLE;
      default:  state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      state_reg <= state_next;
    end
  end

  // STATUS
  reg dt_idle_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dt_idle_reg <= 1'b1;
    end else begin
      dt_idle_reg <= !next_valid_reg && !job_active_reg && !end_pend_reg && state_reg == ST_IDLE &&
          inflight_reg == {INFLIGHT_W{1'b0}} && !out_valid;
    end
  end

  assign dt_idle = dt_idle_reg;

endmodule
