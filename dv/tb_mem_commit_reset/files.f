-f ${CTM_ROOT}/rtl/ctm_top_mem.f
-f ${CTM_ROOT}/dv/env/env.f
-f ${CTM_ROOT}/dv/env/host.f
${CTM_ROOT}/dv/tb_mem_commit_reset/ctm_commit_program_pkg.sv
${CTM_BUILD}/test/tb_mem_commit_reset/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/tb_mem_commit_reset/tb_mem_commit_reset.sv
