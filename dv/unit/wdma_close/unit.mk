TESTS += wdma_close wdma_close_paced
$(eval $(call sim_test,wdma_close,dv/unit/wdma_close/files.f,tb_wdma_close,))
$(eval $(call sim_test,wdma_close_paced,dv/unit/wdma_close/files.f,tb_wdma_close,+PACED))
