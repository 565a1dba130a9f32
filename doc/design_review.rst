Design review
=============

The plan was reviewed before design work by working concrete cases through it,
and reviewed a second time after the fixes. Each finding is kept below with
its failing case, its severity, the fix in this design and the test or run that
covers it. In the cases, socket A is the home of the line, B, C and D are
peers and HN is A's home node. Tests are named as in the test lists ``dv/test_list.txt`` and ``dv/tests/test_list.txt``. A test marked "lands
with" a unit is written when that unit is built.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - B's RD_UNIQUE owns X in the sequencer and waits for an on-die credit to
       reach the HN. The HN orders a local request first and snoops the bridge,
       and the snoop parks behind B's entry, which the HN holds behind its own
       snoop.
     - serious, hang
     - An on-die snoop never waits behind an entry that has sent or may still
       send a request to the HN.
     - ``dr1``
   * - DR2
     - B's requester acknowledges A's M grant before its caching agent has
       acknowledged the on-die grant. A snoops B for C, the snoop overtakes the
       data on B's die, and the agent installs M after answering I.
     - serious, corruption
     - The requester acknowledges the home only after the CD's ACK.
     - ``dr2``, ``rt``
   * - DR3
     - C's RD_UNIQUE V is active when an allocation evicts V and reuses the way.
       The entry then misses, snoops nobody and grants M while B and D hold V.
     - serious, corruption
     - A victim buffer per slice. A record is in a way or the buffer, and
       every access checks both.
     - ``dr3``
   * - DR4
     - An eviction of V writes dirty data to the HN. The HN snoops the bridge
       for V, and the snoop parks behind the eviction, whose writeback the HN
       holds behind the snoop.
     - serious, hang
     - The snoop waits only for the eviction's snoop answers, is answered from
       its buffer, and the writeback reaches the HN stale.
     - ``dr4``, ``model_case`` (evict_snoop)
   * - DR5
     - B holds X in S and the bridge holds X in S. C's RD_SHARED is served
       inside the bridge, no peer has dirty data, and the entry waits forever.
     - serious, hang
     - Every cacheable read at the home requests the line from the HN first.
     - ``dr5``
   * - DR6
     - A source at B streams ordered writes to A. Later writes reach A first,
       take all of B's home entries and wait for the first, which is behind
       them in B's request FIFO.
     - serious, hang
     - The requester accepts a source's ordered writes only in stamp order and
       sends its writes to one home in order.
     - ``dr6`` (the hang case at four sockets)
   * - DR7
     - A source writes stamp 1 to S1, 2 to S2, then 3 and 4 to S1. S1 holds 4
       and cannot tell whether 2 and 3 are still coming.
     - serious, hang or misorder
     - Ordered writes are numbered per source and home, and the home releases
       them in that order.
     - ``dr7``
   * - DR8
     - S3 goes silent holding X, homed at S1. S0's wait on S1 expires before
       S1's wait on S3, and S0 fences the healthy S1.
     - serious, target 4
     - Timers measure waits on one party, with limits rising from snoop
       response to HN to remote home. A write breaking the order is refused.
     - ``dr8``, ``registers``
   * - DR9
     - A's read parks behind an entry that waits on silent peer F. F is fenced
       at the limit, and A's timer, started at arrival, then expires.
     - serious, target 4
     - Timers stop while an entry is parked and restart for each wait.
     - ``dr9``
   * - DR10
     - One bridge is reset while the rest runs. Its filter holds garbage, its
       transactions are never answered, and the HN still lists it as holder of
       X in M, so a local read gets stale memory without poison.
     - serious, corruption and hang
     - The filter is swept before credits are advertised, ``rst_status_o``
       tells the die agents to end their transactions, and on-die snoops that
       find no record are answered with poison until recovery-done is set.
     - ``dr10``, ``reset_first_cycle``; a reset of one bridge alone by ``reset_alone`` and ``dr10_peer``
   * - DR11
     - With message slots only in message flits, each pair of reads costs two
       data flits and one message flit per direction, so 67% of slots carry
       data.
     - serious, target 1
     - Every flit header carries message slots, and the figure counts data
       flits over all slots.
     - ``dr11``, ``throughput``
   * - DR12
     - A 4x flooder F fills every slot of the link toward F with F's data, and
       the other socket's own requests to F wait without bound.
     - serious, target 2
     - Header slots carry those requests beside F's data.
     - ``dr12``
   * - DR13
     - Evictions took the line ahead of every parked entry and on-die snoops
       passed them, so a request could wait seven rounds.
     - serious, target 3
     - Evictions are stamped when created, on-die snoops take no round, and
       the oldest parked entry gets the line at once.
     - ``four_rounds``. ``dr13`` fails since ways are pinned (suite
       ``known``), because its eviction of a line whose read waits for its
       ACK can no longer be created.
   * - DR14
     - Two single-port line buffer macros per slice side cap a slice at 75% of
       its read budget, and inbound data has no ready to wait on.
     - serious, targets 1 and 2
     - Three 1R1W banks per slice side, with a staging FIFO per inbound port
       covered by its credits.
     - ``dr14``
   * - DR15
     - The link data ingress FIFO macros have no room for the beat's tag.
     - minor
     - Tags are kept in flops beside the RAM.
     - ``dr15``, ``link``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Status and fix
     - Covered by
   * - R2-1
     - Clean owner. C's RD_SHARED finds B listed as owner and snoops only B,
       expecting dirty data. B held the line E and dropped it, answers I with
       no data, and the entry has nothing to grant. Serving such reads inside
       the bridge also let an on-die snoop and a read wait on each other.
     - serious, hang
     - Handled by design. Every cacheable read at the home requests the line
       from the HN before it snoops peers.
     - ``dr1``, ``dr5``, ``random_mixed``
   * - R2-2
     - Fenced home. The link B to A fails. A goes on serving C and D, ignores
       B's presence bits and lets C write X, while B's caching agents still
       hold X in S and read stale data.
     - serious, corruption
     - A fence raises ``irq_o`` and sets its ``FENCE`` bit, and software
       invalidates the local copies of lines homed at the fenced peer. The
       home holds lines the fenced peer may still cache for Q ticks after the
       fence.
     - ``r2_2``
   * - R2-3
     - Silent grantee. B receives a grant or a WR_GO from A and then goes
       silent. A's entry holds the line forever, and every request parked on
       it waits without a timer.
     - serious, hang
     - The home times a peer's ACK and write data with the snoop-response
       limit and fences the peer on expiry.
     - ``r2_3``, ``fence_silent``
   * - R2-4
     - Order retry. A source's second ordered write is retried only because the
       first was. After the first is accepted, other agents' retried requests
       take every freed entry and the second write waits without bound.
     - serious, hang
     - Writes retried only for their order are recorded apart. Once the
       predecessor is accepted, an entry is reserved for the next write in
       stamp order, before the home's other retried requests, and its order
       grant is sent.
     - ``r2_4``
   * - R2-5
     - Slots and ports. Under uniform reads a link direction carries two data
       flits, a grant, a request and an acknowledgement per read pair, so one
       header slot leaves too many message flits. An eviction created in the
       same cycle as a peer request's lookup has no port to take its stamp.
     - serious, targets 1 and 3
     - Flit format changed to two header slots in every flit. The sequencer
       has a lookup port of its own for evictions.
     - ``dr11``, ``throughput`` at the default size and with a full snoop filter (known issues), ``home`` (sequencer with two lookup ports)

Third review
------------

