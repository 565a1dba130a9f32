Protocol models
===============

The coherence protocol of the bridge is checked with three Murphi models under
rumur. The message model (``model/acb_msg.m``) runs the flows of the
specification message by message at three sockets and two lines. The
pipeline model (``model/acb_pipe.m``) runs the home side of one slice cycle by
cycle. The ordered-write model (``model/acb_ord.m``) runs the ordered writes
and fences of one requester toward two homes. All three are run by ``make
model``, which builds into ``build/model/`` and fails when rumur is missing,
when a model reports an error, or when a model runs past five minutes.

Message model
-------------

Contents
~~~~~~~~

Each socket has a home node, one caching domain (CD) and a bridge. Both lines
are homed at socket 0, so sockets 1 and 2 act as requesters and the two
lines share the victim buffer of socket 0. The constant ``HOME_OF_LINE1``
can move line 1 to another socket, but only the default has been run.

The remote CDs are MOESI caches. They issue RD_SHARED and RD_UNIQUE from I,
CLEAN_UNIQUE from S or O, WB_DIRTY from M or O and WB_CLEAN from S or E, drop
S and E lines silently, and write once to a line held E, which makes it M
and moves the global latest value of the line on. The CD of the home socket
talks to its home node directly.

The home node keeps memory and a directory of two agents, its own CD and the
bridge. It serves one transaction per line at a time, holds bridge requests
behind its own snoop of the bridge, snoops the bridge only when every grant
to the bridge is acknowledged (rule 1), and drops a bridge WB_DIRTY that
arrives after it snooped the bridge out of the line (rule 3). A bridge read
of a line the bridge already holds keeps the bridge state at least as it was.

The home side of the bridge has the snoop-filter record of each line (present
bits, owner, bridge state, and whether it sits in a way or in the victim
buffer), a home tracker entry per peer and line with the flows of the
specification, a sequencer per line with a queue in stamp order, one on-die
snoop entry per line and one eviction entry per line. An eviction can be
created at any time for a record that sits in a way while the victim buffer
of its home is free, which stands for an allocation of another line of the
set. The requester side has one tracker entry per line and answers link
snoops at once from its CD, from a pending writeback in its tracker, or from
a writeback that its CD has sent but whose data the tracker has not yet
taken.

All messages, on die and on the links, travel in one unordered network of
ten slots. This allows more orders than the per-VC order of a link. A grant
and its two beats travel as one message, and so do a CD writeback request
and its data.

Checks
~~~~~~

=====================  ===================================================
check                  how
=====================  ===================================================
single writer          no CD is M or E while another CD holds the line, and
                       no CD is O while another CD is M, E or O
data                   every valid CD copy and every fill equals the latest
                       write of the line
inclusion              every remote CD copy has its present bit set, or the
                       home tracker entry that granted it still waits for
                       the acknowledgement
lost or duplicated     every outstanding CD read and writeback is held
                       exactly once, in a message or a requester entry
unexpected message     a message that the receiving entry does not expect
                       in its state is an error
deadlock               a state with no enabled rule that is not quiescent
liveness               from every state, a state is reachable in which no
                       CD request and no home-node snoop is outstanding
=====================  ===================================================

Size
~~~~

A global budget of CD requests (``REQUEST_BUDGET``) bounds the run. At three
sockets and two lines a budget of three requests ran past five minutes (more
than 1.2 million states), so ``make model`` runs a budget of two. The deeper
runs are made at one line with budgets of four and five, by setting
``NUM_LINES`` and ``REQUEST_BUDGET`` in a copy of the model.

Left out
~~~~~~~~

The message model leaves out device reads and writes, ordered writes,
fences, retry and credit grants on die, credits on the links, error
responses, poison, containment and reset. Tracker entries are never short,
so resource deadlock is not checked here. The home CD does not issue
CLEAN_UNIQUE or WB_CLEAN, and its exchanges with the home node that do not
involve the bridge are atomic. A CD writes a line once per exclusive grant.
The budget bounds the number of CD requests in a run.

Pipeline model
--------------

Contents
~~~~~~~~

