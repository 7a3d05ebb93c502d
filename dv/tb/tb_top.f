-f rtl/izs_top.f
+incdir+dv/tb
dv/model/izs_model_pkg.sv
dv/tb/izs_tb_if.sv
dv/tb/izs_tb_watch_pkg.sv
dv/tb/izs_tb_watch.sv
dv/tb/izs_tb_pkg.sv
dv/tb/izs_tb_probe.sv
dv/tb/izs_tb_ingest_probe.sv
dv/tb/izs_invariants.sv
dv/tb/tb_top.sv
