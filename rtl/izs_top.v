// Single-pulse search engine top level joining the eleven units.
`include "izs_defs.vh"

module izs_top #(
    parameter MAX_BEAMS = 64
) (
    input wire clk,
    input wire rst_n,

    // SPECTRUM STREAM
    input  wire         s_axis_spec_tvalid,
    output wire         s_axis_spec_tready,
    input  wire         s_axis_spec_tlast,
    input  wire [127:0] s_axis_spec_tdata,
    input  wire [  7:0] s_axis_spec_tuser,

    // MEMORY WRITE ADDRESS
    output wire [`IZS_AXI_ID_W-1:0] m_axi_awid,
    output wire [  `IZS_ADDR_W-1:0] m_axi_awaddr,
    output wire [              7:0] m_axi_awlen,
    output wire [              2:0] m_axi_awsize,
    output wire [              1:0] m_axi_awburst,
    output wire [              3:0] m_axi_awcache,
    output wire [              2:0] m_axi_awprot,
    output wire                     m_axi_awvalid,
    input  wire                     m_axi_awready,

    // MEMORY WRITE DATA
    output wire [`IZS_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [               31:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,

    // MEMORY WRITE RESPONSE
    input  wire [`IZS_AXI_ID_W-1:0] m_axi_bid,
    input  wire [              1:0] m_axi_bresp,
    input  wire                     m_axi_bvalid,
    output wire                     m_axi_bready,

    // MEMORY READ ADDRESS
    output wire [`IZS_AXI_ID_W-1:0] m_axi_arid,
    output wire [  `IZS_ADDR_W-1:0] m_axi_araddr,
    output wire [              7:0] m_axi_arlen,
    output wire [              2:0] m_axi_arsize,
    output wire [              1:0] m_axi_arburst,
    output wire [              3:0] m_axi_arcache,
    output wire [              2:0] m_axi_arprot,
    output wire                     m_axi_arvalid,
    input  wire                     m_axi_arready,

    // MEMORY READ DATA
    input  wire [  `IZS_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`IZS_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    // CANDIDATE STREAM
    output wire                  m_axis_cand_tvalid,
    input  wire                  m_axis_cand_tready,
    output wire [`IZS_REC_W-1:0] m_axis_cand_tdata,
    output wire                  m_axis_cand_tlast,

    // REGISTERS
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    input  wire [ 2:0] s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,

    output wire irq
);

  // UNIT WIRES
  wire cfg_running;
  wire [`IZS_BEAM_CNT_W-1:0] cfg_beams;
  wire [`IZS_PASSES-1:0] cfg_pass_en;
  wire [`IZS_SNR_W-1:0] cfg_snr_thr;
  wire cfg_zdm_en;
  wire [7:0] cfg_zdm_level;
  wire [`IZS_PASSES-1:1] cfg_dec_sum;
  wire [`IZS_ADDR_W-1:0] cfg_mem_base;
  wire cfg_stop_req;
  wire cfg_run_req;
  wire cfg_activate;
  wire cfg_chg_remap;
  wire cfg_chg_zdm;
  wire [MAX_BEAMS-1:0] cfg_chg_mask;
  wire [`IZS_PASSES-1:1] cfg_chg_dec;
  wire [`IZS_BEAM_CNT_W-1:0] cfg_beams_old;
  wire [`IZS_PASSES-1:0] cfg_pass_en_old;
  wire ing_boundary;
  wire remap_rd_en;
  wire [5:0] remap_rd_addr;
  wire [`IZS_CHAN_PER_BEAT*`IZS_ROW_W-1:0] remap_rd_data;
  wire mask_rd_en;
  wire [`IZS_BEAM_W-1:0] mask_rd_beam;
  wire [5:0] mask_rd_addr;
  wire [`IZS_CHAN_PER_BEAT-1:0] mask_rd_data;
  wire ev_dropped;
  wire ev_short;
  wire ev_long;
  wire ev_bad_beam;
  wire ev_missing;
  wire ev_shed;
  wire ev_rd_err;
  wire ev_wr_err;
  wire ev_cand;
  wire ev_storm;
  wire ev_job_done;
  wire busy_tree1;
  wire busy_tree2;
  wire busy_back;
  wire ev_stopped;
  wire st_drained;
  wire st_stopping;
  wire [`IZS_SAMPLE_W-1:0] ing_frame;
  wire ing_valid;
  wire ing_ready;
  wire [`IZS_BEAM_W-1:0] ing_beam;
  wire [`IZS_SAMPLE_W-1:0] ing_sample;
  wire [6:0] ing_beat;
  wire ing_last;
  wire [`IZS_ROWS_PER_BEAT*`IZS_ROW_W-1:0] ing_rows;
  wire [`IZS_ROWS_PER_BEAT-1:0] ing_live;
  wire [`IZS_PASSES-1:0] ing_start;
  wire [`IZS_PASSES-1:0] ing_start_cfg;
  wire ing_close;
  wire [`IZS_PASSES-1:0] ing_close_pass;
  wire [`IZS_SNR_W-1:0] ing_snr_thr;
  wire [`IZS_PASSES-1:0] ing_pass_en;
  wire [`IZS_PASSES-1:1] ing_dec_sum;
  wire [`IZS_LIVE_W-1:0] ing_live_count;
  wire scr_valid;
  wire scr_ready;
  wire [`IZS_BEAM_W-1:0] scr_beam;
  wire [`IZS_PASS_W-1:0] scr_pass;
  wire [`IZS_BLK_W-1:0] scr_blk;
  wire [`IZS_POS_W-1:0] scr_pos;
  wire [6:0] scr_beat;
  wire scr_last;
  wire [79:0] scr_rows;
  wire [7:0] scr_live;
  wire scr_start;
  wire scr_start_cfg;
  wire scr_close;
  wire scr_close_any;
  wire [`IZS_SNR_W-1:0] scr_snr_thr;
  wire [`IZS_LIVE_W-1:0] scr_live_count;
  wire t1_valid;
  wire t1_ready;
  wire [`IZS_BEAM_W-1:0] t1_beam;
  wire [`IZS_PASS_W-1:0] t1_pass;
  wire [`IZS_BLK_W-1:0] t1_blk;
  wire [`IZS_POS_W-1:0] t1_pos;
  wire [4:0] t1_trial;
  wire t1_half;
  wire [255:0] t1_data;
  wire t1_last;
  wire t1_start;
  wire t1_start_cfg;
  wire t1_close;
  wire t1_close_any;
  wire [`IZS_SNR_W-1:0] t1_snr_thr;
  wire [`IZS_LIVE_W-1:0] t1_live_count;
  wire wb_valid;
  wire wb_ready;
  wire wb_kind;
  wire [`IZS_BEAM_W-1:0] wb_beam;
  wire [`IZS_PASS_W-1:0] wb_pass;
  wire [`IZS_BLK_W-1:0] wb_blk;
  wire wb_start_valid;
  wire [`IZS_POS_W-1:0] wb_start_pos;
  wire wb_start_cfg;
  wire [`IZS_POS_W-1:0] wb_end_pos;
  wire [`IZS_LIVE_W-1:0] wb_live_count;
  wire wb_any_live;
  wire wb_wr_err;
  wire [`IZS_SNR_W-1:0] wb_snr_thr;
  wire cw_valid;
  wire cw_ready;
  wire [`IZS_ADDR_W-1:0] cw_addr;
  wire [2:0] cw_beat;
  wire [`IZS_AXI_DATA_W-1:0] cw_data;
  wire cw_last;
  wire cwerr_valid;
  wire [`IZS_BEAM_W-1:0] cwerr_beam;
  wire [`IZS_PASS_W-1:0] cwerr_pass;
  wire fence_valid;
  wire [`IZS_TAG_W-1:0] fence_tag;
  wire fence_err;
  wire tc_valid;
  wire tc_ready;
  wire [`IZS_TAG_W-1:0] tc_tag;
  wire [`IZS_BEAM_W-1:0] tc_beam;
  wire [`IZS_PASS_W-1:0] tc_pass;
  wire [`IZS_BLK_W-1:0] tc_blk;
  wire [4:0] tc_tile;
  wire [1:0] tc_slot_prev;
  wire [1:0] tc_slot_cur;
  wire [`IZS_TPOS_W-1:0] tc_vstart;
  wire [`IZS_TPOS_W-1:0] tc_vend;
  wire tc_last_tile;
  wire tc_cold;
  wire rf_valid;
  wire [`IZS_TAG_W-1:0] rf_tag;
  wire rf_last_tile;
  wire jd_valid;
  wire jd_ready;
  wire [`IZS_TAG_W-1:0] jd_tag;
  wire [`IZS_BEAM_W-1:0] jd_beam;
  wire [`IZS_PASS_W-1:0] jd_pass;
  wire [`IZS_BLK_W-1:0] jd_blk;
  wire [`IZS_SNR_W-1:0] jd_snr_thr;
  wire [`IZS_LIVE_W-1:0] jd_live_count;
  wire jd_any_live;
  wire [7:0] jd_flags;
  wire [`IZS_TPOS_W-1:0] jd_vstart;
  wire [`IZS_TPOS_W-1:0] jd_vend;
  wire [4:0] jd_first_tile;
  wire jc_valid;
  wire [`IZS_TAG_W-1:0] jc_tag;
  wire sh_valid;
  wire [`IZS_BEAM_W-1:0] sh_beam;
  wire [`IZS_PASS_W-1:0] sh_pass;
  wire [`IZS_BLK_W-1:0] sh_blk;
  wire kill_valid;
  wire [`IZS_TAG_W-1:0] kill_tag;
  wire [5:0] kill_tiles;
  wire rerr_valid;
  wire [`IZS_TAG_W-1:0] rerr_tag;
  wire f_valid;
  wire [10:0] f_pos;
  wire f_half;
  wire [`IZS_AXI_DATA_W-1:0] f_data;
  wire f_done;
  wire [`IZS_TAG_W-1:0] td_tag;
  wire [4:0] td_tile;
  wire td_last_tile;
  wire td_rd_err;
  wire [`IZS_TPOS_W-1:0] td_vend;
  wire t2_lo_free;
  wire t2_hi_free;
  wire [6:0] t2_hi_limit;
  wire cr_valid;
  wire cr_ready;
  wire [`IZS_TAG_W-1:0] cr_tag;
  wire [4:0] cr_tile;
  wire [4:0] cr_trial;
  wire [2:0] cr_beat;
  wire [`IZS_AXI_DATA_W-1:0] cr_data;
  wire cr_err;
  wire cr_cold;
  wire l2_valid;
  wire l2_ready;
  wire [`IZS_TAG_W-1:0] l2_tag;
  wire [4:0] l2_tile;
  wire [1:0] l2_round;
  wire [`IZS_POS_W-1:0] l2_pos;
  wire l2_first;
  wire l2_last;
  wire [`IZS_LANES*`IZS_L2_W-1:0] l2_data;
  wire l2_rd_err;
  wire l2_last_tile;
  wire dt_jd_valid;
  wire dt_jd_ready;
  wire [`IZS_TAG_W-1:0] dt_jd_tag;
  wire [`IZS_BEAM_W-1:0] dt_jd_beam;
  wire [`IZS_PASS_W-1:0] dt_jd_pass;
  wire [`IZS_BLK_W-1:0] dt_jd_blk;
  wire [`IZS_LIVE_W-1:0] dt_jd_live_count;
  wire dt_jd_any_live;
  wire [7:0] dt_jd_flags;
  wire dt_valid;
  wire dt_ready;
  wire [`IZS_TAG_W-1:0] dt_tag;
  wire [4:0] dt_tile;
  wire [1:0] dt_round;
  wire [`IZS_POS_W-1:0] dt_pos;
  wire dt_first;
  wire dt_last;
  wire dt_last_tile;
  wire dt_job_first;
  wire dt_rd_err;
  wire dt_cold;
  wire [`IZS_SNR_W-1:0] dt_snr_thr;
  wire [`IZS_LANES-1:0] dt_search;
  wire [`IZS_LANES*(`IZS_L2_W+5)-1:0] dt_y;
  wire [`IZS_LANES*(`IZS_L2_W+5)-1:0] dt_sigma;
  wire dt_cr_valid;
  wire dt_cr_ready;
  wire [2:0] dt_cr_lane;
  wire [1:0] dt_cr_beat;
  wire [`IZS_AXI_DATA_W-1:0] dt_cr_data;
  wire dt_cw_valid;
  wire dt_cw_ready;
  wire [`IZS_ADDR_W-1:0] dt_cw_addr;
  wire [2:0] dt_cw_lane;
  wire [1:0] dt_cw_beat;
  wire [`IZS_AXI_DATA_W-1:0] dt_cw_data;
  wire dt_cw_drop;
  wire dt_end_valid;
  wire dt_end_ready;
  wire [`IZS_TAG_W-1:0] dt_end_tag;
  wire bx_jd_valid;
  wire bx_jd_ready;
  wire [`IZS_TAG_W-1:0] bx_jd_tag;
  wire [`IZS_BEAM_W-1:0] bx_jd_beam;
  wire [`IZS_PASS_W-1:0] bx_jd_pass;
  wire [`IZS_BLK_W-1:0] bx_jd_blk;
  wire [`IZS_LIVE_W-1:0] bx_jd_live_count;
  wire bx_jd_any_live;
  wire [7:0] bx_jd_flags;
  wire bx_valid;
  wire bx_ready;
  wire [`IZS_TAG_W-1:0] bx_tag;
  wire [4:0] bx_tile;
  wire [1:0] bx_round;
  wire [`IZS_POS_W-1:0] bx_pos;
  wire bx_first;
  wire bx_last;
  wire bx_last_tile;
  wire bx_job_first;
  wire bx_rd_err;
  wire bx_cold;
  wire [`IZS_LANES-1:0] bx_event;
  wire [`IZS_LANES*4-1:0] bx_width;
  wire [`IZS_LANES*`IZS_SNR_W-1:0] bx_snr;
  wire [(1<<`IZS_TAG_W)-1:0] hk_mask;
  wire [(1<<`IZS_TAG_W)-1:0] cold_mask;
  wire [(1<<`IZS_TAG_W)-1:0] wait_mask;
  wire ing_idle;
  wire scr_idle;
  wire t1_idle;
  wire wd_idle;
  wire rd_idle;
  wire t2_idle;
  wire dt_idle;
  wire bx_idle;
  wire cd_idle;

  // Read errors reach the summary through the tile descriptor, and the units follow RUN and
  // STOP by their requests, so these two status outputs have no reader here.
  wire unused_status = &{1'b0, cfg_running, rerr_valid, rerr_tag};
  wire unused_cwerr = ^{cwerr_valid, cwerr_beam, cwerr_pass};

  izs_regs #(

      // REGISTERS
      .MAX_BEAMS(MAX_BEAMS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .cfg_running(cfg_running),
      .cfg_beams(cfg_beams),
      .cfg_pass_en(cfg_pass_en),
      .cfg_snr_thr(cfg_snr_thr),
      .cfg_zdm_en(cfg_zdm_en),
      .cfg_zdm_level(cfg_zdm_level),
      .cfg_dec_sum(cfg_dec_sum),
      .cfg_mem_base(cfg_mem_base),
      .cfg_stop_req(cfg_stop_req),
      .cfg_run_req(cfg_run_req),
      .cfg_activate(cfg_activate),
      .cfg_chg_remap(cfg_chg_remap),
      .cfg_chg_zdm(cfg_chg_zdm),
      .cfg_chg_mask(cfg_chg_mask),
      .cfg_chg_dec(cfg_chg_dec),
      .cfg_beams_old(cfg_beams_old),
      .cfg_pass_en_old(cfg_pass_en_old),
      .ing_boundary(ing_boundary),
      .remap_rd_en(remap_rd_en),
      .remap_rd_addr(remap_rd_addr),
      .remap_rd_data(remap_rd_data),
      .mask_rd_en(mask_rd_en),
      .mask_rd_beam(mask_rd_beam),
      .mask_rd_addr(mask_rd_addr),
      .mask_rd_data(mask_rd_data),
      .ev_dropped(ev_dropped),
      .ev_short(ev_short),
      .ev_long(ev_long),
      .ev_bad_beam(ev_bad_beam),
      .ev_missing(ev_missing),
      .ev_shed(ev_shed),
      .ev_rd_err(ev_rd_err),
      .ev_wr_err(ev_wr_err),
      .ev_cand(ev_cand),
      .ev_storm(ev_storm),
      .ev_job_done(ev_job_done),
      .busy_tree1(busy_tree1),
      .busy_tree2(busy_tree2),
      .busy_back(busy_back),
      .ev_stopped(ev_stopped),
      .st_drained(st_drained),
      .st_stopping(st_stopping),
      .ing_frame(ing_frame),
      .irq(irq)
  );

  izs_ingest #(

      // FRONT END
      .MAX_BEAMS(MAX_BEAMS)
  ) u_ingest (
      .clk(clk),
      .rst_n(rst_n),
      .s_axis_spec_tvalid(s_axis_spec_tvalid),
      .s_axis_spec_tready(s_axis_spec_tready),
      .s_axis_spec_tdata(s_axis_spec_tdata),
      .s_axis_spec_tuser(s_axis_spec_tuser),
      .s_axis_spec_tlast(s_axis_spec_tlast),
      .cfg_beams(cfg_beams),
      .cfg_pass_en(cfg_pass_en),
      .cfg_snr_thr(cfg_snr_thr),
      .cfg_zdm_en(cfg_zdm_en),
      .cfg_zdm_level(cfg_zdm_level),
      .cfg_dec_sum(cfg_dec_sum),
      .cfg_stop_req(cfg_stop_req),
      .cfg_run_req(cfg_run_req),
      .cfg_activate(cfg_activate),
      .cfg_chg_remap(cfg_chg_remap),
      .cfg_chg_zdm(cfg_chg_zdm),
      .cfg_chg_mask(cfg_chg_mask),
      .cfg_chg_dec(cfg_chg_dec),
      .cfg_beams_old(cfg_beams_old),
      .cfg_pass_en_old(cfg_pass_en_old),
      .ing_boundary(ing_boundary),
      .remap_rd_en(remap_rd_en),
      .remap_rd_addr(remap_rd_addr),
      .remap_rd_data(remap_rd_data),
      .mask_rd_en(mask_rd_en),
      .mask_rd_beam(mask_rd_beam),
      .mask_rd_addr(mask_rd_addr),
      .mask_rd_data(mask_rd_data),
      .ev_dropped(ev_dropped),
      .ev_short(ev_short),
      .ev_long(ev_long),
      .ev_bad_beam(ev_bad_beam),
      .ev_missing(ev_missing),
      .ing_frame(ing_frame),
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
      .ing_idle(ing_idle)
  );

  izs_scrunch #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_scrunch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_run_req(cfg_run_req),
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
      .scr_idle(scr_idle)
  );

  izs_tree1 #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_tree1 (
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
      .busy_tree1(busy_tree1),
      .t1_idle(t1_idle)
  );

  izs_wdma #(

      // MEMORY PATH
      .MAX_BEAMS(MAX_BEAMS)
  ) u_wdma (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mem_base(cfg_mem_base),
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
      .wb_valid(wb_valid),
      .wb_ready(wb_ready),
      .wb_kind(wb_kind),
      .wb_beam(wb_beam),
      .wb_pass(wb_pass),
      .wb_blk(wb_blk),
      .wb_start_valid(wb_start_valid),
      .wb_start_pos(wb_start_pos),
      .wb_start_cfg(wb_start_cfg),
      .wb_end_pos(wb_end_pos),
      .wb_live_count(wb_live_count),
      .wb_any_live(wb_any_live),
      .wb_wr_err(wb_wr_err),
      .wb_snr_thr(wb_snr_thr),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_addr(cw_addr),
      .cw_beat(cw_beat),
      .cw_data(cw_data),
      .cw_last(cw_last),
      .cwerr_valid(cwerr_valid),
      .cwerr_beam(cwerr_beam),
      .cwerr_pass(cwerr_pass),
      .job_end_valid(dt_end_valid),
      .job_end_ready(dt_end_ready),
      .job_end_tag(dt_end_tag),
      .fence_valid(fence_valid),
      .fence_tag(fence_tag),
      .fence_err(fence_err),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .ev_wr_err(ev_wr_err),
      .wd_idle(wd_idle)
  );

  izs_sched #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_stop_req(cfg_stop_req),
      .ing_boundary(ing_boundary),
      .st_drained(st_drained),
      .st_stopping(st_stopping),
      .ev_stopped(ev_stopped),
      .ev_shed(ev_shed),
      .wb_valid(wb_valid),
      .wb_ready(wb_ready),
      .wb_kind(wb_kind),
      .wb_beam(wb_beam),
      .wb_pass(wb_pass),
      .wb_blk(wb_blk),
      .wb_start_valid(wb_start_valid),
      .wb_start_pos(wb_start_pos),
      .wb_start_cfg(wb_start_cfg),
      .wb_end_pos(wb_end_pos),
      .wb_live_count(wb_live_count),
      .wb_any_live(wb_any_live),
      .wb_wr_err(wb_wr_err),
      .wb_snr_thr(wb_snr_thr),
      .fence_valid(fence_valid),
      .fence_tag(fence_tag),
      .fence_err(fence_err),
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
      .rf_valid(rf_valid),
      .rf_tag(rf_tag),
      .rf_last_tile(rf_last_tile),
      .jd_valid(jd_valid),
      .jd_ready(jd_ready),
      .jd_tag(jd_tag),
      .jd_beam(jd_beam),
      .jd_pass(jd_pass),
      .jd_blk(jd_blk),
      .jd_snr_thr(jd_snr_thr),
      .jd_live_count(jd_live_count),
      .jd_any_live(jd_any_live),
      .jd_flags(jd_flags),
      .jd_vstart(jd_vstart),
      .jd_vend(jd_vend),
      .jd_first_tile(jd_first_tile),
      .jc_valid(jc_valid),
      .jc_tag(jc_tag),
      .sh_valid(sh_valid),
      .sh_beam(sh_beam),
      .sh_pass(sh_pass),
      .sh_blk(sh_blk),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_tiles(kill_tiles),
      .hk_mask(hk_mask),
      .cold_mask(cold_mask),
      .wait_mask(wait_mask),
      .ing_idle(ing_idle),
      .scr_idle(scr_idle),
      .t1_idle(t1_idle),
      .wd_idle(wd_idle),
      .rd_idle(rd_idle),
      .t2_idle(t2_idle),
      .dt_idle(dt_idle),
      .bx_idle(bx_idle),
      .cd_idle(cd_idle)
  );

  izs_rdma #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_rdma (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mem_base(cfg_mem_base),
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
      .hk_mask(hk_mask),
      .cold_mask(cold_mask),
      .wait_mask(wait_mask),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .rf_valid(rf_valid),
      .rf_tag(rf_tag),
      .rf_last_tile(rf_last_tile),
      .rerr_valid(rerr_valid),
      .rerr_tag(rerr_tag),
      .f_valid(f_valid),
      .f_pos(f_pos),
      .f_half(f_half),
      .f_data(f_data),
      .f_done(f_done),
      .td_tag(td_tag),
      .td_tile(td_tile),
      .td_last_tile(td_last_tile),
      .td_rd_err(td_rd_err),
      .td_vend(td_vend),
      .t2_lo_free(t2_lo_free),
      .t2_hi_free(t2_hi_free),
      .t2_hi_limit(t2_hi_limit),
      .cr_valid(cr_valid),
      .cr_ready(cr_ready),
      .cr_tag(cr_tag),
      .cr_tile(cr_tile),
      .cr_trial(cr_trial),
      .cr_beat(cr_beat),
      .cr_data(cr_data),
      .cr_err(cr_err),
      .cr_cold(cr_cold),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .ev_rd_err(ev_rd_err),
      .rd_idle(rd_idle)
  );

  izs_tree2 #(

      // LEVEL 2 AND SEARCH
      .MAX_BEAMS(MAX_BEAMS)
  ) u_tree2 (
      .clk(clk),
      .rst_n(rst_n),
      .f_valid(f_valid),
      .f_pos(f_pos),
      .f_half(f_half),
      .f_data(f_data),
      .f_done(f_done),
      .td_tag(td_tag),
      .td_tile(td_tile),
      .td_last_tile(td_last_tile),
      .td_rd_err(td_rd_err),
      .td_vend(td_vend),
      .t2_lo_free(t2_lo_free),
      .t2_hi_free(t2_hi_free),
      .t2_hi_limit(t2_hi_limit),
      .l2_valid(l2_valid),
      .l2_ready(l2_ready),
      .l2_tag(l2_tag),
      .l2_tile(l2_tile),
      .l2_round(l2_round),
      .l2_pos(l2_pos),
      .l2_first(l2_first),
      .l2_last(l2_last),
      .l2_data(l2_data),
      .l2_rd_err(l2_rd_err),
      .l2_last_tile(l2_last_tile),
      .busy_tree2(busy_tree2),
      .t2_idle(t2_idle)
  );

  izs_detrend #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_detrend (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_mem_base(cfg_mem_base),
      .jd_valid(jd_valid),
      .jd_ready(jd_ready),
      .jd_tag(jd_tag),
      .jd_beam(jd_beam),
      .jd_pass(jd_pass),
      .jd_blk(jd_blk),
      .jd_snr_thr(jd_snr_thr),
      .jd_live_count(jd_live_count),
      .jd_any_live(jd_any_live),
      .jd_flags(jd_flags),
      .jd_vstart(jd_vstart),
      .jd_vend(jd_vend),
      .jd_first_tile(jd_first_tile),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_tiles(kill_tiles),
      .cr_valid(cr_valid),
      .cr_ready(cr_ready),
      .cr_tag(cr_tag),
      .cr_tile(cr_tile),
      .cr_trial(cr_trial),
      .cr_beat(cr_beat),
      .cr_data(cr_data),
      .cr_err(cr_err),
      .cr_cold(cr_cold),
      .l2_valid(l2_valid),
      .l2_ready(l2_ready),
      .l2_tag(l2_tag),
      .l2_tile(l2_tile),
      .l2_round(l2_round),
      .l2_pos(l2_pos),
      .l2_first(l2_first),
      .l2_last(l2_last),
      .l2_data(l2_data),
      .l2_rd_err(l2_rd_err),
      .l2_last_tile(l2_last_tile),
      .dt_jd_valid(dt_jd_valid),
      .dt_jd_ready(dt_jd_ready),
      .dt_jd_tag(dt_jd_tag),
      .dt_jd_beam(dt_jd_beam),
      .dt_jd_pass(dt_jd_pass),
      .dt_jd_blk(dt_jd_blk),
      .dt_jd_live_count(dt_jd_live_count),
      .dt_jd_any_live(dt_jd_any_live),
      .dt_jd_flags(dt_jd_flags),
      .dt_valid(dt_valid),
      .dt_ready(dt_ready),
      .dt_tag(dt_tag),
      .dt_tile(dt_tile),
      .dt_round(dt_round),
      .dt_pos(dt_pos),
      .dt_first(dt_first),
      .dt_last(dt_last),
      .dt_last_tile(dt_last_tile),
      .dt_job_first(dt_job_first),
      .dt_rd_err(dt_rd_err),
      .dt_cold(dt_cold),
      .dt_snr_thr(dt_snr_thr),
      .dt_search(dt_search),
      .dt_y(dt_y),
      .dt_sigma(dt_sigma),
      .dt_cr_valid(dt_cr_valid),
      .dt_cr_ready(dt_cr_ready),
      .dt_cr_lane(dt_cr_lane),
      .dt_cr_beat(dt_cr_beat),
      .dt_cr_data(dt_cr_data),
      .dt_cw_valid(dt_cw_valid),
      .dt_cw_ready(dt_cw_ready),
      .dt_cw_addr(dt_cw_addr),
      .dt_cw_lane(dt_cw_lane),
      .dt_cw_beat(dt_cw_beat),
      .dt_cw_data(dt_cw_data),
      .dt_cw_drop(dt_cw_drop),
      .dt_end_valid(dt_end_valid),
      .dt_end_ready(dt_end_ready),
      .dt_end_tag(dt_end_tag),
      .busy_back(busy_back),
      .dt_idle(dt_idle)
  );

  izs_boxcar #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_boxcar (
      .clk(clk),
      .rst_n(rst_n),
      .dt_jd_valid(dt_jd_valid),
      .dt_jd_ready(dt_jd_ready),
      .dt_jd_tag(dt_jd_tag),
      .dt_jd_beam(dt_jd_beam),
      .dt_jd_pass(dt_jd_pass),
      .dt_jd_blk(dt_jd_blk),
      .dt_jd_live_count(dt_jd_live_count),
      .dt_jd_any_live(dt_jd_any_live),
      .dt_jd_flags(dt_jd_flags),
      .dt_valid(dt_valid),
      .dt_ready(dt_ready),
      .dt_tag(dt_tag),
      .dt_tile(dt_tile),
      .dt_round(dt_round),
      .dt_pos(dt_pos),
      .dt_first(dt_first),
      .dt_last(dt_last),
      .dt_last_tile(dt_last_tile),
      .dt_job_first(dt_job_first),
      .dt_rd_err(dt_rd_err),
      .dt_cold(dt_cold),
      .dt_snr_thr(dt_snr_thr),
      .dt_search(dt_search),
      .dt_y(dt_y),
      .dt_sigma(dt_sigma),
      .dt_cr_valid(dt_cr_valid),
      .dt_cr_ready(dt_cr_ready),
      .dt_cr_lane(dt_cr_lane),
      .dt_cr_beat(dt_cr_beat),
      .dt_cr_data(dt_cr_data),
      .dt_cw_valid(dt_cw_valid),
      .dt_cw_ready(dt_cw_ready),
      .dt_cw_addr(dt_cw_addr),
      .dt_cw_lane(dt_cw_lane),
      .dt_cw_beat(dt_cw_beat),
      .dt_cw_data(dt_cw_data),
      .dt_cw_drop(dt_cw_drop),
      .cw_valid(cw_valid),
      .cw_ready(cw_ready),
      .cw_addr(cw_addr),
      .cw_beat(cw_beat),
      .cw_data(cw_data),
      .cw_last(cw_last),
      .bx_jd_valid(bx_jd_valid),
      .bx_jd_ready(bx_jd_ready),
      .bx_jd_tag(bx_jd_tag),
      .bx_jd_beam(bx_jd_beam),
      .bx_jd_pass(bx_jd_pass),
      .bx_jd_blk(bx_jd_blk),
      .bx_jd_live_count(bx_jd_live_count),
      .bx_jd_any_live(bx_jd_any_live),
      .bx_jd_flags(bx_jd_flags),
      .bx_valid(bx_valid),
      .bx_ready(bx_ready),
      .bx_tag(bx_tag),
      .bx_tile(bx_tile),
      .bx_round(bx_round),
      .bx_pos(bx_pos),
      .bx_first(bx_first),
      .bx_last(bx_last),
      .bx_last_tile(bx_last_tile),
      .bx_job_first(bx_job_first),
      .bx_rd_err(bx_rd_err),
      .bx_cold(bx_cold),
      .bx_event(bx_event),
      .bx_width(bx_width),
      .bx_snr(bx_snr),
      .bx_idle(bx_idle)
  );

  izs_cand #(
      .MAX_BEAMS(MAX_BEAMS)
  ) u_cand (
      .clk(clk),
      .rst_n(rst_n),
      .bx_jd_valid(bx_jd_valid),
      .bx_jd_ready(bx_jd_ready),
      .bx_jd_tag(bx_jd_tag),
      .bx_jd_beam(bx_jd_beam),
      .bx_jd_pass(bx_jd_pass),
      .bx_jd_blk(bx_jd_blk),
      .bx_jd_live_count(bx_jd_live_count),
      .bx_jd_any_live(bx_jd_any_live),
      .bx_jd_flags(bx_jd_flags),
      .bx_valid(bx_valid),
      .bx_ready(bx_ready),
      .bx_tag(bx_tag),
      .bx_tile(bx_tile),
      .bx_round(bx_round),
      .bx_pos(bx_pos),
      .bx_first(bx_first),
      .bx_last(bx_last),
      .bx_last_tile(bx_last_tile),
      .bx_job_first(bx_job_first),
      .bx_rd_err(bx_rd_err),
      .bx_cold(bx_cold),
      .bx_event(bx_event),
      .bx_width(bx_width),
      .bx_snr(bx_snr),
      .kill_valid(kill_valid),
      .kill_tag(kill_tag),
      .kill_tiles(kill_tiles),
      .sh_valid(sh_valid),
      .sh_beam(sh_beam),
      .sh_pass(sh_pass),
      .sh_blk(sh_blk),
      .jc_valid(jc_valid),
      .jc_tag(jc_tag),
      .m_axis_cand_tvalid(m_axis_cand_tvalid),
      .m_axis_cand_tready(m_axis_cand_tready),
      .m_axis_cand_tdata(m_axis_cand_tdata),
      .m_axis_cand_tlast(m_axis_cand_tlast),
      .ev_cand(ev_cand),
      .ev_storm(ev_storm),
      .ev_job_done(ev_job_done),
      .cd_idle(cd_idle)
  );

endmodule