The changed specification and microarchitecture (lanes of the on-die port,
weighted pools, rounds, the two-port snoop filter, the line-buffer front end,
the register map, ordered writes and containment) were reviewed again from the
documents alone. Findings without a fix in this design are listed among the
known issues of the README.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - Full snoop filter. Each read then causes an eviction, 0.65 per cycle per
       slice. Eight victim-buffer records, each held for the eviction's snoop
       round trip and writeback, drain about 0.05 evictions per cycle. The
       die's response lanes into the bridge must also carry the HN's COMP of
       every eviction writeback and the CD's answer to every incoming
       eviction snoop.
     - serious, target 1
     - Open. The victim buffer must be sized by eviction rate and life, and
       the inbound response lanes need room for about four responses per
       read.
     - ``throughput`` with SF_ENTRIES 1024 (known issue)
   * - R3-2
     - A CREDIT_GRANT can leave on die before the RETRY it answers, because
       retries queue per lane and grants per home with no order between
       them. An agent that drops a grant it does not expect then waits for
       it forever.
     - serious, hang
     - A home's CREDIT_GRANT waits while a RETRY for that home is still queued
       toward the die, and an order grant waits behind queued order retries.
     - ``odp``
   * - R3-3
     - Die data credits are freed when a beat enters the slice's staging
       FIFO rather than at its bank write. Three lanes streaming into one
       slice side while link beats load the same banks can overflow the
       32-beat FIFO.
     - serious, corruption
     - The lane credit is freed at the bank write, as on the link side, so
       the beats of a lane between the port and the banks never exceed its
       32 credits. The port asserts that bound per lane and the front end
       asserts that no staging FIFO overflows.
     - ``odp`` (slow banks, fails with the credit freed early), ``common``
       (one hot bank), ``r3_3``
   * - R3-4
     - The timeout order check assumes that a home round is one HN wait and
       two peer waits. A writeback, device write or eviction round is one
       peer wait and two HN waits, so an accepted set of limits lets a
       requester time out behind a healthy home.
     - serious, target 4
     - The check uses the larger round, F + T + 4 (S + 2H).
     - ``regs``, ``registers``
   * - R3-5
     - One die data reader per requester slice and one snoop-filter port for
       the home tracker each cap a slice near 0.5 reads per cycle, about 67%
       of the data slots, with an empty filter.
     - serious, target 1
     - Open. Rows marked "no" in the rate table of the microarchitecture.
     - ``throughput`` (known issue)
   * - R3-6
     - Requesters counted past the 64-record queue of a home are granted
       after the queued records, which granted agents keep refilling, so a
       counted agent can wait as long as traffic lasts. An agent can also
       hold more than one retried request per home and slice when its second
       request was sent before its first RETRY arrived.
     - serious, hang
     - Once a requester is counted, every later retried requester of the
       home is counted too until none is left, so no record is queued after
       a counted one. Counted requesters are served in turn, and every
       retried request is granted within 64 + 128k grants of its home, k
       being its place among its agent's retried requests for that home and
       slice. An assertion checks the bound per key and the scoreboard checks
       it in every test.
     - ``r3_6``
   * - R3-7
     - A peer's next request to a line can reach the home before its own ACK
       has released the line, so a later request can see the current owner's
       round on top of its four.
     - minor
     - Open. The sequencer's round assertion counts from the round in which
       the request arrives.
     - ``four_rounds``, ``dr13`` (largest count seen 2), ``model_case``
       (ack_overtake, a WB_CLEAN passing its sender's ACK on the link)
   * - R3-8
     - The error log takes a routing error's address from its COMP as it
       leaves on die. Two routing errors on different lanes may leave in
       either order or in one cycle, so the log may show the second request's
       address with another transaction.
     - minor
     - The routing check passes the address, txn and agent of the failed
       request with its error. Routing errors are taken in arrival order,
       lowest lane first within a cycle, and an ordered write is counted when
       the commit buffer takes it.
     - ``r3_8``
   * - R3-9
     - The specification did not say whether the CD acknowledges a
       CLEAN_UNIQUE answered with COMP and no data.
     - minor
     - The CD acknowledges it, as the requester flow states.
     - ``upgrade``
   * - R3-10
     - A quota of floor 0 and cap 0 passes the write check, and then the
       peer's requests wait forever or are retried forever.
     - minor
     - A quota write with cap 0 is refused.
     - ``registers``
   * - R3-11
     - A caching domain that holds a line in O and sends RD_UNIQUE is granted
       the HN's stale data, because the home snoops no copy of the requester.
       Found by the top-level tests.
     - serious, corruption
     - The CD upgrades an owned line with CLEAN_UNIQUE and reads only lines
       it holds in I or S.
     - ``random_mixed``, ``four_rounds``

Fourth review
-------------

The specification's changes for protocol errors of a peer, the admission of
ordered writes, the grant bound of retried requesters, issue and snoop-filter
turns by floor groups, and poison and the hold of lines were reviewed from the
documents alone.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - Stamp 0 of a source has a routing error and ends with COMP
       ``RESP_ERR`` without entering a link, or goes to a home whose link
       returns no request credits until that home is fenced. Stamp 1 to a
       healthy home waits for its predecessor to enter the link, so it and
       every later stamp are order-retried without end.
     - major, hang
     - A write's predecessor stops being pending when it enters the link or
       when no write of its source is outstanding, and a write ended by the
       routing check is no predecessor.
     - ``r4_1``
   * - R4-2
     - Order grants reserve a freed requester entry ahead of the home's
       retried requesters. Sources alternating ordered writes between two
       homes take every freed entry of one home, and an agent's retried read
       for that home waits as long as the writes go on.
     - major, starvation
     - An order grant reserves a requester entry only when a new request
       would get one. Otherwise it reserves the slot alone, and the resend
       gets an entry retry and joins the home's retried requesters in arrival
       order, counted in the grant bound.
     - ``r4_2``
   * - R4-3
     - With a long remote-home limit, a request held for one fenced peer is
       held again when a second peer is fenced near the end of the first
       hold, and its requester's remote-home wait expires and fences the
       healthy home.
     - major
     - A transaction is held only by the peers held at its snoop-filter
       lookup, so a later fence does not prolong the hold past Q ticks.
     - ``r4_3``
   * - R4-4
     - An on-die snoop held for a fenced peer that held the line in S takes no
       round, so a peer read of the line reaches the HN and is ordered behind
       the held snoop. Its HN wait expires during the hold and the read ends
       with an error.
     - major
     - A home entry on a line whose on-die snoop is held keeps its HN request
       back, untimed, and an entry already at the HN is not timed on the HN
       while the snoop is held.
     - ``r4_4``, ``silent_peer``, ``protocol_error``
   * - R4-5
     - An owner's SNP_RESP in O with data is cut off by the fence after one
       beat. The specification does not say whether the answer stands, and a
       standing O answer leaves the dirty data only in the reader's clean
       copy.
     - minor
     - An answer of a fenced owner that is incomplete at the fence is taken as
       state I with two poisoned beats.
     - ``r4_5``
   * - R4-6
     - "Entered the link" for the predecessor of an ordered write is not
       defined as handing to the packer or as the flit transfer, and under the
       first reading writes of two slices can reach flits in either order.
     - minor
     - Entry is the transfer of the flit that carries the write, which the
       link packer reports per slot.
     - ``r4_6``
   * - R4-7
     - A GRANT with data naming a writeback entry, a WR_GO naming a read entry
       or a second beat 0 names an entry that waits for some message of the
       peer, so no idle-entry check fails and the outcome is not given.
     - minor
     - The check is keyed by opcode and entry kind, with one beat per beat
       number.
     - ``protocol_error``

Fifth review
------------

The later changes to the link order, the error log of routing errors, limit
writes under running waits, HN waits during a hold, fences during a hold and
poison of an incomplete owner's answer were reviewed from the documents alone.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - HN waits stand still while any hold runs. Two fences 378 ticks apart
       keep holds running for 757 ticks, so a peer read whose HN request was
       lost is ended after its requester's remote-home wait has expired, and
       the requester fences the healthy home.
     - major
     - Only the HN wait of an entry whose line has a held on-die snoop stands
       still (the fix of R4-4), so the added delay is at most Q per
       transaction.
     - ``r4_4``
   * - R5-2
     - A home entry's HN request leaves in the cycle the HN sends a snoop of
       the same line that is then held. The HN orders the read behind the
       held snoop, and without the stand-still the read would end with an
       error although it does not involve the fenced peer.
     - major
     - Covered by the fix of R4-4, which stops the HN timer of an entry whose
       request is already at the HN while the snoop is held.
     - ``r4_4``
   * - R5-3
     - A fence of a second present peer during a hold for the first does not
       prolong the hold, so the second peer's software gets less than Q ticks
       before the line is granted to another socket.
     - major
     - The promise is withdrawn for transactions that arrived at the home
       before the second fence. A fenced socket gets Q ticks for every line
       whose transactions arrive after its fence, and the specification says
       so. Restarting the hold would halve Q at four sockets.
     - ``hold_parked_read``, ``r4_3``
   * - R5-4
     - A burst of routing errors on every lane exceeds the one error taken per
       cycle, and the specification does not say when ERROR_COUNT counts or
       which error is logged after a clear during the backlog.
     - minor
     - Every routing error counts in ``ERROR_COUNT`` and is logged in its
       arrival cycle, an ordered request's error ahead of the lanes and then
       the lowest lane. A request with a routing error stalls its lane at the
       admission check until its COMP is queued, so the backlog is at most one
       error per lane. A clear during the backlog neither counts nor logs those
       errors again, and the log then takes the first error in or after the
       clear cycle.
     - ``r5_4``, unit benches ``regs`` and ``odp``
   * - R5-5
     - An ordered write or FENCE that ends with COMP ``RESP_ERR`` for another
       reason than the routing check is taken as a routing error by the text
       of the error log.
     - minor
     - Only writes that fail the routing check and stamps 32 or more ahead
       are routing errors; other error COMPs of ordered writes and fences are
       neither counted nor logged. The cross-reference names "Retry and
       credit grant on die".
     - ``r5_5``

Sixth review
------------

The changes for R4-1, R4-2, R4-6 and R5-5 (the pending predecessor, order
grants that reserve a slot alone, link entry at flit transfer, and routing
errors of ordered writes) were reviewed from the documents alone.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - A peer's ordered writes W(n) and W(n+1) of one source reach home H, and
       the beats of W(n+1) arrive first. H fences the peer before the beats of
       W(n) come. W(n) ends with nothing sent to the HN, so the expected
       number stays at n, and W(n+1) keeps its home entry and the round of its
       line for good. A third peer's request for that line then waits until
       its requester fences the healthy home.
     - major, hang
     - At the fence, every ordered write of the fenced peer that has not yet
       gone to the HN ends like a write whose data wait ended.
     - ``r6_1``
   * - R6-2
     - An agent holds a CREDIT_GRANT reservation for a read and gets a
       slot-only order grant for a write of the same home and slice. The
       write's resend with ``granted`` 1 could take the read's entry, and the
       read's resend is then a protocol error, or the write's own resend is.
     - major
     - A resend on a slot-only order grant is checked as a new write that
       holds a slot, is no protocol error, and never takes an entry reserved
       by an ordinary CREDIT_GRANT.
     - ``r6_2``
   * - R6-3
     - The RETRY of an agent's read reaches the agent before an order grant
       that reserved the last entry for the agent's write. If the agent holds
       back every request of that home and slice until the read's grant, the
       write is never resent and the read is never granted.
     - major, hang
     - The agent rule holds back new requests only, and a resend that answers
       any CREDIT_GRANT is sent at once.
     - ``r6_2``
   * - R6-4
     - The grant bound of retried requesters counts CREDIT_GRANTs of the home,
       and order grants among them let a counted read be granted later than
       the bound, or let a slot-only order grant pass for the read's grant.
     - minor
     - The bound counts only CREDIT_GRANTs with ``ordered`` 0.
     - ``r4_2``
   * - R6-5
     - A write resent after its home was fenced gets two outcomes: accepted
       and ended as an unanswered entry, or a routing error.
     - minor
     - A resend holding an entry reserved by its grant is accepted and ends
       as an unanswered entry. One holding only a slot fails the routing
       check and is a routing error.
     - ``r6_5``
   * - R6-6
     - Whether a write that arrives while its predecessor is pending is held
       or gets an order retry depends on cycles the ports do not show.
     - minor
     - Either outcome is correct. The write is never accepted before its
       predecessor's flit was transferred, unless no write of its source is
       outstanding, and holds its lane at most 16 cycles.
     - ``r4_6``
   * - R6-7
     - Two peers' ordered writes to two lines of different slices reach the
       sequencers crosswise, and each write that waits for its number holds a
       round that the other's predecessor waits for.
     - minor, hang
     - A peer's requests reach the sequencers of both slices in the order
       they leave the link's request FIFO, because each takes its stamp in
       the cycle after it gets its home entry. With that order no cycle
       forms.
     - ``peer_order_slices``
   * - R6-8
     - A repeated or stale stamp (distance 255) can be read as not being a
       routing error in the error log text.
     - minor
     - The text names distance 32 or more, repeated and stale stamps
       included.
     - ``r5_5``
   * - R6-9
     - The microarchitecture described the source's flag as "left for the
       link" while the specification ends pending at the flit transfer or
       when nothing is outstanding.
     - minor
     - The flag is described as the pending flag.
     - document only

Four slices
-----------

The change to four slices, two-message response lanes on die, retries per
home and slice, and the read's GRANT in the tag of its link data flits was
reviewed from the documents alone before it was built.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - With a full filter each read costs five messages per link direction
       (request, GRANT, ACK, back-invalidation and its answer), 2.15 per
       cycle at 0.86 data flits against 2.28 slots, so queued
       back-invalidations lengthen evictions until the victim buffer fills.
     - serious, target 1
     - A read's GRANT rides in the tag of its beat 0 data flit and takes no
       message slot, 1.72 messages per cycle against 2.28. The packer fills
       header slots before it spends a message flit.
     - ``link`` bench (GRANT tags, header-first packing), ``throughput``
       (known issue)
   * - C2
     - Retried requesters were recorded per home. Slice 0 is full toward H
       and R1 is recorded, so R2 for slice 1, which has free entries, is
       retried behind R1 and every new request to H waits for slice 0.
     - serious, target 1
     - Records, the retry rule and grants are per home and slice, and a
       CREDIT_GRANT goes out whenever the class has an unreserved free
       entry. A fence of a home with records waiting grants each record and
       ends each resend with an error.
     - ``slice_full``, ``grant_slices``, ``fence_records``, ``odp`` bench
   * - C3
     - With a full filter one sequencer release port per slice must take
       home reads, requester reads, evictions and requester snoops, about
       1.3 per cycle.
     - serious, target 1
     - The home half of the sequencer releases only home reads and
       evictions, 0.65 per cycle at four slices, and the requester half is
       kept in the requester tracker.
     - rate table, ``throughput`` (known issue)
   * - C4
     - One valid, message and credit pulse per response channel carries one
       message per lane and cycle, and the budget left out back-invalidation
       answers and eviction COMPs.
     - serious, target 1
     - Two slots per response lane, each with its own valid, and a credit
       return that counts up to two. Both directions carry 5.2 messages per
       cycle against 6.
     - ``rsp_slots``, ``grant_slices``, ``odp`` bench
   * - C5
     - An HN wait times out, the entry is freed and reused, and the late
       GRANT and beats land in the new transaction's buffer.
     - serious, corruption
     - The entry stays allocated until the late answer, which is completed
       on die and discarded.
     - ``hn_timeout_late``
   * - S1
     - The 64 lines of a page homed at one socket spread over four slices,
       and a read could be served by another slice's entries.
     - minor
     - Each line's slice is ``slice_of(la)``, and every id names that slice.
     - ``page_slices``
   * - S2
     - One source's ordered writes to four slices of one home could be
       released out of stamp order when their links and slices differ.
     - serious, order
     - The commit buffer keeps one number order per source and home across
       slices.
     - ``ordered_slices``

Open findings closed
--------------------

Faults that were listed as known issues, and findings of earlier reviews
without a fix, were closed with a rule and a test that failed before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - Four held on-die snoops take every engine entry of a slice, so HN
       snoops of other lines wait for the hold, and held evictions fill the
       victim buffer so that every allocation of the slice retries.
     - major
     - Held snoops move to a queue of 16 per slice and re-enter ahead of new
       HN snoops. A victim listing a held peer is displaced only when every
       way of the set lists one.
     - ``hold_other_lines``
   * - K2
     - A read parked behind a held read is held again for a peer fenced
       later, and its requester's remote-home wait expires and fences the
       healthy home.
     - major
     - Each transaction takes its hold set when it arrives at the home, so a
       peer fenced later never holds it. The remote-home limit covers
       ``F + T + 4(S + 2H) + Q``.
     - ``hold_parked_read``, ``r4_3``
   * - K3
     - An eviction's writeback is at the HN behind a held on-die snoop of
       its line, and its HN wait expires although the HN is healthy.
     - major
     - The eviction's HN wait stands still while a snoop of its line is
       held, as the home entries' waits do.
     - ``hold_evict_hn_wait``
   * - K4
     - An on-die snoop poisons a fenced owner's line while an eviction of it
       is pending and leaves the record alone, so ``POISONED_p`` counts the
       line twice.
     - minor
     - A poisoning snoop writes the record even when an eviction is pending.
     - ``hold_evict_poison_once``
   * - K5
     - An allocation retried because the victim buffer is full could turn
       the set's pseudo-LRU tree, so the victim taken later depended on how
       often the allocation was retried.
     - minor
     - A retried allocation writes no way, no victim-buffer record and no
       pseudo-LRU bit. The rule is in the specification.
     - ``sf`` bench, victim order with the victim buffer full
   * - K6
     - A snoop and a die read of a line meeting a writeback's beat writes
       at some cycle offset could be answered with stale or partial data.
     - serious, corruption
     - No fault found. The test lands both at every offset from -16 to +12
       cycles around each beat write.
     - ``written_beats``
   * - K7
     - The home's commit-buffer slot cap was never reached in the tests, the
       COMP of a stale stamp had no cycle bound, and a write accepted before
       its predecessor's flit was transferred was caught only when its own
       WR_GO came first.
     - minor
     - The cap is reached at 86 slots, the stale COMP leaves within 32
       counted cycles, and the reference model takes acceptance from the
       first answer that implies it.
     - ``ordered_slot_cap``, ``ordered_errors``, ``ordered_after_flit``
   * - K8
     - An ordered routing error and another lane's routing error in one
       cycle could log the wrong one, and more than one held COMP could
       leave in a cycle.
     - minor
     - The ordered error is logged first, and the die checks one held COMP
       per cycle in every run.
     - ``ordered_route_first``, every run with ordering sources
   * - K9
     - The ordered-write model granted a write whose home was fenced after
       its order retry like a FENCE, so the recorded form of the grant was
       never checked.
     - minor
     - The model grants a recorded write in the form it was recorded.
     - ``make model`` (ordered-write model)
   * - K10
     - The grouped picker of the home tracker's snoop-filter port passed an
       entry without bound when its peer's floor state changed every second
       cycle.
     - serious, starvation
     - An entry keeps the group it had when it began to wait.
     - ``make formal`` (``group_swing``), ``common`` bench
   * - K11
     - A GRANT message without data that names a waiting read on the link
       was taken as the read's answer and passed to the die as a GRANT
       without data, so the caching agent got a granted state and no line.
       No flow sends that form.
     - moderate, containment
     - The link carries a GRANT only in the tag of a read's beat 0. A GRANT
       message, with ``data_follows`` 0 or 1, is a class error of the
       unpacker, which fences the peer and logs code 2, and the read ends
       with COMP ``RESP_ERR`` as a read of a fenced home. The requester
       tracker no longer takes a GRANT message.
     - ``protocol_error`` (kind grant_bare_read, with and without
       ``+DATA_FOLLOWS``), ``grant_message`` (three and four sockets, with
       and without ``data_follows``), ``link`` bench (error cases 11 and 12)
   * - K12
     - A faulty home sends COMP ``RESP_OK`` for a waiting RD_SHARED,
       RD_UNIQUE or RD_DEVICE. The COMP passed the idle-entry check and went
       to the die, so the caching agent got a completion and no line. A COMP
       beside beat 1 of the same read in one cycle also passed, and the read
       then ended with the COMP.
     - serious, containment
     - A read takes a COMP only before its GRANT and its first beat, and a
       read other than a CLEAN_UNIQUE only a COMP with ``RESP_ERR``. The
       requester tracker refuses any other COMP as an idle-entry error, so
       the home is fenced with code 2 and the read ends with COMP
       ``RESP_ERR`` as a read of a fenced home. The same-cycle rule covers
       both beats.
     - ``protocol_error`` (kinds comp_ok_read for RD_SHARED, RD_UNIQUE and
       RD_DEVICE, and comp_beat1)
   * - K13
     - With the GRANT in the tag of beat 0, the ACK wait had no defined start,
       and the wait for the ACK after the COMP of a CLEAN_UNIQUE was not
       listed. Were it untimed, a grantee that went silent with its link up
       would park later reads of the line until their requesters fenced the
       healthy home.
     - serious, healthy home fenced
     - The home tracker already times that wait with limit S. The
       specification lists it and starts an ACK wait when beat 0 with the
       GRANT, or the COMP, is handed to the packer.
     - ``fence_silent_ack``

Review of the four-slice specification
--------------------------------------

The specification and microarchitecture after the four-slice change, with the
containment and snoop-filter changes above, were reviewed from the documents
alone. Findings without a fix are in the README's known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R7-1
     - B is fenced and 20 HN snoops of lines that B holds in one slice are
       held. Sixteen fill the hold queue and four the engine's on-die
       entries, so an HN snoop of another line waits at intake, and a healthy
       peer's read that the HN ordered behind it is timed on the HN and ends
       with an error.
     - serious, wrong error to a healthy peer
     - A snoop that would be set aside while the 16 places of its slice's
       queue are taken is not held. Its hold set is cleared, and so is that of
       every held transaction of its line that it waits for, so the engine's
       entries never wait for a hold. It goes on with poison where the owner
       is fenced. The specification states the limit.
     - ``hold_queue_full``
   * - R7-2
     - A hold keeps a victim-buffer record when every way of a set lists the
       held peer, and held requests keep their peer's home entries, so a
       request waiting in the link's request FIFO behind them takes its entry
       after a later fence and is held for it, past the remote-home limit.
     - serious, healthy home fenced
     - A peer request takes its hold set when its flit is received and keeps
       it in the link's request FIFO. Held evictions take at most
       ``SF_VB_HELD`` (24) victim-buffer records per slice, and an eviction
       created while all are taken is not held, so the other 72 stay free for
       victims that are not held.
     - ``hold_request_fifo``, ``hold_victim_share``
   * - R7-3
     - With a full filter the snoop filter's ports sustain 0.56 operations per
       cycle against 0.65, and the rate table still held two-slice figures.
     - serious, target 1
     - Rate table redone at four slices. The victim buffer has 96 records.
       The port rate stays short and is the named next bottleneck.
     - ``throughput`` with a full filter (known issue), ``sf`` bench
   * - R7-4
     - An unbroken stream of ordered writes with routing errors keeps
       another lane's routing-error COMP out of its queue without bound,
       because ordered routing errors are taken first.
     - serious, hang
     - After an ordered routing error has passed over a COMP that could
       enter, the ordered requests wait for a cycle, so the two take turns.
       The specification bounds the wait at 2*NP-1 cycles while the response
       queues have room.
     - ``odp`` bench (error stream), assertion ``lanes_after_ordered``
   * - R7-5
     - A fifth RETRY of a lane whose response queue of four is full had no
       stated outcome, and the text said a retry never stalls the pipeline.
     - minor
     - The specification states that the request waits at the admission
       check and its lane stalls until a place frees, which the port does.
     - ``odp`` bench (retry burst)
   * - R7-6
     - The order grant's reservation and the recording of ordered writes
       still say "its home" where the class is the home and slice.
     - minor
     - The specification and microarchitecture name the class, the home and
       the slice of the write's line.
     - ``ordered_slices``, ``odp`` bench (ordered writes)
   * - R7-7
     - A GRANT without data on the link was allowed by the format but never
       sent by the flows, and beat 1 before beat 0 was allowed though a
       healthy peer never sends it.
     - minor
     - The idle-entry table is keyed by opcode and entry kind. The GRANT
       without data is closed under K11.
     - ``protocol_error`` (kinds grant_bare_write, grant_bare_read,
       beat1_first and beat1_repeat)
   * - R7-8
     - Quota reset values, ``BACK_INVALIDATIONS_p`` and ``ERROR_TXN`` kept
       two-slice figures and a 12-bit txn.
     - minor
     - The specification gives E = DEPTH/4, floor 16 and cap 64 at the
       default depth, HT_DEPTH/4 and a 13-bit txn, as the registers do.
     - ``registers``, ``reg_events``
   * - R7-9
     - The error log and the retry section define a routing error's arrival
       differently.
     - minor
     - The retry section defines the arrival of a retried request only. A
       routing error occurs in the first cycle in which the admission check
       finds it, as the port counts and logs it.
     - ``r3_8``, ``r5_4``, ``r7_9`` for a home fenced while a request waits
       at the check
   * - R7-10
     - The documents disagree on what an on-die snoop does to a record that a
       pending eviction has not read.
     - minor
     - Stated once, under snoops from the home node. The rule then was that
       the snoop writes no record while an eviction of the line exists. Row
       H1 replaced it.
     - ``dr4`` for an eviction that owns the line, ``r7_10`` for one parked
       in the sequencer, with a healthy and a fenced owner. An eviction
       waiting for its lookup is not covered.
   * - R7-11
     - With 96 victim-buffer records the snoop engine's single-stage arbiters
       cover 100 entries, past one find-first over 64 per stage.
     - minor, clock
     - The engine's own-entry schedulers use the grouped picker, with the
       bound (G + 1) x 64.
     - ``sf_evict``, ``dr4``, ``four_rounds``, assertions of the picker

Review of the containment fixes
-------------------------------

The specification and microarchitecture after the containment changes that
followed the four-slice review (hold sets taken when a request is received,
the held share of the victim buffer, the hold store's overflow and on-die
snoops beside an eviction) and the turns of ordered and lane routing errors
were reviewed from the documents alone.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R8-1
     - B is fenced and C's reads of B's lines take C's home entries of the
       slice, so C's read of X waits in the request FIFO with hold set {B}.
       D, which X's record lists, is fenced late in B's hold, and the HN's
       snoop of X arrives held for D before the read takes its entry. Only
       allocated entries narrowed a snoop's set, so the read keeps its HN
       request back until D's hold ends, about 2Q after it arrived, and C
       fences the healthy home. A peer request or eviction that takes its
       place in the sequencer ahead of the read fails the same way.
     - serious, healthy home fenced
     - A new home entry or eviction narrows the hold sets of the on-die
       snoops of its line, and of the home entries and evictions ahead of it
       in the sequencer, to the peers of its own set. An arriving on-die
       snoop is narrowed by the evictions of its line as by its home
       entries. A transaction therefore waits only for peers fenced before
       it arrived, and Q is unchanged.
     - ``hold_second_fence``
   * - R8-2
     - An eviction at the HN whose record lists B, created before B's fence
       or past the held share, meets an on-die snoop of its line that waits
       on that record and is set aside, and the HN orders the eviction behind
       the snoop. With the share taken, 16 such evictions per slice and
       evictions waiting at the HN fill the victim buffer, and a read over
       an unheld victim is retried until the hold ends. The documents also
       gave an eviction over an unmarked victim the hold bits.
     - moderate, held work takes shared records
     - An eviction gets a hold set only when its victim takes a place of the
       share, and the set is the held peers that the victim lists. Through
       the narrowing of R8-1 an eviction with an empty set clears the sets of
       the transactions of its line that it may wait for, and an on-die
       snoop beside it arrives with an empty set.
     - ``hold_victim_records``
   * - R8-3
     - Home h is silent, so the requester entries of class (h, s) stay taken
       and its 64 records fill. The microarchitecture showed an ordered write
       to h at distance 0 to the commit buffer only while the record queue of
       its class had room, so the write and the requests to healthy homes
       behind it on its lane would wait until h is fenced.
     - moderate
     - The port already showed the write and counted its agent past the
       records. The documents now state the rule once: only a write can get
       an entry retry, it is recorded or counted like any retried request,
       and a FENCE has no class. The port no longer holds a FENCE or a write
       with a routing error for its agent's count.
     - ``odp`` bench (ordered write at a full class)
   * - R8-4
     - An eviction waited while an on-die snoop had read the record and not
       written it, but a snoop beside an eviction writes no record. The
       no-write rule named an eviction at any time in the snoop's run, also
       one created after the record write.
     - minor
     - The wait ends when the snoop has written the record or goes on to
       its answer without one. The rule for a snoop's record write beside an
       eviction is that of row H1.
     - Wording. ``dr4`` and ``hold_evict_poison_once`` run snoops beside
       evictions.
   * - R8-5
     - The microarchitecture logged a routing error in its arrival cycle,
       while the interface says it occurs in the first cycle in which the
       admission check finds it.
     - minor
     - The microarchitecture uses the interface wording, which is what the
       port does.
     - ``odp`` bench (routing-error log)
   * - R8-6
     - W1 is accepted and W2 of the same source reaches lane 0 a cycle later.
       Ordered requests on the other lanes and routing-error COMPs that take
       turns with them delay W2's turn at the commit buffer, so W2 kept its
       lane 17 cycles or more against the stated 16.
     - minor
     - Each lane shows its write to the buffer, which gives the order retry
       in the cycle the source has waited 16 cycles, without waiting for the
       lane's turn. The bound of 16 cycles stays and excludes cycles with the
       lane's response queue full.
     - ``odp`` bench (held write), ``ordered_after_flit``
   * - R8-7
     - The rate table of the microarchitecture had lost its header and the
       row of the response lanes toward the die, so it did not render.
     - minor
     - Restored, with 5.2 messages per cycle toward the die against six
       slots, 5.99 measured.
     - reStructuredText parse of the documents

Review of the GRANT tag and the registered turns
------------------------------------------------

The specification and microarchitecture were reviewed from the documents
alone after four changes: a GRANT travels on a link only as the tag of beat 0,
the packer checks credit returns against its count before the cycle's sends,
the home tracker registers the order turn, and the on-die port registers its
forward into the requester tracker.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R9-1
     - B's CLEAN_UNIQUE of X at A gets COMP, and B goes silent with its link
       up. The timed waits named only the ACK after a GRANT, so A's entry
       could wait untimed, C's read of X would park behind it, and C's
       remote-home wait would fence A, which is healthy.
     - serious, wrong error
     - The home tracker already times that wait. The specification lists it
       and gives its start (closed under K13).
     - ``fence_silent_ack``
   * - R9-2
     - The rule for a GRANT message said that the read it names ends with an
       error, though the GRANT can name a read of a healthy home, a
       CLEAN_UNIQUE that already had its COMP, a write or no entry.
     - serious, wrong error
     - A GRANT message changes no entry. The requester entries of the fenced
       home end as the fence describes, and every other entry goes on, which
       is what the unpacker does.
     - ``grant_message``, ``protocol_error`` (kind grant_bare_read)
   * - R9-3
     - A faulty home answers C's RD_UNIQUE with COMP ``RESP_OK``. The
       idle-entry check took it, and the caching agent got a completion and
       no line. A COMP beside beat 1 in one cycle was not covered by the
       same-cycle rule.
     - serious, containment
     - A COMP takes a read only before any GRANT or beat, and a COMP with
       ``RESP_OK`` takes only a CLEAN_UNIQUE. The same-cycle rule covers
       beat 1 (closed under K12).
     - ``protocol_error`` (kinds comp_ok_read and comp_beat1)
   * - R9-4
     - The GRANT tag's ``resp`` is always ``RESP_OK``, but no outcome is
       given for ``RESP_ERR`` or for a state the home never grants.
     - minor
     - The specification lists the states each read can be granted, and any
       other tag is an idle-entry protocol error. The requester tracker
       leaves such a beat 0 untaken, so the home is fenced with code 2 and
       the read ends with COMP ``RESP_ERR`` on die. Assertions check that no
       such GRANT is taken by an entry or sent to the die.
     - ``protocol_error`` (kinds grant_tag_err and grant_tag_state),
       ``rt`` bench
   * - R9-5
     - "A CLEAN_UNIQUE whose requester still holds the line" is not a
       condition the home can see.
     - minor
     - The condition is that the record still lists the requester as
       present.
     - Wording. ``upgrade``
   * - R9-6
     - The packer's check compared a credit return with its count before
       the cycle's sends, while the protocol-error table spoke of the count
       the return would raise, so a faulty peer's return could be an error
       for one and not for the other.
     - minor
     - The table gives the count at the start of the cycle in which the flit
       is in the input register, without that cycle's sends, as the packer
       does. No return of a healthy peer can be for a message sent in that
       cycle.
     - ``protocol_error`` (kind credit), ``link`` bench
   * - R9-7
     - The registered order turn did not say when the pick of ordered
       writes may move, so a write in turn could seem to lose its turn on
       every visit and starve.
     - serious, hang
     - The pick moves only while the write it shows is not in turn and stays
       on a write in turn until it is issued or loses its want. The turn is
       kept one cycle for its entry alone. Assertions check that a write
       issues only in turn and that a turn is given only to a write in turn.
     - ``ordered``, ``ordered_mixed``, ``home`` bench
   * - R9-8
     - The note that a slice issues one ordered write in three cycles, "the
       0.33 that the row needs", proves no rate and caps one source's stream
       to one home below the link's rate.
     - minor
     - The note states the bound as a cap. The requirements give ordered
       writes no rate target, and the bound was not measured.
     - Wording
   * - R9-9
     - The registered forward into the requester tracker holds every read's
       entry a cycle longer, so the requester row's measured 275 and 349
       cycles per read are stale.
     - minor
     - Stated in the rate table. The default-size data-slot run shows whether
       the target still holds.
     - ``throughput``
   * - R9-10
     - The register copy of the commit buffer's record at the expected stamp
       and the home tracker's two-stage select were changed without a row.
     - minor
     - Listed here. An assertion compares the copy with the record every
       cycle, and the select is checked by the picker proofs and the common
       bench.
     - ``icb`` bench, ``make formal`` (icb, rr_pick, group_pick), ``common``
       bench

Review of the snoop-filter bank budget and the registered boundaries
--------------------------------------------------------------------

The architecture's changes after the fourth build were reviewed from the
requirements, the architecture, the specification and the microarchitecture
alone. The reviewer found the blind write to a pinned way safe under the
stated rules and counted three bank cycles per read at about half of the
banks' time.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Default build, uniform reads. A requester entry is held 276 cycles per
       read against the 295 that 384 entries allow (margin 1.07). The
       boundary registers on the read's loop (port, requester tracker,
       packer, unpacker, home tracker, sequencer, snoop filter, line buffer,
       release, quota, credit grant) add about ten cycles and bring the
       margin near 1.03, and no table adds them up.
     - serious, target 1
     - The rate table gains a latency column, the cycles each unit adds to a
       read's loop through its requester entry. Registers added on that loop
       are paid back, for example by sending the CREDIT_GRANT as soon as the
       entry's release is certain.
     - ``throughput`` at the default build (suite ci) and with ``+SF_FULL``
       (suite known). The latency column is not yet in the rate table, so
       the added cycles are not yet covered.
   * - D2
     - A staging head is offered to a line-buffer front end in cycle t, the
       grant is registered and the head pops in t+1, so the next offer
       leaves a flop in t+2. A stream then moves 0.5 beats per cycle against
       0.86, and so does any queue that advances on another unit's grant.
     - serious, target 1
     - The asker presents its head and the entry behind it, so the owner,
       knowing its own last grant, can grant back to back. An exchange that
       cannot is a listed exception with path delays of its own.
     - ``common``, staged streams: RAM staging FIFOs whose heads leave on
       the bank's grant, one die lane, two, and a link with two die lanes,
       24 beats each, fail above 25 cycles. Each moves 24 beats in 24
       cycles. The ``odp`` bench's line-buffer model is not timed.
   * - D3
     - SF_WAYS = 4. C is fenced, and B's four reads of lines in one set whose
       records list C hit, pin their ways and wait in the hold. D's read of
       another line of the set, outside the hold set, is retried until the
       hold ends, passes its requester's remote-home limit and gets the
       healthy home fenced. Retries on an all-pinned set also had no aging.
     - serious, target 4 and containment
     - At most SF_WAYS - 1 ways of a set are pinned, and the last way is
       allocated unpinned, so its update reads first. An allocation that
       finds a held peer in the record takes no pin, so no allocation waits
       for pins.
     - ``hold_full_set`` at three and four sockets with SF_WAYS 4 (suite
       ci). D's read must end within twice its unfenced latency plus 256
       cycles and before the hold ends, and no home is fenced or timed out.
       It passes on this design, whose reads pin no ways.
   * - D4
     - A listed exception that passes through a unit is timed with a 35%
       input delay and a 75% output delay, which leaves a negative budget,
       and the wire between the slices and the shared units is never timed.
       The requirements ask for the full-size design synthesized and timed.
     - serious, clock
     - ``make synth`` joins the unit netlists under the top without
       flattening and times the whole default build at the slow corner. Each
       exception gets path delays of its own in the constraints.
     - Not yet covered. ``make synth`` still synthesizes the default build
       in one run, which the machine's memory stopped twice (see the known
       issues).

