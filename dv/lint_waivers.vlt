`verilator_config

// The RTL and the generated tile netlist have no timescale and take the 1 ps unit of the
// testbench. Packages without delays need none.
lint_off -rule TIMESCALEMOD

// Env classes sit in include files of their package, test packages hold classes and types, and
// the tile netlist file is named after the mapped source
lint_off -rule DECLFILENAME -file "*/dv/env/*.svh"
lint_off -rule DECLFILENAME -file "*/dv/tb_*_pkg.sv"
lint_off -rule DECLFILENAME -file "*/dv/tb_endpoint/ep_model.svh"
lint_off -rule DECLFILENAME -file "*/dv/tb_sequencer/tb_sequencer.sv"
lint_off -rule DECLFILENAME -file "*/gen/ctm_tile_logic_gates.v"

// Behavioral models and checkers count events and fill scoreboards with blocking assignments in
// clocked processes. Other processes read those values only at a later edge or time step.
lint_off -rule BLKSEQ -file "*/dv/env/ctm_axi_mem.sv"
lint_off -rule BLKSEQ -file "*/dv/env/ctm_wrap_monitor.sv"
lint_off -rule BLKSEQ -file "*/dv/env/ctm_wrap_order_monitor.sv"
lint_off -rule BLKSEQ -file "*/dv/env/ctm_scan_stall_monitor.sv"
lint_off -rule BLKSEQ -file "*/dv/tb_*"

// Testbench variables get a start value where they are declared and are then driven by the
// stimulus processes
lint_off -rule PROCASSINIT -file "*/dv/tb_*"

// The wrapper monitor's edge times start at -1, no edge yet, before any process runs at time zero
lint_off -rule PROCASSINIT -file "*/dv/env/ctm_wrap_monitor.sv" -match "*'*_edge_ps'*"

// The AXI memory model starts with no reset seen, before any process runs at time zero
lint_off -rule PROCASSINIT -file "*/dv/env/ctm_axi_mem.sv" -match "*'reset_seen'*"

// Class, task and model code mixes int counters and indices with sized vectors. Every value fits
// the narrower side, and the results are checked against the reference model.
lint_off -rule WIDTHEXPAND -file "*/dv/env/*.svh"
lint_off -rule WIDTHEXPAND -file "*/dv/env/ctm_axi_mem.sv"
lint_off -rule WIDTHEXPAND -file "*/dv/tb_*"
lint_off -rule WIDTHTRUNC -file "*/dv/env/*.svh"
lint_off -rule WIDTHTRUNC -file "*/dv/tb_*"

// The shared interfaces and classes carry fields and arguments that only some testbenches use,
// and each interface signal is driven by the side that a testbench connects
lint_off -rule UNUSEDSIGNAL -file "*/dv/env/*.svh"
lint_off -rule UNUSEDSIGNAL -file "*/dv/env/ctm_tb_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/dv/tb_*"
lint_off -rule UNDRIVEN -file "*/dv/env/*.svh"
lint_off -rule UNDRIVEN -file "*/dv/env/ctm_tb_if.sv"
lint_off -rule UNDRIVEN -file "*/dv/env/ctm_host_if.sv"
lint_off -rule UNDRIVEN -file "*/dv/tb_fabric_ep/tb_fep_pkg.sv"

// Constructor and task arguments take the names of the fields they set
lint_off -rule VARHIDDEN -file "*/dv/env/*.svh"
lint_off -rule VARHIDDEN -file "*/dv/tb_*"

// In tb_endpoint, the slicer's argument shares its name with a declaration of the endpoint model
// in the compilation unit, which the design does not see
lint_off -rule VARHIDDEN -file "*/rtl/endpoint/ctm_ep_slicer.sv" -match "*'lane'*"

// Delays computed at run time are guarded so that they are never zero
lint_off -rule ZERODLY -file "*/dv/env/ctm_env.svh"
lint_off -rule ZERODLY -file "*/dv/env/ctm_tb_endpoints.sv"
lint_off -rule ZERODLY -file "*/dv/env/ctm_tb_wrapped_core.sv"
lint_off -rule ZERODLY -file "*/dv/tb_*"

// The tile chains shift on scan pulses and load the captured state from the capture process.
// The two never meet, because the clock controller fires captures only with scan enable low.
lint_off -rule MULTIDRIVEN -file "*/dv/env/ctm_tile_model.sv" -match "*chain_q*"

// Testbench drivers set their outputs from a reset process and from the stimulus tasks
lint_off -rule MULTIDRIVEN -file "*/dv/tb_ep_core/tb_ep_core.sv"
lint_off -rule MULTIDRIVENPROC -file "*/dv/env/ctm_axi_mem.sv"
lint_off -rule MULTIDRIVENPROC -file "*/dv/tb_ep_core/tb_ep_core.sv"
lint_off -rule MULTIDRIVENPROC -file "*/dv/tb_sequencer/tb_sequencer.sv"

// A LIFO core without a functional clock has its clock pin tied low. The wrapper's clock gate then
// sees a constant clock, and its latch folds into plain logic.
lint_off -rule NOLATCH -file "*/rtl/prim/ctm_clock_gate.sv"

// The order monitor keeps the state of an open wrapper operation in an event-driven process
lint_off -rule LATCH -file "*/dv/env/ctm_wrap_order_monitor.sv"

// A static counter in the fabric testbench is set once, at time zero
lint_off -rule IMPLICITSTATIC -file "*/dv/tb_fabric/tb_fabric.sv"

// The wait passes once the reset leaves its unknown start-up value
lint_off -rule UNUSEDLOOP -file "*/dv/tb_apb_regs/tb_apb_regs.sv"

