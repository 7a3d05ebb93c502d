TESTS += sched_flow sched_hard sched_soft sched_reset sched_amend
QUICK_TESTS += sched_flow
$(eval $(call sim_test,sched_flow,dv/unit/sched/files.f,tb_sched,+SCENARIO=flow))
$(eval $(call sim_test,sched_hard,dv/unit/sched/files.f,tb_sched,+SCENARIO=hard))
$(eval $(call sim_test,sched_soft,dv/unit/sched/files.f,tb_sched,+SCENARIO=soft))
$(eval $(call sim_test,sched_reset,dv/unit/sched/files.f,tb_sched,+SCENARIO=reset))
$(eval $(call sim_test,sched_amend,dv/unit/sched/files.f,tb_sched,+SCENARIO=amend))
