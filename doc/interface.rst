=================================
Puelo-PTR Interface Specification
=================================

Puelo-PTR is an inline pre-trade risk gate and kill switch. It sits between 16
strategy ports and 4 exchange order-entry sessions. Every order, replace and
cancel that a strategy sends is framed, arbitrated onto its session by
start-time fair queuing, checked in one of two check lanes against price,
quantity, notional, position and rate limits, stamped with an order token and
sent. The exchange's answers come back already decoded on the drop-copy stream
and pass through the same lanes. The lanes take up to two operations per
cycle, one each, and only pairs that touch no common state, so all changes to
risk state are made as if in one place and in one order. A kill controller
watches for trouble and closes a port, an account, a session or the whole gate
within 8 cycles.

This document specifies what you see at the ports and registers of
``pl_top``. It is written so that a transaction-level model and its tests can
be built from it without reading the RTL. Field positions and codes agree with
the package ``pl_pkg`` and with the software header ``include/pl_regs.h``.

Conventions
===========

The block has one clock (``clk``, 533 MHz) and one active-low asynchronous
reset (``rst_n``). All streams are AXI4-Stream with 64-bit ``tdata`` and
``tlast`` on the last beat of a message. There is no ``tkeep``. A beat is
transferred in a cycle in which ``tvalid`` and ``tready`` are both high.

Bit positions are written ``[msb:lsb]`` within a 64-bit beat. Beat 0 is the
first beat of a message. Where a message is treated as a byte string (the
CRC-32 of the echo comparator), byte *k* of a beat is ``tdata[8k+7:8k]``,
beats are taken in order, and byte 0 of each beat comes first.

Prices are unsigned 32-bit tick counts and quantities unsigned 32-bit lot
counts. A notional is the 64-bit product of a price and a quantity. All
arithmetic in the checks below is exact: sums and products are formed wide
enough that nothing wraps unless a rule says so.

The time of day (``tod``) is an input. The block samples it but never
interprets it, so it need not count cycles. A *stamp* is ``tod[31:0]`` sampled
in a stated cycle. Timeouts are counted in clock cycles.


Top-level ports
===============

Parameters
----------

============== ========= ======================================================
Parameter      Default   Meaning
============== ========= ======================================================
SLOT_DEPTH     8192      Position slots (slot field values 0 to SLOT_DEPTH-1)
SYMBOL_DEPTH   4096      Symbols (symbol field values 0 to SYMBOL_DEPTH-1)
HANDLE_DEPTH   16384     Order handles
SMP_LEVELS     8         Self-match ladder levels per symbol and side, 1 to 8
============== ========= ======================================================

The parameters exist so that the layout can be run at reduced sizes. The two
check lanes and the self-match ladder banks divide them, so SLOT_DEPTH must
be even and SYMBOL_DEPTH and HANDLE_DEPTH multiples of 4. The
rules in this document hold at any size. Token and table fields keep their
full widths, and values at or above a reduced depth are rejected as out of
range.

Clock, reset and time
---------------------

========= ====== ====== ======================================================
Port      Dir    Width  Meaning
========= ====== ====== ======================================================
clk       in     1      Clock, 533 MHz
rst_n     in     1      Reset, active low, asynchronous assertion
tod       in     64     Time of day, sampled for stamps and the event ring
========= ====== ====== ======================================================

Streams
-------

Per-port streams are packed arrays indexed by port *p* (0 to 15) and
per-session streams by session *s* (0 to 3), so that ``ingress_tdata`` is
``[15:0][63:0]``.

=================== ===== ============= =======================================
Port                Dir   Width         Meaning
=================== ===== ============= =======================================
ingress_tvalid      in    16            Strategy messages from port *p*
ingress_tready      out   16
ingress_tdata       in    16 x 64
ingress_tlast       in    16
response_tvalid     out   16            Acks and rejects to port *p*
response_tready     in    16
response_tdata      out   16 x 64
response_tlast      out   16
egress_tvalid       out   4             Messages sent on session *s*
egress_tready       in    4
egress_tdata        out   4 x 64
egress_tlast        out   4
echo_tvalid         in    4             Copy of what the encoder of session
                                        *s* sent
echo_tready         out   4
echo_tdata          in    4 x 64
echo_tlast          in    4
dropcopy_tvalid     in    1             Exchange records, already decoded
dropcopy_tready     out   1
dropcopy_tdata      in    64
dropcopy_tlast      in    1
refprice_tvalid     in    1             Reference prices
refprice_tready     out   1
refprice_tdata      in    64
refprice_tlast      in    1
=================== ===== ============= =======================================

Control ports
-------------

There are two AXI4-Lite slaves, one for the risk desk (prefix ``desk_``) and
one for an independent safety controller (prefix ``safety_``). Each has the
signals below. The protection bits are ignored.

=============== ===== ====== =================================================
Signal          Dir   Width  Channel
=============== ===== ====== =================================================
awvalid         in    1      Write address
awready         out   1
awaddr          in    16
awprot          in    3
wvalid          in    1      Write data
wready          out   1
wdata           in    32
wstrb           in    4
bvalid          out   1      Write response
bready          in    1
bresp           out   2
arvalid         in    1      Read address
arready         out   1
araddr          in    16
arprot          in    3
rvalid          out   1      Read data
rready          in    1
rdata           out   32
rresp           out   2
=============== ===== ====== =================================================

Hardware inhibit
----------------

=============== ===== ====== =================================================
Port            Dir   Width  Meaning
=============== ===== ====== =================================================
session_inhibit out   4      Bit *s* high tells the encoder of session *s* to
                             send nothing
=============== ===== ====== =================================================

The rules for ``session_inhibit`` are given under `Hardware inhibit outputs`_.


Messages
========

Each message has a fixed layout in 64-bit beats. A bit that is not named in
a layout is reserved. Reserved bits of strategy messages must be zero, and a
message that sets one is rejected. Reserved bits of drop-copy and
reference-price records are ignored.

================================ ====== =======================================
Message                          Beats  Type field
================================ ====== =======================================
New order                        4      beat 0 [3:0] = 1
Replace                          4      beat 0 [3:0] = 2
Cancel                           2      beat 0 [3:0] = 3
Strategy heartbeat               1      beat 0 [3:0] = 4
Gate cancel (egress only)        2      beat 0 [3:0] = 5
Response                         2      beat 0 [3:0] = kind (1 ack, 2 reject)
Drop-copy record                 4      beat 0 [3:0] = record type
Reference-price record           2      beat 0 [3:0] = record type
================================ ====== =======================================

Order token
-----------

The gate names every order it has sent by a 48-bit token. The token is issued
when a new order passes its lane and is carried, unchanged, by every later
replace, cancel, response and drop-copy record of that order.

======== ========== ==========================================================
Bits     Field      Meaning
======== ========== ==========================================================
[13:0]   handle     Index of the order's entry in the order table
[23:14]  generation Incremented (modulo 1024) each time the handle is freed
[47:24]  epoch      The EPOCH register when the token is issued
======== ========== ==========================================================

A token is *current* when its epoch equals EPOCH, its handle has been
allocated by its lane since the last reset and is not free, and its
generation equals the entry's generation. A handle *h* has been allocated by
its lane since reset exactly when *h* >> 1 is below the never-used counter of
lane *h* ``[0]`` (see `Handles`_). Every other token is *unknown*. The epoch
makes tokens issued before a reset unknown afterwards, even though the handle
counters and the generations start again from zero.

The gate cannot remember an epoch across its own reset, so the desk supplies
it. After every reset you must write EPOCH, once, with a value that has not
been used since the start of the trading day (a count of resets will do).
Until EPOCH is written, no session can be set live or cancel-only (see
`Common registers`_), so no token is issued without it. If an epoch is used
twice, tokens from before the reset can be taken as current.

In a beat that carries a token, the token is placed in ``[47:0]`` and
``[63:48]`` is reserved.

New order and replace
---------------------

A new order and a replace have the same four beats. A replace names the order
in its token beat and carries the complete order with the new price and
quantity. Its session, account, side, slot and symbol must equal the order's.

===== ======== ============ ==================================================
Beat  Bits     Field        Meaning
===== ======== ============ ==================================================
0     [3:0]    type         1 new order, 2 replace
0     [11:8]   session      Session 0 to 3
0     [12]     side         0 buy, 1 sell
0     [23:16]  account      Account 0 to 31
0     [47:32]  seq          Per-port sequence number
1     [31:0]   client_id    Strategy's own reference, passed through
1     [47:32]  slot         Position slot, below SLOT_DEPTH
1     [63:48]  symbol       Symbol, below SYMBOL_DEPTH
2     [31:0]   price        Limit price in ticks
2     [63:32]  quantity     Order quantity, nonzero
3     [47:0]   token        New order: zero. Replace: the order's token
===== ======== ============ ==================================================

In beat 0 the bits ``[7:4]``, ``[15:13]``, ``[31:24]`` and ``[63:48]`` are
reserved (mask ``0xFFFF_0000_FF00_E0F0``). A new order's whole beat 3 is
reserved, and so is ``[63:48]`` of a replace's beat 3.

Cancel
------

===== ======== ============ ==================================================
Beat  Bits     Field        Meaning
===== ======== ============ ==================================================
0     [3:0]    type         3
0     [11:8]   session      Session of the order
0     [47:32]  seq          Per-port sequence number
1     [47:0]   token        The order's token
===== ======== ============ ==================================================

In beat 0 every bit other than type, session and seq is reserved (mask
``0xFFFF_0000_FFFF_F0F0``).

Strategy heartbeat
------------------

A heartbeat is one beat with ``[3:0] = 4`` and every other bit zero. It takes
no sequence number, feeds the port's watchdog and gets no response when it is
well formed. A malformed heartbeat is rejected like any other message.

Egress messages
---------------

A message sent on a session is the strategy's message, beat for beat, with the
token field filled in:

* a new order carries its newly issued token in beat 3 ``[47:0]``;
* a replace and a cancel carry the order's token, which equals the token the
  strategy sent.

All other bits are sent as received. Reserved bits are zero because a message
with a reserved bit set never passes the framer.

A gate cancel is written by the mass-cancel walk and has no strategy message
behind it.

===== ======== ============ ==================================================
Beat  Bits     Field        Meaning
===== ======== ============ ==================================================
0     [3:0]    type         5
0     [11:8]   session      The order's session
0     [47:32]  seq          0
1     [47:0]   token        The order's token
===== ======== ============ ==================================================

Responses
---------

Each strategy message other than a well-formed heartbeat gets exactly one
response on its port's response stream.

===== ======== ============ ==================================================
Beat  Bits     Field        Meaning
===== ======== ============ ==================================================
0     [3:0]    kind         1 ack, 2 reject
0     [7:4]    type         Type of the answered message
0     [15:8]   reason       Reject reason, 0 on an ack
0     [31:16]  seq          Sequence number of the answered message
0     [63:32]  stamp        See below
1     [47:0]   token        See below
1     [63:48]  (zero)
===== ======== ============ ==================================================

The stamp and token of each kind of response are as follows.

=================== ========================== ===============================
Response            Stamp sampled in           Token
=================== ========================== ===============================
Ack                 The lane decision cycle    The order's token
Lane reject         The lane decision cycle    Cancel or replace: the token
                                               sent. New order: 0
KILLED from egress  The cycle the message      As for a lane reject
                    became dead on egress
                    (`Killed messages`_)
Framer reject       The framer's decision      Type 2 or 3 whose token beat
                    cycle, in which it takes   arrived (beat 3 or beat 1):
                    the message's last beat    that beat's ``[47:0]``.
                    from its input register    Otherwise 0
=================== ========================== ===============================

The framer takes a last beat one cycle after the port accepts it, unless it
holds the beat because its previous reject has not yet been taken by the
response mux or the port has no response credit. A framer reject's stamp is
therefore at least one cycle after the last beat's acceptance, and no later
than the cycle in which the reject is written into the response FIFO.

In a framer reject the type field is beat 0 ``[3:0]`` as received, and the
seq field is beat 0 ``[47:32]`` for every type except 4, whose seq field is
0.

Drop-copy records
-----------------

The drop-copy stream carries the exchange's records for all sessions,
already decoded into four beats.

===== ======== ============ ==================================================
Beat  Bits     Field        Meaning
===== ======== ============ ==================================================
0     [3:0]    type         Record type, table below
0     [9:8]    session      Session the record came from
0     [12]     side         0 buy, 1 sell
0     [13]     solicited    CANCELLED only: 1 answers a cancel, 0 unsolicited
0     [59:48]  symbol       Symbol
1     [47:0]   token        The order's token
2     [31:0]   price        Price (meaning by type)
2     [63:32]  quantity     Quantity (meaning by type)
3     [31:0]   cum_quantity FILL only: cumulative filled quantity after it
===== ======== ============ ==================================================

====== ================= =====================================================
Type   Name              Meaning
====== ================= =====================================================
1      ACK               The exchange accepted a new order. Price and
                         quantity are the order's
2      EXCH_REJECT       The exchange refused a new order
3      FILL              A trade. Price and quantity of this fill
4      CANCELLED         The order was cancelled
5      REPLACED          A replace took effect. Price and quantity are the new
                         ones
6      CANCEL_REJECT     A cancel came too late
7      REPLACE_REJECT    A replace came too late or was refused
8      HEARTBEAT         Liveness of the drop-copy feed only
====== ================= =====================================================

Fields a type does not use are ignored. What each record requires of the
order and what it changes are given under `Drop-copy records and their
checks`_.

Reference-price record
----------------------

===== ======== ============ ==================================================
Beat  Bits     Field        Meaning
===== ======== ============ ==================================================
0     [3:0]    type         1 price, 2 heartbeat
0     [27:16]  symbol       Symbol (price records)
0     [63:32]  seq          Feed sequence number (price records)
1     [31:0]   price        Reference price in ticks (price records)
===== ======== ============ ==================================================


Strategy ingress
================

Each port has its own framer. It assembles messages, checks them, and queues
those that pass in one of two queues of 4 messages each: the order queue (new
orders and replaces) and the cancel queue. Messages leave each queue in
arrival order.

Framer checks
-------------

The framer checks each message in the order below and rejects it for the
first reason that applies. A framer reject is final. The message is not
queued and its response comes from the framer.

====== ================ ======================================================
Code   Reason           Rejected when
====== ================ ======================================================
0x01   BAD_TYPE         Type is not 1 to 4
0x02   BAD_LENGTH       ``tlast`` is not on the type's last beat
0x03   SEQ_DUPLICATE    Sequence number behind the expected one
0x04   SEQ_GAP          Sequence number ahead of the expected one
0x05   BAD_RESERVED     A reserved bit is set
0x06   BAD_SESSION      Session field above 3
0x07   BAD_ACCOUNT      Account field above 31 (new order, replace)
0x08   BAD_SLOT         Slot field at or above SLOT_DEPTH (new order, replace)
0x09   BAD_SYMBOL       Symbol field at or above SYMBOL_DEPTH (new order,
                        replace)
0x0A   ZERO_QTY         Quantity is zero (new order, replace)
====== ================ ======================================================

A message always ends at ``tlast``. A message with an unknown type is
consumed up to its ``tlast``. A short message ends at its early ``tlast``,
and a long one is consumed up to its late ``tlast``.

Sequence numbers
----------------

Each port expects sequence number 0 after reset. Only new orders, replaces
and cancels of the right length take part. For such a message let
``diff = (seq - expected) mod 2^16``:

* ``diff = 0``: in order, and ``expected`` becomes ``seq + 1``;
* ``diff >= 2^15``: SEQ_DUPLICATE, and ``expected`` is unchanged;
* otherwise: SEQ_GAP, and ``expected`` becomes ``seq + 1``.

A message that passes the sequence check uses up its number even when it then
fails a later framer check or a lane check.

Response credits
----------------

Each port has 8 response credits. Every message except a well-formed
heartbeat, malformed heartbeats included, holds one credit from the framer's
decision on it until the last beat of its response is accepted on the
response stream. The framer can use the credit again from the second cycle
after that.

Each port's ingress has a two-entry input register. The framer decides each
message when it takes the last beat from that register, one cycle after the
port accepts the beat, and holds the beat there while the port has no free
credit, while an earlier framer reject is still waiting for the response mux,
or while the queue for the message's class is full. Behind a held beat the
port accepts one more beat, and ``ingress_tready`` then stays low until the
held beat is taken. The credit affects only the port's own ingress. It never
changes what the port offers to the arbiter, so a port whose response stream
stalls cannot block the other ports or lose its place in arbitration.


Admission arbiter
=================

The arbiter moves queued messages from the ports onto sessions. It grants at
most one message per session per cycle and only to a session that is *free*,
meaning it holds a session credit.

Session credits
---------------

Each session has 8 credits, equal to the depth of its egress FIFO. A credit is
taken when a message is granted, or when the mass-cancel walk takes one for a
gate cancel, and it is returned:

* in the cycle in which the message's last beat is first presented on egress;
* in the cycle after the message's dead entry is removed from the egress FIFO;
* when a lane rejects the message.

Free credits plus messages held always equal 8. A message is held from its
grant until its credit returns. Every message a lane writes is held, whether
its scope is open or closed at the write, and a dead entry is held until it
leaves the FIFO, so every write finds a free entry and the egress FIFO can
never overflow. Egress returns at most one credit per session in a cycle.

Request words
-------------

In every cycle each port offers one request word for the head of one of its
queues:

1. its head cancel, at priority class, while its cancel bucket holds a token;
2. otherwise its head order, at order class;
3. otherwise its head cancel, at order class.

The cancel bucket holds a count of whole tokens, capped at
``port_cancel_depth``, and a 16-bit fraction. Every cycle
``port_cancel_rate`` is added to the fraction, and the whole tokens carried
out of it are added to the count one cycle later. While the count is at the
depth the fraction is held at 0. The bucket is empty after reset and starts
filling in the first cycle after the internal reset is released. A priority
offer needs a count of at least 1 in the cycle the word is formed and takes
one token at the end of that cycle. A priority word that is not granted,
including one skipped at the grant stage, gives its token back at the end of
the cycle after the grant stage, and a word formed in the next cycle can use
it. A port therefore never has more priority
words in flight than tokens.

The word is compared, most significant field first, on: inactive flag,
session, control bit (1 for requests), class (0 for priority cancels, 1
otherwise), start tag as an offset from the session's virtual time, and port
number. A lower word is served first.

Start-time fair queuing
-----------------------

Each port has a weight *w* from 1 to 15 per port (a weight of 0 is taken as
1), and each (port, session) pair has a finish tag ``F[p][s]``. Each session
has a virtual time ``V[s]``. Tags are 24 bits and wrap.

* ``step(w) = floor(65536 / w)``, read from a constant table.
* A message of *b* beats (4 for new orders and replaces, 2 for cancels) is
  charged ``b * step(w)``.
* A request word carries the start tag ``S = max(V[s], F[p][s])`` of the
  head it was formed for, as an offset in its key and as an absolute value.
* When a grant lands, ``F[p][s]`` becomes ``max(V[s], F[p][s]) + charge``,
  computed from the tags at landing.
* When an order-class grant lands, ``V[s]`` becomes the winning word's start
  tag unless that is behind ``V[s]`` (virtual time never moves back). A
  priority grant leaves ``V[s]`` unchanged.
* A priority grant is not charged, and ``F[p][s]`` keeps its value, when the
  charge would put ``F[p][s]`` more than 2^20 ahead of ``V[s]``.

A priority cancel wins whatever its start tag, so its tag says nothing about
which orders have had their turn. If its grant moved ``V[s]``, a port that
sends many cancels would carry ``V[s]`` past the tags of the waiting ports,
they would all tie at ``V[s]``, and the ties would go to the lowest port
numbers. Under overload the high-numbered ports could then wait for thousands
of cycles. The charge of a priority grant only holds back its own port's later
orders. The 2^20 limit (8 cancels at weight 1) stops a port that sends only
priority cancels from running its tag far enough ahead of ``V[s]`` to wrap.
Its priority service is bounded by its cancel bucket in any case.

A word formed in the cycle in which a grant of the same port lands names the
effective head (the message behind the one popped), but it carries tags from
before that landing's charge.

Comparisons use offsets from ``V[s]`` modulo 2^24. An offset of 2^23 or more
means the tag is behind ``V[s]``, and the start tag is then ``V[s]``. A sweep
covers a quarter of the ports in every cycle and sets each finish tag that is
between 2^22 and 2^23 behind ``V[s]`` to ``V[s]``, so an idle port's tag never
falls far enough behind to wrap ahead. A finish tag leads ``V[s]`` by less
than 2^20 plus eleven charges (15 * 2^18 in all), and ``V[s]`` never passes
the largest finish tag, so ``V[s]`` moves less than 2^22 between two visits of
the sweep. Live tags therefore stay within 2^22 of ``V[s]``, and a model may
use unbounded integer tags.

Sort, merge and grant
---------------------

The 16 request words are sorted by Batcher's odd-even merge sort (63
comparison elements in 10 levels, registered after every second level), as
given in *Sorting networks and their applications*, section "Odd-even merging
networks". The sorted words are merged with four inserter words, one per
session with control bit 0, by a 16-by-4 odd-even merge of 5 levels in 3
register stages. Each session is granted to the word directly above its
inserter, following the conflict resolution of section "Switching network
with conflict resolution" of the same paper. A word formed in cycle *t* is
granted in cycle *t* + 10.

A port learns of a grant only one cycle after the grant stage, so copies of
its old head are still in the pipeline. The grant stage therefore checks each
word against its port's *effective head* of the queue the word names. That is
the queue's head, or the message behind it when a grant of the previous cycle
pops that queue now. A word whose effective head is missing or belongs to
another session is skipped, and each session is granted to the first
remaining word of that session above its inserter, in the same cycle. The
grant binds to that effective head, not to the message whose copy won, so a
landing grant always finds its message and no grant is ever dropped. A
skipped priority word gets its cancel token back like a losing one.

Ten ports with one order each for an idle session are therefore granted in
ten consecutive cycles while credits last, and one every 4 cycles after that
as egress returns credits.

A grant lands one cycle after the grant stage. The port's queue is then
popped, the message is written into its session's admission queue (8 deep),
and the tags are charged. A credit returned in cycle *t* can be used by a
grant in cycle *t* + 1. The lanes take messages from the admission queues, up
to two in a cycle.

Fairness bound
--------------

