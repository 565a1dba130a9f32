Test plan
=========

Verification of the bridge has three layers. Unit testbenches cover the blocks
whose behaviour is hard to reach from the ports: the common blocks, the flit
path, the snoop filter, the on-die port with its registers, the requester
tracker, the hold store of the snoop engine and one slice. The top-level
environment joins two to four bridges through a link model, drives each
socket's die from a home-node model and a caching-domain model, and checks
every load against a reference model that keeps each line's state in every
socket and the global order of writes. The protocol models check the message
protocol and the home-side pipeline before simulation.

Every test is self-checking, ends with a line ``PASS <name>`` and has a cycle
watchdog. Expected values come from the reference model or from the testbench's
own model of the unit, never from the design.

Unit tests
----------

=========== ====================================================================
Test        What it checks
=========== ====================================================================
common      FIFOs (flop and RAM), credit counters, credit return, round-robin and
            weighted arbiters, find-first, reset synchronizer and RAM wrappers
            against reference models in the testbench, the two-group picker's
            run limit and turns within each group with a quarter of its picks
            left untaken, the two-stage select of a picked entry's word, and
            RAM staging heads into the line-buffer front end at a beat a cycle
link        two packer and unpacker pairs back to back through a delay line:
            every message and beat once, in order per source and VC, at the
            right slice, credits never exceeded, no protocol error at full
            rate, each class of protocol error flagged and its flit dropped,
            data flits favoured, home-side beat share w/(w+1) under saturation,
            ordered writes reported exactly in the cycle after the transfer of
            their flit (also after the link held it) and never by a fenced
            packer
sf          snoop filter at the smallest and default sizes: records, allocation
            and victim choice, victim buffer, retry when it is full, same-set
            hazards, sweep after reset, fixed latency, at four ways every
            victim of one set against a tree pseudo-LRU model, and with a peer
            held the record without it displaced first and the held share of
            the victim buffer filled, passed and taken again, reads that pin
            their ways (the last unpinned way, a held record in a set with
            pins, lookups of a pinned line, a fence while a pin is held, a
            reset with pins held and operations in the pipeline), evictions'
            lookups and frees under their eviction ids, and at most three RAM
            cycles per read with its eviction
odp         routing ranges and interleave table, routing errors, steering, retry
            then credit grant oldest first, lane routing errors within their
            bound beside a stream of ordered ones, credits in both directions,
            register reset values and refused writes, die data credits freed
            only at the bank writes of a bank model that is slow in alternate
            phases, with no staging FIFO past 32 beats, an ordered write behind
            a pending predecessor leaving its lane within 16 cycles while
            ordered and lane routing errors take the other lanes' turns, an
            ordered write to a class past its 64 records retried at once
            with the reads to other homes behind it forwarded, the ordered bit
            on other requests ending them as routing errors, the CD's txn,
            agent and stamp on the WR_GO and COMPs of ordered writes, and a
            FENCE ahead of its source's write retried and granted toward the
            own socket with txn zero
rt          requester flows with each read's GRANT in the tag of its beat 0 and
            beat 1 before or after beat 0, acknowledgement order, writeback
            answers to snoops, line serialization, snoop-entry backpressure, reset
            in mid-traffic, writes refused by their home or fenced after WR_GO
            (ordered and unordered WR_DEVICE, WB_DIRTY) with the CD's beats late,
            the COMP sent only after both beats, reads fenced before their
            answer (error COMP) or after a GRANT with beat 0 alone (beat 1
            poisoned with zero data), a silent home's wait expiring once
            at the last step boundary of its limit, and beat 0 of a read with a
            GRANT tag of ``RESP_ERR`` or a state never granted, which stays at
            the port, is reported as naming an idle entry and ends the read
            with COMP ``RESP_ERR`` at the fence, and the same for a
            CLEAN_UNIQUE's COMP ``RESP_OK`` of state S or 5 and a COMP with
            ``resp`` 2. An idle-entry report anywhere else fails the bench
home        one slice: home reads, dirty forwarding, writebacks, home-node snoops,
            eviction, device traffic, the sequencer against a per-line queue model,
            weighted issue to the HN, a read of a peer within its floor issued
            ahead of another peer's backlog above its floor, a request
            waiting at its peer's cap dropped at the fence without an entry, an HN wait
            expiring at the last step of its limit, ended with an error COMP
            to the peer and its late grant acknowledged and discarded, an
            error COMP of the HN passed on to the peer without a record, a
            sharer's WB_CLEAN completed without the HN and leaving the record,
            an owner's writeback beside a sharer sent to the HN as S, and
            SNP_RESP states refused for a read unique, a read shared, an on-die
            snoop and a back-invalidation, each slot waiting on for an allowed
            answer, with the state error of every answer checked each cycle,
            and a sharer's beats ahead of its refused answer, after which the
            requester must get the line poisoned with zero data
seq         sequencer with most entries on one line for long enough that stamps
            wrap many times, both lookup ports, releases in every pipeline
            position, wakes checked against the oldest arrival of each line
snp_hold    hold store of the snoop engine: release once the peers a snoop
            waits for are no longer held and no matched tracker entry or
            eviction is held, narrowing by later allocations and evictions of
            the line only, narrowing on the way in of a snoop set aside in the
            cycle in which a new tracker entry or eviction of its line reaches
            the store, a full store and a stalled output
qos         one entry pool: floors always granted, caps never passed, pool shares
            w_p / sum(w) within 1% with all classes asking, with one idle, and
            with one capped
icb         requester part of the commit buffer under random traffic with a slow
            die: order and entry retries, order grants with and without an
            entry, stale stamps, COMPs in stamp order per source, the home
            part's number order, and after a reset both halves ready in one
            cycle, upper half first and then in turn
regs        register block: reset values, random timeout writes against the
            rule, the error log with its count and interrupts for every code
            (containment events of one cycle logged by lowest code, then each
            kind alone, code 8 against lower codes of the same cycle),
            routing errors with their backlog, refused writes,
            counters under random events, and the software fence
cnt         fence causes and their logs, timeouts, poison, the hold after a
            fence, step boundaries, and a limit written in the middle of a step
=========== ====================================================================

A snoop set aside in the cycle in which a new eviction of its line reaches the
hold store is narrowed on its way in. A snoop set aside from ``DIE_WAIT`` meets
such an eviction when the eviction is created in its ``DIE_MATCH`` cycle, but
it waits for no peer of its own, and its set is narrowed again in its next
``DIE_MATCH`` while the eviction is live. The peers a snoop waits for change
only for a snoop in ``DIE_HOLD`` that waits behind the pushes of lower entries.
Its lookup answer makes its line the most recently used of the set, so at four
ways an allocation evicts that line no earlier than the third cycle after the
answer, and three snoops of lines with held tracker entries, taken on
consecutive cycles into the lower entries, keep the held snoop back until
then. Each lower entry can take a new snoop every third cycle, so a filter
with more ways, which puts more accesses between the answer and the eviction,
needs only more such snoops. When the eviction's victim fell outside
the held share, its set is empty, and without the narrowing the snoop would
wait in the store for the whole hold. The slice and top-level benches do not line these up, so the case
is tested in ``snp_hold`` only. The cover run ``make formal-snp_hold_reach``
shows that the snoop engine reaches it. Its harness has two sockets with the
peer fenced and held, tracker entries that keep their lines and holds, at most
one HN snoop per line outstanding, and a snoop filter that answers three
cycles after each request and evicts a line no earlier than the third cycle
after that line's answer. The cover is reached at step 18 in about 4 minutes.
The run is not part of ``make formal``.

Top-level tests
---------------

The list with parameters and seeds is ``dv/tests/test_list.txt``. Each flow runs
at two, three and four sockets. Most runs use HT_DEPTH and RT_DEPTH 64 and a
snoop filter of 1024 entries and 4 ways, so that evictions are frequent. A few
run at the default sizes.

=================== ============================================================
Test                What it checks
=================== ============================================================
read_shared         RD_SHARED from a remote socket, grant states
read_unique_forward RD_UNIQUE with a dirty peer, dirty data forwarded by the home
upgrade             CLEAN_UNIQUE with and without the requester still listed
device_rw           device reads and unordered device writes with byte enables
ordered             ordered device writes and fences, one outstanding per source,
                    several sources per socket, with and without entry retries
