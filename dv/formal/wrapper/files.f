+incdir+${CTM_ROOT}/dv/formal
-f ${CTM_ROOT}/rtl/ctm_wrapper.f
${CTM_ROOT}/dv/formal/wrapper/fv_wrapper.sv
