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
rtl/common/izs_fifo.v
rtl/common/izs_skid.v
rtl/izs_tree2_buf.v
rtl/izs_tree2_core.v
rtl/izs_tree2_drain.v
rtl/izs_tree2.v
dv/tb/izs_check_pkg.sv
dv/checkers/izs_tree2_chk.sv
dv/unit/tree2/tb_tree2.sv
