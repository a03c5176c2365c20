// The testbench side of gate_smoke, with a stand-in for the netlist
-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/dv/gate_smoke/lint/ctm_top_pin_gates.sv
${CTM_ROOT}/dv/gate_smoke/ctm_top_pin.sv
-f ${CTM_ROOT}/dv/env/env.f
${CTM_BUILD}/test/gate_smoke/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/gate_smoke/gate_smoke.sv
