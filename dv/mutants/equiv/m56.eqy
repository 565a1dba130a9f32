# The flag, the record, the entry state and the free-entry pick are left unmatched so that they fall
# into one partition. Matched, each would be cut into a free input, and the hit flag of an entry
# could then meet a record that no allocated entry can hold.
[gold]
read_slang -DSYNTHESIS -G NUM_SOCKETS=2 -G HT_DEPTH=16 --top acb_ht -f @GOLD@
prep -flatten -top acb_ht
memory_map
opt_clean

[gate]
read_slang -DSYNTHESIS -G NUM_SOCKETS=2 -G HT_DEPTH=16 --top acb_ht -f @GATE@
prep -flatten -top acb_ht
memory_map
opt_clean

[match *]
gold-nomatch hit_q
gold-nomatch rec_q
gold-nomatch state_q
gold-nomatch opcode_q
gold-nomatch idle
gold-nomatch alloc*
gold-nomatch free*
gold-nomatch g_entry*
gold-nomatch u_alloc.*
gold-nomatch u_reply.hit_i
gold-nomatch u_reply.rec_i
gold-nomatch u_reply.opcode_i
gold-nomatch u_hn.rec_i
gold-nomatch u_hn.opcode_i

# one partition, because the entry state it holds would otherwise be proved again in each
[partition *]
merge *

[strategy pdr]
use sby
engine abc pdr
timeout 1200
