-f ${CTM_ROOT}/dv/formal/fab_hop/files.f
${CTM_ROOT}/dv/formal/fab_hop/tb_fv_fab_hop.sv
