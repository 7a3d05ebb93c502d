package izs_check_pkg;

  int unsigned failures = 0;  // failed assertions of the bound checkers and the testbench

endpackage
