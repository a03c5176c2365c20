-f ${CTM_ROOT}/rtl/ctm_top_mem.f
-y ${CTM_ROOT}/rtl/wrapper
-f ${CTM_ROOT}/dv/env/env.f
-f ${CTM_ROOT}/dv/env/host.f
${CTM_BUILD}/test/tb_mem_wrap/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/tb_mem_wrap/tb_mem_wrap.sv
