// Counts that the bound checkers leave for the testbench's coverage minimums
package hc_chk_pkg;

  longint fold_checks;
  longint fold_wrap_checks;
  longint s2_providers[8];
  longint longest_buffer_wait;
  longint longest_row_wait;
  longint longest_sweep;
  longint buffer_meetings;
  longint sweep_writes_over_buffer;
  longint rows_met_read_and_buffer;
  longint itp_hits;
  longint itp_alternate_targets;
  longint itp_bypass_hits;
  longint itp_record_trainings;
  longint itp_sweep_meetings;

endpackage
