-f rtl/common.f
dv/unit/common/tb_izs_median5.sv
