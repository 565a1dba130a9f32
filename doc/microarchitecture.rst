Acrylic-CB microarchitecture
============================

The bridge is split into shared units at its edges and four identical slices
in the middle. The on-die port and one flit packer and unpacker per link face
the outside. Each slice owns the lines whose ``slice_of(la)`` selects it and
contains the trackers, sequencer, snoop engine and two of the eight
snoop-filter banks for those lines. Nothing passes between the slices.

Units
-----

================ ================= ======= ==================================================================
Unit             Module            Per     Work
================ ================= ======= ==================================================================
on-die port      ``acb_odp``       bridge  lane credits both ways, decode, routing, quota check, retry and
                                           credit grant, steering to slices, spreading of outbound traffic
                                           over the lanes
flit packer      ``acb_fpk``       link    per-VC egress queues, VC and peer choice, flit packing, credit
                                           return, flit counters
flit unpacker    ``acb_fup``       link    per-VC ingress FIFOs, data staging, credit accounting, message
                                           and beat extraction, steering to slices, protocol checks
slice            ``acb_slice``     slice   holds the units below and joins them to the shared units
home tracker     ``acb_ht``        slice   peers' requests for own-homed lines, requests to the HN, grants
requester        ``acb_rt``        slice   local requests for remote lines, snoops from remote homes
tracker
sequencer        ``acb_seq``       slice   line CAM over the slice's active entries, stamps, parking, wake
snoop engine     ``acb_snp``       slice   snoop multicast, gather, dirty forwarding, on-die snoops,
                                           evictions
snoop filter     ``acb_sf``        slice   two banks, lookup, allocation, victim choice, update, sweep,
                                           victim buffer
QoS              ``acb_qos``       pool    floors, shared pool and caps of one entry pool
registers        ``acb_regs``      bridge  APB, routing table, quotas, weights, counters, interrupt
commit buffer    ``acb_icb``,      bridge  stamp order of ordered writes and fences, number order at the
                 ``acb_icb_home``          home
containment      ``acb_cnt``,      bridge  time base, fence state, hold of fenced lines, containment events
                 ``acb_cnt_timer``         for the registers, per-entry wait timers in the trackers
================ ================= ======= ==================================================================

Common blocks (FIFOs, credit counters, arbiters, find-first, RAM wrappers, the
line-buffer front end and the reset synchronizer) are in ``rtl/common``. Every
array over 4096 bits sits behind a RAM wrapper, and smaller arrays and every
CAM are flops.

Traffic paths
-------------

A local request enters the on-die port, is routed and checked against the
requester quota of its slice and home, and goes to the requester tracker of
its slice or is retried. The tracker sends it to the packer of the home's
link. The answer returns through that link's unpacker, which steers it to the
tracker by ``txn.slice``, and the tracker passes it to the die through the
on-die port.

A peer's request enters the unpacker of its link and waits in that link's
request FIFO until the home tracker of its slice has an entry for the peer.
The home tracker passes the request through the sequencer, sends its request
to the HN through the on-die port, looks up the snoop filter, and has the
snoop engine snoop the other peers. Gathered data and the HN's data meet in
the home line buffer, from which the grant's beats leave.

Each slice drives the packers through separate sources, so the packer sees
requests from the requester tracker, snoops from the snoop engine, and
responses and beats from both trackers. Toward the die the slice drives
requests from the home tracker and the snoop engine, snoops from the
requester tracker, and responses and beats from all three. The on-die port
spreads outbound traffic over the lanes by credit availability.

Lanes
-----

The on-die port has one lane per link. A lane's data channel moves one beat,
half a line, per cycle in each direction, which is what one link moves. Under
uniform reads with every link loaded, the die side carries about 2.6 beats per
cycle each way against three lanes. A lane's response channel has two message
slots in each direction, because a read costs up to four response messages
toward the die and four toward the bridge (see the rate table). Lanes carry no
meaning, so the port sends each outbound message or beat on any lane with a
credit, and takes inbound traffic from all lanes in the same cycle. Inbound
requests and snoops go to the slice given by their address, and responses and
beats to the slice in their ``txn``.

On-die port
-----------

The port (``acb_odp``) holds the request pipelines and admission. Its
inbound lanes (``acb_odp_in``, with ``acb_odp_rsp_in`` for the response
slots), the forward arbiters, quotas and reservations of the slices
(``acb_odp_alloc``), the retried-requester records and credit grants
(``acb_odp_grant`` over one ``acb_odp_retry`` per class), the commit buffer's
side of the port (``acb_odp_ord``), the routing-error COMPs and their log
entries (``acb_odp_reject``) and the outbound channels (``acb_odp_out``) are
modules of their own.

Each lane's inbound requests pass a pipeline of their own, with three routing
stages (range compare, resolve, check) and the admission check. The resolve
stage also registers the request's slice and whether it is an ordered write or
a fence, so the admission check starts from registers. At admission a
request is forwarded to the requester tracker of its slice, retried, or ended
with a routing error. A slice takes one request per cycle, so lanes that
forward to the same slice in one cycle are served in round robin and the others
hold for a cycle. The forward is registered in the port and reaches the
requester tracker in the next cycle. The slice's quota counts it at admission,
so the tracker has a free entry when it arrives. A resend that holds a
reservation needs no quota. Other requests allocate from the slice's quota
only when no credit grant takes it in the same cycle, because the quota pool
takes one allocation per cycle. A
routing error is passed to the register log in the first cycle in which the
admission check finds it, as a count of the errors found in that cycle together
with the address, txn and agent of the first of them. A flag per lane marks the
error at the check as counted, so it is neither counted again nor forwarded
while it waits. Its COMP is taken one per cycle for ``ROUTE_ERRS``. An age
matrix of the lanes keeps the COMPs in arrival order, lowest lane first within
a cycle, and an older error whose lane FIFO is full holds back the younger
ones. An ordered routing error takes the cycle first, but a flag set when it
passed over a COMP that could be taken keeps the ordered requests from the
commit buffer in the next cycle, so the two alternate.

Retried requesters are kept per class, a home and slice, in a queue of 64
agents, which takes one push per lane per cycle in lane order. The pushes are
registered at the record and written in the next cycle, and while one is in
that register the class does not show an empty record, so a new request of the
class is still retried behind it. The record's head appears a cycle later, which
delays a credit grant by a cycle only when an entry frees in the cycle after the
retry. Past that, they
are counted per agent and the counted agents are served in round robin. A count
is eight bits wide, and a retry of an agent whose count has reached 247 holds
at the admission check until grants lower it. The limit leaves room for three
cycles of pushes, because the full flag lags the count by a cycle and the count
lags the push by one more. Once a requester is counted,
every later one of its class is counted too until all counts are zero, so the
queue cannot refill ahead of a counted requester. A counted agent is therefore
served before 128 pops of its class (64 records and 64 turns of agents), which
an assertion checks per agent. A spilled grant takes two cycles, because the
head is registered. Each slice sends at most one credit grant per cycle, chosen
in round robin among the homes whose class in that slice has a record and may
allocate. The choice is made every cycle from the quota's registered allocation
flag, so a class is granted as soon as it may allocate, whether an entry freed
or the cap or round changed. The port therefore sends up to four grants per
cycle, one per slice.

Retries and routing errors wait in a four-deep FIFO per lane and grants in a
two-deep FIFO per slice. Both are sources of the outbound response channel,
next to the slices' own responses. Each outbound channel ranks its valid
sources from one rotating pointer and gives the open slots to them in rank
order, the lanes visited from a rotating start and a lane's slot 0 before its
slot 1. A lane opens as many slots as it holds credits, up to two on the
response channel and one on the others. The pointer then moves past the last
source served, so a waiting source is passed by every other source at most
once. The rank is a prefix count of the valid sources, so filling six slots
costs one count and one compare per slot rather than six chained searches.

The messages the port makes itself start from zero and take only the fields
below, so the request's other fields (``device``, ``granted``, ``src_socket``)
never reach the die. The fields of a lane's answer are set in the cycle its
admission check decides, next to its opcode, and the answer is written into the
lane FIFO.

=================== ==============================================================================
Message             Fields set
=================== ==============================================================================
RETRY               ``txn``, ``agent``, ``addr`` and ``dst_socket`` (the home, or the own socket
                    for an order retry of a FENCE or of a write with a routing error),
                    ``ordered`` for an order retry, ``ord_src`` and ``ord_seq`` of an ordered
                    write or FENCE
routing-error COMP  ``resp`` ``RESP_ERR``, ``txn`` and ``agent``, with ``ordered``, ``ord_src`` and
                    ``ord_seq`` for a stamp 32 or more ahead
CREDIT_GRANT        ``agent``, ``dst_socket`` the home and ``txn`` with the slice
order grant         ``ordered``, ``agent``, ``ord_src``, ``ord_seq``, and ``dst_socket`` and
                    ``txn`` as for a credit grant, or the own socket and ``txn`` 0 for a FENCE
                    or a write with a routing error
released COMP       ``resp``, ``ordered``, ``txn``, ``agent``, ``ord_src``, ``ord_seq`` and
                    ``rtxn`` (see "Commit buffer")
=================== ==============================================================================

Inbound responses enter a FIFO per lane that takes both slots in one cycle and
holds the lane's 32 credits, 4096 bits in flops. Each cycle the first message of every lane goes to
its slice on port l, the port of its lane, which no other first message uses.
The second message of a lane then takes a free port of its slice, lanes in
order, or waits one cycle, when it is first of its lane. The head of a lane
therefore leaves every cycle, and a message waits at most one cycle per
message queued ahead of it on its lane. The messages are registered toward the
slices, and the lane's credits (0 to 2) return as they leave the FIFO.

A class's grants wait while any RETRY of that class is still in a lane FIFO.
Without this, an entry freed just after a retry would let the grant leave
ahead of the RETRY it answers, and the CD would see a grant for a request it
does not yet know was retried. A count per class of queued RETRYs (not order
retries) is enough, because records of one class are granted oldest first.
The slice of a queued RETRY is taken from its address as it leaves the FIFO.

