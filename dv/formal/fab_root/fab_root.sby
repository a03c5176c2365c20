[tasks]
prove3
prove3_depth4
prove8
cover

[options]
prove3: mode prove
prove3_depth4: mode prove
prove8: mode prove
cover: mode cover
cover: depth 24

[engines]
prove3: abc pdr
prove3_depth4: abc pdr
prove8: abc pdr
cover: smtbmc yices

[script]
prove3: read_slang -D SYNTHESIS -f files.f --top fv_fab_root -G BRANCHES=3 -G HOPS=2 -G DEPTH=2
prove3_depth4: read_slang -D SYNTHESIS -f files.f --top fv_fab_root -G BRANCHES=3 -G HOPS=3 -G DEPTH=4
prove8: read_slang -D SYNTHESIS -f files.f --top fv_fab_root -G BRANCHES=8 -G HOPS=2 -G DEPTH=2
cover: read_slang -D SYNTHESIS -f files.f --top fv_fab_root -G BRANCHES=3 -G HOPS=2 -G DEPTH=2
prep -top fv_fab_root

[files]
files.f
