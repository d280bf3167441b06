=====================
Top-Level Harness
=====================

The harness drives ``pl_top`` from C++ through Verilator. It holds models of
the 16 strategy engines, the 4 session encoders with their echo streams, the
exchange that answers on the drop-copy stream, the reference-price feed and
both control masters. A transaction-level reference model, written from the
*Puelo-PTR Interface Specification*, checks everything the block sends.

Building and running
====================

``make test`` builds ``obj_dir/Vpl_top_tb`` from ``dv/top/pl_top_tb.sv``, the
C++ files in ``dv/top/`` and the RTL file lists ``rtl/pl_top.f`` and
``rtl/pl_checkers.f``, with assertions on and random initial values. Each
top-level test is one run of the harness with fixed seeds, listed in
``dv/top/test.mk``. You can also build the harness alone with
``make obj_dir/Vpl_top_tb`` and run it by hand:

.. code-block:: sh

   obj_dir/Vpl_top_tb --scenario=flood --flood-port=3 --seed=11
   obj_dir/Vpl_top_tb --scenario=kill --scope=account:7 --action=cancel-on-kill --seed=4

A run prints its progress and ends with a line that starts with ``PASS:`` or
``FAIL:``. The exit status is 0 only for a pass. Add ``+verilator+rand+reset+2``
to start the design from random register and memory values, drawn from the seed
of ``--seed``. ``make test`` runs every top-level test so.

A second harness, ``build/top-layout/Vpl_top_tb``, is built from the RTL at the
table sizes of the layout (SLOT_DEPTH 64, SYMBOL_DEPTH 256 and HANDLE_DEPTH 64),
without coverage counters. ``make test`` builds it after the first, and you can
build it alone with ``make build/top-layout/Vpl_top_tb``. The tests of
``TOP_LAYOUT_TESTS`` in ``dv/top/test.mk`` run on it, and the coverage report
leaves them out.

====================== ========================================================
Option                 Meaning
====================== ========================================================
``--scenario=NAME``    Scenario to run. ``--scenario=list`` prints them
``--seed=N``           Seed of every random choice in the harness
``--cycles=N``         Traffic cycles of the random scenarios
``--flood-port=P``     Flooding port of the flood scenario
``--scope=S``          ``port:N``, ``account:N``, ``session:N`` or ``global``
``--action=A``         ``inhibit`` or ``cancel-on-kill`` for the kill scenario
``--fault=F``          Fault of the echo, drop-copy anomaly and reset-idle
                       scenarios. In the kill-queued scenario, the lane cause
                       that trips the account: ``mismatch``, ``overfill`` or
                       ``deadline``
``--expect-walk``      Kill and table-full scenarios: fail unless the mass-cancel
                       walk cancels every live order of the tripped scope
``--stall-session=N``  Kill scenario: hold session N's egress stream through the
                       mass-cancel walk. Kill-queued scenario: the session held
                       when the scope is not a session (1 by default)
``--trip-flood``       Flood scenario: trip the flooding port with
                       cancel-on-kill halfway through the run
``--ack-timeout=N``    Ack timeout in cycles, written at bring-up. 0, the
                       default, leaves the ack-deadline wheel off
``--walk-timeout=N``   Reset-during-walk scenario: ``walk_timeout`` in cycles.
                       0, the default, lets only completion end the walk
``--load=R``           Random, smp-random, lane-random and deadline-burst
                       scenarios: messages offered by each traffic port per
                       cycle (0.04 by default)
``--targets``          Random scenario: fail when a port's 99th-percentile gate
                       latency is above 96 cycles
``--no-backpressure``  Keep every ready high and every source continuous
``--smp``              Flood, random, idle-latency, fairness and throughput
                       scenarios: set every account's bit in SMP_ACCOUNTS at
                       bring-up
``--smp-levels=N``     Ladder levels per symbol and side of the build under
                       test (8 by default). It must match the design's
                       ``SMP_LEVELS``
``--mac=M``            Session MAC model: ``25g`` (the default), with random
                       backpressure and pauses where the scenario asks for
                       them, or ``100g``, described below
``--mix=M``            Throughput scenario: ``orders`` or ``cancels``
``--dropcopy=D``       Throughput scenario: the drop-copy stream ``full``
                       (the default) or ``idle``
``--sessions=S``       Throughput scenario: ``port`` sends all of port *p*'s
                       messages on session *p* mod 4, as the targets require.
                       ``random`` (the default) gives every message a random
                       session. That traffic lies outside the targets, so its
                       figures are printed and not checked. Measured figures
                       are given in `Random sessions`_
``--layout-sizes``     Throughput scenario: traffic that fits the table sizes
                       of the layout, described below
``--wheel-off-on``     Throughput scenario: once timers are running, write
                       ``ACK_TIMEOUT`` 0, wait out the sweep and write the
                       timeout back before the measured traffic (see
                       `Long ack timeouts`_)
``--flood-slot=N``     Flood scenario: the flooding port sends its orders on
                       slot N only, only 10 percent of its messages are
                       cancels, and its rate bucket has its largest gain and
                       depth, so that it reaches its quota in the slot's lane.
                       The run fails if it never gets a QUOTA reject
``--quota=N``          Flood scenario: the port quota written at bring-up
``--dc-latency=N``     Cycles from a drop-copy record's last beat to its lane
                       decision (9 by default)
``--watchdog=N``       End the run as failed after N cycles
``--verbose``          Print model events
====================== ========================================================

Every bring-up writes EPOCH before it sets any session mode. The value is a
base drawn from the seed plus the number of resets so far, so it changes on
every reset of a run.

Every run also ends as failed if it exceeds its cycle watchdog, if a wait for
a response, a register access or a table command times out, or if traffic
does not drain.

Scenarios
=========

==================== ==========================================================
Scenario             What it does
==================== ==========================================================
idle-latency         Measures a passing order from first ingress beat to first
                     egress beat, and a lane and a framer reject to their first
                     response beat, on an idle gate (limit 32 cycles)
one-port             One order through ack, partial fill, replace and cancel,
                     with table readbacks after each step
random               Random traffic on every port and session, with malformed
                     messages, exchange fills, cancels and lost acks, MAC
                     stalls, price moves and backpressure on every stream. It
                     ends by reading back every order entry used
faults               Random traffic with echo faults, exchange overfills and
                     manual trips, each round followed by two-key resets
reset                Reset in mid-traffic, with a transfer presented on every
                     input and control port in the first cycle after release.
                     Each port must take its first beat in the first cycle
                     its ``tready`` is high. The orders presented lie on
                     slots of both lanes
reset-idle           Reset with nothing in flight, then trade again. With
                     ``--fault=stale-token`` the exchange then fills an order
                     from before the reset, which must name an unknown token
flood                One port floods orders and cancels at line rate. Prints
                     each port's egress share and 99th-percentile gate latency
                     and every event ring record, and checks the others keep 96
                     cycles and see no reject a neighbour could cause
kill                 Trips one scope under traffic, lists the gate cancels,
                     then runs the two-key reset and ARM
expired-cancel-walk  Lets a strategy cancel miss its ack deadline, so the
                     deadline trips a cancel-on-kill account, and checks that
                     the walk cancels the order and its handle is freed
deadline-burst       Ports 12 to 15 send 48 orders on sessions 2 and 3, which
                     the exchange never answers, all started within about 130
                     cycles, while ports 0 to 11 trade on sessions 0 and 1.
                     Every burst order must expire. The ack timeout is 2,000
                     cycles unless ``--ack-timeout`` is given
deadline-laps        Orders timed by ack timeouts of 264,000 and 1,856 cycles
                     share buckets a lap apart, and every report must come in
                     its exact cycle
deadline-rewrite     ``ACK_TIMEOUT`` is rewritten from 16 spans to 261,944
                     cycles with timers linked, and an order started while
                     the walk steps through their bucket must be reported one
                     span later in its exact cycle
reasons              Every framer and lane reject reason
lifecycle            Acks, fills, cancels, replaces, exchange rejects and the
                     crossings of cancels and replaces with fills
dc-anomaly           One drop-copy anomaly (``--fault``: overfill, mismatch,
                     unknown-token, stale-generation, epoch), then the reset
table-full           Fills the order table while one port sits at its quota,
                     and with ``--expect-walk`` runs a mass cancel on the full
                     table, which a second account joins while it runs
