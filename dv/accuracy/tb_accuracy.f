-f rtl/izs_top.f
+incdir+dv/tb
+incdir+dv/accuracy
dv/tb/izs_tb_if.sv
dv/accuracy/tb_accuracy.sv
