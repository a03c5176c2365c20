-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/rtl/ingress/ctm_framer.sv
${CTM_ROOT}/dv/tb_framer/tb_framer_pkg.sv
${CTM_ROOT}/dv/tb_framer/tb_framer.sv
