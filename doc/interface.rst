Acrylic-CB interface specification
==================================

Acrylic-CB is the coherence bridge of one socket in a server of two to four
sockets. It sits between the socket's on-die fabric and one point-to-point link
to every other socket, and makes the sockets one coherent MOESI memory. The
home side of the bridge serves peers' requests for lines homed in its own
socket and appears to the local home nodes as one caching agent. The requester
side serves local requests for lines homed in other sockets and appears to the
local caching agents as the home of those lines. A remote snoop filter on the
home side records which peers may hold each locally homed line.

This document fixes everything seen at the ports and registers of ``acb_top``.
A reference model and top-level tests are written from it alone. Names of
fields, opcodes, states and constants are those of the package ``acb_pkg``.

Terms
-----

The following names are used throughout.

============ =================================================================
Term         Meaning
============ =================================================================
H            The home socket of a line, given by the routing table.
R            A socket that requests a line homed elsewhere.
P, Q         Other peers of H that may hold the line.
HN           A home node on the die of H, the serialization point of its lines
             on die. It is a testbench model.
CD           The caching domain of a socket. The socket's caching agents, seen
             by the bridge as one MOESI cache with many request agents. It is
             a testbench model.
peer p       Peer index p (0 to NUM_SOCKETS-2) names link p and socket
             (own + 1 + p) mod NUM_SOCKETS (``peer_of``, ``socket_of``).
la           Line address, ``paddr[45:6]``, 40 bits. Messages carry ``la``.
record       The snoop-filter entry of a line (``acb_sf_rec_t``).
present      The set of peers that the record lists as possible holders.
owner        The peer that may hold the line dirty or exclusive
             (``owner_valid``, ``owner``).
bridge state The state in which the bridge holds the line toward the HN
             (``bridge_state``). It covers the copies of all peers.
============ =================================================================

Parameters
----------

======================= ========== ============================== ==============================
Parameter               Default    Range                          Notes
======================= ========== ============================== ==============================
``NUM_SOCKETS``         4          2 to 4                         NP = NUM_SOCKETS-1 links and lanes
``HT_DEPTH``            384        64 to 384, multiple of 32      home entries, a quarter per slice
``RT_DEPTH``            384        64 to 384, multiple of 32      requester entries, a quarter per slice
``SF_ENTRIES``          262144     1024 to 262144, power of two   snoop-filter entries
``SF_WAYS``             16         4 to 16, power of two          snoop-filter ways
``NUM_SLICES``          4          fixed                          address-interleaved slices
``SF_VB_DEPTH``         96         fixed                          victim-buffer records per slice
``SF_VB_HELD``          24         fixed                          of these, records for held evictions
======================= ========== ============================== ==============================

Ports
-----

There is one clock (``clk_i``, 533 MHz) and one active-low asynchronous reset.
Inputs are sampled and outputs change at the rising edge of
``clk_i``. Lane and link arrays are indexed by peer index p.

On-die channels have no ready. A request, snoop or data channel carries one
transfer per cycle on each lane, when its valid is high. A response channel has
``DIE_RSP_SLOTS`` (2) slots on each lane, each with its own valid and message
(``die_rsp_valid_i[p][i]`` is slot i of lane p), so it carries up to two
messages per lane and cycle. Any combination of the two slots may be valid, and
the message in slot 0 is ordered before the one in slot 1 of the same cycle.
Every message or beat uses one credit of its lane and channel, and a sender
never sends more in a cycle than the credits it holds. The receiver of a
request, snoop or data channel returns at most one credit per cycle, as a
one-cycle pulse. The receiver of a response channel returns 0 to 2 credits per
cycle as a count on the lane's ``DIE_RSP_CREDIT_W`` (2) bit credit port, and
never the value 3.

=========================== ============================= ====== ============================================= ==================================================
Port                        Width                         Dir    Meaning                                       Timing
=========================== ============================= ====== ============================================= ==================================================
``clk_i``                   1                             in     clock
``rst_ni``                  1                             in     reset, active low                             asynchronous assertion, synchronized release
``socket_id_i``             ``SOCKET_W`` (2)              in     own socket number, below NUM_SOCKETS          strap, stable from reset onward
``die_req_valid_i``         NP                            in     request from the die on lane p                one per cycle per lane, needs a credit
``die_req_msg_i``           NP x ``acb_msg_t``            in     the request                                   with valid
``die_req_credit_o``        NP                            out    request credit returned to the die            pulse, one credit
``die_snp_valid_i``         NP                            in     snoop from an HN                              as request
``die_snp_msg_i``           NP x ``acb_msg_t``            in     the snoop                                     with valid
``die_snp_credit_o``        NP                            out    snoop credit returned                         pulse, one credit
``die_rsp_valid_i``         NP x 2                        in     response from the die in slot i of lane p     each slot on its own, needs a credit
``die_rsp_msg_i``           NP x 2 x ``acb_msg_t``        in     the response of each slot                     with its valid
``die_rsp_credit_o``        NP x 2 bits                   out    response credits returned to the die          count of 0 to 2 credits
``die_dat_valid_i``         NP                            in     data beat from the die                        as request
``die_dat_beat_i``          NP x ``acb_beat_t``           in     the beat with its tag                         with valid
``die_dat_credit_o``        NP                            out    data credit returned                          pulse, one credit
``die_req_valid_o``         NP                            out    request to an HN                              one per cycle per lane, uses a credit
``die_req_msg_o``           NP x ``acb_msg_t``            out    the request                                   with valid
``die_req_credit_i``        NP                            in     request credit from the die                   pulse, one credit
``die_snp_valid_o``         NP                            out    snoop to the CD                               as request
``die_snp_msg_o``           NP x ``acb_msg_t``            out    the snoop                                     with valid
``die_snp_credit_i``        NP                            in     snoop credit from the die                     pulse, one credit
``die_rsp_valid_o``         NP x 2                        out    response to the die in slot i of lane p       each slot on its own, uses a credit
``die_rsp_msg_o``           NP x 2 x ``acb_msg_t``        out    the response of each slot                     with its valid
``die_rsp_credit_i``        NP x 2 bits                   in     response credits from the die                 count of 0 to 2 credits
``die_dat_valid_o``         NP                            out    data beat to the die                          as request
``die_dat_beat_o``          NP x ``acb_beat_t``           out    the beat with its tag                         with valid
``die_dat_credit_i``        NP                            in     data credit from the die                      pulse, one credit
``link_tx_valid_o``         NP                            out    flit to peer p                                held with the flit until ready
``link_tx_flit_o``          NP x ``acb_flit_t``           out    the flit                                      stable while valid and not ready
``link_tx_ready_i``         NP                            in     link layer takes the flit                     transfer when valid and ready
``link_rx_valid_i``         NP                            in     flit from peer p                              no ready, always taken
``link_rx_flit_i``          NP x ``acb_flit_t``           in     the flit                                      with valid
``link_up_i``               NP                            in     link p can carry flits                        level
``psel_i``                  1                             in     APB select                                    APB4
``penable_i``               1                             in     APB enable                                    APB4
``pwrite_i``                1                             in     APB write                                     APB4
``paddr_i``                 12                            in     APB byte address                              APB4
``pwdata_i``                32                            in     APB write data                                APB4
``pstrb_i``                 4                             in     APB write strobes                             APB4
``pprot_i``                 3                             in     APB protection, ignored                       APB4
``prdata_o``                32                            out    APB read data                                 valid with pready on a read
``pready_o``                1                             out    APB ready                                     low in reset and sweep
``pslverr_o``               1                             out    APB error                                     valid with pready
``irq_o``                   1                             out    interrupt                                     level
``rst_status_o``            1                             out    bridge in reset or sweeping                   level
=========================== ============================= ====== ============================================= ==================================================

On-die lanes are bandwidth only. Any message may use any lane in either
direction, and the two beats of a line may use different lanes. Lane p has no
relation to peer p.

Messages
--------

A request, snoop or response is one ``acb_msg_t`` of 128 bits, the same on
die and in a link message slot. Fields are listed from the most significant
bit.

================ ========= ==========================================================================================
Field            Bits      Meaning
================ ========= ==========================================================================================
``opcode``       127:122   ``acb_opcode_e``
``resp``         121:120   ``RESP_OK`` or ``RESP_ERR``, in COMP only, else ``RESP_OK``
``state``        119:117   ``acb_state_e``, see the opcode table
``data_follows`` 116       two beats follow this message (GRANT, SNP_RESP with data)
``dirty``        115       the following data is dirty (SNP_RESP), free in WB_DIRTY
``device``       114       the request is to a device range (RD_DEVICE, WR_DEVICE)
``ordered``      113       ordered device write, or an ordered RETRY, CREDIT_GRANT, WR_GO or COMP
``granted``      112       request resent after CREDIT_GRANT
``src_socket``   111:110   sending socket on the link, free on die
``dst_socket``   109:108   receiving socket on the link, home socket in RETRY and CREDIT_GRANT, otherwise free on die
``agent``        107:102   die-side agent, see identifiers
``txn``          101:89    transaction id, see identifiers
``rtxn``         88:76     responder id for the reply, see identifiers
``ord_src``      75:70     ordering source of an ordered write or FENCE, else 0
``ord_seq``      69:62     stamp on die, sequence number on the link, else 0
``addr``         61:22     line address ``la``
``rsvd``         21:0      zero
================ ========= ==========================================================================================

A data beat is one ``acb_beat_t`` of 309 bits, a 53-bit tag over 256 data bits.

============ ========= =======================================================================
Field        Bits      Meaning
============ ========= =======================================================================
``agent``    308:303   die-side agent, as in the message the beat belongs to
``txn``      302:290   receiver's id for the line
``beat``     289       0 for bytes 0 to 31 of the line, 1 for bytes 32 to 63
``poison``   288       the data is poisoned
``byte_en``  287:256   byte enables, all ones except in WR_DEVICE beats
``data``     255:0     data, byte 0 of the half line in bits 7:0
============ ========= =======================================================================

A line always moves as exactly two beats, one with ``beat`` 0 and one with
``beat`` 1, in either order and interleaved with beats of other lines. Unused
fields are zero. A field the table calls free may hold any value and is
ignored. Fields a receiver does not use for an opcode are ignored by it. The
exceptions are the ``resp`` and ``state`` of a COMP and of a read's GRANT tag
on a link, which the requester tracker checks, and the ``state`` of a SNP_RESP
on a link, which the snoop engine checks (see "Protocol errors").

The fields ``resp`` and ``state`` are encoded as below (``acb_resp_e`` and
``acb_state_e``). No sender uses the ``resp`` values 2 and 3 or the ``state``
values 5 to 7.

=========== ============ =====
Field       Name         Value
=========== ============ =====
``resp``    ``RESP_OK``  0
``resp``    ``RESP_ERR`` 1
``state``   ``ST_I``     0
``state``   ``ST_S``     1
``state``   ``ST_E``     2
``state``   ``ST_O``     3
``state``   ``ST_M``     4
=========== ============ =====

Identifiers
~~~~~~~~~~~

A bridge id is an ``acb_txn_t`` of 13 bits: ``unit`` (12:11), ``slice``
(10:9) and ``index`` (8:0).

============ ===== ========================================================================================
Unit         Value Entries
============ ===== ========================================================================================
``UNIT_HT``  0     home entries, index below HT_DEPTH/4
``UNIT_RT``  1     requester entries, index below RT_DEPTH/4
``UNIT_SNP`` 2     snoop engine. Index i below HT_DEPTH/4 is the gather slot of home entry i. Higher
                   indexes are the engine's own entries for on-die snoops and evictions.
``UNIT_RTS`` 3     requester snoop entries, which serve snoops arriving from the links
============ ===== ========================================================================================

The rules for ``txn`` and ``rtxn`` are the same on die and on the link.

* A request or snoop carries the sender's own id in ``txn``.
* A response carries the receiver's id in ``txn``. GRANT, COMP and WR_GO carry
  the request's ``txn``, and the responder's entry id in ``rtxn``. ACK carries
  the ``rtxn`` of the GRANT or COMP it acknowledges. SNP_RESP carries the
  snoop's ``txn``.
* A beat carries the receiver's id in ``tag.txn``. Read data carries the
  request's ``txn``. Write data carries the ``rtxn`` of the WR_GO. Snoop data
  carries the snoop's ``txn``.
* The bridge steers inbound responses and beats by ``txn.unit`` and
  ``txn.slice``, and inbound requests and snoops by ``slice_of(addr)``.
* The COMP of an ordered write or FENCE is the one exception to the index
  ranges above. Its ``rtxn`` names a commit-buffer slot (see "Completions"),
  which is no requester entry and can be at or above RT_DEPTH/4. Nothing
  answers that COMP, so the id is never received back.

On die, ``agent`` names the die-side agent. In a message from the die it is the
sender (a caching agent or an HN). In a message from the bridge it is the
target. Requests from the bridge to an HN and snoops from the bridge to the CD
carry agent 0, because the die routes the first by address and sends the second
to every caching agent. In ACK, SNP_RESP and beats sent to an HN, the bridge
echoes the agent of the HN message they answer. Ids chosen by the die (CD and
HN ``txn``) are 12 bits of the die's own numbering, and the bridge returns them
unchanged.

On the link, ``src_socket`` and ``dst_socket`` are set on all messages, and
``agent`` is carried from the requesting caching agent for information only.

Opcodes
~~~~~~~

``vc_of(opcode)`` gives the link VC. On die the same class selects the channel
(request, snoop, response). Data beats use the data channel and the data VC.

