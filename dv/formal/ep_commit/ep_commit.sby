[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -f files.f --top fv_ep_commit
cover: read_slang -D SYNTHESIS -f files.f --top fv_ep_commit
prep -top fv_ep_commit

[files]
files.f