When the die offers more reads than the links carry, almost every read is
retried once, and each read then costs four response messages toward the die
(GRANT to the CD, ACK to the HN, RETRY and CREDIT_GRANT), 5.2 per cycle at the
target against six slots.

Commit buffer
-------------

The commit buffer has a requester part (``acb_icb``) inside the on-die port
and a home part (``acb_icb_home``) shared by the home trackers of every slice.

The requester part keeps per source the expected stamp, a reserved slot and
whether that reservation holds the slot alone, the count and home of its
outstanding writes, whether its last accepted write is still pending and for
how many cycles it has waited (counting to 16), and its link numbers per home.
A write behind a pending predecessor holds its lane while that count is below
16 and then gets an order retry. Every lane shows the source and stamp of the
write at its admission check to the buffer, which gives the order retry to each
lane whose source has reached 16 without waiting for the lane's turn, so
round-robin presentation and the turns with routing-error COMPs do not lengthen
the hold. The retry is taken only while the lane's FIFO has room. The
predecessor stops being pending when a link reports it transferred or when the
source's count of outstanding writes falls to zero. The flag is cleared only by
the link reports, and a count of zero masks it. Its order grant is offered only
once the predecessor is no longer pending, so a granted resend never holds.
Order-retry records are kept per source and stamp position (32 per source) as a
valid bit, the home and a kind that also carries the slice, in flop arrays of
at most 4096 bits. The record at each source's expected stamp is also kept in
flops of its own, which the order grant reads instead of the window. Every
write of a record (an order retry at the lane's turn, one given without a turn,
the clearing by an order grant and reset) also writes the copy when it falls on
the stamp that will be expected in the next cycle. An acceptance loads the copy
from the next stamp position together with any write to that position in the
same cycle, so an order grant can still be chosen in the cycle after its
predecessor is accepted. An assertion compares the copy with the record every
cycle.
Grants go to the sources in round robin, one per cycle, and take the slot pool
before the port's own requests.

The 128 slots hold the CD's txn, agent and stamp. Because a source's requests
are accepted in stamp order, its slots form a list in stamp order, and only the
head of each list can be released. A completion marks its slot, and one head
whose completion is in is released per cycle, the two halves of the slots in
turn. When heads of both halves are ready, the half that did not release last
goes, and before the first release after reset the upper half (slots 64 to 127)
goes first. A FENCE and a write ended with a routing error are complete when
accepted. Slot quotas use the QoS block of the trackers without weights, with
one class per home and one for fences and routing errors. A slot keeps the
class it was taken for, so a write whose home is fenced between its order grant
and its resend frees a slot of its home. A released COMP carries its slot in
``rtxn`` (unit RT), except for a write ended by the routing check, whose COMP
carries ``rtxn`` 0 like every other routing-error COMP. That write is counted
as a routing error when the buffer accepts it, because the slot keeps no
address for the register log.

The port presents one ordered request per cycle to the buffer, the lanes with
an ordered request at admission in round robin. A lane is presented only while
its local FIFO has room, because every outcome but acceptance pushes a RETRY or
a COMP. A write without a routing error also waits while its agent's count in
its class is at the limit above, because its entry retry is recorded with the
retried requests of the class. A full record queue does not hold it, since the
entry retry is then counted per agent. A FENCE has no class and never waits for
one. A write that could take a requester entry but loses its slice to another
lane in that cycle is not presented, so it holds instead of getting an entry
retry. A forwarded write carries its slot in ``txn`` and its link number in
``ord_seq``. An entry retry is recorded with the retried requests of its class,
like any other retry.

An order grant for a write reserves a requester entry only when a new request
of its class would get one in that cycle, that is when the class has an entry
free and no retried request of the class waits, so a write never passes a
request recorded before it. Such a grant takes the slice's allocation before
the credit grants, and a credit grant waits a cycle when an order grant takes
its slice. Otherwise the grant reserves the slot alone, and the buffer marks
the source. The port admits a resend of a marked source like a new request, so
it draws on no reserved entry of the slice and is not taken for ``granted`` 1
without a reservation. If no entry is free by then, the resend gets an entry
retry, keeps its slot and is recorded behind the retried requests of its class,
so the write neither passes them nor waits for the records to empty. Like
credit grants, order grants wait while an order RETRY is still queued toward
the die. Order grants and held COMPs have a FIFO and a response source each.

The requester tracker keeps ``ordered``, ``ord_src`` and the link number per
entry, copies them into the link request and marks its WR_GO and COMP with
them, the slot standing in ``txn``. The port takes one ordered COMP per cycle
from the tracker sources into the buffer, and lets one ordered WR_GO per cycle
leave with the CD's ``txn``, agent, source and stamp read through the slot.
Each link packer reports the ordered writes in the flit it transfers, with
their sources, one report per flit slot, and the buffer clears the pending
flag of each reported source. A packer that drops a fenced peer's requests
reports none of them. The packer sets a flag per slot for an ordered write as
it loads its output register, and the report is that flag gated by the
transfer, with the source read from the held flit. The path from
``link_tx_ready_i`` to the pending flags then holds only that gate and the
buffer's decode of the source.

The home part holds the next number per peer and source. Each home tracker
keeps ``ordered``, ``ord_src`` and ``ord_seq`` per entry and shows one ordered
write that waits for the HN to the home part per cycle, picked in round robin.
The pick moves on while the shown write is not in turn, and once it is, the
write joins the HN request arbitration and stays shown until it goes. The
issue port is a register, so it pulses in the cycle after the HN arbitration
took the write. In that cycle the tracker shows the issued write again from a
register of its own, and the home part finds it in turn once more and advances
its expected number. The turn is registered with the entry it was given to, so
the write joins the arbitration in the cycle after the home part answered, and
the answer never reaches the issue port in the same cycle. The pick of ordered writes moves on
only while the write it shows is not in turn, and it stays on a write that is
in turn until the write is issued or loses its want (a fence of its peer), so
a write in turn is never passed over. A turn is kept for one cycle and only for
the entry it was given to, so a pick that lost its want finds no turn. Per
slice, a write is shown in one cycle, answered in turn, joins the arbitration
in the next and is issued when the HN arbitration takes it. The issue reaches
the home part in the cycle after, and the pick shows the next write in the
cycle after that, so a slice issues at most one ordered write in four cycles
(see "Rates").

Sequencer
---------

The sequencer is a CAM over the line addresses of the slice's active home,
requester and snoop-engine entries. Every new transaction looks up once. The
home side has a lookup port for peer requests and a port of its own for
evictions, so an eviction takes its stamp in the cycle it is created even when
a peer request looks up in the same cycle. The requester side has one port for
local requests. Compare and match reduction take two stages, and allocations
in flight are forwarded, so back-to-back requests to one line are caught.

The first transaction on a line owns it. Later ones are parked with a stamp.
When the owner releases the line, the parked transaction with the oldest stamp
is woken and owns it at once. A request waits only for older requests of other
peers, at most one older eviction and, while the home has not yet taken the
ACK, the previous request of its own peer, whose round has already begun. At
four sockets it is therefore granted within four rounds.

The stamp order is kept as a chain per line rather than as stamp values. Each
entry holds a valid bit, an owner bit, a linked bit and the index of the next
entry on its line. A lookup that finds its line busy links behind the line's
tail, which is the only valid and unlinked entry of the line, so a chain runs
from the owner to the youngest member in arrival order. Two lookups in one
cycle arrive in port order, with the tracker's port first. A release clears the
owner's entry and, if it was linked, sets the owner bit of the next entry and
reports it as woken in the following cycle. Taking the line at a release is
therefore one register read, with no search for the oldest entry, and a wake
and a new lookup of the same line can happen in the same cycle. A tail
released in the cycle of a lookup's reduction leaves the line free, and the
lookup becomes its owner. Because every transaction looks up exactly once, and
on-die snoops never enter the chains, no path can put a younger transaction
ahead of an older one.

The checks keep the stamps that the chains stand for. A newcomer takes the
youngest stamp on its line plus one, or a free-running count when the line is
free, so the stamps of one line span fewer than ENTRIES values. They are
ID_W+2 bits wide and compared modulo their range, which is correct across wrap
because the span stays below half the range. Concurrent assertions check that a
lookup parks exactly when its line is busy, that the woken entry has the oldest
stamp among the parked entries of its line, that no release leaves parked
entries without an owner, and, at the home sequencer, that no peer request sees
more than NUM_SOCKETS rounds. The requester sequencer has no round bound,
because any number of local requests may share a line there.

A peer request counts the rounds of its line that begin in or after its lookup
cycle, up to and including its own. The home tracker and the snoop engine
report, per entry, whether the owner's round has begun, on an input that only
the checks read and that is a constant in synthesis. The report is set as
listed below and stays set until the release.

=============================================== =====================================================
Owner                                           Round reported as begun
=============================================== =====================================================
RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE, RD_DEVICE   once its request to the HN has left the entry
WR_DEVICE, WB_DIRTY                             once WR_GO to R has left the entry
WB_CLEAN and any other opcode                   once its COMP has left the entry
eviction                                        from the start of its back-invalidations, or once its
                                                writeback has left when no peer holds the line
=============================================== =====================================================

Each rise of an owner's report adds one to the count of every entry on the
owner's line. A rise in the compare or reduce cycle of a lookup counts for the
newcomer as well, because the newcomer is not yet valid in those cycles. A
round that began before the lookup is never counted, even while it lasts. This
matters when a peer's next request for a line looks up before the home has
taken the ACK of its previous one, which can happen because the link does not
order its channels and the ACK can wait in the response buffer.

The count can fall short of the specification's count but never exceed it.
Rounds that begin between the cycle in which the request's flit is received
and its lookup are not counted, and the report of an eviction rises when its
back-invalidations start, which can be before its first SNP_INV leaves. This
is a limit of the check, and the bound at the ports is checked by the
top-level tests. Evictions are not checked, because the specification gives no
bound for them.

