-f ${CTM_ROOT}/dv/formal/rl_decode/files.f
${CTM_ROOT}/dv/formal/rl_decode/tb_fv_rl_decode.sv