writeback           WB_DIRTY and WB_CLEAN, record update
hn_snoop            home-node snoops of the bridge, peers back-invalidated
remote_snoop        snoops into the die from a remote home
sf_evict            evictions with back-invalidation of every present peer
sf_evict_wb_cross   a back-invalidation crossing a writeback of the same line
random_mixed        random loads, stores, device traffic and evictions with
                    backpressure on every channel, also from random initial
                    state, and with ordered writes and fences, reordered VCs and
                    held link credits
req_starve          a request channel out of credits while responses drain
one_line            every socket on one line at once, also with reordered VCs
retry               on-die retry and credit grants under a small quota
r3_3                61 agents of one socket send device writes and load remote
                    lines, all in slice 0, so die and link beats load the same
                    requester-side banks. This load stays below the staging
                    FIFO's 32 beats even with credits freed early, and the
                    overflow itself is shown by the ``odp`` bench.
r3_6                61 agents of one socket load lines of one home in both
                    slices under a requester-entry cap of two per slice, so
                    more retried requesters wait than the home's 64 records
errors              routing errors, device attribute mismatches, refused requests
reset_all           every socket reset together in mid-traffic, then an access in
                    the first cycle after reset
round_trip          one read from every socket to every peer on idle links,
                    unloaded round trip near 200 cycles
throughput          uniform reads with no conflicts on every link from a die
                    that fills the requester entries, data-slot figure and
                    retried share of reads per link direction (target at least
                    0.85), at the default sizes and with a full snoop filter
page_slices         the 64 lines of one page, homed at one socket by a route
                    shift of 6 and spread over the four slices, read, shared,
                    written and read back by the home. Every read to the HN
                    comes from a home entry of its line's slice, and every
                    GRANT names a requester entry of that slice.
slice_full          slice 0 full toward a home under a cap of two with a
                    retried read waiting. Reads of the other three slices of
                    that home and of another home are accepted, a new read of
                    slice 0 is retried, and slice 0's records are granted in
                    arrival order.
grant_slices        one retried read in each slice of a home under a cap of
                    one. Raising the cap to two grants all four in one cycle.
rsp_slots           both slots of a response lane in one cycle in each
                    direction, with the die holding two response credits per
                    lane and stalling, and every credit count back at its
                    advertised value after the drain
fence_records       a fence of a home with four retried requesters waiting in
                    each slice. Each is granted once and its resend, like every
                    held read, ends with COMP ``RESP_ERR``.
ordered_slices      ordered writes of one source over all four slices of each
                    home, the first one's data kept back at the requester, then
                    every source of every socket at once with fences
flood               shares at the home and 99th-percentile read latency of the
                    other peers with and without a peer reading at four times
                    their rate (see flooding)
four_rounds         every socket on one line with several agents each, on-die
                    retries, evictions of the line's record and HN snoops, each
                    peer request within NUM_SOCKETS rounds (see rounds), also
                    with reordered VCs
registers           reset value of every register, one wait state, read-only
                    and unmapped addresses, byte strobes, unlisted bits, refused
                    routing, quota and timeout-limit writes, flit counters
reg_events          error log, interrupt status and enables with ``irq_o``, the
                    event counters against the port events of mixed traffic
dr*                 the design-review findings (see the design review)
r2_4                second review R2-4, an ordered write to home C behind one to
                    home B whose requester entries stay busy
r3_8                third review R3-8, two routing errors one cycle apart or in
                    one cycle while the die holds its response credits, then the
                    logged address, txn and agent and ERROR_COUNT
ordered_page        ordered writes held at the HN while device reads and
                    unordered device writes use the same page
ordered_wrap        more than 256 ordered writes from one source, so stamps and
                    link numbers wrap
ordered_errors      the error outcomes of ordered writes and fences
ordered_full        more ordered writes to one home than its commit-buffer cap
ordered_mixed       ordered writes and fences of two sources per socket joining
                    random_mixed traffic with backpressure, also with reordered
                    VCs
r5_4                fifth review R5-4, bursts of routing errors on every lane
                    at once while the die holds its response credits, until
                    each lane holds one at its check, then an ERROR_INFO clear
                    and a burst behind the backlog. ERROR_COUNT counts every
                    burst in full and after the clear only the later burst,
                    which the log then holds
r5_5                fifth review R5-5, ``ROUTE_ERRS`` and the error log after
                    each error outcome of ordered writes and fences
ordered_accept      ordered 1 on a read, stamps at distance 31 and 32, a write
                    to a second home, and a write with no requester entry,
                    also when its home is fenced before the credit grant
ordered_pool        FENCEs behind held writes fill the commit buffer's shared
                    pool, then a routing error and a FENCE wait while a write
                    within its home's floor completes
ordered_slot_cap    writes of one socket fill one home's commit-buffer slots to
                    its cap (86 at four sockets), each source's first COMP held
                    at the HN so the later writes keep only their slots. The
                    last write below the cap gets no order retry. At the cap
                    the next write to that home and a FENCE get one order
                    retry and no grant for 1000 cycles, and a write to another
                    home completes without one
ordered_after_flit  the link toward the home stalls for 600 cycles while a
                    source sends W1 and W2 to that home and a FENCE. Halfway
                    through the stall W1 has not crossed, W2 and the FENCE
                    have one order retry each, and neither is accepted or
                    granted. Each home twice, once with a gap before W2
peer_order_slices   review row R6-7, 24 trials in which two lines of different
                    slices are held by a third peer's writes at the HN while
                    peers P and Q write both lines in crosswise order. When
                    their links carried the requests crosswise, the home must
                    not give P's first line to Q first and P's second line to
                    P first, and at least 8 trials must be crosswise
silent_peer         one peer stops answering in mid-traffic, with its link up or
                    down, and every transaction is held to its bound
fence_modified      a peer fenced by a ``FENCE`` write while it holds a line
                    Modified, poison to every later reader
dr10_peer           one bridge reset alone while its peers run (DR10)
r2_2, r2_3          the second review's fenced home and silent grantee cases
fence_silent_ack    a peer's CLEAN_UNIQUE gets its COMP and the ACK is never
                    sent, with every link up. The home fences the peer for a
                    timeout within the latest expiry of limit S, a read of
                    the line parked behind the upgrade completes with
                    poisoned data and no error, and no other fence is set
protocol_error      a bad flit from one peer fences that peer only
                    (``+KIND`` opcode, class, credit or idle). The kinds
                    idle_rt, idle_ack, idle_snp and idle_beat pass the
                    unpacker and are found by the entry lookup. The kinds
                    grant_bare_write and grant_bare_read send a GRANT message
                    for a writeback and for a waiting read (with
                    ``data_follows`` 1 under ``+DATA_FOLLOWS``), which the
                    unpacker refuses, and the read must end on die with COMP
                    ``RESP_ERR``. beat1_repeat (beat 1 ahead of beat 0, then
                    beat 1 again) checks the idle-entry table. beat1_first has the
                    link send the home's beat 1 of four reads and stores
                    ahead of beat 0, which fences nobody. comp_ok_read
                    answers a waiting RD_SHARED, RD_UNIQUE or RD_DEVICE
                    (``+OP``) with COMP ``RESP_OK`` state M, and comp_beat1
                    sends a COMP ``RESP_ERR`` and beat 1 of a waiting read in
                    one flit. grant_tag_err sends beat 0 of a waiting read
                    with a GRANT tag of ``resp`` ``RESP_ERR`` and a state the
                    read can be granted, and grant_tag_state one with
                    ``RESP_OK`` and a state the read is never granted
                    (``+STATE``, a letter or an encoding), for the read of
                    ``+OP`` (RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE or
                    RD_DEVICE). Under ``+BEAT1_FIRST`` beat 1 of the read is
                    taken first. Each fences the home with code 2, and the
                    read ends on die with COMP ``RESP_ERR`` and no GRANT.
                    comp_state answers a waiting CLEAN_UNIQUE with COMP
                    ``RESP_OK`` of a state other than E or M (``+STATE``), or
                    with a COMP whose ``resp`` is 2 or 3 (``+RESP``). The home
                    is fenced with code 2 and the upgrade ends on die with
                    COMP ``RESP_ERR``.
                    grant_beat1 sends beat 1 of a waiting read with
                    ``grant.valid`` 1, and grant_missing sends its beat 0
                    without the GRANT tag, both of which the unpacker
                    refuses. Each fences the home with code 2, and the read
                    ends on die with COMP ``RESP_ERR``. credit_messages has
                    the victim allow the offender one home entry of slice 0,
                    holds the first of 62 injected reads at the HN so that
                    the others wait in the request FIFO, and then sends a
                    message flit with one read more than the credits the
                    victim counts for the offender (three). The victim must
                    return exactly one request credit during the fill.
                    snp_state keeps the offender's SNP_RESP to the home on
                    the link and sends a copy with a state its snoop does
                    not allow (``+SNOOP`` SNP_SHARED, SNP_UNIQUE or SNP_INV,
                    ``+STATE``). SNP_SHARED goes to the offender as owner of
                    an E grant, SNP_UNIQUE and SNP_INV to it as a sharer, and
                    the snoop comes from the home's die, from a read of
                    socket 1 under ``+BY_PEER`` or, for SNP_INV, from an
                    eviction. The offender is fenced with code 8, the owner's
                    answer is taken as poison (ERROR_COUNT 2, POISONED_p 1),
                    and the reader gets M, or S at the home after
                    SNP_SHARED
