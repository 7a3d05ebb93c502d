+incdir+rtl
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeram_512x8.v
rtl/common/izs_ram_macro.v
rtl/common/izs_ram_sp.v
rtl/izs_regs_tables.v
rtl/izs_regs.v
dv/tb/izs_check_pkg.sv
dv/checkers/izs_regs_chk.sv
dv/unit/regs/tb_regs.sv
