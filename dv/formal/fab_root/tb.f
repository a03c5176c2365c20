-f ${CTM_ROOT}/dv/formal/fab_root/files.f
${CTM_ROOT}/dv/formal/fab_root/tb_fv_fab_root.sv
