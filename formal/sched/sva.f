-f dv/unit/sched/files.f
dv/checkers/izs_sched_formal_chk.sv