Take one session with *P* ports, all backlogged on it with new orders, and
let ``c_i = 4 * step(w_i)`` be port *i*'s charge per order. Because tags are
charged at landing, a word can carry a start tag that is up to *K* of its own
port's charges old, where *K* is the number of grants on the session in the
10 cycles whose charges a word's tag cannot yet see. The start-time fair
queuing bound with *K* stale grants is, for any two ports *i* and *j* over
any interval,

    ``| n_i * c_i - n_j * c_j | <= (K + 1) * (c_i + c_j)``

and so, over any window of *N* messages, with ``share_i`` the port's weighted
share,

    ``| n_i - N * share_i | <= (K + 1) * (1 + P * share_i) + 1``

where the final 1 covers the rounding of ``step``. *K* is never above 10. In
steady state a session grants one order every 4 cycles (8 credits, 4 beats
per order), and *K* is at most 3. For 16 ports with weights from 1 to 8 the
largest share is 8/23, so the bound is at most 74 messages (1.8 percent of a
4,096-message window) in any case and at most 27 messages (0.7 percent) in
steady state, against the target of 2 percent.

Priority cancels on the session do not weaken the bound for ports that send
only orders. Between two such ports it holds as it stands. Between a port *j*
that sends only orders and a port *i* that also sends priority cancels it holds
in one direction,

    ``n_i * c_i - n_j * c_j <= (K + 1) * (c_i + c_j)``

with ``n_i`` counting orders only, because the priority grants of port *i* are
charged to its tag but do not move ``V[s]``. Port *j* can get many more orders
than port *i*. Cancels have 2 beats, so in steady state a session grants at
most 5 messages in 10 cycles and *K* is at most 5. At equal weights no port is
then granted more than 12 orders on a session while the head of a backlogged
port that sends only orders waits there.

Check lanes
===========

The gate has two check lanes that run in lock step. In every cycle a pair
sequencer selects at most one operation into each lane. Every operation
passes through the same nine stages (select, order-entry read, entry data and
symbol read, slot read and multiply, multiply and forwarding, headroom
preparation, decision, commit, output), so all have the same latency: an
operation selected in cycle *x* is decided in cycle *x* + 6. Each decision is
stamped with ``tod[31:0]`` sampled in its decision cycle, so the two
decisions of one cycle carry the same stamp. A lane never stalls once an
operation has entered, and everything it writes downstream has space
reserved before the operation enters.

Partition by slot
-----------------

Lane *L* holds the slots and the handles whose bit 0 is *L*. Inside a lane, a
slot or handle is addressed by its number shifted right by one, its *local
index*. SLOT_DEPTH and HANDLE_DEPTH must therefore be even.

=============================== ==============================================
State                           Where it is kept
=============================== ==============================================
Slot table                      Lane of the slot, SLOT_DEPTH/2 slots in each
Order entries                   Lane of the handle, HANDLE_DEPTH/2 entries in
                                each
Free list and never-used        One of each per lane, counting local indices
counter
Handle count of each port       One count per lane
Symbol table                    One full copy per lane. The price feed and
                                symbol table writes write both copies
Ack-deadline wheel              One per lane, with the timers of the lane's
                                own handles
Price valid vector, account     Shared by both lanes
open notional, rate buckets,
self-match ladders, scope and
session state
=============================== ==============================================

A new order goes to the lane of its slot and takes a handle of that lane, so
an order's slot and entry are always in one lane, and they stay there for the
order's life. Lane 0 hands out the even handles and lane 1 the odd ones.

Routing
-------

=============================== ==============================================
Operation                       Lane
=============================== ==============================================
New order, replace              Bit 0 of the message's slot
Cancel                          Bit 0 of the token's handle
Drop-copy record                Bit 0 of the token's handle
Missed-deadline report          The lane of its wheel, which is bit 0 of the
                                handle
Mass-cancel walk read           Bit 0 of the handle read
Unwind                          Bit 0 of the handle of the message it undoes.
                                A new order's unwind names the handle that the
                                new order took
Slot or order table command     Bit 0 of TABLE_INDEX
Symbol table command            Lane 0. A write updates both copies
Self-match ladder command       Lane 0
=============================== ==============================================

A table command is routed this way whether or not it ends with its error bit
set. A replace whose slot and token handle lie in different lanes goes to the
lane of its slot and is rejected there (see `Order checks`_).

Serial order
------------

The gate acts as if its operations were applied one at a time, cycle by
cycle, and the two operations of one cycle in either order. Each operation
sees the state left by every operation selected in an earlier cycle, in
either lane, whatever the distance between them. The results of a decision
are forwarded to later operations on the same slot, account, port or ladder
bank, so a later operation never sees a guess. The two operations of one
cycle are independent (see `Pairing`_): neither reads state that the other
changes, and they change nothing in common, so both orders give the same
state and the same outcomes. A model can therefore apply the operations of
each cycle in either order and then go on to the next cycle.

Scrub reads (see `Scrubbing`_) change nothing that a model sees but the
memory protection counters, the MEMORY_ERROR trips they raise and the cycles
that urgent reads take from strategy messages, and a model places them by
the rules of `Scrubbing`_. Three rules of other sections depart from the serial order, and a model must
apply them:

