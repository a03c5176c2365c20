-f ${CTM_ROOT}/rtl/ctm_top_pin.f
-y ${CTM_ROOT}/rtl/wrapper
-f ${CTM_ROOT}/dv/env/env.f
${CTM_BUILD}/test/tb_top_hunt/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/tb_top_hunt/tb_top_hunt_pkg.sv
${CTM_ROOT}/dv/tb_top_hunt/tb_top_hunt.sv
