-f rtl/common.f
dv/unit/common/tb_izs_ram_sp.sv