=================== ====== ======== ============================ ============================================================
Opcode              Value  VC       Sent by                      Meaning
=================== ====== ======== ============================ ============================================================
``OP_RD_SHARED``    0x01   req      CD to R, R to H, H to HN     read a shared copy
``OP_RD_UNIQUE``    0x02   req      CD to R, R to H, H to HN     read a unique copy
``OP_CLEAN_UNIQUE`` 0x03   req      CD to R, R to H              upgrade a held copy to unique (H sends RD_UNIQUE to the HN)
``OP_RD_DEVICE``    0x04   req      CD to R, R to H, H to HN     uncached read of a device line
``OP_WR_DEVICE``    0x05   req      CD to R, R to H, H to HN     unordered device write, with byte enables
``OP_WB_DIRTY``     0x06   req      CD to R, R to H, H to HN     write back a dirty line, ``state`` is the sender's new state
``OP_WB_CLEAN``     0x07   req      CD to R, R to H, H to HN     drop a clean line, ``state`` is the sender's new state
``OP_FENCE``        0x08   req      CD to R                      completes after earlier ordered writes of its source
``OP_SNP_SHARED``   0x10   snp      H to peer, R to CD, HN to H  keep a shared copy, return dirty data
``OP_SNP_UNIQUE``   0x11   snp      H to peer, R to CD, HN to H  invalidate, return dirty data
``OP_SNP_INV``      0x12   snp      H to peer, R to CD, HN to H  invalidate for an eviction, return dirty data
``OP_GRANT``        0x20   rsp      H to R, R to CD, HN to H     read granted, ``state`` granted, two beats follow
``OP_COMP``         0x21   rsp      any responder                completion without data, ``state`` for CLEAN_UNIQUE
``OP_WR_GO``        0x22   rsp      H to R, R to CD, HN to H     send the write data now
``OP_ACK``          0x23   rsp      CD to R, R to H, H to HN     grant received and installed
``OP_SNP_RESP``     0x24   rsp      snooped party                snoop answer, ``state`` is the snooped party's new state
``OP_RETRY``        0x25   rsp      R to CD                      request refused for want of an entry
``OP_CREDIT_GRANT`` 0x26   rsp      R to CD                      an entry is reserved, resend one retried request
=================== ====== ======== ============================ ============================================================

``OP_NOP`` (0) is never sent. Any other value is a protocol error. The HN
never sends RETRY or CREDIT_GRANT to the bridge and holds the bridge's
requests back only by its credits.

Dependency order is request, then snoop, then response and data. A response or
beat is always accepted, because its receiver reserved the entry and the line
buffer before it sent the message that causes it. A snoop is always accepted
into an entry reserved for snoops. Only requests are held back.

On-die protocol
---------------

Each of the NP lanes has four channels in each direction: request, snoop,
response and data. A request, snoop or data channel is a valid with a message
(or beat) and a one-bit credit return from the receiver. A response channel is
two slots, each a valid with a message, and a two-bit credit count from the
receiver. One credit is one message or one beat, also on a response channel,
where the two slots of a lane share its credits.

A sender's credit count starts at 0 after reset. The receiver advertises
its initial credits by returning them, at most one per cycle (two on a
response channel), and then returns one credit for each message or beat it
frees. The bridge starts its returns only after reset and the snoop-filter
sweep (``rst_status_o`` low). The bridge advertises the following per lane and
channel.

=================== ======= ===================================
Constant            Value   Channel, die to bridge
=================== ======= ===================================
``ODP_CREDITS_REQ`` 16      request
``ODP_CREDITS_SNP`` 16      snoop
``ODP_CREDITS_RSP`` 32      response
``ODP_CREDITS_DAT`` 32      data
=================== ======= ===================================

The die model advertises its own credits toward the bridge in the same way. It
may advertise from 1 to 63 per lane and channel (``ODP_CREDIT_W`` is 6). A
credit received in cycle t can be used for a transfer in cycle t+1.

The bridge takes every response that arrives, in any slot, and returns its
credit once a slice has taken it. Toward the die the bridge fills the two
slots of each lane from all its response sources (the slices' responses,
RETRY, CREDIT_GRANT, order grants and the COMPs it makes itself). It uses
slot 1 of a lane only in a cycle in which it also uses slot 0 of that lane.
There are 18 + NP such sources: three per slice, one RETRY queue per lane, one
CREDIT_GRANT queue per slice, the order grants and the commit buffer's
releases. They take the open slots in turn, so a message at the front of its
source leaves within 17 + NP cycles in which some lane holds a response
credit.

Requests the CD sends to the bridge are for lines homed in other sockets. The
die sends requests for own-homed lines to its HN, never to the bridge.

Link protocol
-------------

Link p carries flits between this bridge and peer p. The link layer below the
flit port delivers every message and beat without error, keeping the send
order within each VC, or drops ``link_up_i``. It may reorder traffic of
different VCs, so a message can overtake an earlier one of another VC.
While ``link_up_i`` is low, the bridge sends no flit and ignores
``link_rx_valid_i``. The link model raises ``link_up_i`` only after both
bridges on the link have ``rst_status_o`` low, and keeps it low while either
is in reset.

Flit format
~~~~~~~~~~~

A flit (``acb_flit_t``, 601 bits) is a 345-bit header over a 256-bit body.

================ ========= ========================================================================
Field            Bits      Meaning
================ ========= ========================================================================
``kind``         600       ``FLIT_MSG`` (0) or ``FLIT_DATA`` (1)
``credit.req``   599:597   request credits returned, 0 to 7
``credit.snp``   596:594   snoop credits returned, 0 to 7
``credit.rsp``   593:591   response credits returned, 0 to 7
``credit.dat``   590:588   data credits returned, 0 to 7
``hdr_valid``    587:586   header slot i holds a message
``hdr_msg[1]``   585:458   header message slot 1
``hdr_msg[0]``   457:330   header message slot 0
``body_valid``   329:328   body slot i holds a message, message flits only
``grant``        327:309   GRANT tag of a read's beat 0, data flits only (table below)
``tag``          308:256   tag of the beat, data flits only
``body``         255:0     a beat (data flit), or body slot i in ``body[128*i +: 128]`` (message flit)
================ ========= ========================================================================

A data flit carries one beat in its body, the beat's tag in ``tag`` and up to
two messages in the header slots. Its ``body_valid`` is zero. A message flit
carries up to four messages, two in the header and two in the body, and its
``tag`` and ``grant`` are zero. Any message of any VC may use any slot.

A read's GRANT never takes a message slot on the link. It rides in ``grant``
(``acb_grant_tag_t``) of the data flit that carries beat 0 of the read's line,
and the flit of beat 1 has ``grant`` zero.

============ ======== ===========================================================================
Field        Bits     Meaning
============ ======== ===========================================================================
``valid``    18       the flit carries the GRANT of the read named by ``tag.txn``
``state``    17:15    ``state`` of the GRANT, a state its read can be granted (table below)
``resp``     14:13    ``resp`` of the GRANT, always ``RESP_OK``
``rtxn``     12:0     ``rtxn`` of the GRANT, the home entry HTid
============ ======== ===========================================================================

The tag stands for a GRANT message with ``data_follows`` 1, ``txn`` equal to
``tag.txn``, ``agent`` equal to ``tag.agent``, ``dirty`` 0 and the sockets of
the link. Its fields are zero when ``valid`` is 0. The GRANT in a beat uses
the data credit of its beat and no response credit.

A home grants each read only the states below, which follow from the grant
rules under "Home side, cacheable reads" and from the RD_DEVICE flow. A tag
whose ``resp`` is not ``RESP_OK`` (``RESP_ERR``, 2 or 3), or whose ``state`` is
not listed for its read, is a protocol error (see "Protocol errors"). The
``state`` values 5 to 7 are listed for no read. A CLEAN_UNIQUE that completes
with COMP ``RESP_OK`` is given E or M in the COMP in the same way, and any
other state in that COMP is a protocol error too.

================ ==============================
Read             States its GRANT can carry
================ ==============================
RD_SHARED        S, E, O, M
RD_UNIQUE        E, M
CLEAN_UNIQUE     E, M
RD_DEVICE        I
================ ==============================

The check refuses only states that no healthy home sends for the read. It
gives no coherence guarantee beyond that. A faulty home can send a listed state
that is wrong for the line, for example E for an RD_SHARED while other sockets
share the line, and the lines homed at that peer are then not coherent. The
requester tracker passes the state to the die and does not act on it, so such
a grant does not disturb the traffic of other peers. The tag's ``rtxn`` is not
checked and is echoed in the ACK.

The tag is the only form of GRANT on a link. A home grants a read only
together with its data, and a CLEAN_UNIQUE whose requester the record still
lists as present completes with COMP and its state. A GRANT message on the response VC,
with ``data_follows`` 0 or 1, is therefore never sent, and a receiver treats
it as a protocol error of the sending peer (see "Protocol errors").

The requester takes the GRANT in the cycle in which its slice takes beat 0
from the data staging FIFO. Beat 1
may reach the requester before or after beat 0, and it is kept in the line
buffer until the GRANT is in. The home sends beat 0 of a line before beat 1,
and the data VC keeps the send order, so the GRANT is not delayed behind its
own data.

Slot order is send order: header slot 0, header slot 1, body slot 0, body
slot 1. The bridge fills valid slots from the front. The receiver takes the
valid slots in that order whatever the pattern. No order is kept between VCs,
and none between a data flit's beat and its messages. Within one VC the link
keeps the send order, and ordered writes rely on it.

Link credits
~~~~~~~~~~~~

Credits are kept per link and per VC. One credit is one message (request,
snoop or response VC) or one beat (data VC). The sender's counts start at 0
and the receiver advertises the values below after its reset and sweep, by
returning them in flit headers, up to 7 per VC per flit.

==================== ======= ============================================
Constant             Value   Buffer at the receiver
==================== ======= ============================================
``LINK_CREDITS_REQ`` 64      request FIFO of the link
``LINK_CREDITS_SNP`` 64      snoop FIFO of the link
``LINK_CREDITS_RSP`` 128     response buffer
``LINK_CREDITS_DAT`` 128     data staging FIFO of the link (beats)
==================== ======= ============================================

A flit header returns whatever credits are owed, up to the field limit. A
receiver that owes credits and has no message or beat to send sends a message
flit with no valid slot (see packing). A response frees its credit when the slice takes it.
A beat frees its credit when it leaves the link's data staging FIFO and is
written into the line buffer. A request frees its credit when it leaves the
link's request FIFO for a home entry. A message or beat sent without a credit
is a protocol error.

Packing and priority
~~~~~~~~~~~~~~~~~~~~

A beat with a data credit always goes into a data flit, whose two header
slots carry waiting messages. Header slots are filled before a flit is spent
on messages alone. When no beat can go in a cycle, the packer sends a message
flit only if the waiting messages do not fit in the header slots of the data
flit about to go. A data flit is about to go when a beat enters the packer's
data queue in that cycle and a data credit is held for it. If the waiting
messages fit, no flit is sent in that cycle and they leave in the header of
that data flit in the next cycle. Otherwise, or when no beat is about to go, a
message flit carries up to four messages. Waiting messages are those that have
a credit and are at the head of their VC queue, two per VC at most. When no
beat or message can go and credits are owed, a message flit with no valid
slot returns them, unless a data flit is about to go.

Among messages the packer takes responses first, then snoops, then requests,
and fills the slots in that order. A request without a credit waits aside and
does not block a snoop or response behind it, so responses and beats do not
wait for requests. The choice among VCs is never weighted.

Within a VC the packer chooses among sources. Requests come from the requester
side of each slice and snoops from the home side of each slice, and the four
slices are served in round robin. Responses and beats come from both sides of
every slice. On link p, the home side's responses and beats serve peer p's
requests (COMP, WR_GO, and the beats of p's reads with their GRANTs). The
requester side's serve this socket (ACK, SNP_RESP, and the
beats of its writes and snoop answers). The packer serves these eight sources
by weighted round robin in the order slice 0 home side, slice 0 requester
side, slice 1 home side, and so on to slice 3 requester side. A home-side
source may take up to ``WEIGHT_p`` messages (beats on the data VC) in a row, a
requester-side source one. When every source of the response VC or the data
VC keeps a message or beat ready, the home side therefore takes ``w/(w+1)`` of
that VC's messages or beats on link p, where w is ``WEIGHT_p`` with 0 counting
as 1.

Routing
-------

The home socket and device attribute of a line come from the routing table,
which is the same in all sockets. Page number ``pg = paddr[45:12] = la[39:6]``.

1. The eight range entries are checked first. Entry i matches when it is valid
   and ``base <= pg <= limit`` (4 KiB pages, limit inclusive). The lowest
   matching index gives the home and the device attribute.
2. Otherwise ``home = intlv[la[shift +: 4]]`` and the line is normal memory.
   ``intlv`` is the 16-entry interleave table and ``shift`` the route shift.
3. A home at or above NUM_SOCKETS (possible only from a range entry) is a
   routing error.

The requester routes each CD request. A request ends with COMP ``RESP_ERR``
(see errors) in the following cases. The home trusts the requester's routing
and does not route again.

* routing error
* home equal to the own socket
* device range with an opcode other than RD_DEVICE or WR_DEVICE
* normal range with RD_DEVICE or WR_DEVICE
* ``ordered`` 1 with an opcode other than WR_DEVICE and FENCE, or an opcode
  that is not a request

Each such request increments ``ROUTE_ERRS``. A FENCE is not routed, and an
ordered write that fails these checks still ends in stamp order (see ordered
writes and fences).