grant_message       a home peer answers a waiting read of another socket with
                    a GRANT message (``+DATA_FOLLOWS`` 0 or 1, with the two
                    beats sent after the fence for 1). The peer is fenced with
                    code 2, ERROR_COUNT 1, FENCES_p 1 and TIMEOUTS_p 0, the
                    read ends on die with COMP ``RESP_ERR`` and no GRANT or
                    beat, and the other sockets' traffic completes with no
                    fence or error of theirs
bad_flit            unpacker checks no other test reaches (``+KIND``
                    rts_beat, body_valid or socket_range), each fencing the
                    sender with code 2 and one count while the other sockets
                    run on
reset_alone         one bridge reset alone in mid-traffic, with accesses queued
                    at its ports for the first cycle after the sweep. The rows
                    reset every socket (``+SOCKET``) at two, three and four
                    sockets
write_data_timeout  a peer's writeback gets its WR_GO from the home and the
                    CD's beats are kept at the writer's port. The home fences
                    the writer within the latest expiry of limit S and logs
                    code 4 with the line and the home entry named by the
                    WR_GO's ``rtxn``. Nothing reaches the HN, the late beats
                    are dropped, and a later read of the line is held for the
                    writer and poisoned (code 7, ``POISONED_p`` 1) while the
                    other sockets' traffic completes
hn_timeout          the HN leaves one peer read unanswered, the home ends it
                    with COMP ``RESP_ERR`` within the HN limit and logs code 4
                    for peer 3, and the late answer is completed on die
r3_8                two routing errors one cycle apart and in one cycle, and the
                    error log keeps the first error's address and transaction
r7_9                review row R7-9, retried requests of one home and slice
                    while the die holds its response credits, until each lane
                    holds four RETRYs and one request at its admission check,
                    then a fence of the home. Each waiting request counts as
                    a routing error at the fence, before its COMP can enter
                    its queue, is not counted or logged again after a clear,
                    and ends with COMP ``RESP_ERR``. The requests behind it
                    then count and log on their own, and ``ROUTE_ERRS``
                    counts both once their COMPs enter
r7_10               review row R7-10, an HN snoop of a line whose eviction is
                    parked behind a peer read held at the HN. The snoop writes
                    the buffered record without the owner, so the read snoops
                    nobody and the eviction snoops only the reader. With the
                    owner fenced first, the snoop takes its answer as poison,
                    so ``POISONED_p`` counts 1
hn_timeout_late     a peer read, a peer writeback and an eviction whose requests
                    the HN holds past the HN limit, each ended with code 4 and
                    peer 3 in the log and no fence, then completed on die when
                    the HN lets the request go
hold_second_fence   review row R8-1. A read waits in its link's request FIFO
                    behind held reads of its peer, a second peer is fenced
                    late in the first hold, and the HN's snoop of the read's
                    line arrives held for it. The read must end within the
                    first hold and its requester must not fence the home
hold_victim_records review row R8-2. Sixteen evictions wait at the HN behind
                    on-die snoops of their lines that arrived after the fence,
                    the held share is taken, and evictions kept at the HN take
                    most of the rest of the victim buffer. A read over an
                    unheld victim must end within twice its unfenced latency
                    plus 256 cycles
