[tasks]
prove3
prove2x4
cover

[options]
prove3: mode prove
prove2x4: mode prove
cover: mode cover
cover: depth 12

[engines]
prove3: abc pdr
prove2x4: abc pdr
cover: smtbmc yices

[script]
prove3: read_slang -D SYNTHESIS -f files.f --top fv_fab_ack -G BRANCHES=1 -G HOPS=3
prove2x4: read_slang -D SYNTHESIS -f files.f --top fv_fab_ack -G BRANCHES=2 -G HOPS=4
cover: read_slang -D SYNTHESIS -f files.f --top fv_fab_ack -G BRANCHES=1 -G HOPS=3
prep -top fv_fab_ack

[files]
files.f
