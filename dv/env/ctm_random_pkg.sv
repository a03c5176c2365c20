// Testbench random number package

package ctm_random_pkg;
  `include "ctm_random.svh"
endpackage
