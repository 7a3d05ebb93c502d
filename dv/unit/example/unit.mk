TESTS += example
QUICK_TESTS += example
$(eval $(call sim_test,example,dv/unit/example/files.f,tb_example,))