* A handle freed by a decision in cycle *d* returns to its lane's free list,
  and leaves its port's count, only for decisions from *d* + 4 (see `Handle
  quota`_).
* A token that names a handle being allocated by one of the 4 operations
  just ahead in its lane is treated as unknown (see `Operations on one
  handle`_).
* A trip caused by a lane decision in cycle *c* is seen by the lanes from
  *c* + 2, so decisions in *c* + 1 do not see it (see `Kill bound`_). A
  MEMORY_ERROR trip raised by a decision in cycle *c* is seen from *c* + 3.

Selection
---------

The sources of operations, highest priority first, are:

1. drop-copy records, which never wait;
2. missed-deadline reports, one candidate from each lane's wheel;
3. table commands from the control ports that have waited 8 cycles;
4. unwinds of messages killed on egress, from the head of the one unwind
   queue;
5. other table commands, when no unwind is ready;
6. reads of the mass-cancel walk;
7. granted strategy messages from the heads of the four admission queues.

Scrub reads (see `Scrubbing`_) come below all of these until they are urgent,
and then between walk reads and strategy messages.

Each cycle the sequencer selects in four steps.

1. A drop-copy record whose last beat was accepted ``DC_LANE_LATENCY``
   cycles ago is selected into its lane.
2. Into each lane that is still empty, the report offered by its wheel is
   selected when it is ready and the cycle is even. Cycles are numbered as
   under `Reset and initialization`_, so reports of both lanes are selected
   only in cycles 0, 2, 4 and so on.
3. When both lanes are still empty, a ready table command is selected if it
   has waited 8 cycles or no unwind is ready. A table command goes alone, so
   nothing else is selected in its cycle.
4. Otherwise the unwind, the walk read and the strategy messages are taken in
   that order. Each one that is ready, whose lane is still empty and that may
   pair with every operation already selected in the cycle is selected, until
   both lanes are taken or the candidates run out. An urgent scrub read of
   each lane is taken after the walk read.

A scrub read that is not urgent is then selected into its lane if the lane is
still empty and the cycle holds no table command.

The strategy messages are taken in round-robin order. The admission queues
are scanned from a pointer, which is queue 0 after reset. The first queue in
scan order whose head is ready is the *leading* queue, and the heads are
taken in scan order from it. When the head of the leading queue is selected,
the pointer moves to the queue after it. Otherwise it stays, even when
another queue's head is selected, so a head that could not pair keeps its
turn.

An operation is *ready* when it meets the handle rule below and these
conditions:

======================== =====================================================
Source                   Also needs
======================== =====================================================
Missed-deadline report   Initialization done
Table command            Initialization done. A slot table write is not ready
                         when a drop-copy record will be selected into its
                         lane in the next cycle. An order table command is not
                         ready while a new order is in the 4 stages after
                         select of its lane
Walk read                No unwind is offered, ready or not, and no walk read
                         was selected in the cycle before while any admission
                         queue holds a message
Strategy message         Not held back by an order table command (below)
======================== =====================================================

In the cycle after a slot table write, nothing but a missed-deadline report
is selected into the write's lane, and no table command is selected. The
other lane takes its operations as usual.

Each source offers its candidate from the cycle given below, and the
candidate stays offered until it is selected.

======================== =====================================================
Source                   First cycle offered
======================== =====================================================
Drop-copy record         Cycle *c* + 3 for a record whose last beat is
                         accepted in cycle *c*. It is selected in that cycle
Missed-deadline report   The cycle after the write stage of its step, or the
                         cycle after the report ahead of it in its wheel's
                         queue is selected or dropped, whichever is later
Unwind                   The second cycle after it enters the unwind queue
                         (see `Killed messages`_), or the cycle after the
                         unwind ahead of it is selected, whichever is later.
                         It enters in the cycle after its message becomes
                         dead at the earliest, so it is offered no earlier
                         than the third cycle after
Table command            The third cycle after its go write is applied (the
                         second after ``bvalid`` rises), or the second cycle
                         after the command ahead of it is selected, whichever
                         is later
Walk read                As under `Mass-cancel walk`_
Strategy message         The cycle its message heads its admission queue
======================== =====================================================

The unwinds are selected in the order in which they enter the unwind queue.
When both control ports have a go write applied in one cycle, the desk's
command is ahead.

Operations on one handle
------------------------

Operations on one order handle are kept apart. An operation other than a
drop-copy record is selected only when no operation on its handle is in the
4 stages after select of the handle's lane, and no drop-copy record on that
handle will enter within 4 cycles. The handle of a cancel or replace is that
of its token. A record counts from the cycle after its token beat is
accepted, however long the stream then stalls before its last beat. A
drop-copy stream that stalls inside a record therefore holds back the
admission queue whose head names that record's order, while the other queues
go on. A replace directly behind a fill of the same order is delayed and
checked against the filled quantity after that fill. A replace whose token
names a handle of the other lane waits for that handle like any replace, but
it reads no entry, so it holds back no later operation on the handle.

A scrub read that names a handle follows the same rule, and waits like a walk
read in the cases below, but no operation waits for a scrub read on its
handle (see `Scrubbing`_).

While a missed-deadline report is offered, no unwind, walk read, scrub read,
table command or strategy message that names its handle is selected, and this includes a
replace whose token names the handle from the other lane. A report therefore
waits only for operations selected before it was first offered, for
drop-copy records on its handle, and for the even cycle and records of its
lane under `Selection`_.

A new order names its handle only at its decision, so an order table command
waits while a new order is in the 4 stages after select of its lane. While an
order table command that is not refused waits, no strategy message that names
its handle is selected, and no new order is selected into its lane unless a
drop-copy record on its handle is in the 4 stages after select or will enter
within 4 cycles. New orders therefore go on while records on the command's
order keep it waiting. Once the command has waited 8 cycles, no unwind, walk
read or scrub read that names its handle is selected either, so that none of them can take
the handle in a cycle that a record fills. A replace or cancel behind a held new order in its
admission queue waits with it, because each queue is taken in order. A
command refused for its index and a command for another table neither wait
behind a new order nor hold one back.

One case differs from the serial order. A token that names a handle being
allocated by one of the 4 operations just ahead in its lane is treated as
unknown. No token the gate has issued can do that, because a token is issued
only when its new order starts on egress.

Pairing
-------

Two operations are selected in one cycle only when the rules below allow the
pair. The sequencer decides from what each operation carries at select: a
strategy message its port, session, account and symbol, and an unwind the
same fields of the message it undoes.

* Two strategy messages or unwinds must differ in port and in session. Where
  both are new orders, replaces or unwinds of those, they must also differ in
  account.
* Where both may change the self-match ladders, their symbols must lie in
  different ladder banks, that is, differ in bits ``[1:0]``. A new order or
  replace may change them when its account participates at select (see
  `Participation`_), and an unwind of a new order or replace always may.
* A drop-copy record pairs only with a cancel, a walk read, a
  missed-deadline report or a scrub read, which change only their own entry,
  because its account, slot and port come from its entry.
* A walk read, which may write a gate cancel to any session, pairs only with
  a drop-copy record, a missed-deadline report or a scrub read.
* A missed-deadline report pairs with any operation but a table command.
* A scrub read pairs with any operation but a table command, because it
  changes nothing that the other lane reads.
* A table command goes alone.

There is at most one drop-copy record, one unwind and one walk read in a
cycle, because each comes from a single source. The table gives the rule for
every pair of kinds: N is a new order or replace, C a cancel, U an unwind, D a
drop-copy record, M a missed-deadline report, W a walk read and T a table
command and S a scrub read.

==== ================ ============== ================ ==== ==== ==== ==== ====
\    N                C              U                D    M    W    S    T
==== ================ ============== ================ ==== ==== ==== ==== ====
N    Port, session,   Port, session  Port, session,   No   Yes  No   Yes  No
     account, bank                   and for U of N
                                     or R account,
                                     bank
C    Port, session    Port, session  Port, session    Yes  Yes  No   Yes  No
U    Port, session,   Port, session  \-               No   Yes  No   Yes  No
     and for U of N
     or R account,
     bank
D    No               Yes            No               \-   Yes  Yes  Yes  No
M    Yes              Yes            Yes              Yes  Yes  Yes  Yes  No
W    No               No             No               Yes  Yes  \-   Yes  No
S    Yes              Yes            Yes              Yes  Yes  Yes  Yes  No
T    No               No             No               No   No   No   No   \-
==== ================ ============== ================ ==== ==== ==== ==== ====

A cell that names fields means that the two must differ in each of them, and
"bank" applies only when both may change the ladders. A dash marks a pair
that a single source cannot form. Two scrub reads are always in different
lanes.

So the two operations of a cycle never change the same slot, handle, account,
port, session, egress FIFO, response FIFO or ladder bank.

Bounds
------

======================== =====================================================
Source                   Bound
======================== =====================================================
Drop-copy record         Selected exactly ``DC_LANE_LATENCY`` cycles after its
                         last beat is accepted
Missed-deadline report   Selected at most 3 cycles after the first cycle, from
                         its first offer, in which no operation on its handle
                         is in the 4 stages after select and no drop-copy
                         record on it will enter within 4 cycles
Table command            Selected at most 11 cycles after it is first offered.
                         An order table command whose handle is *held* (an
                         operation on it in the 4 stages after select, a
                         drop-copy record on it that will enter within 4
                         cycles, or a report on it offered) is selected at
                         most 8 cycles after the last cycle in which the
                         handle is held, if that is later
Walk read                At most every other cycle while any admission queue
                         holds a message
Strategy messages        Each queue whose head stays ready is the leading
                         queue after at most 3 other queues have had their
                         leading head selected
Scrub read               Urgent 16 cycles after its offer, and then selected
                         in the first cycle in which it is ready and its lane
                         is not taken by a drop-copy record, report, table
                         command, unwind or walk read
======================== =====================================================

The report and table-command bounds hold because reports go only in even
cycles and records come at most one every 4 cycles. A report that is ready in
an odd cycle goes in the next even cycle, or 2 cycles later when a record of
its lane takes that one. Every 4 cycles contain an odd cycle with no record,
in which a table command that has waited 8 cycles can go, and for a slot
table write that cycle is also followed by one with no record in its lane. An
order table command whose handle stops being held can still find a new order
in flight that was let in under the exception of `Operations on one handle`_,
which costs it up to 4 more cycles.

Lane reject reasons
-------------------

A lane rejects a message for the first reason in this table that applies.
Reasons 0x10 to 0x17, and ORDER_MISMATCH for a replace across lanes, depend
only on the message, configuration, scope state and tables that no operation
writes in the same cycle. They are settled before the decision stage. The
other reasons depend on shared state and are all checked in the decision
stage with the results of earlier operations in both lanes forwarded.

====== ================ ============ =========================================
Code   Reason           Applies to   Rejected when
====== ================ ============ =========================================
0x10   KILLED           N R C        A scope of the message is tripped, or
                                     (N, R) is cancel-only
0x11   SESSION_MODE     N R C        The session is inhibited, or (N, R) the
                                     session is cancel-only
0x2D   MEMORY_ERROR     N R C        The slot word (N, R) or the token's entry
                                     (R, C) is uncorrectable (see `What an
                                     uncorrectable word does`_)
0x12   SLOT_OWNER       N R          The slot's account or symbol differs from
                                     the message's
0x13   RESTRICTED       N R          The symbol's restricted flag is set
0x14   NO_PRICE         N R          The symbol has no valid reference price
0x15   COLLAR           N R          The price is outside the collar band
0x16   MAX_QTY          N R          Quantity above the account's maximum
0x17   MAX_NOTIONAL     N R          Price times quantity above the account's
                                     maximum order notional
0x22   ORDER_MISMATCH   R            The slot and the token's handle lie in
                                     different lanes (bit 0 differs)
0x20   UNKNOWN_ORDER    R C          The token is unknown
0x21   NOT_OWNER        R C          The order belongs to another port
0x22   ORDER_MISMATCH   R C          Session differs from the order's, or (R)
                                     account, slot, symbol or side differs
0x23   ORDER_STATE      R C          The order is finished, or (C) no further
                                     cancel is allowed (see `Order checks`_),
                                     or (R) any request is pending
0x24   BELOW_FILLED     R            New quantity not above the filled
                                     quantity
0x25   SLOT_LIMIT       N R          Slot headroom exceeded
0x26   ACCOUNT_LIMIT    N R          Account notional headroom exceeded
0x27   PORT_RATE        N R          The port's rate bucket holds no token
0x28   ACCOUNT_RATE     N R          The account's rate bucket holds no token
0x29   QUOTA            N            The port holds its quota of handles in
                                     the lane of the slot
0x2A   TABLE_FULL       N            No handle is free in the lane of the
                                     slot
0x2B   SELF_MATCH       N R          The price crosses a tracked price on the
                                     opposite side (see `Self-match
                                     prevention`_)
0x2C   SELF_MATCH_DEPTH N R          The price needs a ladder level and its
                                     side has none free
0x2D   MEMORY_ERROR     N            The free-list word of the handle it would
                                     take is uncorrectable
====== ================ ============ =========================================

In the table, N is a new order, R a replace and C a cancel. A check that does
not apply to a type is skipped. ORDER_MISMATCH appears twice because a
replace across lanes is rejected with it ahead of UNKNOWN_ORDER and
NOT_OWNER. MEMORY_ERROR ranks among the reasons that are settled early, but
it depends on forwarded words and is decided in the decision stage.
MEMORY_ERROR appears twice because an uncorrectable slot word or
entry stops every check that would use it, and a free-list word is known only
when the order has passed every other check. Replaces are checked on their new price and
quantity. The exact conditions follow.

Scopes of a message
-------------------

The scopes of a message are its port, its account, its session and the global
scope. A new order and a replace take their account from the message. A
cancel takes its account from the entry its token names, and only when that
token is current. A cancel whose token is unknown is checked against its
port, session and global scopes alone and then rejected UNKNOWN_ORDER.

KILLED applies when any scope of the message is tripped. For a new order or a
replace it also applies when any of its scopes is cancel-only. A cancel
passes in cancel-only scopes, so that a strategy can still take its orders
out.

Session mode
------------

Each session has a mode register: live (0), cancel-only (1) or inhibited (2).
An inhibited session rejects every strategy message with SESSION_MODE. A
cancel-only session rejects new orders and replaces with SESSION_MODE. The
mode is checked only in the lanes, so messages already written into an egress
FIFO are still sent after a mode change. Gate cancels are never subject to the
session mode. A session cannot leave the inhibited mode until EPOCH has been
written after reset.

Static checks
-------------

These checks use the message's own fields and the slot and symbol tables.

SLOT_OWNER
   The slot's account field or symbol field differs from the message's.

RESTRICTED
   The symbol's restricted flag is set.

NO_PRICE
   The symbol's price valid bit is clear (see `Reference prices`_).

COLLAR
   With ``ref`` the symbol's reference price and ``band_fraction`` its 16-bit
   band, ``band = (ref * band_fraction) >> 16``. The message is rejected when
   ``price > ref + band`` or ``price + band < ref``.

MAX_QTY
   ``quantity > account_max_qty``.

MAX_NOTIONAL
   ``price * quantity > account_max_notional``, compared in 64 bits.

Order checks
------------

Replaces and cancels name an order by its token.

UNKNOWN_ORDER
   The token is unknown (see `Order token`_).

NOT_OWNER
   The order was entered on another port.

ORDER_MISMATCH
   The message's session differs from the order's. For a replace, also when
   its account, slot, symbol or side differs from the order's.

   A replace whose slot and token handle lie in different lanes cannot name
   the order it claims to, because an order's entry is always in its slot's
   lane. It is rejected ORDER_MISMATCH in its slot's lane once it has passed
   the reasons 0x10 to 0x17, whether its token is known or not, and its
   token's entry is neither read nor changed.

ORDER_STATE
   The order is finished. For a cancel, also when a cancel is outstanding
   and cancel_expired is clear, when ``cancels`` is 3, or when it is 2 and
   cancel_gate is clear. For a replace, also when a new order or
   replace request or a cancel is outstanding, expired or not.

BELOW_FILLED
   A replace whose new quantity is not above the order's filled quantity. A
   replace must leave something open.

Exposure checks
---------------

SLOT_LIMIT and ACCOUNT_LIMIT are worst-case checks on the slot's position and
the account's open notional. They are defined under `Exposure arithmetic`_.

Rate buckets
------------

Each port and each account has a rate bucket. A bucket's level is kept in
units of 1/65,536 token. Every cycle the level becomes
``min(level + rate, depth * 65536)``. Levels are 0 after reset. A new order or
a replace needs at least one whole token (65,536 units) in both its port's
bucket and its account's bucket. It takes one token from each only when the
whole decision passes. Cancels are never rate-checked in the lanes.

Handle quota
------------

Each port holds at most ``port_quota`` handles in each lane. A handle counts
against its port, in its own lane, from its allocation until the end of the
third cycle after the decision that frees it, whatever the state of its
order, so a decision 4 or more cycles after the free sees the lower count.
A new order is rejected QUOTA when its port already holds ``port_quota``
handles in the lane of its slot, and TABLE_FULL when no handle of that lane
is free.

While the 16 quotas sum to at most HANDLE_DEPTH/2 and no port holds more than
its quota in either lane, no new order is rejected TABLE_FULL, so no port can
cause another's TABLE_FULL. A handle dropped with an uncorrectable free-list
word (see `What an uncorrectable word does`_) is lost to every port until
reset, which is the exception. A port can hold more than its quota only after
PORT_QUOTA has been lowered below its count, and it then keeps its handles
until their orders finish. A lane is full only
when its ports hold all HANDLE_DEPTH/2 of its handles, and every port is then
at its quota in that lane, so QUOTA applies first. This holds because a freed
handle stays on its port's count until it is back in the free list. One slot
holds at most half the handles, because all its orders are in one lane.

What passing does
-----------------

A message that passes all checks is committed and written into its
session's egress FIFO:

* New order: a handle is allocated (see `Handles`_), its entry is written with
  state live and a new order request pending, the port's handle count in the
  lane rises by one, one token is taken from each rate bucket, and the order's
  held quantity and notional are added to the slot and account.
* Replace: the new price and quantity are stored, a replace request is
  pending, one token is taken from each rate bucket, and the increases in held
  quantity and notional are added.
* Cancel: ``cancels`` rises by one and cancel_expired is cleared.

A rejected message changes no state other than its port's sequence number,
which the framer has already advanced. Its response is written by its lane
with the decision stamp, and its session credit returns.


Orders and exposure
===================

Order entries
-------------

Each order the gate has sent, or is about to send, has an entry in the order
table, found by the handle in its token. The entry holds the fields below.
You can read it through the order table (see `Table layouts`_).

================== =============================================================
Field              Meaning
================== =============================================================
state              0 free, 1 live, 2 finished
port               Port the new order came from
account            Account
slot               Position slot
symbol             Symbol
session            Session
side               0 buy, 1 sell
price              Price in force (*p*)
quantity           Quantity in force (*q*)
filled             Filled quantity (*f*)
new_price          Price of a pending replace (*p'*)
new_qty            Quantity of a pending replace (*q'*)
request            Outstanding request: 0 none, 1 new order, 2 replace
request_expired    The outstanding request missed its ack deadline
cancels            Cancels outstanding, 0 to 3
cancel_expired     The newest cancel missed its ack deadline, set and cleared
                   as `Order lifecycle`_ gives
cancel_gate        A gate cancel was written since ``cancels`` was last 0
price_tracked      *p* is tracked for self-match prevention
new_price_tracked  *p'* is tracked for self-match prevention
generation         Generation of the handle
================== =============================================================

A cancel is tracked apart from a new order or replace request, with its own
count and its own deadline timer, because both can be outstanding at once. An
order is *live* from its admission until it is *finished*. A finished order
can still have requests outstanding. An expired request is still outstanding:
it waits for its answer like any other.

A further cancel can be sent only when every outstanding one has expired,
so each cancel but the newest has always expired, and the one deadline timer
times the newest. At most 3 cancels are outstanding. The strategy can fill
two places, and the third only when the walk has written a gate cancel, so
the walk always has a place for one gate cancel. The walk writes no gate
cancel while cancel_gate is set (see `Mass-cancel walk`_).

The gate cannot tell which cancel an answer is for. An answer that leaves
cancels above 0 changes neither the timer nor cancel_expired, and only the
answer that brings the count to 0 stops the timer. An exchange that answers
every cancel before the newest one's deadline therefore trips nothing,
whichever it answers first. When it answers the newest first and an older
one after the newest one's deadline, the timer reports that deadline and the
account trips once more, although the older cancel's own deadline was
reported already.

Exposure arithmetic
-------------------

For each entry define:

* ``held_price = max(p, p')`` while a replace is pending, otherwise ``p``;
* ``held_qty = 0`` when the order is finished or free, otherwise
  ``max(q, q') - f`` while a replace is pending and ``q - f`` when not;
* ``held_notional = held_price * held_qty``.

Each slot has a signed 32-bit ``position`` and the unsigned 32-bit values
``open_buy`` and ``open_sell``. Each account has the 64-bit values open buy
notional and open sell notional. After every lane operation:

* ``open_buy`` of a slot is the sum of ``held_qty`` over the slot's buy
  orders, and ``open_sell`` over its sell orders;
* an account's open buy notional is the sum of ``held_notional`` over its buy
  orders, and its open sell notional over its sell orders.

A fill of quantity *x* adds *x* to the position of a buy order's slot and
subtracts it for a sell. Every other change to the open values comes from a
change in an entry's held values.

For a new order or a replace, let ``dq`` and ``dn`` be the rise in the
order's ``held_qty`` and ``held_notional`` that admitting it would cause. A
new order has ``dq = q`` and ``dn = p * q``. A replace of an order with no
request pending has ``dq = max(0, q' - q)`` and
``dn = max(p, p') * (max(q, q') - f) - p * (q - f)``, which is positive when
only the price rises. The checks are:

* SLOT_LIMIT, only when ``dq > 0``: a buy fails when
  ``position + open_buy + dq > long_cap`` and a sell when
  ``open_sell + dq - position > short_cap``, with
  ``long_cap = min(long_limit, 2^31 - 1)`` and
  ``short_cap = min(short_limit, 2^31)``;
* ACCOUNT_LIMIT, only when ``dn > 0``: the account's open notional on the
  order's side plus ``dn`` exceeds the account's buy limit or sell limit.

A replace therefore holds the larger of the old and new price and quantity
until the exchange answers it, and it is checked on both its quantity rise
for the slot and its notional rise for the account.

The caps keep ``position``, ``open_buy`` and ``open_sell`` within their
fields. Only a desk write of a position can break that, and position
arithmetic then wraps modulo 2^32.

Order lifecycle
---------------

The lanes change an entry only as listed here and under `Drop-copy records
and their checks`_, and its two tracked flags as `Tracked prices`_ gives.

========================= ====================================================
Operation                 Effect on the entry
========================= ====================================================
New order admitted        Handle allocated, state live, request new order,
                          fields from the message, every other field but the
                          generation 0
Replace admitted          ``p'``, ``q'`` stored, request replace
Cancel admitted           ``cancels`` up by 1, cancel_expired cleared
Gate cancel written       ``cancels`` up by 1, cancel_expired cleared,
                          cancel_gate set
Request starts on egress  The request's deadline timer starts (see
                          `Ack-deadline wheel`_)
Missed deadline report    request_expired or cancel_expired set, trip cause
New order unwound         Exposure released, handle freed at once
Replace unwound           Request cleared, old values kept. Finished if
                          ``f >= q``
Cancel unwound            ``cancels`` down by 1. Above 0, cancel_expired
                          set. At 0, cancel_expired and cancel_gate cleared.
                          With ``cancels`` already 0, nothing
Release command           Handle freed (see `Releasing a handle`_)
========================= ====================================================

Only strategy cancels are unwound, because gate cancels are never killed on
egress (see `Killed messages`_). An unwound cancel is always the newest,
because the older ones had expired and so had started. They are still
outstanding and expired, which is why an unwind that leaves a cancel
outstanding sets cancel_expired. An unwind can find ``cancels`` at 0 only
when the exchange answered a cancel that had not yet been sent, and it then
changes nothing.

Handles
-------

A handle is taken when a new order passes its lane, from the lane of the
order's slot. It comes from that lane's free list of handles freed since
reset, or, when that is empty, from the lane's counter of local indices never
used since reset. Lane 0 therefore hands out 0, 2, 4 and so on, and lane 1
hands out 1, 3, 5. The free list is first in, first out, and a new order
takes the oldest handle in it. A model may still accept any handle of the
slot's lane that is free at the decision, except where it plants errors in
the free list. A handle freed by a decision in cycle *d* is back in its lane's
free list for the decisions from cycle *d* + 4, so a test of TABLE_FULL must
leave that gap. A handle taken from a counter starts at generation 0.

Each lane's never-used counter bounds what is current in that lane alone. A
handle at or above its lane's counter is free for token checks, for walk
reads and for table reads, whatever its entry RAM still holds from before a
reset, even when the other lane has allocated higher handles.

A handle is freed exactly when its order is finished, no new order or replace
request is outstanding, and ``cancels`` is 0. Freeing increments the
generation, returns the handle to its lane's free list and lowers the port's
handle count in that lane by one, as timed under `Handle quota`_. Each handle
is freed once per allocation. In particular:

* a cancel crossing a full fill keeps the handle until the exchange answers
  the cancel;
* a fill before the exchange's ack keeps the handle until the ack;
* an unsolicited CANCELLED keeps the handle while a cancel is still pending,
  until the cancel's own answer;
* an order with several cancels outstanding keeps the handle until every
  one is answered.

Releasing a handle
------------------

An expired request may never be answered, which would hold its handle and
the port's quota until reset. The risk desk can free such a handle with the
release command, an order table write (see `Table access`_). The command
frees the handle when all of these hold:

* the order is finished;
* every outstanding request of the entry has expired, which for cancels means
  that ``cancels`` is 0 or cancel_expired is set;
* the generation in the command's data equals the entry's.

Otherwise the command sets its error bit and changes nothing. An answer that
arrives after the release names an unknown token.


Drop-copy records and their checks
==================================

Each drop-copy record of a type from 1 to 7 names an order by its token and is
checked against that order's entry in the lane of its handle. A record that
passes its checks is applied. A record that fails is not applied at all, and
it is a trip cause (see `Anomalies`_). A HEARTBEAT record only feeds the
drop-copy watchdog. Every record, of any type and well formed or not, also
counts as a heartbeat for that watchdog.

Checks
------

The checks are made in this order, and the first failure decides the cause:

1. The token must be current. Otherwise the cause is an unknown token.
2. The record's session, side and symbol must equal the entry's.
3. The type's own requirements in the table below, other than overfill.
4. The type's overfill condition, if any.

=============== =============================================== ==============
Type            Requires                                        Overfill when
=============== =============================================== ==============
ACK             request is new order, price = *p*,
                quantity = *q*
EXCH_REJECT     request is new order
FILL            state live, quantity > 0, buy: price            ``f + quantity
                ``<= held_price``, sell: price ``>= p`` (or     > max(q, q')``
                ``>= min(p, p')`` while a replace is pending),  while a replace
                cum_quantity = ``f + quantity``                 is pending,
                                                                otherwise
                                                                ``f + quantity
                                                                > q``
CANCELLED       state live. Solicited: ``cancels`` not 0
REPLACED        request is replace, price = *p'*, quantity =    ``f > q'``
                *q'*
CANCEL_REJECT   ``cancels`` not 0
REPLACE_REJECT  request is replace
=============== =============================================== ==============

Whether a request has expired does not matter to these checks. A late answer
to an expired request is applied normally.

Effects
-------

=============== ==============================================================
Type            Effect
=============== ==============================================================
ACK             Request cleared
EXCH_REJECT     Request cleared, state finished
FILL            ``f`` rises by the quantity, the slot's position moves. With no
                replace pending, state finished when ``f = q``
CANCELLED       State finished. Solicited: ``cancels`` down by 1.
                Unsolicited: a pending cancel stays until its own answer
REPLACED        ``p = p'``, ``q = q'``, request cleared, state finished when
                ``f >= q``
CANCEL_REJECT   ``cancels`` down by 1
REPLACE_REJECT  Request cleared, old values kept, state finished when
                ``f >= q``
=============== ==============================================================

Clearing a request, or lowering ``cancels`` to 0, also clears the expired bit
and stops the deadline timer, and lowering ``cancels`` to 0 clears
cancel_gate. An answer that leaves ``cancels`` above 0 changes neither the
timer nor the two bits (see `Order entries`_). After every effect the handle
is freed if the rule in `Handles`_ allows it.

Anomalies
---------

======================= ====================================== ===============
Cause                   Raised by                              Scope tripped
======================= ====================================== ===============
DC_UNKNOWN_TOKEN 0x0C   A record naming an unknown token       Global
DC_FIELD_MISMATCH 0x0D  Any other failed check except overfill The order's
                                                               account
DC_OVERFILL 0x0E        An overfill                            The order's
                                                               account
DC_ACK_DEADLINE 0x0F    A missed ack deadline                  The order's
                                                               account
======================= ====================================== ===============

The cause cycle of a drop-copy anomaly is the record's lane decision cycle.

Record timing and malformed records
-----------------------------------

A record enters the lane of its token's handle (bit 0) a fixed
``DC_LANE_LATENCY`` cycles after its last beat is accepted, whatever the
token, so its effect is ordered exactly against the strategy messages around
it. A record whose ``tlast`` is not on beat 3, or whose type
is 0 or above 8, is discarded whole: it is neither checked nor applied, it is
not a trip cause, and it is counted in the feed statistics. A short record
ends at its early ``tlast``, and a long one is consumed up to its late
``tlast``.

``dropcopy_tready`` is high whenever initialization is done.


Self-match prevention
=====================

The firm's own accounts must not trade with each other. Each account has a
participation bit in SMP_ACCOUNTS (see `Common registers`_). A new order or a
replace of a participating account is rejected with SELF_MATCH when its price
crosses a tracked price on the opposite side of the same symbol, whichever
account's order tracks it, its own included. Only orders of participating
accounts are tracked. The incoming message is rejected and
the resting order stays, because the gate can only refuse what it has not
sent. Cancels are never checked. With no account participating since reset, no
message is checked, no price is tracked and the gate behaves as it does
without the feature.

Tracked prices
--------------

Each order entry has two flags, ``price_tracked`` and
``new_price_tracked``. The *tracked prices* of an entry are its price *p*
while ``price_tracked`` is set and its new price *p'* while
``new_price_tracked`` is set. The two are never equal while both are set.
After every lane operation, the flags of an entry are as this table gives,
where *P* is the participation bit of the message's account sampled at the
operation's select (see `Participation`_):

=========================== ================================= ====================
Operation that commits      price_tracked                     new_price_tracked
=========================== ================================= ====================
New order admitted          *P*                               0
Replace admitted            unchanged                         *P* and not
                                                              (``price_tracked``
                                                              and *p'* = *p*)
REPLACED applied            1 when ``new_price_tracked``, or  0
                            when ``price_tracked`` and *p'* =
                            *p*, otherwise 0
REPLACE_REJECT applied      unchanged                         0
Replace unwound             unchanged                         0
=========================== ================================= ====================

Every other operation leaves both flags unchanged, with two rules that
override the table. When an operation leaves the entry finished or free, both
flags are 0 afterwards. A FILL that leaves ``f >= max(q, q')`` while a replace
is pending also clears both flags, although the order stays live until the
replace is answered, because nothing of it can rest at the exchange at either
price. The first rule covers EXCH_REJECT, a FILL that finishes the order,
CANCELLED, a REPLACED or REPLACE_REJECT or replace unwind that leaves ``f >=
q``, the unwind of a new order and the release command. A finished entry
therefore never holds a tracked price.

The ladders below change by exactly the difference between an entry's
tracked prices before and after each operation. An admitted new order or
replace adds at most one price. Any other operation removes at most two, the
two prices of its own order, which lie on one side. A price stays tracked
until the operation that clears its flag, so a replace's old price stays
tracked until the exchange confirms the replace, and the replace's new price
is removed by its REPLACE_REJECT, by the unwind of the replace, or by the
operation that finishes the order. A replace at the price already tracked
adds nothing. A replace admitted while its account does not participate
leaves *p'* untracked, and once REPLACED is applied the order has no tracked
price unless *p'* = *p*.

Ladders
-------

For every symbol and side the gate keeps one ladder, shared by both lanes, of
the distinct tracked prices of the entries of that symbol and side, with a
count for each price: the number of entries that track it. Up to
``SMP_LEVELS`` distinct prices fit on a side (8 by default). Levels are kept
in price order with the most aggressive first, the highest price for buys and
the lowest for sells, and the taken levels are always levels 0 upward. A count
can reach HANDLE_DEPTH, so it is 15 bits wide.

The ladders of each side are kept in four banks by bits ``[1:0]`` of the
symbol. The banks change nothing that you see, apart from the pairing rule,
which never selects two operations that may change the ladders of one bank
in the same cycle.

A new order or a replace of a participating account is checked in its
decision cycle, against the ladders as every operation selected in an earlier
cycle left them:

SELF_MATCH
   A buy at price *x* when the sell ladder of its symbol holds a price at or
   below *x*. A sell at price *x* when the buy ladder holds a price at or
   above *x*. A replace is checked on its new price.

SELF_MATCH_DEPTH
   The message would add a price (see `Tracked prices`_), that price has no
   level on the message's own side, and all ``SMP_LEVELS`` levels of that
   side are taken. A replace to a new price therefore needs a free level while
   its old price is still held.

A message of an account that does not participate is not checked, whatever
the ladders hold. A message that is rejected for any reason adds nothing.
SELF_MATCH_DEPTH concerns only the message's own side, and a side that is
full never causes a reject on the other side.

Participation
-------------

SMP_ACCOUNTS is sampled once per operation, at its select, and the sample is
used for the pairing (see `Pairing`_), the check and the flags. A write is
applied in the cycle after the later of its address and data handshakes (see
`Access rules`_). An operation selected in the cycle in which ``bvalid`` rises
for that write, or later, uses the new value, and one selected in an earlier
cycle uses the old value. With ``bvalid`` rising in cycle *B*, a message
decided in cycle *B* + 6 or later therefore used the new value, and one
decided in *B* + 5 or earlier the old one. You can tell the two apart by the
stamp of the message's response, which is ``tod[31:0]`` in its decision
cycle. A message answered KILLED by the egress mux carries the stamp of the
cycle in which it became dead on egress instead, which comes at least 2
cycles after its decision, so its decision cycle is not shown. If an
SMP_ACCOUNTS write raised ``bvalid`` between that message's ingress and its
stamp, the ports do not show which value it used.

One account can take every level of a symbol side, and its resting orders
cause SELF_MATCH and SELF_MATCH_DEPTH rejects of other participating
accounts, which is the purpose of the check. These two reasons are therefore
outside the isolation target (see `Targets`_), which holds for a flooding
port whose account does not participate or that trades symbols of its own.

Changing a bit affects only messages selected afterwards. Prices that were
tracked stay tracked when an account stops participating, until their orders
remove them, and they are still crossed by other participating accounts.
Orders admitted before an account joins are not tracked, and such an order's
replace, if decided after the account joins, is checked and adds its new
price.

Reading the ladders
-------------------

The ladders are table 3 of the table access (see `Table access`_) and are
read only. TABLE_INDEX selects one half of one side of one symbol:

=========== ================================================================
Index bits  Meaning
=========== ================================================================
[11:0]      Symbol
[12]        Side, 0 buy, 1 sell
[13]        0 prices, 1 counts
=========== ================================================================

Word *i* of TABLE_DATA (bits ``[32i+31:32i]``) holds level *i*, for *i* from 0
to ``SMP_LEVELS`` - 1: its price when bit 13 is 0, and its count in bits
``[32i+14:32i]`` when bit 13 is 1. A level that is not taken reads 0 in both
halves, and so does every level at or above ``SMP_LEVELS``. A read runs in
lane 0 and returns the ladder as left by every operation selected before it.
Table commands carry no stamp, so to compare a read with a model, read while
no operation on that symbol can be in either lane. The prices and the counts
are two reads, and a removal between them closes levels up, so read both in
the same quiet period. A symbol at or above SYMBOL_DEPTH, or a write, ends
with the error bit set.

The two flags of an order entry are read in the order table (see `Table
layouts`_).

Counters
--------

Each port counts its SELF_MATCH and SELF_MATCH_DEPTH rejects (see
`Statistics`_).

Reset
-----

After reset every ladder is empty. The ladders are cleared during
initialization, one symbol of each bank per cycle for SYMBOL_DEPTH/4 cycles,
in parallel with the other tables.


Reference prices
================

The reference-price stream writes each symbol's reference price and sets the
symbol's bit in a 4,096-bit price valid vector. Only a symbol whose bit is set
has a reference price. Reset clears the vector, and so does every gap in the
feed's sequence numbers, in one cycle, so after a gap an order on any symbol
is rejected NO_PRICE until that symbol is priced again.

The first price record after reset sets the expected sequence number. For
every later price record, when ``seq`` differs from the expected number the
whole vector is cleared first, and then the record is applied. In both cases
the expected number becomes ``seq + 1`` (modulo 2^32). A heartbeat record
takes no sequence number and only feeds the reference-price watchdog. A
record whose ``tlast`` is not on beat 1, or whose type is not 1 or 2, is
discarded without any effect, and it does not feed the watchdog. A price
record for a symbol at or above SYMBOL_DEPTH takes part in the sequence check
but writes nothing.

A price record is applied (price written in both lanes' copies of the symbol
table, valid bit set, or the vector cleared by a gap) at the end of the cycle
after its last beat is accepted. Because each lane reads the symbol one cycle
after select, every operation, in either lane,
selected in the cycle after that last beat or later sees the record, and none
selected earlier does. ``refprice_tready`` is high whenever
initialization is done.


Egress and responses
====================

Egress FIFOs
------------

Each lane writes the messages it admits, with the token filled in, into the
egress FIFO of their session. The FIFO holds 8 messages. The two lanes write at
most two messages in one cycle, always for different sessions, so a FIFO
takes at most one write per cycle. A gate cancel of the walk is one of these
writes. A message *starts*
when its first beat is presented with ``egress_tvalid`` high. Once a message
has started it always completes. Its beats are presented in consecutive
cycles as ``egress_tready`` allows, with ``tvalid`` held high from the first
beat to the last.

When a strategy message starts, its ack is written to the response path with
the stamp of its lane decision, and its deadline timer starts. A gate cancel
gets no response. A beat *leaves* when it is accepted. The session credit of a
message returns in the cycle in which its last beat is first presented, and
its CRC-32 is pushed into the session's in-flight FIFO when that beat leaves,
which is later when ``egress_tready`` is low.

A session holds back its next start while the echo comparator holds it (see
`Echo comparison`_), while its queue of 4 acks waiting for the response mux
is full, which happens only when a response port is congested, while a
dead entry ahead of it has not been removed (see `Killed messages`_), and
while ``ack_timeout`` is not 0 and either its start queue in either wheel is
full or a wheel sweeps (see `Ack-deadline wheel`_). No other condition delays
a start. A kill state that changes in cycle *K*
blocks every first beat not yet presented and marks entries dead in *K*, so
no new message of the scope starts from *K* + 1.

Killed messages
---------------

A message in the egress path belongs to the same scopes as in its lane. A
scope is *closed* to a message when the scope is tripped, or when it is
cancel-only and the message is a new order or a replace. Gate cancels are
never closed. A *dead* entry is a queued message that will not be sent. An
entry becomes dead in one of two ways:

* When a lane writes a message whose scope is closed in the write cycle, the
  message is written into its session's egress FIFO like any other, into the
  entry that its grant's credit reserved, and is dead from that cycle.
* When a scope becomes closed, every message of the scope that is queued and
  has not started is marked dead in the same cycle.

Both kinds are handled alike from then on. A dead entry keeps its session
credit until it is removed from the FIFO without being sent. It gets one
KILLED reject and one unwind. The reject is stamped with the cycle in which
the entry became dead: its write for a message written dead, otherwise its
marking. Neither leaves in that cycle. From the cycle after, the egress
mux passes the reject into the KILLED queue of the message's session and the
unwind into the unwind queue, by the rules below, and the KILLED queue offers
the reject to the response mux (see `Response order`_). With nothing else
waiting, the reject of a message that becomes dead in cycle *K* enters
the KILLED queue in *K* + 1 and is written into the response FIFO in *K* + 2,
so its first beat is out in *K* + 4. Its unwind enters the unwind queue in
*K* + 1 and is offered to the lanes from *K* + 3.

One unwind queue feeds both lanes, and each unwind goes to the lane of its
message's handle (see `Routing`_). The unwind undoes the message's commit as
listed under `Order lifecycle`_. Tokens taken from the rate buckets are not
given back.

A dead entry stays in its egress FIFO while its reject and unwind are passed
on, which can happen in any order and anywhere in the FIFO. It reaches the
head in the latest of these cycles: the cycle after its write, and, when an
entry is ahead of it, the cycle in which that message's last beat is first
presented, or the cycle after that dead entry is removed. It is removed in the
first cycle in which it is at the head and both its reject and its unwind
were passed on in earlier cycles, and its credit returns in the next cycle.
The entry behind it can be at the head from the next cycle. A dead entry
written into an empty FIFO in cycle *K* is therefore removed in *K* + 2 at
the earliest, and its credit returns in *K* + 3.

Each session has a KILLED queue of 2 rejects. In each cycle that begins with
fewer than 2 rejects in it, the queue takes the reject of this session's dead
entry nearest the head of the FIFO whose reject has not yet been passed on.

The unwind queue holds 3 unwinds, one at its input in the egress mux and two
at its output in front of the lanes. In each cycle that begins with fewer
than 3 unwinds in it, the egress mux puts into it the unwind of one dead
entry, from the sessions in round-robin order. The order starts at the
session after the one whose dead entry was served last (session 1 after
reset), and within a session the entry nearest the head of the FIFO goes
first.

A reject or unwind that leaves a full queue in a cycle makes room from the
next cycle. Marking and the blocking of starts do not wait for rejects or
unwinds, so the kill bound is not affected.

Starts held by dead entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A start waits while a dead entry is at the head of its FIFO. Take a message
*X* with *n* dead entries ahead of it and no unsent live one, where *n* is at
most 7 because the FIFO holds 8. Let *K* be the latest cycle in which one of
those entries became dead, or in which the session offered a response, or the
unwind queue offered an unwind to the lanes, that was not taken. When from
*K* + 1 on nothing else holds *X* (see `Egress FIFOs`_) and ``egress_tready``
is high, the first beat of *X* is presented by cycle *K* + 4\ *n* + 4, which
is *K* + 32 at most. The figure follows from these rates:

* The unwind queue can take one unwind in every cycle from *K* + 1, or from
  *K* + 2 when it held 3 unwinds in *K*, because the unwind the lanes take in
  *K* + 1 makes room only from the next cycle. The round robin serves the
  session at least once in every 4, so the unwinds of the *n* entries are
  passed on by *K* + 4\ *n* + 1.
* The session offers one response per cycle, and a KILLED reject at least
  every other cycle while its KILLED queue holds one. Up to 2 rejects of
  other entries can be in the KILLED queue already, so the *n* rejects are
  passed on by *K* + 2\ *n* + 1, before the unwinds.
* The last of the *n* entries is removed in the cycle after both are passed
  on, *X* is at the head in the next cycle, and its first beat is presented
  in the cycle after that.

The figure is reached when the unwind queue is full in *K*, *X*'s session
was the one served last, and each of the other three sessions has *n* dead
entries of its own. The *i*-th unwind of *X*'s session then goes into the
queue in *K* + 4\ *i* + 1, and with *n* = 7 the first beat of *X* is
presented in *K* + 32.

When the response mux or the lanes do not take at once, the hold grows by the
cycles they wait. A response always finds room in its port's response FIFO,
because its message holds a response credit, and the round robin of
`Response order`_ serves every session in turn. An unwind ranks below only
drop-copy records, which come at most one every 4 cycles, missed-deadline
reports, which go only in even cycles, and table commands that have waited 8
cycles (see `Bounds`_). It also waits for operations on its handle (see
`Operations on one handle`_), and of these only drop-copy records can hold it
for an unbounded time.

The hold therefore has no bound only while the unwind at the head of the
unwind queue is held by drop-copy records on its handle. A single record is
enough. It holds the unwind from the cycle after its token beat is accepted,
however long the stream then stalls before its last beat, until the record
has passed the 4 stages after select. Records on the handle that follow one
another closely hold it for as long as they come. The unwinds are selected in
the order in which they enter the queue, so the queue fills behind the held
unwind and no further unwind of any session is passed on. A dead entry whose
unwind has not been passed on then stays in its FIFO, and every session with
such an entry at its head, or that reaches one, starts nothing, including
gate cancels. The mass-cancel walk reads no handle while an unwind is
offered, so it writes no gate cancel either. A session goes on sending until
such an entry reaches its head. Once the record has been selected and
has left the 4 stages after select, the unwind is selected and the dead
entries drain at the rates above.

Response order
--------------

Each port has one response FIFO of 8 messages. It is fed by seven sources:
the port's framer, the two lanes, and the egress mux of each of the four
sessions, which writes acks and KILLED rejects. The two lanes write at most
two rejects in one cycle, always for different ports, so a port's FIFO takes
at most one lane reject per cycle. The response credit guarantees it space.

Every strategy message except a well-formed heartbeat gets exactly one
response, which is one of:

* a framer reject;
* a lane reject;
* an ack, when it starts on its session;
* a KILLED reject from the egress mux.

Responses from one source to one port keep the order of the events that
produce them. The framer's rejects follow the framer's decisions, and the lane
rejects of one port follow their decisions, in both lanes. A session's egress
mux writes acks in start order and KILLED rejects in the order in which they
enter its KILLED queue, and a KILLED reject can overtake an ack of an earlier
message. Between sources the order is free, so a lane reject can overtake an
earlier message's ack. Match responses to messages by type and sequence
number.

Each session offers the response mux one response at a time, from its ack
queue or its KILLED queue (see `Killed messages`_). An ack can be offered
from the cycle in which its message starts, and a KILLED reject from the
cycle after it enters the KILLED queue. When only one queue holds a response,
its oldest is offered. When both do, the session offers from the queue it did
not take from last, which is the ack queue after reset. An offered response
stays offered until the response mux takes it.

In each cycle a port's response FIFO takes the lane reject for the port, when
there is one. Otherwise it takes one of the responses offered to it by the
port's framer and the four sessions, round robin in the order framer, session
0, 1, 2 and 3, starting at the source after the one taken last (session 0
after reset). A response is written in the cycle in which it is taken, and
its first beat is out 2 cycles after it is written when the FIFO holds
nothing ahead of it and the response stream is not stalled.

A port whose response stream stalls holds back only its own ingress, once its
credits are used up.


Echo comparison
===============

Each session's encoder returns a copy of each message it sent on the echo
stream, as one echo message per ``tlast``. The comparator checks that the
echoes match what was sent, in order.

For each message that leaves a session, its CRC-32 is pushed into the
session's in-flight FIFO (64 entries) when its last beat leaves. The CRC is
zlib's ``crc32()`` over the message bytes, in the byte order given under
`Conventions`_. The CRC of each echo message is computed the same way and
compared with the head of the FIFO and with the entry after it.

=============================== =========================== ================
Echo                            Action                      Trip cause
=============================== =========================== ================
Matches the head                Head popped
Matches the next entry only     Both popped                 ECHO_MISSING
Matches neither                 Nothing popped              ECHO_MISMATCH
Arrives with the FIFO empty     Nothing popped              ECHO_EXTRA
(none) Head's age reaches       None before the flush       ECHO_MISSING
``echo_timeout``
=============================== =========================== ================

An entry's age counts from the cycle it was pushed. An ``echo_timeout`` of 0
turns ageing off. Ageing in cycle *c* uses the value the register holds in
cycle *c* - 3, both to turn ageing on or off and as the timeout, so a write
whose later handshake is in cycle *h* applies to ageing from cycle *h* + 5.
The drain after a trip uses the value the register holds in the trip cycle.
The scope of an echo cause is the session, and the cause cycle is the cycle
in which the echo's last beat is accepted, where the echo is also compared.
For ageing it is the first cycle in which the head's age is at least the
timeout in use and the entry was already the head in the cycle before, unless
an echo finishes in that cycle. For this rule an entry is the head from the cycle
after its push.

After an echo trip in cycle *c* with timeout *T*, the comparator holds starts
on the session and drains for late echoes: echoes whose last beat is accepted
up to cycle *c* + *T* + 2 are dropped without comparison (they still feed the
echo watchdog). At the end of cycle *c* + *T* + 2 it empties its FIFO, except
for an entry pushed in that cycle, which stays. It then lifts the hold, and its
echo cause is clear from cycle *c* + *T* + 3, so the session can be reset.
The comparator also holds starts while 62 or more entries are in
flight, so that a message still finishing and one more start always fit.

``echo_tready`` is high whenever initialization is done.


Kill controller
===============

Scopes
------

There are 53 scopes.

=========== ========== =======================================================
Scope       Number     Closes
=========== ========== =======================================================
Port *p*    0 to 15    Messages from port *p*
Account *a* 16 to 47   Messages of account *a* (number 16 + *a*)
Session *s* 48 to 51   Messages for session *s* (number 48 + *s*)
Global      52         Every strategy message
=========== ========== =======================================================

Each scope is in one of three states, and after reset all scopes are armed.

=========== ====== ===========================================================
State       Code   Effect
=========== ====== ===========================================================
ARMED       0      Open
TRIPPED     1      Closed to every strategy message
CANCEL_ONLY 2      Closed to new orders and replaces, open to cancels
=========== ====== ===========================================================

Each scope also has a kill action, inhibit only (0) or cancel-on-kill (1). The
action is read when the scope trips.

Trip causes
-----------

=========================== ===== ================================ ===========
Cause                       Code  Raised by                        Scope
=========================== ===== ================================ ===========
MANUAL_DESK                 0x01  TRIP write on the desk port      Written
MANUAL_SAFETY               0x02  TRIP write on the safety port    Written
WDOG_PORT                   0x03  Port watchdog expiry             The port
WDOG_DESK                   0x04  Desk watchdog expiry             Global
WDOG_SAFETY                 0x05  Safety watchdog expiry           Global
WDOG_DROPCOPY               0x06  Drop-copy watchdog expiry        Global
WDOG_ECHO                   0x07  Echo watchdog expiry             The session
WDOG_REFPRICE               0x08  Reference-price watchdog expiry  Global
ECHO_MISMATCH               0x09  See `Echo comparison`_           The session
ECHO_MISSING                0x0A  See `Echo comparison`_           The session
ECHO_EXTRA                  0x0B  See `Echo comparison`_           The session
DC_UNKNOWN_TOKEN            0x0C  See `Anomalies`_                 Global
DC_FIELD_MISMATCH           0x0D  See `Anomalies`_                 Account
DC_OVERFILL                 0x0E  See `Anomalies`_                 Account
DC_ACK_DEADLINE             0x0F  See `Anomalies`_                 Account
MEMORY_ERROR                0x10  See `What an uncorrectable word  Global
                                  does`_
=========================== ===== ================================ ===========

Every trip sets its scope to TRIPPED, whatever its state, changes the nonce
and writes a record into the event ring. A trip of a scope that is already
tripped does the same. When several trips arrive in one cycle all are
applied, the nonce changes once, and their records are written in the order
given under `Event ring`_.

A scope's cause has *cleared* when every watchdog and echo source that maps
to the scope is clear:

=========== ==================================================================
Scope       Sources that must be clear
=========== ==================================================================
Port *p*    Watchdog *p*
Account     None, so an account's cause is always clear
Session *s* The echo comparator of session *s* and watchdog 19 + *s*
Global      Watchdogs 16, 17, 18 and 23, and MEM_ERROR not held
=========== ==================================================================

Manual and drop-copy causes therefore clear at once, and MEMORY_ERROR when the
desk clears MEM_ERROR. An echo comparator is
clear except from the cycle after its trip until it has emptied its FIFO. A
watchdog is clear except from its expiry until its source's next heartbeat or
until its timeout is set to 0.

Kill bound
----------

No strategy message of a tripped scope starts on egress more than 8 cycles
after the cycle of the trip cause. A message that has started completes. The
cause cycles are:

================ =============================================================
Cause            Cause cycle
================ =============================================================
Manual           The cycle in which both the TRIP write's address and data are
                 accepted
Watchdog         The cycle in which the count reaches the timeout
Echo             The cycle the echo's last beat is accepted, or the cycle the
                 head's age reaches the timeout
Drop copy        The record's lane decision cycle
Missed deadline  The report's lane decision cycle
Memory error     The lane decision cycle of the operation that met the word
================ =============================================================

The path is counted register by register from cause cycle *c*.

====== =======================================================================
Cycle  Register
====== =======================================================================
c      The cause is detected in its unit (write handshake, count equal to the
       timeout, echo CRC final, lane decision made)
c+1    The unit's trip request register (for a manual trip, decoded from the
       held write; for a watchdog, its registered expiry pulse)
c+2    The kill controller's cause register
c+3    The scope state registers, which are the kill state seen by the lanes
       and the egress mux, and drive ``session_inhibit``
c+4    Egress: the dead marks of the scope's queued entries, set in the
       marking cycle c+3 that their KILLED rejects carry as stamp, and the
       start of every unstarted message of the scope blocked
====== =======================================================================

A trip request presented to the kill controller therefore changes the kill
state 2 cycles later. Each lane presents its trip requests (drop-copy
anomalies and missed deadlines) in the decision cycle itself, so for these
causes every later step comes one cycle earlier. Both lanes can present one
in the same cycle, and both are applied and recorded (see `Event ring`_).
A MEMORY_ERROR trip follows the table above although a lane decision raises
it: its trip request register is at *c* + 1, the lanes see it from *c* + 3,
and no new message can start from *c* + 4. Where this document speaks of lane
causes it means drop-copy anomalies and missed deadlines, and MEMORY_ERROR is
timed as the causes outside the lanes. The first cycle in which no new
message of the scope can start is *c* + 4,
which leaves 4 cycles of the 8-cycle bound in hand. The lanes see the new
kill state from *c* + 3 and reject later messages of the scope with KILLED. A
message that a lane passed earlier is written into the FIFO dead, stamped with
its write cycle (see `Killed messages`_).

Mass-cancel walk
----------------

When a scope with the cancel-on-kill action trips, it joins the set of walked
scopes. The walk starts once every unwind from that trip's flush has passed
through the lanes, so every live order of the scope it reads has been sent or
has started.

There is one walk for both lanes. It reads the order table in handle order
from handle 0 up to 2 x max(*U0*, *U1*) - 1, with *UL* the never-used counter
of lane *L*, which covers every handle either lane has allocated since reset.
Each read goes through the lane of its handle, and the walk offers one read at
a time. A read of a handle at or above its own lane's
counter finds the handle free, whatever its entry RAM holds, and writes
nothing. For each live order that belongs to
a walked scope, whose cancel_gate is clear, and whose ``cancels`` is 0 or
whose cancel_expired is set, it writes a gate cancel into the order's session
FIFO. The walk so sends a gate cancel over lost strategy cancels, but never
over its own. A lost gate cancel keeps cancel_gate set until every cancel of
the order is answered, so no later walk cancels that order again. While
``cancels`` is below 3 you can cancel it from the strategy, with one of its
scopes set to cancel-only. With 3 cancels outstanding and all expired, the
gate can send no further cancel, so you must cancel the order at the exchange
another way. Its handle is held until the answers come or the order is
finished and released. A gate
cancel takes its session credit ahead of any grant. When the session has no
free credit, the walk leaves the order for its next pass and goes on, so one
stalled session never holds up the others. Writing a gate cancel counts in the
entry's ``cancels`` like any cancel and sets its cancel_gate.

The walk offers its reads in these cycles:

* Let *j* be the latest cycle in which a trip request reached the kill
  controller (*c* + 1 of the kill path, or *c* for a lane cause). The walk
  *resumes* in the first cycle *r* from *j* + 7 in which no trip request
  arrives, no read of the walk is still in the lanes (a read selected in *x*
  leaves at the end of *x* + 8) and the egress mux held no unwind in cycle
  *r* - 1. Its next read is offered from *r* + 1.
* After the read of handle *h* is selected in cycle *x*, the next read is
  offered from *x* + 1. It names *h* + 1, or handle 0 when *h* + 1 equals
  2 x max(*U0*, *U1*) with the counters as they stood in cycle *x* - 1.
* A pass ends when its next read would name the handle at which it began.
  When its last read is selected in cycle *x*, the next pass resumes in
  *x* + 10 at the earliest, under the rule above, and offers its first read
  from *x* + 11.

The walk's first pass begins at handle 0. A pass that begins after a scope
joined begins at the handle the walk had reached.

The walk repeats passes. A session's walk is *complete* after one full pass
that left no order of that session. When a scope joins during a walk, every
session's walk becomes incomplete again, and the walk must cover every handle
once more from its current position before any session can complete. A full
order table has no effect on the walk, because the walk allocates no handles.
Gate cancels are sent whatever the session's mode and scope states.

The walk ends when every session is complete. With a non-zero ``walk_timeout``
the walk also gives up once ``walk_timeout`` cycles have passed since the last
cancel-on-kill trip joined it, counted from the cycle in which that trip
changes the scope state (*c* + 3 of the kill path, or *c* + 2 for a lane
cause), with the ``walk_timeout`` in force when that trip joined. The walk
then issues no further reads and ends as soon as the reads that the lanes have
already taken have returned. A read taken before that point can still write
its gate cancel, and gate cancels already written are sent. The orders that
the walk has not cancelled stay live at the exchange, so you must take them
out another way. With a ``walk_timeout`` of 0 only completion ends the walk.

A cancel-on-kill trip that joins after the walk has given up, while its last
reads are still in the lanes, keeps the walk running like any other join. Its
timeout restarts from that trip's state change, every session's walk becomes
incomplete again and every handle is read once more. The same holds for a
trip whose scope state changes in the first cycle in which the walk would
otherwise have ended, so ``STATUS[2]`` does not fall and the new scope is
walked before it can be reset.

When the walk ends the set of walked scopes is cleared. While it runs, a
two-key reset of a walked scope is refused (see `Two-key reset`_), so every
walked scope stays TRIPPED until the walk has ended.

A trip of any scope while the walk runs holds back further reads until the
unwinds of that trip's flush have passed through the lanes, because a read
that overtook such an unwind could cancel an order that is never sent.
``STATUS[2]`` is high from the first cancel-on-kill trip until the walk ends.

Hardware inhibit outputs
------------------------

``session_inhibit[s]`` is high while the block is in reset and until the cycle
after its initialization is done. After that it is high while session scope
*s* or the global scope is TRIPPED and, for that scope, one of these holds:

* its kill action is inhibit only;
* the walk is complete for session *s* and every gate cancel it wrote for
  session *s* has left the FIFO;
* ``walk_timeout`` cycles have passed since the scope's latest trip, with the
  ``walk_timeout`` in force at that trip (never, with a timeout of 0).

For the inhibit-only action the output rises together with the scope state,
in cycle *c* + 3 of the kill path (*c* + 2 for a lane cause). Otherwise it
rises within 2 cycles of its condition being met. It falls together with the
scope state when the scope leaves TRIPPED.

While the scope is TRIPPED the output follows these conditions. A
cancel-on-kill trip of any scope makes every session's walk incomplete again,
so an output that was high only for a completed walk falls in the cycle after
that trip's state change. It rises again within 2 cycles of the session's walk
completing once more and its gate cancels leaving. This lets the gate cancels
of the new scope reach the exchange instead of waiting at the encoder, where
they would hold session credits and keep the walk from completing. The gate
keeps the tripped scope closed while the output is low, so only gate cancels
are sent for the session. An output that is high for the inhibit-only action
or for the timeout stays high until the scope leaves TRIPPED or trips again
with cancel-on-kill.

Two-key reset
-------------

A tripped scope can be returned to service only by both control ports
together:

1. Each port writes RESET_KEY with the scope number in ``[31:24]`` and the
   current nonce in ``[23:0]``.
2. The second key must be accepted at most ``reset_window`` cycles after the
   first (with 0, in the same cycle), name the same scope, and arrive while
   the scope is TRIPPED, its cause has cleared and it is not in the set of
   walked scopes of a running mass-cancel walk.

The scope then becomes CANCEL_ONLY, the nonce changes, both keys are cleared
and an event ring record is written. The scope state changes 3 cycles after
the second key is accepted, as it does after a TRIP write. The desk then
re-arms the scope with an ARM write, which moves it from CANCEL_ONLY to ARMED
3 cycles after the write is accepted.

The nonce is 24 bits, starts at 0 after reset and rises by 1 in every cycle
with any trip or reset. Each port holds at most one key. A key reaches the
kill controller in the cycle after its write is applied, and it is compared
with the nonce at the start of that cycle. A key with the wrong nonce is
discarded, a new key from the same port replaces the old one, and every held
key is discarded when the nonce changes or its window expires. The window
expires in the first cycle that is more than ``reset_window`` cycles after the
key reached the kill controller, by the value of RESET_WINDOW in force in that
cycle. A write of RESET_WINDOW therefore applies to keys already held, and a
later rise of the window does not bring back a discarded key. When the second
key finds the scope not tripped, its cause not cleared or the scope walked,
the reset is refused and both keys are cleared.

A trip of any scope that reaches the kill controller in the same cycle as the
second key wins, and the reset is refused. A trip reaches it in cycle *c* + 2
of the kill path (*c* + 1 for a lane cause), so a TRIP write accepted in the
same cycle as the second key wins, and one accepted a cycle later does not.

A walked scope is refused for as long as the walk runs because a reset would
reopen the scope to cancels and, after the ARM, to new orders while gate
cancels for its orders are still being written. The walk ends by completion or
by ``walk_timeout`` (see `Mass-cancel walk`_). A pair of keys whose second key
is written after a read of ``STATUS[2]`` has returned 0 is no longer refused
for the walk.


Ack-deadline wheel
==================

Every new order, replace and cancel the gate sends, gate cancels included,
expects an answer from the exchange. Timer wheels time each outstanding
request from the cycle its message starts on egress. Each handle has two
timers, one for its new order or replace request and one for its newest
cancel.

There is one wheel per lane, and wheel *L* holds the timers of lane *L*'s
handles only. The two wheels are alike, run the same ticks and work apart
from each other, and everything below describes one wheel with its own
start queues, unlinks, bucket walk and reports. A wheel names timers by the
local index of their handle, and its reports go into its own lane.

When a message starts, the egress mux reports the handle and the kind of
timer on its session's start queue of the wheel of the handle. The wheel
links the handle's timer into the bucket of its due time (the start cycle
plus ``ack_timeout``) through per-timer previous and next pointers and stores
the due time. When a lane clears a request, or lowers an order's cancels to
0, it unlinks that timer in its own wheel at once, so a wheel never holds a
timer with nothing outstanding and never delays a free. Such an answer that arrives while
its start is still queued, or in the cycle the start enters its queue,
withdraws the start. An answer that leaves cancels above 0 sends no unlink,
because the timer then times the newest cancel.

Timer state
-----------

Everything the wheel keeps for a timer is held in RAM words addressed by the
timer, never in flops. Only the head-valid bit of each bucket is a flop. The
state and previous RAMs are split into 4 banks by the low timer bits, so that
a sweep can clear 4 words of each per cycle. The bucket head and bucket lap
RAMs have a word for each of the 1,024 buckets.

============== ============================================================
RAM            Word
============== ============================================================
State          Linked bit, head mark, due tick and bucket of the timer
Next           Valid bit, next timer in the bucket and that timer's head
               mark
Previous       Previous timer in the bucket and a head mark
Bucket head    First timer of the bucket and its head mark, one word per
               bucket
Bucket lap     A lap not after that of any timer of the bucket, 16 bits, one
               word per bucket (see `Bucket laps`_)
============== ============================================================

Every RAM of a wheel has a word for each of the HANDLE_DEPTH timers of its
lane's HANDLE_DEPTH/2 handles, so all of them can be linked at once, as they
are when the lane's half of the order table is full and every handle has a
request and a cancel outstanding.

A timer is linked when the linked bit of its state word is set. A linked
timer is the head of its bucket when the head mark of its previous word
equals the head mark of its state word. A link sets the new timer's state
mark equal to the mark it finds in the timer's previous word, and writes the
old head's previous word with the opposite of the old head's mark, which the
bucket head word carries. A removal writes the following timer's previous
word with that timer's mark, which the removed timer's next word carries,
when the removed timer was the head, and with the opposite mark otherwise.
In this way no operation writes two words of one RAM.

Operations
----------

The wheel issues at most one operation per cycle: a link, a removal, or a load
or step of the bucket walk. What to issue is decided from the state at the
start of the cycle. The operation reads every word it needs in its issue cycle
and acts on what it read in the next cycle, its write stage, where it also
writes. A word written in the cycle it is read is forwarded to the reader, so
the write stage always sees the state left by the operation before it.

In each cycle in which the wheel runs, it issues the first of these that
applies:

1. a removal for the oldest queued unlink;
2. a link of the timer the walk has just moved;
3. a link for a start, unless it is the walk's turn and the walk is ready;
4. the next action of the walk.

The turn passes to the walk whenever a start is issued and back to the starts
after every action of the walk. It is the starts' turn after reset. Turning
the wheel off and on keeps the turn (see `Turning the wheel off`_).

A start is captured in its start cycle and can be issued from the next cycle.
Each session's queue offers its oldest start, and the sessions that offer one
are served round robin, beginning with the session after the last one issued
(session 0 after reset). A session whose start is in its write stage offers
nothing, so one session issues a start at most every other cycle. A withdrawn
start that heads its queue at the start of a cycle is dropped in that cycle,
in which its session offers nothing. That cycle can be the write stage of the
start's own first issue, when an unlink withdrew a restarted start in the
cycle of that issue, and the session then offers nothing in that one cycle
only.

A drop-copy record that clears a request, or lowers ``cancels`` to 0, while
the expired bit is clear sends an unlink of that timer to the wheel of its lane 2 cycles after
its decision, which is cycle *c* + 11 for a record whose last beat is accepted
in cycle *c*. No other lane operation sends one. The unlink withdraws the
timer's queued starts, its waiting reports and a pending relink of it at the
end of its arrival cycle. What the wheel issues in that cycle, and the report
it offers, are therefore chosen as if the unlink had not arrived, though a
step of the timer in its write stage in that cycle makes no report (see
below). A start captured in that cycle is queued already withdrawn. The unlink
is queued when the wheel runs and can be issued from the next cycle.

The walk is at a tick *W* and is ready in a cycle in which no load or step is
in its write stage, no moved timer waits to be linked, and one of these holds:

* it has not loaded the bucket of *W*, and *W* is not after the current tick;
* it has loaded the bucket and has no cursor, or it has a cursor and fewer
  than 4 reports are queued. A withdrawn report counts until it is dropped.

============================== ======================================== ==========
Walk state                     Action                                   Cycles
============================== ======================================== ==========
Bucket of *W* not loaded, and  Load. The write stage bypasses the       2
it holds a timer or a link     bucket when it holds a timer and its
aimed at it is in its write    lap is after the lap of *W*: *W*
stage                          advances by one and the bucket is no
                               longer loaded. Otherwise it sets the
                               cursor to the bucket's first timer
Bucket of *W* not loaded and   Skip. *W* advances by one                1
empty
Bucket loaded, cursor on a     Step on that timer                       2, or 3
timer                                                                   when it
                                                                        moves the
                                                                        timer
Bucket loaded, no cursor       End. *W* advances by one, the bucket is  1
                               no longer loaded, and the bucket's lap
                               takes the walk's running lap (see
                               `Bucket laps`_)
============================== ======================================== ==========

The cycles are those the walk takes when nothing else is issued. A load or
step leaves the next cycle free for a start or a removal at no cost to the
walk, but a start or a removal issued in a cycle in which the walk is ready
delays the walk by one cycle. A skip or an end issues no operation, and
nothing else is issued in its cycle.

Whether a timer is linked is known only in the write stage, which acts as
follows.

=========================== =============================== ===================
Operation                   Timer found linked              Timer found not
                                                            linked
=========================== =============================== ===================
Link of a start             Removed. The start stays at the Linked. The start
                            head of its queue and is issued leaves its queue
                            again like any start, so a
                            restart takes two operations
Link of a moved timer       Nothing (the timer has been     Linked
                            started again)
Removal                     Removed                         Nothing
Step, due tick not after    Removed and reported            Nothing
*W*
Step, due tick after *W*    Removed and moved. The link     Nothing
and its bucket not that of  into its own bucket goes ahead
*W*                         of starts and the walk
Step, due tick after *W* in Passed. The cursor moves to the Nothing
the bucket of *W*           next timer, and the walk's
                            running lap takes the timer's
                            lap when it is none or the
                            timer's lap is earlier
=========================== =============================== ===================

A step removes its timer without a report or a move when an unlink of that
timer is queued or arrives in the write stage. A removal of the cursor's
timer, by any operation, moves the cursor to the next timer of the bucket, so
the step of a timer removed in the meantime does nothing and the walk goes on
at the next.

A link issued while the walk is at tick *W* goes into the bucket of the
timer's due tick when that tick is after *W*. Otherwise it goes into the bucket
of *W* + 1 when the walk has loaded the bucket of *W*, and into the bucket of
*W* when it has not. The bucket counts as loaded from the cycle after the load
is issued, which is the load's write stage, until the walk ends the bucket. A
link issued in the load's write stage therefore goes into the bucket of
*W* + 1, although the cursor is set only at the end of that cycle. Every link
puts its timer at the head of the bucket, so the walk meets the timers of a
bucket in the reverse of the order in which they were linked.

The following cases follow from these rules.

* An unlink and a start of the same timer in adjacent cycles are applied in
  the order in which the wheel issues them. An unlink that arrives while the
  start is queued, or in the cycle it is captured, withdraws it. An unlink
  that arrives after the start was issued for the last time is issued after
  it and removes the timer it linked.
* A restarted start stays at the head of its queue until its second issue.
  An unlink that arrives in the cycle of the first issue or later, but before
  the second issue, withdraws the start, so the timer stays removed.
* A report still waiting for a lane slot is withdrawn by an unlink of its
  timer. In the unlink's arrival cycle, though, a report that heads the queue
  is still offered and can be selected. The lane then decides it after the
  record that cleared the request and discards it without a trip. A report
  not selected in that cycle is dropped in the next, in which nothing is
  offered.

Bucket laps
-----------

A timer that is not yet due, because its timeout is longer than the wheel
span of 262,144 cycles, waits in its bucket while the walk comes round one or
more times. So that the walk does not step over it on each of those rounds,
every bucket keeps a lap that is not after the lap of any of its timers, and
the walk bypasses a bucket whose lap has not come in one action.

The lap of a tick *k* is floor(*k* / 1024) mod 2^16, the bits of a due tick
above its bucket, and the walk's lap is the lap of *W*. Lap *a* is after lap
*b* when (*a* - *b*) mod 2^16 lies between 1 and 2^15 - 1. The lap of a timer
is the lap of its due tick. Each bucket's lap is one 16-bit word of the
wheel's bucket lap RAM. The walk also keeps a running lap, which is either
none or one lap, for the bucket it has loaded.

A link writes the lap in its write stage, when it finds its timer not linked:

* into the bucket that the walk has loaded, whatever its head-valid bit,
  the lap is not written. The walk's running lap takes the timer's lap when
  it is none or the timer's lap is earlier;
* into another bucket whose head-valid bit is clear, the lap becomes the
  timer's lap, whatever the word held before;
* into another bucket whose head-valid bit is set, the lap becomes the
  timer's lap when that is earlier, and is otherwise kept.

The bucket counts as loaded as in `Operations`_, from the load's write stage
up to and including the cycle of the end, so a link in its write stage in the
end's cycle lowers the running lap that the end writes. A removal, by an
unlink, a step or a restart, never writes a lap. A lap that is earlier than
every timer of its bucket only makes the walk load the bucket once more,
step over its timers and write their earliest lap at the end. This happens
when the timer that set the lap is answered in the last (``ACK_TIMEOUT`` mod
262,144) cycles before it would fall due, after a later timer joined its
bucket.

A load reads the bucket's lap in its issue cycle, together with the bucket
head, and a link in its write stage in that cycle is seen by the read. In the
load's write stage the walk bypasses the bucket when the bucket's head-valid
bit is set in that cycle and the lap read is after the walk's lap. It leaves
every timer of the bucket linked and the lap as it is, sets no cursor and
advances *W* by one, so that it can load the next bucket from the cycle after
the write stage. Otherwise it sets the cursor as before, or no cursor when the
head-valid bit is clear, and its running lap to none. Each step that passes a
timer lowers the running lap to the timer's lap, or sets it when it is none,
as does each link into the loaded bucket as above. The end of the bucket
writes the running lap into the bucket's lap when it is not none, and a link
issued after the end reads the written lap. When it is none the bucket holds
no timer that the walk has met or that was linked while it was loaded, and
its lap is left as it is.

Reset and a stop of the wheel (see `Turning the wheel off`_) clear every
head-valid bit, and the first link into each bucket afterwards sets its lap.
A lap word is used only while its bucket's head-valid bit is set, and every
link that sets that bit writes the word or, in the loaded bucket, the running
lap that the end writes. The sweep therefore does not write the lap RAM, and
a word that no link has written since reset is never used. A load that a
restart aimed at an empty bucket brings about reads such a word, finds the
head-valid bit clear and ends the bucket without using it.

Because every lap is written from timers linked into its bucket, a bucket's
lap is never after the lap of any of its timers, and a loaded bucket's
running lap is never after the lap of a timer that the walk has passed or
that was linked while it was loaded. A timer that is due when the walk is at
tick *W* is either in the bucket of its own due tick, which is then the
bucket of *W* with a lap not after the walk's, or was linked behind the walk
with a due tick not after the walk's tick at the link. Either way its
bucket's lap is not after the walk's lap when the walk reaches the bucket, so
the walk never bypasses a bucket that holds a due timer.

The compare is modulo 2^16, and it is exact while every lap it meets lies
within 2^15 - 1 laps of the walk's. Since ``ACK_TIMEOUT`` is a 32-bit
register, a timer's due tick is at most floor((2^32 - 1 + 507) / 256) =
2^24 + 1 ticks after the tick of the cycle it starts in, so its lap is at
most 2^14 + 2 laps after the lap of that tick, for every value of the
register, 0xFFFF_FFFF included. The walk is never more than a few ticks
behind the clock, so the lap of any running timer lies well inside the
compare's range. A lap can be earlier than the walk's only while its bucket
waits for the walk's next load of it, which comes within one lap, and the end
of that load then writes it again when a timer stays. Due ticks themselves
are compared modulo 2^26, as below.

Buckets and reports
-------------------

The wheel counts time from the release of its reset. Tick *k* is the 256
cycles that begin in cycle 256 *k* + 2, with cycles numbered as under `Reset
and initialization`_, and its bucket is *k* mod 1024. Turning the wheel off and
on and the sweep do not move the ticks.

A message that starts on egress in cycle *E*, while ``ACK_TIMEOUT`` holds *T*,
is due in cycle *d* = *E* + *T*. A write of ``ACK_TIMEOUT`` holds from the
cycle in which its ``bvalid`` rises. The timer's due tick is *D* = floor((*d*
+ 250) / 256), which is the first tick whose fourth cycle, 256 *D* + 5, is not
before *d*. A start therefore links its timer into bucket *D* mod 1024, or
into the next bucket the walk reaches when the walk has already gone beyond that
bucket.

The walk takes the ticks in order and may load the bucket of tick *W* from the
first cycle of *W*. Once it has ended a bucket, it waits for the next tick. On
an idle wheel it therefore loads the bucket of tick *D* in cycle 256 *D* + 2,
or one cycle later when a start or a removal takes that cycle, steps the
bucket's first timer in 256 *D* + 4 and reports it in 256 *D* + 5. For a
timer linked into the bucket of its own due tick, that is between *d* and
*d* + 255. Each
further timer of the bucket, due or not, takes two more cycles. A timer that is
not yet due, because its timeout is longer than the wheel span of 262,144
cycles, is stepped over, at two cycles, only when the walk loads its bucket
because the bucket's lap is not after the walk's (see `Bucket laps`_). A
bucket whose lap is after the walk's is bypassed in one load, which takes the
wheel's issue cycle and, with its write stage, two cycles of the walk, the
second of them free for a start or a removal. A timer is found not yet due
in another bucket than its own only when the walk has fallen about 2^32 cycles
behind the clock, because due ticks are compared modulo 2^26, and the
report slots of the lanes rule that out.

A report is queued in the write stage of its step and is offered to the
wheel's lane from the next cycle while it heads the report queue, which holds
4 reports. A withdrawn report that reaches the head is dropped in one cycle,
in which nothing is offered. Reports rank directly after drop-copy records,
and the lane selects a report in the first cycle, from then on, in which all
of these hold:

* no drop-copy record is selected into its lane (a record whose last beat is
  accepted in cycle *c* is selected in *c* + 3);
* the cycle is even, counted as under `Reset and initialization`_;
* no operation on the report's handle is in the 4 stages after select of its
  lane, and no drop-copy record on that handle will enter within 4 cycles, as
  under `Operations on one handle`_.

No table command, unwind, walk read or strategy message takes a report's
cycle, none that names the report's handle is selected while the report is
offered, and a slot table write does not keep a report out of the cycle after
it. The reports of the two lanes can be selected in the same cycle, and
neither lane's reports depend on the other lane.

Only records of types 1 to 7 with ``tlast`` on beat 3 are selected. HEARTBEAT
records and the records discarded whole (see `Record timing and malformed
records`_) take no lane slot. Each of them still counts for the handle rule of
`Operations on one handle`_, in the lane of the handle in the low bits of its
beat 1, from the cycle after that beat is accepted until the cycle of its last
beat, or of beat 3 when that beat has no ``tlast``.

The report is decided 6 cycles after its select, and that decision cycle is
the cause cycle of its trip. The lane discards the report if an earlier
operation has already cleared the request, or for a cancel has brought
``cancels`` to 0. It does so also when a new order
has taken the freed handle before the report's decision, and leaves that new
order's request unexpired and its account untripped. Otherwise it sets the
expired bit and raises DC_ACK_DEADLINE for the order's account. Records come
at most one every 4 cycles, so a report is selected at most 3 cycles after the
first cycle, from its first offer, in which its handle is free. Note that the
request and the cancel of one order are selected at least 5 cycles apart,
because they name the same handle. If a record on a report's handle has its
token beat accepted in cycle 1,000 and its last beat in 1,002, the handle is
busy from 1,001 to 1,009, and a report first offered in 1,000 is selected in
1,010 at the earliest.

For example, with ``ACK_TIMEOUT`` at 2,000, suppose session 0 starts three
orders of lane 0 in cycles 10,000, 10,002 and 10,004 and the exchange answers
none of them. All three are due in tick 47, which begins in cycle 12,034, and
they are linked in that order. The walk loads bucket 47 in cycle 12,034 and
reports the third order in 12,037, the second in 12,039 and the first in
12,041. With no drop-copy record of lane 0 in the way, the reports are
selected in 12,038, 12,040 and 12,042 and decided in 12,044, 12,046 and
12,048. A report that lane 1's wheel offers from 12,039 waits for the even
cycle 12,040 and is selected there beside the second order's report. Both
are decided in 12,046. If instead a drop-copy
record on another order of lane 0 has its last beat accepted in cycle 12,026
and clears a request, its unlink arrives in 12,037 and takes cycle 12,038, in
which the walk was ready. The second and first orders are then reported in
12,040 and 12,042, offered from 12,041 and 12,043, selected in the even
cycles 12,042 and 12,044 and decided in 12,048 and 12,050.

Applied cycle by cycle, in both wheels together, to the egress starts, the
drop-copy records, the decisions that the ports show and the writes of
``ACK_TIMEOUT``, these rules give the select and decision cycle of every
report exactly. Other operations enter them only through the report's own
handle, and only when selected in one of the 4 cycles before the report is
first offered, because none is selected while it is offered. The operations
on a handle that the ports do not show are:

* unwinds of a replace or cancel of the order;
* reads of the mass-cancel walk;
* order table commands that name the handle;
* replaces and cancels of the order that pass their lane and are then written
  dead or marked dead on egress. Their only response is a KILLED reject
  stamped at the write or the marking, which can come well after the report.

A model that does not follow these places the report twice: once with its
handle free from its first offer, and once with the handle busy up to the
end of the third cycle after the first offer. Each placement is the first
cycle that the rules above allow, and the report is selected in one of the
cycles from the first placement to the second. The second placement is
needed whenever a mass-cancel walk runs, because the walk's handles do not
show at the ports. A new order names no handle until its decision, so one
written dead or marked dead on egress delays no report.

A report that is held back also holds the reports behind it and, once 4
are queued, the walk. A model should therefore run the wheel from the cycle
in which each report was actually selected, 6 cycles before its decision:
the report queue, the walk's position, the buckets that links go into and
the laps then follow from the rules above exactly, and every later report is
placed at one cycle. A start that is linked behind a held-back walk goes
into the bucket of the walk's actual position, and is reported when the walk
reaches it, never before its due cycle. Only the hidden operations on a
report's own handle listed above leave a span of cycles, and only when they
can occur.

Each wheel has a start queue of 8 starts for each session. While
``ack_timeout`` is not 0 and a session's queue in either wheel is full, the
next message of that session does not start. Each start goes to the wheel of
its handle, which is the lane that decided the message, so each wheel takes
the starts of one lane and links at most one per cycle. The queues absorb the
bursts in which several sessions start at once. A report names the timer in
the trip detail as given under `Event ring`_.

Turning the wheel off
---------------------

An ``ack_timeout`` of 0 turns the wheel off: no timer is started and no
deadline is missed. The cycles below are counted from the cycle *B* in which
``bvalid`` rises for a write of ``ACK_TIMEOUT``, the first cycle in which the
new value holds. A message that starts in *B* or later is timed with the new
value. A write that changes one value other than 0 to another has no other
effect, and neither has a write of 0 while the register holds 0.

When a write of 0 follows a value other than 0, the wheel stops in *B*. No
start is captured and no report is offered in *B*, and the operation in its
write stage is dropped without a write or a report. The wheel still chooses
an operation in *B* by the rules above and drops it too, but a start chosen
there moves the session round robin past its session. An end chosen in *B*
writes no lap. The start queues, the unlink queue, the bucket walk with its
pending relink and running lap, the report queue and the head-valid bits are
cleared at the end of *B*, and with the head-valid bits every bucket's lap
(see `Bucket laps`_). The running timers are
therefore stopped and never reported, and a stopped timer does not resume
when ``ack_timeout`` is set again.

If any of its timers has been linked since its last sweep, a wheel then
sweeps its state and previous RAMs and clears every word, one word of each
bank per cycle, in cycles *B* + 2 to *B* + 1 + HANDLE_DEPTH/4. The sweep
after reset takes cycles 2 to 1 + HANDLE_DEPTH/4 in both wheels in the same
way. While either wheel sweeps and ``ack_timeout`` is not 0, no message
starts on any session.

When a write of a value other than 0 follows 0, starts are captured from its
cycle *B*, and the wheel runs from *B* + 1, or from the cycle after the last
cycle of the sweep if that is later. While it is off or sweeping, the walk
holds no bucket and its tick follows the clock, so in its first running cycle
the walk is at the tick of the cycle before and has no bucket to catch up. The
turn is as the last operation issued before the stop left it, and the session
round robin begins after the last session issued, or chosen in the cycle of
the stop.

If ``ack_timeout`` is set again while the sweep runs, no message starts on
any session until the sweep ends. A message that starts in that write's
cycle *B* waits in its start queue and is issued when the wheel runs
again. It keeps the due tick of its start, and if the walk has gone beyond that
tick, it is linked into the next bucket the walk reaches.

Interfaces
----------

Each wheel works on its own RAM ports and needs a slot in its lane only for
its reports. Handles are passed as full handles, and the wheel of lane *L*
sees only handles whose bit 0 is *L*.

==================== ===================== ===================================
Interface            Direction             Carries
==================== ===================== ===================================
Start queue          Egress to wheel       Handle, timer kind (request or
                                           cancel), start cycle
Hold                 Wheels to egress      One bit per session, set while its
                                           start queue in either wheel is
                                           full, and for every session during
                                           a sweep while ``ack_timeout`` is
                                           not 0
Unlink               Lane to wheel         Handle, timer kind
Missed deadline      Wheel to lane         Handle, timer kind
Initialization done  Wheel to lane         Set when the sweep after reset ends
==================== ===================== ===================================


Memory protection
=================

A flipped bit in an order or position table would change a position, a
limit, an owner or a handle without trace. Each lane therefore keeps its slot
table, its order entries and its free list as SECDED codewords, corrects every
single-bit error on the way out of the RAM, detects every double-bit error,
and scrubs its words in the background. The symbol tables, the self-match
ladders, the wheels' RAMs and the event ring are not protected.

Codewords
---------

Every word of a protected RAM is one codeword of a Hsiao code: the check bits
are chosen so that every column of the parity-check matrix has odd weight,
and the check bits are the unit columns. A single flipped bit, data or check,
gives the syndrome of its column and is corrected. Two flipped bits give a
non-zero syndrome of even weight and are detected as uncorrectable. A
syndrome of odd weight that is no column is also uncorrectable.

=============== ====================================== ====== ===== =========
RAM             Data                                   Data   Check Codeword
                                                       bits   bits  bits
=============== ====================================== ====== ===== =========
Slot table      The stored slot entry: the fields of   247    9     256
                the slot table layout and the two
                35-bit headrooms
Order entries   The fields of the order table layout   218    9     227
Free list       Generation and local index of a free   23     6     29
                handle
=============== ====================================== ====== ===== =========

Codeword bit *i* below the data width *n* is data bit *i*, and codeword bit
*n* + *j* is check bit *j*. Check bit *j* is the parity of the data bits whose
column has bit *j* set. The columns of data bits 0 to *n* - 1 are, in order:

* every 9-bit (for the free list, 6-bit) value of weight 3 in increasing
  order, then every value of weight 5, 7 and 9 in increasing order, as far as
  the data width needs;
* for the order entry, the weight-3 and weight-5 values (210 columns) and
  then the weight-7 values 0x07F, 0x0FE, 0x13F, 0x19F, 0x1CF, 0x1E7, 0x1F3
  and 0x1F9;
* for the free list, the 20 weight-3 values and then the weight-5 values
  0x1F, 0x2F and 0x37.

The slot word uses all 247 values of odd weight 3 or more. The columns of the
partly used weight keep the row weights of the matrix within one of each
other. All-zero data encodes to all-zero check bits, so the initialization
sweep leaves a valid codeword in every slot word.

The data bits of each word hold its fields as below. A table read returns
each field at its place in the table layout (see `Table layouts`_), and the
headrooms are not shown.

============= ================== ============= ================= =========== ==========
Slot word     Field              Order entry   Field             Free list   Field
============= ================== ============= ================= =========== ==========
[246:215]     long_limit         [217:216]     state             [22:13]     generation
[214:183]     short_limit        [215:214]     request           [12:0]      local index
[182:151]     position           [213]         request_expired
[150:119]     open_buy           [212:211]     cancels
[118:87]      open_sell          [210]         cancel_expired
[86:82]       account            [209]         cancel_gate
[81:70]       symbol             [208]         price_tracked
[69:35]       long headroom      [207]         new_price_tracked
[34:0]        short headroom     [206:197]     generation
\             \                  [196:193]     port
\             \                  [192:188]     account
\             \                  [187:175]     slot
\             \                  [174:163]     symbol
\             \                  [162:161]     session
\             \                  [160]         side
\             \                  [159:128]     price
\             \                  [127:96]      quantity
\             \                  [95:64]       filled
\             \                  [63:32]       new_price
\             \                  [31:0]        new_qty
============= ================== ============= ================= =========== ==========

A headroom is the signed 35-bit amount by which the slot's position can still
grow on its side before the effective limit, as under `Exposure arithmetic`_. Entry words at or above a
lane's never-used counter and free-list words that hold no free handle are
never read as data, and their ECC results are ignored.

Every write of a protected word writes the whole codeword, computed from the
data written: no protected RAM has a write mask or a partial update.

Reading a word
--------------

Every operation reads its words whatever its outcome, as the table gives.
It writes a word exactly when it commits a change to it or met it corrected,
so a word's next write is predictable from the operations alone.

=============================== ==================== ========================
Operation                       Slot word read       Entry read
=============================== ==================== ========================
New order                       Its slot             None
Replace                         Its slot             The token's, when the
                                                     handle is in its lane
Cancel                          None                 The token's
Drop-copy ACK or CANCEL_REJECT  None                 The token's
Other drop-copy record          The entry's slot,    The token's
                                when the token is
                                known
Unwind of a new order or        The entry's slot     The named handle's
replace
Unwind of a cancel              None                 The named handle's
Missed-deadline report          None                 Its handle's
Walk read                       None                 Its handle's
Scrub read                      Slot *i* mod         Entry *i* when below the
                                (SLOT_DEPTH/2)       never-used counter
Slot table read or write        The index's          None
Order table read or release     None                 The index's
Repair write                    None                 None
=============================== ==================== ========================

A new order also reads a free-list word when it takes a handle from the free
list. The free list of a lane is first in, first out: the *n*-th handle
pushed since reset is stored at RAM address *n* mod (HANDLE_DEPTH/2) in the
cycle after the decision that freed it, and a new order takes the oldest
handle in the list (see `Handles`_). What an operation reads is one of:

* *clean*: the codeword is valid;
* *corrected*: one bit was flipped and has been corrected;
* *uncorrectable*: two bits were flipped, or the syndrome names no bit.

The code corrects one flipped bit and detects two. Three or more flipped bits
can give the syndrome of a single bit, and the word is then taken as corrected
with that bit flipped, as with any SECDED code. The data of an uncorrectable
word is its raw data bits.

A corrected word is used exactly as a clean one, so a single-bit error changes
no decision, response, stamp, egress message or cycle. An operation that met
a corrected slot word, or a corrected entry whose state is not free, writes
the word back whole, with its own changes if it has any, in its commit stage,
whether or not it changes anything else in it. It needs no extra port and is
ordered with the other writes by the existing forwarding and handle spacing.
A corrected free entry is not written back: a new order may take its handle
after the read, since allocation is outside the handle spacing, and the
allocation rewrites the entry whole. A free-list word is read once, when its
handle is taken, and is not written back. A single-bit error in a free entry
therefore stays until the handle is allocated, and free-list words are not
scrubbed, so a second upset in such a word before then is met as
uncorrectable.

A word with an uncorrectable error is never written from what was read: no
operation writes a word that it met uncorrectable, changed or not, so no later
read takes its contents for data.

The operations behave as in the serial order (see `Serial order`_), whatever
the distance between them: an operation that follows a write-back sees the
clean word, and one that follows an operation that met an uncorrectable word
meets it again. An error that injection plants into a write (see `Memory
protection registers`_) is seen by every later operation on the word. An
entry's ECC result counts only where the entry is needed:

* for a cancel, replace or drop-copy record, when the token's epoch equals
  EPOCH, its handle lies in the operation's lane and is below the never-used
  counter, and no operation among the 4 ahead in the lane is allocating it;
* for a walk read, scrub read or order table command, when the handle is
  below the never-used counter and no operation among the 4 ahead in the
  lane is allocating it;
* always for an unwind and a missed-deadline report.

Where an entry is not needed its ECC result is ignored: the operation treats
the token as unknown, the handle as free, or the command as reading 0, as
before. An operation whose entry is uncorrectable does not read the slot that
the entry names, so it has no slot result.

What an uncorrectable word does
-------------------------------

=============================== ==============================================
Operation and word              Outcome
=============================== ==============================================
New order or replace, slot word Rejected MEMORY_ERROR, no change
Cancel or replace, entry        Rejected MEMORY_ERROR, no change. The scopes
                                checked ahead of it are those of a cancel with
                                an unknown token: port, session and global
New order, free-list word       When every other check passes: rejected
                                MEMORY_ERROR, no change. The word and its
                                handle are dropped from the free list and the
                                handle is lost until reset
Drop-copy record or unwind,     Discarded, no change and no anomaly
entry
Drop-copy record or unwind,     Every change outside the slot word is
slot word, good entry           applied: entry, handle, port count, wheel,
                                account notional, rate and cancel buckets,
                                ladders. The slot word is left as it is.
                                Anomaly checks, which use the entry, apply
Missed-deadline report, entry   Discarded as a report whose timer is gone:
                                no change and no trip of its own
Walk read, entry                Discarded; the handle counts as walked
Scrub read, either word         No change
Table read, either table        Completes with TABLE_CMD error and memory
                                error bits set and the word's raw data bits
                                in TABLE_DATA
Slot table write or order       Refused with the error and memory error bits
table release                   set, no change
=============================== ==============================================

Every uncorrectable word that an operation meets counts once in the
uncorrectable counter of its lane and table, and so does every corrected word
in the corrected counter. A word that the rule above ignores counts nowhere.

The first uncorrectable word raises the trip cause MEMORY_ERROR on the global
scope and records the table, lane, index and syndrome in MEM_ERROR (see
`Memory protection registers`_). The cause cycle is the decision cycle of the
operation that met the word. The record is then held, and the cause stays
set: later uncorrectable words are counted but raise no trip and leave the
record, until the desk clears the record. While the record is held the cause
of the global scope has not cleared (see `Trip causes`_), so the two-key reset
of global waits for the clear. When both lanes meet their first uncorrectable
word in one decision cycle, lane 0's is recorded and trips, and lane 1's is
counted.

The syndrome recorded is that of the word as read from the RAM. An operation
can take a word from an operation ahead of it in its lane instead (a slot word
from one of the 4 operations just ahead on the same slot, an entry from an
operation on the same handle 5 to 7 cycles ahead, or 4 cycles ahead between
two drop-copy records), and an injected double error in that operation's
write is then met through the forwarding. The syndrome recorded is then 0 and
a table read returns the data bits as written. When one operation meets two
uncorrectable words, both count, and the slot word is the one recorded.

Repair
------

A word with an uncorrectable error stays so until it is written whole. The
desk does that with a repair write, a table command with TABLE_CMD bits
write and repair both set, for the slot table or the order table. It writes
every field of the table layout from TABLE_DATA, the read-only fields
included, with fresh check bits, and reads nothing: its lane reads no word for
it, and meets no error. A slot repair computes the two headrooms from the
limits, position and held quantities written, as a slot write does. An order
repair writes every field of the entry, its state and generation included,
and changes nothing else: no handle joins or leaves the free list, no port
count, notional, timer or ladder changes. The desk reconciles positions and
held quantities from its own records, and can then free a repaired entry with
the release command. An order repair at or above the lane's never-used
counter, a repair of the symbol table or the ladders, and a repair from the
safety port end with the error bit set and change nothing. So does an order
repair of an entry that no operation can leave: state 3, request 3,
request_expired set with request 0, cancel_expired or cancel_gate set with
``cancels`` 0, ``cancels`` 3 with cancel_gate clear, or state free with any
field but the generation not 0. A repair is
otherwise selected and spaced as a slot table write or an order table command
of its table.

A repair writes only the word. A new order takes its generation from the
free-list word, not from the entry, and the free list, the port counts, the
account open notionals, the ladders and the wheel's timers are left as they
are, so the desk must write an entry back as it was before the error: its
state free or not as before, its requests pending or expired as before (a
request whose deadline has passed is written expired, because its report may
have been discarded), its quantities and tracked flags exact. An entry so
written is finished by the order's own drop-copy records, and a finished one
can then be released. Held values that no record will release (for example
those of a new order killed on egress whose unwind was discarded) stay held
until reset, which errs towards rejecting orders.

A repair leaves the cause set. The recovery from an uncorrectable word is:

1. Find the words. MEM_ERROR names the first, and MEM_COUNT gives how many
   uncorrectable reads there were. Slot and order table reads of the lane
   show the memory error bit on every bad word.
2. Repair each word with its contents from the desk's own records.
3. If a walk ran while an entry was bad, it counted that order walked without
   a gate cancel. Trip a scope of the order with cancel-on-kill after the
   repair so that a new walk cancels it, and do not release an order that may
   still be live at the exchange.
4. Clear MEM_ERROR, which clears the cause, and reset global with the two
   keys.

Scrubbing
---------

Each lane has a scrubber, which reads its slot words and its entries below the
never-used counter in the background. A pass has *P* = max(SLOT_DEPTH,
HANDLE_DEPTH)/2 scrub reads, 8,192 at full size. Scrub read *i* of a pass (*i*
from 0 to *P* - 1) reads slot word *i* mod (SLOT_DEPTH/2) of its lane, and,
when *i* is below the lane's never-used counter at its select, the entry of
local index *i*, which is handle 2 *i* + *L* in lane *L*. A read of an entry
names that handle; a read of a slot word alone names none. The next read after
read *P* - 1 is read 0 of the next pass. After reset the scrubber starts at
read 0.

A scrub read is an operation of its lane. It writes back what it corrected as
every operation does, changes nothing else, produces no response, egress
message, trip of its own other than MEMORY_ERROR, or event, and is not
counted in the lane operation counters (see `Statistics`_). It waits for the
operations ahead of it on its handle, but holds back no operation behind it:
an operation on the same handle selected 1 to 4 cycles after a scrub read
reads the entry before the scrub's write-back and writes it after. That
operation meets the word as the scrub read did, so it counts a corrected word
again and writes it back again, and an error injected into the scrub's
write-back is overwritten by it unseen.

Each lane has a 32-bit cycle counter, which is 0 when initialization is done.
In every cycle in which SCRUB_INTERVAL is not 0 and the count plus 1 is at least
SCRUB_INTERVAL, a scrub read falls due and the count becomes 0, and otherwise
the count rises by 1. Reads therefore fall due every SCRUB_INTERVAL cycles,
every cycle at 1, and lowering the interval below the count makes one fall due
at once. A due read is offered from the next cycle until it is selected. A
read that falls due while the one before is still offered is not added, nor is
one that falls due in the cycle in which the one before is selected. At most
one read per lane therefore waits, and a lane takes at most one scrub read
every 2 cycles, at SCRUB_INTERVAL 1 as at 2. With SCRUB_INTERVAL 0 no read
falls due, and a read already offered is still selected. Small intervals cost
throughput: at 16 or less an urgent read takes about every seventeenth cycle
of a fully loaded lane.

A scrub read is selected into its lane in the first cycle from its offer in
which it is ready and its lane is still empty after the four steps of
`Selection`_, with the other lane's operation, if any, not a table command.
Once it has been offered for 16 cycles it is *urgent*: it is then taken in step
4 after the walk read and before the strategy messages, whenever its lane is
still empty. A scrub read is ready when initialization is done, the handle
rule of `Operations on one handle`_ allows it (a scrub read that names a
handle waits like a walk read, including for a missed-deadline report offered
on the handle and for an order table command that has waited 8 cycles), and
it is not the cycle after a slot table write in its lane. No operation waits
for a scrub read.

A scrub read pairs with any operation of the other lane except a table
command, because it changes nothing that the other lane reads. The two
scrub reads of both lanes can go in one cycle.

The pass counter of a lane counts the scrub reads *P* - 1 selected, at their
decision. At the default SCRUB_INTERVAL of 256, with both lanes fully loaded
by strategy messages and the drop-copy stream, a pass of 8,192 reads takes at
most 8,192 x 256 cycles plus 1 percent, and the scrubber takes under half a
percent of its lane's cycles. Missed-deadline reports, unwinds and walk reads
rank above an urgent read, so a long burst of them in one lane, or drop-copy
records on the scrub's handle every 4 cycles, can hold a read past its
interval and lengthen that pass.

Memory protection registers
---------------------------

====== ================ ===== =========== =====================================
Offset Name             Type  Reset       Fields
====== ================ ===== =========== =====================================
0x1400 SCRUB_INTERVAL   RW    256         Cycles between scrub reads, 0 off
0x1404 MEM_ERROR        RO    0           First uncorrectable word: [31]
                                          held, [29:28] table, [24] lane,
                                          [21:13] syndrome, [12:0] local
                                          index
0x1408 MEM_ERROR_CLEAR  WD                Any write clears MEM_ERROR and the
                                          cause
0x140C INJECT_INDEX     RW    0           [12:0] local index, [16] lane,
                                          [29:28] table (0 slot, 1 order
                                          entries, 2 free list)
0x1410 INJECT_BITS      RW    0           [7:0] first position, [15:8]
                                          second position, [16] flip the
                                          first, [17] flip the second, [31]
                                          armed
0x1440 MEM_COUNT        RW    0           Lane *L*, table *t*: at
       + 0x20 *L*                         0x1440 + 0x20 *L* + 8 *t* the
       + 8 *t*                            corrected words, at + 4 the
                                          uncorrectable words
0x1480 SCRUB_PASSES     RO    0           Lane *L* at 0x1480 + 4 *L*:
       + 4 *L*                            completed scrub passes
====== ================ ===== =========== =====================================

In MEM_ERROR and INJECT_INDEX the table is 0 for the slot table, 1 for the
order entries and 2 for the free list. An injection naming table 3 flips
nothing and never disarms. A drop-copy record discarded for an uncorrectable
entry still counts at 0x1280, as a record that entered a lane. MEM_ERROR and
``STATUS[5]`` show a word from the second cycle after the decision that met
it. The local index is the slot's or
handle's number shifted right by one, or, for the free list, the RAM address
of the word. A free-list syndrome fills [18:13]. Unnamed bits read 0.

The MEM_COUNT counters are 32 bits and saturate at 0xFFFF_FFFF. A desk write
sets a counter to the value written, and counting goes on from it. A counter
shows a word 3 cycles after the decision of the operation that met it. When a
write is applied in the cycle in which a count would first show, the written
value is kept and the count is lost. SCRUB_PASSES
counters wrap and show a pass 3 cycles after the decision of its last read.

Injection plants errors through the ports alone. A desk write of INJECT_BITS
with [31] set arms it; a write with [31] clear disarms it. While armed, the
first write of the word that INJECT_INDEX names, by any operation, whose
commit stage is at least 2 cycles after the INJECT_BITS write is applied,
flips the codeword bits at the enabled positions (a position at or above the
codeword width flips nothing, and two equal enabled positions cancel), and
the register disarms in that cycle: [31] then reads 0. For the free list the
index is ignored, and the word flipped is that of the next handle pushed onto
the lane's free list. A slot word written by the initialization sweep is not a
write for injection. Arm the register only while [31] reads 0: an arming written while an
earlier one is still armed, within 2 cycles of that one's flip, can be lost
although it flips a write. Injection acts only on the stored word: the operation
that writes it and every operation that takes the word from it through the
forwarding see the errors as every later reader does.


Registers
=========

Both control ports see the same map of 32-bit registers at byte offsets. The
risk desk port writes the configuration. Either port can read every
register, trip a scope, write its own reset key and heartbeat, and run its
own table commands and event ring reads.

Access rules
------------

Each port handles one read and one write at a time. The read and write
channels are independent, and a write's address and data may arrive in
either order. The access types are:

====== =======================================================================
Type   Meaning
====== =======================================================================
RO     Read only. A write gets SLVERR and has no effect
RW     Read and write from the desk port. A write from the safety port gets
       SLVERR and has no effect
W      Write from either port. Reads return 0 with OKAY
WD     Write from the desk port. Reads return 0 with OKAY. A write from the
       safety port gets SLVERR and has no effect
P      Per port: each port has its own copy, read and written from that port
====== =======================================================================

An access to an address that is not in the map gets SLVERR, and a read of it
returns 0. A write whose ``wstrb`` is not ``0xF`` gets SLVERR and has no
effect. The two lowest address bits are ignored. A TRIP, ARM or RESET_KEY
write that names a scope above 52 gets SLVERR and has no effect. An SLVERR
stores its address in that port's ERROR_ADDR. Bits not named in a register
read as 0 and are ignored on write.

A write is applied in the cycle after the later of its address and data
handshakes, and ``bvalid`` rises in the cycle after that. The register holds
the new value from the cycle in which ``bvalid`` rises. ``rvalid`` rises 3
cycles after the read address handshake, or 4 when the other port's read was
issued in the same cycle, because one read is issued per cycle with the
desk's first. When a write and a read on one port both get SLVERR and their
``bvalid`` and ``rvalid`` rise in the same cycle, ERROR_ADDR keeps the write's
address. When they rise in different cycles, ERROR_ADDR holds the address of
the later response.

A configuration write takes effect by the cycle after its write response.
A decision made after that uses the new value. Its order against
decisions already in the lanes is free.

A 64-bit value is split into a low word at the lower address and a high word
above it. Each half of a 64-bit limit takes effect when it is written, so
change a limit in the order that keeps it safe in between. Reading the low
word of an open notional also captures its high word, and the next read of
the high word on the same port returns the captured half, so the two reads
form one value.

Common registers
----------------

====== ============== ====== =========== =====================================
Offset Name           Type   Reset       Fields
====== ============== ====== =========== =====================================
0x0000 ID             RO     0x504C5054  Block identifier
0x0004 VERSION        RO     0x00010003  Version
0x0008 STATUS         RO     0           [0] initialization done,
                                         [1] some scope tripped,
                                         [2] mass-cancel walk active,
                                         [3] event ring overflowed,
                                         [4] EPOCH written,
                                         [5] MEM_ERROR held
0x0010 HEARTBEAT      W                  Any write feeds this port's
                                         watchdog
0x0014 NONCE          RO     0           [23:0] arm nonce
0x0018 RESET_KEY      W                  [31:24] scope, [23:0] nonce
0x001C TRIP           W                  [7:0] scope to trip
0x0020 ARM            WD                 [7:0] scope to re-arm
0x0024 RESET_WINDOW   RW     0           Two-key window in cycles
0x0028 ECHO_TIMEOUT   RW     0           Echo ageing in cycles, 0 off
0x002C ACK_TIMEOUT    RW     0           Ack deadline in cycles, 0 off
0x0030 WALK_TIMEOUT   RW     0           Walk timeout in cycles, 0 off
0x0034 ERROR_ADDR     RO P   0           [15:0] address of the last SLVERR
0x0038 EPOCH          WD     0           [23:0] epoch of the tokens issued
                                         from now on
0x003C SMP_ACCOUNTS   RW     0           Bit *a*: account *a* participates
                                         in self-match prevention
0x0040 SESSION_MODE   RW     2           [1:0] mode of session *s* at
       + 4 *s*                           0x0040 + 4 *s*: 0 live, 1
                                         cancel-only, 2 inhibited (3 reads
                                         back and acts as inhibited)
0x0060 KILL_ACTION0   RW     0           Bit *i*: action of scope *i*, 0 to 31
0x0064 KILL_ACTION1   RW     0           Bit *i*: action of scope 32 + *i*,
                                         [20:0]
0x0070 SCOPE_STATE    RO     0           Word *k*: bits [2i+1:2i] hold the
       + 4 *k*                           state of scope 16 *k* + *i*
====== ============== ====== =========== =====================================

An ARM write moves a CANCEL_ONLY scope to ARMED and does nothing to a scope
in another state. A TRIP write in the same cycle as an ARM of the same scope
wins.

EPOCH can be written once after each reset. A second write gets SLVERR and
has no effect. ``STATUS[4]`` reads 1 from the first write until the next
reset, and ``STATUS[3]`` from the first lost event ring record until the next
reset (see `Event ring`_). Until EPOCH has been written, a SESSION_MODE write
of live (0) or cancel-only (1) gets SLVERR and has no effect. A write of 2 or
3 is accepted as usual. EPOCH and SESSION_MODE are both written from the desk
port, which handles one write at a time, so the two never meet.

Port registers
--------------

Port *p* has a block at ``0x0200 + 0x20 * p``. All are RW with reset value 0.

====== ================= ======= =============================================
Offset Name              Bits    Meaning
====== ================= ======= =============================================
+0x00  PORT_WEIGHT       [3:0]   Fair-queuing weight, 0 taken as 1
+0x04  PORT_RATE         [16:0]  Rate bucket gain, 1/65,536 token per cycle
+0x08  PORT_DEPTH        [15:0]  Rate bucket depth in tokens
+0x0C  PORT_CANCEL_RATE  [16:0]  Cancel bucket gain, 1/65,536 token per cycle
+0x10  PORT_CANCEL_DEPTH [15:0]  Cancel bucket depth in tokens
+0x14  PORT_QUOTA        [14:0]  Handles the port may hold in each lane
====== ================= ======= =============================================

A rate or depth of 0 rejects every new order and replace of the port, and a
quota of 0 every new order, so a port must be configured before it can trade.

Watchdog registers
------------------

Watchdog *i* has its timeout at ``0x0400 + 4 * i``, RW, 32 bits, reset 0 (off).

========= ====================================================================
Watchdog  Source
========= ====================================================================
0 to 15   Strategy port *i*
16        Desk port
17        Safety port
18        Drop-copy stream
19 to 22  Echo stream of session *i* - 19
23        Reference-price stream
========= ====================================================================

Account registers
-----------------

Account *a* has a block at ``0x0800 + 0x40 * a``. Reset values are 0.

====== ===================== ==== ======== ===================================
Offset Name                  Type Bits     Meaning
====== ===================== ==== ======== ===================================
+0x00  ACCT_BUY_LIMIT_LO     RW   [31:0]   Buy notional limit, low word
+0x04  ACCT_BUY_LIMIT_HI     RW   [31:0]   High word
+0x08  ACCT_SELL_LIMIT_LO    RW   [31:0]   Sell notional limit, low word
+0x0C  ACCT_SELL_LIMIT_HI    RW   [31:0]   High word
+0x10  ACCT_MAX_NOTIONAL_LO  RW   [31:0]   Maximum order notional, low word
+0x14  ACCT_MAX_NOTIONAL_HI  RW   [31:0]   High word
+0x18  ACCT_MAX_QTY          RW   [31:0]   Maximum order quantity
+0x1C  ACCT_RATE             RW   [16:0]   Rate bucket gain
+0x20  ACCT_DEPTH            RW   [15:0]   Rate bucket depth in tokens
+0x24  ACCT_TENANT           RW   [2:0]    Tenant of the account
+0x28  ACCT_OPEN_BUY_LO      RO   [31:0]   Open buy notional, low word
+0x2C  ACCT_OPEN_BUY_HI      RO   [31:0]   High word
+0x30  ACCT_OPEN_SELL_LO     RO   [31:0]   Open sell notional, low word
+0x34  ACCT_OPEN_SELL_HI     RO   [31:0]   High word
====== ===================== ==== ======== ===================================

Tenant windows
--------------

Each account belongs to one of 8 tenants. The window of tenant *t* at
``0x4000 + 0x800 * t`` mirrors the 32 account blocks, so account *a*'s
register at offset *x* is read at ``0x4000 + 0x800 * t + 0x40 * a + x``. A
read answers only when account *a* belongs to tenant *t*. Any other read in
the window returns 0 with SLVERR. Every write to a window gets SLVERR.

Table access
------------

The slot, symbol and order tables and the self-match ladders are reached
through table commands, which run in the lanes as routed under `Routing`_.
Each port has its own command registers.

====== ============ ===== ====== =============================================
Offset Name         Type  Reset  Fields
====== ============ ===== ====== =============================================
0x0100 TABLE_CMD    P     0      [1:0] table (0 slot, 1 symbol, 2 order,
                                 3 self-match ladders),
                                 [4] write, [5] repair, [8] go on write and
                                 busy on read, [9] error (read only), [10]
                                 memory error (read only)
0x0104 TABLE_INDEX  P     0      [13:0] entry index
0x0120 TABLE_DATA   P     0      Word *i* at 0x0120 + 4 *i* (*i* = 0 to 7)
       + 4 *i*                   holds table bits [32i+31:32i]
====== ============ ===== ====== =============================================

To read an entry, write TABLE_INDEX, then write TABLE_CMD with the table,
write = 0 and go = 1, and poll until busy reads 0. TABLE_DATA then holds the
entry. To write, fill TABLE_DATA first and set write = 1. A TABLE_CMD write
with go = 0 only stores the table, write and repair fields. Writing TABLE_CMD,
TABLE_INDEX or TABLE_DATA while busy gets SLVERR. Busy reads 1 from the go
write until its lane answers. A read command's result overwrites TABLE_DATA,
and a write command leaves it unchanged. The error and memory error bits are cleared by the next
go. The memory error bit is set, with the error bit, when the command met an
uncorrectable word (see `What an uncorrectable word does`_). A write with the
repair bit set is a repair write (see `Repair`_); the repair bit is ignored
when write is 0. Any write from the safety port ends at once with the error bit set and
never reaches a lane. Once initialization is done a command finishes within
40 cycles, and a command issued before that waits for it. An order table
command waits like a strategy message while drop-copy records on the same
order are close (see `Operations on one handle`_), so back-to-back records on
one order can hold it longer. New orders are not held during that wait. A
table write takes effect for every operation selected after it, in either
lane. A symbol table write updates both lanes' copies in the same cycle.

A command ends with its error bit set, and without effect, when the index is
at or above the table's depth (for table 3, when its symbol bits are at or
above SYMBOL_DEPTH), the safety port writes, the command writes table 3, an
order table write is refused as under `Releasing a handle`_, a repair is
refused as under `Repair`_, or the command meets an uncorrectable word (the
memory error bit is then set too, and a read returns the raw data).
When both ports start a command in the same cycle, the desk's enters its
lane first.

Table layouts
-------------

Slot table (bits of the 256-bit data):

=========== =============== ==== ============================================
Bits        Field           Type Meaning
=========== =============== ==== ============================================
[31:0]      long_limit      RW   Long limit, unsigned
[63:32]     short_limit     RW   Short limit, unsigned
[95:64]     position        RW   Position, signed
[127:96]    open_buy        RO   Held buy quantity
[159:128]   open_sell       RO   Held sell quantity
[164:160]   account         RW   Owning account
[187:176]   symbol          RW   Symbol
=========== =============== ==== ============================================

Symbol table:

=========== =============== ==== ============================================
Bits        Field           Type Meaning
=========== =============== ==== ============================================
[31:0]      ref_price       RO   Reference price
[47:32]     band_fraction   RW   Collar band in 1/65,536 of the price
[48]        restricted      RW   Restricted flag
[49]        price_valid     RO   Price valid bit
=========== =============== ==== ============================================

Order table (read only, apart from the release command and the repair
write, which writes every field):

=========== ================== ===============================================
Bits        Field              Meaning
=========== ================== ===============================================
[31:0]      price              *p*
[63:32]     quantity           *q*
[95:64]     filled             *f*
[127:96]    new_price          *p'*
[159:128]   new_qty            *q'*
[172:160]   slot
[187:176]   symbol
[196:192]   account
[203:200]   port
[209:208]   session
[212]       side
[213]       price_tracked
[214]       new_price_tracked
[217:216]   state              0 free, 1 live, 2 finished
[219:218]   request            0 none, 1 new order, 2 replace
[220]       Reads 0
[221]       request_expired
[222]       cancel_expired
[223]       cancel_gate
[233:224]   generation
[235:234]   cancels            Cancels outstanding, 0 to 3
=========== ================== ===============================================

The layout of table 3 is given under `Reading the ladders`_.

A write sets only the RW fields, and a repair write sets every field. A read returns the entry as left by every
operation selected before it, in either lane. After reset all slot and
symbol entries read as zero. A free handle reads 0 in every field except its
generation. A handle at or above its lane's never-used counter (see
`Handles`_) reads 0 in every field, its generation included, whatever its
entry RAM holds from before a reset.

Statistics
----------

The counters are 32 bits, read only, reset to 0, and wrap.

=================== ==========================================================
Address             Counter
=================== ==========================================================
0x1000 + 0x20 *p*   Port *p*: messages whose last beat was accepted, well formed
                    or not, heartbeats included
+0x04               Port *p*: acks sent
+0x08               Port *p*: rejects sent, KILLED included
+0x0C               Port *p*: KILLED rejects sent
+0x10               Port *p*: SELF_MATCH rejects sent
+0x14               Port *p*: SELF_MATCH_DEPTH rejects sent
0x1200 + 0x20 *s*   Session *s*: messages sent, gate cancels included
+0x04               Session *s*: echoes that matched the head
+0x08               Session *s*: echo trips
+0x0C               Session *s*: gate cancels sent
0x1280              Drop-copy records that entered a lane, anomalies
                    included
0x1284              Drop-copy records discarded (short, long or unknown
                    type)
0x1288              Reference-price records applied
0x128C              Reference-price sequence gaps
0x1290              Operations selected into lane 0
0x1294              Operations selected into lane 1
0x1298              Paired cycles: cycles in which an operation was selected
                    into each lane
=================== ==========================================================

A response is counted when its last beat is accepted, by the kind and reason
of its first beat, and a sent message when its last beat leaves. A counter
shows an event 2 cycles after it.

The lane counters count at select. Every drop-copy record, missed-deadline
report (one discarded at its decision included), unwind, walk read, strategy
message and table command counts once, in the lane it is routed to (see
`Routing`_). A symbol table write counts in lane 0 only, although it updates
both copies, and a table command that ends with its error bit set counts
like any other. A cycle with a table command is never a paired cycle,
because a table command goes alone. HEARTBEAT records, discarded records and
table writes from the safety port take no lane slot and are not counted.
Scrub reads are not counted, and a cycle is a paired cycle only when both of
its operations are counted. The two lane counts less the paired count
therefore give the cycles with at least one counted operation.
These counters show an operation 3 cycles after its select cycle. Over any
interval, the two lane counts less the paired count give the number of
cycles in which at least one counted operation was selected.

A read of any statistics counter returns the value the counter held 2 cycles
before ``rvalid`` rises for the read. A lane or paired counter read with
``rvalid`` rising in cycle *v* therefore counts the operations selected up to
cycle *v* - 5.

Event ring
----------

The kill controller writes a 128-bit record for every trip, every completed
two-key reset and every re-arm into a ring of 256 records. Record *n* (from 0
after reset) is stored at index *n* mod 256.

====== ============== ===== ====== ===========================================
Offset Name           Type  Reset  Fields
====== ============== ===== ====== ===========================================
0x1300 RING_COUNT     RO    0      Records written since reset
0x1304 RING_SELECT    RW P  0      [7:0] index to read
0x1308 RING_LOST      RO    0      Records lost since reset, stopping at
                                   0xFFFFFFFF
0x1310 RING_WORD      RO           Word *i* (*i* = 0 to 3) of the selected
       + 4 *i*                     record
====== ============== ===== ====== ===========================================

RING_SELECT may be written from either port, each for itself.

========= ============ =======================================================
Bits      Field        Meaning
========= ============ =======================================================
[7:0]     serial       Low 8 bits of *n*
[13:8]    scope        Scope number
[23:16]   cause        Trip cause, 0 for a reset or re-arm
[31:24]   kind         1 trip, 2 two-key reset, 3 re-arm
[63:32]   detail       Depends on the cause, below
[127:64]  time         ``tod`` in the cycle before the scope state changes,
                       when the kill controller registers the cause, the
                       second key or the ARM
========= ============ =======================================================

=================== ==========================================================
Cause               Detail
=================== ==========================================================
Manual              0
Two-key reset       [23:0] the nonce the keys carried
Re-arm              0
Watchdog            Watchdog number
Echo mismatch,      CRC of the echo
extra
Echo missing        CRC of the missing head
Drop-copy anomaly   [13:0] handle from the token, [19:16] record type
Missed deadline     [13:0] handle, [20] 1 when the expired timer was a cancel
Memory error        [12:0] local index, [16] lane, [18:17] table, as in
                    MEM_ERROR
=================== ==========================================================

Only an ARM that moves a scope from CANCEL_ONLY to ARMED writes a record.
Records of one cycle are written in the order desk trip, safety trip,
watchdogs 0 to 23, echo sessions 0 to 3, memory error, lane 0, lane 1,
two-key reset, re-arm.

Records are written one per cycle, so the ring can fall behind the scope
states. The kill controller queues the records of up to 8 cycles that have
events, counting the cycle whose records are being written. A cycle's records
enter the queue at the end of the cycle in which the kill controller registers
them, and when no earlier records are queued the first is taken for writing in
the next cycle. A cycle's records leave the queue when its last record is taken
for writing. When a cycle with events finds 8 cycles queued and none leaves in
that cycle, every record of that cycle is lost. The records lost are therefore
always the newest, and the records written keep their order.

Each lost record adds 1 to RING_LOST and sets ``STATUS[3]`` until reset.
RING_COUNT counts only records written, and *n* above counts written records,
so the serials have no gaps. Once the queue has drained, RING_COUNT plus
RING_LOST equals the number of trips, completed two-key resets and re-arms
since reset. The scope states, the nonce, the kill path and the inhibit
outputs never wait for the ring, so a lost record changes nothing else. A
ring read takes the RAM ahead of the writer and delays it by one cycle.


Watchdogs
=========

There are 24 heartbeat watchdogs, numbered as under `Watchdog registers`_.
Each counts the cycles since its source's last heartbeat and expires once
when the count reaches its timeout. A timeout of 0 turns the watchdog off.

=================== ================================= =========================
Source              Heartbeat                         Cycle *h*
=================== ================================= =========================
Strategy port       A well-formed strategy heartbeat  The cycle after the framer
                    (other messages do not count)     decides it (see `Response
                                                      credits`_)
Desk, safety        A HEARTBEAT write from that       The cycle in which the
                    control port                      write is applied
Drop copy           Any record, well formed or not    The cycle after the
                                                      record's last beat is
                                                      accepted
Echo of session *s* Any echo message. The count is    The cycle after the echo's
                    held at 0 while the session's     last beat is accepted
                    in-flight FIFO is empty, and a
                    push into the empty FIFO in cycle
                    *p* starts it as a heartbeat in
                    *p* would
Reference price     Any well-formed record (a         The second cycle after the
                    discarded record does not count)  record's last beat is
                                                      accepted
=================== ================================= =========================

A heartbeat in cycle *h* makes the count 0 in cycle *h* + 1, and the count
then rises by one in every cycle in which the watchdog counts. The cause
cycle is the first cycle in which the count equals the timeout, so with no
further heartbeat and a timeout *T* it is cycle *h* + *T* + 1. The count
restarts the same way at reset release and when the timeout is written (0 in
the cycle after the write is applied). A heartbeat in the cause cycle
prevents the expiry. The count stops while the watchdog is expired. After
expiring, a watchdog trips its scope (see `Trip causes`_) and does not count
again until its next heartbeat, which also clears its cause. A watchdog that
is off counts as cleared.

A strategy heartbeat whose beat does not wait behind a held beat is decided
one cycle after the beat is accepted on ``ingress_tdata``, so with a timeout
*T* the port's watchdog expires *T* + 3 cycles after that acceptance.


Error cases
===========

The table gathers every error the gate handles and where its rule is given.

=================================== ==========================================
Error                               Outcome
=================================== ==========================================
Malformed strategy message          Framer reject (`Framer checks`_)
Message of a closed scope or mode   Lane reject KILLED or SESSION_MODE, or a
                                    KILLED reject from egress (`Killed
                                    messages`_)
Message failing a risk check        Lane reject (`Lane reject reasons`_)
Response stream stalled             That port's ingress stops once its credits
                                    are used (`Response credits`_)
Egress stalled by the MAC           The session's credits run out and it is
                                    granted nothing more (`Session credits`_)
Drop-copy record failing its checks Not applied, trip cause (`Anomalies`_)
Drop-copy record malformed          Discarded and counted (`Record timing and
                                    malformed records`_)
Request not answered in time        Expired, trip cause (`Ack-deadline
                                    wheel`_)
Price-feed gap                      Every reference price invalid until
                                    repriced (`Reference prices`_)
Price record malformed              Discarded (`Reference prices`_)
Echo lost, corrupted or extra       Trip cause, drain and flush (`Echo
                                    comparison`_)
Heartbeat missing                   Trip cause (`Watchdogs`_)
Register access error               SLVERR without effect (`Access rules`_)
Table command error                 Error bit without effect (`Table
                                    access`_)
Wrong reset key                     Key discarded (`Two-key reset`_)
Reset of a scope during its walk    Reset refused (`Two-key reset`_)
Session enabled before EPOCH        SLVERR without effect (`Common
                                    registers`_)
Second EPOCH write                  SLVERR without effect (`Common
                                    registers`_)
Event ring queue full               Newest records lost and counted (`Event
                                    ring`_)
A lane's half of the order table    TABLE_FULL for new orders on that lane's
full                                slots, and the walk is unaffected
                                    (`Handles`_)
Replace whose slot and token lie in ORDER_MISMATCH in the slot's lane
different lanes                     (`Order checks`_)
Single-bit error in a protected     Corrected and written back, no other
word                                effect (`Reading a word`_)
Double-bit error in a protected     MEMORY_ERROR reject or discard, trip of
word                                global (`What an uncorrectable word
                                    does`_)
=================================== ==========================================


Ordering and concurrent requests
================================

Message order
-------------

* A port's messages of one class (orders, or cancels) are granted in arrival
  order, because only the head of a queue can be granted.
* Messages of one port, class and session are decided and sent on egress in
  arrival order, whichever lanes they go to, because they leave one admission
  queue in order and two messages of one port are never selected in one
  cycle.
* A port's cancels can overtake its orders, and its messages for different
  sessions can be decided in either order.
* Each session sends messages in the order the lanes wrote them, and gate
  cancels take their place in that order. The lanes never write two messages
  of one session in one cycle.
* Response order is given under `Response order`_.
* Drop-copy records are applied in arrival order, at a fixed distance from
  their last beat.

When ``tod`` counts cycles, the decision stamp of an operation gives its
decision cycle. The two decisions of one cycle share a stamp, and decisions
of later cycles have higher stamps. A model can then replay the rate buckets
exactly.

Requests that meet in one cycle
-------------------------------

The table lists every register, table entry and queue that two requests can
reach in the same cycle, and the outcome.

================================= ============================================
Resource and requests             Outcome
================================= ============================================
Session credit: a gate cancel     The gate cancel takes the credit first. The
and a grant                       grant needs a second free credit
Session credit: several returns   All are counted in that cycle
Egress FIFO: a lane write of a    The message is written into the FIFO,
closed scope's message            dead from that cycle (`Killed messages`_)
Egress FIFOs: writes from both    Always for different sessions. Each is
lanes                             written as if it came alone
Egress FIFO: a start and the      A message that has not started by the
marking of its scope              marking cycle is marked dead
KILLED queue: the rejects of      One per cycle, nearest the FIFO head first
several dead entries              (`Killed messages`_)
Unwind queue: the unwinds of      One per cycle, round robin across the
dead entries in several sessions  sessions, nearest the FIFO head first
                                  within a session
Session response: an ack and a    Offered from the queue not taken from
KILLED reject both waiting        last (`Response order`_)
Response FIFO: framer, a lane and The lane's reject is written at once. The
up to four egress responses       others wait and are served round robin.
                                  The two lanes never write rejects for one
                                  port in the same cycle
Two operations, one in each lane  Never selected together unless the pairing
                                  rule allows it (see `Pairing`_). They then
                                  change no common state and are applied as
                                  if one came after the other, in either
                                  order
Order entry: any two operations   Kept at least 5 cycles apart in the lane of
on one handle                     the handle unless both are drop-copy
                                  records, and applied in select order. The
                                  later sees the earlier's result
Slot, account, port counters,     Applied in select order with forwarding
rate buckets and ladders          from both lanes
Rate bucket: refill and a         The check needs 65,536 units at the start of
passing decision                  the cycle. The new level is
                                  ``min(level + rate, depth * 65536) - 65536``
Cancel bucket: carried tokens, a  All three apply at the same edge, each
debit and a refund                timed as under `Request words`_, and the
                                  count is capped at the depth
Scope state: a trip and the       The trip wins and the reset is refused
second key
Scope state: the second key and   The reset is refused, also in the cycle in
a running walk over the scope     which the walk ends
Walk: a cancel-on-kill trip and   The walk goes on with the trip joined. Its
the walk's end by completion or   timeout restarts and every handle is read
after its timeout                 again
Hardware inhibit: a completed     The output falls in the cycle after the
walk and a cancel-on-kill trip    trip's state change, unless the inhibit-only
                                  action or the timeout holds it
Scope state: a trip and an ARM    The trip wins
Scope state: TRIP writes from     Both are applied, the desk's record first
both ports
Nonce: several trips and resets   The nonce rises by 1 once
Price valid vector: a gap and the The vector is cleared and then the record's
gap's own record                  bit is set
Symbol entry: a price record and  Both take effect. They write different
a table write                     fields
Symbol entry: a price record and  The message sees the price when it is
a strategy message                selected in the cycle after the record's
                                  last beat or later
Table commands from both ports    The desk's enters its lane first
Watchdog: a heartbeat and expiry  The heartbeat wins
In-flight FIFO: a push and an     An echo is compared with every entry whose
echo                              last beat left in the same cycle or earlier
In-flight FIFO: an echo and the   The echo is compared as usual and the
head's age reaching timeout       ageing raises no trip
Configuration write and a lane    Free, until the write response is sent
decision
SMP_ACCOUNTS write and a select   An operation selected in the cycle
                                  ``bvalid`` rises or later uses the new
                                  value
Kill controller: trip causes from Both are applied and recorded, lane 0's
both lanes in one cycle           record first. A MEMORY_ERROR trip comes
                                  from neither lane's trip requests but from
                                  the memory protection unit, and its record
                                  goes before both
MEM_ERROR: first uncorrectable    Lane 0's word is recorded and trips, lane
words of both lanes in one cycle  1's is counted
MEM_ERROR: a clear and an         The clear applies first, so the word is
uncorrectable word in one cycle   recorded and trips
Global two-key reset: the second  The cause counts as cleared in the clear's
key and a MEM_ERROR clear         cycle, so the reset can complete
INJECT_BITS: an arming write and  The flip disarms the register and the
the flip of the armed injection   arming write is lost
INJECT_INDEX: a write while armed The flip uses the index held 1 cycle before
                                  the flipped write
Event ring: a register read and   The read takes the RAM first and the record
a record write                    is written one cycle later
Event ring: a cycle's records and The cycle's records are lost unless a queued
a full queue                      cycle leaves in the same cycle
ERROR_ADDR: a write and a read    The write's address is kept when
SLVERR                            ``bvalid`` and ``rvalid`` rise in the same
                                  cycle, else the later response's
Ack-deadline wheel: a start and   An answer that clears the request or
the start's answer                brings cancels to 0 withdraws a queued
                                  start, and one that arrives as the start is
                                  linked unlinks it in the next cycle. A
                                  report that finds its request cleared, or
                                  its order's cancels at 0, is discarded
Ack-deadline wheel: an unlink and The unlink wins. The walk removes the timer
the bucket walk on one timer      without a report, and a report of it still
                                  waiting for a lane slot is withdrawn
Ack-deadline wheel: an unlink and The offer stands in the unlink's arrival
the offer of its timer's report   cycle, and a report selected then is
                                  discarded at its decision. The report is
                                  withdrawn from the next cycle
Ack-deadline wheel: a start of a  The start removes the timer and is issued
timer still linked                again to link it with its new due time. An
                                  answer that clears the request or brings
                                  cancels to 0 from its first issue until its
                                  second withdraws it
Ack-deadline wheel: a link        The link does not write the lap and lowers
into the loaded bucket in the     the walk's running lap, and the end writes
cycle of the walk's end           the running lap with the link's included
Ack-deadline wheel: a load and    The load reads the lap the link writes. A
a link into its bucket in the     restart there links nothing, and the load
load's issue cycle                then finds the bucket empty and ends it
Ack-deadline wheel:               The operation is dropped without a write or
``ack_timeout`` set to 0 and an   a report, and the walk, its pending relink
operation in its write stage      and the head-valid bits are cleared
================================= ============================================


Reset and initialization
========================

The block has one reset domain. ``rst_n`` is asserted asynchronously, and its
release is synchronized inside the block by two registers.

While ``rst_n`` is low the outputs are at their reset values: all ``tready``,
``tvalid``, ``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` is
low and all ``session_inhibit`` bits are high. A message cut by the reset is
lost. After reset each stream begins with beat 0 of a new message.

