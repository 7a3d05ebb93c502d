TESTS += common_fifo common_fifo_ram common_skid common_ram_sp common_div common_median5
QUICK_TESTS += common_fifo common_fifo_ram common_skid common_ram_sp common_div common_median5

COMMON_STATE := $(call sim_random_state,izs_fifo izs_fifo_ram izs_skid izs_div izs_median5)

$(eval $(call sim_test,common_fifo,dv/unit/common/files_fifo.f,tb_izs_fifo,$(COMMON_STATE)))
$(eval $(call sim_test,common_fifo_ram,dv/unit/common/files_fifo.f,tb_izs_fifo_ram,$(COMMON_STATE)))
$(eval $(call sim_test,common_skid,dv/unit/common/files_fifo.f,tb_izs_skid,$(COMMON_STATE)))
$(eval $(call sim_test,common_ram_sp,dv/unit/common/files_ram_sp.f,tb_izs_ram_sp,))
$(eval $(call sim_test,common_div,dv/unit/common/files_div.f,tb_izs_div,$(COMMON_STATE)))
$(eval $(call sim_test,common_median5,dv/unit/common/files_median5.f,tb_izs_median5,$(COMMON_STATE)))
