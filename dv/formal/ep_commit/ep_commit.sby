[tasks]
prove
prove_gap4
prove_gap24
cover

[options]
prove: mode prove
prove_gap4: mode prove
prove_gap24: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
prove_gap4: abc pdr
prove_gap24: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -f files.f --top fv_ep_commit
prove_gap4: read_slang -D SYNTHESIS -f files.f --top fv_ep_commit -G HEARTBEAT_GAP=4
prove_gap24: read_slang -D SYNTHESIS -f files.f --top fv_ep_commit -G HEARTBEAT_GAP=24
cover: read_slang -D SYNTHESIS -f files.f --top fv_ep_commit -G HEARTBEAT_GAP=4
prep -top fv_ep_commit

[files]
files.f
