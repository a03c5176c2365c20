`verilator_config

// The harness reads the clock, fault and order-check variables of the package, and this
// testbench places no harness
lint_off -rule UNUSEDSIGNAL -file "*/dv/env/ctm_env_pkg.sv"
