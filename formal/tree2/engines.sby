[tasks]
core
drain

[options]
timeout 400
mode prove

[engines]
abc pdr

[script]
core: read_slang -I . --top izs_tree2_core izs_tree2_core_formal.sv izs_tree2_core.v
drain: read_slang -I . --top izs_tree2_drain izs_tree2_drain_formal.sv izs_tree2_drain.v izs_fifo.v izs_skid.v
core: prep -top izs_tree2_core
drain: prep -top izs_tree2_drain
memory_map
opt -fast

[files]
izs_tree2_core_formal.sv
izs_tree2_drain_formal.sv
../../rtl/izs_defs.vh
../../rtl/izs_tree2_core.v
../../rtl/izs_tree2_drain.v
../../rtl/common/izs_fifo.v
../../rtl/common/izs_skid.v
