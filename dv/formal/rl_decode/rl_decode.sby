[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc --keep-going yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -f files.f --top fv_rl_decode
prep -top fv_rl_decode

[files]
files.f
