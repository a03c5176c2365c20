-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/rtl/ingress/ctm_rl_decode.sv
${CTM_ROOT}/dv/tb_rl_decode/tb_rl_decode_pkg.sv
${CTM_ROOT}/dv/tb_rl_decode/tb_rl_decode.sv
