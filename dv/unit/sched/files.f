+incdir+rtl
-f rtl/common.f
rtl/izs_sched_ring.v
rtl/izs_sched.v
dv/tb/izs_check_pkg.sv
dv/checkers/izs_sched_chk.sv
dv/unit/sched/tb_sched.sv
