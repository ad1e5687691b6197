// Counts that the bound checkers leave for the testbench's coverage minimums
package hc_chk_pkg;

  longint fold_checks;
  longint fold_wrap_checks;
  longint s2_providers[8];

endpackage