On-die snoops and the ordering rules
------------------------------------

An on-die snoop from the HN takes an own entry of the snoop engine and a CAM
lookup, but no stamp and no round. The home tracker marks each entry as
"before HN grant" from its lookup until its HN grant arrives, and every
writeback and eviction entry as "toward the HN" for its whole life. The snoop
reacts to the entry that owns its line as follows.

================================= ===================================================================
Owner of the line                 Snoop
================================= ===================================================================
none                              runs at once
read before its HN grant          runs at once, because the HN holds that read behind this snoop
read after its HN grant           waits for the entry to free, because the entry now depends only
                                  on peers
peer writeback, data in           answered from the writeback's line buffer
peer writeback, data not in       waits for the beats, then as above
eviction, from its ``LOOKUP``     waits for the eviction's back-invalidation answers, then is
                                  answered from the eviction's buffer with the bridge left I
eviction waiting for a late COMP  runs at once, as beside a parked eviction
================================= ===================================================================

Parked transactions are never considered, because they have sent nothing
yet. A read that a snoop passed reads the snoop filter only after its HN grant, so
it acts on the record the snoop left. A writeback or eviction that a snoop
answered from its buffer still runs, and the HN drops its data as stale.

The snoop engine (``acb_snp``) contains the gather (``acb_snp_gather``), the
on-die snoop entries with their intake (``acb_snp_die``), the eviction entries
(``acb_snp_evict``), the four schedulers of the own entries with the registers
they load toward the snoop filter, the HN and the line buffer
(``acb_snp_sched``), the hold store (``acb_snp_hold``) and the narrowing of
hold sets (``acb_snp_prune``).

An on-die snoop that finds a record writes it back whether or not an eviction
of its line exists. When the record is in the victim buffer, the write lands
there and the entry stays until the eviction's ``VB_FREE``, also when the
write empties it. An eviction that owns the line does its ``LOOKUP`` only once
no snoop of the line is between its lookup and the answer to its write, so
the eviction reads the record as the snoop left it, and so does a read, a
writeback or a later snoop that comes first. None of these readers finds a
peer that the snoop invalidated, or an owner whose answer it took as poison.
The write costs the bank one read cycle, as any ``UPDATE`` of a buffered
record.

An eviction that owns its line in the sequencer is counted as running by the
snoops of the line from the cycle it leaves for its ``LOOKUP``. It stays in
its ready state while a late COMP of its victim-buffer entry is outstanding,
and such an eviction is not counted, because that wait depends on the HN.
The snoop then passes it as a parked eviction. Both decide from registered
state. In the cycle the snoop passes the eviction the late flag is still set,
so the eviction stays, and from the next cycle on it waits for the snoop's
record write.

After SNP_SHARED the write clears the present bit of every peer that the
gather reports gone and of a writing peer whose answer was taken from its
writeback. The latter is kept per entry from the lookup, so the write of the
picked entry adds no compare.

Each on-die snoop entry keeps a match vector over the home entries of its
slice. At intake the snoop's line is compared with the line of every home
entry, and from then on the vector follows the home entries' allocations and
frees. An allocation reaches the vectors through a register, one cycle after
the home tracker makes it. In that cycle the allocated entry's bit is taken
from a compare of the registered address with the snoop's line, so the entry
states, the hold store and the home tracker read the same vector as they
would with a compare in the allocation cycle. A snoop and a request of one
line therefore always see each other.

Snoop filter and victim buffer
------------------------------

A slice holds two banks selected by ``la[2]``. A bank keeps one single-port
RAM per way, each holding S sets of tag and record, so a lookup reads every
way at once and an update writes one way without a mask. The tag keeps the
slice-hash bits ``la[1:0]`` as its low bits. The tree pseudo-LRU bits of a set
are in their own single-port RAM per bank. The tree has the ways as its leaves
in index order, so ways 2i and 2i+1 have the same parent node. After reset the
unit writes every way of every set with an all-zero word, which is invalid and
unpinned, one set per bank per cycle, and raises ``sweep_done_o``.

The unit has two request ports, port 0 for the home tracker and port 1 for the
snoop engine (the port count is a parameter of the unit). Each port takes one
operation per cycle and answers it three cycles later, in order, on its own
response port. Operations on different banks proceed in the same cycle. A bank
takes one operation per cycle, and the oldest request to it goes first. Of two
requests that arrived in the same cycle the one on the higher port goes first.
A tracker access registered after an engine update therefore never reaches the
bank before it.

=============== ======== ==============================================================
Operation       Ports    Effect
=============== ======== ==============================================================
``LOOKUP``      both     returns the record and marks a way hit as recently used
``ALLOC``       0        as a lookup, and a miss takes a way with an empty record, the
                         way is pinned for the read (see below)
``UPDATE``      both     writes the record, and an empty record frees its way
``VB_FREE``     both     frees the victim-buffer entry of the line (used by evictions)
=============== ======== ==============================================================

Every operation answers with the record it found, except an ``UPDATE`` that
writes a pinned way without reading it, which answers a hit with the record it
writes.

An operation costs the bank of its line one RAM cycle for its read and one for
its write. The read is skipped when the operation and its id show that the
answer does not need the ways:

=============================================== ===== =====
Operation                                       Read  Write
=============================================== ===== =====
``ALLOC``, answered without retry               1     1
``ALLOC``, retried                              1     0
``LOOKUP`` of an eviction                       0     0
``VB_FREE``                                     0     0
``UPDATE`` of a pinned way by its read          0     1
``UPDATE`` of any other record in a way         1     1
``UPDATE`` of any other buffered record         1     0
``LOOKUP`` of a way, hit                        1     1
any other ``LOOKUP``                            1     0
=============================================== ===== =====

The snoop engine sends the ``LOOKUP`` and ``VB_FREE`` of an eviction on port 1
with the id ``EVICT_ID_BASE`` + k (4 + k in the slice), where k is the
eviction's buffer entry, which it has from its creation. The buffered record
stays in entry k until that ``VB_FREE``, so stage 0 skips the read from the op
code and an id compare against constants. A read's ``UPDATE`` skips it by the
pin table, a one-bit read by the request id. Neither decision waits for the
buffer compare, whose reduction over 96 entries ends in stage 2, and the
path into a RAM enable holds no more than the pin-table read, the bank
arbitration and the bank's port priority. Any other ``LOOKUP`` or ``UPDATE``
reads the set, even when its line is in the buffer, and an ``ALLOC`` always
reads, because an operation ahead may free the buffered record and leave the
allocation a new line that needs the set. An assertion checks that an
eviction's id names the entry that holds its line.

A read with its eviction therefore costs three cycles: the read and write of
its ``ALLOC``, the write of its ``UPDATE``, and nothing for the eviction's
``LOOKUP`` and ``VB_FREE``. A read that takes no pin costs four, because its
``UPDATE`` reads the set.

Pinned ways
~~~~~~~~~~~

Each way holds a pin bit beside its tag and record. A read's ``ALLOC`` sets it
on the way of its line, and stage 0 keeps the way in a pin table indexed by the
request id (``PIN_IDS`` entries, one per home entry of the slice). The read's
``UPDATE`` with the same id finds the pin in the table in stage 0, writes the
way in stage 3 with the pin clear and reads nothing. The table is written with
the answer to the ``ALLOC``, so the ``UPDATE`` must come in a later cycle,
which the home tracker's request register ensures. The rules are:

* The victim choice never takes a pinned way. It takes an invalid way first,
  else the pseudo-LRU way if that way is neither pinned nor lists a held peer,
  else the first way that is neither, else the first way that is not pinned.
  A way that is not valid counts as unpinned whatever its pin bit holds, and a
  write that sets the pin bit always sets the valid bit.
* At most ``SF_WAYS`` - 1 ways of a set are pinned. An ``ALLOC`` whose way
  would be the last unpinned way of its set allocates it unpinned, so an
  allocation never waits for pins and a victim always exists.
* An ``ALLOC`` takes no pin when it finds the line in the victim buffer, when
  the line's way is already pinned, or when the record lists a held peer. A
  read held for a fenced peer then holds no way while it waits, so a fence's
  hold cannot fill a set against reads outside its hold set.
* An ``ALLOC`` with an id of ``PIN_IDS`` or more takes no pin.
* An ``UPDATE`` without a pin table entry reads the set first, and writes the
  pin bit clear.
