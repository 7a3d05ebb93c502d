dv/unit/example/tb_example.sv
