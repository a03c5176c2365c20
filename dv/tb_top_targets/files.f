// Full-size targets testbench

// Inlining limits
${CTM_ROOT}/dv/tb_top_targets/inline.vlt

// Design and testbench
-f ${CTM_ROOT}/rtl/ctm_top_pin.f
-f ${CTM_ROOT}/dv/env/env.f
${CTM_BUILD}/test/tb_top_targets/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/tb_top_targets/tb_top_targets.sv
