-f ${CTM_ROOT}/dv/formal/bcast_root/files.f
${CTM_ROOT}/dv/formal/bcast_root/tb_fv_bcast_root.sv
