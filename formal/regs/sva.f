-f dv/unit/regs/files.f
dv/checkers/izs_regs_formal_chk.sv
