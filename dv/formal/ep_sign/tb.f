-f ${CTM_ROOT}/dv/formal/ep_sign/files.f
${CTM_ROOT}/dv/formal/ep_sign/tb_fv_ep_sign.sv