price-gap            A sequence gap in the price feed fails closed
rate-edge            Port and account buckets at their edges
echo                 One echo fault (``--fault``: lost, corrupt, duplicate,
                     extra, delayed), then the reset and clean traffic
kill-bound           Manual, echo, drop-copy and watchdog trips under traffic
kill-queued          Holds one session's egress with messages of the scope and
                     of other scopes queued, trips the scope and releases the
                     session from 8 cycles before the cause to 12 after it.
                     Every queued message of the scope must start before the
                     egress block or get KILLED stamped at its marking cycle.
                     The scope is tripped by a TRIP write unless ``--fault``
                     names a lane cause
same-cycle           Requests that meet in one cycle: two TRIPs, a reset key
                     and a trip, ARM and TRIP, one register from both ports,
                     two table commands. Also keys for a scope that is armed
session-modes        Live, cancel-only, inhibited and mode 3
backpressure         Heavy backpressure everywhere, and one port whose response
                     stream stalls
fairness             16 backlogged ports at weights 1 to 8 on one session,
                     every 4,096-message window within 2 percent of its
                     weighted share
ack-deadline         Missed ack deadlines, a late answer and the release
                     command, and reports that wait behind drop-copy fills
wheel-laps           One order with an ack timeout above two wheel spans and
                     six of the same lane, each due one lap earlier in the
                     same bucket, so that their links lower the bucket's lap.
                     The six must be reported one lap before the first, each
                     in the cycle the wheel model places it. Runs about
                     550,000 cycles
registers            Access rules, tenant windows and table command errors
watchdogs            Every watchdog expires: both control ports, every
                     strategy port, the price and drop-copy feeds and the echo
                     of each session, with a reset refused until the source's
                     heartbeat
dc-timing            Measures where a drop-copy record falls among strategy
                     decisions, from its last beat
fill-during-replace  Fills while a replace is pending, buy and sell, at the
                     edges of the price and quantity rules
pairs                Back-to-back messages on one slot where the first is
                     rejected, and replaces at an account's notional limit
notional-edges       New orders and replaces whose price times quantity is
                     exactly an account's maximum notional, one above and one
                     below it, with operands that carry across every byte,
                     half-word and word of the operands and the product, up
                     to the largest price and quantity. Each round sends its
                     orders in one burst, and the reasons ranked around
                     MAX_NOTIONAL are tried at a product one step above the
                     limit and at the limit
ring-overflow        A storm of trips: 12 port watchdogs expiring together
                     every 48 cycles, TRIP writes from both ports, drop-copy
                     anomalies back to back and echo faults on all four
                     sessions. Checks every scope state, the nonce and the
                     kill bound, then that records were lost, counted in
                     RING_LOST and flagged in STATUS[3], and that a reset
                     clears both
reset-during-walk    Trips a cancel-on-kill account while its session is held
                     with more orders than credits, so the walk cannot
                     complete. Both keys during the walk must be refused. With
                     ``--walk-timeout=0`` the reset succeeds once the session
                     is released and the walk has ended, otherwise once the
                     timeout has ended the walk with the session still held.
                     The refused keys are written 1,500 cycles after the trip,
                     or at half a shorter timeout, which must be at least 400
epoch                SESSION_MODE live and cancel-only refused before EPOCH,
                     EPOCH written once, then a reset whose release sees the
                     same ``tod[23:0]`` as the first. A fill naming the order
                     from before it must be an unknown token, although the
                     same order after it has the same handle and generation
dead-head-record     Queues a cancel of an order and orders of a cancel-on-kill
                     account behind a held message on every session, stalls a
                     fill of that order after its token beat for 2,000 cycles,
                     trips the account and releases the sessions. No message
                     may start and no gate cancel go out until the fill ends,
                     and then everything drains and the walk cancels the
                     account's orders
smp-random           Self-match prevention under random traffic, described
                     below
smp-cross            Crosses at an equal price in both directions, an account
                     crossing itself, the best level as levels come and go,
                     and a cancel that removes nothing until it is answered
smp-nonparticipant   No account participating, then a non-participating
                     account that is neither checked nor tracked
smp-replace          Replaces that would cross, a replace pending, a replace
                     at the tracked price and a refused replace
smp-finish           The four ways an order with two tracked prices is
                     finished, each followed by sells at both prices
smp-distance         Same-symbol operations at lane distances 1 to 6,
                     described below
smp-depth            Eight sell levels moved away from the market by replace,
                     and SELF_MATCH_DEPTH on a full side only
smp-participation    SMP_ACCOUNTS written with ``bvalid`` in an order's
                     select cycle and in the cycle after, described below
smp-table-full       Both lanes' halves of the order table filled with buys
                     at one price on one symbol, each with a same-price
                     replace pending
smp-kill             Messages of a cancel-on-kill account queued on a held
                     session, then the trip, the flush and the walk
smp-reset            Reset in mid-traffic with tracked orders, an order and a
                     ladder read in the first cycles after release
smp-same-price-join  An order admitted before its account joins, replaced at
                     its own price after it joins. The new price is tracked,
                     and REPLACED keeps it tracked as the order's price
smp-fill-replace     Fills that reach the larger quantity of a pending replace,
                     once with a smaller and once with a larger new quantity.
                     Both prices go at the fill, and the replace's answer
                     finishes the order
smp-leave            An account stops participating while its buy is tracked.
                     The buy still crosses sells of other accounts until the
                     exchange confirms its cancel
smp-entry-symbol     Ladder removals by drop-copy records, a cancel and
                     unwinds, which take the symbol from the order entry, on
                     one symbol of each ladder bank, described below
throughput           Every port backlogged on the 100GbE session model,
                     described below
lane-account-pair    Two new orders of different accounts offered in one cycle
                     in both lanes must share a stamp. Orders of one account
                     in both lanes, offered in one cycle and back to back,
                     must not, and only one fits the account's notional limit
                     or its rate bucket
lane-port-pair       One port's orders in both lanes in turn with one token in
                     its bucket, then with a quota of 1, which lets it hold one
                     handle in each lane
lane-dc-cancel       A fill beside a cancel in the other lane must share a
                     stamp. A fill beside a cancel in its own lane, or beside a
                     new order, must not
lane-unwind-new      A message killed on egress is unwound while 30 orders of
                     the other lane, timed one a cycle around the unwind, are
                     decided. With another account the lane counters must show
                     one operation in lane 0, 30 in lane 1 and one paired
                     cycle, so the unwind shared its stamp with an order, and
                     every order passes. With the same account no cycle is
                     paired, and only one order fits the notional limit. It
                     must be decided 10 cycles after the KILLED stamp, in the
                     cycle after the unwind. The freed handle and the account
                     notional are read back
lane-replace-cross   Replaces whose slot and token lie in different lanes,
                     against replaces with the same faults inside one lane
lane-quota-fill      Every port fills lane 0 to its quota, which sum to half
                     the handles. Lane 0 then answers QUOTA and lane 1 still
                     takes orders, and a quota above the sum gives TABLE_FULL
reset-uneven-lanes   Live orders in lane 1 before a reset, then far more
                     handles allocated in lane 0 than in lane 1, a
                     cancel-on-kill trip and table reads of the stale handles
lane-smp-distance    A sell and a crossing buy of the same symbol in different
                     lanes, and the removal of the sell by a record, at lane
                     distances 0 to 6
lane-smp-select      Two orders decided in one cycle in different lanes, with
                     the SMP_ACCOUNTS write's ``bvalid`` swept from 12 cycles
                     before their decision to 4 after it
lane-two-trips       Two orders in different lanes that start in one cycle
                     miss their ack deadlines, and both trips are recorded
                     with one time
lane-kill-walk       A cancel-on-kill trip of an account with live orders in
                     both lanes and messages queued on a held session
lane-random          Random traffic in which conflicts across the lanes are
                     frequent, described below
lane-report-exact    Orders on two silent sessions miss their deadlines in
                     both lanes, accounts with cancel-on-kill start walks, and
                     order table reads of the same handles run beside the
                     reports. Reports must come in both lanes
lane-quota-lowered   Port 0 fills its quota in lane 0, its quota is then
                     halved and port 1's raised by half. The other ports fill
                     their quotas without a reject, and port 1 finds lane 0
                     full after exactly its old quota
