+incdir+${CTM_ROOT}/dv/formal
-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/rtl/seq/ctm_bcast_root.sv
${CTM_ROOT}/dv/formal/bcast_root/fv_bcast_root.sv
