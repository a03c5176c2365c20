-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
+incdir+${CTM_ROOT}/dv/tb_endpoint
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
${CTM_ROOT}/dv/tb_endpoint/tb_endpoint.sv
