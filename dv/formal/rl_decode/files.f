+incdir+${CTM_ROOT}/dv/formal
-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/rtl/ingress/ctm_rl_decode.sv
${CTM_ROOT}/dv/formal/rl_decode/fv_rl_decode.sv