lane-counters        Six pairs of orders of two accounts timed into one cycle
                     in both lanes. Each pair must raise LANE_PAIRED by
                     exactly one, as many cycles as the ports showed with two
                     decisions, and both lane counters by the same count. Then the
                     lane-kill-walk test with slot table reads in flight beside
                     the unwinds and the walk, and the lane counters
lane-free-gap        Lane 0 full with every port below its quota, then an
                     exchange reject frees a handle and a new order is decided
                     1 to 4 cycles later. Only the order 4 cycles later passes
lane-walk-report     1,416 live orders fill both lanes. Account 12 then starts
                     8 unanswered orders in four pairs 300 cycles apart, the
                     pairs taking the lanes in turn, and account 7 trips with
                     cancel-on-kill so that the walk reads while the reports
                     come. Every report must
                     be selected inside the walk, from both wheels, every live
                     order of account 7 gets its gate cancel, and the paired
                     cycles less those with two reports must be at least one
                     (a walk read beside a report)
lane-two-trips-scope Two orders of one account in different lanes start one
                     cycle apart and share a due tick, so both wheels report
                     them in one cycle. Both trips of the account scope must
                     carry one time, lane 0's first. A try whose starts fall
                     in different ticks is repeated, up to three times
lane-unwind-block    Four orders of lane 0 held on a session are killed by a
                     trip, and their unwinds are selected while orders of lane
                     1 arrive. The orders share the unwinds' account, or their
                     ladder bank with both accounts participating, or their
                     port from other sessions, and the scope tripped is one
                     they lie outside. Lane 0 must select only the unwinds, no
                     cycle may pair, every order must pass and none may be
                     decided beside an unwind. An order planned inside the
                     unwinds must be decided in the cycle after the last. The
                     held orders take half of their port's response credits,
                     so in the port case that port's orders are spaced out and
                     the first is planned from the marking measured before. A
                     round with no order planned inside is repeated, up to
                     three times. Handles, notionals and ladders are read back
ecc-registers        Reset values, access types and unmapped holes of the
                     memory protection registers, repairs that must be
                     refused, and the values after a second reset
ecc-saturate         MEM_COUNT written 0xFFFFFFFE, then three corrected and
                     three uncorrectable slot words: both read 0xFFFFFFFF
ecc-single           Single flips at the first, middle and last data bit and
                     the first and last check bit of slot words, entries and
                     free-list words, each read by one kind of operation,
                     described below
ecc-double           A double flip met by each kind of strategy message, a
                     fill, a slot table write, a release, a table read and a
                     new order that pops the free list, each followed by the
                     repair and recovery
ecc-free-entry       A single flip in a free entry at the head of the free
                     list, read by a walk read, a scrub read and a stale-token
                     record alone, then a new order that takes the handle
                     with a stale-token record decided in the next cycle
ecc-walk             Double flips in a live entry and a slot word under a
                     cancel-on-kill walk of global, then repairs, the
                     refused and the accepted reset of global, and a new walk
                     that cancels the repaired order
ecc-unwind           A new order killed on egress and a CANCELLED record on a
                     slot word with a double flip, then the entry, the port
                     count, the notional and the ladder
ecc-scrub-off        40,000 cycles at SCRUB_INTERVAL 0 with a flipped word,
                     then scrubbing at interval 1 corrects it
ecc-quiet-writes     REPLACED and REPLACE_REJECT records that leave the held
                     quantity as it was, each with a flip of its slot word
                     armed, which must stay armed
ecc-double-unseen    A double flip met by a missed-deadline report, a scrub
                     read and the unwind of a cancel, each followed by the
                     repair and recovery
ecc-random           Random traffic with single flips planted in live slot
                     words, entries and free-list words of both lanes,
                     described below
==================== ==========================================================

Four of the tests named ``deadline-*`` in ``dv/top/test.mk`` run the reset,
faults and random scenarios with ack timeouts of 2,000 to 5,000 cycles. The
drop-copy stream cannot carry an answer for every message at that load, so
answers fall behind and many deadlines are missed. Five more run the
deadline-burst scenario, at a load the drop-copy stream keeps up with, at
full load, at 0.03 with a timeout of 1,000 cycles, at 0.02 with a timeout
of 3,000 cycles and at 0.025 with a timeout of 1,200 cycles. In the last,
late answers meet their reports in both lanes and no message is killed. With
no unseen operation, the lane counters then show that a report discarded at
its decision is counted and that a step written while its unlink is issued
makes no report.
deadline-faults-long runs the faults scenario with a timeout of 100,000
cycles. Its seed, and those of deadline-burst-1000 and faults-3, cover lane
and egress branches that the other seeds of the random, faults, reset and
deadline tests leave uncovered.

Two more runs put timers that are due and timers that are not yet due into
one bucket, so that every report depends on how the walk treats the timers
ahead of it. The exchange stays silent in both.

deadline-laps writes ``ACK_TIMEOUT`` 264,000, one wheel span plus 1,856
cycles. In each of 8 rounds it starts two orders, writes 1,856, starts two
more, writes 264,000 again and starts the last two, all inside one window of
256 cycles whose starts share a due tick. In each wheel the short timer is
linked between two long ones that fall due one lap later, so the walk passes
a long timer just before and just after each report. Every short timer must
be reported in the exact cycle that the wheel model gives, and no long one
may expire. The long orders are then acked, which unlinks timers that the walk
has passed.

deadline-rewrite times every order in the wheel of lane 0. It writes
``ACK_TIMEOUT`` 4,197,304 (16 spans and 3,000 cycles) and starts 30 orders
that share a due tick. With the timeout at 2,000 it then starts an order due
in the tick in which the walk next reaches that bucket, and acks it at once,
which leaves the bucket's lap at the walk's own lap. With the 30 timers still
linked, ``ACK_TIMEOUT`` is rewritten to 261,944 and a last order starts 30
cycles after the walk loads the bucket, while the walk steps through the 30
timers. Its timer goes into the loaded bucket and is due one span later. The
run fails unless the start falls 6 to 54 cycles after the load, and unless
the last order is reported in its exact cycle about 262,000 cycles later. An
end of the bucket that wrote the lap of the 30 timers over the lap this link
lowered would leave it unreported. The run lasts about 280,000 cycles.

The kill-queued scenario with ``--fault=deadline`` does not compute the cycle
of the report in advance. Its first
round releases the session well after the report and learns how far the
report falls from the start of the unanswered order. Each later round sends
its unanswered order in the same phase of the 256-cycle buckets and releases
the session at the wanted offset from the predicted report. The offset
reached is measured from the report's cycle as the event ring gives it. Each
offset from -8 to 12 is tried up to three times, and the run fails if one is
never reached.

100GbE session model
--------------------

With ``--mac=100g`` each session's MAC takes a message as one minimum
Ethernet frame, 84 bytes on the wire, which lasts 672 x 533 / 100,000 =
3.58176 cycles at 100 Gb/s and 533 MHz. The MAC keeps a credit in units of
1/100,000 cycle. It gains 100,000 units every cycle, holds at most one frame's
credit plus less than one cycle, and spends 358,176 units when it takes a
first beat. ``egress_tready`` is low on a first beat while the credit is below
one frame, and high at every other time, so a 4-beat message is limited by
the stream and a 2-beat cancel by the MAC. The model replaces the random
backpressure and MAC pauses of the other runs. A session that a scenario
holds stays held.

