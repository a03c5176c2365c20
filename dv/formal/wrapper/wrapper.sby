[tasks]
prove
prove_stop16
cover

[options]
prove: mode prove
prove_stop16: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
prove_stop16: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -f files.f --top fv_wrapper -G STOP_PULSES=4
prove_stop16: read_slang -D SYNTHESIS -f files.f --top fv_wrapper -G STOP_PULSES=16
cover: read_slang -D SYNTHESIS -f files.f --top fv_wrapper -G STOP_PULSES=4
prep -top fv_wrapper

[files]
files.f