Slices
------

Each bridge has four slices, and slice
``slice_of(la) = la[1:0]^la[12:11]^la[23:22]^la[34:33]`` owns the line, so
neighbouring lines belong to different slices. A slice holds its own home
entries, requester entries, sequencer, snoop engine and two of the eight
snoop-filter banks. Quotas are per slice.

Coherence states and snoops
---------------------------

The CD of each socket holds lines in MOESI states. A clean
copy (S or E) may be dropped silently or by WB_CLEAN. A dirty copy (M or O)
leaves only by WB_DIRTY. E may become M silently. The snoop filter is
therefore a superset of the real holders. A CD that holds a line in O and
needs it unique sends CLEAN_UNIQUE. It sends RD_SHARED only for a line it holds
in I, and RD_UNIQUE only for a line it holds in I or S, because the home snoops
no copy of the requester and the granted data replaces the copy it has.

=============== ======== ============== =================================
Snoop           Before   After          Answer
=============== ======== ============== =================================
``SNP_SHARED``  M, O     O              data, ``dirty`` 1
``SNP_SHARED``  E, S     S              no data
``SNP_SHARED``  I        I              no data
``SNP_UNIQUE``  M, O     I              data, ``dirty`` 1
``SNP_UNIQUE``  E, S, I  I              no data
``SNP_INV``     M, O     I              data, ``dirty`` 1
``SNP_INV``     E, S, I  I              no data
=============== ======== ============== =================================

SNP_RESP carries the snooped party's new state in ``state`` and, with data,
``data_follows`` 1 and ``dirty`` 1. Snoop data is always dirty. When the new
state is O the snooped party keeps the dirty copy. When it is S or I, the
receiver of the answer takes the dirty data over.

Flows
-----

Each step below is one message. "Beats" means the two beats of the line. On
a link, a GRANT with beats travels in the ``grant`` field of beat 0's flit
(see flit format), and the flows name it as a message all the same. The
steps name the CD's id CDid, the requester entry RTid, the home entry HTid,
the snoop-engine id SNPid, the requester snoop entry RTSid and the HN's entry
HNid.

Requester side
~~~~~~~~~~~~~~

The requester accepts a CD request into a requester entry of the line's slice
or answers RETRY. At most one requester entry per line is active toward the
home. A second local request for the same line is accepted but parked until
the first entry frees. The CD sends no request for a line while its WB_DIRTY
of the line has had neither WR_GO nor COMP, or its WB_CLEAN of the line no
COMP, because
requests on different lanes and retried requests may be accepted in either
order.

**Read** (RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE, RD_DEVICE):

1. CD to R: request, txn CDid, agent.
2. R to H: the same opcode, txn RTid.
3. H to R: GRANT (``state``, rtxn HTid) in the ``grant`` field of beat 0,
   with beats tagged RTid, or COMP (CLEAN_UNIQUE still held, or any error).
   R takes the GRANT with beat 0.
4. R to CD: GRANT or COMP with the same state and resp, txn CDid, rtxn RTid,
   beats tagged CDid and the CD's agent.
5. CD to R: ACK, txn RTid, once the CD has the GRANT and both beats, or the
   COMP of a CLEAN_UNIQUE. Not sent for RD_DEVICE or an error COMP.
6. R to H: ACK, txn HTid. Sent only after step 5. The entry then frees.

For RD_DEVICE and for an error COMP the entry frees after step 4.

**Write** (WR_DEVICE with ``ordered`` 0, WB_DIRTY):

1. CD to R: request, txn CDid.
2. R to CD: WR_GO, txn CDid, rtxn RTid.
3. CD to R: beats tagged RTid. From step 1 a written-back line is I in the CD.
4. R to H: request, txn RTid.
5. H to R: WR_GO, txn RTid, rtxn HTid.
6. R to H: beats tagged HTid.
7. H to R: COMP, txn RTid.
8. R to CD: COMP, txn CDid. The entry frees.

Steps 4 and 5 may come before or after steps 2 and 3 (order free). Step 6 is
sent only once the data is in.

**WB_CLEAN**:

1. CD to R: WB_CLEAN, txn CDid.
2. R to H: WB_CLEAN, txn RTid.
3. H to R: COMP, txn RTid.
4. R to CD: COMP, txn CDid.

**Snoop from a remote home** (RTS entry, one reserved pool per link):