Findings of the top-level tests
-------------------------------

Faults that the top-level tests found after the reviews are listed with their
fix. The tests named first failed before the fix.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - A has capped B at one home entry of slice 0, B's read in it is held at
       the HN, and 61 more reads of B wait in the request FIFO of link B. B is
       fenced, by a flit of four reads against the three request credits A
       counts for it or by a ``FENCE`` write. The unpacker drops the waiting
       read in the cycle of the fence, as the specification requires, and the
       home tracker's ``req_held`` assertion fails because it allowed no
       request to leave untaken.
     - minor, assertion
     - The microarchitecture states that a request leaves untaken only in
       the first cycle of its peer's fence. ``req_held`` allows exactly that,
       and a second assertion checks that a fenced link offers no request.
       The allocator grants only from the requests of the current cycle, so
       the dropped read takes no entry and is not counted. No logic was
       changed.
     - ``protocol_error`` (kind credit_messages, seeds 154 and 155),
       ``protocol_error`` (kind credit), ``fence_sw``, ``home`` bench
   * - T2
     - Four sockets, 64 home and requester entries, a 4096-entry snoop
       filter. B floods A at 0.16 reads per cycle while C and D read at 0.04
       each, inside the capacity the partitions guarantee them. B's lines
       fill the filter's sets, so nearly every read evicts a record, and A
       sends its HN 0.334 reads and writebacks per cycle against 0.333
       credits. The writebacks leave the slice through a source of their own
       at the on-die port, outside the floors and weights, so C's and D's
       reads wait 32 cycles at the home for the HN (9 without B) and their
       99th-percentile latency rises 1.55 to 1.82 times against the limit of
       1.20.
     - serious, target 2
     - A writeback is charged to the peer whose allocation displaced its
       record and issues through the home tracker's HN picker as a request
       of that peer, taking turns with the peer's home entries. The slice
       has one request source at the on-die port. A writeback that the
       snoop engine offers leaves within 2B + 1 issues of its slice
       (microarchitecture, "Pipelining").
     - ``flood`` at the least sizes, seeds 217 and 219 (suite known), still
       fail at ratios 1.40 to 1.55 (README, known issues). ``flood`` seeds
       218 and 91, ``hn_issue``, ``sf_evict``, ``home`` bench