hold_full_set       review row D3, at SF_WAYS 4 and at three and four sockets.
                    Every record of one set lists C, C is fenced, and B's reads
                    of those lines wait in the hold. D's read of a fifth line
                    of the set (B's own at three sockets) must displace one of
                    them and end within twice its unfenced latency plus 256
                    cycles and before the hold ends. B's reads end after the
                    hold, the eviction then takes one line back, and no home is
                    fenced or timed out
reset_first_cycle   the whole system reset in mid-traffic, with an APB access,
                    an on-die snoop and a request toward every peer queued for
                    the first cycle after the sweep
model_case          replay of the protocol models' counterexamples
ht_cap              home entries of one peer stop at its cap while a peer below
                    its floor is served at once, also with the cap lowered and
                    raised
ht_floor            a peer's floor of home entries while another peer holds the
                    whole shared pool
rt_cap              requester entries toward one home stop at its cap, retries
                    are granted in arrival order, and other homes keep their
                    floors
rt_floor            a home's floor of requester entries while another home holds
                    the whole shared pool
ht_shares           home-entry pool shared among peers by weight
rt_shares           requester-entry pool shared among homes by weight
line_buffers        line data held with the entries at a cap, on both sides
hn_issue            issue to the HN by weight when request credits are scarce
clean_unique_lost   a CLEAN_UNIQUE waits at the HN while the requester's reads
                    of the set park an eviction of the line and an HN snoop
                    invalidates the requester, which then gets GRANT with data
wb_snoop_twice      an HN SNP_SHARED takes a writeback's answer while its
                    WB_DIRTY waits at the HN, and a second HN snoop reaches no
                    peer
bridge_fields       every field of the RETRY, CREDIT_GRANT and routing-error
                    COMP that the bridge makes, device requests and granted
                    ordered resends included
round_after_ack     a peer's request of a line arrives 0 to 7 cycles after its
                    ACK and parks behind an eviction, its rounds counted at the
                    ports against NUM_SOCKETS
link_down_beats     each link of the home falls one cycle after a beat of its
                    peer reaches a busy slice, and the run fails if no beat was
                    waiting at the fall
=================== ============================================================

The die model sends up to two responses per lane and cycle. In half of the
cycles it gives each lane one response before any lane gets a second, and in
the others it fills both slots of a lane before the next, so single and paired
slots occur at any load. A lone response goes in either slot. It takes up to
two responses per lane and cycle from the bridge, slot 0 first, and returns up
to two response credits per lane and cycle. Every credit count from the bridge
is checked against the credits the die has outstanding on that lane and
channel, and every message from the bridge against the credits the die gave,
so a count above what is outstanding, a count of three, or a message without a
credit fails the test.

The die model keeps the retry rule of the on-die protocol. An agent that holds
a retried request for a home and slice sends no new request for that home and
slice until its CREDIT_GRANT arrives, and such requests wait at the die port
while others pass them. A resend that answers a CREDIT_GRANT, with ``ordered``
0 or 1, leaves at once whatever retried requests its agent holds. The scoreboard checks every request that leaves the die
against the RETRY and CREDIT_GRANT messages the die has taken, and checks that
every resend with ``granted`` 1 follows a CREDIT_GRANT for its agent, home and
slice. Requests already on their way when a RETRY arrives can be retried as
well, so an agent may hold more than one retried request. The largest number
held is printed at the end of each test.

Every CREDIT_GRANT with ``ordered`` 0 is also checked against the grant bound
of retried requests. The scoreboard counts these grants per home and slice in
the order the die takes responses, which is their order on the response port
with the lanes of one cycle taken lane 0 first and slot 0 before slot 1. When
an agent holds k retried requests for a home and slice just after a RETRY, its
k-th grant for that home and slice must come no later than the (64 + 64k)-th
grant of the home and slice after the RETRY. Order grants and grants for other
slices of the home are not counted. The largest number of retried requests
waiting for one home and for one home and slice, and the longest wait in
grants, are printed. ``r3_6`` fails unless more than 64 retried requests
waited for one home.

The HN model gathers the two beats of every write that the bridge delivers to
it (WR_DEVICE and WB_DIRTY). A beat number that arrives twice, or a beat for
an id that waits for none, fails the test. The beats of a writeback that the
HN takes into memory must decode to the line and value of their own beat
number unless they are poisoned. A device write is
matched to one write of its line that a caching domain has open in the
reference model. Beat n must carry bytes 32n to 32n+31 of that write where
the CD enabled them, with the CD's byte enables for those bytes. A device
write that matches no open write fails with the first beat that differs.

Link model
~~~~~~~~~~

By default the link model delivers every flit whole and in order, 40 cycles
after it left. Because the specification keeps order only within a VC, the
model can instead split each flit into its messages and beats and queue them
per VC. Each VC then lags by a random delay that changes every 8 to 64
cycles, and the messages that are due are packed into new flits in a random
order of VCs, beats first, with slots filled from the front. The model can
also hold back the credits a receiver returns on one VC, so that its sender
runs dry on that VC while the others flow. Runs with either option print how
many messages passed an older message of another VC, how many of them were
requests passing a response, and the cycles in which a sender had no credit
on some VC. A run with reordering fails when no message was reordered.
A directed test can also have the model send a read's beat 1 ahead of its
beat 0, which holds back the data VC until beat 1 has been taken.

======================== ==========================================================
Plusarg                  Effect
======================== ==========================================================
``+LINK_LATENCY=c``      link delay in cycles (40)
``+LINK_STALL=p``        the link refuses a flit in p percent of cycles
``+LINK_STALL_RUN=c``    each refusal lasts 1 to c cycles (1)
``+LINK_REORDER=c``      flits split per VC, each VC lagging by 0 to c cycles
``+LINK_CREDIT_HOLD=c``  a VC's returned credits held for c/2 to c cycles, starting
                         at random about a quarter of the time
``+DIE_TX_STALL=p``      the die sends nothing on a lane and channel in p percent of
                         chances
``+DIE_RX_STALL=p``      the die stops taking arrivals, and so returning credits,
                         in p percent of chances
``+ORD_SOURCES=k``       random_mixed adds k ordering sources per socket, which
                         write to random homes with a FENCE as 15% of operations
======================== ==========================================================

Ordered writes and fences
~~~~~~~~~~~~~~~~~~~~~~~~~

Each ordering source of the die model runs on an agent of its own, stamps its
ordered writes and fences in issue order and keeps at most ORD_WINDOW (32) of
them open. A source answers an order retry by waiting for the CREDIT_GRANT
that names its ``ord_src`` and ``ord_seq``, and an entry retry by waiting for
an ordinary CREDIT_GRANT. After any retry, its later requests stay at the die
port until the retried one has been resent. The HN model ends a write of a
marked line with an error COMP when a test asks for it, and a source keeps
back the data of a chosen stamp after its WR_GO.

The reference model keeps every open stamp of each source and checks the
following:

* Writes cross the link numbered 0, 1, 2 and so on per source and home,
  modulo 256, with the addresses in stamp order. No FENCE crosses the link.
* The writes of a source reach each HN's port in stamp order, with
  ``ordered`` 0, and the data and byte enables are the CD's.
* WR_GO and COMP carry ``ordered`` 1, ``ord_src`` and the stamp. COMPs reach
  the source in stamp order. Two COMPs in one cycle may come in either order.
* A write ends with ``RESP_ERR`` exactly when it has a routing error, its HN
  answered with an error or its home was fenced while it was open. A write to
  a home already fenced has a routing error. A FENCE ends with ``RESP_ERR``
  when a write of its source since the previous FENCE did.
* A resend with ``granted`` 1 follows a CREDIT_GRANT for it. An order grant of
  a write names the write's home and slice, and one of a FENCE or of a write
  with a routing error names the own socket with ``txn`` 0.
* A write is accepted only after the flit of its source's previous write was
  transferred on the link, whatever the homes of the two. The previous write
  is the source's last write that is neither a FENCE nor a write with a
  routing error. Acceptance is not seen at the ports. The model therefore
  watches every response on the die's response port in the cycle it is there,
  and takes the first one that shows the write past the acceptance table's
  rows on its previous write. These are the write's own WR_GO, COMP, entry
  retry or order grant, and the WR_GO, COMP, entry retry or order grant of a
  later stamp of its source. That response must be on the port in a later
  cycle than the transfer, because outputs change only at a clock edge.
* At most one held COMP leaves per cycle, counted over every lane and slot of
  a socket's response port. The count takes every COMP of an ordered write or
  FENCE of a source of the reference model, whatever its ``resp``, and every
  other COMP with ``ordered`` 1 and ``RESP_OK``. An error COMP with
  ``ordered`` 1 of a request that the model did not issue is left out,
  because it may be the COMP of a stamp 32 or more ahead, which is not held.
* The COMP of a stamp 32 or more ahead comes within the specification's bound
  of 32 cycles, counted by the die port from the cycle the request was
  transferred and without the cycles in which some lane had no response
  credit. The tests that send such stamps ask for this check.
* A write accepted after an order grant must not pass a retried request of its
  home that was retried at least 100 cycles before the grant reached the die
  and granted at least 100 cycles after the resend. The margin covers the
  order in which the response lanes deliver.

The directed tests keep one ordered write at the HN's port to hold its
source's later completions.

=============== =================================================================
Test            Case
=============== =================================================================
dr6             a source at B streams 48 ordered writes to A, whose home
                entries for B are capped at two per slice, while the first is
                held at A's HN. At four sockets another peer's stream to A
                completes during the hold.
dr7             stamps 0 and 1 to S1, 2 to S2, then 3 and 4 to S1, with stamp 1
                held at S1's HN. The write to S2 must not reach its HN during
                the hold. Then 40 writes in the same pattern without a hold.
r2_4            12 agents read lines homed at B under a requester-entry cap of
                one per slice, while a source writes W1 to B and W2 to C. Each
                pair must complete within 3000 cycles.
ordered_page    the first of 16 writes is held. Another source's writes, and
                24 device reads and unordered writes to other lines of the
                page, must complete during the hold, while the held source's
                writes and FENCE stay open.
ordered_errors  a write to normal memory and one to the own socket's device
                range (routing errors), an error COMP from the HN, FENCEs at
                distance 32, 40 and 255 from the expected stamp, then normal
                writes. ``ROUTE_ERRS`` must count the routing errors and the
                stamps too far off.
ordered_full    four sources of one socket send 32 writes each to one home
                with each first write held, which passes the home's cap of 86
                slots. Writes of a fifth source to another home must complete
                during the hold, and order retries must be seen.
r4_1            stamp 0 of a source, or stamps 0 and 1, fail the routing check
                and later stamps go to a healthy home. Then a write to A waits
                for a request credit that A's link never returns, followed by
                writes to B, or by a second write to A and then B, until the
                socket fences A. Every source must finish within 816 cycles
                plus 64 per stamp of its start or of the fence. An order grant
                given once every earlier stamp has completed must reach the die
                within 128 cycles. A hang is left to the watchdog.
r4_2            sources alternate ordered writes between A and B while agents
                read lines of A under a requester-entry cap of one per slice,
                first with four sources and 8 readers, then with two sources
                and 16 readers. In the second phase retried requests of A must
                wait in at least 90% of the cycles. The writes of each phase
                must complete within 15000 cycles, no retried request may wait
                more than 12000 cycles, order grants are held to 128 cycles as
                in r4_1, and some writes must be entry-retried.
r4_6            four sources per socket write over both slices of one or two
                homes with link stalls of up to 300 cycles. Link numbers and
                acceptance are checked as listed above, and a flit must have
                waited 100 cycles at least once.
r6_1            a peer's W(n+1) has its beats at home H while W(n) waits for
                its data, and H then fences the peer. Neither write may reach
                H's HN, and a third peer's reads of both lines must complete
                without a fence of H.
r6_2            a source's write gets its order grant while a read of its agent
                to the same home and slice is retried or holds its
                CREDIT_GRANT, behind and ahead of other agents' retried reads
                under a cap of one entry. The write must be resent within 8
                cycles of the grant, and both must complete without an error.
r6_5            the home of a write is fenced after the write's order grant.
                With an entry reserved, the resend gets WR_GO and ends with
                ``RESP_ERR`` outside ``ROUTE_ERRS``. With the slot alone, it is
                a routing error, logged with code 1.
=============== =================================================================

Parameters
~~~~~~~~~~

Every value below runs in the ci suite at least once, most of them in short
random_mixed runs. HT_DEPTH and RT_DEPTH are varied independently, and the
extended suite runs longer random_mixed at further combinations of the same
values.

============= ====================================
Parameter     Values
============= ====================================
NUM_SOCKETS   2, 3, 4
HT_DEPTH      64, 96, 224, 384
RT_DEPTH      64, 128, 160, 224, 384
SF_ENTRIES    1024, 2048, 4096, 16384, 262144
SF_WAYS       4, 8, 16
============= ====================================

Performance runs
----------------

The performance tests give the links and home nodes fixed latencies, so that
an unloaded remote read takes about 200 cycles from the CD's request at R to
its GRANT at R. The functional tests keep a 40-cycle link and an HN delay of 0
to 4 cycles, because they check behaviour and not rate.

=============================== =====================================
Setting                         Value
=============================== =====================================
link latency, each direction    54 cycles
HN latency, request to GRANT    48 cycles
unloaded read round trip        200 cycles, measured by ``round_trip``
agents per socket               60
reads open per agent            10
warm-up                         2000 cycles
measurement window              3000 cycles
=============================== =====================================

Each socket keeps 600 reads open, 200 toward each peer. That is far more than
the 86 that 0.43 reads per cycle need at a 200-cycle round trip, and more than
the 384 requester entries, so the requester entries of every slice fill as the
data-slot target requires. Every agent keeps the retry rule of the die model.
Every read is a RD_SHARED of a line that no other agent or socket reads. The
line addresses come from a scrambled counter, so homes, slices and snoop-filter
sets are evenly used. Clean lines are dropped silently, so the caches write
nothing back.

The data-slot figure of a link direction is its data flits divided by the
cycles of the window, and every link direction must reach 0.85. The run also
fails when the lines filled and checked in the window over that link
direction are fewer than 0.9 x 0.85 x window / 2, or fewer than 0.45 per data
flit, so only checked reads can make up the figure. Each figure is printed on a
line that starts with ``FIGURE``, together with the share of retried requests.

Most reads of the throughput run are retried once, and the share follows from
the retry rule. A new read is accepted only when the slice of its line has an
entry free toward its home and no record of that home and slice waits.
Otherwise it is retried and recorded, and an entry that frees goes to the
oldest record by CREDIT_GRANT rather than to a new read. With 600 reads open
against 384 entries, about 216 reads of each socket wait beyond the entries, or
18 for each home and slice, so a class rarely has a free entry without a
waiting record. A read passes unretried only in the short spells after the
records of its class have all been granted, and reads that an agent holds back
under the retry rule shorten the record queues but do not empty them. No read
is retried twice, because the resend carries ``granted`` 1 and takes the entry
reserved for it, and the die model fails a retried resend. The retried share is
taken over the reads of a socket toward each home whose first answer, GRANT or
RETRY, reaches the die in the window, and is printed as
``FIGURE retried_reads`` after the data-slot figure of the link direction that
carries their data. The run fails when the share is below 0.5, because the
target is then not measured under the load it is defined for.

The second throughput run uses a snoop filter of 1024 entries and 16 ways,
which the warm-up fills. It fails unless every home sends at least 0.8
back-invalidations per read it serves in the window, which shows that evictions
run at their steady rate. It also prints, per home, the life of each eviction
that ends in the window, from its first SNP_INV on a link (its writeback when
no peer is present) to the HN's COMP of its writeback, as ``FIGURE
eviction_life``, with ``FIGURE evictions_per_cycle`` and the victim-buffer
records per slice that these lives hold over the window. The ports do not show
the wait from the displacing allocation to the first SNP_INV, so the life and
the records are lower bounds. The extended test ``dr14`` runs the same traffic at
the default sizes with 30% stores, so lines are also written back, and holds
the same bound of 0.85. It keeps 48 agents with 5 reads open each, because its
writebacks take requester entries too, and each writeback comes from the agent
that needs the room.

The warm-up and window lengths keep each throughput run near seven minutes of
one core at the default sizes, sweep and drain included. A window of 3000
cycles holds about 1300 reads per link direction at the target rate.

Flooding
~~~~~~~~

The flood test runs at four sockets, at the default build and at the least
sizes, with the link and HN latencies of the functional tests. The three peers
of one home (``+HOME``, socket 0 by default) read lines homed there. Every read
is an RD_SHARED of a line read nowhere else, so no two reads conflict. The
lines of equal count share a set, and only 128 sets of each bank are used, so
at 4096 snoop-filter entries the sets fill during the first run and from then
on nearly every read evicts a record. A reader issues a read in a
cycle with a fixed probability (``+RATE`` per mille), and the flooder
(``+FLOODER``, peer 0 by default) with four times that probability. A reader
keeps at most 192 reads outstanding (``+FLOOD_LIMIT``), which stays below its
requester-entry cap, so no read is retried. The arrival
schedule of every reader is drawn once and used in both runs. With ``+HN_GAP``
above 1 the home's HN returns request credits only in one cycle out of every
HN_GAP, so issue to the HN is the resource the peers compete for. ``+WEIGHTS``
gives one digit per peer, written to ``WEIGHT_p`` of the home.

One simulation runs the same traffic twice, first with the flooder absent and
then with it present. Each run has a warm-up (``+WARMUP``), a measurement
window (``+WINDOW``) and a further 1000 cycles of traffic, and drains before
the next. Everything is measured from port events:

* Offered O_p is the number of CD requests of peer p's socket whose first
  transfer on ``die_req_valid_i`` falls in the window. A resend after RETRY
  is not counted again.
* Served S_p is the number of RD_SHARED that the home bridge sends to its HN on
  ``die_req_valid_o`` in the window for lines of peer p. The reader is taken
  from bits 36:35 of the line address.
* The share of peer p is X_p = S_p / (S_0 + S_1 + S_2).
* The expected share Y_p divides the served total by weighted max-min
  fairness with the offered counts as demands. A peer whose demand is below its
  weight's part of what is left gets its demand, and the rest is divided among
  the others by weight, repeatedly. Y_p is the part of peer p over the total.
* The latency of a read is the number of cycles from the first transfer of its
  request on ``die_req_valid_i`` to the GRANT with the same ``txn`` on
  ``die_rsp_valid_o`` of the requesting socket. Reads whose request falls in
  the window are kept.
* p99 is the nearest-rank 99th percentile, the latency at rank
  ceil(0.99 N) of the N kept reads in ascending order.

The test passes when, for every peer other than the flooder, X_p is within 5%
of Y_p (0.95 Y_p to 1.05 Y_p) in the run with the flooder and its p99 with the
flooder is at most 1.20 times its p99 without. It prints
``FIGURE flood share peer p X (expected Y)`` and
``FIGURE flood p99 peer p A cycles absent, B present, ratio R``. For each run
it also prints, from port events, the reads and eviction writebacks the home
sent its HN in the window against the HN's credit rate, the evictions in flight
(first SNP_INV, or the writeback when no peer was present, up to the HN's COMP
of the writeback), the RETRYs and back-invalidations each reader received, and
how long the reads of the other peers waited at the home between their arrival
and their request to the HN, with the writebacks and flooder reads issued
meanwhile.

A reader's offered rate is compared with the capacity that the partitions
guarantee it, with every quota, weight and limit at its reset value. At the
least sizes (HT_DEPTH and RT_DEPTH 64, 4096 entries, four ways) the figures per
peer are these:

===================================== ============================================ ============================
Resource                              Guaranteed to one of three equal peers       Reads per cycle
===================================== ============================================ ============================
home entries                          floor 2 and a third of the pool of 10 per    about 0.16 at the 129-cycle
                                      slice, 5.3 per slice and 21 per bridge       read latency without the
                                                                                   flooder
requester entries of the reader       cap 12 per slice toward the home, 48, not    0.37
                                      shared with the flooder's socket
requests to the HN (``+HN_GAP`` 9)    a third of 3/9 requests per cycle, 0.11      0.056, because every read
                                                                                   also costs an eviction's
                                                                                   writeback
victim buffer                         a third of the allocations, 32 of 96 records not binding, at most 57 of
                                      per slice                                    384 in flight were measured
snoop-filter home port                a third of 0.56 operations per cycle per     0.37, two operations per
                                      slice (rate table, full filter)              read
===================================== ============================================ ============================

The HN's credits bind. A row with ``+RATE`` 80 offers each other peer 0.08
reads per cycle, above its 0.056, so its latency rises whatever the partitions
do. With ``+RATE`` 40 each other peer offers 0.04, inside its capacity.

Rounds
~~~~~~

The four_rounds and dr13 tests count rounds at the ports of the line's home,
as the interface specification defines them in "Line order and rounds", and
independently of the sequencer. A peer request arrives in the cycle its flit is
received at the home and completes when the home sends its GRANT or COMP. Its
count is the number of rounds of its line that start from its arrival up to its
completion, which includes its own round. Every count must lie between 1 and
NUM_SOCKETS, and the largest is printed as ``FIGURE max rounds N``. Both tests
also fail when a round of a line starts before the previous round of that line
has ended. The four_rounds test keeps every peer below its home-entry floor,
where the bound applies. The dr13 test also checks that an eviction created
while reads were parked on its line starts its round after those reads have
been granted.

Partition limits
~~~~~~~~~~~~~~~~

The partition tests set floors, caps and weights through ``HT_QUOTA_p``,
``RT_QUOTA_p`` and ``WEIGHT_p`` before their traffic starts. They run at four
sockets, and ht_cap also at three, with HT_DEPTH and RT_DEPTH 64, so a slice
has 32 entries. Every
request uses a line of its own in slice 0, homed at socket 0 unless the case
says otherwise. A request kept at the HN's port keeps its home entry busy, and
with it the requester entry, until the test lets it go.

Everything is seen at the ports. A home entry is taken when the home sends the
request to its HN, or WR_GO for a write, and ``REQUESTS_p`` counts the requests
that have left the link's request FIFO. A requester entry is taken when the
request leaves on the link, and a request that finds none gets RETRY on die. A
request that must get its entry at once may take at most 8 cycles longer than
the same request on an idle bridge, which each test measures first. In every
test, a home entry never sends a request to the HN while its previous request
is unanswered (GRANT or COMP), and the requests of one peer open at the HN in
one slice never outnumber its cap of home entries.

============ ====================================================================
Test         Case
============ ====================================================================
ht_cap       Peer a (floor 1, cap 3) sends six reads, all kept at the HN. Three
             reach the HN, ``REQUESTS_p`` counts three, and none is retried. A
             read of peer b (floor 2) then reaches the HN at once. After one
             entry is freed a gets one more. With its cap lowered to 2 while it
             holds three, a gets a new entry only once it holds one, and raising
             the cap to 3 gives it one at once. The reads of a reach the HN in
             the order they arrived on the link.
ht_floor     Peer a (floor 0) has a cap equal to the shared pool of 28 entries
             and fills it. Peers b and c (floor 2, cap 4) get two entries each at
             once. A third read of b waits until a frees an entry and then takes
             it.
rt_cap       Socket 0 has floor 1 and cap 3 toward home 1, and floor 2 toward
             home 2. Of five reads to home 1, sent 8 cycles apart, the first
             three leave on the link and the others are retried. Reads within the
             floors of homes 2 and 3 leave at once. A sixth read to home 1 is
             retried while the others wait, and ``RETRIES_p`` counts three. As
             home 1's entries free one by one, the CREDIT_GRANTs go to the
             retried agents in arrival order.
rt_floor     Socket 0 has floor 0 toward home 1 and a cap equal to the shared
             pool of 28 entries, which reads to home 1 fill. Homes 2 and 3 (floor
             2, cap 4) get two reads each sent at once. A third read to home 2 is
             retried, and its CREDIT_GRANT comes only after home 1 has completed
             one read.
line_buffers Peer a (floor 1, cap 3) sends five device writes, kept at the HN
             after their data, and gets three WR_GOs. Two writes of peer b within
             its floor get WR_GO at once. Each sender must then hold all 128 data
             credits of its link, because every beat has been taken into a line
             buffer. Socket 0 then stops taking beats on die, uses up the data
             credits its die has given, and reads from home 1 at a cap of 3 and
             from home 2 within its floor of 2. The fourth read to home 1 is
             retried, and every beat of the others is taken from the links while
             the die takes none. The data of every write and read is checked once
             the die takes beats again.
============ ====================================================================

The share tests give the classes weights 1, 2 and 3 and keep more requests
open than the pool holds. In ht_shares the three peers of socket 0 have no
floor and a cap of 32, and each keeps 40 reads open, which needs RT_DEPTH 128
at the requesters. The peer of weight 3 then stops, and a second window starts
once it has asked for nothing for a while, so the other two share the pool by
1 to 2. In rt_shares socket 0 has no floor toward its three homes, and 24
agents keep a read open toward each home. The HN answers after 150 cycles in
both, so the entries stay busy. These tests and hn_issue use a snoop filter of
4096 entries, so that their reads evict no record. In hn_issue each peer has
floor and cap 10 and keeps 10 reads open, so no read waits for an entry, and
the HN returns request credits in one cycle out of 40. After its first window
hn_issue writes the weights 3, 2 and 0 while the reads go on, and a second
window starts 200 cycles later, with the weight of 0 counted as 1.

Allocations are counted in windows of 1200 cycles after a warm-up of 600
cycles. ht_shares uses windows of 600 cycles after 500, with 600 cycles between
them. ht_shares and hn_issue count the reads that reach the
HN, and rt_shares the reads that leave socket 0 on the links. With T
allocations in the window, class p must take T w_p / sum(w) within 2 w_p,
which is one round at each end of the window. A peer asks while one of its
reads has arrived at the home and not reached the HN, and a home asks while a
retried read toward it has not left on the link. A test fails when a class
asks in fewer than 90% of the window's cycles, because the window then does
not load the limit, and ht_shares also fails when the stopped peer asks or
takes an entry in its second window. Each share is printed as
``FIGURE <pool> s<socket> weight <w> took <count> of <total> (expected <value>)``.

Containment
~~~~~~~~~~~

The containment tests lower the timeout limits before traffic starts, so that
a remote-home wait fits in a short run. They write S first and R last, which
keeps every write legal.

=================== ===================== ===================================
Limit               Value in ticks        Latest expiry after the wait starts
=================== ===================== ===================================
S, snoop response   2                     2112 cycles
H, home node        4                     4160 cycles
F and T             1 each                not a wait
R, remote home      55                    64576 cycles
=================== ===================== ===================================

The latest expiry is ``1024*M*E`` cycles plus the 64 cycles an expiry may take,
with M and E from the time base. A wait may expire as early as ``1024*(M-1)*E``
cycles after its start, so a limit of 1 tick can fence a healthy peer at once.
S is therefore 2, which leaves a healthy peer more than 1024 cycles to answer.
With these values the hold after a fence, Q, is 12 ticks. The r2_2 test raises
R to 59 so that Q is 16 ticks, and dr9 uses S 4, H 5 and R 59 so that a snoop
wait cannot expire within 3072 cycles.

The silent_peer test measures from port events. A transaction starts at its
first request on ``die_req_valid_i`` and ends at the GRANT or COMP with the
same ``txn`` on ``die_rsp_valid_o``. A resend after RETRY is not a new start.
A transaction involves the silent peer when its home is that peer or its
socket is the silent one. Its time is counted from the later of its start and
the cycle the peer fell silent, and must not exceed the remote-home expiry
plus 128 cycles for the on-die port in each direction (55488 cycles). Such a
transaction issued after the peer fell silent must end with an error, because
no answer can reach it. A transaction that does not involve the peer must end without an error within
the snoop expiry, the hold Q and 4096 cycles of service under load (14400
cycles). A
transaction that never ends fails the test. The test prints
``FIGURE silent_peer worst N cycles, limit L cycles`` for the involving
transactions. It then checks that every socket fenced only the silent peer,
counted it once in FENCES_p and logged it with TIMEOUT, or with LINK_DOWN in
the run whose links go down.

The reference model knows which sockets the test has isolated and which pairs
may fence each other. A transaction may end with an error only when its
socket is isolated or its home may be fenced from its socket. When a peer is
cut off, every line it holds or is working on becomes suspect. So does every
line with a writeback still open and every line whose snoop it answered in the
last 1000 cycles, because that data may be lost on the way. Ownership is
tracked from the link traffic (grants in E, M or O, the COMP of CLEAN_UNIQUE,
snoop answers and the COMPs of writebacks). Poison is allowed only on a line a
fenced peer may own, and it is required for every later reader of a line that
an isolated peer held alone in E or M. A read of any other suspect line must
return either poison or the latest value written by a socket still in the
system. Stores of an isolated socket are not part of the
global write order, and its own loads and states are not checked. The home
node model fails on poisoned snoop data for a line that is neither suspect nor
known to be poisoned. Every other line keeps the usual checks of data and of a
single writer.

The fence interrupt is served by a model of each socket's software. While
``irq_o`` is high it reads ``IRQ_STATUS`` and ``FENCE``, clears the status bits
it read, and drops every local copy of a line homed at a newly fenced peer.

Cover points
------------

Each of these events must be reached by the test named beside it. The test
prints a count where the environment counts the event.

====================================================== ======================
Event                                                  Test
====================================================== ======================
eviction with a dirty peer written back to the home    sf_evict
back-invalidation answered from a pending writeback    sf_evict_wb_cross
home-node snoop passing a read before its grant        dr1
home-node snoop waiting behind a read past its grant   hn_snoop
home-node snoop meeting an eviction                    dr4
retry, credit grant and granted resend                 retry
request credits exhausted with responses in flight     req_starve
writeback buffer answering a remote snoop              rt, dr2
victim buffer full, allocation retried                 sf
data flit carrying two header messages                 dr11, throughput
====================================================== ======================

Coverage
--------

``make coverage`` builds the unit benches and the top level with Verilator,
with line and branch coverage of ``rtl/`` and the testbench's covergroups,
runs the ci rows of the unit list and the coverage suite of the top-level
list, merges the coverage data and prints the line and branch figures over
``rtl/``. The RAM models in ``rtl/common/models`` are not counted. The target
fails when either figure is below 90%, when a covergroup bin is neither hit
nor excluded, when a run does not build, does not end with its ``PASS`` line
or leaves no coverage data, when a line of the coverage data cannot be read,
or when no top-level run is in the data. Instances and parameter sets of one
module count as one module, so a line is covered when any instance in any run
reaches it. Verilator's branch points are the arms of ``if`` and ``case``
statements and of the conditional operator.

The coverage class and the covergroups are compiled only when
``ACB_COVERAGE`` is defined, which only the coverage builds do, so the
simulator's test builds do not contain them.

The coverage suite runs the top level at the least sizes (``HT_DEPTH=64``,
``RT_DEPTH=64``, ``SF_ENTRIES=1024``, ``SF_WAYS=4``) of two, three and four
sockets. It takes the first ci row of each test at each socket count, one
seed each, and the further rows that ``dv/cov/rows`` names, each with the
bins that need it. A name there is a run name, or a test name for all of the
test's rows at those sizes (every ``protocol_error`` row makes its own kind of
error). The four-socket set elaborates every module and generate branch, and
the two- and three-socket rows hit cover points that no four-socket row hits
(most protocol-error kinds, the software fence). The rows left out are listed
in the report. ``make coverage-full`` runs every ci row of the top-level list
at every size instead.

