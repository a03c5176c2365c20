// Stall checks of the END marker tests

package ctm_end_stall_pkg;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

  `include "ctm_stall_program.svh"
endpackage
