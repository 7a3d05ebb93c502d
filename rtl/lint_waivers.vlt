`verilator_config

// The top level is a port shell until the units are joined, so its inputs and parameter are unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/izs_top.v"
lint_off -rule UNUSEDPARAM -file "*rtl/izs_top.v"
