-f rtl/common.f
rtl/izs_tree1_lane.v
rtl/izs_tree1.v
dv/tb/izs_check_pkg.sv
dv/checkers/izs_common_chk.sv
dv/checkers/izs_tree1_chk.sv
dv/unit/tree1/tb_tree1.sv