Cycle 0 below is the first rising edge of ``clk`` with ``rst_n`` high.

========================== ===================================================
Cycle                      Event
========================== ===================================================
2                          Internal reset released, and initialization
                           starts
3                          The control ports accept transfers (their ready
                           signals are low until then). Registers read their
                           reset values
N + 3                      Initialization done, where N is the largest of
                           SLOT_DEPTH/2, SYMBOL_DEPTH and HANDLE_DEPTH/4
                           (4,099 at full size). Every
                           input stream can take its first transfer, STATUS[0]
                           reads 1 and table commands run
N + 4                      ``session_inhibit`` follows the kill state
========================== ===================================================

During initialization each lane clears its half of the slot table, one
entry per cycle for SLOT_DEPTH/2 cycles, and its copy of the symbol
attributes and reference prices, one entry of each per cycle for
SYMBOL_DEPTH cycles. The buy and sell self-match ladders are cleared one
word of each of their 4 banks per cycle, for SYMBOL_DEPTH/4 cycles. In
parallel each wheel clears the state and previous words of its timers, one
word of each of its 4 banks per cycle, for HANDLE_DEPTH/4 cycles. Both lanes
and both wheels start together, and no input stream accepts a transfer
before all of them are done.

Reset leaves nothing from before it observable, whatever the RAMs still hold:

