+incdir+${CTM_ROOT}/dv/formal
-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/rtl/fabric/ctm_fab_credit.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_buffer.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_merge.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_hop.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_root.sv
${CTM_ROOT}/rtl/fabric/ctm_fabric.sv
${CTM_ROOT}/dv/formal/fab_ack/fv_fab_ack.sv
