[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ctm_pkg.sv ctm_sync.sv ctm_reset_sync.sv ctm_clock_gate.sv ctm_ep_cfg.sv ctm_ep_shift.sv ctm_ep_compare.sv ctm_ep_misr.sv ctm_ep_wrap.sv ctm_ep_core.sv ctm_ep_core_mutant.sv ctm_ep_core_miter.sv --top ctm_ep_core_miter
prep -top ctm_ep_core_miter
memory_map -rom-only

[files]
rtl/pkg/ctm_pkg.sv
rtl/pkg/ctm_assert.svh
rtl/prim/ctm_sync.sv
rtl/prim/ctm_reset_sync.sv
rtl/prim/ctm_clock_gate.sv
rtl/endpoint/ctm_ep_cfg.sv
rtl/endpoint/ctm_ep_shift.sv
rtl/endpoint/ctm_ep_compare.sv
rtl/endpoint/ctm_ep_misr.sv
rtl/endpoint/ctm_ep_wrap.sv
rtl/endpoint/ctm_ep_core.sv
ctm_ep_core_mutant.sv
ctm_ep_core_miter.sv
