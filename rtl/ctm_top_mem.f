-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
-f ${CTM_ROOT}/rtl/units.f
${CTM_ROOT}/rtl/host/ctm_axi_alive.sv
${CTM_ROOT}/rtl/host/ctm_axi_reader.sv
${CTM_ROOT}/rtl/host/ctm_axi_writer.sv
${CTM_ROOT}/rtl/host/ctm_apb_regs.sv
${CTM_ROOT}/rtl/host/ctm_host.sv
${CTM_ROOT}/rtl/top/ctm_top_mem.sv
