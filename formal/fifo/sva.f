-f dv/unit/common/files_fifo.f
dv/checkers/izs_fifo_formal_chk.sv
