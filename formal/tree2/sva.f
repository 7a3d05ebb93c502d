-f dv/unit/tree2/files.f
dv/checkers/izs_tree2_formal_chk.sv
