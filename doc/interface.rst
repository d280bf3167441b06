=================================
Puelo-PTR Interface Specification
=================================

Puelo-PTR is an inline pre-trade risk gate and kill switch. It sits between 16
strategy ports and 4 exchange order-entry sessions. Every order, replace and
cancel that a strategy sends is framed, arbitrated onto its session by
start-time fair queuing, checked in a single serial check lane against price,
quantity, notional, position and rate limits, stamped with an order token and
sent. The exchange's answers come back already decoded on the drop-copy
stream and pass through the same lane, so every change to risk state is made
in one place, one operation per cycle, in one order. A kill controller watches
for trouble and closes a port, an account, a session or the whole gate within
8 cycles.

This document specifies what you see at the ports and registers of
``pl_top``. It is written so that a transaction-level model and its tests can
be built from it without reading the RTL. Field positions and codes agree with
the package ``pl_pkg`` and with the software header ``include/pl_regs.h``.

.. contents::
   :local:
   :depth: 2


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
in a stated cycle. Every timeout in this document is counted in clock cycles.

Numbers written like ``0x10`` are hexadecimal.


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
============== ========= ======================================================

The parameters exist so that the layout can be run at reduced sizes. Every
rule in this document holds at any size. Token and table fields keep their
full widths, and values at or above a reduced depth are rejected as out of
range.

Clock, reset and time
---------------------

========= ====== ====== ======================================================
Port      Dir    Width  Meaning
========= ====== ====== ======================================================
clk       in     1      Clock, 533 MHz
rst_n     in     1      Reset, active low, asynchronous assertion
tod       in     64     Time of day, sampled for stamps, the token epoch and
                        the event ring
========= ====== ====== ======================================================

Streams
-------

Each stream has the signals ``<name>_tvalid``, ``<name>_tready``,
``<name>_tdata[63:0]`` and ``<name>_tlast``. Per-port and per-session
streams are packed arrays indexed by port (0 to 15) or session (0 to 3).

============= ======= ========= ==============================================
Stream        Count   Dir       Carries
============= ======= ========= ==============================================
ingress       16      in        Strategy messages from port *p*
response      16      out       Acks and rejects to port *p*
egress        4       out       Messages sent on session *s*
echo          4       in        A copy of what the encoder of session *s* sent
dropcopy      1       in        Exchange records, already decoded
refprice      1       in        Reference prices
============= ======= ========= ==============================================

Control ports
-------------

There are two AXI4-Lite slaves with 16-bit addresses and 32-bit data. The
risk desk port uses the prefix ``desk_`` and the safety controller port the
prefix ``safety_``. Each has the five channels ``aw`` (``awvalid``,
``awready``, ``awaddr[15:0]``, ``awprot[2:0]``), ``w`` (``wvalid``,
``wready``, ``wdata[31:0]``, ``wstrb[3:0]``), ``b`` (``bvalid``, ``bready``,
``bresp[1:0]``), ``ar`` (``arvalid``, ``arready``, ``araddr[15:0]``,
``arprot[2:0]``) and ``r`` (``rvalid``, ``rready``, ``rdata[31:0]``,
``rresp[1:0]``). The protection bits are ignored.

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

Every message has a fixed layout in 64-bit beats. A bit that is not named in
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
when a new order passes the lane and is carried, unchanged, by every later
replace, cancel, response and drop-copy record of that order.

======== ========== ==========================================================
Bits     Field      Meaning
======== ========== ==========================================================
[13:0]   handle     Index of the order's entry in the order table
[23:14]  generation Incremented (modulo 1024) each time the handle is freed
[47:24]  epoch      ``tod[23:0]`` sampled in the first cycle after reset
                    release
======== ========== ==========================================================

A token is *current* when its epoch equals the epoch captured at the last
reset, its handle has been allocated since that reset and is not free, and its
generation equals the entry's generation. Every other token is *unknown*. The
epoch makes tokens issued before a reset unknown afterwards, even though the
handle counter and the generations start again from zero. Two resets whose
release cycles see the same ``tod[23:0]`` reuse an epoch, and the gate cannot
tell their tokens apart.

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
KILLED from egress  The cycle the message was  As for a lane reject
                    dropped or marked dead
Framer reject       The cycle the message's    Cancel or replace of the right
                    last beat is accepted      length: the token beat's
                                               ``[47:0]``. Otherwise 0
=================== ========================== ===============================

In a framer reject the type field is beat 0 ``[3:0]`` as received, and the
seq field is beat 0 ``[47:32]`` for types 1 to 3 and 0 for every other type.

Drop-copy records
-----------------

