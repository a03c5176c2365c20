-f ${CTM_ROOT}/rtl/ctm_top_pin.f
-f ${CTM_ROOT}/dv/env/env.f
${CTM_ROOT}/dv/env/ctm_end_stall_pkg.sv
${CTM_BUILD}/test/tb_top_end_stall/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/tb_top_end_stall/tb_top_end_stall.sv