Review of the GRANT tag check
-----------------------------

The specification's list of the states a GRANT tag may carry, and the
requester tracker's refusal of any other tag as an idle-entry protocol error,
were reviewed from the requirements and the specification alone.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R10-1
     - The specification named the values of ``state`` and ``resp`` only
       through the package, so "the encodings 5 to 7" and the ``resp``
       values 2 and 3 could not be checked from the document.
     - minor
     - "Messages" gives both encodings. The tag rule names ``RESP_ERR``, 2
       and 3 as refused values and the states 5 to 7 as listed for no read.
     - Wording. ``protocol_error`` (kind grant_tag_state, state 7)
   * - R10-2
     - C's CLEAN_UNIQUE of X at A, with C still present, gets COMP
       ``RESP_OK`` of state S or 5 from a faulty A. The tag check covered
       GRANT tags alone, so the COMP's state reached the die, and the table's
       CLEAN_UNIQUE row could be read either way.
     - minor
     - The requester tracker takes a CLEAN_UNIQUE's COMP ``RESP_OK`` only
       with state E or M, and a COMP with ``resp`` 2 or 3 names no waiting
       entry. Either is an idle-entry protocol error, so A is fenced with
       code 2 and the die receives COMP ``RESP_ERR``. Assertions check that
       no such COMP is taken or sent to the die.
     - ``protocol_error`` (kind comp_state), ``rt`` bench
   * - R10-3
     - A faulty home grants a listed state that is wrong for the line, for
       example E for an RD_SHARED while other sockets share it. The text
       read as if the table validated the grant.
     - minor
     - The specification says that the check refuses only states no healthy
       home sends and gives no coherence guarantee for lines homed at a
       faulty peer. The tracker does not act on the state, so other peers
       are not disturbed.
     - Wording
   * - R10-4
     - The paragraph on a refused GRANT tag ended with "every other entry
       goes on", which left out the other requester entries of the fenced
       home.
     - minor
     - It takes the wording of the GRANT-message paragraph. The entries of
       the fenced home end as "Effects of a fence" describes.
     - Wording
   * - R10-5
     - A read that holds beat 1 and no GRANT at a fence was on neither side
       of the fence table's split into answered and not yet answered.
     - minor
     - A read is answered once it has taken its GRANT or a COMP. Beat 1
       alone does not answer it, and the read ends with COMP ``RESP_ERR``
       while its beat 1 is dropped, as the tracker does.
     - ``protocol_error`` (kind grant_tag_state with ``+BEAT1_FIRST``),
       ``rt`` bench
   * - R10-6
     - The tag's ``resp`` is checked although unused fields are ignored,
       and the fields left unchecked were not named: the tag's ``rtxn``,
       ``resp`` of messages other than COMP, and a SNP_RESP state outside
       the snoop table, which gives a grant that depends on the build.
     - minor
     - "Messages" names the checks of COMP and of the GRANT tag as the
       exceptions, and the specification lists the unchecked fields. A check
       of SNP_RESP states against the snoop table is open and listed among
       the known issues of the README.
     - Wording. SNP_RESP check open
   * - R10-7
     - The part of the tag check that needs no entry (``resp`` and states 5
       to 7) could be placed in the unpacker, which drops the whole flit and
       fences a cycle earlier, so two builds could differ at the ports.
     - minor
     - The whole check is made by the requester tracker. The flit's header
       messages are taken as usual, and the fence follows two cycles after
       the slice is offered the beat.
     - Wording. ``protocol_error`` (kind grant_tag_state, state 7)
   * - R10-8
     - R10-6 left the SNP_RESP state open. A peer that answers a SNP_UNIQUE
       with S stays present in the record, and an answer of E, M or 5 to 7
       to a SNP_SHARED is read as neither O nor I, so the grant and the
       record follow a state the peer can never hold.
     - minor
     - The gather refuses a SNP_RESP for a waiting slot unless its state is I,
       or S or O after SNP_SHARED. The answer changes no slot, the peer is
       fenced two cycles later and logged with code 8 SNP_STATE, and the
       slot treats the peer as a fenced peer that has not answered.
     - ``home`` bench (refused answers to a read unique, a read shared, an
       on-die snoop and a back-invalidation, and a bad state for an idle
       slot), ``regs`` bench (code 8)