* No ``UPDATE`` other than the read's own reaches a pinned way. The read's home
  entry owns the line in the sequencer until it is released, so a writeback or
  a second read of the line waits behind it. An on-die snoop of the line waits
  for the entry to free once the read has its HN grant (see "On-die snoops and
  the ordering rules"), and a snoop that ran before the grant wrote its record
  before its answer let the HN grant the read. Lookups of a pinned line are
  allowed. An assertion in each port checks that an ``UPDATE`` that reads
  never hits a pinned way.

The home tracker sends the ``UPDATE`` on both paths that end a read after its
``ALLOC``: the ACK and a fence of the requester. Only a COMP from the HN
carries ``RESP_ERR``, and a COMP or an HN timeout ends a read before its
``ALLOC``, so a read that errs holds no pin. An assertion in each home entry
checks that a read between its ``ALLOC`` and its ``UPDATE`` has no error and
that the entry is not released before the ``UPDATE`` is answered.

A reset clears the pin table, and the sweep writes every pin bit clear, so a
reset in mid-traffic leaves no pinned way without its read. The checks keep a
copy of the pin bits as stage 3 and the sweep write them. A pin is set only on
a way that is not pinned, a read's ``UPDATE`` writes only a pinned way, and
the number of pinned ways equals the pin table's entries plus the ``UPDATE``
operations in flight that have cleared theirs. Every pinned way therefore has
exactly one pin-table entry.

The pipeline has four stages. The unit is split into ``acb_sf`` (arbitration,
banks and stage 0), ``acb_sf_port`` (stages 1 to 3 of one port) and
``acb_sf_vb`` (the victim buffer).

===== ======================================== ============================================
Stage Ways                                     Victim buffer
===== ======================================== ============================================
0     pin table read, bank read unless the     line compare against every entry and
      op code, id and pin table make it        against the buffer writes of this cycle
      needless, set matches for forwarding
1     tag compare against every way            OR and record AND-OR within each group of
                                               64 entries
2     merge of the operation one ahead, way    pick of the group, merge of the operation
      and victim choice, pin choice            one ahead
3     RAM and buffer writes, pin table write,  free-entry group pick, retry
      response
===== ======================================== ============================================

The buffer compare of stage 0 gives the entries that hold the line once the
writes of that cycle are done. Writes in the next two cycles come from the two
operations ahead in the pipeline. Only an operation in the same set can move
or change the line's record, by updating or freeing it or by inserting it as
the victim of the way the line was in. Stage 0 compares the line of the
operation in stage 2 against the request's line, and stage 1 takes the tag
compare before it merges the write of stage 3, so both kinds are known without
a second wide compare. Such a write replaces the reduced result (hit and
record) and selects the entry vector, which is kept alongside for the writes
of stage 3. No stage holds more than one wide compare, and a reduction over
more than 64 entries takes two stages.

A bank holds one write behind a read and performs it in the first cycle without
a read. A bank that holds a write and receives another takes no read in that
cycle. It is busy for at most three cycles in a row and then free for at least
three. A request therefore waits for at most one older request of the other
port and one such busy run, which is four cycles at most.

Because a bank has at most one operation in each stage, an operation forwards
from the operations ahead of it in its bank whichever port they came in on: the
write the bank holds and the write in stage 3 before the tag compare, and the
operation one ahead after it. The set matches for the first two are taken in
stage 0, which leaves the tag compare as the one wide compare of stage 1.

An allocation in a full set moves the victim's record to the victim buffer
and reuses the way in the same operation. The buffer holds ``SF_VB_DEPTH`` (96)
records of 50 bits (valid, line and record), 4800 bits per slice, in flops.
Every port compares it in full each cycle, so it could not be a RAM in any
case. The unit reports the victim's line, record and buffer index, and the
snoop engine creates the eviction. At most one victim enters the buffer per
cycle, because only port 0 allocates. A buffered record stays until its
eviction ends with ``VB_FREE``, also when an update empties it, because the
eviction owns the entry until then. ``VB_FREE`` reads no RAM and leaves the
bank cycle to a held write. When the buffer is full, an allocation is answered
with retry and writes nothing, not even the pseudo-LRU bits, and the home entry
repeats it. Evictions never wait for allocations, so the buffer always drains.

The free entry is searched in the next state of the valid bits, one find-first
per group of 64 entries into registers, and stage 3 picks the first group with
a free entry. The room and the entry are therefore known early in stage 3,
which the buffer compare of stage 0 needs for that cycle's writes.

An eviction holds its buffer record from its allocation to its ``VB_FREE``,
which covers the snoop round trip to the peers and the writeback to the HN,
about 220 cycles. A slice therefore sustains ``SF_VB_DEPTH`` / T evictions per
cycle for an eviction life of T cycles, 0.44 at 220 cycles.

Line buffers
------------

Each slice side (home and requester) has a line buffer of two beats per
tracker entry, built from 1R1W banks, three on the home side and four on the
requester side. Beat slot ``s`` is placed in bank ``s mod B``, row ``s / B``,
and the home side reads both from constant tables, so no divider is built.
Both sides use the same front end (``acb_lb_front``), which takes one write
and one read per bank and cycle, each chosen in round robin among the ports
that want that bank. A read returns its word in the cycle after its grant.

A link beat waits at the head of its link's data staging FIFO in the unpacker,
which offers it to the slice and side that its ``txn`` names. The beat leaves
the FIFO in the cycle its bank grants the write, and only then frees its link
credit. Because the FIFO holds ``LINK_CREDITS_DAT`` beats and a beat is
nowhere else between the link and its bank, no beat can be lost. Die beats
are staged the same way, in one FIFO of ``ODP_CREDITS_DAT`` (32) beats per
lane in the on-die port, whose head is offered to the slice and side that its
``txn`` names. The head leaves in the cycle its bank grants the write, and the
port frees the lane credit only then. The FIFO therefore holds every beat of
its lane between the die and the banks and cannot overflow however long a bank
is busy. Staging per lane, slice and side is not kept, because it would take
24 FIFOs of 32 beats that are mostly empty. The credit loop takes about five
cycles without contention (two to reach the head, one for the grant, two for
the return), well inside the 32 credits, so a lane moves a beat per cycle.

A fenced peer's unpacker drops the beat at its head without a grant, so a
link port's valid can fall while its beat waits for the bank. The front end
takes a beat only in the cycle it grants it, so nothing of the dropped beat
remains. The front end's hold and wait assertions allow exactly that case, and
read the slice's fence bits for it. No logic reads them.

A bank write waits on nothing but that bank's write arbitration. A link head
whose bank is busy holds back the beats behind it, but it is written within
one round of the bank's write ports, so the blocking cannot deadlock. The same
holds for a die lane's head. A concurrent assertion checks that every waiting
port is written within that round, which is six cycles with four sockets.

At full load a slice side needs about 1.3 beat writes and 1.3 beat reads per
cycle. Three or four banks leave room for bank collisions. Each link and each
die lane moves at most one beat per cycle into its staging FIFO and out of it.

RAMs and macros
---------------

Counts are for the default build. Smaller builds map to flops where an array
is 4096 bits or less.

======================== =================================== ====================== ======
RAM                      Organization                        Macro                  Count
======================== =================================== ====================== ======
snoop-filter ways        8 banks x 16 ways x 2048 x 39       ``fakeram7_2048x39``   128
pseudo-LRU               8 banks x 2048 x 15                 ``fakeram7_2048x39``   8
home line buffer         4 slices x 3 banks x 131 x 289      ``fakeregfile_128x64`` 120
requester line buffer    4 slices x 4 banks x 60 x 289       ``fakeregfile_128x64`` 80
link data staging        3 links x 128 x 328                 ``fakeregfile_128x64`` 18
die data staging         3 lanes x 32 x 309                  ``fakeregfile_128x64`` 15
======================== =================================== ====================== ======

A line-buffer word holds the beat, its byte enables and the poison bit. A home
line buffer has a line for each home entry (96), each on-die snoop entry (4)
and each victim-buffer record (96) of its slice, 392 beats over three banks,
so each bank takes two macro rows of five. A requester line buffer has the 192
beats of its 96 entries and 48 for its remote-snoop entries. A staging word
holds the whole beat with its tag (link and die) and, on the link, its GRANT
tag, so no tag is kept in flops. A die staging FIFO of 32 words takes one
macro row of five macros.

A snoop-filter word holds the valid bit, the pin bit, the tag and the 9-bit
record (3 presence bits, owner valid, 2-bit owner, 3-bit state). The tag is
``{la[39 : 3+log2(S)], la[1:0]}`` of 39 - log2(S) bits, so the word has
50 - log2(S) bits for S sets per bank:

========= ========== ======= ===== ===== ===== =============================
Build     SF_ENTRIES SF_WAYS S     Tag   Word  RAM of a way in a bank
========= ========== ======= ===== ===== ===== =============================
default   262144     16      2048  28    39    one ``fakeram7_2048x39``
three     65536      16      512   30    41    two macros side by side
two       4096       8       64    33    44    flops
small     1024       4       32    34    45    flops
========= ========== ======= ===== ===== ===== =============================

The default word fills the 39 bits of the macro with no spare bit. A build
with S of 1024 (SF_ENTRIES/SF_WAYS of 8192) has a 40-bit word, which the pin
bit took past one macro, so it needs two macros per way and bank.

Links and flits
---------------

The unpacker of each link holds a request FIFO and a snoop FIFO of 64
messages, a response buffer of 128 and a data staging FIFO of 128 beats, which
match the credits it advertises. A credit is away for a whole credit loop of
about 118 cycles at a link latency of 54 cycles each way (the message's
transit, the unpacker, the return in a flit header and its transit back). At
the data-slot target with a full filter a link direction carries 0.43 requests,
0.43 back-invalidations and 0.86 responses (ACKs and answers to
back-invalidations) per cycle, which keep about 51, 51 and 101 credits in
flight. It returns a credit when the slice takes a snoop or response, when a
beat is written into its line-buffer bank, and for a request when the request
leaves the FIFO for a home entry. A peer that floods therefore fills only its
own request FIFO.

The data staging FIFO keeps each beat with its tag and GRANT tag in one RAM
word (328 bits) and feeds a two-entry flop head from registered state only. A
bank grant then pops flops and never reaches the RAM address, at the cost of
one cycle of latency.

The unpacker checks each flit in its input register. It decodes the opcode of
every valid slot, checks that a response or beat names a unit that takes it
from a link and that no slot holds a GRANT, checks that the GRANT tag is set
exactly on beat 0 of read data, and compares the messages of each
VC with the credits the peer still holds. That count rises when the packer puts owed credits into a flit
and falls with every message or beat the unpacker accepts. An overflow is
therefore seen in the flit that causes it, before any buffer fills, and the
message FIFO banks and the staging FIFO never overflow (concurrent assertions
check both). A flit that fails a check is dropped whole, and the error goes to
containment in the same cycle, which fences the peer in the next. The packer
registers the credit field of each received flit itself, in the same cycle as
the unpacker's input register, and compares the return with its count before
that cycle's sends. A healthy peer can never pass that count. The compare is
made a cycle ahead, on the next count and the field being registered, and its
result is registered, so the error is reported in the same cycle as before and
leaves a flop. A return that would pass the receiver's buffer size is not
counted.

Responses and beats that pass the unpacker are checked against the entry they
name. The requester tracker, the home tracker and the gather of the snoop
engine each look up the entry of a response in the cycle the slice takes it.
A response for an entry that does not wait for it from that link changes no
state, and the result is registered. Requester beats are checked in the
requester tracker. Beat 0 passes only while its entry still waits for its
answer and its GRANT tag has ``RESP_OK`` and a state the read can be granted,
and beat 1 only while the entry has had no COMP. A COMP with ``RESP_OK``
passes only with a state its entry can be given (E or M for a CLEAN_UNIQUE,
any for a write), and a COMP with a ``resp`` of 2 or 3 never passes. The set
of states an entry can be given is decoded from its registered opcode ahead of
the lookup, so the tag check and the COMP check each add only a select by the
incoming state. The tracker takes the
GRANT of beat 0 in the cycle the bank accepts the beat, as one more answer
source per link beside the link's response, so an entry's answer is chosen from
2(NUM_SOCKETS-1) sources. A COMP and a GRANT tag for the same entry in one
cycle are a protocol error, and the COMP is taken. Home-side beats are
checked in the slice against the waiting entries that the home tracker and the
gather export. A rejected beat is not offered to its bank and stays at the head
of the staging FIFO until the fence drains it. The registered results of the
slices are ORed per link into the unpacker's error output. A rejected response
has already freed its credit, but the peer is fenced two cycles after the
slice took it, and the packer cannot send that credit before then.

The gather of the snoop engine also checks the state of a SNP_RESP that names
a waiting slot, in the cycle the slice is offered the answer. A one-bit flag
per slot, set when its snoop is SNP_SHARED, is read by the answer's index
beside the slot's pending bits, and the answer passes with state I, or with S
or O when the flag is set. A refused answer changes no slot, so the slot still
waits for that peer until the fence. The refusal is registered apart from the
idle result and leaves the slice in the next cycle as a state-error bit per
link (``link_state_err_o``), beside the idle-entry bit. The top level ORs the
state-error bits over the slices. The bit of a peer that is not fenced and has
no unpacker error in that cycle goes to containment with the protocol errors
and to the error log and counters as code 8. Containment fences the peer in
the cycle after, two cycles after the slice was offered the answer, so a peer
logs and counts at most one of codes 2 and 8, and the timeout, link-down and
software causes of that cycle give way to it.

The packer keeps per-VC queues fed from the four slices, each queue in two
interleaved banks so that two messages of one VC can leave in one flit. It
fills a data flit's body with a beat and its two header slots with messages,
responses first, then snoops, then requests. A request without a credit is
set aside. When no beat is at the head of the data queue, the packer spends a
message flit only if the waiting messages would not fit in the header of the
beat entering the queue in that cycle. Otherwise it sends nothing for a cycle,
and the messages leave with the beat in the next, because the beat then is at
the head and its credit is held. A message flit carries up to four messages.

Every output of the packer leaves a flop, apart from the flit valid (see
"Pipelining"). The readies toward the slices are registered. In each cycle the
arbiter of a VC picks, among the sources valid in that cycle, the one to take in
the next, and only when the VC's queue will have room then, counting the pushes
and pops of the current cycle. A ready is therefore no promise that the source
is valid, and a source moves its message only on valid and ready together (all
slice sources did already). A source that stays valid is picked again at once,
so one source streams one message or beat per cycle, and two sources
alternate. A message waits one cycle longer than before to enter the queue.
While the peer is fenced every ready is set and what is taken is dropped, and
the cycle after a fence falls still drops, because its readies were set under
the fence.

The reports of a transferred flit leave registers in the cycle after the
transfer: the ordered writes it carried with their sources (to the commit
buffer) and the flit and data-flit counts. The credits that a loaded flit takes
from the unpacker's owed count are registered too, so the unpacker takes them
off a cycle later. The count it shows in that cycle still holds them, and the
packer subtracts its registered copy before it puts owed credits into the next
flit. No credit is sent twice or later than before.

The home tracker never sends a GRANT as a message. Its GRANT fields go with
the line-buffer read of the line, and the reader puts them beside beat 0 in
its output queue, from which they travel as the beat's GRANT tag through the
packer's data queue into the flit. Concurrent assertions check that no GRANT
message leaves the packer or the unpacker, that the requester tracker takes
no GRANT its read cannot be granted and no COMP with a state its CLEAN_UNIQUE
cannot be given, and that it gives the die no GRANT without data and no GRANT
or CLEAN_UNIQUE COMP with such a state.

Under uniform reads a link direction carries, per read it serves, two data
flits with the GRANT in the first, and per read its socket issues, a request
and an acknowledgement. With a full filter every read also causes an
eviction, which adds a back-invalidation and its answer per read on each
direction. That is 1.72 messages per cycle at 0.43 reads per cycle, against
2.28 slots: two header slots in each of 0.86 data flits and four in each of
0.14 message flits.

QoS and partitioning
--------------------

Home entries per slice are split per peer into a reserved floor and a shared
pool, with a cap on each peer's total. Requester entries per slice are split
the same way per home. Each pool is one ``acb_qos`` instance, whose
allocation permission is registered a cycle ahead. The line buffer rows and the
on-die credits toward the HN that an entry uses go with the entry. Snoop
entries are reserved outright: RTS entries per link, and snoop-engine entries
for gather slots (one per home entry), on-die snoops and evictions. The engine
keeps one eviction entry per victim-buffer record apart from its on-die snoop
entries. A waiting on-die snoop can depend on a read that waits for an
allocation, and the allocation waits for an eviction, so evictions must never
compete with on-die snoops for entries.

Each ``acb_qos`` instance keeps, beside the use count of each class, a round
count of the pool entries the class has taken in the current weighted round.
A class may take a pool entry while its round count is below its weight, and
the count is cleared for every class once all classes that ask and could take
a pool entry have reached their weights. The allocators pass in which classes
are asking (the front of each link's request FIFO for the home pools, and the
oldest retried requester per home, or the request in admission when no
requester of its home waits, for the requester pools). The permission stays registered a cycle ahead, so the round
count includes the allocation of the current cycle. Several classes may hold
permission at once, and the allocator's own round robin picks among them, so
the pool never idles while an asking class has weight left.

Issue to the HN from the home tracker follows the home-entry pool. The pool
registers, per peer, whether the peer holds no more entries than its floor, and
the issue picker serves those peers with one weighted arbiter ahead of the
others, which have a second. A pass counter gives the second group its turn
once the first has gone ahead of one of its waiting requests the number of
times the specification allows. The picker's output register holds a request
until an on-die credit takes it. When it holds a request of a peer that is now
above its floor and a request of the first group is ready, the held request
moves to a parking register and the new one takes its place. A read of a peer
within its floor therefore waits only for the next credit, even when a
flooding peer's requests took every credit before it. The parked request goes
out before any other request of the second group, and its peer is left out of
the first group while it waits, so the requests of one peer reach the die in
the order they were picked.

The snoop engine's writebacks join this picker as requests of the peer charged
with the eviction. When the snoop filter answers an allocation that displaced
a record, the slice reads the peer of the allocating home entry and the engine
stores it with the eviction, whose index is also the victim-buffer record's.
The engine's writeback register holds the peer beside the message, and the
issue picker takes that register as one more source of the peer, alternating
with the peer's round-robin pick of home entries. Home-entry requests and
writebacks leave the slice through the picker's one output register, which is
the slice's only source at the on-die request port.

The home tracker's snoop-filter port is split the same way. Its scheduler keeps
one grouped picker for the entries of peers within their floor and one for the
others, and serves the second after at most 8 picks of the first in a row. Each
read sends an allocation and a record update through this port, so it is the
first shared unit to saturate when one peer floods a home without the HN
slowing it, and a flooding peer's entries then wait there behind the others.

The packer of link p weights its home-side response and beat sources, which
carry peer p's traffic, by ``WEIGHT_p`` against its requester-side sources,
which carry this socket's. It uses the pointer-based weighted arbiter of
``rtl/common``, in which the source under the pointer keeps the grant for up to
its weight in a row. Requests and snoops on a link each come from one side, so
their sources stay in plain round robin, and the shares of snoops follow the
home entries that cause them.

Containment
-----------

The containment unit (``acb_cnt``) keeps one fence bit per peer and hands
it to every unit that touches that peer. A fence bit is set by a fall of
``link_up_i`` after the link has been up, by a protocol error that the link's
unpacker, its packer or a tracker finds, by a software write or by an expired
wait on the peer, and it is
cleared only by reset. The unit also drives the events of the error log and
the FENCES, TIMEOUTS and POISONED counters. Each slice takes the hold of
fenced lines from a register copy of its own, so the hold reaches the four
slices' snoop engines and home trackers without one shared net.

The register block registers the statistics events before they reach the
counters, so a counter shows an event one cycle after it arrives, and it adds
a cycle's errors to the error count one cycle late while ``ERROR_COUNT`` still
reads the exact total. APB write data and strobes are sampled in the setup
phase and used from those registers in the access phase.

A fence acts at the edges and in the trackers. The unpacker of a fenced link
drops incoming flits and drains its FIFOs without presenting them, and the
packer takes every message and beat the slices offer for that link and drops
it, so no slice waits on a fenced link. The on-die port answers a new request
homed at a fenced peer with a routing error. A resend that holds a
reservation still takes its entry, because the reservation must be used up.

A message or beat that the unpacker offers to a slice and that is not taken
is offered again, unchanged, in the next cycle, except in the first cycle of
the fence of its peer. In that cycle the unpacker lowers every valid of the
link, and the waiting message is dropped. A peer's request can therefore leave
the home tracker's request port untaken only in the cycle its fence bit is set.
The home tracker's allocator grants an entry from the requests of the current
cycle alone, so a dropped request takes no entry, no sequencer lookup and no
count. The only state it reached in the cycle before is the weighted round of
the home pool, which then counted the peer as asking, as it was. Concurrent
assertions in the home tracker check the rule and that a fenced link offers no
request.

Each tracker reacts to the fence bits on its own. A requester entry that owns
its line and still expects its home's answer takes a made-up COMP with
``RESP_ERR``. A write passes that COMP to the CD only once both of the CD's
beats are in the line buffer, as it does with a COMP from the home, because
the CD already has its WR_GO and will still send them. A read whose beats are
cut off marks the missing beats, and its reader asks the line buffer for a
poisoned beat of zero data in their place.
A home entry waiting for a fenced peer's ACK goes on to write its record, and
one waiting for the peer's write data replies with an error and is no longer
offered to on-die snoops as a writeback. An ordered write of the fenced peer
that has its data but still waits for its number ends the same way, unless it
goes to the HN in the cycle of the fence, because the earlier writes of its
source may never arrive to advance the number. The home part of the commit
buffer is not told, and the fenced peer's expected numbers stay as they are.
The gather clears a fenced peer from the snoops it still has to send and the
answers it expects, as an answer of state I. If the fenced peer had announced
data whose beats are missing, the slot completes without them and reports no
dirty data.

Beats of a snooped peer are taken while the peer's answer is pending, because
the data VC may overtake the response VC, and they are written into the
slot's line at once. The slice reports each taken snoop beat with its line,
and the gather counts it, a cycle later, in a two-bit count per slot and link
for as long as that peer has no accepted answer announcing data. An accepted
data answer clears the count, since the beats then belong to the two it
announces. A slot is complete when its seen beats equal the announced beats
plus these counts, so early beats neither hold the slot nor let it end short.
A slot that ends with a count that is not zero holds bytes nobody announced
(the answer was refused, the peer was fenced first, or the answer had no
data), and its results read as poisoned without changing dirty, owned or
gone. The reader then sends poisoned zero beats as for a fenced owner, and the
grant state follows the usual tables. The beat check stops taking a peer's
beats once its count and the beat in flight reach two.

Poison
~~~~~~

Each gather slot is started with the owner named by the record it snoops
from, and the owner is kept only when it is among the peers to snoop. When a
fence finds that owner still owing its answer, or owing beats it announced,
the slot takes it as a dirty answer of state I and marks itself poisoned. A
peer fenced before the slot starts is never snooped and is caught the same
way in the slot's first cycle. The results then read as dirty, not owned and
with the owner gone, so the grant, the writeback to the HN and the answer to
the HN follow their usual tables. The reader that sends the line (the reply
reader of a home entry, the answer reader of an on-die snoop, or the
writeback reader of an eviction, also when an on-die snoop is answered from
the eviction's buffer) asks the line buffer for poisoned beats of zero data.

A poisoned slot completes only after its line has been reported, so the
address is still held when the report is made. A round-robin pick over the
slots reports one line per slice and cycle to the containment unit, which
counts it in POISONED and logs it with code 7. The record write that follows
removes the owner, so a line is poisoned once.

Record writes drop fenced peers from the presence bits once their hold has
ended. While the hold runs, a record write keeps the fenced peer's presence
bit, because the record write of a read that was granted just before the
fence would otherwise release the line from the hold. A fenced owner stays in
the record with its presence bit until a transaction takes its answer as
poison. This covers a writeback of another peer, which does not take the
owner's answer, and the record write of the fenced peer's own read whose ACK
wait ended at the fence, after which its copy may be dirty. The grant state
counts a fenced peer's presence bit as clear.

Hold of fenced lines
~~~~~~~~~~~~~~~~~~~~

The unit keeps one hold bit per peer. It is set at the fence and falls at the
Q-th tick after it, Q being the slack that the remote-home limit leaves above
the home side's worst case. Q is summed from the limit registers over two
registered cycles, so a written limit sets the hold of a fence two cycles
later. The tick count is loaded in the cycle after the fence, less one if a
tick falls in that cycle, so the fence of a cycle drives only the hold bit. Every home entry, eviction and on-die snoop keeps
a hold set. An on-die snoop copies the hold bits when it is taken from the
lane, and an eviction over a marked victim (see below) takes the hold bits
that the victim's presence bits list. A peer request copies them when its
flit is received. The unpacker keeps them beside each request, in banks that
follow the request FIFO's banks, and the home entry takes them from the allocator. An on-die snoop clears from its set, in the cycle after its intake,
every peer that a tracker entry of its line lacks, using the match vector it
already keeps for that entry. Entries that the snoop waits for (those that
drive ``entry_hold_o``) are left out, because they never wait for the snoop.
In the same cycle it clears every peer that a live eviction of its line
lacks, through the address compares it keeps for the evictions.

A new home entry or eviction narrows the sets of the transactions of its line
that are already at the home (``acb_snp_prune``). The allocation and the
creation are registered, and a cycle later their lines are compared with
those of the tracker entries, the evictions, the on-die entries and the hold
store. Each match keeps only the peers of the new transaction's set. A new
home entry's set is read from the tracker entry, which has taken it by then.
An eviction created in the allocation cycle looks up behind the new entry in
the sequencer, so the new entry leaves it alone. A tracker entry's lookup and
hold exit in the cycle of the narrowing read the narrowed set, so a held
entry's set and state change together. A snoop pushed into the hold store in
that cycle is narrowed on its way in, and a snoop in the store's output
register is narrowed again in its ``DIE_MATCH``.

A home entry, an on-die snoop or an eviction
whose snoop-filter lookup finds a peer of its set present and still held
moves to a hold state (``HT_HOLD``, ``DIE_HOLD`` or ``EVICT_HOLD``) with the
record it read, and it resumes where it would have gone once none of those
peers is held. A peer fenced later is not in the set, so a hold ends within Q
ticks of the arrival of whatever it delays. An on-die snoop that meets an
eviction past its snoops is answered from the eviction's buffer without a
lookup, so it waits in ``DIE_WAIT`` instead while the record the eviction read
lists a peer of its set that is held. A writeback whose WR_GO has already gone
is not held. The hold state sends nothing, is not timed and asks
no scheduler, so entries of other lines pass a held one.

While an on-die snoop of a line is held (or still in its lookup), the snoop
engine tells the home tracker, and a home entry of that line keeps its HN
request back, untimed. An entry whose request is already at the HN is not
timed on the HN while the snoop is held, and its HN wait is timed afresh
afterwards, because the HN may have ordered the request behind the held
snoop. The HN wait of an eviction of that line stands still in the same way.
Transactions on the same line wait behind the held one in the sequencer, and
an on-die snoop of the line waits as it does for any read after its HN grant.

Held on-die snoops do not keep their engine entries. A snoop in ``DIE_HOLD``,
or one in ``DIE_WAIT`` that waits for its hold on an eviction's record or
whose line has a tracker entry in ``HT_HOLD`` or an eviction in
``EVICT_HOLD``, is moved to the hold store (``acb_snp_hold``), one
per cycle, and its entry frees. The store keeps 16 snoops per slice in flops,
each with its message fields, hold set, the peers it waits for and match
vectors over the tracker entries and the evictions of its line, which follow
allocations and frees as the engine entries' vectors do. Its vectors also
drive the tracker's HN stand-still and the evictions' one. A snoop whose
peers are no longer held and whose matched transactions are not held is
released into an output register, and the intake takes it ahead of the lanes
into a free entry, where it starts again from ``DIE_MATCH`` with its hold set
kept. It reads the record afresh, because an eviction or a writeback of the
line may have run meanwhile. When the store is full, a snoop that asks to be
set aside clears its hold set instead and goes on. If it waits for a held
tracker entry or eviction of its line, the engine clears that transaction's
hold set in the next cycle as well (``release_hold_i`` of the tracker and of
the evictions), so the engine's entries never wait for a hold.

The snoop filter takes the hold bits as well. In a full set, an allocation
whose pseudo-LRU victim lists a held peer takes the first way that lists
none instead, and it takes the pseudo-LRU way only when every way lists a
held peer. The victim buffer marks the records of held evictions and counts
them up on insertion and down at ``VB_FREE``. While the count is at
``SF_VB_HELD``, an insertion over a held victim is not marked. Only an
eviction over a marked victim gets a hold set, so only those evictions can be
held. Any other eviction has an empty set and clears, through the narrowing,
the sets of every transaction of its line that it may wait for. Held work
therefore never keeps more than a quarter of the buffer.

Timers
~~~~~~

The unit counts a tick every 1024 cycles and derives one step pulse per wait
class (snoop, HN, remote home) from the limits. The tick is registered a cycle
ahead of the count it marks, which is exact because the start signal stays
high once set. The step length and number are
taken from the limit registers every cycle, and the ticks of the step in
progress are compared with the current length, so a written limit applies to
running waits at once. Each tracker has an
``acb_cnt_timer`` over its entries with a 4-bit step count per entry. The
count clears while the entry does not wait and whenever its wait restarts,
and it advances on the step pulses of the entry's class. An entry whose count
reaches the class's step number is expired, and a round-robin pick reports
one expiry per tracker and cycle, with the line, the entry id and the peers
waited on. The requester tracker times its home, the home tracker a peer's
ACK or write data and the HN, and the gather the snooped peers that have not
answered in full and the HN waits of evictions, each in the eviction's own
slot. Six sources reach the unit, three per slice. Of the expiries of one
cycle, the unit logs the one with the lowest peer it newly fences and counts
a wait on the HN as peer 3, and of equal peers the lowest source. An expiry on
a peer that is already fenced is skipped, so it never hides an HN expiry of the
same cycle. The choice is made by peer first, as a find-first over the peers
that some expiry names, and then by source within that peer, rather than by a
chain of compares over the sources.

An expired HN wait fences nobody, and the tracker that owns the wait ends the
transaction itself. The timer marks the entry it reports in the cycle of the
pick, so the tracker acts on exactly the expiry that is logged. An entry that
leaves its wait in that cycle restarts its count and is not reported. A marked
home entry sets its error bit and asks its peer's reply picker for an error
COMP while it stays in its HN states. Once the COMP is taken, the release
picker ends the entry's round in the sequencer without freeing the entry. The
entry then completes the HN's late answer as usual. A GRANT is acknowledged
and its beats are written into the entry's line, and a WR_GO has the entry's
beats read out to the HN. After the HN's last message the entry goes to
release, where it is freed without a second sequencer release. Its HN wait is
not timed again.

An eviction whose HN wait expires goes at once to its victim-buffer free,
which also ends its round. A flag per victim-buffer record keeps the HN
transaction open, so a late WR_GO is still followed by the eviction's beats
and the late COMP is dropped. A new eviction given the same record waits
before its record read until the flag clears. Its snoops would otherwise
overwrite the line that the late beats are read from, and its writeback would
carry the same ``txn`` as the open one.

Pipelining
----------

At 533 MHz a stage holds at most one wide compare, one add or one find-first
over 64 entries. The CAM reduction takes two stages.

Every scheduler in the trackers and the snoop engine is round robin, and two
of the home tracker's are split in two groups by the peer's floor as described
under "QoS and partitioning". A
scheduler over tracker entries (up to 204 per slice) splits them into groups
of 64. Each group searches its wanting entries from just past its last pick
and holds the result in a register, and a round robin over the groups offers
one held pick per cycle. A group reloads in the cycle its pick is taken and
leaves that entry out of the search, so a scheduler sustains one pick per
cycle while two or more entries want it. A held pick whose entry no longer
wants is dropped and replaced. The fields of the pick are read by an AND-OR
over the registered one-hot pick, with no index decode on the path. In the
home tracker and in the snoop engine's gather and schedulers this select takes
two stages. The member stage reads each
group's held pick straight from its register, and the group stage chooses
among the groups' results by the group grant (and by the peer grant for
requests to the HN, or the turn of the two groups at the snoop-filter port).
A scheduler of one group passes the member stage on ungated, so only its valid
and take wait for the want of the held entry. The home
tracker's reply picker decides the reply of every entry (opcode, response,
granted state and whether data follows) ahead of its select, so the selected
fields drive the take and the granted state with no logic after the select. The
four schedulers of the snoop engine's own entries (100 per slice, the on-die
snoops and the victim buffer's records) are grouped pickers of two groups, so
an own entry waits for at most 192 picks of others. The remote-snoop entries
of a link use the single-stage round-robin arbiter, which is one find-first
over at most 64 entries. Free-entry search uses the same
grouped picker.