The drop-copy stream carries the exchange's records for every session,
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
heartbeat holds one credit from when its first beat is accepted until the
last beat of its response is accepted on the response stream. A port with no
free credit, or whose queue for the arriving message's class is full, holds
``ingress_tready`` low. The credit affects only the port's own ingress. It
never changes what the port offers to the arbiter, so a port whose response
stream stalls cannot block the other ports or lose its place in arbitration.


Admission arbiter
=================

The arbiter moves queued messages from the ports onto sessions. It grants at
most one message per session per cycle and only to a session that is *free*,
meaning it holds a session credit.

Session credits
---------------

Each session has 8 credits, equal to the depth of its egress FIFO. A credit is
taken when a message is granted, or when the mass-cancel walk takes one for a
gate cancel, and it is returned when one of these happens:

* the message's last beat leaves the egress FIFO;
* a dead entry is removed from the egress FIFO;
* the lane rejects the message;
* the egress mux drops the message as it is written into the FIFO.

Free credits plus messages held always equal 8. A message is held from its
grant until its credit returns, and a dead entry is held until it leaves the
FIFO, so the egress FIFO can never overflow.

Request words
-------------

In every cycle each port offers one request word for the head of one of its
queues:

1. its head cancel, at priority class, while its cancel bucket holds a token;
2. otherwise its head order, at order class;
3. otherwise its head cancel, at order class.

The cancel bucket holds tokens in units of 1/65,536. It gains
``port_cancel_rate`` units every cycle up to ``port_cancel_depth`` whole
tokens and starts empty after reset. A priority offer takes one token when
the word is formed and gives it back if the word is not granted, so a port
never has more priority words in flight than tokens.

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
* The head message's start tag is ``S = max(V[s], F[p][s])``.
* When a grant lands, ``F[p][s]`` becomes ``S + charge`` and ``V[s]`` becomes
  ``S``.

Comparisons use offsets from ``V[s]`` modulo 2^24. An offset of 2^23 or more
means the tag is behind ``V[s]``, and the start tag is then ``V[s]``. The
arbiter refreshes every finish tag at least once every 64 cycles and sets it
to ``V[s]`` when it is behind, so an idle port's tag never falls far enough
behind to wrap ahead. Live tags stay within 2^22 of ``V[s]``. A model may
therefore use unbounded integer tags with ``S = max(V[s], F[p][s])``.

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

A port learns of a grant only when it lands, so copies of its old head are
still in the pipeline. The grant stage therefore applies two rules:

* A word is discarded at the grant stage if its port no longer has a queued
  message for that session at the head of the queue the word names (including
  one already bound by a grant in the same cycle). The session is then
  granted to the first remaining word of that session above its inserter, in
  the same cycle.
* A grant binds to the port's current head of the granted class when it
  lands, not to the message whose copy won. If that head belongs to another
  session or the queue is empty, the grant is dropped and the credit
  returned.

Tags are charged at landing, so long-run shares are exact and a port can run
ahead of its share only by the grants that land while its stale words are in
the pipeline.

A granted message moves into its session's admission queue (8 deep). The
lane takes messages from the admission queues.

Fairness bound
--------------

Take one session with a set of ports, all backlogged on it with new orders,
with weights *w_i* and total weight *W*. Over any window of *N* granted
messages, the number *n_i* granted to port *i* satisfies

    ``| n_i - N * w_i / W | <= 2 + P * w_i / W + 2 * D``

where *P* is the number of backlogged ports and *D* = 10 is the arbiter depth
in cycles. The first two terms are the start-time fair queuing bound for
messages of equal size. The last term covers grants landing while a stale
word is in flight, at most *D* for the port itself and *D* for the others
together. For 16 ports with weights 1 to 8 (each weight twice, *W* = 72) the
bound is at most 24 messages, which is 0.6 percent of a 4,096-message window
against the target of 2 percent.


Check lane
==========

The lane takes one operation per cycle and never stalls once an operation has
entered. Everything it writes downstream has space reserved before the
operation enters. Operations come from these sources, highest priority first:

1. drop-copy records;
2. unwinds of messages dropped by a kill;
3. table commands from the control ports and missed-deadline reports from the
   ack-deadline wheel, each of which is given a lane slot at least once every
   16 cycles;
4. reads of the mass-cancel walk, at most every other cycle while granted
   messages are waiting;
5. granted strategy messages, round robin across the four admission queues.

Every operation passes through the same nine stages (select, order-entry
read, entry data and symbol read, slot read and multiply, multiply and
forwarding, headroom preparation, decision, commit, output), so all have the
same latency. Every decision is stamped with ``tod[31:0]`` sampled in the
decision cycle.

