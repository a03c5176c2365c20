-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/rtl/fabric/ctm_fab_credit.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_buffer.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_merge.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_hop.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_root.sv
${CTM_ROOT}/rtl/fabric/ctm_fabric.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_cfg.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_compare.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_misr.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_shift.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_wrap.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_unload.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_sign.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_core.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_net.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_slicer.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_commit.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_rsp.sv
${CTM_ROOT}/rtl/endpoint/ctm_endpoint.sv
+incdir+${CTM_ROOT}/dv/env
${CTM_ROOT}/dv/env/ctm_random_pkg.sv
${CTM_ROOT}/dv/tb_fabric_ep/tb_fep_pkg.sv
${CTM_ROOT}/dv/tb_fabric_ep/tb_fep_slot.sv
${CTM_ROOT}/dv/tb_fabric_ep/tb_fabric_ep.sv
