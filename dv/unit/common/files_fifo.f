-f rtl/common.f
dv/checkers/izs_common_chk.sv
dv/unit/common/tb_izs_fifo.sv
