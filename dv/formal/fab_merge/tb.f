-f ${CTM_ROOT}/dv/formal/fab_merge/files.f
${CTM_ROOT}/dv/formal/fab_merge/tb_fv_fab_merge.sv