1. H to R: SNP_SHARED, SNP_UNIQUE or SNP_INV, txn SNPid (H's id).
2. R to CD: the same snoop, txn RTSid, agent 0.
3. CD to R: SNP_RESP, txn RTSid, with beats tagged RTSid if it gives data.
4. R to H: SNP_RESP with the CD's new state, txn SNPid, and the data as beats
   tagged SNPid.

A CD keeps the data of its own WB_DIRTY until it has sent the beats after
WR_GO. A snoop that meets such a writeback in the CD, whether the request is
still on its way, was retried or waits for WR_GO, is answered with that data
(``dirty`` 1, state I), and the writeback still runs. Only the first such
snoop gets the data, because that answer hands the data's ownership to the
home. Later ones are answered as by a CD in I. Without this rule a
writeback still inside the on-die port would lose its data, because the
requester tracker cannot see it. If the CD gives no data and a requester
WB_DIRTY entry of the same line holds, or is still to receive, the CD's data,
R answers with that data (``dirty`` 1) and with the CD's state. A writeback
entry's data answers one snoop at most, because that answer hands the
ownership of the data to the home. A later snoop of the same line is answered
from the CD alone. The writeback still runs and reaches H stale. A snoop
never waits for a local read whose grant has not arrived. H sends no snoop to R
for a line before R has acknowledged its last grant of the line, so a snoop
never meets a local grant on its way to the CD.

Home side, cacheable reads
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each request from a peer passes the home sequencer of its slice. The first
transaction on a line owns it. Later ones park with a stamp taken when they
first reached the sequencer, and the oldest is given the line when the owner
frees it. For RD_SHARED, RD_UNIQUE and CLEAN_UNIQUE from R:

1. R to H: request, txn RTid.
2. H to HN: RD_SHARED for RD_SHARED, RD_UNIQUE for RD_UNIQUE and CLEAN_UNIQUE,
   txn HTid, agent 0. It is sent always, whatever the bridge holds, so the
   read does not depend on a listed owner that may prove clean.
3. HN to H: GRANT with beats, txn HTid, rtxn HNid.
4. H to HN: ACK, txn HNid, at once.
5. H looks up the record, allocating one if needed (see snoop filter).
6. H to each peer to snoop: RD_SHARED sends SNP_SHARED to the owner when it is
   valid and not R. RD_UNIQUE and CLEAN_UNIQUE send SNP_UNIQUE to every present
   peer other than R. Txn is H's gather slot SNPid.
7. Each snooped peer to H: SNP_RESP, with beats if it gives data.
8. H to R: GRANT in the ``grant`` field of beat 0 with beats tagged RTid, or
   COMP, with the state below. The data is a snooped peer's dirty data if any,
   else the HN's data. Poison is kept.
9. R to H: ACK, txn HTid.
10. H writes the record and frees the line.

The state granted to R:

============== ================================================================== ==========
Request        Condition                                                          R gets
============== ================================================================== ==========
RD_SHARED      the snooped owner answered O                                       S
RD_SHARED      dirty data from an owner that answered I (writeback crossing)      M when no other peer remains present and the HN granted E or M, else O
RD_SHARED      no dirty data, no other peer remains present                       the HN's state if E or M, else S
RD_SHARED      no dirty data, another peer remains present                        S
RD_UNIQUE      dirty data was forwarded, or the HN granted M                      M
RD_UNIQUE      otherwise                                                          E
CLEAN_UNIQUE   R still present, COMP with no data                                 M when dirty data was gathered or the HN granted M, else E
CLEAN_UNIQUE   R no longer present, GRANT with data                               as RD_UNIQUE
============== ================================================================== ==========

The record written at step 10:

* For RD_SHARED, R is added to present and a snooped owner that answered I
  leaves it. The owner is the snooped owner if it answered O, or R if R got
  E, O or M, else none.
* For RD_UNIQUE and CLEAN_UNIQUE, present is R alone and the owner is R.
* ``bridge_state`` is the state the HN granted, or M when dirty data passed
  through the bridge while it held E.

As an example of dirty forwarding, B holds X in M and is its owner, the
bridge holds X in E, and C sends RD_UNIQUE for X.

1. C to A: RD_UNIQUE, txn C's RTid.
2. A to HN: RD_UNIQUE, txn HTid.
3. HN to A: GRANT (state E) with beats from memory.
4. A to HN: ACK.
5. A to B: SNP_UNIQUE, txn SNPid.
6. B to A: SNP_RESP (state I, ``data_follows`` 1, ``dirty`` 1) with beats
   tagged SNPid.
7. A to C: B's data in beats tagged C's RTid, beat 0 carrying the GRANT
   (state M, rtxn HTid). The HN's data is discarded.
8. C to A: ACK, txn HTid.
9. A writes the record with C alone present, C as owner and ``bridge_state`` M.

The HN grants the bridge S or E for RD_SHARED when the bridge held I or S,
and re-grants the bridge's own state when it held E, O or M. For RD_UNIQUE it
grants E, or M when the bridge held O or M. It does not hand the bridge dirty
data in a fresh grant. A peer that holds the line M implies a bridge state of
E, O or M, and a peer that holds it O implies O or M, so the HN grants M to
the bridge's RD_UNIQUE.

Home side, other requests
~~~~~~~~~~~~~~~~~~~~~~~~~

These pass the sequencer like reads. Device requests never touch the snoop
filter, and a writeback never allocates a record.

**RD_DEVICE**:

1. R to H: RD_DEVICE, txn RTid.
2. H to HN: RD_DEVICE, txn HTid.
3. HN to H: GRANT (state I) with beats tagged HTid.
4. H to R: beats tagged RTid, beat 0 carrying the GRANT (state I). No ACK
   follows.

**WR_DEVICE** (unordered):

1. R to H: WR_DEVICE, txn RTid.
2. H to R: WR_GO, rtxn HTid.
3. R to H: beats tagged HTid.
4. H to HN: WR_DEVICE, txn HTid.
5. HN to H: WR_GO, rtxn HNid.
6. H to HN: beats tagged HNid, with the CD's byte enables.
7. HN to H: COMP.
8. H to R: COMP.

**WB_DIRTY** from R:

1. R to H: WB_DIRTY, txn RTid.
2. H to R: WR_GO, rtxn HTid.
3. R to H: beats tagged HTid.
4. H reads the record. If R is the owner, H sends WB_DIRTY to the HN with
   ``state`` S when other peers remain present, else I, receives WR_GO, sends
   the beats and receives COMP. If R is not the owner (a snoop overtook the
   writeback), the data is dropped and nothing goes to the HN.
5. H writes the record. After a writeback to the HN, R is not present, there
   is no owner and ``bridge_state`` is the state sent. When an HN snoop took
   R's answer from the writeback's buffer after the WB_DIRTY went to the HN,
   only R is removed, and the owner and ``bridge_state`` that the snoop wrote
   are kept. After a dropped writeback, only R is removed from present, and
   the owner and ``bridge_state`` are kept.
6. H to R: COMP.

**WB_CLEAN** from R: H removes R from present and clears the owner if it was R,
then sends COMP. Nothing goes to the HN.

A record in a way whose present set becomes empty while ``bridge_state`` is I
is freed. A record in the victim buffer is freed by its eviction.

Snoops from the home node
~~~~~~~~~~~~~~~~~~~~~~~~~

The HN snoops the bridge (SNP_SHARED, SNP_UNIQUE or SNP_INV, txn HNid) only for
a line the bridge holds, and only after the bridge has acknowledged its last
grant of it. It has at most one snoop per line outstanding to the bridge.
SNP_INV is handled as SNP_UNIQUE. The snoop takes an own entry of the snoop
engine.

1. The snoop reacts only to the transaction that owns its line in the
   sequencer, never to parked ones, and takes no round. It waits for a read
   past its HN grant until that read frees, for a peer writeback's beats, for
   an eviction's snoop answers, or while a peer writeback writes its record,
   and never otherwise. None of these waits depends on the HN. A writeback
   that meets a running snoop of its line reads the record again after the
   snoop has written it. An eviction that owns its line waits while an on-die
   snoop of the line is at or past its record read. The wait ends when the
   snoop has written the record, or when it goes on to its answer without
   writing one.
2. H reads the record, in a way or in the victim buffer.
3. H snoops peers. SNP_UNIQUE sends SNP_UNIQUE to every present peer. SNP_SHARED
   sends SNP_SHARED to the owner if there is one. A peer whose writeback owns
   the line at H and that the record names as owner is not snooped. Its
   answer is state I with the writeback's data, taken once the beats are in.
   A writeback whose peer the record no longer names as owner was overtaken
   by an earlier snoop, and its data may be older than the line, so it never
   answers. That peer is snooped like any present peer.
4. H gathers the answers and writes the record. After SNP_UNIQUE the record is
   freed and the bridge holds I. After SNP_SHARED a peer that answered I leaves
   present, and so does a peer whose answer was taken from its writeback. The
   owner is kept only if it answered O, and ``bridge_state`` becomes O if it
   did, else S. A writeback whose answer was taken before it read the record
   reads it after this write (step 1), finds its peer no longer the owner and
   is dropped. A record in the victim buffer is written in the same way, but
   it stays there until its eviction frees it, also when the write leaves it
   empty (no present peer, no owner and ``bridge_state`` I, as after
   SNP_UNIQUE). For an HN snoop, an eviction owns the line from the cycle in
   which it goes on to its filter LOOKUP. It does so as soon as it owns the
   line in the sequencer, unless a snoop of the line is at or past its record
   read or the late COMP of an earlier eviction in its victim-buffer slot is
   still to come (see "Timed waits"). Until that cycle the snoop treats the
   eviction as parked, and the order of the two is as for a parked eviction.
   An eviction that is parked, that waits for such a late COMP or that is
   created while the snoop runs reads the record only after the snoop has
   written it (step 1), and so does every transaction of the line that reads
   it before the eviction, so none of them finds a peer that the snoop
   invalidated or an owner that did not answer O. A snoop that
   took a fenced owner's answer as poison removes that owner in the same
   write, so the owner's answer is taken once.
5. H to HN: SNP_RESP, txn HNid, agent echoed, ``state`` the bridge's new state,
   with ``data_follows`` and ``dirty`` and beats tagged HNid when a peer gave
   dirty data.

A snoop that finds no record is answered SNP_RESP state I with no data. Until
software sets ``CTRL.recovery_done`` after a reset of this bridge, it is
answered instead with two poisoned beats (``data_follows`` 1, ``dirty`` 1,
state I).

The HN treats a WB_DIRTY from the bridge that arrives after it snooped the
bridge out of the line as stale. It completes it (WR_GO, beats, COMP) and drops
the data. Otherwise it accepts a WB_DIRTY from the bridge whatever state it
lists the bridge in. A WB_CLEAN from the bridge for a line the bridge no
longer holds is completed with COMP.

Snoop filter and evictions
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each slice holds SF_ENTRIES/4 records in two banks of SF_WAYS ways. With
``S = SF_ENTRIES/(8*SF_WAYS)`` sets per bank:

=========== ==============================================
Item        Bits of ``la``
=========== ==============================================
slice       ``la[1:0]^la[12:11]^la[23:22]^la[34:33]``
bank        ``la[2]``
set         ``la[3 +: log2(S)]``
tag         ``{la[39 : 3+log2(S)], la[1:0]}``
=========== ==============================================

At the default size S is 2048 and the set is ``la[13:3]``. Lines with equal
slice, bank and set share one set. SF_WAYS+1 such lines force an eviction, for
example ``la = base + k*2**(3+log2(S))`` for k from 0 while the changed bits
stay clear of the slice-hash bits (11, 12, 22, 23, 33 and 34). A read in
progress at the home side may pin the way of its line from its record
allocation to its record update, and a pinned way is never taken. An
allocation takes an invalid way first, else a way by tree pseudo-LRU, except
that while a peer is held a way whose record lists a held peer is taken only
when every unpinned way does (see "Lines held by a fenced socket"). A set
always keeps a way that is not pinned, so an allocation waits only when it
needs a victim and the victim buffer is full. Which valid way is chosen, and
which reads pin a way, are not part of the interface.

A record is allocated only for a cacheable read from a peer, after its HN
grant. When the set is full, the victim's record moves to the victim buffer
(``SF_VB_DEPTH`` records per slice) and an eviction is created, stamped, and
registered in the sequencer under the victim's line. A record is always in
exactly one place, a way or the victim buffer. When the victim buffer is full,
the allocation waits.

An allocation that needs a victim while the victim buffer is full is answered
with a retry and changes nothing in the filter. It writes no way, no
victim-buffer entry and none of the set's pseudo-LRU bits, so the set's
victim order is the same as if the allocation had not been made. The resent
allocation is served as a new one.

When the eviction owns its line:

1. H to every present peer: SNP_INV, txn SNPid (engine entry).
2. Each peer to H: SNP_RESP, with beats if it held the line dirty.
3. H to HN: WB_DIRTY (state I) with the dirty data if a peer gave dirty data,
   else WB_CLEAN (state I).
4. The HN completes the writeback (WR_GO, beats and COMP, or COMP).
5. The victim-buffer record is freed.

If the record was emptied before the eviction owns its line (no present peer
and the bridge I), the eviction snoops nobody and still sends WB_CLEAN, which
the HN completes with COMP.

Line order and rounds
~~~~~~~~~~~~~~~~~~~~~

Peer requests and evictions of one line are served at the home one at a time,
each in a round. A round of line X at home H is the time in which one such
transaction owns X at H. It starts with the first message H sends for the
transaction and ends when H frees it, as listed below. Rounds of one line never
overlap. Local requests at H go to the HN directly and on-die snoops are
answered beside the owner, so neither takes a round.

============================================ ============================================== ==============================================
Transaction at H                             Round starts when H sends                      Round ends when
============================================ ============================================== ==============================================
RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE           its request to the HN                          H receives R's ACK, or sends an error COMP
RD_DEVICE                                    its request to the HN                          H sends the GRANT or an error COMP to R
WR_DEVICE, WB_DIRTY                          WR_GO to R                                     H sends COMP to R
WB_CLEAN                                     COMP to R                                      the same COMP is sent
eviction                                     its first SNP_INV to a peer, or its writeback  H receives the HN's COMP of its writeback
                                             to the HN when no peer is present
============================================ ============================================== ==============================================

SNP_INV on a link is sent only by evictions, so a testbench can tell an
eviction's round from a request's. Each transaction takes a stamp when it first
reaches the sequencer of its slice, a peer request after it has a home entry and
an eviction in the cycle the snoop filter creates it. When a round ends, the
waiting transaction with the oldest stamp starts the next round of the line at
once. No path lets a younger transaction of the line start its round first, and
no transaction looks up twice, so a stamp is never lost or renewed.

The rounds of a peer request are the rounds of its line that start in or after
the cycle its flit is received at H, up to and including its own round. A
request is granted in its own round, and that round is at most its
NUM_SOCKETS-th (its fourth at four sockets). The bound holds when, on arrival,
the request's peer holds fewer home entries in the line's slice than its floor
and no earlier request of that peer waits in the link's request FIFO. A request
that waits for a home entry is held by the partitions, and its rounds are then
counted from the cycle it gets one, which the ports do not show.

The bound follows because between a request's arrival and its own round at
most NUM_SOCKETS-2 requests of other peers and one eviction can start rounds.
A requester keeps one entry per line active toward the home and frees it only
after the home has answered, which is after the request's round has started.
Each peer therefore has at most one request per line at the home whose round
has not started. A peer's next request for a line can reach the home before
the home has received the ACK of its previous one, because the link does not
order the ACK against the request, and the ACK can also wait at the home. The
round of the previous request started before the new request arrived, so it is
not one of the new request's rounds. At most one eviction of a line exists at a
time, because the line's record stays in the victim buffer until its eviction
ends. Requests from different peers that arrive within a few
cycles of each other may reach the sequencer in either order, and the order
they take is free. The requests of one peer reach the sequencers of both
slices in the order they leave the link's request FIFO, because each takes its
stamp in the cycle after it gets its home entry.

Retry and credit grant on die
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CD request is accepted only if the slice of its line has a requester entry
free toward its home, within the per-home floor, shared pool and cap of
``RT_QUOTA_p``, and no retried request for that home and slice is still
waiting. Otherwise the bridge answers RETRY (txn CDid, agent, addr,
``dst_socket`` the home) and records the agent in arrival order for that home
and slice. A home and slice form a class, the same as the requester entry
pools. A slice that is full toward a home therefore never holds back requests
for the other slices of that home.

Whenever the oldest record of home h and slice s waits and the class has an
entry free that is not reserved, the entry is reserved for it and the bridge
sends CREDIT_GRANT: agent, ``dst_socket`` h, and ``txn`` with ``slice`` s and
the other bits zero. This does not wait for an entry to free, so an entry made
available by a raised cap or by the weighted rounds is granted as well. The CD
then resends its retried request for home h and slice s with ``granted`` 1,
and the bridge accepts it. The CD must resend, because a reservation is held
until it is used. Records of one class are granted strictly in arrival order.
A request with ``granted`` 1 and no reservation for its agent, home and slice
is a protocol error.

Each lane has a request pipeline of its own, and a retried request arrives in
the cycle in which the admission check of its lane answers it with RETRY.
Requests of one lane are recorded in the order the lane carried them, and
requests answered in the same cycle are recorded lane 0 first. The order
between requests sent on different lanes is otherwise free. Per cycle the
bridge answers up to one RETRY or routing-error COMP per lane and sends up to
one CREDIT_GRANT per slice, so up to four CREDIT_GRANTs leave the bridge in one
cycle, for one home or several. These share the response lanes with every other
response to the die.

An agent that holds a retried request for a home and slice sends no other
new request for that home and slice until its CREDIT_GRANT arrives. The rule
holds back new requests only: a resend that answers a CREDIT_GRANT, with
``ordered`` 0 or 1, is sent whatever retried requests the agent holds. A
CREDIT_GRANT leaves the bridge in a later cycle than the RETRY it answers, but
the two may travel on different lanes, so an agent that takes a grant before
the RETRY it answers keeps the grant and resends when that RETRY arrives. A
second request sent before the first RETRY arrived can still be retried, so an
agent may hold more than one retried request for a home and slice. The bridge
holds 64 records per class and grants them in arrival order. A requester that
finds them full is counted per agent instead, and so is every later retried
requester of that class until no counted one is left, so a record is never
queued behind a counted requester. Counted requesters are granted after the
records, one grant per turn of an agent, the agents in turn. A request whose
RETRY finds its lane's response queue full (four places) waits at the
admission check, and its lane stalls behind it, until a place frees.

Every retried request is granted within a bound counted in CREDIT_GRANTs of
its class with ``ordered`` 0, the only grants that this paragraph counts. Let k
be the number of retried requests that its agent holds for its home and slice
just after its RETRY, this one included. Then the k-th CREDIT_GRANT to that
agent, home and slice after the RETRY is at the latest the (64 + 64k)-th
CREDIT_GRANT of the class after the RETRY. The bound counts grants rather than
cycles, because each grant waits for an entry of the class.

On the link, a peer's request that finds no home entry for that peer waits in
the link's request FIFO and is not retried. Requester and home entries are
shared among peers as described in the next section.

Partitions and weights
----------------------

Each slice divides its home entries among the requesting peers and its
requester entries among the homes. For each such pool and class p (a peer for
home entries, a home for requester entries), p may always hold up to its floor.
Above the floor it takes entries from the shared pool, which is E (entries per
slice) minus the floors of all classes, and it never holds more than its cap.
``HT_QUOTA_p`` and ``RT_QUOTA_p`` give the floor and cap, the same in both
slices.

A class is asking for a pool while it has a request waiting for an entry of
that pool. For home entries this is a request at the front of link p's request
FIFO whose line belongs to the slice. For requester entries it is a retried
requester of home p and that slice, or, while none waits, a local request for
home p being admitted to the slice.

Above its floor a class takes pool entries in weighted rounds. In each round
class p takes at most w_p entries from the shared pool, where w_p is
``WEIGHT_p`` with 0 counting as 1. A new round begins as soon as every class
that is asking and could take a pool entry (it is below its cap and the pool is
not empty) has taken its w_p in the current round. A class that is not asking
holds nothing back, and entries taken below a floor are neither counted nor
delayed by the rounds. Over a window in which classes with weights w_p all ask
and keep the shared pool busy, class p therefore takes w_p / sum(w) of the
allocations above the floors, to within one round at each end of the window.
The sum runs over the asking classes only.

The other shared resources follow the entries or their links, as the table
shows.

============================ =============================== ======================== =========================== ==================================
Resource                     Floor                           Shared pool              Cap                         Order among peers
============================ =============================== ======================== =========================== ==================================
home entries, per slice      ``HT_QUOTA_p`` floor            E minus all floors       ``HT_QUOTA_p`` cap          weighted rounds
requester entries, per slice ``RT_QUOTA_p`` floor            E minus all floors       ``RT_QUOTA_p`` cap          weighted rounds, by home
line buffers, per slice side two beats per entry of the      none beyond the entries  two beats per entry of the  as the entries
                             floor, held with the entry                               cap
on-die credits toward HNs    none                            all credits the die      one request per home entry  peers within their home-entry
                                                             advertises               and one writeback per       floor first, then weighted round
                                                                                      eviction charged to the     robin at issue
                                                                                      peer
link buffers                 the whole buffer of each link   none                     the whole buffer            none, one peer per link
============================ =============================== ======================== =========================== ==================================

A home entry has at most one request toward the HN at a time, so a peer never
holds more request credits than its cap of home entries and the evictions
charged to it. Requests to the HNs on behalf of different peers are issued in
two groups. A peer that holds no more home entries of the slice than its floor
issues ahead of the peers above their floors, which take the credits it
leaves. Within each group the peers
take turns by weighted round robin, in which peer p may issue up to w_p
requests in a row while the others of its group wait. A request of a peer above
its floor is passed by at most 8 requests of the first group in a row. The
home entries of a slice take turns at the snoop filter in the same two groups
with the same limit, and an entry stays in the group it had when it began to
wait for the filter. A flooding peer therefore fills the shared pool with its
own requests, but the reads of a peer that stays within its floor do not wait
behind them. The link
buffers need no partition, because each link carries one peer's traffic and a
flooding peer fills only its own request FIFO.

An eviction's writeback to the HN is charged to the peer whose allocation
displaced the record, and it is issued as a request of that peer. It takes
that peer's group and weight, and it counts toward the peer's turns in the
weighted round robin like the requests of the peer's home entries. A peer's
writebacks and its entries' requests alternate while both wait. A flooding
peer therefore pays for the evictions its reads cause out of its own share of
the credits, and the writebacks of its victims do not pass the reads of a peer
within its floor. A writeback that the snoop engine offers for issue leaves
within two turns of its peer, so every eviction ends and frees its
victim-buffer record.

Ordered writes and fences
-------------------------

A WR_DEVICE with ``ordered`` 1 is an ordered write, and a FENCE is always
ordered whatever its ``ordered`` bit. Both belong to the ordering source in
``ord_src`` and carry the source's stamp in ``ord_seq``. All requests of one
source come from one agent. A source stamps its ordered writes and fences 0,
1, 2 and so on from reset, in the order it issues them, and wraps from 255 to
0. A source has at most ``ORD_WINDOW`` of them outstanding, counted from
sending the request to receiving its COMP. Sources are
independent, and no order is kept between sources or between ordered and other
requests. An ordered write follows the unordered write flow on die and on the
link, with the additions below. A FENCE goes to no home, and its address is
ignored.

The commit buffer of the requester holds each accepted ordered write and fence
from acceptance until its COMP is returned to the die. It has ``ICB_DEPTH``
slots, shared among homes like the requester entries: each home has a floor of
``ICB_DEPTH/(2*NP)`` slots (rounded down) and a cap of
``ICB_DEPTH - (NP-1)*floor``. A FENCE takes a slot from the shared pool above
the floors.

=============== ======= =========================================================
Constant        Value   Meaning
=============== ======= =========================================================
``ICB_DEPTH``   128     commit-buffer slots per bridge, floor 21 and cap 86 at
                        four sockets
``ORD_WINDOW``  32      ordered writes and fences a source may have outstanding
=============== ======= =========================================================

Acceptance on die
~~~~~~~~~~~~~~~~~

The requester keeps the next expected stamp of each source, 0 after reset. A
request with stamp ``ord_seq`` is at distance ``d = (ord_seq - expected) mod
256`` from it. Only the request at distance 0 can be accepted, so a source's
ordered writes and fences are accepted strictly in stamp order. Accepting it
advances the expected stamp by one. The outcomes are checked in the order of
the table, and the first that applies is taken.

=============================================== ================================================================
Condition                                       Outcome
=============================================== ================================================================
d at or above 32                                COMP ``RESP_ERR`` at once, outside stamp order. Nothing is
                                                recorded, the expected stamp does not move, and ``ROUTE_ERRS``
                                                counts it. This is a protocol error of the die (a repeated or
                                                stale stamp, or more than 32 outstanding).
d from 1 to 31                                  Order retry: RETRY with ``ordered`` 1, recorded by the commit
                                                buffer.
d = 0, ``granted`` 1 with a reservation of a    Accepted.
slot and, for a write, of a requester entry
d = 0, no slot reserved for it and none free    Order retry, recorded. The request waits for a slot. A write
                                                takes a slot within its home's floor, the shared pool and the
                                                home's cap. A FENCE and a write with a routing error take one
                                                from the shared pool.
d = 0, FENCE                                    Accepted.
d = 0, write with a routing error               Accepted and ended in stamp order with COMP ``RESP_ERR``.
                                                ``ROUTE_ERRS`` counts it. Nothing goes to a home.
d = 0, write to a home other than the one of    Order retry, recorded. The write waits until those writes have
the source's writes still outstanding           completed, that is until their COMPs have reached the requester.
d = 0, write while the source's previous write  The write is held at admission until 16 cycles after the previous
is pending                                      write was accepted. If that write is still pending, the write
                                                gets an order retry and is recorded.
d = 0, write with no requester entry under the  Entry retry: a slot is reserved for the write (or the one its
rules of retry and credit grant on die          order grant reserved is kept), and the bridge answers RETRY with
                                                ``ordered`` 0 and records it with the other retried requests of
                                                its class (its home and the slice of its line), in arrival order.
d = 0, otherwise                                Accepted.
=============================================== ================================================================

The COMP of a stamp 32 or more ahead is on ``die_rsp_valid_o`` at most 32
cycles after its request was on ``die_req_valid_i``, not counting cycles in
which the bridge holds no response credit on some lane.

Only a write can get an entry retry, and only then does an ordered request
join the retried requests of a class. Such a write is recorded with its class
like any other retried request, or counted per agent when the 64 records of
the class are full, so a full record queue never keeps it at admission. A
FENCE, a write with a routing error and a request at distance 32 or more have
no class.

The previous write of a source is the last write it had accepted toward a
home; a FENCE and a write ended by the routing check are not previous writes.
That write is pending until it has entered the link or no write of the source
is outstanding, whichever comes first. A write enters the link in the cycle
the flit that carries it is transferred (``link_tx_valid_o`` and
``link_tx_ready_i``). A write that never enters a link, because its home is
fenced first, thus stops being pending when it and the earlier writes of its
source have completed, so the later stamps of its source are not held without
end.

Acceptance and the end of pending are not seen at the ports. A write that
reaches the bridge while its predecessor is pending may therefore be held and
accepted or get an order retry, and either outcome is correct. It is never
accepted before the flit of its predecessor has been transferred, unless no
write of its source is outstanding, and it never holds its lane longer than
16 cycles, not counting cycles in which its lane's response queue is full.

A RETRY carries the request's ``ord_src`` and ``ord_seq`` in either case.
Its ``dst_socket`` is the write's home, or the own socket for a FENCE or a
write with a routing error, and such a RETRY counts in no ``RETRIES_p``.
After an entry retry the CD resends the write on an ordinary CREDIT_GRANT, and
the reserved slot makes sure it is accepted. While the write at the expected
stamp is retried, every later write and fence of its source is at distance 1
or more and gets an order retry, so later writes never hold the slots or
entries that an earlier one needs. A write held behind its source's previous
write keeps its lane for at most the 16 cycles of the table, so requests behind
it on the lane never wait for a home whose link is out of request credits.

A write that got an order retry is resent only after a CREDIT_GRANT with
``ordered`` 1, ``ord_src`` and ``ord_seq`` that names it. The grant carries the
CD's agent, ``dst_socket`` the write's home and ``txn`` with ``slice`` the
slice of the write's line and the other bits zero. For a FENCE or a write with
a routing error, ``dst_socket`` is the own socket and ``txn`` is zero. The
form follows the request as it was recorded, so a write recorded before its
home was fenced is granted with that home and slice.
The commit buffer sends it once the recorded request is at distance 0 and

* a slot can be reserved for it, and
* for a write, no write of its source to another home is outstanding, and
  the source's previous write is not pending.

The slot is then reserved. For a write the grant also reserves a requester
entry of its class, its home and the slice of its line, when a new request of
that class would be given one in that cycle, that is when the class has an
entry free under the rules of retry and credit grant on die and no retried
request of the class waits. The resend with ``granted`` 1 is then accepted.
Otherwise the grant reserves the slot only, and the resend is checked like a
new write at distance 0 that already holds a slot: it fails the routing check
if its home has been fenced meanwhile, is accepted if an entry is free for it,
and is otherwise given an entry retry that keeps the slot, so the write joins
the retried requests of its class in arrival order and is counted in their
grant bound. Such a resend is not a protocol error although it carries
``granted`` 1, and it never takes an entry reserved by a CREDIT_GRANT with
``ordered`` 0 for its agent, home and slice, which stays with the request it
was granted to. An order grant thus never takes an entry ahead of a retried
request of its class, and a write is never kept waiting for the records of its
class to empty.
When an accepted request advances the expected stamp to a recorded one, its
grant goes out in the next cycles if these hold, without waiting for another
event.

The order retry and the order grant are how a write waits for its turn. The CD
keeps every write it has sent until its COMP. After any RETRY of an ordered
write or FENCE it sends no later one of that source until the retried one has
been resent. A source that skips a stamp is not detected. Its later
requests get order retries and wait, and containment is meant to end them.

Order on the link and at the home
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The requester numbers the accepted ordered writes of each source and home 0,
1, 2 and so on from reset, wrapping from 255 to 0, and sends the number in
``ord_seq`` of the request on the link. ``ord_src`` is passed unchanged. A
FENCE and a write ended with a routing error take no number. The writes of one
source to one home enter the link in number order without waiting for
completions, because a write is accepted only after the previous one has
entered the link (or has completed). Because a write to another home waits for completion, the writes
of one source are outstanding at one home at a time.

The home keeps the next expected number of each peer and source, 0 after
reset. It sends WR_GO and takes the write data of an ordered write as for an
unordered one, but sends its WR_DEVICE to the HN (step 4 of the unordered
write, with ``ordered`` 0) only when its number is the expected one, which then
advances by one.
The writes of one source are thus released to the HN in number order. Reads,
unordered writes, other sources' writes and other peers' writes pass them.
Each write's predecessor reached the home earlier on the same link and already
holds a home entry, so the wait never depends on a later request. Since a
source has fewer than 256 writes outstanding, a number is reused only after
the write that last carried it was released.

Completions
~~~~~~~~~~~

The WR_GO and COMP that the requester returns for an ordered write, and the
COMP of a FENCE, carry ``ordered`` 1, ``ord_src``, ``ord_seq`` (the stamp) and
the CD's ``txn`` and agent. The COMP leaves from a commit-buffer slot after the
requester entry has freed, so its ``rtxn`` names the slot (unit ``UNIT_RT``,
slice 0, index the slot). A FENCE holds a slot like a write, and its COMP
names it the same way. The ``rtxn`` is 0 for a request ended by the routing
check or by its stamp. The COMP of an ordered write or FENCE is returned
only after the COMPs of every earlier stamp of its source, so completions reach
the source in stamp order. A write's COMP is held in its slot until then, and
the slot frees when the COMP leaves. A FENCE is complete once every earlier
ordered write of its source has completed. It holds nothing else, and requests
that are not ordered writes of its source pass it. At most one held COMP is
returned per cycle.

Error outcomes:

* An error COMP from the HN for an ordered write ends it with ``RESP_ERR`` as
  for an unordered write, and the COMP to the CD keeps its place in stamp
  order. Later writes of the source are not affected.
* A FENCE returns ``RESP_ERR`` when an ordered write of its source between the
  previous FENCE and it ended with ``RESP_ERR``, else ``RESP_OK``.
* A write with a routing error and a stamp that is too far off are covered by
  the acceptance table.
* A full commit buffer gives order retries, so it only delays the source.

Errors and poison
-----------------

An error ends a request with COMP ``RESP_ERR`` and no data. A read so ended is
not acknowledged. A write ended before its WR_GO reached the die gets no WR_GO
and its data is never sent. A write that has had its WR_GO on die gets its
COMP only after the CD's beats have been taken. A
writeback so ended loses its data. An error COMP from the HN ends the home
entry the same way and is passed on to R, with no snoop and no record change.

Poison is a beat's ``poison`` bit. It travels with the data through all
forwards and buffers and is never cleared by the bridge. Poisoned beats carry
zero data when the bridge makes them. The bridge makes poisoned data only for
an on-die snoop that finds no record before recovery-done, for lines a fenced
peer owned (see "Poison" under "Containment"), for read beats a fenced home
did not deliver, and for a snooped line that holds beats of a peer whose
answer did not announce them (see "Protocol errors").

Reset
-----

``rst_status_o`` is high while ``rst_ni`` is low and afterwards until the
snoop-filter sweep ends. The sweep writes all sets of all banks to invalid,
one set per bank per cycle, so it takes about S cycles (2048 at the default
size). While ``rst_status_o`` is high the bridge returns no credit, drives no
valid on the die or link, ignores inputs on the die lanes and links, and holds
``pready_o`` low. An APB access in progress is stretched until the sweep ends
and then completes. ``socket_id_i`` is sampled during reset.

When ``rst_status_o`` rises, the die agents end everything they had
outstanding at the bridge with an error, and the credit counts of all lanes on
both sides return to 0. When it falls, the bridge advertises its on-die
credits on all lanes and channels and, once ``link_up_i`` is high, its link
credits. The die likewise advertises its full credits again to the bridge.
The first message after reset is therefore the first one the bridge's
credits allow, and it is served with an empty snoop filter. The registers hold
their reset values.

A reset of this bridge while the rest of the system runs makes each peer see
link-down on its link to this bridge. The HN keeps listing the bridge as a
holder of lines that peers held, and its snoops of those lines are answered with
poison until software sets ``CTRL.recovery_done``. Peers fence this bridge
(see "Reset of one bridge" under "Containment").

Same-address and same-resource outcomes
---------------------------------------

Each case names what the bridge guarantees. "Order free" means either order is
correct and a test must accept both.

============================================ ==============================================================================================
Case                                         Outcome
============================================ ==============================================================================================
Two peers request one line at H              The sequencer serializes them in the order they reach it, which is free. The second is
                                             served after the first entry frees (after the first ACK) and sees the first result,
                                             so it snoops the first requester when its request needs it.
Two local requests to one line at R          The second parks in R until the first entry frees. Each socket has at most one request per
                                             line on the link.
HN snoop meets a read before its HN grant    The snoop does not wait. It is answered from the record as it stands. The HN orders the
                                             read after the snoop, so the read reads the record after the snoop has written it.
HN snoop meets a read after its HN grant     The snoop waits until the read's entry frees (after R's ACK) and then snoops the record
                                             written by the read, which includes R.
