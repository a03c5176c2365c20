-f ${CTM_ROOT}/dv/formal/wrapper/files.f
${CTM_ROOT}/dv/formal/wrapper/tb_fv_wrapper.sv