* the order table is empty, both lanes' never-used counters are 0, so handles
  come from lane 0's counter from 0 and lane 1's from 1, and tokens carry the
  epoch that the desk writes after the reset;
* slot and symbol entries read as zero, the price valid vector is clear,
  and every self-match ladder is empty;
* all queues and FIFOs are empty, and all response and session credits are
  free;
* all scopes are armed, the nonce is 0 and no key is held;
* all sessions are inhibited, EPOCH is 0 and can be written again, and the
  other configuration registers are 0;
* the rate and cancel buckets are empty, each port expects sequence number
  0, and the price feed's expected number is unset;
* neither wheel holds a timer or a report, even if a bucket walk was under
  way, and the event ring, RING_LOST, ``STATUS[3]``, the watchdog counts and
  the statistics are cleared;
* the scrubbers start again at read 0 with their cycle counters at 0, no
  scrub read is offered, and MEM_ERROR, the MEM_COUNT and SCRUB_PASSES
  counters and the injection registers are cleared, with SCRUB_INTERVAL at
  256.


Latency and targets
===================

Idle latency
------------

The designed path of a new order through an idle gate, from its first
ingress beat in cycle 0, is:

=============================================== ======= =====
Step                                            Cycles  Total
=============================================== ======= =====
4-beat order received, checked and queued       5       5
Request word formed                             1       6
Sort, 10 levels                                 5       11
Merge with inserters, 5 levels                  3       14
Grant                                           1       15
Into the admission queue, lane select           1       16
Lane decision                                   6       22
Lane output to the egress FIFO                  2       24
Egress FIFO and first beat                      2       26
=============================================== ======= =====

