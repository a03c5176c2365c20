+define+CTM_RAM_MACROS
${CTM_ROOT}/dv/models/fakeregfile_128x64.sv
-f ${CTM_ROOT}/rtl/ctm_top_mem.f
-f ${CTM_ROOT}/dv/env/env.f
-f ${CTM_ROOT}/dv/env/host.f
${CTM_BUILD}/test/tb_mem_host_macro/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/tb_mem_host_macro/tb_mem_host_macro.sv