The throughput scenario writes slots 64 to 127 with random accounts and
symbols, so every account trades in both lanes, and keeps 4 messages queued
on every port. Each message takes a random slot, side and session (or the
port's own session with ``--sessions=port``). Every port
has a quota of HANDLE_DEPTH/32, and every port and account bucket has its
largest gain and depth (0x1FFFF and 0xFFFF). The ack timeout is 200,000
cycles unless ``--ack-timeout`` is given, and the run fails if it lasts
longer. The default is below the wheel span of 262,144 cycles, so the walk
meets no timer before it is due. Longer timeouts are described under
`Long ack timeouts`_. With ``--smp`` every
account participates, buys are priced a tick below the reference and sells a
tick above it. Figures are taken per session over a window of 4,096 cycles
that opens 1,000 cycles after the first egress beat of the measured traffic.
Every throughput test in ``dv/top/test.mk`` runs with ``--sessions=port``.

============================ ========================= ====== ============
Run                          Figure per session        Target One lane
============================ ========================= ====== ============
``--mix=orders``             Cycles with a beat taken  95 %   75 %
``--mix=cancels``            Message starts against    95 %   89 %
``--dropcopy=idle``          the MAC's rate (1,143.6)
``--mix=cancels``            As above                  95 %   67 %
``--dropcopy=full``
============================ ========================= ====== ============

The one-lane figures are the architecture's and are printed beside the
measurement. The exchange model stays silent, and the harness writes the
drop-copy stream itself. From the first egress beat it keeps two records
queued, so the stream sends one every 4 cycles. For new orders the records
are acks of the orders that have started, in start order. For cancels each
port first places 480 orders of 100 lots and waits for all of them to be
acked, and then cancels them in random order. The records are then fills of
one lot on orders whose cancel is not yet queued. The run fails unless 1,023
or more records are taken in the window, or, with ``--dropcopy=idle``, if any
is.

With ``--layout-sizes`` the run fits the tables of the layout build, so that it
can run on the gate-level netlist. Only slots 0 to 63 are traded, on symbols 100
to 163, and slots 32 to 63 are written again so that every account has one slot
in each lane. Every port has a quota of 2, so the 16 quotas sum to the 32 handles
of a lane and no order can meet TABLE_FULL. Handles come back only through
drop-copy records, so a port sends a new order only while it holds fewer than 2
handles in the order's lane, and it counts a handle as held until 64 cycles after
the record that finishes the order is queued. With ``--mix=orders`` the harness
acks every order that has started and then fills its whole quantity. With
``--mix=cancels`` each port sends new orders and cancels of its acked orders in
turn, each cancel at least 32 cycles after the order's ack is queued, and the
harness answers every cancel with a solicited CANCELLED. Acks and finishing
records share the drop-copy stream at full rate, so the records bound the
traffic to about 22 percent of the MAC's message rate with cancels and 11
percent with new orders alone. The figures of each session (busy cycles and
message starts against the MAC's rate) are printed and not checked against the
targets. The run fails if a new order or cancel is rejected or if no cycle
decided an operation in each lane, and it refuses ``--dropcopy=idle``. The test
throughput-layout runs ``--mix=cancels --sessions=port`` with seed 107 on the
harness at the layout sizes, in about 2 seconds.

Random sessions
---------------

The throughput targets cover only traffic in which each port keeps to its own
session. The runs below measure traffic in which every message takes a random
session, which the throughput tests leave out. Every run was made on commit
``2f34faa``, with the harness built by
``make TOP_HARNESS_JOBS=2 obj_dir/Vpl_top_tb``, as

.. code-block:: sh

   obj_dir/Vpl_top_tb +verilator+rand+reset+2 --scenario=throughput --mac=100g OPTIONS

where OPTIONS are those of the table, followed by
``--seed=N +verilator+seed+N`` for the seed given. Each run prints one figure
per session, which is the share of busy egress cycles for new orders and the
share of the MAC's message rate for cancels. The table gives the lowest of the
four sessions and their range, in percent.

Without ``--sessions=port`` every message takes a random session. The harness
does not check these figures against the 95 percent target, so each of these
runs passed on its other checks. The same seeds with ``--sessions=port`` gave
100.0 on every session with new orders and 99.9 to 100.0 with cancels.

========================================= ==== ====== ====== ==============
Options                                   Seed Result Lowest Range
========================================= ==== ====== ====== ==============
``--mix=orders --dropcopy=full``          101  PASS   86.6   86.6 to 93.1
``--mix=cancels --dropcopy=idle``         102  PASS   90.6   90.6 to 95.5
``--mix=cancels --dropcopy=full``         103  PASS   88.8   88.8 to 95.4
``--mix=orders --dropcopy=full --smp``    104  PASS   84.2   84.2 to 94.8
``--mix=cancels --dropcopy=idle --smp``   105  PASS   89.1   89.1 to 97.9
``--mix=cancels --dropcopy=full --smp``   106  PASS   87.3   87.3 to 96.1
========================================= ==== ====== ====== ==============

Long ack timeouts
-----------------

The throughput targets hold for any ``ACK_TIMEOUT`` longer than the run,
including values above the wheel span of 262,144 cycles. A timer that is not
yet due when the walk reaches its bucket stays there while the walk comes
round. Each bucket keeps a lap that is not after the lap of any of its timers,
so the walk bypasses a bucket whose lap has not come in one action
(*Puelo-PTR Interface Specification*, section *Bucket laps*).

With a timeout *T* above the span, the walk first reaches the bucket of a
timer started in cycle *s* at about *s* + (*T* mod 262,144), before the timer
is due. A run therefore measures a long timeout only when that happens to
many running timers inside its window. After the window the harness counts,
from the model's timers, those whose bucket the walk first reaches inside the
window while they still run, prints the count, and fails a run above the span
in which it is below 256.

The cancel runs start the timers of their live orders from about cycle 14,450
and those of their cancels from about cycle 22,450, and they measure from
about cycle 23,450 to 27,550. Every offset *T* mod 262,144 from 1,356 to
8,856 brings the walk to running timers throughout the window. The new-order
runs measure from 1,000 cycles after their first start, so with an offset of
1,356 the walk reaches the run's own timers from about 360 cycles into the
window. For an offset above 3,048 the harness first places 4,096 new orders,
one per port every 16 cycles, which the exchange never answers. It then waits
so that the window opens one offset after the first of them, and the walk
reaches their buckets throughout the window. These orders hold 256 handles
of each port, so the port quota is HANDLE_DEPTH/16 in such a run.

With ``--wheel-off-on`` the run starts timers before it measures: the live
orders of a cancel run, or 256 new orders, one per port every 16 cycles. Once
the gate is quiet, the harness writes ``ACK_TIMEOUT`` 0. The run fails unless
the write stopped at least one timer that started 64 or more cycles before
the cycle *B* in which ``bvalid`` rose, and had therefore been linked. Both
wheels sweep in cycles *B* + 2 to *B* + 4,097. The harness writes the
timeout back after *B* + 4,097, so that no start is held for the sweep, and
then starts the measured traffic. Every bucket is empty after the sweep, and
the first link into each one sets its lap.

The tests use four timeouts: 263,500 (offset 1,356), 271,000 (offset 8,856),
533,000 (two spans and 8,712) and 4,203,160 (16 spans and 8,856). Each test
runs ``--scenario=throughput --mac=100g --sessions=port`` with the options
below. The mixes are ``--mix=orders --dropcopy=full`` (orders),
``--mix=cancels --dropcopy=idle`` (cancels) and
``--mix=cancels --dropcopy=full`` (cancels-dc).

=============================== ========== =============================== ====
Test                            Mix        Other options                   Seed
=============================== ========== =============================== ====
throughput-orders-ack           orders     ``--ack-timeout=263500``        101
throughput-orders-ack-271k      orders     ``--ack-timeout=271000``        101
throughput-orders-ack-533k      orders     ``--ack-timeout=533000``        101
throughput-orders-ack-4m        orders     ``--ack-timeout=4203160``       101
throughput-cancels-ack-263k     cancels    ``--ack-timeout=263500``        102
throughput-cancels-ack-271k     cancels    ``--ack-timeout=271000``        102
throughput-cancels-ack          cancels    ``--ack-timeout=533000``        102
throughput-cancels-ack-4m       cancels    ``--ack-timeout=4203160``       102
throughput-cancels-dc-ack-263k  cancels-dc ``--ack-timeout=263500``        103
throughput-cancels-dc-ack-271k  cancels-dc ``--ack-timeout=271000``        103
throughput-cancels-dc-ack-533k  cancels-dc ``--ack-timeout=533000``        103
throughput-cancels-dc-ack-4m    cancels-dc ``--ack-timeout=4203160``       103
throughput-orders-off-on        orders     ``--ack-timeout=263500``        101
                                           ``--wheel-off-on``
throughput-cancels-off-on       cancels    As above                        102
throughput-cancels-dc-off-on    cancels-dc As above                        103
throughput-orders-ack-smp       orders     ``--ack-timeout=533000 --smp``  104
throughput-cancels-ack-smp      cancels    As above                        105
throughput-cancels-dc-ack-smp   cancels-dc As above                        106
=============================== ========== =============================== ====

Each test prints one figure per session, as in the table under `100GbE
session model`_, and the count of running timers whose bucket the walk
reached inside the window (Met in the table below). The rows with laps kept
were measured by the make target ``test-top-`` followed by the test's name, in
the clean-clone run of ``.ci/run`` on commit ``7c5ca3d``, which differs from
this tree only in the wheel's cover points and in documents, and each passed. The rows without laps were measured on
commit ``e604743``, whose wheel keeps no bucket laps and steps over each such
timer. There a FAIL is the 95 percent check alone, failed on all four
sessions, and the Met column is that of the run with laps. No long-timeout
test is listed in ``dv/known_failures.txt``.

============================== ==== ====== ====== ======= =====
Test                           Laps Result Lowest Highest Met
============================== ==== ====== ====== ======= =====
throughput-orders-ack          kept PASS   100.0  100.0   3,182
                               none FAIL   89.0
throughput-orders-ack-271k     kept PASS   100.0  100.0   4,092
                               none FAIL   82.4
throughput-orders-ack-533k     kept PASS   100.0  100.0   3,988
                               none FAIL   88.3
throughput-orders-ack-4m       kept PASS   100.0  100.0   4,092
                               none FAIL   82.4
throughput-cancels-ack-263k    kept PASS   99.9   100.0   4,199
                               none FAIL   88.8
throughput-cancels-ack-271k    kept PASS   99.9   100.0   4,096
                               none FAIL   85.1
throughput-cancels-ack         kept PASS   99.9   100.0   4,096
                               none FAIL   85.3
throughput-cancels-ack-4m      kept PASS   99.9   100.0   4,096
                               none FAIL   85.1
throughput-cancels-dc-ack-263k kept PASS   99.9   100.0   4,199
                               none FAIL   86.4
throughput-cancels-dc-ack-271k kept PASS   99.9   100.0   4,096
                               none FAIL   86.5
throughput-cancels-dc-ack-533k kept PASS   99.9   100.0   4,096
                               none FAIL   86.5
throughput-cancels-dc-ack-4m   kept PASS   99.9   100.0   4,096
                               none FAIL   86.5
throughput-orders-off-on       kept PASS   100.0  100.0   3,060
                               none FAIL   90.4
throughput-cancels-off-on      kept PASS   99.9   100.0   3,943
                               none FAIL   90.8
throughput-cancels-dc-off-on   kept PASS   99.9   100.0   3,944
                               none FAIL   90.4
throughput-orders-ack-smp      kept PASS   100.0  100.0   3,984
                               none FAIL   86.4
throughput-cancels-ack-smp     kept PASS   99.9   100.0   4,096
                               none FAIL   86.5
throughput-cancels-dc-ack-smp  kept PASS   99.9   100.0   4,096
                               none FAIL   88.9
============================== ==== ====== ====== ======= =====

deadline-laps and deadline-rewrite passed on both commits.

Lane runs
---------

The lane tests time their operations on an idle gate, as the smp-distance
test does. Each message's first beat is held back by its measured latency,
and a record's last beat comes 9 cycles ahead of its decision. A try that
misses its distance is undone and repeated with a corrected shift, up to
three times. The decision cycle of a message is its response stamp, and that
of a record is 9 cycles after its last beat. Two operations that the pairing
rule lets share a cycle and that are offered in one cycle must carry one
stamp, and two that it forbids must not.

The lane-random scenario gives accounts 0 to 5 the slots 64 to 111 in pairs,
one slot of a pair in each lane, on symbols 100, 101, 104, 105 and 108 (ladder
banks 0 and 1), with long and short limits of 400. Every port trades every
one of these slots on every session, a quarter of its messages are cancels
and 15 percent replaces. Accounts 0 to 3 participate at first and one account
flips its bit in each round. Every other round an account is tripped with
cancel-on-kill under traffic. Each round ends with every scope reset and a
ladder read, and the run ends by reading back the slots, the ladders and the
first 1,024 order entries.

Self-match runs
---------------

The smp-random scenario gives accounts 0 to 9 a shared book: each has a slot
on symbols 100, 101 and 102 (slots 64 to 93). Ports 0 to 11 trade two
accounts each at the ``--load`` rate, with buys from 9 ticks below the
reference price to 2 above it and sells the other way round, so that crosses
are frequent and a side often has all its levels taken. Accounts 0 to 6
participate at first. The exchange fills, cancels unsolicited, rejects new
orders and refuses replaces at random.

The run starts with a buy of account 0 that passes the lane but waits on a held
session behind a message that has started. A sell of account 1 at the buy's
price must be rejected SELF_MATCH, the account is then tripped, which kills
the buy on egress and unwinds it, and the same sell must then be acked.

Each round of about 4,000 cycles flips one account's participation bit under
traffic, holds one session's egress for about 180 cycles, trips the account
of the book with the most new orders and replaces waiting for that session
in the middle of the hold, and flips another bit. The account's messages
queued on the held session are killed on egress and unwound, and every
second round the trip is cancel-on-kill, so the walk cancels the account's
orders. A ladder of a random symbol and side is read back every
400 cycles during traffic. At the end of each round the traffic stops, all six
ladders are read back at rest, and every tripped scope is reset and armed.
The run reads back the slots, every order entry used, the event ring and the
counters, and it fails unless it saw at least one SELF_MATCH and one
SELF_MATCH_DEPTH reject.

The tests smp-random-1 to smp-random-3 run it on three seeds, the last without
backpressure. Apart from the throughput tests, the tests whose names end in
``-smp`` run the isolation, fairness, idle-latency and random-ack tests with
``--smp``:

* In the flood scenario every account participates. Each port trades only its
  own symbols, so a port's self-match rejects can come only from its own
  orders, which it would also get alone. The run fails if an in-contract
  port gets a SELF_MATCH or SELF_MATCH_DEPTH reject that a tracked order of
  another port takes part in, and it prints each port's self-match rejects.
  The flooding port quotes a tick below the reference for buys and a tick
  above it for sells, so none of its orders is rejected for self-match and
  its load on the sessions is the same as without participation.
* In the fairness scenario every buy is placed a tick below the reference and
  every sell a tick above it. Every order is checked and tracked, none crosses
  and each side holds one level, so the shares are unchanged.
* The idle-latency scenario also measures a SELF_MATCH reject, a sell that
  crosses its own account's resting buy, against the 32-cycle limit.
* The random scenario reads back the ladders of its 64 symbols at the end.

The directed self-match tests check each response, ladder and entry flag
against the values the specification gives, as well as through the model.
The tests cannot place operations in lane slots, so smp-distance and
smp-participation time them on an idle gate. Each first measures the cycles
from a message's first ingress beat to its lane decision, for a four-beat and
a two-beat message, and holds each message's first beat back so that it is
decided in the cycle wanted. A drop-copy record is decided 9 cycles after its
last beat. In smp-distance the two operations of a pair are decided 1 to 6
cycles apart, and cancels of unknown tokens on other symbols fill every lane
cycle between them. In smp-participation the SMP_ACCOUNTS write is issued so
that its ``bvalid`` rises in the order's select cycle (6 cycles before its
decision) or in the next, measured from a first write on the idle desk port.
Only the first of these selects sees the new value. Both tests take the
distance reached from the decision stamps and the ``bvalid`` cycle, try a
case up to three times, and fail when a distance or offset is never reached.

smp-entry-symbol runs on symbols 120 to 123, one in each ladder bank. Account
10 keeps a buy 40 ticks below the reference price *p* on each symbol for the
whole run, and account 11 sells. Each case places a buy of account 10 at *p*
and removes its tracked prices in one of these ways:

* an ACK and a FILL to the full quantity, back to back on the drop-copy stream
  and so decided 4 cycles apart;
* a cancel, and an unsolicited CANCELLED decided 5 cycles after it, which
  finishes the order while the cancel is still outstanding;
* a replace to *p* + 1, and a FILL to the larger quantity decided 5 cycles
  after it, which removes both prices;
* a partial FILL, and a cancel sent so that the handle rule holds it until 5
  cycles after the FILL, which must change no ladder before the exchange's
  CANCELLED;
* a new order at *p* + 2 and a replace to *p* + 1, each killed on egress on a
  held session and unwound. While the message waits, a ladder read must show
  its price, and its KILLED reject must be stamped after the TRIP write.

4 cycles between two records and 5 between a strategy message and a record on
one handle are the closest the pair sequencer allows, so the later operation
takes the entry from the forwarding of the earlier one's write. The cancel and
replace cases are timed as in smp-distance and repeated, up to three times,
until the distance is reached. Every case runs in each bank three times:
clean, with a single-bit flip in the entry's symbol field (bit 0, 1 or 11 of
the symbol) and with one in the price, new price or side field. The flip is
armed through INJECT_BITS so that the write ahead of the reader under test
plants it. Scrubbing is off, and exactly one corrected entry must be counted
for each flip. A new order that is killed on egress shows no token, so the
unwinds take lane 0 handles, whose free list holds only the test's own, and
the test aims the flip at the handle the specification gives. After each case
the ladders of the symbol, and of the symbol that a flipped bit would name,
must hold the anchor buy alone. Sells of account 11 at the removed prices must
then pass, and one at the anchor must be rejected SELF_MATCH.

