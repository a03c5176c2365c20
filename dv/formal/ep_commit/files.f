+incdir+${CTM_ROOT}/dv/formal
-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/rtl/endpoint/ctm_ep_commit.sv
${CTM_ROOT}/dv/formal/ep_commit/fv_ep_commit.sv
