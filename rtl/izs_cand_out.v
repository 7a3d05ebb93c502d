// Record stream of the candidate unit: job records, summaries, SHED summaries and completions.
`include "izs_defs.vh"

module izs_cand_out #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // FINISHED JOB
    input wire                     hand_over,
    input wire [   `IZS_TAG_W-1:0] hand_tag,
    input wire [  `IZS_BEAM_W-1:0] hand_beam,
    input wire [  `IZS_PASS_W-1:0] hand_pass,
    input wire [   `IZS_BLK_W-1:0] hand_blk,
    input wire [  `IZS_LIVE_W-1:0] hand_live,
    input wire [              7:0] hand_flags,
    input wire                     hand_storm,
    input wire [              5:0] hand_count,
    input wire [`IZS_SAMPLE_W-1:0] hand_k0,

    // TOP LIST READ
    output wire                                    list_busy,
    output wire [                             4:0] list_index,
    input  wire [`IZS_SNR_W+10+`IZS_POS_W+4+1-1:0] list_entry,

    // KILLED JOB
    input  wire                  retire_valid,
    output wire                  retire_ready,
    input  wire [`IZS_TAG_W-1:0] retire_tag,

    // SHED JOBS
    input wire                   sh_valid,
    input wire [`IZS_BEAM_W-1:0] sh_beam,
    input wire [`IZS_PASS_W-1:0] sh_pass,
    input wire [ `IZS_BLK_W-1:0] sh_blk,

    // COMPLETION
    output wire                  jc_valid,
    output wire [`IZS_TAG_W-1:0] jc_tag,

    // RECORD STREAM
    output wire                  m_axis_cand_tvalid,
    input  wire                  m_axis_cand_tready,
    output wire [`IZS_REC_W-1:0] m_axis_cand_tdata,
    output wire                  m_axis_cand_tlast,

    // COUNTER EVENTS
    output wire ev_cand,
    output wire ev_storm,
    output wire ev_job_done,

    // STATUS
    output wire out_idle
);

  `include "izs_mem_map.vh"

  // WIDTHS
  localparam SNR_W = `IZS_SNR_W;
  localparam POS_W = `IZS_POS_W;
  localparam TAG_W = `IZS_TAG_W;
  localparam TOP_W = SNR_W + 10 + POS_W + 4 + 1;
  localparam BEAM_IDX_W = $clog2(MAX_BEAMS);
  localparam SHED_SLOTS = MAX_BEAMS * `IZS_PASS_ROWS;  // one per stream row
  localparam SHED_IDX_W = BEAM_IDX_W + `IZS_PASS_W;
  localparam SAMPLE_W = `IZS_SAMPLE_W;
  localparam START_W = POS_W + 1;
  localparam OFFSET_W = START_W + `IZS_PASSES - 1;
  localparam [START_W-1:0] START_ONE = 1;

  // NATIVE SAMPLE INDICES
  // Pass sample index of a block start, 1,024 m - c, negative for block 0 when c is not zero.
  function [SAMPLE_W-1:0] block_k0;
    input [`IZS_BEAM_W-1:0] beam;
    input [`IZS_PASS_W-1:0] pass;
    input [`IZS_BLK_W-1:0] blk;
    begin
      block_k0 = {{(SAMPLE_W - `IZS_BLK_W - POS_W) {1'b0}}, blk, {POS_W{1'b0}}} -
          {{(SAMPLE_W - POS_W) {1'b0}}, izs_block_phase(beam, pass)};
    end
  endfunction

  // 2^p k + phi, where the phase fills the bits that the shift leaves clear.
  function [SAMPLE_W-1:0] block_native;
    input [`IZS_BEAM_W-1:0] beam;
    input [`IZS_PASS_W-1:0] pass;
    input [SAMPLE_W-1:0] k0;
    begin
      block_native = (k0 << pass) | {{(SAMPLE_W - POS_W) {1'b0}}, izs_sample_phase(beam, pass)};
    end
  endfunction

  // STATES
  localparam [2:0] OUT_IDLE = 3'd0;
  localparam [2:0] OUT_REC = 3'd1;
  localparam [2:0] OUT_SUM = 3'd2;
  localparam [2:0] OUT_SHED_PICK = 3'd3;
  localparam [2:0] OUT_SHED_READ = 3'd4;
  localparam [2:0] OUT_SHED_LOAD = 3'd5;

  localparam [1:0] KIND_CAND = 2'd0;
  localparam [1:0] KIND_SUMMARY = 2'd1;
  localparam [1:0] KIND_SHED = 2'd2;

  reg [2:0] out_state_reg;
  reg [1:0] out_kind_reg;
  reg tvalid_reg;
  reg summary_pending_reg;
  reg rs_valid_reg;

  // Gate the offer with reset, since the register clears only after the first reset cycle.
  wire out_offer = tvalid_reg && rst_n;
  wire out_free = !out_offer || m_axis_cand_tready;
  wire out_handshake = out_offer && m_axis_cand_tready;
  reg out_owned_reg;  // top list belongs to the output
  reg [TAG_W-1:0] out_tag_reg;
  reg [`IZS_BEAM_W-1:0] out_beam_reg;
  reg [`IZS_PASS_W-1:0] out_pass_reg;
  reg [`IZS_BLK_W-1:0] out_blk_reg;
  reg [`IZS_LIVE_W-1:0] out_live_reg;
  reg [7:0] out_flags_reg;
  reg [5:0] out_count_reg;
  reg [SAMPLE_W-1:0] out_base_reg;
  reg [5:0] out_index_reg;

  assign list_busy  = out_owned_reg;
  assign list_index = out_index_reg[4:0];

  // RECORD REGISTER
  reg [`IZS_REC_W-1:0] tdata_reg;
  reg tlast_reg;

  // Record stage: one list entry with its boxcar start offset
  reg [TOP_W-1:0] rs_entry_reg;
  reg [OFFSET_W-1:0] rs_offset_reg;

  wire [POS_W-1:0] list_pos = list_entry[POS_W+4:5];
  wire [3:0] list_width = list_entry[4:1];
  wire [START_W-1:0] list_start = {1'b0, list_pos} + START_ONE - (START_ONE << list_width);
  wire [OFFSET_W-1:0] list_offset = {
    {(OFFSET_W - START_W) {list_start[START_W-1]}}, list_start
  } << out_pass_reg;

  wire rs_move = rs_valid_reg && out_free && out_state_reg == OUT_REC;
  wire rs_load = out_state_reg == OUT_REC && out_index_reg < out_count_reg &&
      (!rs_valid_reg || rs_move);

  wire unused_rs = ^rs_entry_reg[14:5];
  wire [SAMPLE_W-1:0] rs_sample = out_base_reg +
      {{(SAMPLE_W - OFFSET_W) {rs_offset_reg[OFFSET_W-1]}}, rs_offset_reg};

  reg [`IZS_REC_W-1:0] cand_record;
  reg [`IZS_REC_W-1:0] summary_record;

  always @(*) begin
    cand_record = {`IZS_REC_W{1'b0}};
    cand_record[`IZS_FLAG_EDGE] = rs_entry_reg[0];
    cand_record[`IZS_REC_BEAM] = out_beam_reg;
    cand_record[`IZS_REC_PASS] = out_pass_reg;
    cand_record[`IZS_REC_TRIAL] = rs_entry_reg[TOP_W-SNR_W-1-:10];
    cand_record[`IZS_REC_WIDTH] = rs_entry_reg[4:1];
    cand_record[`IZS_REC_SAMPLE] = rs_sample;
    cand_record[`IZS_REC_SNR] = rs_entry_reg[TOP_W-1-:SNR_W];
    cand_record[`IZS_REC_LIVE] = out_live_reg;

    summary_record = {`IZS_REC_W{1'b0}};
    summary_record[`IZS_REC_FLAGS] = out_flags_reg;
    summary_record[`IZS_REC_BEAM] = out_beam_reg;
    summary_record[`IZS_REC_PASS] = out_pass_reg;
    summary_record[`IZS_REC_COUNT] = {10'd0, out_count_reg};
    summary_record[`IZS_REC_SAMPLE] = out_base_reg;
    summary_record[`IZS_REC_BLOCK] = out_blk_reg;
    summary_record[`IZS_REC_LIVE] = out_live_reg;
  end

  // SHED COUNTERS
  reg [SHED_SLOTS-1:0] shed_bank_reg;  // bank holding the latest first block
  reg shed_read_bank_reg;
  reg [SHED_SLOTS-1:0] shed_pending_reg;
  reg [SHED_IDX_W-1:0] shed_pick_reg;
  reg [15:0] shed_count_cap_reg;
  reg [`IZS_BLK_W-1:0] shed_first_cap_reg;
  reg [SAMPLE_W-1:0] shed_k0_reg;

  wire [`IZS_PASS_W-1:0] shed_pass = shed_pick_reg[`IZS_PASS_W-1:0];
  wire [`IZS_BEAM_W-1:0] shed_beam = {
    {(`IZS_BEAM_W - BEAM_IDX_W) {1'b0}}, shed_pick_reg[SHED_IDX_W-1-:BEAM_IDX_W]
  };

  // Beam numbers stay below MAX_BEAMS, which leaves the upper beam bits unread.
  wire [SHED_IDX_W-1:0] sh_index = `IZS_STREAM(sh_beam[BEAM_IDX_W-1:0], sh_pass);
  wire unused_sh_beam = ^sh_beam;
  wire shed_capture = out_state_reg == OUT_SHED_READ;
  wire sh_hits_capture = sh_valid && shed_capture && sh_index == shed_pick_reg;

  reg [SHED_IDX_W-1:0] shed_first_set;
  integer q;

  always @(*) begin
    shed_first_set = {SHED_IDX_W{1'b0}};
    for (q = SHED_SLOTS - 1; q >= 0; q = q - 1) begin
      if (shed_pending_reg[q]) begin
        shed_first_set = q[SHED_IDX_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      shed_pending_reg <= {SHED_SLOTS{1'b0}};
    end else begin
      if (shed_capture && !sh_hits_capture) begin
        shed_pending_reg[shed_pick_reg] <= 1'b0;
      end
      if (sh_valid) begin
        shed_pending_reg[sh_index] <= 1'b1;
      end
    end
  end

  // FIRST SHED BLOCK
  // The first block is read while picking and may be written in the same cycle, so it sits in
  // two single-port banks. A write goes to the bank not being read, and shed_bank_reg records
  // where the latest value of each entry lives. The picked entry is pending and cannot be written
  // while picking, so the early read returns what the capture cycle would have seen.
  wire first_write = sh_valid && (!shed_pending_reg[sh_index] || sh_hits_capture);
  wire first_read = out_state_reg == OUT_SHED_PICK;
  wire read_bank = shed_bank_reg[shed_first_set];
  wire write_bank = first_read ? !read_bank : 1'b0;
  wire [`IZS_BLK_W-1:0] first_rdata[0:1];

  genvar gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_first_bank
      wire write = first_write && write_bank == gb[0];
      wire read = first_read && read_bank == gb[0];

      izs_ram_sp #(
          .WIDTH(`IZS_BLK_W),
          .DEPTH(SHED_SLOTS)
      ) u_first (
          .clk(clk),
          .en(write || read),
          .we(write),
          .addr(write ? sh_index : shed_first_set),
          .wdata(sh_blk),
          .rdata(first_rdata[gb])
      );
    end
  endgenerate

  wire [`IZS_BLK_W-1:0] first_block = first_rdata[shed_read_bank_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      shed_bank_reg <= {SHED_SLOTS{1'b0}};
    end else if (first_write) begin
      shed_bank_reg[sh_index] <= write_bank;
    end
  end

  // The counts are banked by pass, which keeps each flop array at MAX_BEAMS entries.
  wire count_restart = !shed_pending_reg[sh_index] || sh_hits_capture;
  wire [BEAM_IDX_W-1:0] count_beam = sh_beam[BEAM_IDX_W-1:0];
  wire [BEAM_IDX_W-1:0] pick_beam = shed_beam[BEAM_IDX_W-1:0];
  wire [15:0] pick_count[0:`IZS_PASS_ROWS-1];

  genvar gp;
  generate
    for (gp = `IZS_PASSES; gp < `IZS_PASS_ROWS; gp = gp + 1) begin : g_count_none
      assign pick_count[gp] = 16'd0;
    end

    for (gp = 0; gp < `IZS_PASSES; gp = gp + 1) begin : g_count_bank
      reg [15:0] count_reg[0:MAX_BEAMS-1];
      wire count_write = sh_valid && sh_pass == gp[`IZS_PASS_W-1:0];

      assign pick_count[gp] = count_reg[pick_beam];

      always @(posedge clk) begin
        if (count_write) begin
          if (count_restart) begin
            count_reg[count_beam] <= 16'd1;
          end else if (count_reg[count_beam] != 16'hFFFF) begin
            count_reg[count_beam] <= count_reg[count_beam] + 16'd1;
          end
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (first_read) begin
      shed_pick_reg <= shed_first_set;
      shed_read_bank_reg <= read_bank;
    end
    if (shed_capture) begin
      shed_count_cap_reg <= pick_count[shed_pass];
      shed_first_cap_reg <= first_block;
      shed_k0_reg <= block_k0(shed_beam, shed_pass, first_block);
    end
  end

  reg [`IZS_REC_W-1:0] shed_record;

  always @(*) begin
    shed_record = {`IZS_REC_W{1'b0}};
    shed_record[`IZS_FLAG_SUMMARY] = 1'b1;
    shed_record[`IZS_FLAG_SHED] = 1'b1;
    shed_record[`IZS_REC_BEAM] = shed_beam;
    shed_record[`IZS_REC_PASS] = shed_pass;
    shed_record[`IZS_REC_COUNT] = shed_count_cap_reg;
    shed_record[`IZS_REC_SAMPLE] = block_native(shed_beam, shed_pass, shed_k0_reg);
    shed_record[`IZS_REC_BLOCK] = shed_first_cap_reg;
  end

  // OUTPUT SEQUENCE
  wire summary_sent = out_handshake && out_kind_reg == KIND_SUMMARY;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_state_reg <= OUT_IDLE;
      out_owned_reg <= 1'b0;
      out_index_reg <= 6'd0;
      rs_valid_reg  <= 1'b0;
    end else begin
      if (hand_over) begin
        out_owned_reg <= 1'b1;
      end
      if (rs_load) begin
        rs_valid_reg  <= 1'b1;
        out_index_reg <= out_index_reg + 6'd1;
      end else if (rs_move) begin
        rs_valid_reg <= 1'b0;
      end
      case (out_state_reg)
        OUT_IDLE: begin
          out_index_reg <= 6'd0;
          if (shed_pending_reg != {SHED_SLOTS{1'b0}}) begin
            out_state_reg <= OUT_SHED_PICK;
          end else if (out_owned_reg) begin
            out_state_reg <= OUT_REC;
          end
        end
        OUT_REC: begin
          if (out_index_reg >= out_count_reg && !rs_valid_reg) begin
            out_state_reg <= OUT_SUM;
          end
        end
        OUT_SUM: begin
          if (summary_sent) begin
            out_state_reg <= OUT_IDLE;
            out_owned_reg <= 1'b0;
          end
        end
        OUT_SHED_PICK: out_state_reg <= OUT_SHED_READ;
        OUT_SHED_READ: out_state_reg <= OUT_SHED_LOAD;
        OUT_SHED_LOAD: if (out_free) out_state_reg <= OUT_IDLE;
        default: out_state_reg <= OUT_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rs_load) begin
      rs_entry_reg  <= list_entry;
      rs_offset_reg <= list_offset;
    end
    if (hand_over) begin
      out_tag_reg <= hand_tag;
      out_beam_reg <= hand_beam;
      out_pass_reg <= hand_pass;
      out_blk_reg <= hand_blk;
      out_live_reg <= hand_live;
      out_count_reg <= hand_count;
      out_flags_reg <= (hand_flags & 8'b0111_1000) | 8'b0000_0001 |
          (hand_storm ? 8'b0000_0010 : 8'b0000_0000);
      out_base_reg <= block_native(hand_beam, hand_pass, hand_k0);
    end
  end

  // RECORD REGISTER UPDATE
  wire load_cand = rs_move;
  wire load_summary = out_state_reg == OUT_SUM && out_free && !summary_pending_reg;
  wire load_shed = out_state_reg == OUT_SHED_LOAD && out_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      summary_pending_reg <= 1'b0;
    end else if (load_summary) begin
      summary_pending_reg <= 1'b1;
    end else if (out_state_reg != OUT_SUM) begin
      summary_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tvalid_reg   <= 1'b0;
      tlast_reg    <= 1'b0;
      out_kind_reg <= KIND_CAND;
    end else if (out_free) begin
      tvalid_reg <= load_cand || load_summary || load_shed;
      tlast_reg <= load_summary || load_shed;
      out_kind_reg <= load_summary ? KIND_SUMMARY : load_shed ? KIND_SHED : KIND_CAND;
    end
    if (out_free) begin
      tdata_reg <= load_summary ? summary_record : load_shed ? shed_record : cand_record;
    end
  end

  assign m_axis_cand_tvalid = out_offer;
  assign m_axis_cand_tdata = tdata_reg;
  assign m_axis_cand_tlast = tlast_reg;

  // COMPLETION
  // A killed job retires in a cycle without a summary transfer, so one completion per cycle.
  assign retire_ready = !summary_sent;

  reg jc_valid_reg;
  reg [TAG_W-1:0] jc_tag_reg;
  reg ev_cand_reg;
  reg ev_storm_reg;
  reg ev_job_done_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      jc_valid_reg    <= 1'b0;
      ev_cand_reg     <= 1'b0;
      ev_storm_reg    <= 1'b0;
      ev_job_done_reg <= 1'b0;
    end else begin
      jc_valid_reg    <= summary_sent || retire_valid;
      ev_cand_reg     <= out_handshake && out_kind_reg == KIND_CAND;
      ev_storm_reg    <= summary_sent && tdata_reg[`IZS_FLAG_STORM];
      ev_job_done_reg <= summary_sent;
    end
  end

  always @(posedge clk) begin
    if (summary_sent) begin
      jc_tag_reg <= out_tag_reg;
    end else if (retire_valid) begin
      jc_tag_reg <= retire_tag;
    end
  end

  assign jc_valid = jc_valid_reg && rst_n;
  assign jc_tag = jc_tag_reg;
  assign ev_cand = ev_cand_reg;
  assign ev_storm = ev_storm_reg;
  assign ev_job_done = ev_job_done_reg;

  assign out_idle = out_state_reg == OUT_IDLE && !out_owned_reg && !tvalid_reg && !rs_valid_reg &&
      shed_pending_reg == {SHED_SLOTS{1'b0}} && !jc_valid_reg;

endmodule