An entry that keeps wanting is taken before its scheduler has taken
(G + 1) x 64 others, where G is the number of groups, or N - 1 others for a
single-stage arbiter of N entries. The weighted arbiter of N requesters with
W-bit weights grants others at most (N - 1) x (2^W - 1) times while a requester
keeps asking. The two-group picker with a pass limit P takes at most
(B + 1) x (P + 1) others, where B is the bound of one group. An entry keeps
the group it had when it began to wait, because each group's picker keeps its
own pointer and an entry that moved between them could be passed in both. An
assertion checks these bounds for every
entry of every scheduler.

Requests to the HN are picked round robin within each peer and then by
weighted round robin among the peers of the group being served, so peer p is
given up to ``WEIGHT_p`` issues in a row (0 counts as 1). The group of each
peer comes from a register in the home-entry pool, which keeps the use counts
off the picker's path. A request of the second group waits for at most
(NP - 1) x 16 + 1 turns of its group, each after the longest run of the first
group, and an assertion checks this bound for both groups and the parking
register. With B that bound in issues, a peer's pick of home entries and the
writeback at the head of the tracker's writeback register each leave within
2B + 1 issues of the slice, because the peer's two sources alternate. The
register takes the engine's writebacks in order and holds two, the head and a
skid entry, and its ready is a flop, so a writeback can be taken in every
cycle. The engine offers every waiting writeback after at most 192 others, so
an eviction leaves within 193 x (2B + 1) issues once it waits for the HN. Every eviction therefore ends
while the HN returns credits, and a full victim buffer delays allocations
without stopping them. Snoop answers and eviction data take turns at the snoop
engine's line-buffer reader when both are waiting. The snoop engine's answers
to the HN and its writebacks each leave through a queue of two, and a pick is
taken only while its queue has room at the start of the cycle. The on-die
port's grant therefore only pops the queue and never reaches the pickers or
the entries.

