TESTS += scrunch_basic scrunch_random
QUICK_TESTS += scrunch_basic
$(eval $(call sim_test,scrunch_basic,dv/unit/scrunch/files.f,tb_scrunch,+GAP=0 +STALL=0))
$(eval $(call sim_test,scrunch_random,dv/unit/scrunch/files.f,tb_scrunch,+GAP=25 +STALL=40))
