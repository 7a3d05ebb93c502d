TESTS += rdma_basic rdma_random rdma_reset
QUICK_TESTS += rdma_basic
$(eval $(call sim_test,rdma_basic,dv/unit/rdma/files.f,tb_rdma,))
$(eval $(call sim_test,rdma_random,dv/unit/rdma/files.f,tb_rdma,+RANDOM))
$(eval $(call sim_test,rdma_reset,dv/unit/rdma/files.f,tb_rdma,+RANDOM +RESET))
TESTS += rdma_xstart
$(eval $(call sim_test,rdma_xstart,dv/unit/rdma/files.f,tb_rdma,+RANDOM +XIDLE))
