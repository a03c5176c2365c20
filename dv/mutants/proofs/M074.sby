[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ctm_pkg.sv ctm_ep_misr.sv ctm_ep_sign.sv ctm_ep_sign_mutant.sv ctm_ep_sign_miter.sv --top ctm_ep_sign_miter
prep -top ctm_ep_sign_miter

[files]
rtl/pkg/ctm_pkg.sv
rtl/pkg/ctm_assert.svh
rtl/endpoint/ctm_ep_misr.sv
rtl/endpoint/ctm_ep_sign.sv
ctm_ep_sign_mutant.sv
ctm_ep_sign_miter.sv
