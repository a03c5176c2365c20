${CTM_ROOT}/dv/env/ctm_host_if.sv
${CTM_ROOT}/dv/env/ctm_host_env_pkg.sv
${CTM_ROOT}/dv/env/ctm_axi_mem.sv
${CTM_ROOT}/dv/env/ctm_tb_harness_mem.sv
${CTM_ROOT}/dv/env/ctm_tb_top_mem.sv
