-f ${CTM_ROOT}/rtl/ctm_wrapper.f
${CTM_ROOT}/dv/tb_wrapper/tb_wrapper_pkg.sv
${CTM_ROOT}/dv/tb_wrapper/tb_wrapper.sv
