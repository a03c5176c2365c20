+define+CTM_RAM_MACROS
-f ${CTM_ROOT}/rtl/pkg.f
-f ${CTM_ROOT}/rtl/prim.f
${CTM_ROOT}/dv/models/fakeregfile_128x64.sv
${CTM_ROOT}/rtl/host/ctm_axi_alive.sv
${CTM_ROOT}/rtl/host/ctm_axi_reader.sv
${CTM_ROOT}/rtl/host/ctm_axi_writer.sv
${CTM_ROOT}/dv/tb_axi_host/tb_axi_host_pkg.sv
${CTM_ROOT}/dv/tb_axi_host/tb_axi_memory.sv
${CTM_ROOT}/dv/tb_axi_host/tb_axi_host.sv
${CTM_ROOT}/dv/tb_axi_host_macro/tb_axi_host_macro.sv