A lane reject is written to the response path in cycle 24, and its first
response beat is out by cycle 26. The top-level idle-latency test measures
26 cycles to the first egress beat of a passing new order, 26 cycles to the
first response beat of a lane reject, and 7 cycles to the first response beat
of a framer reject. The second lane adds no stage. In either lane, an
operation selected in cycle *x* is decided in cycle *x* + 6 (stamp, kill
state and session mode sampled, rate buckets, quota and free handle checked)
and its egress entry, response, returned credit or table response is written
in cycle *x* + 8. Participation is sampled in cycle *x* itself.

A drop-copy record whose last beat is accepted in cycle *c* is in the select
stage of its lane in cycle *c* + 3, so ``DC_LANE_LATENCY`` is 3. It is decided
in cycle *c* + 9, which is an anomaly's cause cycle.

Targets
-------

======================= ======================================================
Target                  Requirement
======================= ======================================================
Idle latency            A passing new order's first egress beat, and a
                        reject's first response beat, at most 32 cycles after
                        its first ingress beat
Isolation               While port 0 floods new orders and cancels at line
                        rate, every port within its contracted rate keeps a
                        99th-percentile latency of at most 96 cycles and sees
                        no reject it would not get alone (for self-match
                        rejects, see `Participation`_)
Fairness                With all ports backlogged on one session at weights 1
                        to 8, each port's share of every 4,096-message window
                        is within 2 percent of session capacity of its
                        weighted share
