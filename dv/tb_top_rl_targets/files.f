-f ${CTM_ROOT}/rtl/ctm_top_pin.f
-f ${CTM_ROOT}/dv/env/env.f
${CTM_BUILD}/test/tb_top_rl_targets/gen/ctm_tile_logic_gates.v
${CTM_ROOT}/dv/tb_top_rl_targets/tb_top_rl_targets.sv
