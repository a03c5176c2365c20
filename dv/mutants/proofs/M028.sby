[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D CHAINS_DIFFER ctm_pkg.sv ctm_ep_slicer.sv ctm_ep_slicer_mutant.sv ctm_ep_slicer_miter.sv --top ctm_ep_slicer_miter
prep -top ctm_ep_slicer_miter

[files]
rtl/pkg/ctm_pkg.sv
rtl/pkg/ctm_assert.svh
rtl/endpoint/ctm_ep_slicer.sv
ctm_ep_slicer_mutant.sv
ctm_ep_slicer_miter.sv