The home tracker and the gather see a beat written into the home line buffer
one cycle after the write, which takes the staging FIFOs and the bank
arbitration off the path into the entries. A tracker acts only on beats it has
seen, so the line is never read before it is written. The home entry pool
counts a freed entry one cycle after its release, which keeps the release
scheduler off the path into the pool's registered permission.

An array read by an index that can pass its last entry (the entry index of a
received ``txn``, or a row, bank or class number of a count that is not a power
of two) is padded to a power of two, or is read through the one-hot select of
its pick. The padding holds values that are never acted on (an entry that
waits on nothing, a class that never steps), so no logic depends on a value the
RTL leaves undefined. ``make elab`` reports every
read that can pass the end of its array.

Every output of the flit packer, the containment unit and the on-die port's
retry records leaves a flop, with one exception, the packer's flit valid. The
home tracker and the snoop filter also have paths from input ports to output
ports. Each such path is a same-cycle exchange with the neighbouring units and
has a path delay of its own in the unit constraints, which synthesis and
layout both use. In place of the two port budgets, the path gets the time that
the period leaves once the neighbours' logic on either side, a tenth of the
period for each wire between units, and 100 ps of clock-to-output and setup
are taken off. A logic level is counted as 45 ps at the slow corner. The
packer's gate keeps a budget of 150 ps. Depth is that of the unit's
netlist, in cells, and the neighbours' depths are in logic levels, read from
their RTL.

