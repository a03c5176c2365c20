-f ${CTM_ROOT}/dv/formal/ep_commit/files.f
${CTM_ROOT}/dv/formal/ep_commit/tb_fv_ep_commit.sv