HN snoop meets a peer WB_DIRTY at H          When the writeback owns the line and its peer is the record's owner, the snoop waits for its
                                             beats if they are not in yet and takes that peer's answer from the writeback's buffer.
                                             Other present peers are snooped as usual. The writeback is then either dropped at H or reaches the HN stale (order
                                             free). A parked writeback is ignored, and R answers from its own writeback entry.
HN snoop meets a peer WB_CLEAN at H          Order free. Either way the record ends without R.
HN snoop meets an eviction owning the line   The eviction owns the line from the cycle in which it goes on to its filter LOOKUP
                                             (see "Snoops from the home node"). The snoop waits only for the eviction's SNP_INV
                                             answers, is answered from the eviction's buffer with the bridge left I, and the
                                             eviction's writeback reaches the HN stale.
Peer snoop meets a CD writeback at R         R answers with the writeback's data, dirty, with the CD's new state (I). The writeback
                                             reaches H, where R is no longer owner, and its data is dropped.
Peer read and a peer writeback at H          Order free. If the writeback goes first, its data reaches the HN and the read gets it from
                                             the HN. If the read goes first, the writer's R answers from its writeback buffer, the
                                             reader gets the dirty data, and the writeback's data is dropped at H.
Eviction crosses a peer writeback            Order free. If the writeback owns the line first, it writes the line to the HN and clears R
                                             from the record, and the eviction then invalidates the remaining peers and sends its own
                                             writeback (WB_CLEAN if no dirty data is left). If the eviction goes first, R answers its SNP_INV from the writeback
                                             buffer, the eviction writes the data to the HN, and the writeback then finds no record and
                                             is dropped.
