TESTS += ingest_rows ingest_framing ingest_drop ingest_boundary ingest_boundary_add ingest_reset ingest_boundary_close \
  ingest_merged_frame ingest_stop_midspectrum ingest_queue_full ingest_run_limit ingest_run_beams ingest_drop_stop \
  ingest_run_boundary ingest_boundary_passes ingest_boundary_dec ingest_two_frames
QUICK_TESTS += ingest_rows ingest_merged_frame ingest_stop_midspectrum ingest_queue_full ingest_drop_stop
INGEST_F := dv/unit/ingest/files.f
INGEST_STATE := $(call sim_random_state,izs_ingest izs_regs)
$(eval $(call sim_test,ingest_rows,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=rows +READY=70))
$(eval $(call sim_test,ingest_framing,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=framing +READY=80 +GAP=10))
$(eval $(call sim_test,ingest_drop,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=drop))
$(eval $(call sim_test,ingest_two_frames,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=two_frames))
$(eval $(call sim_test,ingest_boundary,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=boundary))
$(eval $(call sim_test,ingest_reset,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=reset +READY=60 +GAP=5))
$(eval $(call sim_test,ingest_boundary_add,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=boundary_add))
$(eval $(call sim_test,ingest_boundary_close,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=boundary_close))
$(eval $(call sim_test,ingest_boundary_passes,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=boundary_passes))
$(eval $(call sim_test,ingest_boundary_dec,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=boundary_dec))
$(eval $(call sim_test,ingest_merged_frame,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=merged_frame +GAP=10))
$(eval $(call sim_test,ingest_stop_midspectrum,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=stop_midspectrum +READY=90))
$(eval $(call sim_test,ingest_queue_full,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=queue_full))
$(eval $(call sim_test,ingest_run_limit,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=run_limit +WATCHDOG=20000000))
$(eval $(call sim_test,ingest_run_beams,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=run_beams))
$(eval $(call sim_test,ingest_drop_stop,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=drop_stop))
$(eval $(call sim_test,ingest_run_boundary,$(INGEST_F),tb_ingest,$(INGEST_STATE) +MODE=run_boundary))