Review of the pinned ways and the SNP_RESP state check
------------------------------------------------------

The pinned ways of the snoop filter, the skipped bank reads and their rates,
and the refusal of a SNP_RESP state that its snoop does not allow (error code
8), were reviewed from the requirements and the changed specification and
microarchitecture alone.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R11-1
     - A sharer sends beats for a SNP_UNIQUE before its answer, as the VCs
       allow, and they are written over the HN's data in the home entry's
       line. Its answer is then refused (or it is fenced, or it answers I
       without data), so the requester would get the sharer's bytes
       unpoisoned as the HN's data. With the answer taken as I the slot
       also never completed, because it counted the beats it never expected.
     - serious
     - Early beats of a peer are counted per slot and link until an accepted
       answer of that peer announces data. Completion waits for the
       announced beats plus these counts, and a slot that ends with a count
       left reads as poisoned, so the line leaves with poisoned zero beats.
       A third early beat of one peer is refused as a beat for an idle
       entry. The rule is stated under "Protocol errors".
     - ``home`` bench (a sharer's beats, a refused answer, then I without
       data: the grant carries poisoned zero beats; the old RTL hung)
   * - R11-2
     - An eviction's ``LOOKUP`` skipped its bank read when the buffer compare
       of stage 0 found its line. The decision ran from the buffer writes of
       stage 3 through a compare per entry and a reduction over 96 entries
       into the RAM enable in one cycle, although such a reduction takes two
       stages.
     - serious, clock
     - Stage 0 decides from the op code and the id alone. The snoop engine
       sends an eviction's ``LOOKUP`` and ``VB_FREE`` under id 4 + k for
       buffer entry k, which holds the line until that ``VB_FREE``, and a
       read's ``UPDATE`` finds its pin in the pin table. Every other
       ``LOOKUP`` and ``UPDATE`` reads. In a synthesis of ``acb_sf`` at the
       default build the worst path into a RAM enable went from 369 ps of
       slack through the buffer compare to 609 ps through the pin table
       (static timing of the netlist), and the layout estimate of the whole
       unit from 4 ps to 10 ps. An assertion checks that an eviction's id
       names the entry of its line.
     - ``sf`` bench (``eviction_rate``, 3.00 bank cycles per read),
       ``formal-sf`` with eviction ids chosen freely
   * - R11-3
     - The snoop-filter rates did not give the cost of a read without a pin
       or the builds in which reads go without one, so the bank budget could
       not be judged for small filters.
     - serious, rate
     - The Rates section gives the measured 3.00 bank cycles per read and
       0.65 operations per cycle on each port, four cycles for a read
       without a pin (banks two-thirds busy at 0.33 reads per cycle), and
       the share of reads that find their set's pins taken by build, about
       6% at 1024 entries of 4 ways with 384 home entries and almost none in
       the shipped builds. That share is an estimate from a random placement
       of lines and was not simulated.
     - ``sf`` bench (``eviction_rate``)
   * - R11-4
     - Ways 0 and 1 are pinned by reads whose records list no held peer, and
       ways 2 and 3 are unpinned and list held peer q. The rule that a way
       listing a held peer is taken only when every way does left no way to
       take.
     - minor
     - Both sentences of the specification say "every unpinned way", as the
       victim choice does.
     - ``sf`` bench (held record in a set with pins)
   * - R11-5
     - The specification listed when a read pins no way, which cannot be
       seen at the ports, and the list left out an already pinned way and a
       read id past the pin table.
     - minor
     - The specification says only that a read in progress may pin its way,
       that a pinned way is never taken and that a set always keeps an
       unpinned way, so an allocation waits only for a full victim buffer.
       Which reads pin is left to the microarchitecture.
     - Wording
   * - R11-6
     - A reset in mid-traffic clears the pin table. The sweep was described
       only as writing ways invalid, so a pin bit could be read as a pinned
       way with no read left to clear it.
     - minor
     - The sweep writes an all-zero word, invalid and unpinned, and the bank
       asserts it. A way that is not valid counts as unpinned, and a pin is
       written only with the valid bit. The checks keep a copy of the pin
       bits and assert that every pinned way has exactly one pin-table
       entry. An allocation does not take over a stray pin, because none can
       arise.
     - ``sf`` bench (reset with a read's ``UPDATE``, a pinning ``ALLOC`` and
       a ``LOOKUP`` in the pipeline), ``reset*`` rows, ``formal-sf``,
       ``formal-sf_sweep``
   * - R11-7
     - The microarchitecture had a read send its ``UPDATE`` after an error
       answer that follows its ``ALLOC``, which the specification rules out,
       and said that on-die snoops and writebacks update a pinned line, which
       the sequencer and the snoop ordering prevent.
     - minor
     - A home entry takes ``RESP_ERR`` only from a COMP, which ends a read
       before its ``ALLOC``, and the error path to the record update is
       removed. The microarchitecture states that no ``UPDATE`` other than the
       read's own reaches a pinned way, and an ``UPDATE`` that reads writes
       the pin bit clear. Assertions check both in the filter's ports and the
       home entries.
     - ``home`` and ``sf`` benches, ``formal-sf``, top-level rows
   * - R11-8
     - The containment table said one cause per peer and cycle is logged
       and counted, protocol first, while the error log said all errors of a
       cycle count and the lowest code is logged. Whether a cause in the
       fence cycle counts was not stated.
     - minor
     - One error per peer and cycle, taken in the order 2, 8, 4, 5, 6. Only
       it counts in ERROR_COUNT and sets its IRQ_STATUS bit. Causes from the
       cycle after the first cause find the peer fenced and are dropped. This
       is what the RTL does: code 8 is masked by an unpacker error and by a
       fenced peer at the top level, and containment's logs give way to a
       protocol error.
     - Wording. ``regs`` bench, ``protocol_error`` rows
   * - R11-9
     - Code 2 or code 8 for one peer depends on how long a refused SNP_RESP
       waits at the head of the response buffer, which the specification
       does not time.
     - minor
     - Declared order-free: when the unpacker finds an error of p in a later
       flit, the log may hold code 2 or code 8, exactly one of them counts,
       and p is fenced once.
     - Wording
   * - R11-10
     - "Back-invalidation" named an eviction's SNP_INV in the state check,
       while BACK_INVALIDATIONS_p counts SNP_UNIQUE sent for HN snoops.
     - minor
     - The sentence now reads "an eviction's snoop goes to them as SNP_INV".
     - Wording
   * - R11-11
     - The microarchitecture gave no account of the state check, and only
       one error bit per link left the slices, so containment could neither
       log code 8 nor put code 2 ahead of it.
     - minor
     - The slice has a separate state-error bit per link beside the idle
       bit. The microarchitecture now describes the check in the gather, its
       latency (fence two cycles after the slice is offered the answer) and
       the masking at the top level.
     - Wording. ``home`` bench (state error per answer and cycle)
   * - R11-12
     - The word layout gave a 27-bit tag at the default size. The tag has 28
       bits, and with the record, valid and pin bits the word fills the
       macro's 39 bits exactly.
     - minor
     - The microarchitecture gives the word's fields and its width of
       50 - log2(S) bits with a table for the shipped builds. A build with
       1024 sets per bank now takes two macros per way.
     - Wording

