[options]
mode prove
depth 3
multiclock on

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ctm_pkg.sv ctm_sync.sv ctm_reset_sync.sv ctm_clock_gate.sv ctm_regfile.sv ctm_async_fifo.sv ctm_tp_egress.sv ctm_tp_egress_mutant.sv ctm_tp_egress_miter.sv --top ctm_tp_egress_miter
prep -top ctm_tp_egress_miter

[files]
rtl/pkg/ctm_pkg.sv
rtl/pkg/ctm_assert.svh
rtl/prim/ctm_sync.sv
rtl/prim/ctm_reset_sync.sv
rtl/prim/ctm_clock_gate.sv
rtl/prim/ctm_regfile.sv
rtl/prim/ctm_async_fifo.sv
rtl/egress/ctm_tp_egress.sv
ctm_tp_egress_mutant.sv
ctm_tp_egress_miter.sv
