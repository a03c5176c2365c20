// Run-length figures, compiled without the design
${CTM_ROOT}/dv/tb_rl_figures/lint.vlt
+incdir+${CTM_ROOT}/dv/env
${CTM_ROOT}/dv/env/ctm_env_dpi.c
${CTM_ROOT}/dv/env/ctm_tb_if.sv
${CTM_ROOT}/dv/env/ctm_env_pkg.sv
${CTM_ROOT}/dv/tb_rl_figures/tb_rl_figures.sv
