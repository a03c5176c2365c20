${CTM_ROOT}/rtl/prim/ctm_sync.sv
${CTM_ROOT}/rtl/prim/ctm_reset_sync.sv
${CTM_ROOT}/rtl/prim/ctm_clock_gate.sv
${CTM_ROOT}/rtl/prim/ctm_clock_merge.sv
${CTM_ROOT}/rtl/prim/ctm_regfile.sv
${CTM_ROOT}/rtl/prim/ctm_async_fifo.sv
${CTM_ROOT}/rtl/prim/ctm_ram_1r1w.sv
