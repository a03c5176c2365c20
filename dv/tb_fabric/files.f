-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/rtl/fabric/ctm_fab_credit.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_buffer.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_merge.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_hop.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_root.sv
${CTM_ROOT}/rtl/fabric/ctm_fabric.sv
${CTM_ROOT}/dv/tb_fabric/tb_fab_pkg.sv
${CTM_ROOT}/dv/tb_fabric/tb_fab_endpoint.sv
${CTM_ROOT}/dv/tb_fabric/tb_fab_env.sv
${CTM_ROOT}/dv/tb_fabric/tb_fabric.sv
