[tasks]
prove
prove_queue8
cover

[options]
prove: mode prove
prove_queue8: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
prove_queue8: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D SYNTHESIS -f files.f --top fv_ep_shift
prove_queue8: read_slang -D SYNTHESIS -f files.f --top fv_ep_shift -G CHANS=4 -G QUEUE_DEPTH=8 -G LENGTH_MAX=10
cover: read_slang -D SYNTHESIS -f files.f --top fv_ep_shift
prep -top fv_ep_shift

[files]
files.f
