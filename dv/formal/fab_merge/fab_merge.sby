[tasks]
prove2
prove3
cover

[options]
prove2: mode prove
prove3: mode prove
cover: mode cover
cover: depth 24

[engines]
prove2: abc pdr
prove3: abc pdr
cover: smtbmc yices

[script]
prove2: read_slang -D SYNTHESIS -f files.f --top fv_fab_merge -G INPUTS=2
prove3: read_slang -D SYNTHESIS -f files.f --top fv_fab_merge -G INPUTS=3
cover: read_slang -D SYNTHESIS -f files.f --top fv_fab_merge -G INPUTS=3
prep -top fv_fab_merge

[files]
files.f