Kill                    No new message starts in a killed scope more than 8
                        cycles after the cause
Throughput, new orders  With every session on a 100GbE MAC, every port
                        backlogged with new orders and the drop-copy stream
                        at full rate, at least 95 percent of each session's
                        egress cycles are busy
Throughput, cancels     With every session on a 100GbE MAC and every port
                        backlogged with cancels of live orders, each session
                        sends at least 95 percent of the MAC's message rate,
                        with the drop-copy stream idle and at full rate
======================= ======================================================

The throughput targets hold with and without every account participating in
self-match prevention, for random slots, symbols and accounts, with
``ACK_TIMEOUT`` on and longer than the run. Each port sends every message of
the run on one session (port p on session p mod 4). A port whose messages
alternate between sessions loses a landed grant whenever its head is for
another session (see `Admission arbiter`_), so that traffic measures the
arbiter as much as the lanes and is not covered by these targets. They are measured per session over
the 4,096 cycles that begin 1,000 cycles after the first egress beat of the
run. Every port has PORT_QUOTA at HANDLE_DEPTH/32, and every port and account
rate bucket has its gain and depth at the largest value, so no new order is
rejected QUOTA or for a rate. At full rate the drop-copy stream sends one
record every 4 cycles with no gap from the first start on egress. For the
new-order target the records are acks (type 1) of started orders, in start
order, so they free no handle, and at full size a lane uses fewer than 3,000
of its 8,192 handles by the end of the window. For the cancel targets the
records are fills of one unit on live orders that are not being cancelled. A 100GbE MAC takes each message as one
minimum Ethernet frame, 84 bytes on the wire with preamble and gap, so it
accepts at most one message start every 3.58 cycles and otherwise never
stalls. A new order is then limited by the 64-bit stream and a cancel by the
MAC.

