// Memory-fed test environment package

package ctm_host_env_pkg;
  timeunit 1ps; timeprecision 1ps;
  import ctm_env_pkg::*;

  `include "ctm_axi_store.svh"

  // One memory shared by the AXI model and the environment
  ctm_axi_store axi_store_handle;

  function automatic ctm_axi_store axi_store();
    if (axi_store_handle == null) axi_store_handle = new();
    return axi_store_handle;
  endfunction

  `include "ctm_ring_input_log.svh"
  `include "ctm_apb_driver.svh"
  `include "ctm_env_mem.svh"
  `include "ctm_host_tests.svh"
endpackage
