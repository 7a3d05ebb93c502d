[tasks]
fifo_d2
fifo_d3
fifo_d4
ram_d4
ram_d10
ram_d12
skid

[options]
mode prove
timeout 400

[engines]
abc pdr

[script]
fifo_d2: read_slang -G KIND=0 -G DEPTH=2 -G LATENCY=0 -G FILL=2 --top izs_fifo_formal izs_fifo_formal.sv izs_fifo.v
fifo_d3: read_slang -G KIND=0 -G DEPTH=3 -G LATENCY=0 -G FILL=2 --top izs_fifo_formal izs_fifo_formal.sv izs_fifo.v
fifo_d4: read_slang -G KIND=0 -G DEPTH=4 -G LATENCY=0 -G FILL=2 --top izs_fifo_formal izs_fifo_formal.sv izs_fifo.v
ram_d4: read_slang -G KIND=1 -G WIDTH=1 -G DEPTH=4 -G LATENCY=1 -G FILL=6 --top izs_fifo_formal izs_fifo_formal.sv izs_fifo_ram.v izs_ram_sp.v
ram_d10: read_slang -G KIND=1 -G WIDTH=1 -G DEPTH=10 -G LATENCY=1 -G FILL=6 --top izs_fifo_formal izs_fifo_formal.sv izs_fifo_ram.v izs_ram_sp.v
ram_d12: read_slang -G KIND=1 -G WIDTH=1 -G DEPTH=12 -G LATENCY=1 -G FILL=6 --top izs_fifo_formal izs_fifo_formal.sv izs_fifo_ram.v izs_ram_sp.v
skid: read_slang -G KIND=2 -G LATENCY=0 -G FILL=2 --top izs_fifo_formal izs_fifo_formal.sv izs_skid.v
prep -top izs_fifo_formal
memory_map
opt -fast

[files]
izs_fifo_formal.sv
../../rtl/common/izs_fifo.v
../../rtl/common/izs_fifo_ram.v
../../rtl/common/izs_ram_sp.v
../../rtl/common/izs_skid.v