The pipeline model has two peers and two lines that share one snoop-filter
set of one way, with a victim buffer of one record. Every rule firing is one
clock. Its parameters say what arrives in that cycle: at most one peer
request (one lookup per cycle), the home node answers, the peers answer
their snoops, the acknowledgements, and an on-die SNP_UNIQUE from the home
node.

=====================  ===================================================
stage                  behavior
=====================  ===================================================
sequencer compare      the entry compares its line against the owners
sequencer match        one cycle later it owns the line or parks; grants
                       and releases made since the compare are forwarded
home node request      waits for the home node, which holds it behind its
                       own snoop of the line
snoop-filter read      one operation per cycle, a record write
                       before a lookup, result one cycle after the read
allocation             a miss takes the way; a valid victim moves to the
                       victim buffer and its eviction is registered in the
                       sequencer; with the victim buffer busy the
                       allocation waits and reads again
snoop and grant        peers answer, dirty data is forwarded, the requester
                       acknowledges
record write           written where the record sits at the time of the
                       write, then the line is released and the oldest
                       parked entry owns it
eviction               back-invalidates present peers, writes back to the
                       home node, frees the victim buffer
on-die snoop           waits only behind an entry past its home node grant
                       or an eviction that has not finished its
                       back-invalidation (rule 2), answers from the buffer
                       of an eviction that is writing back
=====================  ===================================================

Checks are single writer, inclusion, one owner per line, one place per
record, no on-die snoop answer without the dirty data, no grant of stale
memory, a parked request passed by at most ``NUM_PEERS`` grants of its line
(granted within ``NUM_PEERS + 1`` rounds, four at four sockets), and the
liveness that every entry drains. The clock rule is always enabled, so the
deadlock check is that liveness.

Left out
~~~~~~~~

Peers issue reads only, keep their lines until snooped, and have one request
outstanding each. Data is tracked as whether memory holds the latest value.
Writebacks, device traffic, the requester side, the pseudo-LRU and the link
are not in this model. Three requests bound a run.

Ordered-write model
-------------------

Contents
~~~~~~~~

The ordered-write model follows "Ordered writes and fences" and "Retry and
credit grant on die" on the requester side of one slice, with two homes and
one ordering source. It has no lines and no data.

The source issues ordered writes to either home and FENCEs, at most
``ORD_WINDOW`` (2) outstanding. After a RETRY of any of them it sends no later
one until the retried request has been resent, and it resends only on the
matching CREDIT_GRANT. A RETRY and the grant that answers it may travel on
different lanes, so the grant can arrive first. The CD then keeps the grant
and resends when the RETRY arrives. An ordinary agent sends one request at a
time to home 0. Its request holds a requester entry until it is answered, so
its retry record and the order grants of the source compete for the entries
of that home.

The requester keeps the expected stamp, the commit buffer with its records of
order retries, the previous write and whether it is pending, the outstanding
writes and their home, the numbers of each home, two requester entries per
home (``RT_ENTRIES``) and the retry records of each home in arrival order.
Admission takes the rows of the acceptance table in order. A write held
behind a pending previous write is accepted once the previous write enters
the link or completes, or its hold expires and it gets an order retry. The
commit buffer has three slots, a floor of one per home, a cap of two and a
shared pool of one. Two FENCEs, or a FENCE and a write with a routing error,
therefore compete for the pool. The floor is set directly, because the
formula of the specification gives no floor below four slots.

Each home has a request VC of two credits that keeps order. The home takes
requests from its head after any delay, which stands for credits it
withholds. It then takes the write data, releases the writes of the source to
the HN in number order, and the HN completes each with ``RESP_OK`` or
``RESP_ERR``. A COMP reaches the requester in one step, and the requester
returns COMPs to the die from the oldest stamp of the source only.

A run either fences one of the two homes (containment) or none. The fence
ends the home's link and its state, ends every write of that home that has no COMP
with ``RESP_ERR``, and makes later writes to that home routing errors.
Retried requesters of the fenced home are still granted, and their resends
end with an error. A run with two fences is not explored, because the second
fence would end any hang of the other home and hide it from the liveness
check.

Stamps and numbers are only compared by their difference, so the model keeps
them relative. The oldest outstanding stamp is always 0, and the numbers of a
home start again from 0 whenever no write of the source waits there for its
release. The wrap from 255 to 0 is thus not run in this model.

