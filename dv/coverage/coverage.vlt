`verilator_config
coverage_off -file "dv/*"
coverage_off -file "rtl/macros/*"
coverage_off -file "*verilated_std.sv"
coverage_on -file "dv/coverage/*"
