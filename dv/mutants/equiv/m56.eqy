# The flag, the record, the entry state and the free-entry pick are left unmatched so that they fall
# into one partition. Matched, each would be cut into a free input, and the hit flag of an entry
# could then meet a record that no allocated entry can hold. The allocator's link arbiter and
# quotas stay matched, because each bit of alloc_addr_o would otherwise hold a copy of them.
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
gold-nomatch rec_q
gold-nomatch state_q
gold-nomatch opcode_q
gold-nomatch idle
gold-nomatch alloc*
gold-nomatch free*
gold-nomatch u_alloc.alloc_o
gold-nomatch u_alloc.alloc_index_o
gold-nomatch u_alloc.free*
gold-nomatch u_alloc.idle_i
gold-nomatch u_alloc.u_free_pick.*
gold-nomatch u_entry.hit_*
gold-nomatch u_entry.rec_*
gold-nomatch u_entry.state_*
gold-nomatch u_entry.opcode_*
gold-nomatch u_entry.alloc*
gold-nomatch u_entry.g_entry*
gold-nomatch u_sched.state_i
gold-nomatch u_sched.rec_i
gold-nomatch u_sched.opcode_i
gold-nomatch u_sched.free*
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