Each operation sees the state left by every operation that entered the lane
before it, whatever the distance between them. Results of a decision are
forwarded to the next operation on the same slot, account, port or order
handle. A model can therefore apply lane operations one at a time in lane
order.

Lane reject reasons
-------------------

The lane rejects a message for the first reason in this table that applies.
Reasons 0x10 to 0x17 depend only on the message, configuration, scope state
and tables that no lane operation writes in the same cycle. They are settled
before the decision stage. Reasons 0x20 to 0x2A depend on shared state and
are all checked in the decision stage with the previous operation's results
forwarded.

====== ================ ============ =========================================
Code   Reason           Applies to   Rejected when
====== ================ ============ =========================================
0x10   KILLED           N R C        A scope of the message is tripped, or
                                     (N, R) is cancel-only
0x11   SESSION_MODE     N R C        The session is inhibited, or (N, R) the
                                     session is cancel-only
0x12   SLOT_OWNER       N R          The slot's account or symbol differs from
                                     the message's
0x13   RESTRICTED       N R          The symbol's restricted flag is set
0x14   NO_PRICE         N R          The symbol has no valid reference price
0x15   COLLAR           N R          The price is outside the collar band
0x16   MAX_QTY          N R          Quantity above the account's maximum
0x17   MAX_NOTIONAL     N R          Price times quantity above the account's
                                     maximum order notional
0x20   UNKNOWN_ORDER    R C          The token is unknown
0x21   NOT_OWNER        R C          The order belongs to another port
0x22   ORDER_MISMATCH   R C          Session differs from the order's, or (R)
                                     account, slot, symbol or side differs
0x23   ORDER_STATE      R C          The order is finished, or (C) a cancel is
                                     pending, or (R) any request is pending
0x24   BELOW_FILLED     R            New quantity not above the filled
                                     quantity
0x25   SLOT_LIMIT       N R          Slot headroom exceeded
0x26   ACCOUNT_LIMIT    N R          Account notional headroom exceeded
0x27   PORT_RATE        N R          The port's rate bucket holds no token
0x28   ACCOUNT_RATE     N R          The account's rate bucket holds no token
0x29   QUOTA            N            The port holds its quota of handles
0x2A   TABLE_FULL       N            No handle is free
====== ================ ============ =========================================

In the table, N is a new order, R a replace and C a cancel. A check that does
not apply to a type is skipped. Replaces are checked on their new price and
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
mode is checked only in the lane, so messages already written into an egress
FIFO are still sent after a mode change. Gate cancels are never subject to
the session mode.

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

ORDER_STATE
   The order is finished. For a cancel, also when a cancel is pending and has
   not expired. For a replace, also when a new order or replace request or a
   cancel is pending, expired or not.

BELOW_FILLED
   A replace whose new quantity is not above the order's filled quantity. A
   replace must leave something open.

Exposure checks
---------------

The exposure checks are worst case. They are given in full under `Exposure
arithmetic`_. In short, a new order or a replace that raises its order's held
quantity by ``dq > 0`` passes the slot check when

* buy: ``position + open_buy + dq <= long_cap``;
* sell: ``open_sell + dq - position <= short_cap``;

with ``long_cap = min(long_limit, 2^31 - 1)`` and
``short_cap = min(short_limit, 2^31)``. A message that raises its order's
held notional by ``dn > 0`` passes the account check when the account's open
notional on its side plus ``dn`` is at most the account's limit for that side.
A message that raises neither passes both.

Rate buckets
------------

Each port and each account has a rate bucket. A bucket's level is kept in
units of 1/65,536 token. Every cycle the level becomes
``min(level + rate, depth * 65536)``. Levels are 0 after reset. A new order or
a replace needs at least one whole token (65,536 units) in both its port's
bucket and its account's bucket. It takes one token from each only when the
whole decision passes. Cancels are never rate-checked in the lane.

Handle quota
------------

Each port holds at most ``port_quota`` handles. A handle counts against its
port from allocation until it is freed, whatever the state of its order. A
new order is rejected QUOTA when its port already holds ``port_quota``
handles, and TABLE_FULL when no handle is free.

What passing does
-----------------

A message that passes every check is committed and written into its
session's egress FIFO:

* New order: a handle is allocated (see `Handles`_), its entry is written
  with state live and a new order request pending, the port's handle count
  rises by one, one token is taken from each rate bucket, and the order's
  held quantity and notional are added to the slot and account.
* Replace: the new price and quantity are stored, a replace request is
  pending, one token is taken from each rate bucket, and the increases in
  held quantity and notional are added.
* Cancel: a cancel request is pending.

A rejected message changes no state other than its port's sequence number,
which the framer has already advanced. Its response is written by the lane
with the decision stamp, and its session credit returns.
