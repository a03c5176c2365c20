// Full-size commit and reset testbench

// Inlining limits and C++ units of the full-size harness, as for tb_top_targets
${CTM_ROOT}/dv/tb_top_targets/inline.vlt
--output-groups 32

// Design and testbench
-f ${CTM_ROOT}/rtl/ctm_top_pin.f
-f ${CTM_ROOT}/dv/env/env.f
${CTM_BUILD}/test/tb_top_commit_reset/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/tb_top_commit_reset/tb_top_commit_reset.sv
