[tasks]
prove
cover

[options]
timeout 400
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . --top izs_tree2 izs_tree2_formal.sv izs_tree2.v izs_tree2_buf.v izs_tree2_core_free.v izs_tree2_drain_free.v izs_ram_sp_free.v
setundef -undriven -anyseq
prep -top izs_tree2
memory_map
opt -fast

[files]
izs_tree2_formal.sv
izs_ram_sp_free.v
../../rtl/izs_defs.vh
../../rtl/izs_tree2.v
../../rtl/izs_tree2_buf.v
izs_tree2_core_free.v
izs_tree2_drain_free.v