Every socket requests one line at once       Local requests at H go to the HN directly and are ordered there. Peer requests are granted
                                             the line oldest stamp first, each within NUM_SOCKETS rounds (see "Line order and
                                             rounds"). The order among peers is free, and the final holders follow the order taken.
Request channel out of credits               Responses, snoop answers and beats still drain on their own channels and VCs, and in the
                                             header slots of data flits. Only the requests wait.
Retries competing for a requester entry      Retried requesters of one home and slice are granted in arrival order while they fit
                                             the 64 records, and in turn past them, each within the bound of "Retry and credit
                                             grant on die". A resend on a grant that reserved an entry is always accepted.
Peer requests competing for home entries     Each peer has its floor. Above it the shared pool goes by weighted rounds up to the
                                             peer's cap, so peers that keep the pool busy share it as w_p / sum(w) (see "Partitions
                                             and weights"). A peer's own requests are taken in link order.
Local requests for requester entries         Each home has its floor. Above it the shared pool goes by weighted rounds of the homes'
                                             weights up to the home's cap. A request that finds no entry is retried.
A flooding peer on the link toward it        Beats and responses for the flooder alternate with this socket's own by weight (see
                                             "Packing and priority"), and this socket's requests ride in header slots beside the
                                             flooder's beats.
CLEAN_UNIQUE after R lost its copy           H finds R no longer present and answers GRANT with data, as for RD_UNIQUE.
Snoop at R meets a local read                The snoop does not wait for the read and is answered from the CD's state.
Ordered write meets other requests to its    The sequencer orders them as for an unordered write. Stamp order binds only the
line                                         writes and fences of one source, and the order between sources is free.
HN snoop meets a parked eviction             This also holds for an eviction that owns the line in the sequencer but has not gone on to
                                             its filter LOOKUP, as while it waits for a late COMP of its victim-buffer slot. Order free.
                                             If the snoop goes first, it writes the record in the victim buffer, where it stays for the
                                             eviction (see "Snoops from the home node"), and the eviction later snoops the peers that the
                                             record then lists. Otherwise it is handled as an eviction that owns the line.
============================================ ==============================================================================================

Containment
-----------

Containment fences a peer that has gone silent, lost its link or sent a bad
flit, so that the other sockets run on. Once a peer is fenced, every
transaction that does not involve it completes as usual, and every one that
waits on it ends at once. Fencing is per peer and is seen in the ``FENCE``
register. A fenced peer stays fenced until the system is reset.

Timed waits
~~~~~~~~~~~

A transaction is timed only while it waits on one party outside the bridge.
Each wait has its own timer, which starts when the wait starts and stops when
it ends. A transaction parked in the sequencer, waiting for an entry, for a
credit of the die or for the local caching agents is not timed, and a
transaction that waits twice is timed afresh for the second wait.

============================================= =========== ======= ==================================================
Wait                                          Party       Limit   On expiry
============================================= =========== ======= ==================================================
a snooped peer's SNP_RESP and its beats, for  each peer   S       every snooped peer that has not answered in full
a home entry, an eviction or an on-die snoop  snooped                   is fenced
a peer's ACK after its GRANT or after the     the peer    S       the peer is fenced
COMP of a CLEAN_UNIQUE
a peer's write data after its WR_GO           the peer    S       the peer is fenced
the HN's answer to a request or writeback of  the HN      H       the transaction ends with an error, see below
a home entry or an eviction (GRANT, WR_GO,
COMP)
the home's answer to a requester entry        the home    R       the home peer is fenced
(GRANT and both beats, COMP, WR_GO, and the
COMP of a write)
============================================= =========== ======= ==================================================

A snoop wait starts when the snoop is handed to the packer and ends when the
answer and any beats it announces are in. An ACK wait starts when beat 0
with the GRANT, or the COMP of a CLEAN_UNIQUE, is handed to the packer, and a
write-data wait starts when the WR_GO is. An HN wait starts when the
request or writeback leaves on die. A requester entry's wait starts when its
request is handed to the packer and restarts when a WR_GO arrives, so a write
is timed once up to its WR_GO and once up to its COMP. Handing to the packer
happens a few cycles before the flit can leave, and a message that waits for
a link credit is timed while it waits.

A timed-out HN wait ends its transaction. A home entry answers its peer with
COMP ``RESP_ERR`` and its round ends. An eviction ends and its victim-buffer
record is freed. The entry stays allocated until the HN answers, and a late
answer is completed on die (a GRANT is acknowledged, a WR_GO is followed by
the beats) and otherwise discarded.

Time base
~~~~~~~~~

A free-running tick comes every 1024 cycles from the end of the sweep. Each
limit L (S, H or R, in ticks as programmed) is counted in M steps of E ticks,
and a step boundary of that limit comes every E ticks.

============= ============================ ===============================
Limit         Steps M                      Step E in ticks
============= ============================ ===============================
S, H          ``min(L, 8)``                ``floor(L/M)``
R             9                            ``ceil(R/8)``
============= ============================ ===============================

A wait expires at the M-th step boundary after it started. The first boundary
comes between 1 and ``1024*E`` cycles after the start, so a wait expires
after more than ``1024*(M-1)*E`` cycles and at most ``1024*M*E`` cycles. An
expiry takes effect within 64 cycles. With these steps a snoop or HN wait
never runs past its limit, and a wait on a remote home never expires before R
ticks. At the reset values a snoop wait expires after 14 to 16 ticks, an HN
wait after 56 to 64 ticks and a remote-home wait after 1024 to 1152 ticks.
Because the remote-home limit exceeds the home side's worst case (see
"Timeout limits"), a requester never fences a healthy home that is itself
waiting on a silent peer.

A limit written while waits are running applies to them from the cycle after
the write, with the M and E of the new limit. The step in progress ends at the
first tick at which it has lasted E ticks, or at the next tick if it has
already lasted longer. A running wait keeps the boundaries it has seen, so one
that has seen M or more expires at once. A wait running at the write thus
expires at most ``1024*M*E`` cycles after the write.

Causes and records
~~~~~~~~~~~~~~~~~~

A peer is fenced for any of the causes below. It is fenced in the cycle after
its cause at the latest, and ``FENCE`` reads the new value from the cycle
after that.

================================================== ================ ============================
Cause                                              Log code         Counters
================================================== ================ ============================
a timed-out wait on peer p                         4 TIMEOUT        TIMEOUTS_p, FENCES_p
``link_up_i[p]`` falls after it has been high      5 LINK_DOWN      FENCES_p
since the end of the sweep
a protocol error in the traffic of link p          2 PROTOCOL       FENCES_p
a write of 1 to ``FENCE`` bit p                    6 FENCE          FENCES_p
a SNP_RESP from link p whose ``state`` its snoop   8 SNP_STATE      FENCES_p
does not allow
================================================== ================ ============================

A peer is fenced once, and FENCES_p counts 1. Of several causes for one peer
in one cycle only one is taken, in the order 2, 8, 4, 5, 6. That cause is the
peer's only error of the cycle. It alone counts in ERROR_COUNT, sets its
IRQ_STATUS bit and is offered to the log, and TIMEOUTS_p counts 1 only when it
is a timeout. The peer is fenced from the next cycle on, and causes that arrive
for it from then are neither logged nor counted and set no IRQ_STATUS bit. A timed-out HN wait
fences nobody. It is logged with code 4 and peer 3, and no counter counts it.
The logged fields are listed under "Error log and interrupts". A link that has
not yet come up after reset is not fenced for being down, and its requests
are ended by the remote-home timer.

Protocol errors
~~~~~~~~~~~~~~~

The traffic of link p has a protocol error when it fails one of the checks
below. The unpacker checks a flit in the cycle after the flit is at the port,
and that check is the cause. A response or beat that names an entry is also
checked against that entry when its slice takes it. For a response this is its
cycle at the head of the response buffer, and for a beat every cycle in which
it waits at the head of the data staging FIFO. The entry lookup takes one
cycle, so the peer is fenced two cycles after the slice takes or is offered the
message.

=========== =================================================================== ============
Class       The traffic fails the check when                                    Checked by
=========== =================================================================== ============
opcode      a valid slot holds an opcode outside the opcode table, or a          unpacker
            ``src_socket`` or ``dst_socket`` at or above NUM_SOCKETS
class       a valid slot holds RETRY, CREDIT_GRANT or FENCE, which never         unpacker
            travel on a link
class       a response names a unit that does not take it from a link.          unpacker
            COMP and WR_GO must name ``UNIT_RT``, ACK ``UNIT_HT`` and
            SNP_RESP ``UNIT_SNP``
class       a valid slot holds a GRANT, with ``data_follows`` 0 or 1, whatever  unpacker
            entry it names
class       a beat names ``UNIT_RTS``, or a data flit has ``body_valid`` set     unpacker
class       a data flit's ``grant.valid`` is 1 for a beat other than beat 0 of   unpacker
            read data (``beat`` 0, ``tag.txn`` naming ``UNIT_RT``), or 0 for
            such a beat
credit      a flit carries more messages of one VC, or more beats, than the     unpacker
            peer holds credits for. A credit counts as the peer's from the
            cycle in which the packer puts it into a flit
credit      a flit header returns credits that, added to this bridge's count of   packer
            a VC at the start of the cycle in which the flit is in the input
            register, exceed the value in "Link credits". Messages sent in that
            cycle are not subtracted, because no return can be for them
idle entry  a response or beat names no entry that waits for it from peer p     tracker
            (table below)
idle entry  beat 0 of a read carries a GRANT tag with a ``resp`` or ``state``    tracker
            that the table under "Flit format" does not allow for the read
            the beat names
idle entry  a COMP carries a ``resp`` of 2 or 3, or a COMP ``RESP_OK`` for a    tracker
            CLEAN_UNIQUE carries a ``state`` other than E or M
snoop state a SNP_RESP that a waiting gather slot or snoop-engine entry takes      snoop engine
            carries a ``state`` that its snoop does not allow (table below)
=========== =================================================================== ============

The following entries wait for a message from peer p. An index at or above
the unit's number of entries names no entry.

===================== ============================================================================
Message               Waiting entry
===================== ============================================================================
COMP                  A requester entry whose request went to home p and that has had no COMP.
                      A read must also have had no GRANT and no beat, and a write (WR_DEVICE,
                      WB_DIRTY) must have had its WR_GO. A read other than a CLEAN_UNIQUE
                      takes only a COMP with ``RESP_ERR``, and a CLEAN_UNIQUE takes a COMP
                      with ``RESP_OK`` only when its state is E or M.
WR_GO                 A requester entry of a write whose request went to home p and that has
                      had no WR_GO.
read beat 0           A requester entry of a read (RD_SHARED, RD_UNIQUE, CLEAN_UNIQUE,
                      RD_DEVICE) whose request went to home p and that has had no GRANT, no
                      COMP and no beat 0. Beat 0 carries the read's GRANT.
read beat 1           A requester entry of a read whose request went to home p and that has had
                      no beat 1 and no COMP.
ACK                   A home entry of peer p that waits for the ACK of its GRANT or COMP.
write beat            A home entry of peer p that waits for the data of its WR_GO.
SNP_RESP              A gather slot or snoop-engine entry that snooped p and has no answer from
                      p yet.
snoop beat            A gather slot or snoop-engine entry that snooped p and either has no
                      answer from p yet and fewer than two beats of p, or had an answer from
                      p that announced data.
===================== ============================================================================

A message or beat is taken only by the entry kinds listed for it, so a GRANT
never names a write or WB_CLEAN, a WR_GO never names a read or WB_CLEAN, and a
WB_CLEAN waits for its COMP alone. A requester entry takes each beat number
once, and a repeated beat names no waiting entry.

A COMP and a beat (beat 0 with its GRANT, or beat 1) that name the same
entry in one cycle are both checked against the entry as it was before that
cycle, and the beat is then reported as naming an idle entry.

When a flit fails a check of the unpacker, its messages and its beat are
dropped and return no credit, and the credits in its header are still counted.
A header that fails the packer's check is not counted for the VC it would
overflow, and the rest of the flit is taken. A response for an idle entry is
dropped without effect on any entry, and the fence comes before its credit
can be returned. A beat for an idle entry is not written and stays at the
head of the data staging FIFO until the fence drops it. A healthy peer never
fails these checks, at any load.

