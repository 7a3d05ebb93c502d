# TOP-LEVEL TESTS
# The engine starts from register values drawn from the seed.
TOP_START = $(call sim_random_state,izs_top)

TESTS += top_model_selftest top_axi_mem_selftest top_pass0 top_beams top_wideband top_masked top_reset top_slverr top_decimated \
  top_framing top_storm top_reconfig top_linerate top_stall top_lost_end top_sum_fullscale \
  top_pending_write top_cfg_change top_counters top_edge256 \
  top_meet_stop top_stop_edge top_commit_edge top_spike top_mem_errors top_shed_queued top_shed_fill top_kill_cold top_kill_drain
TESTS += top_desc_loss top_stop_frame top_stop_shed top_stop_held top_kill_half top_zdm
TESTS += top_stop_open top_drop_stray
QUICK_TESTS += top_model_selftest top_axi_mem_selftest top_pass0 top_beams

$(eval $(call sim_test,top_model_selftest,dv/model/izs_model_selftest.f,izs_model_selftest,))
$(eval $(call sim_test,top_axi_mem_selftest,dv/tb/izs_tb_axi_selftest.f,izs_tb_axi_selftest,))
$(eval $(call sim_test,top_pass0,$(TB_F),tb_top,+TEST=pass0 $(TOP_START)))
$(eval $(call sim_test,top_beams,$(TB_F),tb_top,+TEST=beams $(TOP_START)))
$(eval $(call sim_test,top_wideband,$(TB_F),tb_top,+TEST=wideband $(TOP_START)))
$(eval $(call sim_test,top_masked,$(TB_F),tb_top,+TEST=masked $(TOP_START)))
$(eval $(call sim_test,top_reset,$(TB_F),tb_top,+TEST=reset $(TOP_START)))
$(eval $(call sim_test,top_slverr,$(TB_F),tb_top,+TEST=slverr $(TOP_START)))
$(eval $(call sim_test,top_decimated,$(TB_F),tb_top,+TEST=decimated $(TOP_START)))
$(eval $(call sim_test,top_zdm,$(TB_F),tb_top,+TEST=zdm $(TOP_START)))
$(eval $(call sim_test,top_framing,$(TB_F),tb_top,+TEST=framing $(TOP_START)))
$(eval $(call sim_test,top_storm,$(TB_F),tb_top,+TEST=storm $(TOP_START)))
$(eval $(call sim_test,top_reconfig,$(TB_F),tb_top,+TEST=reconfig $(TOP_START)))
$(eval $(call sim_test,top_linerate,$(TB_F),tb_top,+TEST=linerate $(TOP_START)))
$(eval $(call sim_test,top_stall,$(TB_F),tb_top,+TEST=stall $(TOP_START)))
$(eval $(call sim_test,top_lost_end,$(TB_F),tb_top,+TEST=lost_end $(TOP_START)))
$(eval $(call sim_test,top_sum_fullscale,$(TB_F),tb_top,+TEST=sum_fullscale $(TOP_START)))
$(eval $(call sim_test,top_pending_write,$(TB_F),tb_top,+TEST=pending_write $(TOP_START)))
$(eval $(call sim_test,top_cfg_change,$(TB_F),tb_top,+TEST=cfg_change $(TOP_START)))
$(eval $(call sim_test,top_counters,$(TB_F),tb_top,+TEST=counters $(TOP_START)))
$(eval $(call sim_test,top_edge256,$(TB_F),tb_top,+TEST=edge256 $(TOP_START)))
$(eval $(call sim_test,top_desc_loss,$(TB_F),tb_top,+TEST=desc_loss $(TOP_START)))
$(eval $(call sim_test,top_stop_frame,$(TB_F),tb_top,+TEST=stop_frame $(TOP_START)))
$(eval $(call sim_test,top_stop_shed,$(TB_F),tb_top,+TEST=stop_shed $(TOP_START)))
$(eval $(call sim_test,top_stop_held,$(TB_F),tb_top,+TEST=stop_held $(TOP_START)))
$(eval $(call sim_test,top_kill_half,$(TB_F),tb_top,+TEST=kill_half $(TOP_START)))
$(eval $(call sim_test,top_meet_stop,$(TB_F),tb_top,+TEST=meet_stop $(TOP_START)))
$(eval $(call sim_test,top_stop_edge,$(TB_F),tb_top,+TEST=stop_edge $(TOP_START)))
$(eval $(call sim_test,top_commit_edge,$(TB_F),tb_top,+TEST=commit_edge $(TOP_START)))
$(eval $(call sim_test,top_spike,$(TB_F),tb_top,+TEST=spike $(TOP_START)))
$(eval $(call sim_test,top_mem_errors,$(TB_F),tb_top,+TEST=mem_errors $(TOP_START)))
$(eval $(call sim_test,top_shed_queued,$(TB_F),tb_top,+TEST=shed_queued $(TOP_START)))
$(eval $(call sim_test,top_shed_fill,$(TB_F),tb_top,+TEST=shed_fill $(TOP_START)))
$(eval $(call sim_test,top_kill_cold,$(TB_F),tb_top,+TEST=kill_cold $(TOP_START)))
$(eval $(call sim_test,top_kill_drain,$(TB_F),tb_top,+TEST=kill_drain $(TOP_START)))
$(eval $(call sim_test,top_stop_open,$(TB_F),tb_top,+TEST=stop_open $(TOP_START)))
$(eval $(call sim_test,top_drop_stray,$(TB_F),tb_top,+TEST=drop_stray $(TOP_START)))

