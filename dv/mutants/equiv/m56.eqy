# Aliases stay one net, so that an amended register also reaches the partitions that read it
# under another name.
[options]
insbuf off

[gold]
read_slang -DSYNTHESIS -G NUM_SOCKETS=2 -G HT_DEPTH=8 --top acb_ht -f @GOLD@
prep -flatten -top acb_ht
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -G NUM_SOCKETS=2 -G HT_DEPTH=8 --top acb_ht -f @GATE@
prep -flatten -top acb_ht
memory_map
opt_clean

[match *]
gold-nomatch hit_q
gold-nomatch u_entry.hit_*
gold-nomatch u_reply.hit_i

# The partitions that read the hit flag take the original's entry state and next state, record,
# opcode, peer and free-entry pick, and the views built from the state. Cut into free inputs,
# these would let the hit flag meet a record that no allocated entry can hold. The amended nets
# stay matched and are proved in partitions of their own.
[partition *]
amend state_q
amend rec_q
amend opcode_q
amend peer_q
amend u_entry.state_q
amend u_entry.rec_q
amend u_entry.opcode_q
amend u_entry.peer_q
amend /^u_entry\.g_entry\[[0-9]+\]\.(alloc_me|state_d)$/
amend u_entry.alloc_i
amend u_entry.alloc_index_i
amend alloc
amend idle
amend u_alloc.alloc_o
amend u_alloc.alloc_index_o
amend u_alloc.free_found
amend u_alloc.idle_i
amend u_alloc.u_free_pick.*
amend entry_held_o
amend entry_hold_o
amend reply_wr_go
amend /^want_.*$/
amend /^u_hn\.u_data_pick\.(want_i|want_pad|g_group\[0\]\.want)$/
amend /^u_hn\.(data_want_i|ack_want_i|req_want_i)$/
amend /^u_sched\.u_job_pick\.(want_i|want_pad|g_group\[0\]\.want)$/
amend /^u_sched\.u_(job|release|ord)_mux\.data_i$/
amend /^u_sched\.(job_view|release_view|ord_view|want_job|want_release|want_ord)$/

[strategy sat]
use sat
depth 5
timeout 120

# the three partitions that hold the hit flag
[strategy pdr]
use sby
engine abc pdr
timeout 1200