Each parameter set is built once and shared by its rows. Each top-level build
is made without its concurrent assertions and its C++ is compiled at ``-O0``,
because the least four-socket set gives several hundred megabytes of C++.
The assertions are checked by ``make test``. The unit benches keep their
assertions. The builds and runs share ``COV_JOBS`` slots (all cores by
default) through a make jobserver, so the compile of one build takes the
slots that the others leave free, and a build goes ahead of every run.

Lines that no test can reach are listed in ``dv/cov/exclusions``, one line or
range per row as ``FILE:LINE`` or ``FILE:FIRST-LAST`` followed by the reason.
A bin that no test can reach is listed there as ``bin GROUP BIN`` followed by
the reason, with the group and bin as the report prints them. A row without a
reason fails the target, and so does a row whose file is missing or whose
lines hold no coverage point, because its lines have moved, and an excluded
bin that is hit or is not in the data. The report ``BUILD/cov/coverage.txt``
gives the line and branch figures of each file, lists the uncovered lines of
each file as ranges, every uncovered branch, the count of every bin and the
top-level rows not run. The target also prints the build time and the
simulation time of each build.

Cover bins
~~~~~~~~~~

The top-level bins are sampled by the coverage class ``acb_coverage``, which
the die ports, the link models and the APB masters feed. The allocation bins
of the snoop filter are sampled by the model of the ``sf`` bench.

