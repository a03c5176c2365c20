-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/rtl/host/ctm_apb_regs.sv
${CTM_ROOT}/dv/tb_apb_regs/tb_apb_regs.sv
