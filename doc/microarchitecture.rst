Acrylic-CB microarchitecture
============================

The bridge is split into shared units at its edges and two identical slices
in the middle. The on-die port and one flit packer and unpacker per link face
the outside. Each slice owns the lines whose ``slice_of(la)`` selects it and
contains the trackers, sequencer, snoop engine and snoop-filter half for those
lines. Nothing passes between the slices.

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
flit unpacker    ``acb_fup``       link    per-VC ingress FIFOs, credit accounting, message and beat
                                           extraction, steering to slices, protocol checks
slice            ``acb_slice``     slice   holds the units below and joins them to the shared units
home tracker     ``acb_ht``        slice   peers' requests for own-homed lines, requests to the HN, grants
requester        ``acb_rt``        slice   local requests for remote lines, snoops from remote homes
tracker
sequencer        ``acb_seq``       slice   line CAM over the slice's active entries, stamps, parking, wake
snoop engine     ``acb_snp``       slice   snoop multicast, gather, dirty forwarding, on-die snoops,
                                           evictions
snoop filter     ``acb_sf``        slice   four banks, lookup, allocation, victim choice, update, sweep,
                                           victim buffer
QoS              ``acb_qos``       pool    floors, shared pool and caps of one entry pool
registers        ``acb_regs``      bridge  APB, routing table, quotas, weights, counters, interrupt
commit buffer    ``acb_icb``,      bridge  stamp order of ordered writes and fences, number order at the
                 ``acb_icb_home``          home (built, not yet connected)
containment      ``acb_cnt``       bridge  timers, fencing, error log (not yet built)
================ ================= ======= ==================================================================

Common blocks (FIFOs, credit counters, arbiters, find-first, RAM wrappers and
the reset synchronizer) are in ``rtl/common``. Every array over 4096 bits sits
behind a RAM wrapper, and smaller arrays and every CAM are flops.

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
cycle each way against three lanes. Lanes carry no meaning, so the port sends
each outbound message or beat on any lane with a credit, and takes inbound
traffic from all lanes in the same cycle. Inbound requests and snoops go to the slice given by
their address, and responses and beats to the slice in their ``txn``.

On-die port
-----------

Each lane's inbound requests pass a pipeline of their own, with three routing
stages (range compare, resolve, check) and the admission check. At admission a
request is forwarded to the requester tracker of its slice, retried, or ended
with a routing error. A slice takes one request per cycle, so lanes that
forward to the same slice in one cycle are served in round robin and the
others hold for a cycle. A resend that holds a reservation needs no quota. Other
requests allocate from the slice's quota only when no credit grant takes it in
the same cycle, because the quota pool takes one allocation per cycle. Routing
errors leave one per cycle, because the error count takes one pulse.

Retried requesters are kept per home in a queue of 64 records, which takes one
push per lane per cycle in lane order. Past that, they are counted per agent
and slice, and the counted requesters are served in round robin, one half of
the keys per slice with the halves alternating. A spilled grant takes two
cycles, because the head is registered. Each slice sends at most one credit
grant per cycle, chosen in round robin among the homes whose oldest record is
for that slice and can take an entry. The port therefore sends up to two
grants per cycle and at most one per home.

Retries and routing errors wait in a four-deep FIFO per lane and grants in a
two-deep FIFO per home. Both are sources of the outbound response channel,
next to the slices' own responses. Each outbound channel gives its free lanes
to sources from one rotating pointer, so a waiting source is passed by every
other source at most once.

The port keeps pace with 1.3 reads per cycle when every read is retried once,
but the die's response lanes do not. Each read then adds a RETRY and a
CREDIT_GRANT to the GRANT and the home's ACK, so the response channel would
need 5.2 messages per cycle against three lanes. With every read retried, the
lanes hold a bridge to about 0.75 reads per cycle.

Commit buffer
-------------

The commit buffer has a requester part (``acb_icb``) beside the on-die port
and a home part (``acb_icb_home``) shared by the home trackers of both slices.
Both are built and tested on their own but not yet connected, so the port
still ends ordered writes and fences with a routing error.

The requester part keeps per source the expected stamp, a reserved slot, the
count and home of its outstanding writes, whether its last accepted write has
left for the link, and its link numbers per home. Order-retry records are kept
per source and stamp position (32 per source) as a valid bit, the home and a
kind that also carries the slice, in flop arrays of at most 4096 bits. The
record of each source's expected stamp is read directly, so an order grant can
be chosen in the cycle after its predecessor is accepted. Grants go to the
sources in round robin, one per cycle, and take the slot pool before the
port's own requests.

The 128 slots hold the CD's txn, agent and stamp. Because a source's requests
are accepted in stamp order, its slots form a list in stamp order, and only
the head of each list can be released. A completion marks its slot, and one
head whose completion is in is released per cycle, the two halves of the slots
in turn. A FENCE and a write ended with a routing error are complete when
accepted. Slot quotas use the QoS block of the trackers, with one class per
home and one for fences and routing errors.