Checks
~~~~~~

=====================  ===================================================
check                  how
=====================  ===================================================
number order           writes of the source enter the link of a home in
                       stamp order, and a write is released to the HN only
                       when no earlier write of the source to that home
                       still waits to be released
one home               the writes of the source are outstanding at one home
                       at a time
FENCE response         a FENCE returns ``RESP_ERR`` exactly when a write of
                       its source between the previous FENCE and it ended
                       with ``RESP_ERR``, as recorded when the write ended
retry order            no requester entry of a home is taken, by an
                       acceptance or an order grant, while a retried
                       requester of that home waits, and every resend with
                       ``granted`` 1 finds its reservation
stale stamp            no request reaches admission at a distance of
                       ``ORD_WINDOW`` or more
leaks                  the slots of each home and of the pool, the entries
                       and reservations of each home and its retry records
                       each equal the requests that hold them, within the
                       floors, the pool and the caps
deadlock               a state with no enabled rule that is not quiescent
liveness               from every state, a state is reachable in which no
                       request is outstanding and no slot, entry,
                       reservation or record is held
=====================  ===================================================

Completions leave in stamp order by construction, and a FENCE leaves after
every earlier write of its source for the same reason. The liveness check
shows that the oldest stamp never waits without end, which covers an order
retry that is never granted and a retried request that is never resent.
Murphi liveness cannot show starvation while other requests still make
progress, so the retry-order check stands in for it.

Size
~~~~

``make model`` runs one source, window 2, stamps modulo 4, three slots, two
requester entries per home and two link credits, with the ordinary agent, HN
errors and the fence. Two entries are the fewest at which two writes of the
source are outstanding at one home, so that the number order and the pending
previous write matter. The deeper runs change constants in a copy of the
model.

Left out
~~~~~~~~