Record faults of the home side
------------------------------

Directed cases at the ports found the faults below. Each has a unit-bench
case and a top-level row that failed before its fix.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - B holds X in S. B's CLEAN_UNIQUE waits at the HN, B's reads of X's set
       displace X's record into the victim buffer and park an eviction of X.
       The HN snoops X and B answers I, but the snoop writes no record beside
       an eviction, so the CLEAN_UNIQUE still finds B present and completes
       with COMP E and no data.
     - serious, corruption
     - An HN snoop writes its record also while an eviction of the line
       exists. The victim-buffer entry stays until the eviction frees it, so
       every later reader, the eviction included, finds the record without
       the invalidated peers.
     - ``home`` bench, ``clean_unique_lost``, ``r7_10``
   * - H2
     - B's WB_DIRTY waits at the HN for WR_GO. An HN SNP_SHARED takes B's
       answer from the writeback's buffer, but the record keeps B present,
       so a second HN snoop snoops B again.
     - major
     - The SNP_SHARED record write also removes the peer whose answer came
       from its writeback.
     - ``home`` bench, ``wb_snoop_twice``
   * - H3
     - A RETRY or routing-error COMP made by the on-die port carried the
       request's ``device`` and ``granted`` bits (and a COMP its address).
     - minor
     - Every message the port makes starts from zero and takes only the
       fields the specification gives it.
     - ``odp`` bench, ``bridge_fields``
   * - H4
     - At two sockets a read's ACK ends its round before its record write.
       B's next request of the line parks behind an eviction, and the
       sequencer's round check counts the ended round and fires.
     - minor, false check
     - The check counts the rounds that start from the request's lookup on,
       from round-start reports of the owners.
     - ``seq`` bench, ``round_after_ack``
   * - H5
     - A link goes down while a beat of its peer waits at a line-buffer
       front end. The unpacker drops the beat, and the front end's hold
       assertion fires.
     - minor, false check
     - The front end's hold and wait assertions allow a beat withdrawn by a
       fenced link, and nothing else.
     - ``common`` bench, ``link_down_beats``
   * - H6
     - The layout gave every port 400 ps, but the home tracker's unpacker
       drives its request valid from logic and pops on the ready in the same
       cycle, so the layout figure did not describe the tracker in the bridge.
     - major, sign-off
     - Layout reads the unit constraints of synthesis, each same-cycle
       exchange has a budget of its own, and the tracker's line-buffer reads,
       writeback ready and ordered-write issue leave flops. The home tracker
       and the snoop-filter slice still miss (README, known issues).
     - ``make pnr``, ``make lec``

