[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS ctm_pkg.sv ctm_sequencer.sv ctm_sequencer_mutant.sv ctm_sequencer_miter.sv --top ctm_sequencer_miter
prep -top ctm_sequencer_miter

[files]
rtl/pkg/ctm_pkg.sv
rtl/pkg/ctm_assert.svh
rtl/seq/ctm_sequencer.sv
ctm_sequencer_mutant.sv
ctm_sequencer_miter.sv
