-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/rtl/tap/ctm_tap.sv
${CTM_ROOT}/dv/tb_tap_resets/tb_tap_resets.sv