======================== ================================================ ============================================
Covergroup               Bins                                             Tests that hit them
======================== ================================================ ============================================
``message_cg``           every opcode and the data beats at every unit    read_shared, writeback, device_rw, ordered,
                         that takes them: the requester, home, snoop      remote_snoop, hn_snoop, sf_evict,
                         engine and requester snoop entries from the die  random_mixed, retry
                         and from the links, and the HN and CD on die.
                         A response is placed by the unit its ``txn``
                         names, a beat by the unit of ``tag.txn``.
``snoop_state_cg``       SNP_SHARED, SNP_UNIQUE and SNP_INV, each crossed remote_snoop, sf_evict, random_mixed,
                         with the CD's state of the line (I, S, E, O, M)  one_line
                         as the snoop reaches the CD
``retry_limit_cg``       RETRY and CREDIT_GRANT crossed with the limit    rt_floor (pool), rt_cap (cap), retry and
                         that refused the request: shared pool empty      rt_cap (records), r3_6 (records full)
                         above the floor, cap, records waiting ahead, and
                         64 records waiting. A CREDIT_GRANT takes the
                         limit of the RETRY it answers.
``fence_cg``             fence for a protocol error, a timeout, link-down protocol_error, silent_peer, silent_peer
                         and a write to ``FENCE``                         with ``+LINK_DOWN``, fence_sw
