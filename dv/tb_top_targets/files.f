// Full-size targets testbench

// Inlining limits
${CTM_ROOT}/dv/tb_top_targets/inline.vlt

// Compile the C++ in 32 units at any job count. One unit per build job, the default, puts 30 to
// 40 MB of C++ in each unit at eight jobs and over 100 MB at two, and gcc needs 1.5 GB for 40 MB.
--output-groups 32

// Design and testbench
-f ${CTM_ROOT}/rtl/ctm_top_pin.f
-f ${CTM_ROOT}/dv/env/env.f
${CTM_BUILD}/test/tb_top_targets/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/tb_top_targets/tb_top_targets.sv
