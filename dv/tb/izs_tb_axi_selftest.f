+incdir+rtl
+incdir+dv/tb
dv/model/izs_model_pkg.sv
dv/tb/izs_tb_if.sv
dv/tb/izs_tb_watch_pkg.sv
dv/tb/izs_tb_pkg.sv
dv/tb/izs_tb_axi_selftest.sv
