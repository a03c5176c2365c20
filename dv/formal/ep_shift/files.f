+incdir+${CTM_ROOT}/dv/formal
-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/rtl/endpoint/ctm_ep_shift.sv
${CTM_ROOT}/dv/formal/ep_shift/fv_ep_shift.sv
