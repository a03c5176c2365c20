// Formal harness failure count

`ifndef FV_CHECK_SVH
`define FV_CHECK_SVH

// Yosys takes only the bare property, so the failure count exists in simulation alone
`ifdef SYNTHESIS
`define FV_FAIL ;
`define FV_FAILURE_COUNT
`else
`define FV_FAIL else begin failures++; $display("[%0t] property failed in %m", $time); end
`define FV_FAILURE_COUNT int unsigned failures = 0;
`endif

`endif
