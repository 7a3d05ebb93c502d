-f rtl/common.f
rtl/izs_scrunch.v
dv/checkers/izs_common_chk.sv
dv/checkers/izs_scrunch_chk.sv
dv/unit/scrunch/tb_scrunch.sv