Memory protection runs
----------------------

The memory protection tests plant errors through INJECT_INDEX and INJECT_BITS
alone, and each checks that the register has disarmed once the word's next
write has come. Each case reads all twelve MEM_COUNT counters before and after
the operation under test and fails unless exactly the counter named by the
specification rose, by exactly the count it gives. A word is shown clean by
two table reads that leave every counter as it was. Except where a case needs
the scrubber, SCRUB_INTERVAL is written 0 at bring-up, and a scrub case then
runs the scrubber at interval 1 until the counter moves.

In ecc-single a slot word is planted by a slot table write, an entry by an
ACK record and a free-list word by the push of an exchange reject. An unwind
or a missed-deadline report must be the first reader of its word, so the flip
lands on the write of the message's own lane pass instead, and the port or
account is then tripped or left to expire. A walk read is made by a
cancel-on-kill trip of the order's account. The free-list cases take the same
handle back five times in lane 0, where it is the only free handle.

In ecc-free-entry the new order is timed from a latency probe and the record
from its last beat. The record's DC_UNKNOWN_TOKEN trip kills the order on
egress, and its KILLED reject carries the stamp of its marking, 2 cycles after
the record. The test then takes the order as decided the probe's latency after
its first beat, but only when the handle reads free at the next generation,
which shows that the order passed its lane and was unwound. No counter may
move from before the order to after its unwind, because the record ignores the
entry behind the allocation. An attempt that misses the distance of one cycle
moves the record by the distance missed, up to three attempts, and the case
fails when the distance is never reached.

