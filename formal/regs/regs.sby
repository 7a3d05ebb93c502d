[tasks]
prove

[options]
mode prove
timeout 400

[engines]
abc pdr

[script]
read_slang -I . -G MAX_BEAMS=4 --top izs_regs izs_regs_formal.sv izs_regs.v izs_regs_tables.v izs_ram_sp_free.v
setundef -undriven -anyseq
prep -top izs_regs
memory_map
opt -fast

[files]
izs_regs_formal.sv
../../rtl/izs_defs.vh
../../rtl/izs_regs.v
../../rtl/izs_regs_tables.v
../tree2/izs_ram_sp_free.v