# Write responses held across a reopen, and a carry write error after the next job started
TESTS += top_bresp_hold top_carry_err_late
$(eval $(call sim_test,top_bresp_hold,$(TB_F),tb_top,+TEST=bresp_hold $(TOP_START)))
$(eval $(call sim_test,top_carry_err_late,$(TB_F),tb_top,+TEST=carry_err_late $(TOP_START)))

# Runs of dropped slots, a block reopened inside itself and a COMMIT before frame 0
TESTS += top_drop_stop top_drop_beams top_reopen top_commit_frame0
$(eval $(call sim_test,top_drop_stop,$(TB_F),tb_top,+TEST=drop_stop $(TOP_START)))
$(eval $(call sim_test,top_drop_beams,$(TB_F),tb_top,+TEST=drop_beams $(TOP_START)))
$(eval $(call sim_test,top_reopen,$(TB_F),tb_top,+TEST=reopen $(TOP_START)))
$(eval $(call sim_test,top_commit_frame0,$(TB_F),tb_top,+TEST=commit_frame0 $(TOP_START)))
# Carry write responses held across job changes, with carry write errors
TESTS += top_carry_hold
$(eval $(call sim_test,top_carry_hold,$(TB_F),tb_top,+TEST=carry_hold $(TOP_START)))
# STOP drain after a backlog held at the output
TESTS += top_drain_backlog
$(eval $(call sim_test,top_drain_backlog,$(TB_F),tb_top,+TEST=drain_backlog $(TOP_START)))

# Live rows by trial under mask and remap changes, and beams with every channel masked
TESTS += top_rows_mask top_rows_remap top_rows_dead
$(eval $(call sim_test,top_rows_mask,$(TB_F),tb_top,+TEST=rows_mask $(TOP_START)))
$(eval $(call sim_test,top_rows_remap,$(TB_F),tb_top,+TEST=rows_remap $(TOP_START)))
$(eval $(call sim_test,top_rows_dead,$(TB_F),tb_top,+TEST=rows_dead $(TOP_START)))

# Passes 4 and 5: a pass-5 job from a first run closed early to a full block, a width-256 pulse on
# a pass-5 block edge, PASS_EN and DEC_SUM changes, a pass-5 shed, the first pass-5 block of an
# added beam, STOP with six passes open, STOP before a pending configuration sample, and a sweep
# that ends on a straddling sample
TESTS += top_pass5_job top_pass5_edge top_pass45_change top_pass5_shed top_pass5_add top_stop_six
TESTS += top_stop_pending top_straddle_sweep
$(eval $(call sim_test,top_pass5_job,$(TB_F),tb_top,+TEST=pass5_job $(TOP_START)))
$(eval $(call sim_test,top_pass5_edge,$(TB_F),tb_top,+TEST=pass5_edge $(TOP_START)))
$(eval $(call sim_test,top_pass45_change,$(TB_F),tb_top,+TEST=pass45_change $(TOP_START)))
$(eval $(call sim_test,top_pass5_shed,$(TB_F),tb_top,+TEST=pass5_shed $(TOP_START)))
$(eval $(call sim_test,top_pass5_add,$(TB_F),tb_top,+TEST=pass5_add $(TOP_START)))
$(eval $(call sim_test,top_stop_six,$(TB_F),tb_top,+TEST=stop_six $(TOP_START)))
$(eval $(call sim_test,top_stop_pending,$(TB_F),tb_top,+TEST=stop_pending $(TOP_START)))
$(eval $(call sim_test,top_straddle_sweep,$(TB_F),tb_top,+TEST=straddle_sweep $(TOP_START)))

# Frames at the edges of their arrival intervals at 64 beams, in pass 0 alone and in all six
# passes. They have a build of their own at MAX_BEAMS 64.
TB64_F := dv/tb/tb_top64.f
TESTS += top_frame_edges top_frame_edges_six
$(eval $(call sim_test,top_frame_edges,$(TB64_F),tb_top,+TEST=frame_edges $(TOP_START)))
$(eval $(call sim_test,top_frame_edges_six,$(TB64_F),tb_top,+TEST=frame_edges_six $(TOP_START)))
