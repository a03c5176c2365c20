-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
-f ${CTM_ROOT}/rtl/units.f
${CTM_ROOT}/dv/tb_ep_sign_reset/tb_ep_sign_reset.sv