``timeout_cg``           timed-out wait on a snoop answer, on the ACK or  silent_peer, dr9, r2_3,
                         write data of a home entry, on the HN and on a   write_data_timeout, hn_timeout,
                         remote home                                      hn_timeout_late, dr10_peer
``protocol_error_cg``    each ``+KIND`` of the protocol_error test        protocol_error
``reset_cg``             each socket reset alone or with the whole        reset_alone, dr10_peer, reset_all,
                         system, with die transactions open               reset_first_cycle
``die_in_cg``            every lane crossed with every slice, die to      random_mixed at four sockets
                         bridge
``die_out_cg``           every lane crossed with every slice, bridge to   random_mixed at four sockets
                         die
``link_in_cg``           every link port crossed with every slice, and    random_mixed at four sockets
                         every VC
``alloc_cg`` (sf bench)  allocation into a free way, with an eviction,    sf
                         and retried with the victim buffer full
======================== ================================================ ============================================

The requester-entry limits are judged from the die port. A request holds its
class from the cycle it leaves the die until its RETRY, GRANT or COMP, so the
count includes requests still on their way to the admission check, and a
limit can be judged a few requests early. The quotas are taken from the
``RT_QUOTA_p`` writes the APB master makes, and the fence causes and timeout
classes from the ``ERROR_INFO`` and ``ERROR_TXN`` reads, which each test also
makes once for every ready socket after its drain. The wait class of a
timeout on a peer follows the unit of the logged ``txn``.

Formal proofs
-------------

``make formal`` runs SymbiYosys proofs of the properties that random
simulation reaches least often. Each harness in ``formal/`` resets the block in
the first cycle, drives its inputs freely within the block's own input rules,
and checks the property with immediate assertions. A full proof covers every
reachable state, either by property-directed reachability (PDR) or by
k-induction at the depth given. A proof that fails or ends undecided fails
the target, and so does a proof file whose tasks together run past its
time limit, 300 s for each file except ``icb_home``, whose two tasks took 158
to 302 s on a loaded machine and have 600 s.
``make formal-NAME`` runs the file ``formal/NAME.sby`` alone, and each
bounded proof has a cover file (``NAME_reach``) that shows its depth reaches
the events the proof is about. A property of one block is also a concurrent assertion in that block,
so the unit and top-level tests check it at the shipped sizes. Credit
conservation, which spans a sender and a receiver, and the snoop filter's
record of each line are checked in simulation by the models of the common and
snoop-filter benches.

================== ======================================== ============ ============================ =====================
Module             Property                                 Kind         Sizes                        Target
================== ======================================== ============ ============================ =====================
``acb_rr_arb``     a requester that keeps asking sees at    full, PDR    N = 2, 3, 4                  ``formal-rr_arb``
                   most N - 1 grants to others
``acb_wrr_arb``    a requester that keeps asking sees at    full, PDR    (N, W) = (2, 2), (3, 2),     ``formal-wrr_arb``
                   most (N - 1) x (2^W - 1) grants to                    (4, 1), (2, 4)
                   others
``acb_rr_pick``    an entry that keeps wanting sees at most full, PDR    (N, group) = (3, 4), (4, 2), ``formal-rr_pick``
                   (G + 1) x S takes of others, and the two              (5, 2), (6, 2)
                   select stages reach the picked entry
``acb_group_pick`` an entry that keeps wanting and stays in full, PDR    (N, P) = (2, 1), (3, 2),     ``formal-group_pick``
                   its group sees at most ((G + 1) x S + 1)              (4, 2)
                   x (P + 1) takes of others, and the two
                   select stages reach the picked entry
