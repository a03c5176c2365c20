[options]
mode prove
depth 3
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ctm_pkg.sv ctm_sync.sv ctm_clock_gate.sv ctm_regfile.sv ctm_axi_alive.sv ctm_axi_writer.sv ctm_axi_writer_mutant.sv ctm_axi_writer_miter.sv --top ctm_axi_writer_miter
prep -top ctm_axi_writer_miter

[files]
rtl/pkg/ctm_pkg.sv
rtl/pkg/ctm_assert.svh
rtl/prim/ctm_sync.sv
rtl/prim/ctm_clock_gate.sv
rtl/prim/ctm_regfile.sv
rtl/host/ctm_axi_alive.sv
rtl/host/ctm_axi_writer.sv
ctm_axi_writer_mutant.sv
ctm_axi_writer_miter.sv
