TESTS += back back_storm back_flat back_kill_shed back_widths
QUICK_TESTS += back
$(eval $(call sim_test,back,dv/unit/back/files.f,tb_back,+MODE=0))
$(eval $(call sim_test,back_storm,dv/unit/back/files.f,tb_back,+MODE=1))
$(eval $(call sim_test,back_flat,dv/unit/back/files.f,tb_back,+MODE=2))
$(eval $(call sim_test,back_kill_shed,dv/unit/back/files.f,tb_back,+MODE=3))
$(eval $(call sim_test,back_widths,dv/unit/back/files.f,tb_back,+MODE=4))