``acb_credit_*``   credits at the sender, messages and      full, PDR    (INIT, RET_W, FREE_W, delay) ``formal-credit``
                   returns in flight, messages in the                    = (4, 1, 1, 1),
                   receiver's buffer and credits owed add                (4, 1, 1, 3), (5, 2, 2, 3),
                   up to INIT                                            (6, 3, 2, 2)
``acb_seq``        one owner per line, a wake goes to the   k-induction, (entries, ports, limit) =    ``formal-seq``
                   oldest parked entry, no line is left     depth 3      (3, 1, none), (4, 1, none),
                   with parked entries and no owner, at                  (4, 2, 2), (5, 2, 3)
                   most ``limit`` rounds
``acb_icb_home``   a home and source issue their writes in  k-induction, 2 and 3 sockets              ``formal-icb_home``
                   number order                             depth 2
``acb_icb``        a source's writes and fences are         bounded,     2 sockets, 4 slots, sources  ``formal-icb``
                   completed in stamp order                 depth 9      0 and 1
``acb_sf``         a line's record is found in exactly one  bounded,     2 sockets, 64 entries, 4     ``formal-sf``
                   place, a way or the victim buffer, from  depth 14     ways, 2 buffer records, 6
                   its allocation to its buffer free                     lines in one set
================== ======================================== ============ ============================ =====================

G is the number of groups and S the group size of a picker, P the pass limit
and W the weight width. In the credit harness both channels deliver after one
cycle up to the given delay, and a return never carries more than RET_W bits
allow. The sequencer harness keeps every transaction's arrival order and
checks the sequencer's results and wakes against it. Its round check limits
the transactions of one line that are present at once to ``limit``, which is
NUM_SOCKETS at the home (one request per peer and one eviction, as the
interface specification gives under "Line order and rounds"), so the bound is
two rounds at two sockets and three at three. The owners' round starts are
free inputs, raised only by an owner and held until its release, and a start
counts for every entry of its line from that entry's lookup on. The
k-induction proofs carry
helper assertions that tie the reference state to the block's registers.

The grouped picker's bound is also proved with a floor state that changes
every second cycle (``group_swing``). Before an entry kept its group while it
waited, one of two such entries was taken every second cycle and the other
never.

The commit buffer keeps 64 sources with a window of 32 records each, which is
too large for a full proof in the time limit. Its bounded proof drives two
sources, and its cover reaches the second completion of a source at the fifth
cycle. The snoop filter's harness
keeps one operation per line in flight, sends allocations on port 0 only, and
frees only buffered records. Its cover task reaches a lookup that finds an
evicted record in the victim buffer at the fourteenth cycle. The proof holds
requests back until the sweep after reset is done, and a second proof
(``sf_sweep``) presents them from the first cycle, so that both ports can wait
through the whole sweep. The age register resets to port order for this case.
Before it did, neither waiting request was older, both were accepted to one
bank in the cycle the sweep ended, and the allocation's write to the bank was
lost.

Equivalent mutants
------------------

Two rows of the mutant table survive every test and are waived as equivalent
(``dv/mutants/waivers.tsv``), and no more than two rows may be waived. Each
waived row has an eqy run that proves the block with the mutant equal to the
original block. The mutant runner starts these runs beside the tests, and a
waived row passes only if it survives its test and its own run passes in the
same ``make mutants``. A run that fails, reaches its limit of 1800 s or cannot
start fails the row. Each run is also a make target of its own.

====== ======================================== ============================== ============================
Mutant Change                                   Block and build                Run
====== ======================================== ============================== ============================
M05    the owed-credit clamp of the unpacker    ``acb_fup``, two sockets, the  ``make equiv-M05``: SAT
       compares with ``>=`` instead of ``>``     FIFOs below it as black boxes  induction at depth 5
M56    the home tracker sets an entry's hit     ``acb_ht``, two sockets, 8     ``make equiv-M56``: SAT
       flag at allocation instead of clearing   entries (2 per slice)          induction at depth 5, PDR
       it                                                                      on the hit flag's partitions
====== ======================================== ============================== ============================

M05 returns ``RETURN_MAX`` when the pending count equals ``RETURN_MAX`` under
either comparison. The partition of ``owe_o`` holds the original's ``>`` and
the mutant's ``>=``, so the pass is not vacuous. The same partition fails
once the mutant's comparison is turned into ``<``.

M56 is masked because the hit flag is read only by the reply, together with
the entry's present bits, and those are zero from the allocation until the
first snoop-filter answer writes both. The hit flag is the only unmatched
net. Three partitions read it: the reply's kept term and two fields of the
reply view. Each is amended with the original's logic for the entry state and
its next state, the record, the opcode, the peer, the allocation and the
free-entry pick, and for the scheduler views built from the state. Cut into
free inputs instead, these would let the hit flag meet a record that no
allocated entry can hold. The amended nets stay matched and are proved equal
in partitions of their own. PDR proves each of the three partitions (about 300
cells and 22 flip-flops) in under a minute, and the SAT strategy proves the
other 510. The partition of the kept term fails once the mutant also inverts
the hit flag written by the snoop-filter answer, so the pass is not vacuous.

An older proof of M56 is kept as ``make equiv-m56-kind``. It runs the original
tracker at 32 entries with a shadow flag, set at allocation and cleared at the
entry's first snoop-filter answer, and proves by k-induction at depth 2 that
the present bits are zero while the flag is set. It is not part of
``make mutants``.

Cases without a directed test
-----------------------------

The following case is written into the specification and has no directed test
of its own. The on-die port's bench grants an ordered write once its
predecessor has ended, but with the entries toward its home held.

* An ordered write retried only for its order receives its grant once its
  predecessor is accepted, even when no entry toward its home is in use
  (commit buffer).

Ordered device writes interleaved with ordinary traffic to the same page are
run by ``ordered_page``.

Test time
---------

Each top-level run compiles the design with its testbench and then simulates
it cycle by cycle. The runs below split that time. Each is the simulator
command that ``make test`` gives the named run, started by hand outside the
runner, or the same command on a copy of the testbench whose test is
replaced by a wait (no traffic) or whose bridges leave reset with no
testbench at all. Times are the simulator's CPU time on the shared machine,
with its load average beside them, so they are upper bounds.

.. list-table::
   :header-rows: 1

   * - Run
     - CPU time
     - Load average
   * - ``top_random_mixed_n4_h64_r64_sf1024_w4_s4`` (10,981 cycles)
     - 192 s
     - 30
   * - least four-socket build, compile alone
     - 37 s
     - 45
   * - the same build, testbench without traffic, 11,000 cycles, compiled design from the cache
     - 130 s
     - 55
   * - the same build, bridges alone, 11,000 cycles, compiled design from the cache
     - 138 s
     - 44
   * - ``top_read_shared_n2_h64_r64_sf1024_w4_s1``
     - 48 to 51 s, or 14 to 17 s with the compiled design from the cache
     - 30 to 50
   * - ``top_round_trip_n4_h384_r384_sf262144_w16_s1``
     - 337 s, 4.7 GB
     - 30
   * - default build, compile alone
     - 54 s, 2.6 GB
     - 37
   * - default build, bridges alone, 2,000 cycles
     - 253 s, 4.0 GB
     - 35
   * - ``top_flood_n4_h384_r384_sf262144_w16_s90``, run by ``tools/run_tests.py --only``
     - stopped at the 1800 s wall-clock limit after 1,456 s, in the simulator's slower mode
     - 30 to 55
   * - default build, bridges alone, 5,000 cycles
     - stopped after 1,102 s short of its cycles, in the simulator's slower mode
     - 28 to 50

At the least four-socket build the bridges take about 12 ms of CPU time a
cycle whether traffic flows or not, and the testbench's own work is within
the scatter of these runs. Of the random run's 192 s, about 37 s are compile
and about 130 s the design's evaluation of idle cycles, so traffic adds at
most about 25 s for the design and the testbench together. The test step's
time is therefore the design's evaluation of every cycle, and a faster test
step needs a design that evaluates less each cycle (RTL), not a faster
testbench. The testbench formats its trace text only for the traced line.
The runner compiles each small build once and shares it through the
simulator's cache, which takes 34 s off each short two-socket run. Runs of
the default build compile on their own (tools README), and the longest
start first. At the default size the compile takes about 60 s and the
bridges about 95 ms a cycle, eight times the least build's cost, so the round
trip's 337 s are mostly evaluation as well. The cost a cycle grows with the
tracker depths, which points at logic evaluated over every tracker entry in
each cycle. Two of the five default-size runs fell back to a slower mode of
the simulator, with about half the memory, and did not finish (tools README).