A double flip is planted in two check bits where the case checks the syndrome,
because the syndrome of two check bits is known without the matrix. The
MEM_ERROR value, ``STATUS[5]`` and one new MEMORY_ERROR record naming the word
are checked after every case. The free-list case expects RAM address 0, the
first push of its lane since reset. In ecc-double-unseen the report meets an
entry flipped by its cancel's own write with ACK_TIMEOUT at 3,000 cycles, and
its account must stay armed. The scrub read meets a slot word at SCRUB_INTERVAL
1 and the unwind meets an entry flipped by its cancel's lane pass. The trips of
the scrub read and the unwind are placed from the event ring.

The ecc-random tests plant one flip at a time, at a random codeword bit of a
traded slot word, of a live order's entry or, every third time, of the next
free-list word pushed in a random lane, and wait up to 2,000 cycles for it to
land, with scrubbing at its default interval. The model takes each free-list
flip as read when a new order is given that word's handle. Once the traffic has
drained, every planted slot word and entry that is not a free entry must read
back clean, and at least one free-list flip must have landed. A free-list flip
whose handle was not taken again stays in the list, so only the counters check
it.

The scrub pass is timed by ecc-scrub-pass-layout, which runs the layout
throughput scenario with ``--scrub-pass``. After its measured window it keeps
the traffic going and polls SCRUB_PASSES of both lanes on the safety port
every 16 cycles. Each pass of 32 reads must take at most 32 x 256 cycles plus
1 percent (8,273 cycles), with 24 cycles added for the polling.

What the model checks
=====================

The model follows the block's state at transaction level. It orders every
change by the cycle the specification gives for it: the decision stamp of a
strategy message (``tod`` counts cycles from a fixed offset, so a stamp gives
the decision cycle), the lane decision of a drop-copy record 9 cycles after
its last beat in the lane of its token's handle, the handshake of a register write, and the cause cycle of each
trip. Events are applied a fixed number of cycles behind the simulation, so a
response that arrives after its decision still takes its place in order.

It checks:

* every response: exactly one per strategy message except a well-formed
  heartbeat, with its kind, type, reason, sequence number, token and stamp,
  and the order of responses from one source;
* every egress message: beats equal to the strategy's message with the token
  filled in, the token epoch, the session, and per session the order of lane
  decisions;
* every lane decision against the reason the model predicts, including rate
  buckets replayed from the stamps;
* the exposure invariants after every admission, and every slot, order and
  account readback against the model's tables;
* the echo comparator, with zlib's ``crc32()`` as the expected CRC of each
  message;
* the kill bound, from the cause cycle of every trip to every later start of
  a message of the closed scope;
* the event ring, the scope states, the nonce and the statistics counters;
* the self-match ladders and tracked flags, as described below.

The model routes every operation to its lane as the specification gives it.
When two decisions carry one stamp, it first checks them against the pairing
rule (a drop-copy record only beside a cancel or a report, two strategy
messages on different ports and sessions, two new orders or replaces on
different accounts and, where both accounts participate at select, on
different ladder banks). It then applies them in both orders, fails the run
if the two orders leave any touched entry, slot, account, bucket, handle
count, ladder, scope or outcome different, and goes on from lane 0 first.
Cycles inside a span of lost ring records are not replayed. The run summary
prints how many cycles had two decisions and how many were replayed.

Each lane has its own never-used counter. A handle never used since reset
must be the counter's value in the lane of the order's slot, a freed handle
is not issued again before 4 cycles after its free, and QUOTA and TABLE_FULL
count a freed handle until then.

Every run ends with a check of the lane statistics (LANE_OPS of each lane and
LANE_PAIRED) once the gate is quiet and no walk runs, and the scenarios that
read the other statistics check them at that point too. A run that ends with
traffic in flight or a walk running says so in its log and skips this last
check. The model counts every strategy message, drop-copy record, report,
table command and unwind in the lane that the specification routes it to, and
the reads of every walk. Before the counters are read, the harness probes
each lane's never-used counter by reading the order table entry at the counter
as the model holds it. That entry reads all zero only when no new order killed
on egress took a handle from the counter unseen.

A KILLED reject may come from its lane's decision or from egress, which writes
the message into its FIFO dead or marks it dead later and then sends an unwind
through the lane. The model places a KILLED reject as follows:

* in the lane, when a scope of the message was already closed 2 cycles before
  the stamp, because egress stamps a dead write 2 cycles after the pass and a
  dead mark in the marking cycle;
* in egress, when its first beat is out less than 4 cycles after the stamp,
  which a lane reject cannot be;
* in egress, when its lane decided another strategy message or a drop-copy
  record in the stamp cycle, and for all but one of the KILLED rejects of one
  lane that share a stamp;
* by the order of its port's messages of the same class and session, which
  are decided in arrival order.

A KILLED reject that none of these places adds zero or one operation to its
lane, and the log names how many there are.

A walk makes passes from handle 0 over 2 x max(*U0*, *U1*) handles, half of
them in each lane. With no scope joined after its first possible read and no
walk timeout, the model finds its reads in one of three ways:

* exactly, as one pass, when no session can have held all its credits during
  the walk, counting every message of the session from its first beat and
  every gate cancel from 14 + *h* cycles after the trip for handle *h*, and
  the counters that the passes wrap at are known. They are the counters at
  the trip when the probes find nothing taken unseen since, or the counters
  at the probes when no new order took a handle from them after the walk
  could first read;
* as a whole number of such passes in both lanes, when the credits are the only
  open figure;
* as the same number of reads in both lanes, at least one pass, when a new
  order took a handle from a counter during the walk or an unseen one may
  have.

A walk joined late or cut by its timeout leaves its reads open, and the lane
counts are then checked from below. LANE_PAIRED is checked from below by the
cycles in which the ports showed two decisions, and from above by the selects
that the ports do not show: the passes and unwinds behind KILLED rejects, a
walk read beside each lone record or report, reports discarded at their
decision and reports still waiting.

Missed ack deadlines
--------------------