A GRANT message is refused in this way in any slot of any flit, so it never
reaches the requester tracker and answers no entry. It is counted and logged
like any other protocol error, with code 2. It changes no entry, whatever
entry it names. The requester entries whose requests went to the fenced home
then end as "Effects of a fence" describes, and every other entry goes on. The
die never receives a GRANT without data.

A COMP that would end a read without data is refused by the idle-entry
check in the same way. This is a COMP with ``RESP_OK`` for a read other than
a CLEAN_UNIQUE, or any COMP for a read that has taken a beat. The COMP is
dropped, the peer is fenced and logged with code 2, and the read ends as a
requester entry of the fenced home, so a read without its GRANT ends with COMP
``RESP_ERR`` on die. A healthy home sends COMP ``RESP_OK`` to a read only for
a CLEAN_UNIQUE whose requester is still present, and never sends a COMP after
a beat.

A COMP ``RESP_OK`` whose state the CLEAN_UNIQUE it names can never be given
(S, O, I or 5 to 7), and a COMP with a ``resp`` of 2 or 3 for any entry, are
refused by the idle-entry check in the same way. The peer is fenced and logged
with code 2, and the die receives COMP ``RESP_ERR`` for the request and never
the refused ``resp`` or ``state``. The COMP ``RESP_OK`` of a write or WB_CLEAN
is taken whatever its ``state``.

A beat 0 whose GRANT tag fails its check is refused as a beat for an idle
entry. The beat is not written and its GRANT is not taken, and it stays at the
head of the data staging FIFO until the fence drops it. The peer is fenced and
logged with code 2, and the read ends as a requester entry of the fenced home
that has had no GRANT. The die receives COMP ``RESP_ERR`` for the read and
never the tag's ``resp`` or ``state``, even when beat 1 came first. The
requester entries whose requests went to the fenced home then end as "Effects
of a fence" describes, and every other entry goes on.

The whole check of a GRANT tag, including ``resp`` and the ``state`` values 5
to 7 that need no entry, is made by the requester tracker and not by the
unpacker. The unpacker passes the refused beat's flit, so its header messages
are taken as usual until the fence, which follows two cycles after the slice is
offered the beat, as for any beat.

The ``state`` of a SNP_RESP from peer p is checked against the snoop that the
waiting gather slot or snoop-engine entry sent to p. The allowed states follow
the table under "Coherence states and snoops". A snoop of the HN that is
SNP_INV goes to the peers as SNP_UNIQUE, and an eviction's snoop goes to them
as SNP_INV.

=============== =============================
Snoop sent      States its SNP_RESP can carry
=============== =============================
``SNP_SHARED``  O, S, I
``SNP_UNIQUE``  I
``SNP_INV``     I
=============== =============================

A SNP_RESP with any other state (E, M or 5 to 7 after any snoop, O or S after
SNP_UNIQUE or SNP_INV) is refused like a response for an idle entry. It is
dropped without effect on the slot, and the peer is fenced two cycles after
the snoop engine is offered the answer. The peer is logged with code 8
SNP_STATE, or with code 2 when another protocol error of the same peer occurs
in the same cycle. The answer is checked when it reaches the head of the
response buffer, and this specification does not time that. When the unpacker
finds a protocol error of p in a later flit, either check may fire first, so
the log may hold code 2 or code 8 for p. Exactly one of them counts, and p is
fenced once. The slot then treats p as a fenced peer that has not
answered, as "Effects of a fence" describes, so neither the snoop-filter
record nor a grant takes the refused state. Beats that p sends for the slot
before the fence are taken as for a peer that has not answered yet. A
SNP_RESP that names no waiting slot fails the idle-entry check with code 2,
whatever its state.

Beats of a snoop may arrive before their SNP_RESP, and are then written into
the slot's line before the answer is checked. They count toward the slot only
once an accepted SNP_RESP of the same peer announces data. If the slot ends
with beats written from a peer that has no such answer (a peer whose answer
was refused, a peer fenced before it answered, or a peer whose accepted answer
announced no data), the line is taken as poisoned. Every beat read from it for
the requester, the HN or the writeback is then sent with ``poison`` set and
zero data, and the grant or answer state follows the usual tables. A peer that
has sent two beats for a slot without an accepted answer announcing data has
a third beat refused as one for an idle entry.

The checks do not cover the ``resp`` of messages other than COMP, nor the
``data_follows`` and ``dirty`` of a SNP_RESP.

Effects of a fence
~~~~~~~~~~~~~~~~~~

When peer p is fenced, its link is shut and its waits end. The effects below
are seen from the cycle after the fence.

========================================= ==============================================================================
Traffic                                   After peer p is fenced
========================================= ==============================================================================
link p out                                No flit is sent. ``link_tx_valid_o[p]`` stays low, credits of link p are no
                                          longer counted, and messages and beats queued for p are dropped. FLITS_p and
                                          DATA_FLITS_p stop.
link p in                                 Flits are ignored without protocol checks. Messages and beats of p received
                                          before the fence and not yet taken by a slice are dropped.
new local request homed at p              It fails the routing check, as if its home were invalid: COMP ``RESP_ERR``,
                                          ROUTE_ERRS and code 1. A resend that holds an entry reservation is accepted and
                                          ends as a requester entry not yet answered.
requester entry for home p, not yet       A read or WB_CLEAN ends with COMP ``RESP_ERR``. A write first gets its WR_GO
answered                                  and the CD's beats on die as usual and then ends with COMP ``RESP_ERR``, and
                                          its data is dropped. This holds also for a write whose WR_GO was sent before
                                          the fence: its COMP waits until both beats of the CD have been taken, so no
                                          beat arrives for an entry that has ended.
requester entry for home p, answered      It completes on die as usual. A read whose GRANT arrived without both beats
                                          gets the missing beats poisoned with zero data. The CD's ACK is taken and not
                                          passed on.
retried requesters of home p              They are granted as entries free, and each resend ends with COMP ``RESP_ERR``.
snoop from p in progress                  The snoop to the CD still runs, and the answer is dropped.
request of p not yet in a home entry      Dropped.
home entry serving p                      Its messages to p are dropped. A wait on p's ACK ends as if the ACK had come.
                                          A wait on p's write data ends the write: nothing goes to the HN and the record
                                          is not changed. An ordered write of p that has not yet gone to the HN ends the
                                          same way, with or without its data, so no write of p waits for a number that
                                          will not come. Whatever the entry has already started with the HN is completed
                                          on die as usual.
snoop answer awaited from p               Taken as SNP_RESP state I without data, or as state I with dirty poisoned
                                          data when the record names p as owner. An owner's answer that is incomplete
                                          at the fence, because its SNP_RESP or one of the beats it announced is
                                          missing, is taken the same way, and beats it sent before the fence are
                                          replaced by the two poisoned beats.
later transaction at the home             p is never snooped and its presence bit counts as clear. A record written
                                          after p's hold has ended does not list p, except a record that still names p
                                          as owner, which keeps p until the line is poisoned. Such a record is answered
                                          for p with dirty poisoned data.
========================================= ==============================================================================

A read counts as answered once it has taken its GRANT (with beat 0) or a COMP,
and a write or WB_CLEAN once it has taken its COMP. Beat 1 alone does not
answer a read. A read that holds only beat 1 at the fence ends with COMP
``RESP_ERR``, and its beat 1 is dropped from the line buffer and never reaches
the die.

The fence also raises its IRQ_STATUS bit and with it ``irq_o`` when enabled.
No transaction hangs on p: the error COMPs and poisoned beats leave on die as
the die's credits allow, in an order the trackers choose.

Poison
~~~~~~

The snoop filter cannot tell a dirty owner from a clean exclusive one, so a
line whose record names a fenced peer as owner is taken as dirty and lost.
The first transaction at the home that needs p's answer for such a line (a
peer read, an eviction, an on-die snoop, or a snoop in flight to p at the
fence) gets two poisoned beats with zero data in its place, as a dirty answer
of state I. The grant, the writeback to the HN or the SNP_RESP to the HN then
follows the usual tables, so the poison reaches the requester or memory. Each
such line counts once in POISONED_p and is logged with code 7. The record is
then written without p, so the line is poisoned once.

Lines held by a fenced socket
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The caching agents of a fenced socket may still hold lines homed at this
bridge, and the caching agents of this socket may hold lines homed at a fenced
peer. The bridge cannot reach either set, because the on-die protocol has no
message that names an address range. Software of each socket invalidates, on
the fence interrupt, every local copy of lines homed at a fenced peer.

To give that software time, the home holds back lines that a fenced peer p may
hold. The hold of p starts at the fence and ends at the Q-th tick after it,
with ``Q = R - (F + T + 4*(S + 2*H)) - 1`` taken from the registers at the
fence (Q is 379 at the reset values).

A transaction arrives at the home when the home first sees it: a peer
request when its flit is received from the link, an eviction when it is
created, and an on-die snoop when the bridge takes it from its lane. The peers
held at that moment are the transaction's hold set. A peer request keeps the
set it was received with while it waits in the link's request FIFO for a home
entry. An eviction is the exception. Its hold set is the held peers that its
victim lists if the victim takes a place of the held share (see below), and
empty otherwise.

A hold set never grows after arrival. A transaction of a line loses from its
set every peer that is missing from the set of a transaction of the same line
that may wait for it:

* When a home entry is allocated or an eviction is created, it narrows the
  sets of the on-die snoops of its line and of the home entries and evictions
  of its line that are ahead of it in the sequencer.
* When an on-die snoop arrives, its set is narrowed by every eviction of its
  line and every home entry of its line that is allocated then, except an
  entry that the snoop waits for (a read past its HN grant or a WB_CLEAN past
  its lookup).

After its snoop-filter lookup and before its first snoop or answer, a
transaction waits while the record it read lists as present a peer of its
hold set that is still held. An on-die snoop that is answered from the buffer
of an eviction of its line, without a lookup, waits in the same way while the
record that the eviction read lists such a peer.

A peer fenced after a transaction has arrived therefore never holds it, also
when the transaction is already held for another peer, and every wait for a
hold ends within Q ticks of the arrival of the transaction that it delays. A
peer request at the home thus waits at most ``F + T + 4*(S + 2*H)`` ticks for
the work of the home (see "Timeout limits") and at most Q ticks for holds,
also when it is parked behind held transactions, waits in the link's request
FIFO behind held requests of its peer or waits for a held on-die snoop, and
the sum is below R. No requester times out on a held line.

A fence seen at both ends at once, as on link-down, gives the fenced socket's
software Q ticks for every line whose transactions arrive at the home after
the fence. A transaction that had already arrived at the fence goes on
without waiting for that fence, whether or not it is held for an earlier one,
so a second peer fenced during another peer's hold gets less than Q ticks for
the lines of transactions that were already at the home. A fence seen at one
end only (a timeout or a protocol error) reaches the other socket later,
through its own timers or link-down, and lines it reads in between may be
stale.

The HN orders a request behind a snoop it has sent for the same line, and a
hold outlasts the HN limit. A home entry for a line whose on-die snoop is held
(or is still at its snoop-filter lookup) therefore keeps its request to the HN
back until that snoop goes on. This wait is not timed. An entry whose request
is already at the HN is not timed on the HN while the snoop is held, and its
HN wait is timed afresh once the snoop goes on. An eviction whose writeback is
at the HN (waiting for WR_GO or for COMP) is likewise not timed on the HN while
an on-die snoop of its line is held or at its lookup, and its HN wait is timed
afresh once the snoop goes on.

Held work takes no resource that other traffic needs. A held peer request
waits in its home entry, which counts against its own peer's quota, and later
requests of that peer wait in the link's request FIFO with the hold sets they
were received with. An on-die
snoop that waits for a hold, its own or that of a transaction of its line that
it must wait for, leaves its snoop-engine entry for a queue of 16 per slice,
so the slice goes on taking HN snoops of other lines. When the hold ends, the
snoop takes an engine entry again ahead of new HN snoops and reads the record
afresh. While a peer is held, an allocation in a full set displaces a record
that lists a held peer only if every record of the set in an unpinned way lists
one (see "Snoop filter and evictions").

The queue and the victim buffer limit the work that a slice holds:

* An on-die snoop that would be set aside while all 16 places of its slice's
  queue are taken is not held. Its hold set is cleared, and so is the hold
  set of every held transaction of its line that it waits for.
* An eviction whose record lists a held peer when it is created takes one of
  the ``SF_VB_HELD`` places of its slice and keeps it until its victim-buffer
  record is freed. An eviction created while every place is taken gets an
  empty hold set. An eviction with an empty set is never held, and by the
  narrowing above no transaction that it waits for is held either, so the
  records outside the share are left to victims that are not held.

A transaction whose hold set is cleared or left empty in this way goes on as
it would after every hold had ended. A fenced peer is not snooped, and a line
whose record names a fenced peer as owner is poisoned. The fenced socket's
software then gets less than Q ticks for these lines.

Reset of one bridge
~~~~~~~~~~~~~~~~~~~

A bridge reset while the rest of the system runs drops ``link_up_i`` at each
peer, and every peer fences it with LINK_DOWN. The rules of "Reset" apply to
the reset bridge itself. When it returns, its links come up again, but its
peers keep it fenced, return it no credits and ignore its flits. Its requests
to them therefore wait until its remote-home timers fence those peers in turn.
Only a reset of the whole system re-admits it.

