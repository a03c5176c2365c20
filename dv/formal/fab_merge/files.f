+incdir+${CTM_ROOT}/dv/formal
-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/rtl/fabric/ctm_fab_merge.sv
${CTM_ROOT}/dv/formal/fab_merge/fv_fab_merge.sv