============== ============================== ========================== ======= ================================================ ======
Unit           From                           To                         Depth   Neighbours, drive and capture (levels)           Budget
============== ============================== ========================== ======= ================================================ ======
flit packer    ``link_up_i``, ``fence_i``     ``tx_valid_o``             1       registered link state and fence                  150 ps
home tracker   ``link_req_valid_i``           ``link_req_ready_o``       5-6     unpacker's request (9), its queue pop (6)        725 ps
home tracker   ``link_req_valid_i``,          ``alloc_valid_o``,         5-7     unpacker's request (9), snoop engine's           680 ps
               ``link_req_msg_i``             ``alloc_addr_o``                   registered hold match (7)
home tracker   ``entry_pin_i``,               ``seq_release_valid_o``,   7       snoop engine's pins (11) or release, behind the  495 ps
               ``seq_release_ready_i``        ``free_valid_o``                   snoop filter's ready, its free mask (5)
snoop filter   ``req_valid_i``,               ``req_ready_o``            3       registered requests (0), the snoop engine's      210 ps
               ``req_addr_i``                                                    release (2) on through the home tracker
============== ============================== ========================== ======= ================================================ ======

The packer's flit valid is its registered valid gated by the link state and
the fence in the cycle the flit leaves, because a flit must not be offered to a
link that is down or fenced in that cycle. The home tracker's request ready
and its allocation follow the unpacker's request in the same cycle. A release
toward the sequencer yields to the snoop engine's release and waits on the
pins of its line in the same cycle. The snoop filter's ready on one port
depends on the other port's request and on the bank bits of both addresses.
The snoop engine releases a record in the cycle that the filter takes its
request, so one cycle runs from the engine's filter request through the
filter, the engine and the tracker to the engine's free mask, over four wires.
The 710 ps that this leaves after the engine's own 2 and 5 levels are shared by
the filter's 3 cells and the tracker's 7.

The home tracker's other handshakes leave flops:

