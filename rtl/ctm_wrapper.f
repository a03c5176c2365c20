-f ${CTM_ROOT}/rtl/pkg.f
${CTM_ROOT}/rtl/prim/ctm_sync.sv
${CTM_ROOT}/rtl/prim/ctm_clock_gate.sv
${CTM_ROOT}/rtl/prim/ctm_clock_merge.sv
${CTM_ROOT}/rtl/wrapper/ctm_wir.sv
${CTM_ROOT}/rtl/wrapper/ctm_wby.sv
${CTM_ROOT}/rtl/wrapper/ctm_wbr_cell.sv
${CTM_ROOT}/rtl/wrapper/ctm_wbr_cell2.sv
${CTM_ROOT}/rtl/wrapper/ctm_wrapper.sv
