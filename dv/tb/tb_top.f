-f rtl/izs_top.f
+incdir+dv/tb
dv/tb/izs_check_pkg.sv
dv/checkers/izs_common_chk.sv
dv/checkers/izs_ingest_chk.sv
dv/checkers/izs_regs_chk.sv
dv/checkers/izs_scrunch_chk.sv
dv/checkers/izs_tree1_chk.sv
dv/checkers/izs_wdma_chk.sv
dv/checkers/izs_sched_chk.sv
dv/checkers/izs_rdma_chk.sv
dv/checkers/izs_tree2_chk.sv
dv/checkers/izs_detrend_chk.sv
dv/checkers/izs_boxcar_chk.sv
dv/checkers/izs_cand_chk.sv
dv/model/izs_model_pkg.sv
dv/tb/izs_tb_if.sv
dv/tb/izs_tb_watch_pkg.sv
dv/tb/izs_tb_watch.sv
dv/tb/izs_tb_pkg.sv
dv/tb/izs_tb_probe.sv
dv/tb/izs_tb_ingest_probe.sv
dv/tb/izs_invariants.sv
dv/tb/tb_top.sv