Review of the record writes of HN snoops
----------------------------------------

The changes above to the specification and microarchitecture (record writes
beside an eviction, the writeback's record after an HN snoop, the CD's rules
for its pending writebacks, the round count, the on-die port's own messages)
were reviewed from the requirements and the changed documents alone.

.. list-table::
   :header-rows: 1
   :widths: 6 36 10 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R12-1
     - B's CD answers a snoop from its pending WB_DIRTY, C takes the dirty
       data and writes the line. B's WB_DIRTY then owns X at H with its old
       beats, and an HN snoop would take B's answer from the writeback and
       hand the HN stale data.
     - serious, corruption
     - A writeback answers an HN snoop only while the record names its peer
       as owner, as the snoop engine does. The specification now says so.
     - ``home`` bench (writeback that lost ownership, two HN snoops)
   * - R12-2
     - B's ACK and B's next request of X travel on different channels. The
       request looks up before H takes the ACK, and the round check counted
       B's ended round, five against four.
     - major, false check
     - A round that began before the request's lookup is not counted. The
       specification allows one request per peer and line whose round has
       not begun.
     - ``seq`` bench
   * - R12-3
     - A round that starts and ends between a request's arrival and its
       lookup is not counted by the sequencer's check.
     - minor
     - Stated as a limit of that check. The bound at the ports is counted by
       the top-level tests.
     - ``four_rounds``, ``round_after_ack``
   * - R12-4
     - An eviction that owns its line but waits for the late COMP of an
       earlier eviction in its victim-buffer slot held an HN snoop of the line,
       a wait that depends on the HN. The text also left open from which
       point an eviction owns the line for an HN snoop.
     - minor
     - An eviction owns the line for an HN snoop from its filter lookup.
       Before it, the snoop goes on as for a parked eviction.
     - ``home`` bench (late COMP in the slot)
   * - R12-5
     - A WB_DIRTY ended by a routing-error COMP gets no WR_GO, so the CD's
       new rule would keep the line closed for good.
     - minor
     - The CD waits for WR_GO or COMP.
     - Wording
   * - R12-6
     - The ``rtxn`` of an ordered COMP names a commit-buffer slot, which can
       pass the index range of requester entries.
     - minor
     - Listed as the one exception in "Identifiers", with the FENCE's COMP.
     - Wording
   * - R12-7
     - The ``dst_socket`` of an order RETRY of a FENCE or a routing-error
       write was given only in the microarchitecture.
     - minor
     - Stated under "Acceptance on die", with its count.
     - Wording. ``odp`` bench
   * - R12-8
     - The line-buffer front end's handling of a dropped link beat was not
       described.
     - minor
     - Described under "Line buffers".
     - Wording