The invariants that must hold at all times are:

* nothing leaves a closed scope later than the kill bound;
* every egressed order has exactly one table entry and one CRC record, and
  every handle returns to the free list exactly once per allocation;
* no admitted order takes a slot's or an account's worst-case exposure past
  its limit;
* free session credits plus messages held equal 8 for every session.


Unit interfaces
===============

The arbiter, the pair sequencer, the exposure unit and the shared unit have
testbenches of their own, and their boundaries are specified here.

Framer to arbiter
-----------------

Each framer exports the heads of its two queues to the arbiter. All framer
outputs are registered.

=============================== ===== ========= ==============================
Signal                          Dir   Width     Meaning
=============================== ===== ========= ==============================
frm_arb_order_valid             out   1         The order queue is not empty
frm_arb_order_msg               out   pl_msg_t  Order queue head
frm_arb_order_next_valid        out   1         A second order is queued
frm_arb_order_next_session      out   2         Session of the second order
frm_arb_cancel_valid            out   1         The cancel queue is not empty
frm_arb_cancel_msg              out   pl_msg_t  Cancel queue head
frm_arb_cancel_next_valid       out   1         A second cancel is queued
frm_arb_cancel_next_session     out   2         Session of the second cancel
arb_frm_order_pop               in    1         Remove the order head at this
                                                clock edge
arb_frm_cancel_pop              in    1         Remove the cancel head at
                                                this clock edge
=============================== ===== ========= ==============================

A head changes only in the cycle after a pop, or when a message is pushed into
an empty queue. A message is pushed at the clock edge that ends the cycle in
which its last beat leaves the framer's input buffer, so a 4-beat order whose
beat 0 is accepted in cycle 0 is a queue head in cycle 5. A pop is only given
while the queue is not empty.

Arbiter
-------

The arbiter (``pl_arbiter``) takes the framer signals above as arrays indexed
by port, and the configuration fields ``port_weight``, ``port_cancel_rate``
and ``port_cancel_depth``.

=============================== ===== ============= ==========================
Signal                          Dir   Width         Meaning
=============================== ===== ============= ==========================
arb_frm_order_pop               out   16            Registered pop pulse, one
                                                    cycle after the grant
                                                    stage
arb_frm_cancel_pop              out   16            Registered pop pulse
arb_lane_valid                  out   4             Admission queue *s* is not
                                                    empty
arb_lane_msg                    out   4 x pl_msg_t  Admission queue heads
lane_arb_pop                    in    4             Pop the head at this edge.
                                                    At most two bits are set
lane_arb_credit_valid           in    2             Lane *L* rejected a
                                                    granted message (bit *L*)
lane_arb_credit_session         in    2 x 2         Its session. When both
                                                    bits are set the sessions
                                                    differ
egr_arb_credit_count            in    4 x 2         Credits returned by egress
                                                    this cycle, 0 or 1 per
                                                    session
lane_arb_gate_request           in    4             The walk wants one credit
                                                    for a gate cancel
arb_lane_gate_grant             out   4             A credit was free and is
                                                    taken at this edge, ahead
                                                    of any grant
=============================== ===== ============= ==========================

For the order in the framer example above, the request word is formed in cycle
5, the grant stage is cycle 15, the framer pop and admission queue write happen
at the edge that ends cycle 15, and ``arb_lane_valid`` is high in cycle 16.
``arb_lane_gate_grant`` is combinational from ``lane_arb_gate_request``, so
the lane must not form the request from the grant in the same cycle.

Measured against a model of start-time fair queuing with the effective-head
rule of `Sort, merge and grant`_, the arbiter guarantees:

* at most one grant per session per cycle, and only with a free credit;
* every landing grant finds its message, and no message is granted twice or
  lost;
* free credits plus messages held equal 8 per session;
* priority cancels never exceed the cancel bucket's tokens;
* the fairness bound and the idle timing above.

Pair sequencer
--------------

The pair sequencer (``pl_pair_sequencer``) makes the choices of
`Selection`_ in the select stage. Its outputs are combinational from its
inputs and its own state, in the cycle the inputs are presented. Handles are
full handles, and per-lane signals are indexed by lane.

=============================== ===== ================= ======================
Signal                          Dir   Width             Meaning
=============================== ===== ================= ======================
init_done                       in    1                 Initialization done
cfg_seq_smp_accounts            in    32                SMP_ACCOUNTS, sampled
                                                        into each message's
                                                        participation bit
cfg_seq_scrub_interval          in    32                SCRUB_INTERVAL
lane_seq_fresh_count            in    2 x 14            Never-used counter of
                                                        each lane, which bounds
                                                        the entries a scrub
                                                        read names
dc_seq_valid_s0,                in    1, pl_dc_rec_t    Drop-copy record due
dc_seq_record_s0                                        this cycle. It goes
                                                        to the lane of its
                                                        token's bit 0
dc_seq_ahead_valid,             in    3, 3 x 14         Handles of records not
dc_seq_ahead_handle                                     yet selected. Entry 0
                                                        is selected in the
                                                        next cycle, entry 1
                                                        in the cycle after.
                                                        Entry 2 is the record
                                                        being received, from
                                                        the cycle after its
                                                        token beat to the
                                                        cycle of its last
                                                        beat, whether or not
                                                        it will enter a lane.
                                                        At most 2 are valid
unwind_seq_valid, _data         in    1, pl_unwind_t    Head of the unwind
                                                        queue
table_seq_valid, _command       in    1, pl_table_cmd_t Waiting table command
walk_seq_valid, _handle         in    1, 14             Next walk read
wheel_seq_valid, _handle,       in    2, 2 x 14, 2      Report offered by each
_cancel                                                 lane's wheel
arb_lane_valid, arb_lane_msg    in    4, 4 x pl_msg_t   Admission queue heads
lane_seq_busy_valid, _handle    in    2 x 4, 2 x 4 x 14 Operations naming a
                                                        handle in the 4 stages
                                                        after select of each
                                                        lane
seq_lane_valid_s0, _op_s0       out   2, 2 x            Operation selected
                                      pl_lane_op_t      into each lane
seq_unwind_take,                out   1, 1, 1, 2, 4     Source taken. At most
seq_table_take, seq_walk_take,                          two bits of
seq_wheel_take, lane_arb_pop                            ``lane_arb_pop``
=============================== ===== ================= ======================

The sequencer also has ``clk`` and ``rst_n``, and the parameters SLOT_DEPTH
and HANDLE_DEPTH, which set the length of a scrub pass. It keeps the phase of
the even cycles of `Selection`_ itself, in a flop that reads 0 in every even
cycle, and the two scrubbers of `Scrubbing`_. A scrub read leaves as an
operation of source scrub, naming handle 2 *i* + *L* when it reads an entry,
and carrying its slot's local index and a flag on the last read of a pass.
``lane_seq_busy_valid`` leaves scrub reads out, because nothing waits for
them.

The unit testbench checks every selection against the rules of `Selection`_,
`Operations on one handle`_ and `Pairing`_, and every source against its
bound under `Bounds`_.

Exposure unit
-------------

Each lane has its own exposure unit (``pl_exposure``, parameter SLOT_DEPTH,
the gate's full slot count). It owns that lane's half of the slot table,
SLOT_DEPTH/2 slots addressed by slot >> 1, and makes the SLOT_OWNER and
SLOT_LIMIT checks. The account open notionals and the ACCOUNT_LIMIT check are
in the shared unit below. Cycle *t* is the cycle in which a request is
presented, with the operation in lane stage S3. Inputs carry the suffix
``_s3`` and are sampled in cycle *t*.

=============================== ===== =============== =========================
Signal                          Dir   Width           Meaning
=============================== ===== =============== =========================
exp_lane_init_done              out   1               All slots are cleared
                                                      (SLOT_DEPTH/2 cycles
                                                      after reset release)
lane_exp_valid_s3               in    1               A request
lane_exp_op_s3                  in    pl_exp_op_e     CHECK, APPLY, READ or
                                                      WRITE
lane_exp_slot_s3                in    13              Full slot number. Bit 0
                                                      is that of the lane and
                                                      is not used
lane_exp_account_s3             in    5               Order's account, or the
                                                      new owner on WRITE
lane_exp_side_s3                in    1               0 buy, 1 sell
lane_exp_symbol_s3              in    12              Order's symbol, or the
                                                      new symbol on WRITE
lane_exp_held_qty_before_s3     in    32              ``held_qty`` before
lane_exp_held_qty_after_s3      in    32              ``held_qty`` after, if
                                                      committed
lane_exp_fill_s3                in    32              Fill quantity, 0 unless
                                                      a fill
lane_exp_long_limit_s3          in    32              WRITE: new long limit
lane_exp_short_limit_s3         in    32              WRITE: new short limit
lane_exp_position_s3            in    32              WRITE: new position
lane_exp_repair_s3              in    1               WRITE: a repair, which
                                                      writes the two fields
                                                      below as well and reads
                                                      nothing
lane_exp_open_buy_s3,           in    32, 32          Repair: new held buy and
lane_exp_open_sell_s3                                 sell quantities
lane_exp_inject                 in    pl_inject_t     Injection register
exp_lane_inject_done            out   1               The flipped word is
                                                      written this cycle
exp_lane_corrected_s6,          out   1, 1, 9         Cycle *t* + 3: the
exp_lane_uncorrectable_s6,                            status of the slot word
exp_lane_syndrome_s6                                  the request uses, and
                                                      the syndrome of a read
                                                      from the RAM (0 for a
                                                      forwarded word)
exp_lane_owner_ok_s6            out   1               Cycle *t* + 3: the
                                                      slot's account and
                                                      symbol equal the
                                                      request's
exp_lane_slot_ok_s6             out   1               Cycle *t* + 3: the slot
                                                      check passes
lane_exp_commit_s7              in    1               Cycle *t* + 4: apply the
                                                      request
exp_lane_slot_s7                out   pl_slot_view_t  Cycle *t* + 4: the slot
                                                      entry after the request
=============================== ===== =============== =========================

The operations are:

* CHECK, for a new order or replace: the slot check of `Exposure
  arithmetic`_ with ``dq = held_qty_after - held_qty_before``. A
  non-positive increase passes.
* APPLY, for a drop-copy record, an unwind or a release: never checked.
* READ: ``exp_lane_slot_s7`` returns the entry.
* WRITE: sets account, symbol, limits and position, keeping ``open_buy`` and
  ``open_sell``.

A commit of CHECK or APPLY adds ``dq`` to the side's open quantity and moves
the position by the fill (up for a buy, down for a sell). A request whose
slot word is corrected writes it back in its commit cycle, whether or not it
commits, and a request whose word is uncorrectable writes nothing, whatever
its commit input says. The parameter LANE names the lane for injection.

The driver presents at most one request per cycle, leaves the cycle after a
WRITE empty, gives every request its commit exactly 4 cycles later (a WRITE
must commit, and a cycle with no request commits nothing), and sends no
request before ``exp_lane_init_done``. Requests in back-to-back cycles on the
same slot are exact: each sees every earlier committed request. Before
initialization is done all slots read as zero.

Shared unit
-----------

The shared unit (``pl_lane_shared``) holds what both lanes change: the
account open notionals, with the held-notional multipliers and the
ACCOUNT_LIMIT check, and the port and account rate buckets. It holds no
protected word. A record or unwind whose slot word is uncorrectable still
commits here, so its shared changes apply while the exposure unit leaves the
slot word. It has one port
per lane, and element *L* of every per-lane signal carries lane *L*'s
operation of that cycle. Cycle *t* is again the cycle of the S3 request.

=================================== ===== ================ ====================
Signal                              Dir   Width            Meaning
=================================== ===== ================ ====================
lane_shared_valid_s3                in    2                A request
lane_shared_op_s3                   in    2 x pl_exp_op_e  Only CHECK and APPLY
                                                           touch the account
lane_shared_account_s3              in    2 x 5            Order's account
lane_shared_side_s3                 in    2                0 buy, 1 sell
lane_shared_held_price_before_s3    in    2 x 32           ``held_price``
                                                           before
lane_shared_held_qty_before_s3      in    2 x 32           ``held_qty`` before
lane_shared_held_price_after_s3     in    2 x 32           ``held_price``
                                                           after, if committed
lane_shared_held_qty_after_s3       in    2 x 32           ``held_qty`` after,
                                                           if committed
shared_lane_account_ok_s6           out   2                Cycle *t* + 3: the
                                                           account check passes
lane_shared_consume_s6              in    2                Cycle *t* + 3: take
                                                           a token from the
                                                           port and account
                                                           buckets
lane_shared_port_s6                 in    2 x 4            Port of the consume
lane_shared_rate_account_s6         in    2 x 5            Account of the
                                                           consume
shared_lane_port_token              out   16               A port's bucket
                                                           holds a token
shared_lane_account_token           out   32               An account's bucket
                                                           holds a token
lane_shared_commit_s7               in    2                Cycle *t* + 4: apply
                                                           the request
shared_reg_open_buy                 out   32 x 64          Open buy notional
                                                           per account
shared_reg_open_sell                out   32 x 64          Open sell notional
                                                           per account
=================================== ===== ================ ====================

A CHECK fails when ``dn = held_price_after * held_qty_after -
held_price_before * held_qty_before`` (65-bit signed) is positive and the
account's open notional on the side plus ``dn`` exceeds the limit. A commit
of CHECK or APPLY adds ``dn`` to the account's open notional of the side. The
account limits are sampled from the configuration in cycle *t* + 1, and each
request is checked against the limits it sampled, so a limit change under
traffic is exact. The open notional outputs are registered, so a commit in
cycle *t* + 4 shows from cycle *t* + 5. The token outputs hold every consume
of earlier cycles from both lanes, and the bucket rules are those of `Rate
buckets`_.

The driver follows the exposure unit's rules in each lane and, in addition,
never presents two requests of one cycle that touch one account, nor two
consumes of one cycle on one port or one account. Requests in any two cycles
are exact whichever lanes they come from: each sees every earlier committed
request.
