[tasks]
prove_last
bmc
bmc_last
cover

[options]
prove_last: mode prove
bmc: mode bmc
bmc: depth 20
bmc_last: mode bmc
bmc_last: depth 20
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove_last: abc pdr
bmc: abc bmc3
bmc_last: abc bmc3
cover: smtbmc yices

[script]
prove_last: read_slang -D SYNTHESIS -f files.f --top fv_fab_hop -G DEPTH=2 -G LAST=1
bmc: read_slang -D SYNTHESIS -f files.f --top fv_fab_hop
bmc_last: read_slang -D SYNTHESIS -f files.f --top fv_fab_hop -G LAST=1
cover: read_slang -D SYNTHESIS -f files.f --top fv_fab_hop
prep -top fv_fab_hop
flatten
opt
splitcells
bmuxmap
opt_clean
splitcells
opt_clean

[files]
files.f
