# The FIFOs below the unpacker are the same in both designs, so they are read as black boxes.
# Unrolled into flops they split the run into several thousand partitions.
[gold]
read_slang -DSYNTHESIS --keep-hierarchy -G NUM_SOCKETS=2 --top acb_fup -f @GOLD@
hierarchy -top acb_fup
blackbox acb_fifo*
prep -top acb_fup
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS --keep-hierarchy -G NUM_SOCKETS=2 --top acb_fup -f @GATE@
hierarchy -top acb_fup
blackbox acb_fifo*
prep -top acb_fup
memory_map
opt_clean

[strategy sat]
use sat
depth 5
