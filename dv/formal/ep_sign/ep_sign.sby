[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS -f files.f --top fv_ep_sign
prep -top fv_ep_sign

[files]
files.f
