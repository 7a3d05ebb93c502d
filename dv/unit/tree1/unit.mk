TESTS += tree1_basic tree1_random
QUICK_TESTS += tree1_basic
$(eval $(call sim_test,tree1_basic,dv/unit/tree1/files.f,tb_tree1,+ITEMS=160))
$(eval $(call sim_test,tree1_random,dv/unit/tree1/files.f,tb_tree1,+ITEMS=900 +GAP=25 +STALL=40))
