-f ${CTM_ROOT}/dv/formal/ep_shift/files.f
${CTM_ROOT}/dv/formal/ep_shift/tb_fv_ep_shift.sv
