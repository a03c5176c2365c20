-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/rtl/ingress/ctm_tp_ingress.sv
${CTM_ROOT}/rtl/egress/ctm_tp_egress.sv
${CTM_ROOT}/dv/tb_tp_port/tb_tp_port.sv
