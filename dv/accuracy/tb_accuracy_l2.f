-f dv/accuracy/tb_accuracy.f
dv/accuracy/izs_acc_l2_mon.sv
