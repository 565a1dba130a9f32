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
     - lands with the commit buffer
   * - DR7
     - A source writes stamp 1 to S1, 2 to S2, then 3 and 4 to S1. S1 holds 4
       and cannot tell whether 2 and 3 are still coming.
     - serious, hang or misorder
     - Ordered writes are numbered per source and home, and the home releases
       them in that order.
     - lands with the commit buffer
   * - DR8
     - S3 goes silent holding X, homed at S1. S0's wait on S1 expires before
       S1's wait on S3, and S0 fences the healthy S1.
     - serious, target 4
     - Timers measure waits on one party, with limits rising from snoop
       response to HN to remote home. A write breaking the order is refused.
     - lands with containment
   * - DR9
     - A's read parks behind an entry that waits on silent peer F. F is fenced
       at the limit, and A's timer, started at arrival, then expires.
     - serious, target 4
     - Timers stop while an entry is parked and restart for each wait.
     - lands with containment
   * - DR10
     - One bridge is reset while the rest runs. Its filter holds garbage, its
       transactions are never answered, and the HN still lists it as holder of
       X in M, so a local read gets stale memory without poison.
     - serious, corruption and hang
     - The filter is swept before credits are advertised, ``rst_status_o``
       tells the die agents to end their transactions, and on-die snoops that
       find no record are answered with poison until recovery-done is set.
     - ``dr10`` (sweep before credits, reset-status output). A reset of one bridge alone lands with containment.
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
     - ``dr13``, ``four_rounds``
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
     - Not built. When a home is fenced, every line homed there that a local
       caching agent holds must be discarded. Containment signals the fence
       and software invalidates those lines.
     - lands with containment
   * - R2-3
     - Silent grantee. B receives a grant or a WR_GO from A and then goes
       silent. A's entry holds the line forever, and every request parked on
       it waits without a timer.
     - serious, hang
     - Not built. The home times a peer's ACK and write data and fences the
       peer on expiry. These waits enter the minimum remote-home limit.
     - lands with containment
   * - R2-4
     - Order retry. A source's second ordered write is retried only because the
       first was. After the first is accepted, other agents' retried requests
       take every freed entry and the second write waits without bound.
     - serious, hang
     - Specified, not yet built. Writes retried only for their order are
       recorded apart. Once the predecessor is accepted, an entry is reserved
       for the next write in stamp order, before the home's other retried
       requests, and its credit grant is sent.
     - lands with the commit buffer
   * - R2-5
     - Slots and ports. Under uniform reads a link direction carries two data
       flits, a grant, a request and an acknowledgement per read pair, so one
       header slot leaves too many message flits. An eviction created in the
       same cycle as a peer request's lookup has no port to take its stamp.
     - serious, targets 1 and 3
     - Flit format changed to two header slots in every flit. The sequencer
       has a lookup port of its own for evictions.
     - ``dr11``, ``throughput``, ``home`` (sequencer with two lookup ports). The target with a full snoop filter is not yet measured.
