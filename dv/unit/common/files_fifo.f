-f rtl/common.f
dv/tb/izs_check_pkg.sv
dv/checkers/izs_common_chk.sv
dv/unit/common/tb_izs_fifo.sv
