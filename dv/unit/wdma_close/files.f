+incdir+rtl
rtl/common/izs_fifo.v
rtl/common/izs_skid.v
rtl/common/izs_ram_sp.v
rtl/common/izs_ram_macro.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeram_512x8.v
rtl/izs_wdma.v
rtl/izs_wdma_burst.v
dv/tb/izs_check_pkg.sv
dv/checkers/izs_wdma_chk.sv
dv/unit/rdma/izs_axi_mem_model.sv
dv/unit/wdma_close/tb_wdma_close.sv
