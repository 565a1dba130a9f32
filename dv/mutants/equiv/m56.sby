[tasks]
pdr
kind

[options]
mode prove
kind: depth 2

[engines]
pdr: abc pdr
kind: smtbmc yices

[script]
read_slang -DSYNTHESIS -G NUM_SOCKETS=2 -G HT_DEPTH=64 --top acb_ht -f m56.f
prep -top acb_ht

[files]
m56.f