The model starts a timer for every message that starts on egress while
``ack_timeout`` is not 0. The timer is due at the start cycle plus the
timeout in force in that cycle, and a write of ``ACK_TIMEOUT`` is taken to
hold from 2 cycles after its later handshake, when ``bvalid`` rises. While a
timer is due, the harness reads the event ring on the safety port
(RING_COUNT and RING_LOST every 128 cycles, then every new record), and each
missed-deadline record gives the report's lane decision cycle, one cycle
before its time field. The model applies the report in that cycle: the
expired bit, the account trip, the nonce step and the ring record. Events are
held back until the ring has been read past them, and a check that settles
the model first waits for that read. An order table read is checked against
the model settled at the command's go write and again once its data has been
read, and each expired bit may match either, because a report can reach the
lane between the two.

A wheel model in ``dv/top/pl_tb_wheel.cpp`` replays *Puelo-PTR Interface
Specification*, section *Ack-deadline wheel*, one cycle at a time from reset
release, with one wheel per lane. Starts, unlinks and reports go to the wheel
of their handle. Cycle 0 of the specification is taken as the harness cycle in which
``rst_n`` is first high, so tick *k* begins 256 *k* + 2 cycles after it. The
model captures each start in its start cycle with its due tick, sends an
unlink 2 cycles after the decision of every drop-copy record that clears an
unexpired request or cancel, and issues removals, relinks, starts and the
walk's loads and steps in the order, turns and costs the specification
gives. It keeps the report queue of 4. An unlink withdraws its timer's starts
and reports at the end of its arrival cycle, so a report at the head of the
queue can still be selected in that cycle, and the lane then discards it.
An unlink stays queued through the cycle in which it is issued as a removal,
so a step whose write stage falls in that cycle removes its timer without a
report. Such a report never takes a lane slot and is not counted in the lane
statistics.

The model keeps a 16-bit lap for each bucket and the walk's running lap, and
writes them as the specification gives: a link into an empty bucket sets the
lap, a link into another bucket that the walk has not loaded lowers it, and
a link into the loaded bucket or a step that passes a timer lowers the
running lap, which the end of the bucket writes back. A load whose lap is
after the walk's passes the bucket in its write stage. A link in the write
stage of the cycle in which the walk ends its bucket counts as a link into
the loaded bucket, so the end writes the lower of the two laps. The run
summary prints how many reports were placed at one cycle, how many in a span
of cycles, and how many buckets were passed.

When ``ACK_TIMEOUT`` is written 0, the model stops the wheel in the write's
bvalid cycle. It still chooses an operation in that cycle and drops it, and a
start chosen there moves the session round robin. The wheel is then cleared,
and swept if a timer has been linked since the last sweep. The turn between starts and walk is kept while the wheel is off,
as the last operation issued before the stop left it. A report of a stopped
timer must have been selected before the bvalid cycle, so its decision comes
at most 7 cycles after the write's handshake, and one that the wheel model
placed must come in its window.

A report at the head of the queue is offered from the cycle after its step's
write stage. Its eligible cycles are those in which it is offered, no
drop-copy record is selected and its handle is not busy. In a quiet lane the
model selects it in its first eligible cycle and expects its decision 6
cycles later, exactly. Only records of types 1 to 7 with ``tlast`` on beat 3
are selected, 3 cycles after their last beat. The handle is busy in these
cycles:

* from the cycle after a selected record's beat 1 is accepted until 4 cycles
  after the record's select, however long the stream stalls in between;
* from the cycle after beat 1 of a HEARTBEAT or malformed record until its
  last beat, or its beat 3 if the record is longer, where the handle is the
  one in the low bits of beat 1;
* for 4 cycles after the select of a replace or cancel (6 cycles before its
  decision stamp) or of the other report of the same order.

Reports are selected only in even cycles, counted from cycle 0 above, and
each lane's wheel does this on its own, so a report of one lane never delays
one of the other. Reports rank directly after drop-copy records, and while a
report is offered nothing else that names its handle is selected. An unseen
operation on the handle can therefore hold a report back only when it was
selected in one of the 4 cycles before the report was first offered. The
unseen operations are order table commands and unwinds on the handle,
replaces and cancels on it killed on egress after their lane pass, and walk
reads. Near such an operation (up to 64 cycles after a TABLE_CMD write with
the go bit that names the handle, up to 16 cycles after the stamp of a KILLED
reject on it, while a mass-cancel walk runs), the model places the report
twice: once with the handle free from its first offer, and once with the
handle busy to the end of the third cycle after the first offer. Both
placements are the first even cycle that the rules allow, and the report
must be selected in one of the cycles from the first to the second. The
model takes the select cycle from the ring record within that range.

The report's window then runs from the decision of the first placement to
the decision of the record, and the wheel model goes on from the cycle the
report actually took, so the reports behind it and the walk are placed from
there. Without a record, the model holds the report up to the second
placement, and its window ends 6 cycles after that.

Inside a span of lost ring records there is no record to follow. The wheel
model then takes each report at its first placement and goes on from there,
and it also keeps the latest select the block can have made. That is the
first even cycle the rules allow from the later of the cycle after the latest
select of the report ahead and, near an unseen operation, the fourth cycle
after the latest first offer. The report's window ends 6 cycles after its
latest select, so a report held back widens the windows of the reports
behind it. The latest first offer also follows the walk. The block's walk
issues a step only once the report 4 ahead of it has left the queue, at its
latest select, so a step of the model's walk that comes earlier puts the
block's walk that many cycles behind. The lag carries to every later report
and shrinks by one in each cycle in which the model's walk waits for the
clock and the wheel issues nothing.

The run fails when a report comes before its due time or outside its window,
names a timer the lane had already cleared, or comes twice, and when a
window closes on an open timer with no report.

The wheel model has these known limits:

* Inside a span of lost ring records, a start that the block links behind a
  walk held back by its report queue can go into another bucket than in the
  model, and its report can then fall outside the model's window. No run so
  far has shown this.
* A message that starts in the cycle of an ``ACK_TIMEOUT`` write of 0 or in
  the next, before ``bvalid`` rises, is timed by the model but not counted as
  stopped, so a report of it is not checked.
* A bucket pass changes a report's cycle only when the walk is behind the
  clock. In the wheel-laps test the walk is idle when it passes, so the cost
  of a pass is checked only by the throughput runs with a long ack timeout.

Under a storm of reports, with one every two cycles in each lane, the ring is overwritten
long before the control port can read it (a record takes about 22 cycles to
read). The harness then skips to the newest 64 records and the model marks
the span of the lost records. A rise of RING_LOST between two reads marks a
span in the same way, from the last cycle the model knows to at least the
RING_LOST read. For a timer that falls due in such a span, the model takes
the report from what the other ports show:

* a KILLED response for an account the model holds armed places a report of
  that account's earliest due timer between its due time, the last response
  that passed for the account, and two cycles before the KILLED decision;
* a SCOPE_STATE read that shows the account tripped does the same;
* a window that closes on an open timer places its report inside the
  window, from the decision of its first placement and after the account's
  last passing response.

The report is put on the earliest due timer, but any other due timer of the
account that the ports leave open may have made it. The trip is therefore
placed in the union of the spans of all such timers, which ends no later than
two cycles before the KILLED decision or at the SCOPE_STATE read. A placed
trip carries this span as slack in the lane decisions and the ring check.
The kill bound is counted from the last cycle of the span, which is the
latest cycle the cause can have taken. A trip whose record is read from the
ring is checked from its exact cause cycle.

A timer answered inside a lost span may or may not have been reported first.
NONCE and RING_COUNT may then run ahead of the model by at most the number
of such timers, and a NONCE read adopts the block's value within that bound.
The final ring check matches a record of such a timer by handle and span,
and a placed report by account and span. When a record read later shows that
a placed report was another timer's, the placement moves to that timer and
the record is checked as usual.

The nonce steps once in every cycle with a trip, so a placed report counts
only where its cycle is known. When the placement leaves one cycle, the
report steps the nonce there like a report read from the ring. A report
placed over a wider span steps it on its own, although the block may have
taken it in the cycle of another trip. A NONCE read may then be behind the
model by at most the number of such reports since the last read whose span
holds the cycle of another trip or overlaps the span of another such report,
and the read adopts the block's value within that bound.

Self-match prevention
---------------------

The model keeps SMP_ACCOUNTS with the first select that sees each value,
which is the cycle in which ``bvalid`` rose for its write, and samples it at
each select, 6 cycles before the decision stamp. It keeps the two tracked flags of every order
entry and, for every symbol and side, the multiset of tracked prices. Each
admission, drop-copy record and release changes the flags as the
specification's table of tracked prices gives, and the ladder by the
difference between the entry's tracked prices before and after. Both flags
are cleared when an operation leaves the entry finished or free, and when a
FILL brings the filled quantity to the larger of the order's quantity and the
pending replace's quantity, although the order then stays live until the
replace is answered. From these it predicts SELF_MATCH and SELF_MATCH_DEPTH
at their place in the reject order. A new order or replace is checked against
every tracked price on the opposite side, whichever account's order tracks it
and whether or not that account still participates.