Registers
---------

The registers are reached through APB4 with 32-bit data and 12-bit byte
addresses. Once the bridge is ready, each access has one wait state, so
``pready`` rises in the second cycle of the access phase. An access to an
unmapped address, a write to a read-only register or a refused write gives
``pslverr`` and changes nothing. A write takes the bytes whose ``pstrb`` bit is
set, and the checks apply to the merged value. In a write-one-to-clear (W1C)
field, a bit is cleared only when its byte strobe is set and the written bit is
1. In a write-one-to-set (W1S) field, a bit is set the same way and is never
cleared by a write. Reads have no side effects. ``pprot`` is ignored. p runs
over peers 0 to NP-1, and an offset for a peer at or above NP is unmapped.
Fields not listed read as 0 and ignore writes.

===================== ===================== ====== ===================================================================================
Offset                Name                  Access Fields
===================== ===================== ====== ===================================================================================
0x000                 ID                    RO     ``0x0ACB0001``
0x004                 CONFIG                RO     [2:0] NUM_SOCKETS, [5:4] socket id, [13:8] HT_DEPTH/32, [21:16] RT_DEPTH/32,
                                                   [28:24] log2(SF_ENTRIES), [31:29] log2(SF_WAYS)-2
0x008                 STATUS                RO     [0] ready (sweep done), [1] recovery_done
0x00C                 CTRL                  RW     [0] recovery_done, reset 0
0x010                 ROUTE_SHIFT           RW     [5:0] shift, reset 0. A value above 36 is refused.
0x014                 ROUTE_INTLV           RW     entry i at [2i+1:2i], reset i mod NUM_SOCKETS. A value at or above NUM_SOCKETS is refused.
0x020                 TIMEOUT_SNOOP         RW     [15:0] snoop-response limit S in ticks, reset 16
0x024                 TIMEOUT_HN            RW     [15:0] HN limit H in ticks, reset 64
0x028                 TIMEOUT_HOME          RW     [15:0] remote-home limit R in ticks, reset 1024
0x02C                 TIMEOUT_MARGIN        RW     [15:0] request-FIFO wait F in ticks, reset 64, [31:16] round trip T in ticks, reset 4
0x030                 IRQ_STATUS            W1C    [7:0] one bit per error code, bit c-1 for code c, reset 0
0x034                 IRQ_ENABLE            RW     [7:0] enable of the matching IRQ_STATUS bit, reset 0xFF
0x038                 FENCE                 W1S    [NP-1:0] bit p reads 1 while peer p is fenced, for any cause, reset 0
0x040                 ERROR_INFO            W1C    [3:0] code, [9:8] peer, [31] valid (W1C, clears the log and ERROR_COUNT), reset 0
0x044                 ERROR_ADDR_LO         RO     [31:0] ``la[31:0]`` of the logged error, or the register offset of a refused write
0x048                 ERROR_ADDR_HI         RO     [7:0] ``la[39:32]`` of the logged error
0x04C                 ERROR_TXN             RO     [12:0] ``txn``, [21:16] ``agent`` of the logged error
0x050                 ERROR_COUNT           RO     [31:0] errors of every code since the last clear, saturates
0x100 + 16i, i < 8    RANGE_i_BASE          RW     [31:0] base page [31:0], reset 0
0x104 + 16i           RANGE_i_LIMIT         RW     [31:0] limit page [31:0], inclusive, reset 0
0x108 + 16i           RANGE_i_HI            RW     [1:0] base page [33:32], [9:8] limit page [33:32], reset 0
0x10C + 16i           RANGE_i_CTRL          RW     [0] valid, [1] device, [5:4] home socket, reset 0
0x200 + 8p            HT_QUOTA_p            RW     [8:0] floor, [24:16] cap, home entries per slice for peer p's requests
0x204 + 8p            RT_QUOTA_p            RW     [8:0] floor, [24:16] cap, requester entries per slice for local requests homed at peer p
0x240 + 4p            WEIGHT_p              RW     [3:0] weight of peer p, reset 1, 0 counts as 1
0x300 + 8p            FLITS_p               RO     counter, see below
0x304 + 8p            DATA_FLITS_p          RO     counter
0x330                 ROUTE_ERRS            RO     counter
0x400 + 4p            REQUESTS_p            RO     counter
0x410 + 4p            RETRIES_p             RO     counter
0x420 + 4p            SNOOPS_p              RO     counter
0x430 + 4p            EVICTIONS_p           RO     counter
0x440 + 4p            BACK_INVALIDATIONS_p  RO     counter
0x450 + 4p            TIMEOUTS_p            RO     counter
0x460 + 4p            FENCES_p              RO     counter
0x470 + 4p            POISONED_p            RO     counter
===================== ===================== ====== ===================================================================================

A write takes effect at the clock edge that ends its access phase, so the
units see the new value from the cycle in which ``pready`` is high.

Routing and quotas under traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A CD request is routed when it leaves the lane FIFO of the on-die port. A
request that arrives after a routing write has completed is routed with the
new table. A request that arrives before may be routed with either table, and
a request already accepted keeps its home. Software must therefore change the
home of a range only while no socket holds or requests lines in it, and in
every socket alike.

With E = DEPTH/4 entries per slice, each quota resets to floor
``E/(2*NP)`` (rounded down) and cap ``E - (NP-1)*floor``. At the default
depth that is floor 16 and cap 64. A quota write is refused if cap is 0, cap is
below floor, cap is above E, or the floors of all peers would sum above E.

A quota write changes allocation only. Entries already allocated, and
requester entries already reserved for a CREDIT_GRANT, are unaffected. A peer
whose use is above a lowered cap keeps its entries and gets no new one until
its use falls below the cap. A raised floor or cap applies to the next
allocation. Requests of a peer that may not allocate wait in the link's
request FIFO (home side) or are retried (requester side) as usual.

The weights act at the entry pools, at issue to the HNs and in the packers, as
described in "Partitions and weights" and "Packing and priority". A weight
written while traffic runs takes effect within one round. A weight of 0 counts as 1.

Timeout limits
~~~~~~~~~~~~~~

The limits are counted in ticks of 1024 cycles (about 1.92 us). S is the
snoop-response limit, H the HN limit and R the remote-home limit. F bounds the
wait of a request in the link's request FIFO and T a link round trip, both as
software sets them for the system.

A write to any of the four timeout registers is checked with the merged value
in place of the old one and refused unless all of the following hold, in
exact integer arithmetic:

* ``1 <= S < H < R``
* ``R > F + T + 4*(S + 2*H)``, because a round at the home waits at most on
  the HN twice and on a peer once (a write or an eviction) or on the HN once
  and on peers twice (a read), and the first is the longer

A refused write is logged like every refused write. The reset values meet the
rule (``F + T + 4*(S + 2*H)`` is 644). The rest of R, less one tick, is the
hold Q of "Lines held by a fenced socket", so a request's worst case at the
home, its work and one hold, is ``R - 1`` ticks. Because each write is checked on its
own, limits are raised with R first and lowered with S first.

The timers of "Containment" count these limits.

Counters
~~~~~~~~

Every counter is 32 bits and resets to 0. A counter that wraps counts modulo
2^32, and one that saturates stops at ``0xFFFFFFFF``. Messages on the link
are counted when a slice hands them to the packer of link p, a few cycles
before they leave in a flit. Once traffic has stopped, each count equals the
number of those messages sent or received.

===================== ========== ===========================================================================================
Counter               At limit   Event
===================== ========== ===========================================================================================
FLITS_p               wraps      a flit sent on link p (``link_tx_valid_o`` and ``link_tx_ready_i``), credit-only flits included
DATA_FLITS_p          wraps      a ``FLIT_DATA`` flit sent on link p
ROUTE_ERRS            saturates  a CD request ended with COMP ``RESP_ERR`` by the routing check (see routing)
REQUESTS_p            wraps      a request message received from link p, counted as it leaves the link's request FIFO for a home
                                 entry
RETRIES_p             wraps      a RETRY sent on die for a request homed at peer p (``dst_socket`` is the socket of peer p)
SNOOPS_p              wraps      a snoop of any opcode sent to peer p
EVICTIONS_p           wraps      an SNP_INV sent to peer p, which is a snoop-filter eviction of a line that lists peer p
BACK_INVALIDATIONS_p  wraps      an SNP_UNIQUE sent to peer p for a snoop from the HN (``txn`` unit ``UNIT_SNP`` and index at or
                                 above HT_DEPTH/4)
TIMEOUTS_p            saturates  a wait on peer p timed out
FENCES_p              saturates  peer p fenced
POISONED_p            saturates  a line poisoned because fenced peer p owned it
===================== ========== ===========================================================================================

SNOOPS_p includes the snoops counted by EVICTIONS_p and BACK_INVALIDATIONS_p.

Error log and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~

The log keeps the first error after a reset or a clear. When an error occurs
while ERROR_INFO.valid is 0, the log takes its code, peer, address and
transaction and sets valid. Later errors only count in ERROR_COUNT and set
their IRQ_STATUS bit. Every error counts in ERROR_COUNT in the cycle it occurs,
and all errors of one cycle count. A peer has at most one error in a cycle,
the cause taken for it under "Causes and records", and its other causes of
that cycle are not errors. Writing 1 to ERROR_INFO.valid clears all log
fields and ERROR_COUNT. An error in the same cycle as the clear is logged and
counted. Among errors of one cycle the lowest code is logged, and among equal
codes the lowest peer.

A routing error of a CD request occurs in the first cycle in which the
admission check of its lane finds it. This is the cycle in which the request
reaches the check, unless the request was already waiting there and its home
was fenced meanwhile. Every lane can have one in the same cycle, and each of
them counts in that cycle. Of routing errors that occur together, the one on
the lowest lane is logged. Of ordered writes and fences, only two kinds are
routing errors: a write that fails the routing check (a write to a fenced home
included, unless it holds an entry reserved by its grant), which occurs when
the commit buffer accepts it, and a request at distance 32 or more from the
expected stamp (repeated and stale stamps included), which occurs when the
buffer answers it. Either is logged ahead of the routing errors of the lanes in
the same cycle.

The COMP ``RESP_ERR`` of a routing error can leave later than the error is
counted. A CD request with a routing error stays at the admission check of its
lane, and the lane stalls behind it, until its COMP enters the lane's response
queue. The backlog is therefore at most one routing error per lane. The COMPs
of routing errors enter the response queues one per cycle, oldest error first
and lane 0 first among errors of one cycle, and the COMP of a lane whose
response queue is full waits. None enters in a cycle in which an ordered write
or FENCE has a routing error. In the cycle after an ordered routing error has
kept back a COMP that could enter, ordered writes and FENCEs wait at admission,
so the two take turns. While the response queues of its lane and of the lanes
with older errors have room, the COMP of a routing error enters its queue at
most 2*NP-1 cycles after the error occurs (five cycles at four sockets).
``ROUTE_ERRS`` counts a routing error when its COMP enters the queue, and an
ordered request's routing error when it occurs. A request counted as a routing
error ends with this COMP even if its home is unfenced while it waits. A clear
of ERROR_INFO leaves the backlog alone: its errors were counted and offered to
the log when they occurred, and they are neither counted nor logged again.
After a clear, the log takes the first error that occurs in or after the cycle
of the clear.

An ordered write or FENCE that ends with COMP ``RESP_ERR`` for any other
reason (an error COMP from the HN, a home fenced after the write was accepted
or while the write held an entry reservation of an order grant or a
CREDIT_GRANT, a FENCE after a failed write) is not a routing error:
``ROUTE_ERRS`` does not count it and the log does not take it.

==== ============= ========================================================================================================
Code Name          Event and logged fields
==== ============= ========================================================================================================
1    ROUTE         A CD request ended by the routing check. Address, ``txn`` and ``agent`` are those of the request, peer is 0.
2    PROTOCOL      A flit from link p with a protocol error (unknown opcode, message of the wrong class such as a GRANT
                   message, credit overflow). Peer is p, the other fields are 0.
3    REFUSED       An APB write refused for its value (ROUTE_SHIFT, ROUTE_INTLV, quota or timeout registers). ERROR_ADDR_LO
                   holds the register offset, the other fields are 0.
4    TIMEOUT       A timed-out wait. Peer is the peer waited on, or 3 for a wait on the HN. Address is the line, and
                   ``txn`` the bridge id of the waiting entry (for a snoop wait, the ``txn`` of the snoop), agent 0.
5    LINK_DOWN     A peer fenced on link-down. Peer is p, the other fields are 0.
6    FENCE         A peer fenced by a write to ``FENCE``. Peer is p, the other fields are 0.
7    POISON        A line poisoned for fenced peer p. Peer is p, address is the line, ``txn`` and agent are 0.
8    SNP_STATE     A SNP_RESP from link p refused for its ``state``. Peer is p, the other fields are 0.
==== ============= ========================================================================================================

Each flit with a protocol error counts once, whatever the number of bad slots
in it. The refused SNP_RESP states of one peer in one cycle count once as code
8, and not at all when that peer has an error of code 2 in the same cycle. An
access to an unmapped address and a write to a read-only register are not
logged. A peer fenced for a protocol error is logged with code 2, or with code
8 when a refused SNP_RESP state was its only protocol error in that cycle.

IRQ_STATUS bit c-1 is set by every error of code c, whether or not it is
logged. ``irq_o`` is high while any IRQ_STATUS bit is set together with its
IRQ_ENABLE bit. Every error source is enabled at reset. A status bit set and
cleared in the same cycle stays set.
