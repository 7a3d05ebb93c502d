TESTS += scrunch_basic scrunch_random scrunch_pass_enable scrunch_reopen
QUICK_TESTS += scrunch_basic scrunch_pass_enable
$(eval $(call sim_test,scrunch_basic,dv/unit/scrunch/files.f,tb_scrunch,+GAP=0 +STALL=0))
$(eval $(call sim_test,scrunch_random,dv/unit/scrunch/files.f,tb_scrunch,+GAP=25 +STALL=40))
$(eval $(call sim_test,scrunch_pass_enable,dv/unit/scrunch/files.f,tb_scrunch,+ENABLE_CASE +GAP=10 +STALL=20))
$(eval $(call sim_test,scrunch_reopen,dv/unit/scrunch/files.f,tb_scrunch,+REOPEN_CASE +GAP=5 +STALL=10))