Independently of the prediction, it fails the run when a participating new
order or replace is admitted across a tracked price on the other side, when a
ladder would hold more than ``--smp-levels`` distinct prices, or when a count
leaves 0 to HANDLE_DEPTH. At the end it rebuilds every ladder from the entries
and checks that no finished or free entry tracks a price.

A table 3 read is checked against every state its ladder had between the
handshake of the go write and the TABLE_CMD read that found the command done.
The check waits until the model has passed that cycle, because a decision is
known only from its response. Order table reads also check bits 213 and 214.

A new order or replace that is killed on egress held its price in the block's
ladder from its unseen lane pass until its unwind. It also held its exposure
on its slot and account until the unwind's decision, which comes at least 9
cycles after the KILLED stamp (the unwind is offered from the third cycle
after the marking and decided 6 cycles after its select). For 25 cycles after
such a KILLED stamp the model accepts SLOT_LIMIT or ACCOUNT_LIMIT on the same
side of that slot or account when the killed message's exposure explains it,
because a KILLED stamp does not show whether the lane or egress made it. When a decision or a ladder
read can only be explained by such a message, the model waits for the
message's own KILLED reject and accepts the outcome only if that reject is
stamped in the cycle a scope of the message had just closed, because only then
can it come from egress. The run prints how many outcomes were explained in
this way.

Memory protection
-----------------

The model keeps the flipped codeword bits of every word that an injection has
planted, keyed by table, lane and local index (for the free list, by the
handle pushed). Every other word is clean. An armed injection lands on the
first write of the word it names whose decision is at least 2 cycles after
the INJECT_BITS write's handshake. A write is every change an operation
commits to the word and every write-back of a word it met corrected, as the
specification's table of words read gives. A single flip is counted at each
read and left clean by the write-back, except in a free entry. A double flip
gives the outcome of its operation kind and is counted, and the first raises
the MEMORY_ERROR trip on global and the MEM_ERROR record, with the syndrome
known when both bits are check bits and otherwise checked to be non-zero and
of even weight.

A table command is taken to be decided 10 cycles after the handshake of its go
write, which is its first offered cycle on an idle gate plus the 6 cycles from
select to decision. The words it meets, its write-backs and its MEMORY_ERROR
trip take that cycle, while its other changes are applied when TABLE_CMD reads
done.

MEM_COUNT is checked as a range. A count the model is sure of must show in a
read 11 cycles after its decision, and any count up to the read may show.
MEM_ERROR and ``STATUS[5]`` may show any value they held in the 16 cycles
before the read. A table read of an uncorrectable word must end with the
error and memory error bits, and its fields may differ from the model's in at
most the flipped data bits, exactly that many when the model knows every
field of the entry.

The model cannot see some reads, and bounds them instead:

* A scrub read falls due every SCRUB_INTERVAL cycles from initialization
  done, which the model places 4,099 cycles after reset release at full size
  and 259 at the layout sizes. The model takes each read to wait up to 64
  cycles once offered, and with an interval of 65 or less, where reads can be
  dropped, one read per interval plus 65 cycles. Reads inside these bounds
  count as possible, and those surely inside them as sure.
* The walk's reads are not followed, so while a walk runs the counter of an
  entry with a flip has no upper bound.
* A message killed on egress passed its lane and was unwound unseen. Its words
  may have been read twice, and an injection armed for them may have landed.
  The model learns of such a landing from an INJECT_BITS read that finds the
  register disarmed, and then expects the unwind to have read the word. A new
  order killed on egress may have taken any free handle of its lane, so a flip
  in a free entry of that lane may be gone and its later counts are not sure.
* A MEMORY_ERROR raised by an unwind or a discarded report is placed over the
  cycles the unwind or the report can take. One raised by a scrub read or an
  unseen unwind after an unseen landing is placed by the test from the event
  ring.
* Which free-list word a new order pops is known only when its lane holds one
  free handle. With more, a MEMORY_ERROR or a pass are both accepted while any
  of their words holds a double flip, and the free-list tests keep one free
  handle.

Event ring
----------

The model generates one ring record for every trip, completed two-key reset
and re-arm, in the order the kill controller registers them. Once the ring
has drained, RING_COUNT plus RING_LOST must equal the number generated, and
``STATUS[3]`` must be set exactly when RING_LOST is not 0. With nothing lost,
the records read back must be the last ones generated. With records lost,
each record read back must match a generated record that follows the one
matched before it, at most RING_LOST places past its own serial.

The model replays the queue of 8 cycles over the cycles in which the kill
controller registers each record, once with a cycle's first record written
in its arrival cycle and once in the next. The ring-overflow test requires
RING_LOST to lie between the two counts. Other runs accept lost records only
up to the most that the same replay loses when every RING_WORD read also
takes one write cycle, 1 to 4 cycles before its ``rvalid``. The replay's
least count is also required when every report's cycle is known, but not
after reports were placed from the other ports, because those placements
bunch up. Reports of both lanes can come at one per cycle, the ring's own
write rate, so a report storm that the harness reads while it runs can lose
records.

While reports are placed or timers were answered inside a lost span, the
records read back are matched as described above, and the sum of RING_COUNT
and RING_LOST must lie in the range those timers allow. An expected record
inside the span read may then be missing only when RING_LOST counts at least
as many lost records.

Other choices
-------------

Where the specification leaves a choice to the block, the model checks the
rule instead of a value. Any free handle may be issued, but it must be free,
carry the next generation and carry the epoch written to EPOCH since the last
reset. The interleaving of sessions and ports is free, but a message of one
port, class and session is never decided before an earlier one. A price record
and a strategy message a few cycles apart may be ordered either way.

Limits
======

A message written dead on egress by a kill has its KILLED reject stamped at the
write, so its earlier lane pass is not seen. The model treats it as never
admitted and from then on accepts either outcome of a rate check on its port
and account until the bucket is full again. It also stops checking the
generation of handles issued after such a write. Until that reject, the
unseen pass leaves its cancel or replace pending, so a later message of the
same order, port and class can be rejected ORDER_STATE. The model accepts
that reject only when an earlier such message is still undecided, and fails
the run unless one of them is then rejected KILLED with a later stamp.

Inside a span of lost ring records the model knows that a report was made
but not always which timer of the account it named, so the ring check then
matches it by account. A report of an account that has no decision, no
SCOPE_STATE read and no open timer near it leaves no trace at the ports, and
is only counted. The ring watch adds control port reads while a timer is
due, so the timing of other register accesses in those runs shifts by a few
cycles.

The wheel model knows a start only once its last beat has left, and the lane
slot of a replace or cancel only once its response has arrived. It therefore
runs at least 64 cycles behind the simulation, and a report that would need
an input it learns later counts as a late input in the run summary. A
replace or cancel that passes the lane and is then killed on egress shows
only its KILLED reject, which can come long after the report. Its lane slot
is covered by the second placement above whenever a replace or cancel on the
report's handle is still unanswered when the report is placed.

A new order or replace that is killed on egress after its lane pass leaves no
trace of that pass, so the model does not know when its price entered the
block's ladder. A self-match outcome or ladder read that only such a message
explains is accepted as soon as one candidate's KILLED reject is seen to come
from egress, without working out which candidate held the price. A message
that is still unanswered 8 cycles after its last beat counts as a candidate
too, which loosens the check only when the model is settled with traffic in
flight. The ``-smp`` runs and smp-random print how many outcomes were accepted
in this way.

The specification does not say in which cycle a strategy heartbeat counts
for its port watchdog. The model counts it 2 cycles after its beat is
accepted, where the block's watchdog expiries place it.

The model does not follow the walk's passes, so it cannot tell when a walk
completes. It refuses a two-key reset of a walked scope until a read of
``STATUS[2]`` returns 0 at least 16 cycles after the scope joined, or until 16
cycles past the ``walk_timeout`` in force when the last cancel-on-kill trip
joined, counted from that trip. Tests therefore write such keys only after
reading ``STATUS[2]`` or well clear of the timeout.