=========================================== ============================================================
Output                                      Register
=========================================== ============================================================
``lb_read_valid_o`` with its fields         a read of the home line buffer (write data toward the HN, or
and ``lb_read_grant_tag_o``                 a reply's line with its GRANT tag) waits in a register while
                                            the buffer has no room, and the next read loads it in the
                                            cycle the buffer takes the held one
``evict_ready_o``                           the snoop engine's writebacks enter a register with a skid
                                            entry, and the ready is that entry's room
``ord_issue_o``                             registered, and in its cycle the commit buffer is shown the
                                            issued write again (see "Commit buffer")
=========================================== ============================================================

Rates
-----

The data-slot target needs 0.43 remote reads per cycle in each link
direction. A bridge then issues 1.3 reads per cycle on its requester side and
serves 1.3 on its home side, which is 0.33 per slice side. Once the snoop
filter is full, every read served also allocates over a victim and causes an
eviction, so a home slice must also sustain 0.33 evictions per cycle. When the
die offers more reads than the links carry, the trackers fill and almost every
read is retried once, which adds a RETRY and a CREDIT_GRANT to each read on the
die's response lanes. The table gives, per unit and operation, the rate the
target needs, the rate the unit sustains when its consumers are ready, the
margin as sustained over needed, and how the sustained figure was obtained.
Figures are per cycle unless a count is named. "Construction" means one
operation per cycle per port as built. "Bench" figures were measured by the
unit's own bench with every source offering work each cycle, and "top" figures
by the ``throughput`` test (``make test``).

============================ ====================================== ====== ============================ ====== =================================== ====================
Unit                         Operation                              Needed Sustained                    Margin Obtained from                       Latency
============================ ====================================== ====== ============================ ====== =================================== ====================
response lanes, toward die   GRANT to the CD, ACK to the HN, RETRY, 5.2    6 slots, 5.99                1.15   construction, on-die port bench     1
                             CREDIT_GRANT, four per read
response lanes, toward       ACK from the CD, GRANT from the HN,    5.2    6 slots, 5.80                1.12   on-die port bench, limited by a     2
bridge                       answers to back-invalidations, COMPs                                              slice's three ports
                             of eviction notices, four per read
admission (bridge)           first sends and resends                2.6    3, one pipeline per lane     1.15   construction, on-die port bench     1
RETRY (bridge)               one per read                           1.3    3, one per lane              2.3    construction, on-die port bench     off the loop
CREDIT_GRANT (bridge)        one per read                           1.3    4, one per slice             3.1    construction, on-die port bench     off the loop
die data staging (lane)      beats in and out                       0.86   1                            1.16   construction                        2 in, 1 out
requests to the HN (bridge)  home-side reads and eviction           2.6    3, one per lane              1.15   construction                        1
                             writebacks, full filter
entry pools (slice)          allocations                            0.33   1                            3.0    construction                        0
requester tracker (slice)    allocation, link request, die          0.33   1                            3.0    construction                        12
                             response, release
requester tracker (slice)    read beats to the die                  0.65   1, one line-buffer reader    1.54   construction                        2
requester tracker (link)     GRANTs taken with beat 0               0.43   0.5, one beat per cycle,     1.16   construction                        0
                                                                           one GRANT per line
requester tracker (bridge)   cycles an entry is held per read,      295    272 to 274 default, 284 to   1.08,  top, 384 entries over the reads     the whole loop
                             busy and reserved, 384 entries at 1.3         286 full filter              1.03   completed per cycle
                             reads per cycle
home tracker (slice)         allocation, HN request, ACK, release   0.33   1                            3.0    construction                        11
sequencer, home half (slice) lookups of home reads and evictions    0.33   1 each, two ports            3.0    construction                        2
                                                                    each
sequencer, home half (slice) releases, full filter                  0.65   1, one release port          1.54   construction                        off the loop
snoop filter (slice)         home port, full filter (ALLOC and      0.65   0.65, three RAM cycles per   1.00   snoop-filter bench, 0.67 in the     3 to 7
                             UPDATE of each read)                          read with its eviction              full-filter ``throughput`` run
snoop filter (slice)         snoop-engine port, full filter         0.65   0.65, no RAM cycle           1.00   snoop-filter bench, 0.67 in the     off the loop
                             (LOOKUP and VB_FREE of each eviction)                                             full-filter ``throughput`` run
victim buffer (slice)        records held, 0.33 evictions times a   73     96, ``SF_VB_DEPTH``          1.31   construction, eviction life from    0
                             220-cycle eviction life                                                           the top-level monitor (211 cycles)
snoop engine (slice)         snoop issue per link, eviction         0.33   1                            3.0    construction                        off the loop
                             requests to the HN
line buffer (slice side)     beat writes, beat reads                0.65   3, three 1R1W banks          4.6    construction, less bank conflicts   home 3, requester 2
                                                                    each                                       (the ``common`` bench counts them)
link (direction)             data flits                             0.86   1, one flit per cycle        1.16   construction                        link latency
link (direction)             messages with a full filter: request,  1.72   2.28, two header slots in    1.33   construction, header slots filled   link latency
                             ACK, back-invalidation and its answer         0.86 data flits and four in         first
                                                                           0.14 message flits
link (direction)             request credits in flight over a       51     64, ``LINK_CREDITS_REQ``     1.25   credit loop of 118 cycles at a      off the loop
                             credit loop                                                                       link latency of 54 cycles
link (direction)             snoop credits in flight, full filter   51     64, ``LINK_CREDITS_SNP``     1.25   as above                            off the loop
link (direction)             response credits in flight, full       101    128, ``LINK_CREDITS_RSP``    1.27   as above                            off the loop
                             filter
packer (link direction)      messages taken per VC                  0.86   1 per VC, one source         1.16   construction                        3
                                                                    rsp,   arbiter per VC
                                                                    0.43
                                                                    snp,
                                                                    0.43
                                                                    req
unpacker (link)              beats into and out of staging          0.86   1, one pop per cycle         1.16   construction                        3
unpacker (link)              responses to the slices                0.86   1, one pop per cycle         1.16   construction                        off the loop
unpacker (link)              requests, snoops to the slices         0.43   1 each                       2.33   construction                        2
                                                                    each
============================ ====================================== ====== ============================ ====== =================================== ====================

The home tracker's row counts unordered requests to the HN. Ordered writes
wait for their turn at the home part, which is registered, and the issue is
registered too, so a slice issues at most one in four cycles, and one source's
stream of ordered writes to one home is held to about one write in four cycles
where the link would carry one in two. The requirements give ordered writes no rate target, and this
bound was not measured.

The snoop-filter rows come from the bench's run of reads with evictions
(``eviction_rate``). The home port allocates over a victim and updates the
line once the allocation is answered, and the engine port looks up and frees
each buffered victim under its eviction id. A read with its eviction costs
three RAM cycles, the read and write of its ``ALLOC`` and the write of its
``UPDATE``, which the bench counts from the banks' RAM enables and fails above
three. The bench measured 3.00 in each of its builds. At 0.33 reads per cycle
the two single-port banks of a slice are then half busy. The ports are in
order, and a bank takes one operation per cycle from either port, so both
carry 0.65 operations per cycle in the bench. In the full-filter
``throughput`` run a slice served 0.34 reads per cycle, 0.67 operations on
each port. That run predates the eviction ids and was not repeated.

A read that takes no pin costs four RAM cycles, and at 0.33 reads per cycle
the banks are then two-thirds busy, which the ports' 0.65 operations per
cycle still cover. A read takes no pin when its line is in the victim buffer,
when its record lists a held peer, or when its set already holds
``SF_WAYS`` - 1 pins. The last depends on the build. A slice has
``SF_ENTRIES``/(4 x ``SF_WAYS``) sets of ``SF_WAYS`` - 1 pinnable ways against
at most ``HT_DEPTH``/4 reads between their ``ALLOC`` and ``UPDATE``. With the
reads' lines spread at random over the sets and every home entry of a slice
holding a pin, about 6% of the reads find their set's pins taken at 1024
entries of 4 ways with 384 home entries (64 sets of three pins against 96
reads), 1% at 2048 entries of 4 ways, under 1% in every other build, and
almost none in the four shipped builds. Reads that crowd into a few
sets pin at most ``SF_WAYS`` - 1 of them per set, and the rest cost four
cycles each.

The requester-entry row is taken from the ``throughput`` runs, in which the
die keeps every requester entry in use (almost every read is retried once), so
an entry is held 384 cycles divided by the reads completed per cycle. The
victim-buffer row was measured before the bank budget and was not measured
again.

The latency column gives the cycles a unit adds to an unloaded read's loop
through its requester entry, from the entry's allocation to its release. A
unit's count runs from the cycle its input is offered to the cycle its output
is offered, and a row that takes no part in such a read is marked off the
loop. At the home a read asks the HN first and allocates in the snoop filter
once both beats of the HN's data are in the line buffer. The snoop filter
answers an ``ALLOC`` three cycles after taking it and takes it after at most
four cycles of waiting for its bank. The victim buffer is compared within
those stages and adds nothing. The engine's work on an eviction is off the
loop, and so is the home entry's work after its reply has left, because the
requester entry is released once its ACK is queued toward the link.

The on-die port adds 8 cycles to the loop: 1 at admission, 1 to the HN
request, 2 to the HN's data in staging, 1 to the GRANT, 1 to the beats toward
the CD and 2 to the CD's ACK. Its inbound request queue and three routing
stages take another 4 cycles before admission, which count in the round trip
but not in the entry's hold. The requester tracker's 12 cycles are 5 from the
forwarded request to the link request (2 of them in its own sequencer
lookup), 3 from the beat that carries the GRANT to the GRANT offered to the
port, and 4 from the CD's ACK to the release. The port's quota learns of the
freed entry 3 cycles after the release. The read beats start in the cycle
after the port takes the GRANT and take 2 cycles in the tracker and 2 in the
line buffer's read. The home tracker's 11 cycles are 4 from allocation to the HN
request, besides the sequencer's 2, then 4 from the write of the HN's last
beat to the ``ALLOC`` and 3 from the snoop filter's answer to the read of the
reply from the line buffer, the last of them in the read's own register. A line-buffer write takes place in the cycle the
beat is offered, and the home tracker sees it through a register of its own,
which its count includes. A read of the home line buffer takes 3 cycles
(request queue, RAM, output queue) and a read of the requester's takes 2.

Summed along the loop, the column gives 54 unit cycles: 8 in the on-die port,
14 in the requester tracker, 6 in the two packers, 5 in the two unpackers, 11
in the home tracker, 2 in the sequencer, 3 in the snoop filter and 5 in the
line buffers. The GRANT's cycle in the port runs beside the tracker's first
cycle on the beats, and the second beat follows the first by a cycle, so the
loop takes these 54 cycles, or 58 when the ``ALLOC`` waits the longest for
its bank. Two link crossings, the HN's latency and the CD's time between its
data and its ACK come on top. From the CD's request to its GRANT the path
holds 47 unit cycles, 43 after the allocation and the port's 4 before it. With
the performance runs' link latency of 54 cycles each way and HN latency of 48
cycles, that is 203 cycles against the 207 that ``top_round_trip`` measures
(``make test``). The remaining 4 cycles were not traced to a unit.

The register between the port's forward and the requester tracker adds a cycle
of latency to every request, and the register takes one request per slice in
every cycle. A read holds its requester entry one cycle longer, because the
quota counts it from admission. The requester row's figures include that
cycle.

The table below gives the cycles that the registered boundaries of the packer,
the on-die port, the containment unit and the home tracker add to a read's loop through its
requester entry, from the entry's allocation to its release. None of them is
paid back yet, and the latency column includes them.

================================== ============================================= ==============
Unit                               Register                                      Cycles per read
================================== ============================================= ==============
flit packer (both sockets)         registered ready, a message or beat enters    2
                                   its queue a cycle later (the request at the
                                   requester's socket, beat 0 with its GRANT at
                                   the home's)
flit packer                        registered transfer reports, flit counts and  0
                                   credit error
on-die port                        slice and ordered bit in the resolve stage    0
on-die port                        registered push of a retry record             0, 1 for a retried read
                                                                                 that could be granted in
                                                                                 the cycle after its retry
containment                        registered tick and hold bound                0
home tracker                       registered line-buffer read of a reply with   1
                                   its GRANT tag
home tracker                       registered writeback intake, HN write data    0, off the loop
                                   read and ordered-write issue
================================== ============================================= ==============

Four rows fall short of a margin of 1.1. A requester entry is held 274 cycles
per read at the default size and 286 with a full filter against the 295 that
the target allows, margins of 1.08 and 1.03, and the ``throughput`` runs reach
0.93 to 0.95 and 0.88 to 0.92 of the data slots. The snoop-filter ports carry
0.65 operations per cycle in the bench, a margin of 1.00, because each bank
takes one operation per cycle from two in-order ports.
