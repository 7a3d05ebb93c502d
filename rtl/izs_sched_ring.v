// Job slots of the buffer rings with their ages and the soft shed walker.
`include "izs_defs.vh"

module izs_sched_ring #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    input wire ing_boundary,
    input wire walk_enable,
    input wire quiet,

    // BLOCK EVENTS
    input  wire                                     ev_open,
    input  wire                                     ev_release,
    input  wire [$clog2(MAX_BEAMS)+`IZS_PASS_W-1:0] ev_sp,
    input  wire [                   `IZS_BLK_W-1:0] ev_blk,
    output wire                                     shed_cur,
    output wire                                     shed_prev,

    // JOB START
    input  wire [$clog2(MAX_BEAMS)+`IZS_PASS_W+1:0] head_job,
    input  wire [                              1:0] head_gen,
    output wire                                     head_queued,
    input  wire                                     start_job,
    input  wire                                     start_skip,

    // JOB PROGRESS
    input wire                                     fill_valid,
    input wire [$clog2(MAX_BEAMS)+`IZS_PASS_W+1:0] fill_job,
    input wire [                              1:0] fill_gen,
    input wire                                     end_valid,
    input wire [$clog2(MAX_BEAMS)+`IZS_PASS_W+1:0] end_job,
    input wire [                              1:0] end_gen,

    // SOFT SHED
    output wire                                     walk_hold,
    output wire                                     walk_shed,
    output wire [$clog2(MAX_BEAMS)+`IZS_PASS_W-1:0] walk_sp,
    output wire [            $clog2(MAX_BEAMS)-1:0] walk_beam,
    output wire [                  `IZS_PASS_W-1:0] walk_pass,
    output wire [                   `IZS_BLK_W-1:0] walk_blk
);

  localparam BLK_W = `IZS_BLK_W;
  localparam PASS_W = `IZS_PASS_W;
  localparam PASSES = `IZS_PASSES;
  localparam BW = $clog2(MAX_BEAMS);
  localparam STREAMS = MAX_BEAMS * `IZS_PASS_ROWS;
  localparam SP_W = $clog2(STREAMS);
  localparam JS_W = SP_W + 2;
  localparam JOBS = STREAMS * 4;  // one job slot per ring buffer

  // job slot states
  localparam JOB_NONE = 2'd0;
  localparam JOB_QUEUED = 2'd1;
  localparam JOB_ACTIVE = 2'd2;  // tiles being read, buffers held
  localparam JOB_FILLED = 2'd3;  // buffers free, waiting for the job end

  // walker states
  localparam WALK_IDLE = 2'd0;
  localparam WALK_LOOK = 2'd1;
  localparam WALK_READ = 2'd2;
  localparam WALK_SHED = 2'd3;

  // STATE
  reg [1:0] job_state_reg[0:JOBS-1];
  reg [1:0] job_gen_reg[0:JOBS-1];
  reg [1:0] job_age_reg[0:JOBS-1];
  reg [1:0] rel_slot_reg[0:STREAMS-1];

  // HARD SHED TARGETS
  wire [1:0] ev_slot = ev_blk[1:0];
  wire [1:0] old_cur_gen = ev_blk[3:2] - 2'd1;  // block m - 4
  wire [1:0] old_prev_gen = ev_blk[3:2] - {1'b0, ev_slot != 2'd3};  // block m - 3
  wire [JS_W-1:0] old_cur_job = {ev_sp, ev_slot};
  wire [JS_W-1:0] old_prev_job = {ev_sp, ev_slot + 2'd1};

  function holds;
    input [1:0] state;
    input [1:0] gen;
    input [1:0] want;
    begin
      holds = (state == JOB_QUEUED || state == JOB_ACTIVE) && gen == want;
    end
  endfunction

  assign shed_cur = holds(job_state_reg[old_cur_job], job_gen_reg[old_cur_job], old_cur_gen);
  assign shed_prev = holds(job_state_reg[old_prev_job], job_gen_reg[old_prev_job], old_prev_gen);

  assign head_queued = job_state_reg[head_job] == JOB_QUEUED && job_gen_reg[head_job] == head_gen;

  wire fills = fill_valid && job_state_reg[fill_job] == JOB_ACTIVE &&
               job_gen_reg[fill_job] == fill_gen;
  wire ends = end_valid && job_state_reg[end_job] == JOB_FILLED && job_gen_reg[end_job] == end_gen;

  // SOFT SHED WALKER
  // After each native boundary the walker visits every beam once and sheds the oldest queued job
  // of the highest pass that has one, on every overdue beam.
  reg [1:0] walk_state_reg;
  reg [BW-1:0] walk_beam_reg;
  reg [PASS_W-1:0] walk_pass_reg;
  reg [1:0] walk_slot_reg;
  reg boundary_pending_reg;
  reg walk_overdue;
  reg [PASSES-1:0] pass_queued;
  reg [1:0] pass_oldest[0:PASSES-1];
  reg [SP_W-1:0] pass_sp[0:PASSES-1];
  reg [1:0] pass_slot;
  integer p;
  integer k;

  // jobs of the walked beam, per pass
  always @* begin
    walk_overdue = 1'b0;
    for (p = 0; p < PASSES; p = p + 1) begin
      pass_sp[p] = `IZS_STREAM(walk_beam_reg, p[PASS_W-1:0]);
      pass_queued[p] = 1'b0;
      pass_oldest[p] = 2'd0;
      for (k = 0; k < 4; k = k + 1) begin
        if (job_state_reg[{pass_sp[p], k[1:0]}] != JOB_NONE &&
            job_age_reg[{pass_sp[p], k[1:0]}] >= 2'd2) begin
          walk_overdue = 1'b1;
        end
      end
      // newest slot first, so the oldest queued one is left
      for (k = 4; k >= 1; k = k - 1) begin
        pass_slot = rel_slot_reg[pass_sp[p]] + k[1:0];
        if (job_state_reg[{pass_sp[p], pass_slot}] == JOB_QUEUED) begin
          pass_queued[p] = 1'b1;
          pass_oldest[p] = pass_slot;
        end
      end
    end
  end

  // HIGHEST PASS WITH A QUEUED JOB
  // Every pass is masked by the queued jobs of the passes above it, which leaves at most one bit
  // set, so the pass, its stream and its slot are picked with AND-OR selects.
  wire [PASSES-1:0] pass_masked;
  wire [PASSES-1:0] pass_pick = pass_queued & ~pass_masked;
  genvar q;

  generate
    for (q = 0; q < PASSES; q = q + 1) begin : g_pass_mask
      if (q == PASSES - 1) begin : g_top
        assign pass_masked[q] = 1'b0;
      end else begin : g_below
        assign pass_masked[q] = |pass_queued[PASSES-1:q+1];
      end
    end
  endgenerate

  reg [PASS_W-1:0] pick_pass;
  reg [1:0] pick_slot;

  always @* begin
    pick_pass = {PASS_W{1'b0}};
    pick_slot = 2'd0;
    for (p = 0; p < PASSES; p = p + 1) begin
      pick_pass = pick_pass | (pass_pick[p] ? p[PASS_W-1:0] : {PASS_W{1'b0}});
      pick_slot = pick_slot | (pass_pick[p] ? pass_oldest[p] : 2'd0);
    end
  end

  wire [SP_W-1:0] pick_sp = `IZS_STREAM(walk_beam_reg, pick_pass);
  wire walk_found = |pass_queued;
  wire [JS_W-1:0] walk_job = {walk_sp, walk_slot_reg};
  wire [BLK_W-1:0] rel_blk_rdata;
  wire [3:0] walk_back = rel_blk_rdata[3:0] - {job_gen_reg[walk_job], walk_slot_reg};
  wire walk_still = job_state_reg[walk_job] == JOB_QUEUED;
  wire walk_read = walk_state_reg == WALK_LOOK && quiet && walk_overdue && walk_found;

  assign walk_sp   = `IZS_STREAM(walk_beam_reg, walk_pass_reg);
  assign walk_beam = walk_beam_reg;
  assign walk_pass = walk_pass_reg;
  assign walk_blk  = rel_blk_rdata - {{(BLK_W - 4) {1'b0}}, walk_back};
  assign walk_shed = walk_state_reg == WALK_SHED && quiet && walk_still;
  assign walk_hold = walk_state_reg == WALK_SHED;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_state_reg <= WALK_IDLE;
      walk_beam_reg <= {BW{1'b0}};
      boundary_pending_reg <= 1'b0;
    end else begin
      if (ing_boundary && walk_enable) begin
        boundary_pending_reg <= 1'b1;
      end
      case (walk_state_reg)
        WALK_IDLE: begin
          if (boundary_pending_reg) begin
            boundary_pending_reg <= 1'b0;
            walk_state_reg <= WALK_LOOK;
            walk_beam_reg <= {BW{1'b0}};
          end
        end
        WALK_LOOK: begin
          if (walk_read) begin
            walk_state_reg <= WALK_READ;
          end else if (quiet) begin
            walk_beam_reg <= walk_beam_reg + 1'b1;
            if (&walk_beam_reg) begin
              walk_state_reg <= WALK_IDLE;
            end
          end
        end
        WALK_READ: begin
          walk_state_reg <= WALK_SHED;
        end
        default: begin
          if (quiet) begin
            walk_state_reg <= WALK_LOOK;
            walk_beam_reg  <= walk_beam_reg + 1'b1;
            if (&walk_beam_reg) begin
              walk_state_reg <= WALK_IDLE;
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (walk_read) begin
      walk_pass_reg <= pick_pass;
      walk_slot_reg <= pick_slot;
    end
  end

  // Last released block per stream, read back only to name a soft-shed block.
  izs_ram_sp #(
      .WIDTH(BLK_W),
      .DEPTH(STREAMS)
  ) u_rel_blk_ram (
      .clk(clk),
      .en(ev_release || walk_read),
      .we(ev_release),
      .addr(ev_release ? ev_sp : pick_sp),
      .wdata(ev_blk),
      .rdata(rel_blk_rdata)
  );

  // JOB SLOTS
  integer j;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (j = 0; j < JOBS; j = j + 1) begin
        job_state_reg[j] <= JOB_NONE;
        job_age_reg[j]   <= 2'd0;
      end
    end else begin
      if (ing_boundary) begin
        for (j = 0; j < JOBS; j = j + 1) begin
          if (job_state_reg[j] != JOB_NONE && job_age_reg[j] != 2'd3) begin
            job_age_reg[j] <= job_age_reg[j] + 1'b1;
          end
        end
      end
      if (fills) begin
        job_state_reg[fill_job] <= JOB_FILLED;
      end
      if (ends) begin
        job_state_reg[end_job] <= JOB_NONE;
      end
      if (ev_release) begin
        job_state_reg[{ev_sp, ev_slot}] <= JOB_QUEUED;
        job_gen_reg[{ev_sp, ev_slot}]   <= ev_blk[3:2];
        job_age_reg[{ev_sp, ev_slot}]   <= 2'd0;
      end
      if (ev_open && shed_cur) begin
        job_state_reg[old_cur_job] <= JOB_NONE;
      end
      if (ev_open && shed_prev) begin
        job_state_reg[old_prev_job] <= JOB_NONE;
      end
      if (start_job) begin
        job_state_reg[head_job] <= start_skip ? JOB_FILLED : JOB_ACTIVE;
      end
      if (walk_shed) begin
        job_state_reg[walk_job] <= JOB_NONE;
      end
    end
  end

  always @(posedge clk) begin
    if (ev_release) begin
      rel_slot_reg[ev_sp] <= ev_slot;
    end
  end

endmodule
