+incdir+${CTM_ROOT}/dv/env
${CTM_ROOT}/dv/env/ctm_env_dpi.c
${CTM_ROOT}/dv/env/ctm_tb_if.sv
${CTM_ROOT}/dv/env/ctm_random_pkg.sv
${CTM_ROOT}/dv/env/ctm_env_pkg.sv
${CTM_ROOT}/dv/env/ctm_tile_model.sv
${CTM_ROOT}/dv/env/ctm_clock_ctrl_model.sv
${CTM_ROOT}/dv/env/ctm_lifo_model.sv
${CTM_ROOT}/dv/env/ctm_reg_core_model.sv
${CTM_ROOT}/dv/env/ctm_wrap_monitor.sv
${CTM_ROOT}/dv/env/ctm_tb_wrapped_core.sv
${CTM_ROOT}/dv/env/ctm_wrap_order_monitor.sv
${CTM_ROOT}/dv/env/ctm_scan_stall_monitor.sv
${CTM_ROOT}/dv/env/ctm_tb_endpoints.sv
${CTM_ROOT}/dv/env/ctm_tb_rl_probe.sv
${CTM_ROOT}/dv/env/ctm_tb_ingress_probe.sv
${CTM_ROOT}/dv/env/ctm_tb_harness.sv
${CTM_ROOT}/dv/env/ctm_tb_top.sv
