TESTS += regs_basic regs_tables
QUICK_TESTS += regs_basic
REGS_F := dv/unit/regs/files.f
REGS_STATE := $(call sim_random_state,izs_regs)
$(eval $(call sim_test,regs_basic,$(REGS_F),tb_regs,$(REGS_STATE) +MODE=basic))
$(eval $(call sim_test,regs_tables,$(REGS_F),tb_regs,$(REGS_STATE) +MODE=tables))
