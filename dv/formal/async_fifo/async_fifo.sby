[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f files.f --top fv_async_fifo
prep -top fv_async_fifo

[files]
files.f
