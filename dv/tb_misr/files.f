-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/rtl/endpoint/ctm_ep_misr.sv
${CTM_ROOT}/dv/tb_misr/tb_misr.sv
