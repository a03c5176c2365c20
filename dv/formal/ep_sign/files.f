+incdir+${CTM_ROOT}/dv/formal
-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/rtl/endpoint/ctm_ep_rsp.sv
${CTM_ROOT}/dv/formal/ep_sign/fv_ep_sign.sv
