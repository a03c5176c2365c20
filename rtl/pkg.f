+incdir+${CTM_ROOT}/rtl/pkg
${CTM_ROOT}/rtl/pkg/ctm_pkg.sv
