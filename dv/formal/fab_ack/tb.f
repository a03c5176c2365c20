-f ${CTM_ROOT}/dv/formal/fab_ack/files.f
${CTM_ROOT}/dv/formal/fab_ack/tb_fv_fab_ack.sv
