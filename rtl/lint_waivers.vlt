`verilator_config

// Package constants are shared by both builds and every testbench, so not every one is used
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/ctm_pkg.sv"

// Assertions disable on the synchronized reset, which Verilator reports as a synchronous use
lint_off -rule SYNCASYNCNET