The port is meant to present one ordered request per cycle, lanes in turn. A
forwarded write carries its slot in ``txn`` and its link number in ``ord_seq``.
The requester tracker returns the slot in the ``txn`` of its WR_GO and COMP,
marked with ``ordered``, and the port restores the CD's ``txn``, ``ord_src``
and stamp through the slot for the WR_GO and passes the COMP into the buffer.
The buffer also watches ordered requests leave the trackers for the link. The
home part holds the next number per peer and source, and a home tracker sends
an ordered write to the HN only while the home part reports its turn.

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
is woken and owns it at once. A request is passed only by older requests of
other peers and by at most one older eviction, so at four sockets it is
granted within four rounds. The aging part (stamps, oldest-first wake and the
four-round bound) is not yet built.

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
eviction                          waits for the eviction's back-invalidation answers, then is
                                  answered from the eviction's buffer with the bridge left I
================================= ===================================================================

Parked transactions are never considered, because they have sent nothing
yet. A read that a snoop passed reads the snoop filter only after its HN grant, so
it acts on the record the snoop left. A writeback or eviction that a snoop
answered from its buffer still runs, and the HN drops its data as stale.

Snoop filter and victim buffer
------------------------------

A slice holds four banks selected by ``la[2:1]``. A bank keeps one single-port
RAM per way, each holding S sets of tag and record, so a lookup reads every
way at once and an update writes one way without a mask. The tree pseudo-LRU
bits of a set are in their own single-port RAM per bank. A lookup and an
in-flight update of the same set are resolved inside the unit by forwarding.
After reset the unit sweeps every set to invalid, one set per bank per cycle,
and raises ``sweep_done_o``.

An allocation in a full set moves the victim's record to the victim buffer
(``SF_VB_DEPTH`` records, in flops) and reuses the way in the same operation.
The unit reports the victim's line, record and buffer index, and the snoop
engine creates the eviction. Every lookup and update compares the address
against the buffer as well as the ways, so a record is always found where it
is. When the buffer is full, an allocation is answered with retry and the home
entry repeats it. Evictions never wait for allocations, so the buffer always
drains.

Line buffers
------------

Each slice side (home and requester) has a line buffer of two beats per
tracker entry, built from three 1R1W banks. Each inbound port writes through a small
staging FIFO whose depth its credits cover, because inbound beats have no
ready. Three banks give about 1.3 beat writes and 1.3 beat reads per cycle
per slice side at full load, with room for bank collisions.

RAMs and macros
---------------

Counts are for the default build. Smaller builds map to flops where an array
is 4096 bits or less.

======================== =================================== ====================== ======
RAM                      Organization                        Macro                  Count
======================== =================================== ====================== ======
snoop-filter ways        8 banks x 16 ways x 2048 x 39       ``fakeram7_2048x39``   128
pseudo-LRU               8 banks x 2048 x 15                 ``fakeram7_2048x39``   8
home line buffer         2 slices x 3 banks x 128 x 256      ``fakeregfile_128x64`` 24
requester line buffer    2 slices x 3 banks x 128 x 256      ``fakeregfile_128x64`` 24
link data ingress FIFO   3 links x 128 x 256, tags in flops  ``fakeregfile_128x64`` 12
======================== =================================== ====================== ======

At the default size a snoop-filter word holds a 27-bit tag and the 9-bit
record, within the 39 bits of the macro.

Links and flits
---------------

The unpacker of each link holds a request FIFO and a snoop FIFO of 32
messages, a response buffer of 64 and a data ingress FIFO of 128 beats, which
match the credits it advertises. It returns a credit when the slice takes a
message or beat, and for a request when the request leaves the FIFO for a
home entry. A peer that floods therefore fills only its own request FIFO.

The packer keeps per-VC queues fed from both slices, each queue in two
interleaved banks so that two messages of one VC can leave in one flit. It
fills a data flit's body with a beat and its two header slots with messages,
responses first, then snoops, then requests, and sends message flits of up to
four messages when no beat is ready. A request without a credit is set aside.

Under uniform reads a link direction carries, per read it serves, two data
flits and a grant, and per read its socket issues, a request and an
acknowledgement. Three messages ride in the four header slots of two data
flits, so the link approaches one data flit per cycle.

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

Round robin among peers picks at the shared pools and at issue to the HN. The
``WEIGHT_p`` registers are meant to weight these choices, but no unit takes
them yet.

Pipelining
----------

At 533 MHz a stage holds at most one wide compare, one add or one find-first
over 64 entries. Find-first over a full tracker (192 entries per slice) and the
CAM reduction take two stages. Free-entry search uses the two-stage
find-first, and a tracker masks the entry it took in the cycle between.
