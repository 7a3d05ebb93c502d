-f dv/unit/rdma/files.f
dv/checkers/izs_rdma_formal_chk.sv