The model leaves out the home side beyond the release (home entries, the
sequencer and the HN's order against other traffic), lines, data and byte
enables, and the link's response and data VCs. The on-die WR_GO and beats are
taken at acceptance, and a credit returns as soon as the home takes a
request. Partitions and weights, the limit of 64 retry records and the
counted requesters, lanes and a second slice are not modeled. The 16-cycle
hold is a free choice between waiting and an order retry. Timeouts, protocol
errors and link-down appear only as the fence itself. The source never skips
or repeats a stamp.

Rules as first written
~~~~~~~~~~~~~~~~~~~~~~

Two switches bring back the rules of findings R4-1 and R4-2 of the design
review. Both are false in the model as run.

======================  ==================================  ========================================
switch                  rule                                result with the switch
======================  ==================================  ========================================
``PENDING_UNTIL_LINK``  the previous write is pending       Liveness fails. Two writes to home 0 are
                        until it enters the link, and a     accepted, home 0 is fenced before the
                        write ended by the routing check    second enters the link, and the next
                        is a previous write                 write, to home 1, is order-retried
                                                            without end.
``GRANT_TAKES_ENTRY``   an order grant reserves a free      Retry order fails. Two writes to home 0
                        requester entry even while retried  hold both entries and the ordinary agent
                        requesters of its home wait         is retried. A third write is held behind
                                                            its pending predecessor and gets an
                                                            order retry, and its order grant takes
                                                            the entry that the first write frees.
======================  ==================================  ========================================

Decisions for the requester
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The following points were decided for the model. The specification now
states the first two in "Retry and credit grant on die" and the third in
"Acceptance on die".

* A CREDIT_GRANT can reach the agent before the RETRY it answers, because the
  two may use different lanes. The CD keeps such a grant and resends when the
  RETRY arrives. An ordinary grant matches the one write of the source that
  had an entry retry, since later stamps get order retries.
* A retried request of a home still waits, and holds back new requests for
  that home, while its record is in the retry records. Once granted it holds
  a reservation and no longer counts as waiting.
* An order grant follows the request as it was recorded, and only the
  resend is routed again. A write whose home was fenced after its order retry
  is granted as a write to that home. It takes a slot of that home, waits
  until no write of its source to the other home is outstanding and its
  previous write is not pending, and reserves a requester entry when one is
  free and no retried requester of the home waits. Its resend is then
  accepted and ends as an unanswered entry, or fails the routing check when
  it holds only a slot, which it keeps. A write recorded after its home was
  fenced is granted like a FENCE, from the shared pool. The model has one
  slice and carries no message fields, so the ``dst_socket`` and ``txn`` of
  the grant are not checked.
* The requester entry of an ordered write frees when the home's COMP arrives.
  The commit-buffer slot then holds the COMP until its turn.
* A write that has no COMP from its home when the home is fenced ends with
  ``RESP_ERR``, even when the home has released it to the HN. The next FENCE
  of its source then returns ``RESP_ERR``.
* The FENCE response is taken from the write COMPs as they leave in stamp
  order. An error bit set when a write ends would also count a write with a
  later stamp that ends before the FENCE leaves.
* The fence is seen at both ends. The fenced home drops its entries for this
  requester and its expected numbers.

Results
-------

Run times were measured on a shared host with other jobs running, so they
vary between runs.

=====================  =====================  =========  ========  ======
model                  size                   states     time      result
=====================  =====================  =========  ========  ======
message (make model)   2 lines, 2 requests    44040      8 s       pass
message                1 line, 4 requests     632695     50 s      pass
message                1 line, 5 requests     3482801    453 s     pass
message                2 lines, 3 requests    over 1.2M  over 5 m  cut
pipeline (make model)  2 lines, 3 requests    78900      44 s      pass
ordered (make model)   1 source, window 2     109252     10 s      pass
ordered                1 entry per home       75520      6 s       pass
ordered, invariants    2 sources              2054196    292 s     pass
ordered                window 3               1.2M       stopped   cut
=====================  =====================  =========  ========  ======

The run of two sources has neither the ordinary agent nor the fence and checks
the invariants without the liveness check. The run with a window of 3
explored its 1.2 million states in 86 s and found no invariant broken. Its
liveness check proved a few hundred states per second and was stopped.

Decisions
---------

The following points are not settled by the flows and were decided for the
models. The tracker RTL must follow them.

* A peer request can reach the home side while the previous entry of the
  same peer and line still waits for its ACK, because the ACK and the
  request travel on different VCs. It takes a new entry and parks behind the
  old one. The message model delivers such a request once the ACK has
  arrived, which gives the same order.
* The home node may have more than one grant to the bridge unacknowledged
  for one line, so it counts the ACKs it is owed before it snoops the
  bridge.
* An eviction whose record no longer lists a peer and whose bridge state is
  I frees its victim-buffer entry without a message to the home node. An
  on-die SNP_UNIQUE that finds its record in the victim buffer clears the
  record there and leaves the entry to the eviction.
* A WB_DIRTY overtaken by a snoop clears only the present bit of its sender.
  The bridge state written at its COMP never raises the state that an
  on-die snoop left.
* The sequencer match stage uses the owner and queue state of its own
  cycle, so grants and releases made since the compare both count.

Findings
--------

Each finding below broke an invariant of the model run against the flows as
first written. The fix is in the model, under the named switch, and the
directed case replays the counterexample on the top-level testbench.

==========================  ============================  ==========================
finding                     fix (switch)                  directed case
==========================  ============================  ==========================
CD writeback not yet taken  CD answers from its pending   model_wb_snoop.txt
by the requester side       writeback
                            (``SNOOP_SEES_CD_WB``)
eviction starts during an   eviction waits for an active  model_evict_snoop.txt
on-die snoop                on-die snoop
                            (``EVICT_WAITS_ON_SNOOP``)
CLEAN_UNIQUE drops dirty    COMP carries M when the home  model_clean_unique_dirty.txt
home data                   node granted M
                            (``CLEAN_UNIQUE_TAKES_M``)
shared read leaves dirty    reader gets O and becomes     model_shared_owner.txt
data unowned                owner
                            (``SHARED_TAKES_OWNER``)
request overtakes its       new entry parks behind the    model_ack_overtake.txt
sender's ACK                old one
parked on a stale compare   release forwarded to the      model_seq_release.txt
                            match stage
                            (``SEQ_FORWARD``)
==========================  ============================  ==========================

CD writeback not yet taken
  Socket 1 holds the line M and sends WB_DIRTY, which waits in the die
  request channel (its own ACK is still in flight, or it was retried). The
  home evicts the record and sends SNP_INV. The CD is I and the requester
  tracker has no writeback entry yet, so the answer carries no data, the
  eviction sends WB_CLEAN, and a later read at socket 0 returns the old
  memory value. A CD that has sent WB_DIRTY and not yet sent its data must
  answer a snoop with that data (state I, dirty). The writeback then reaches
  the home as stale and is dropped.

Eviction during an on-die snoop
  The home node snoops the bridge for a read of its own CD while socket 1
  holds the line M. The on-die snoop passes the idle sequencer and snoops
  socket 1. An allocation then evicts the record, and the eviction, which
  owns the line at once, sends SNP_INV to socket 1 as well. The SNP_INV is
  answered first and takes the dirty data. The on-die snoop gets no data and
  answers the home node clean, and the eviction writeback is later dropped
  as stale. An eviction that owns its line must wait while an on-die snoop
  of that line is past its rule 2 wait and has not written the record.

CLEAN_UNIQUE drops dirty home data
  The home CD writes the line and socket 2 reads it shared, so the home CD is
  O. Socket 2 then sends CLEAN_UNIQUE. The bridge asks RD_UNIQUE, the home
  node takes the dirty copy from its CD and grants the bridge M. Socket 2 is
  still present, so it gets COMP with state E and the dirty data is dropped.
  Socket 2 answers a later SNP_INV clean and the value is lost. COMP for
  CLEAN_UNIQUE must carry the state RD_UNIQUE would give (M when the home
  node granted M or dirty data was forwarded), and the CD takes M.

Shared read leaves dirty data unowned
  Socket 1 holds the line M and an on-die SNP_SHARED leaves it O with the
  bridge O toward the home node. Socket 1 then writes the line back, and
  before the writeback arrives a RD_SHARED from socket 2 snoops socket 1,
  which answers from its writeback buffer with state I and dirty data. The
  data is forwarded to socket 2 as S, the record has no owner, and the
  writeback is dropped as stale. When socket 2 loses its clean copy (an
  eviction or a silent drop) the value is gone. The same happens when the
  requester tracker answers from its own writeback entry (rule 3), so it
  does not depend on the first finding. When the snooped owner gives dirty
  data and keeps no copy, the reader must be granted O (M when it is alone
  and the home node granted E or M) and becomes the owner in the record.

Request overtakes its sender's ACK
  Socket 1 acknowledges a grant and frees its requester entry, then sends
  WB_CLEAN for the same line. The request overtakes the ACK on the link and
  finds the home entry of socket 1 still waiting for the ACK. It must take a
  new entry and park, not be treated as a duplicate. The directed case keeps
  the ACK on the link until the WB_CLEAN has passed it, and the home must not
  answer the WB_CLEAN before the ACK arrives.

Parked on a stale compare
  A request compares its line in the cycle before the owner releases it and
  matches in the cycle after. With only grants forwarded it parks on a line
  that no one owns and is never woken, which the liveness check reports.
  The match stage must also see releases.

The pipeline model also confirms the stated bypasses. Without forwarding at
the sequencer match stage two entries own one line. A record write that goes
to the place the record was read from, rather than where it sits at the
time of the write, leaves one line in both the way and the victim buffer.
Without the eviction wait of the second finding, the on-die snoop answers
without the dirty data.

Directed cases
--------------

The directed cases in ``dv/tests/cases/model_*.txt`` list one event per
line as socket, event and byte address, after comment lines that state the
expected outcome. Socket 0 is the home of the addresses used. The events
are the CD requests (RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE, WB_DIRTY,
WB_CLEAN), STORE (the CD writes a line it holds E or M), EVICT (the home
snoop filter is made to evict the record of the address, for example by an
allocation to another line of the same set), SNP_UNIQUE (the home node of
socket 0 snoops the bridge), and ACK. The optional fourth field ``hold``
keeps the message of that event in its on-die channel until the RELEASE event
of the same socket and address. On an ACK the field ``link`` instead keeps the
bridge's ACK on the link toward the home, with the rest of its VC behind it.
Its RELEASE waits until a later request of the same socket and line has
passed the ACK and the home has had 500 cycles to answer it, and fails when
no request passed or the home already answered.
