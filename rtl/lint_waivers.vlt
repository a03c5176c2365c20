`verilator_config

// Package constants are shared by both builds and every testbench, so not every one is used
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ctm_pkg.sv"

`ifdef SYNTHESIS

// The side resets of each asynchronous FIFO are also its up flags, and they gate its ready, valid,
// free and fill outputs. The consumer registers of each FIFO take them as data on purpose, as
// Microarchitecture (Clock crossings) lists them.
lint_off -rule SYNCASYNCNET -file "*/rtl/prim/ctm_async_fifo.sv" -match "*.wr_side_rst_n'"
lint_off -rule SYNCASYNCNET -file "*/rtl/prim/ctm_async_fifo.sv" -match "*.rd_side_rst_n'"

// The stretched TRST resets the network half of the TAM_STATUS handshake and crosses into the
// TAM_CTRL synchronizer as data, as the same table gives it
lint_off -rule SYNCASYNCNET -file "*/rtl/tap/ctm_tap.sv" -match "*.trst_hold_n'"

`else

// Every assertion is disabled by its reset, which Verilator takes as a synchronous use of that
// reset. The pass with SYNTHESIS defined compiles the assertions out and checks this rule.
lint_off -rule SYNCASYNCNET

`endif
