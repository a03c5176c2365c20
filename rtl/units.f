${CTM_ROOT}/rtl/tap/ctm_tap.sv
${CTM_ROOT}/rtl/ingress/ctm_tp_ingress.sv
${CTM_ROOT}/rtl/ingress/ctm_framer.sv
${CTM_ROOT}/rtl/ingress/ctm_rl_decode.sv
${CTM_ROOT}/rtl/seq/ctm_sequencer.sv
${CTM_ROOT}/rtl/seq/ctm_bcast_root.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_buffer.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_credit.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_merge.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_hop.sv
${CTM_ROOT}/rtl/fabric/ctm_fab_root.sv
${CTM_ROOT}/rtl/fabric/ctm_fabric.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_slicer.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_commit.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_net.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_rsp.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_shift.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_compare.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_misr.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_cfg.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_wrap.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_unload.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_sign.sv
${CTM_ROOT}/rtl/endpoint/ctm_ep_core.sv
${CTM_ROOT}/rtl/endpoint/ctm_endpoint.sv
${CTM_ROOT}/rtl/egress/ctm_egress.sv
${CTM_ROOT}/rtl/egress/ctm_tp_egress.sv
${CTM_ROOT}/rtl/top/ctm_core.sv
${CTM_ROOT}/rtl/top/ctm_top_pin.sv
