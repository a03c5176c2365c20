[tasks]
prove3
bmc8
cover

[options]
prove3: mode prove
bmc8: mode bmc
bmc8: depth 12
cover: mode cover
cover: depth 16

[engines]
prove3: abc pdr
bmc8: abc bmc3
cover: smtbmc yices

[script]
prove3: read_slang -D SYNTHESIS -f files.f --top fv_bcast_root -G BRANCHES=3 -G FIELD_W=3
bmc8: read_slang -D SYNTHESIS -f files.f --top fv_bcast_root -G BRANCHES=8 -G FIELD_W=3
cover: read_slang -D SYNTHESIS -f files.f --top fv_bcast_root -G BRANCHES=3 -G FIELD_W=3
prep -top fv_bcast_root

[files]
files.f
