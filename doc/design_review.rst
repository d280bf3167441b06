=============
Design Review
=============

The architecture was reviewed before design work by working concrete cases
through it. Each row below is a fault that was shown with a failing case,
together with the fix now in the architecture and the interface
specification. Rows DR-16 to DR-21 come from a later review of the same
plan, and row DR-22 was found later with the top-level harness. Rows DR-23 to
DR-25 were found later in the kill controller's event ring, mass-cancel walk
and token epoch. Rows DR-26 to DR-33 come from a review of two later changes
to the specification, the wheel's timer state in RAM and the kill
controller's ring overflow, walk timeout, walked-scope refusal and written
epoch. Row DR-34 was found in the synthesis of the wheel, and row DR-35 in
the lane testbench's readback of freed handles. Rows DR-36 to DR-39 come
from a review of that fix by concrete cases. Row DR-39 is still open, and its
fix column gives the change proposed. Rows DR-40 and DR-41 come from a review
of the ack-deadline wheel's report timing by concrete cases, and row DR-42
from a reading of the wheel's reports against the reuse of freed handles.
Rows SM-1 to SM-5 come from a review of the plan for self-match prevention,
before its RTL was written, and rows SM-6 to SM-11 from a review of its
specification by concrete cases. Rows LN-1 to LN-5 come from a review of the
plan for the second check lane, before its RTL was written, in which the
throughput of its rules was also modelled cycle by cycle, and rows LN-6 to
LN-13 from a review of its specification by concrete cases. Row LN-14 was
found with the harness after the second lane was built, and row LN-15 by the
model's lane-counter check after that. Rows EW-3 and EW-4 come from a review
of the plan for bucket laps in the ack-deadline wheel, before its RTL was
written, rows LAP-1 to LAP-7 from a review of its specification by concrete
cases, and row LAP-8 from the wheel testbench's cycle model once the RTL was
built. Rows EW-1, EW-2 and EW-5 come from a review of the plan for ECC with
scrubbing on the order and position tables, before its RTL was written, and
rows ER-1 to ER-19 from a review of its specification by concrete cases, all
settled in the specification before the RTL was merged. Rows ER-2 and ER-11
are limits that the specification now states, not changes. Rows RP-1 to
RP-5 are faults found in release 1.3 after its layout. Rows CR-1 to CR-7 come
from a review by concrete cases of the specification of the cancel count that
mends RP-2, and rows CR-8 to CR-13 from a second review of its revision. Rows
CR-2 and CR-5 and part of CR-8 are limits that the specification states, not
changes, and CR-5 is still open. Rows DQ-1 to DQ-10 come from a review by concrete
cases of the specification of dead writes at egress, which mends RP-5. The last column names the test or run that
covers each row.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 34 12

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Response credits gated the request offer. With 16 ports backlogged on
       one session, a port queues 4 orders before it wins once, then offers
       nothing, gets no response and never recovers.
     - High
     - The response credit gates only the framer's queueing, never the offer
       to the arbiter.
     - test-top-fairness, test-top-backpressure
   * - DR-2
     - Exposure forwarding passed on undecided results. Two buys on one slot
       in adjacent cycles: the second took the first's open buys, then the
       first was rate-rejected and its reservation was never returned.
     - High
     - Every stateless reason is settled before one decision stage that checks
       all shared resources and forwards only final values.
     - test-exposure-directed, test-exposure-random, test-top-pairs
   * - DR-3
     - A replace that raised only the price had no quantity increase, so
       nothing was checked and the account's worst-case notional passed its
       limit.
     - High
     - A replace is checked and held on its notional increase for the account
       as well as its quantity increase for the slot.
     - test-exposure-directed, test-top-pairs
   * - DR-4
     - A cancel crossed a full fill, the handle was freed and reissued, and
       the exchange's too-late reject then named a dead token and tripped the
       scope.
     - High
     - A handle is freed only when its order is finished and nothing is
       outstanding. Cancels and replaces are timed like new orders.
     - test-top-lifecycle, test-lane-random
   * - DR-5
     - Handles were freed only at a wheel visit after the ack timeout, so a
       port sending order and cancel pairs held every handle and other ports
       got TABLE_FULL.
     - High
     - The wheel is a doubly linked list and an answer unlinks at once. The
       port quota counts every handle not yet freed.
     - Quota: test-top-table-full, test-top-reasons. Unlink on answer:
       test-wheel-small, test-wheel-full, test-top-ack-deadline. Isolation
       with a 533,000-cycle ack timeout: test-top-isolation-ack
   * - DR-6
     - A message dropped at egress FIFO write kept its session credit, so
       every trip under traffic leaked credits until the session stopped.
     - High
     - Every drop returns its credit. An assertion checks free plus held
       credits against the limit.
     - test-top-faults-1, test-top-faults-2, test-output-egress and the
       credit assertion in every run
   * - DR-7
     - One session with a hung encoder ran out of credit and stopped the
       single walk pointer, so the scope's orders on the other sessions were
       never cancelled.
     - High
     - The walk skips an entry whose session has no credit, repeats passes,
       tracks completion per session, and the inhibit output has a walk
       timeout.
     - test-top-kill-walk, test-top-kill-walk-stall,
       test-top-table-full-walk and the walk assertions in every run
   * - DR-8
     - After one lost echo every later echo was compared off by one and the
       stale head aged forever, so the session could never be reset.
     - High
     - Each echo is compared with the head and the next entry. After an echo
       trip the comparator waits one echo timeout and empties its FIFO.
     - test-top-echo-lost, test-top-echo-corrupt, test-top-echo-duplicate,
       test-top-echo-extra, test-top-echo-aged, test-output-echo
   * - DR-9
     - With the wheel running behind, an order appended modulo the span was
       reported about 55,000 cycles early and never visited again. Orders
       held behind a MAC pause were also reported.
     - High
     - The due time is stored and a timer visited early is linked again. The
       deadline counts from the message's start, and the wheel has its own
       RAM ports.
     - test-wheel-small, test-wheel-full (timeouts past the span, the wheel
       held behind), test-top-ack-deadline, and the wheel checker in every
       run
   * - DR-10
     - After reset or an epoch wrap, stale reference prices in the symbol RAM
       passed the collar.
     - Medium
     - A 4,096-bit price valid vector in flops, set by each price write and
       cleared by reset and by every feed gap.
     - test-top-price-gap, test-top-reset-stale-token
   * - DR-11
     - One cancel token let a port send nine priority cancels, because it
       offered priority class for the whole arbiter depth before learning of
       a grant.
     - High
     - A priority offer debits the token when it is made and refunds it if it
       loses.
     - test-arbiter-directed, test-top-isolation
   * - DR-12
     - A read, a three-operand add, a compare and the decision in one
       forwarding loop take about 2.8 ns, above the 1.876 ns clock.
     - High
     - The decision stage works on headroom or precomputed sums, so each
       resource is one subtract and compare.
     - make synth-unit UNIT=pl_lane (doc/timing.rst), test-exposure-directed
   * - DR-13
     - The lane was oversubscribed by a wheel visit per order, register
       operations waited forever, and the wheel blocked admission when it
       caught up.
     - High
     - The wheel runs outside the lane except for its reports. Table commands
       and reports have a lane slot at least every 16 cycles. Cancel-only
       traffic from four sessions is stated to be lane limited.
     - test-top-fairness (table commands under full load), test-lane-random
   * - DR-14
     - The mass-cancel walk outranked granted messages and froze every port
       for 16,384 cycles during a kill.
     - High
     - The walk takes at most every other lane cycle while granted messages
       wait.
     - test-top-isolation-walk and the sequencer assertion in every run
   * - DR-15
     - A 3-level inserter merge reaches 8 positions, but an inserter must
       reach any of 17, so with 12 ports on session 0 session 1 was never
       granted.
     - Medium
     - A 16-by-4 odd-even merge of 5 levels in 3 stages. The arbiter is 10
       cycles deep and the idle latency 27 cycles.
     - test-arbiter-splits, test-top-idle-latency
   * - DR-16
     - A killed port's 7 dead entries sat behind a stalled message in a full
       egress FIFO, but their credits were returned at the trip. The arbiter
       granted 7 more messages and the lane wrote them into a full FIFO.
     - High
     - The KILLED response and the unwind go out at the trip, but a dead
       entry keeps its session credit until it leaves the FIFO. Dead entries
       count as held in the credit assertion.
     - test-output-egress, test-top-faults-1
   * - DR-17
     - A cancel that the exchange never answered missed its deadline and
       tripped a cancel-on-kill scope, but the order still showed a cancel
       pending, so the walk skipped it while it could still trade. After a
       later fill its handle was never freed.
     - High
     - A missed deadline marks the request expired. The walk treats an
       expired cancel as not pending. A finished order whose outstanding
       requests have all expired frees its handle when they are answered or
       by the desk's release command.
     - Expiry and release: test-top-ack-deadline. The walk over an expired
       cancel: test-top-expired-cancel-walk
   * - DR-18
     - A gate cancel for an order still awaiting its ack made a second
       outstanding request on a handle that tracked one. The ack then
       cleared the request, the handle was freed after a full fill, and the
       cancel's too-late reject caused a false unknown-token trip.
     - High
     - A cancel has its own count and wheel timer, apart from a new order or
       replace. A handle is freed only when neither is outstanding.
     - Separate cancel tracking: test-top-lifecycle, test-lane-random.
       Separate wheel timers: test-wheel-small, test-wheel-full,
       test-top-ack-deadline
   * - DR-19
     - A fill of 60 on an order of 100 and a replace to 50 in the next cycle:
       the replace's order check was made before the fill's decision was
       visible, so it saw nothing filled and was sent.
     - High
     - Order-state and filled-quantity checks are made in the decision stage,
       with the previous operation's entry result forwarded by handle.
     - test-top-fill-during-replace, test-lane-random
   * - DR-20
     - After a gate reset with the exchange still running, handles and
       generations restarted from zero, a new order got the token of an order
       still resting, and that order's fill was applied to the new one.
     - High
     - Each token carries an epoch, which the desk now writes after every
       reset (DR-25). A record with another epoch is an unknown token.
     - test-top-reset-stale-token, test-top-dc-epoch
   * - DR-21
     - Ten ports send one order each to one session in the same cycle. The
       stale copies of the winner's word kept winning and their grants were
       dropped, so the tenth port waited about 105 cycles for its grant.
     - High
     - The grant stage discards words whose port no longer has a matching
       queued message for that session and grants the first remaining word
       of the session in the same cycle.
     - test-arbiter-directed, test-top-isolation
   * - DR-22
     - Ports backlogged with orders on one session under overload, with some
       of them also sending priority cancels. Each priority grant moved the
       session's virtual time up to the cancelling port's finish tag, every
       waiting port then tied at the virtual time, and the ties went to the
       lowest port numbers. Ports 12 to 15 got no grant for about 1,900
       cycles.
     - High
     - Only order-class grants move the virtual time. A priority grant is
       still charged to its own port's finish tag, but never beyond 2^20
       ahead of the virtual time.
     - test-arbiter-directed (priority cancels, priority lead), the
       backpressure scenario of the top-level harness at seeds 4001 and 4047
   * - DR-23
     - Every watchdog expires in each of 12 cycles in a row. The ring writes
       one record a cycle and queues 8 cycles of records, so the records of
       the later cycles were dropped, and RING_COUNT gave software no sign
       that any were missing.
     - Medium
     - The newest cycle's records are dropped as a whole, each lost record is
       counted in RING_LOST, and STATUS[3] is set until reset. The records
       written keep their order, and the scope states, nonce and kill path
       never wait for the ring.
     - test-top-ring-overflow, test-control-kill-seed1 to seed3 (watchdog
       storms against a model of the queue), test-control-seed1 (event ring
       overflow), the ring checker's count assertions
   * - DR-24
     - Account 7 trips with cancel-on-kill while session 2 has no credit, so
       the walk runs on. Both ports reset the account and the desk re-arms
       it. The account stayed in the walked set, so the walk cancelled the
       new orders the account sent after the re-arm. A walk whose session
       never regains credit also never ended.
     - High
     - A two-key reset of a walked scope is refused while the walk runs. A
       non-zero walk_timeout ends the walk that many cycles after the last
       cancel-on-kill trip joined it, and the walk then gives up on the
       incomplete sessions, whose orders stay live at the exchange. The
       walked set is cleared when the walk ends.
     - test-top-reset-during-walk, test-control-kill-seed1 (reset during a
       walk, walk timeout from the last join), the kill proof's
       ast_walk_refused
   * - DR-25
     - The gate is reset twice and ``tod[23:0]`` is the same at both
       releases (a time source that restarts with the gate, or the 24-bit
       value wrapping). Tokens from before the second reset are current
       again, and a fill for an old order is applied to the new order on the
       same handle.
     - High
     - The desk writes the epoch into EPOCH once after every reset, with a
       value not used since the start of the trading day. A session cannot
       be set live or cancel-only before, so no token is issued without it.
     - test-top-epoch, test-control-seed1 (token epoch, and the epoch again
       after a reset in mid-traffic)
   * - DR-26
     - ``ack_timeout`` is set to 0 in cycle *s* with timers linked, so the
       wheel sweeps for the next 8,192 cycles. It is set to 1,000 in
       cycle *s* + 100 and a message starts in that cycle. The start waits in
       its queue and is linked when the sweep ends, so its report comes at
       least 7,000 cycles after its due time (*s* + 1,100). The window allows
       256 cycles here, because no other timer is linked, no start or answer
       is taken and no report waits. If the wheel keeps turning during the
       sweep, the timer's bucket has already been walked and it waits a full
       turn of 262,144 cycles.
     - Medium
     - A start that waited for a sweep keeps its due time and is linked into
       the next bucket the walk reaches, because the walk follows the time
       during a sweep. For the window it is taken as due 256 cycles after the
       last sweep cycle, unless its own due time is later. The wheel already
       worked in this way, so only the specification changed.
     - test-wheel-small, test-wheel-full (a start in the cycle the timeout is
       set during a sweep, reported within the window and not a turn later)
   * - DR-27
     - Bucket *k* - 1 holds 256 timers that are all due, from orders started
       in the 256 cycles of its window and never answered. One more order
       starts in the next cycle, and its timer T is alone in bucket *k*. The
       wheel walks the 256 timers at one step every other cycle, so it reaches
       T about 512 cycles after T's due time. The window counts only timers in T's own
       bucket and gives 256 cycles. In the same way a flush that unwinds 64
       messages sends 64 unlinks, which go ahead of the walk, but the window
       counts only answers.
     - Medium
     - The window counts 3 cycles for every other timer the walk reaches
       first and for every earlier bucket not yet walked at the due time, and
       one cycle for every start and unlink. The wheel checker counts the
       same work, with a relink as part of its step.
     - test-wheel-small, test-wheel-full (a lone timer behind nearly a tick
       of due timers in the bucket before, reported more than a tick late
       and within the new window), the wheel checker in every wheel and
       top-level run
   * - DR-28
     - A start of timer T, which is still linked, is issued in cycle *c*, and
       the answer to T's request arrives in the same cycle. The unlink is
       issued in *c* + 1, when the start's write stage removes T, so the
       unlink finds T not linked and does nothing. The start is issued again
       and links T after its answer. When T falls due, a replace admitted
       after the answer and still waiting in its egress FIFO (a MAC pause)
       takes the report, so request_expired is set on a request that has not
       been sent and DC_ACK_DEADLINE trips the account.
     - Medium
     - A restarted start stays at the head of its queue until its second
       issue, so an unlink that arrives from the first issue until the second
       withdraws it. The queue already withdrew such a start, so only the
       specification changed.
     - test-wheel-small, test-wheel-full (an answer in the cycle a restart is
       first issued), the wheel checker's assertion on links of answered
       timers
   * - DR-29
     - A walk step on a timer that is due is issued in cycle *X* - 1, and
       ``ack_timeout`` is set to 0 in cycle *X*. In *X* the step's write
       stage removes the timer and makes its report, while the waiting
       reports are cleared, so the timer may be reported after the wheel was
       turned off. A link in its write stage in *X* likewise sets its
       bucket's head-valid bit as the bits are cleared. If the set wins, the
       bucket keeps a head that the sweep then unlinks, and the next link into
       that bucket chains a new timer to it.
     - Medium
     - A timeout of 0 drops the operation in its write stage at once, offers
       no report and clears the queues, the walk, its pending relink and the
       head-valid bits at the end of the same cycle. The case is in the table
       of requests that meet in one cycle.
     - test-wheel-small, test-wheel-full (turn-off with a step and with a link
       in the write stage, both failing on the earlier wheel), the wheel
       checker's assertion that nothing is written or reported at timeout 0
   * - DR-30
     - At the layout size (SLOT_DEPTH 64, SYMBOL_DEPTH 256, HANDLE_DEPTH 64),
       initialization ends at cycle 67, but one symbol entry a cycle for
       SLOT_DEPTH cycles clears only 64 of the 256 symbol entries, which
       must read as zero after reset.
     - Low
     - N is the largest of SLOT_DEPTH, SYMBOL_DEPTH and HANDLE_DEPTH/2. The
       symbol table already cleared SYMBOL_DEPTH entries and the lane waited
       for it, so only the specification changed.
     - None. No test runs the lane at a size where SYMBOL_DEPTH exceeds
       SLOT_DEPTH.
   * - DR-31
     - Account 3 trips with cancel-on-kill, and its ``walk_timeout`` runs out
       in cycle *G* while a walk read is in the lane. The walk issues no
       further reads and ends when that read returns, a few cycles later.
       Account 7 trips with cancel-on-kill and its state changes between the
       two. The join rules say the walk must cover every handle again and its
       timeout counts from this join, but the timeout rule says no further
       reads are issued, and the walked set, account 7 included, is cleared
       when the walk ends. Account 7 then gets no gate cancel at all,
       ``STATUS[2]`` falls and its two-key reset is accepted at once. The
       same happens when account 7 joins in the cycle the last session
       completes.
     - High
     - A cancel-on-kill trip that joins after the walk has given up, or whose
       state changes in the first cycle the walk would otherwise have ended,
       keeps the walk running. Its timeout restarts from that trip's state
       change and every handle is read again. The join and the walk's end are
       in the table of requests that meet in one cycle. The walk already
       behaved this way, and its checker now asserts that no join ends the
       walk and that the joining scope is walked. The kill proof's walked set
       keeps a join made in the cycle the walk ends.
     - test-control-kill-seed1 to seed3 (joins at the walk's end). They fail
       on copies of the walk that give up for good or end in the cycle of a
       join.
   * - DR-32
     - Session 1 trips with cancel-on-kill, its walk completes, its gate
       cancels leave the FIFO and ``session_inhibit[1]`` rises. Account 7
       then trips with cancel-on-kill and joins, so every session's walk is
       incomplete again and none of the conditions for the output holds. The
       output should then fall, but it falls only when the scope leaves
       TRIPPED. If it stays high, account 7's gate cancels for session 1 are
       held at the MAC.
     - Medium
     - The output follows its conditions while the scope is TRIPPED. It falls
       in the cycle after a join's state change and rises again within 2
       cycles of the session's walk completing, so the new scope's gate
       cancels are not held at the encoder, where they would hold session
       credits and keep the walk from completing. The gate keeps the scope
       closed meanwhile. An output held by the inhibit-only action or the
       timeout stays high, and the timeout is now the one in force at the
       scope's trip, so a later write cannot drop it.
     - test-control-kill-seed1 to seed3 (inhibit across a join), which fail
       on the previous controller.
   * - DR-33
     - The global scope has cancel-on-kill and is tripped by an unknown token
       in lane decision cycle *c*. Its state changes in *c* + 2, because the
       lane presents its trip request in the decision cycle. The walk timeout
       counts from the cycle the state changes, which the same sentence
       gives as *c* + 3. The hardware inhibit section also has an
       inhibit-only output rise with the state in *c* + 3. A model that
       takes either cycle as written is one cycle out for every lane cause.
     - Low
     - Give the cycle as *c* + 3, or *c* + 2 for a lane cause, in both
       places. The controller already changed the state and raised the
       inhibit-only output in *c* + 2 for a lane cause.
     - test-control-kill-seed1 to seed3 (lane cause timing) check both
       cycles for a lane trip.
   * - DR-34
     - The wheel kept the linked and head flags of all 32,768 timers in flops.
       Its synthesis at full size gave 68,611 registers and 371,352 cells,
       about 40 percent of the gate, against an architecture that keeps every
       per-timer bit in RAM.
     - Medium
     - The linked bit and a head mark live in each timer's state word, and a
       timer is its bucket's head when its mark equals the one in its
       previous word, so every operation writes at most one word of each RAM.
       Whether a timer is linked is settled in the write stage. A sweep of 4
       banks in parallel clears the state words during initialization and
       after the timeout is turned off, with egress held if the timeout is
       set again before it ends.
     - test-wheel-small, test-wheel-full (sweep length and hold, turn-off for
       one cycle with timers running, restarts, answers 0 to 7 cycles after
       their starts), the wheel checker in every wheel and top-level run,
       ``make synth-unit UNIT=pl_ack_wheel``
   * - DR-35
     - An order table read entered the lane 3 or 4 cycles behind the new
       order that took its handle and returned the free entry. The lane keeps
       operations on one handle apart only once the handle is named, and a new
       order names its handle only at its decision stage, so a table read or
       release selected 1 to 4 cycles after a new order missed the allocation.
     - High
     - The sequencer selects no order table command while a new order is in
       the 4 stages after select, and holds back new orders while such a
       command waits with no drop-copy record on its handle close (see
       DR-36). The gap clears within 4 cycles of the hold starting, so the
       16-cycle slot bound holds.
     - test-lane-readback-allocating, the sequencer checker (gap, held new
       orders and slot bound) in every lane and top-level run
   * - DR-36
     - The desk polls the order table entry of an order that takes 25 fills
       back to back, one drop-copy record every 4 cycles, while every
       admission queue holds new orders. The command waits for the records,
       as Table access allows, but new orders from every port wait with it.
       The lane testbench measured new orders held for 107 cycles and the
       command answered 115 cycles after it was accepted. A desk read can
       therefore hold every port past the isolation figure of 96 cycles for
       as long as fills on one order continue.
     - Medium
     - New orders are held only while no record on the command's handle is in
       the 4 stages after select or about to enter. Strategy messages naming
       the command's handle are held for as long as it waits, so none takes
       the handle while the gap clears.
       Once urgent with no close record, the command is selected within 8
       cycles, not counting cycles taken by records on other orders.
     - test-lane-gap-flood-dropcopy (new orders held at most 5 cycles, fails
       above 16, and held 107 cycles on the previous sequencer), the
       sequencer checker (both holds and the 8-cycle bound) in every lane and
       top-level run, isolation effect reasoned, no test
   * - DR-37
     - Check lane says that replaces and cancels are not held. A cancel in an
       admission queue behind a held new order waits with it, because each
       queue is taken in order. During the hold of DR-36 a strategy's
       cancels on that session wait as long as its new orders.
     - Low
     - Check lane states that a replace or cancel behind a held new order in
       its queue waits with it, and that one naming the command's handle is
       held. The hold now lasts only until the command's gap and handle
       clear, so such a cancel waits a few cycles at most.
     - Reasoned, no test
   * - DR-38
     - Check lane says that new orders wait while an order table command is
       pending. The sequencer holds them only while the command waits at the
       lane, not from the go write, and not for a command refused for its
       index or for a write from the safety port, which also does not wait
       behind a new order. Results are the same, but a model that holds new
       orders from the go write is out by the cycles of the register path.
     - Low
     - Check lane states that the hold applies only while an order table
       command that is not refused waits for its lane slot.
     - test-lane-gap-cases (refused order read and slot read beside new
       orders, neither waits nor holds)
   * - DR-39
     - While new orders are held, the mass-cancel walk still leaves every
       other cycle to the waiting messages, which cannot take it. During the
       hold of DR-36 the walk runs at half rate with the lane otherwise idle.
     - Low
     - Leave the cycle after a walk read only to a message that is ready to
       be selected. Left open, because new orders are now held only until the
       command's gap and handle clear, a few cycles outside a burst of
       records on its order, so the walk loses at most a few of its reads.
     - Reasoned, no test
   * - DR-40
     - The wheel section allowed one cycle of delay for each table command or
       unwind selected while a report is offered. A report is first eligible
       in cycle 1,000 and a table command that has waited 8 cycles takes that
       cycle. A drop-copy record on another order is selected in 1,001, so
       the report goes in 1,002, two cycles late from one command. With a
       record on the report's handle whose token beat is accepted in 1,000
       and last beat in 1,002 instead, the handle is busy until 1,009 and
       the report goes in 1,010.
     - Medium
     - The wheel section counts the delay in eligible cycles, those in which
       the report is offered, no record is selected and no operation that
       the ports show keeps its handle busy. A report is selected in one of
       its first 1 + *n* eligible cycles, with *n* summed over the unseen
       operations.
     - test-top-ack-deadline, test-top-deadline-burst,
       test-top-deadline-burst-full, test-top-deadline-burst-1000 and
       test-top-deadline-burst-3000 (the model already counts its allowance
       in eligible cycles)
   * - DR-41
     - The list of unseen lane operations left out replaces and cancels that
       pass the lane and are then marked dead on egress, whose KILLED reject
       carries the marking cycle. A cancel on handle *h* is selected in
       cycle *X* - 6 and marked dead in *X* + 3. A report on *h* offered in
       *X* - 5 is held until *X* - 1, and no port shows why.
     - Medium
     - The wheel section lists such replaces and cancels as unseen
       operations. One on the report's handle, selected from 4 cycles before
       the report is first offered, adds up to 4 eligible cycles. A new order
       marked dead names no handle at select and delays no report.
     - test-top-ack-deadline and the deadline-burst tests. The model counts
       a replace or cancel on the report's handle until its response, so a
       marking after the report is allowed for, but no test makes one
   * - DR-42
     - A drop-copy record that finishes an order and frees its handle is
       decided in cycle *c*. The wheel's report of the order's request is
       selected in *c* + 2, the cycle in which the unlink arrives, and a new
       order decided in *c* + 4 takes the handle from the free list. The
       report is decided in *c* + 8, after the new order. Buckets and reports
       said only that the lane discards a report whose request an earlier
       operation has cleared, so a model that applies lane operations in
       order finds the new order's request outstanding and expects it expired
       and its account tripped. A report carries no generation, and with the
       free list one cycle faster the lane does the same.
     - Low
     - No change to the logic. The lane judges a report by the entry it
       reads 4 cycles before the decision, which for a report selected in
       *c* + 2 shows decisions up to *c* + 3, and a freed handle is given out
       again no sooner than 4 cycles after the decision that freed it.
       Buckets and reports now states that such a report is discarded and
       the new order's request left alone. The lane checker asserts that no
       report trips on a handle taken by one of the 8 decisions before it,
       because a report is decided at most 8 cycles after the record that
       freed its handle and a new order's own report at least 16 cycles after
       its decision.
     - test-lane-deadline-reuse (reports selected from 1 cycle before to 2
       cycles after the record's decision, handle taken again 4 cycles after
       it, fails with the free list one cycle faster), the lane checker in
       every lane and top-level run
   * - SM-1
     - Buy 10 at 100 is admitted and tracked, its replace to 101 is admitted
       and tracked, and a fill of 10 arrives. The too-late reject of the
       replace then finishes the order, but each operation removed at most
       one price, so 100 or 101 stayed in the ladder and every crossing sell
       of a participating account was rejected for the rest of the day. The
       same happened with REPLACED at full fill, with the unwind of a killed
       replace after a full fill and with the desk's release of a handle.
     - High
     - An operation that leaves an entry finished or free clears both of its
       tracked flags and removes both prices, which lie on one side and so
       in one ladder word. A finished entry never tracks a price, and the
       release command removes what its entry still tracks.
     - test-top-smp-finish (all four sequences, each followed by sells at
       both prices from another participating account and the ladders read
       back empty), test-top-smp-kill
   * - SM-2
     - A sell at 100 on one symbol, a cancel on another symbol and a buy at
       100 on the first symbol are selected back to back. The buy's
       compares were prepared a stage early and saw neither the sell's
       commit nor, through the cases of the operation one ahead, anything
       but the cancel, so the buy passed and self-matched. Feeding the
       commit straight in put two 32-bit compares in series.
     - High
     - The compares are made in the decision stage, in parallel, against the
       registered ladder that the commit stage left after the operation two
       ahead, once for each case the operation one ahead can leave, and that
       operation's registered decision selects the result.
     - test-top-smp-distance (inserts, removals of one and two prices and a
       rejected operation ahead, on opposite and same sides, at every
       distance from 1 to 6), test-top-smp-random-1 to test-top-smp-random-3.
       The lane's timing at the slow corner needs a synthesis run, which was
       not made for this row
   * - SM-3
     - With a 4-level ladder and a spill bound, a desk quoting sells at 101 to
       105 that moved each quote up five ticks by replace left a bound of
       105 for the rest of the day, so a buy at 105 from another desk was
       rejected although nothing crossed.
     - Medium
     - No spill. The ladder is exact with SMP_LEVELS distinct prices per
       symbol and side (8 by default), and a message that would need a level
       on a full side is rejected SELF_MATCH_DEPTH, on that side only. A
       replace to a new price needs a free level while its old price is held.
     - test-top-smp-depth
   * - SM-4
     - A participation bit written in the cycle of a sell's decision left it
       unknown whether the sell was tracked, so a buy hours later was
       rejected or not by a choice nothing showed. The check and the tracking
       could even read the bit in different stages.
     - Medium
     - SMP_ACCOUNTS is sampled once per operation, in its decision cycle, for
       both the check and the flags. A decision in the cycle in which
       ``bvalid`` rises for the write, or later, uses the new value. The
       tracked flags of each entry are readable in the order table.
     - test-top-smp-participation (bvalid in the decision cycle and in the
       cycle after, joining and leaving, with the entries read back and then
       crossed)
   * - SM-5
     - With emptiness shown by a zero count, 15-bit counts wrapped to zero
       when 16,384 handles each held two tracked prices at one level.
     - Low
     - A replace at the price already tracked adds nothing, so a level counts
       at most one per handle. Counts are sized for every handle, with an
       assertion against overflow.
     - test-top-smp-table-full (the order table filled to its full 16,384
       handles on one symbol, 16,383 buys at one price each with a
       same-price replace pending, then cross-checks)
   * - SM-6
     - The REPLACED row of the flags table could be read as keeping
       ``price_tracked`` whenever *p'* = *p*. An order admitted before its
       account joined is replaced at the same price after the account joins,
       so the new price is tracked. Read that way, REPLACED then leaves
       neither flag set, the ladder loses the price while the order rests,
       and a crossing sell of another participating account is acked.
     - Medium
     - The row says that ``price_tracked`` becomes 1 when
       ``new_price_tracked`` is set, or when ``price_tracked`` is set and
       *p'* = *p*, and 0 otherwise.
     - test-top-smp-same-price-join
   * - SM-7
     - A buy of 10 at 100 is tracked, a replace to 6 at 101 is tracked, and a
       fill of 10 arrives. The order stays live while the replace is pending.
       If the replace's answer is lost, or REPLACED is refused as an
       overfill, the order never finishes and 100 and 101 stay in the ladder
       until reset, although nothing of the order can rest at the exchange.
     - Medium
     - A FILL that leaves ``f >= max(q, q')`` while a replace is pending
       clears both flags and removes both prices. The handle itself is still
       held until the replace is answered or expires and the order finishes,
       as before.
     - test-top-smp-fill-replace
   * - SM-8
     - A flooding port of a participating account takes every level of a
       symbol side, or rests orders that other participating accounts cross,
       so ports within their contract get SELF_MATCH and SELF_MATCH_DEPTH
       rejects that they would not get alone, against the isolation target.
     - Medium
     - Self-match rejects are the purpose of the check and lie outside the
       isolation target, which holds for a flooding port whose account does
       not participate or that trades symbols of its own. The isolation runs
       with participation on are configured so.
     - test-top-isolation-smp, test-top-isolation-walk-smp
   * - SM-9
     - The reject table and the opening paragraph said that SELF_MATCH needs
       a tracked order of a participating account, while the participation
       rules keep a price tracked after its account leaves. A buy at 100 is
       tracked, its account leaves, and a sell at 100 of another
       participating account passes by one rule and is rejected by the other.
     - Low
     - Both places say that the price crosses a tracked price on the
       opposite side, whichever account's order tracks it.
     - test-top-smp-leave
   * - SM-10
     - The table of requests that meet in one cycle left the order of a
       configuration write and a lane decision free until the write
       response, against the exact rule for SMP_ACCOUNTS.
     - Low
     - The table has its own row for SMP_ACCOUNTS: a decision in the cycle
       ``bvalid`` rises or later uses the new value.
     - test-top-smp-participation
   * - SM-11
     - The specification said that with no account participating no price is
       tracked. After an account leaves, its prices stay tracked and read back.
     - Low
     - The sentence now speaks of no account participating since reset.
     - Specification text, no test
   * - LN-1
     - In a cancel storm both lanes selected about 1.7 cancels per cycle, but
       a single ack-deadline wheel links at most one timer per cycle and
       issues its unlinks first. Within about 45 cycles every session's start
       queue was full, and starts settled at 50, 37.5 and 75 percent, the
       figures of one lane, unless the ack timeout was off.
     - Critical
     - One wheel per lane, holding the timers of that lane's handles, with
       its own RAMs, bucket walk and queues. Egress routes each start and
       each lane routes each unlink to the wheel of the handle, and each
       wheel's reports enter its own lane.
     - test-top-throughput-orders, test-top-throughput-cancels,
       test-top-throughput-cancels-dc and their -smp forms, all with
       ``ACK_TIMEOUT`` on and longer than the run
   * - LN-2
     - With lanes fixed by handle bit, a quarter of cycles find all four
       admission queue heads in one lane. With port clashes and the credit
       loop, cancels at one every 2 cycles per session reached 85.2 to 85.6
       percent against a target of 85, and 74.1 to 74.9 percent against 75
       with the drop copy at full rate.
     - High
     - The cancel targets are stated against a 100GbE session model (LN-5),
       whose demand of about 1.12 cancels per cycle plus 0.25 records lies
       well under the 1.75 operations per cycle that pairing from queue
       heads reaches. The pairing stays on queue heads.
     - test-top-throughput-cancels (drop copy idle),
       test-top-throughput-cancels-dc (drop copy at full rate), each with
       its -smp form
   * - LN-3
     - Ports 1 to 7 held 1,024 orders each on even slots and port 0 flooded
       even slots up to its gate-wide quota. Lane 0 filled, and port 8's
       order on slot 2 was rejected TABLE_FULL with over 7,000 handles free
       in lane 1, although alone it would have passed.
     - High
     - Each port's handle count is kept per lane and PORT_QUOTA applies in
       each lane. A count falls only when its handle is back in the free
       list, so while the quotas sum to at most half the handles no lane can
       fill. The specification states that one slot holds at most half the
       handles.
     - test-top-isolation-one-slot (port 0 flooding one slot),
       test-top-lane-quota-fill (one lane filled to its quota sum while the
       other has room)
   * - LN-4
     - Handle 201 of lane 1 held a live order of account 7 before a reset.
       Afterwards lane 0 allocated handles 0 to 298 and lane 1 only 1 to 39.
       A cancel-on-kill trip of account 7 walked up to 298, read the stale
       entry as live and sent a gate cancel with an unknown token, and the
       exchange's answer tripped the global scope. A table read showed the
       old entry too.
     - High
     - Each lane's never-used counter bounds what is current in that lane
       alone. A handle at or above it is free for token checks, walk reads
       and table reads, and a table read of it returns all zeros.
     - test-top-reset-uneven-lanes (reset with live entries, uneven
       allocation between the lanes, a cancel-on-kill trip and table reads
       of the stale handles)
   * - LN-5
     - With each message one minimum frame of 84 bytes on the wire, a 100GbE
       MAC sends at most 0.279 messages per cycle at 533 MHz, so the cancel
       target of one every 2 cycles per session asked 1.8 times what the MAC
       can carry.
     - Medium
     - The harness has a 100GbE session model that accepts one message
       start every 3.58 cycles on average and never stalls otherwise. New
       orders stay limited by the 64-bit stream (95 percent of egress cycles
       busy), and cancels are measured against the model's message rate (95
       percent). The one-lane figures are printed beside them.
     - test-top-throughput-orders, test-top-throughput-cancels,
       test-top-throughput-cancels-dc and their -smp forms, on the 100GbE
       session model
   * - LN-6
     - Both wheels reported without a break during an exchange outage. Lane
       0's report on handle 6 sat out the throttle after each lane 1 report,
       and in each of those cycles a cancel naming handle 6 took the handle
       for 4 cycles. With lane 0 records every 6 cycles the pattern repeated,
       the report was never selected and wheel 0 stopped.
     - Medium
     - While a report is offered, no unwind, walk read, table command or
       strategy message that names its handle is selected, cross-lane
       replaces included. A report is selected at most 3 cycles after the
       first cycle, from its first offer, in which its handle is free.
     - test-pair-sequencer-random, test-pair-sequencer-tables, and the pair
       sequencer proof in ``make formal``
   * - LN-7
     - A walk read of lane 1's report handle moved lane 0's report one cycle
       earlier, because the throttle tied the lanes together. A table read of
       a report's own handle, a record and the other lane's report delayed it
       by 6 cycles, more than the 4 the model allowed.
     - Medium
     - Reports are selected only in even cycles counted from reset, in both
       lanes, and the throttle is gone. A report depends only on its own
       lane's records and its own handle. A model that does not follow the
       hidden operations on that handle accepts any select cycle between the
       placement with the handle free and the placement with it busy up to
       the third cycle after the first offer.
     - test-pair-sequencer-random, the pair sequencer proof in ``make
       formal``, test-top-lane-report-exact
   * - LN-8
     - With quotas of 512, port 0 held 512 handles of lane 0 when the desk
       moved its quota to port 1. The quotas still summed to 8,192, yet lane
       0 filled and port 15's order on an even slot was rejected TABLE_FULL.
     - Low
     - The statement now also needs that no port holds more than its quota
       in either lane, and PORT_QUOTA reads "Handles the port may hold in
       each lane".
     - test-top-lane-quota-lowered
   * - LN-9
     - An order table command waited on a record on its handle. A new order
       let in under the record exception kept the command out for 4 cycles
       after the handle was free, and a report, a record and a report
       followed, so the command went 7 cycles after the last busy cycle.
     - Low
     - The bound now reads: at most 11 cycles after the command is first
       offered, or at most 8 cycles after the last cycle in which its handle
       is held, if that is later. Once the command has waited 8 cycles,
       unwinds and walk reads on its handle are held too.
     - test-pair-sequencer-tables, and the pair sequencer proof in ``make
       formal``
   * - LN-10
     - An unwind queued at a marking in c+3 could enter in c+4 or c+5. The
       two readings gave different paired counts and different decision
       stamps for two new orders, and the text chose neither. Table commands,
       walk reads and the walk's upper handle had no stated cycle either.
     - Medium
     - The specification gives the first cycle in which each source is
       offered: an unwind from the third cycle after its drop or marking, a
       table command from the third cycle after its go write is applied,
       walk reads from the cycle after the previous read with the upper
       handle taken from the counters of the cycle before that read, and the
       resume cycle of the walk. A counter read returns the value held 2
       cycles before ``rvalid`` rises.
     - test-top-lane-counters, test-top-lane-unwind-new (an unwind offered
       from the third cycle after its marking, beside 30 new orders)
   * - LN-11
     - The pair sequencer's table had no record on its due input, no
       initialization-done input, and a look-ahead of records due in 1 to 3
       cycles, which leaves out a record whose last beat has not yet come.
     - Low
     - The table now matches the unit: ``init_done``, ``dc_seq_record_s0``,
       and a look-ahead that holds the two records in the delay line and the
       record being received from the cycle after its token beat.
     - test-pair-sequencer-random and test-pair-sequencer-tables, whose
       testbench drives the look-ahead as the table gives it
   * - LN-12
     - At 0.475 new orders per lane per cycle and with acks that free no
       handle, a lane's 8,192 handles last about 17,250 cycles, so a warm-up
       of more than about 13,000 cycles made the new-order target
       unreachable. The text gave no warm-up.
     - Low
     - The window is the 4,096 cycles that begin 1,000 cycles after the first
       egress beat. PORT_QUOTA is HANDLE_DEPTH/32, the rate buckets are at
       their largest, and the records are acks in start order for new orders
       and one-unit fills for cancels.
     - test-top-throughput-orders and its -smp form
   * - LN-13
     - Lane 0 was full and the quotas summed to more than half the handles.
       A record freed handle 10 at decision d, and a new order decided in
       d+1 was rejected TABLE_FULL, although in the serial order it came
       after the free.
     - Low
     - "Serial order" now lists the three departures and their sections:
       freed handles and counts from d+4, tokens of handles being allocated
       just ahead, and lane trips seen from c+2.
     - test-top-lane-free-gap
   * - LN-14
     - With ``ACK_TIMEOUT`` above the wheel span of 262,144 cycles, the bucket
       walk meets every running timer one span before it is due. Each step
       over such a timer takes the walk's turn, so while the walk passes them
       a wheel links a start at most every other cycle, below the rate of a
       lane's cancels. The start queues filled, and with a timeout of 533,000
       cycles the lowest session sent 85.3 percent of the MAC's message rate
       in a cancel run. New orders with 263,500 cycles reached 89.0 percent.
     - High
     - Each bucket keeps a lap that is not after the lap of any of its
       timers, and the walk bypasses a bucket whose lap is after its own in
       one load (specification, section "Ack-deadline wheel", subsection
       "Bucket laps").
     - test-top-throughput-orders-ack, -cancels-ack and their -271k, -533k,
       -4m, -263k, -off-on and -smp forms, and the -cancels-dc- forms
   * - EW-3
     - With ``ACK_TIMEOUT`` at 4,000,000 a bucket kept lap C from an
       answered timer and held timer A of lap C+15. ``ACK_TIMEOUT`` was
       written to 261,944, the walk loaded the bucket, and a start in the
       walk's third cycle was linked into it with lap C+1, which did not
       lower the stored C. The end then wrote C+15, the lowest lap the walk
       had met, so the new timer was reported about 14 spans (7 ms) late.
     - High
     - A link into the bucket that the walk has loaded lowers the walk's
       running lap, which the end writes.
     - test-wheel-laps, case "a start linked into the loaded bucket lowers
       its lap", and test-top-deadline-rewrite
   * - EW-4
     - Laps cleared to zero made the walk step over every timer in the first
       span after reset. With ``ACK_TIMEOUT`` one span plus 2,560 cycles,
       every start after reset fell into a bucket whose lap stayed 0, because
       a link only lowered it. A wheel needed about 1.125 actions a cycle,
       the start queues filled and sessions fell to 85 percent. The same
       followed a wheel off and on sweep.
     - Medium
     - A link into a bucket whose head-valid bit is clear sets its lap.
     - test-wheel-laps, cases "links after reset with timeouts between one
       and two spans" and "laps after an off and on sweep", test-top-throughput-orders-ack, -cancels-ack-263k,
       -cancels-dc-ack-263k and the three -off-on tests
   * - LAP-1
     - A start issued in the free cycle after a bucket's last step has its
       write stage in the cycle of the walk's end. With EW-3's set-up the
       text left open whether the bucket still counted as loaded then, and
       either reading left the lap at C+15, so the new timer of lap C+1 was
       bypassed for 14 laps.
     - High
     - The bucket counts as loaded up to and including the end's cycle, and
       the end writes the running lap with that link's lap included. A row
       in "Requests that meet in one cycle" gives the case.
     - test-wheel-laps, case "a link in the end cycle with a lap before the
       running lap"
   * - LAP-2
     - For a loaded bucket emptied by reports or unlinks, the rule for an
       empty bucket (set the lap) and the rule for the loaded bucket (lower
       the running lap) both applied to a link. Setting the word and then
       writing an older running lap at the end left a lap after a timer's.
     - Low
     - The loaded-bucket rule applies whatever the head-valid bit.
     - test-wheel-laps, case "a link in the end cycle with a lap before the
       running lap"
   * - LAP-3
     - A restart aimed at an empty bucket in the first cycle of its tick made
       the walk load the bucket, but removed its timer elsewhere instead of
       linking it. The load read a lap word that no link had written since
       reset, and the bypass decision rested on it.
     - Medium
     - The load's write stage bypasses a bucket only when its head-valid bit
       is set, and a load of an empty bucket ends it. The sweep leaves the
       lap RAM alone, because an unwritten word is never used.
     - test-wheel-laps, case "a restart aimed at an empty bucket in its
       tick's first cycle", and the wheel checker's lap assertions
   * - LAP-4
     - A lap stays early when the timer that set it is answered after a
       later timer joined its bucket, so the walk loads the bucket once more
       and steps over timers that are not due. The text called the word the
       earliest lap.
     - Low
     - The word is stated as a lap not after that of any timer of its
       bucket, and the cost is stated: one more load and one step a timer,
       after which the end makes the lap exact.
     - test-wheel-laps, case "a bucket whose lap was set by an answered
       timer"
   * - LAP-5
     - The step row said the running lap takes a passed timer's lap when it
       is earlier, and left out the case in which it is none, so a bucket
       holding only a later timer would keep its old lap.
     - Low
     - The step sets the running lap when it is none.
     - test-wheel-laps, cases "a start linked into the loaded bucket lowers
       its lap" and "a bucket of due and not yet due timers"
   * - LAP-6
     - The bound on a timer's lap used 250 where a start late in its tick
       adds 507, and two sentences named the load where the end writes.
     - Low
     - The bound is 2^24 + 1 ticks and 2^14 + 2 laps, and the sentences name
       the end.
     - None needed, the compare's range is checked by the wheel formal
       harness's assumptions
   * - LAP-7
     - "Pass" meant a bucket passed in one action, a timer stepped over and a
       tick gone beyond, so a start after a one-action pass could be read as
       going into the next bucket.
     - Low
     - The one-action pass is called a bypass, and a tick the walk has left
       is one it has gone beyond.
     - test-wheel-laps, case "links beside the load and the end of a
       bucket"
   * - LAP-8
     - A restart whose unlink arrived in the cycle of its first issue left a
       withdrawn start at the head of its queue. The text did not say
       whether the write stage of that issue could be the cycle in which it
       is dropped. The wheel drops it there, and the models one cycle later,
       so the session's next start was issued a cycle apart.
     - Low
     - A withdrawn start that heads its queue at the start of a cycle is
       dropped in that cycle, the write stage included.
     - test-wheel-small and test-wheel-full
   * - LN-15
     - Session 2's MAC was held with 8 messages queued, and port 3's new order
       (seq 13) of account 7 was the eighth. The desk tripped account 7 and the
       entry was marked dead in cycle 14660. The specification wrote the
       KILLED reject in the marking cycle, so its first beat was due in 14662,
       but it came out in 14664. The reject passes through the session's
       KILLED queue before the response mux takes it. The text gave no order
       or cycle for several dead entries, drops in the same cycles, a full
       KILLED queue or unwind queue, or the removal of a dead entry at the
       head, and it said that nothing but the echo hold and a full ack queue
       delays a start.
     - Medium
     - The specification now states the rule of the RTL, which loses and
       duplicates nothing and never waits on the kill path. A reject enters
       its session's KILLED queue of 2 from the cycle after the drop or
       marking, drops first and then dead entries nearest the FIFO head, one
       per cycle, and is written into the response FIFO from the cycle after
       that, as the session's alternation with acks and the response mux's
       round robin allow. An unwind enters the unwind queue of 3 from the cycle
       after, drops first and then dead entries round robin across the
       sessions. A drop leaves its queue once both have gone, and a dead entry
       is removed at the head once both have gone, which delays the next
       start. The RTL is unchanged.
     - test-top-lane-counters
   * - EW-1
     - A walk read of free handle h was selected in lane 0 one cycle after a
       new order, and h headed the free list with a single-bit error in its
       entry. The read corrected the old free word, the new order took h and
       wrote its live entry, and one cycle later the read's commit wrote the
       old free word over it. The order's ack then named an unknown token and
       tripped its scope, and its holds were never released.
     - High
     - Only entries read as not free are written back. A free entry is
       rewritten whole by its next allocation, and a read of a handle being
       allocated by one of the 4 operations ahead ignores its result.
     - test-top-ecc-free-entry, test-lane-ecc
   * - EW-2
     - A double-bit error in a live entry could not be repaired: the order
       table took only the release command and a slot write keeps the
       read-only fields, so both read the bad word and changed nothing. Every
       scrub pass and every cancel-on-kill walk pass met the word again and
       tripped again, so the walk restarted for ever and only ``rst_n``
       recovered the gate.
     - High
     - A repair write writes a whole slot word or entry from TABLE_DATA and
       reads nothing. The MEMORY_ERROR cause stays set after the first error
       and later errors only count until the desk clears MEM_ERROR. A
       discarded walk read counts as walked. Injection flips the next write
       of a word by any operation.
     - test-top-ecc-walk, test-control-seed1
   * - EW-5
     - A killed new order's unwind met a slot word with a double-bit error
       and was discarded whole, so the entry stayed live with its request
       outstanding and no timer, holding its handle, port count, notional and
       a self-match level until reset.
     - Medium
     - A record or unwind whose entry is good and whose slot word is not
       applies every change outside the slot word and leaves the slot to the
       desk's repair write.
     - test-top-ecc-unwind, test-lane-ecc, test-exposure-directed
   * - ER-1
     - Arming an injection at bit 40 of a slot word, or reading MEM_ERROR's
       syndrome, had no predicted outcome: the specification gave neither the
       fields of the stored words nor the check matrix.
     - High
     - The specification gives the data-bit range of every field of the
       three words and the rule that fixes every column of the matrix, and a
       raw table read places each field at its table position.
     - test-top-ecc-single, test-top-ecc-double, formal-secded
   * - ER-2
     - A new order killed on egress whose unwind was discarded for a bad
       entry left its notional on the account. A repair and a release cannot
       return it, because a release needs a finished entry and the account
       notional is read only.
     - High
     - The specification states that a repair writes only the word, that an
       entry must be written back as it was so that the order's own records
       finish it, and that held values no record releases stay held until
       reset, which errs towards rejecting orders. Not changed in the RTL.
     - Stated limit
   * - ER-3
     - A repaired entry whose request timer was still linked could be
       released, and the old timer then expired against the next order on
       the handle. A report discarded for a bad entry left its request never
       timed again.
     - Medium
     - The desk repairs an entry with its requests pending or expired as
       before, and writes a request whose deadline has passed as expired.
     - test-top-ecc-walk
   * - ER-4
     - A scrub read held its handle for 4 cycles, so a cancel, replace,
       table command or report on that handle came later than a model could
       predict, in every run.
     - High
     - No operation waits for a scrub read. An operation 1 to 4 cycles behind
       one meets the same word and writes back the same correction after it.
     - test-top-ecc-random-1 to -3, test-lane-scrub
   * - ER-5
     - With SCRUB_INTERVAL lowered below the running count, an equality
       compare would have stopped scrubbing for 2^32 cycles.
     - High
     - The count is compared with at least the interval, so a lowered
       interval takes effect at once. The counter keeps running across
       interval writes.
     - test-pair-sequencer-scrub
   * - ER-6
     - Which operation kinds read and write each protected word was given by
       effect, so the write that takes an armed injection was not
       predictable.
     - Medium
     - A table gives the words read by every operation kind, and a word is
       written exactly when its operation commits a change to it or met it
       corrected.
     - test-top-ecc-single
   * - ER-7
     - The free list's order and push cycle were unspecified, so the order
       that meets a bad free-list word could not be predicted.
     - Medium
     - The free list is first in, first out, each handle stored in the cycle
       after its freeing decision at the address of its push count.
     - test-top-ecc-double, test-lane-ecc
   * - ER-8
     - The kill bound text gave c + 4 for lane causes, whose first blocked
       cycle is c + 3, and did not say how MEMORY_ERROR is timed.
     - Medium
     - Lane causes are drop-copy anomalies and missed deadlines. MEMORY_ERROR
       is timed as the causes outside the lanes, blocked from c + 4.
     - test-control-kill-seed1, test-top-ecc-double
   * - ER-9
     - A MEM_ERROR clear beside a new error, a reset key in the clear's
       cycle and an arming write beside a flip had no stated outcome.
     - Medium
     - The clear applies first and the new word is recorded, the key may
       complete the reset, and the arming write is lost.
     - test-control-seed1, test-control-seed2
   * - ER-10
     - A scrub read or replace meeting two uncorrectable words had no rule
       for the word recorded.
     - Medium
     - Both count and the slot word is recorded.
     - test-lane-ecc
   * - ER-11
     - Free entries and free-list words are never cleaned, so a single-bit
       error in one stays until its handle is allocated.
     - Medium
     - Kept, because a free entry is written back only at its allocation
       (EW-1). The specification now says so.
     - Stated limit
   * - ER-12
     - A walk read of a bad live entry counted as walked, so the walk
       completed while that order was still live at the exchange.
     - High
     - The specification gives the recovery: find the bad words by table
       reads, repair them, trip a scope of the order with cancel-on-kill so
       that a new walk cancels it, then clear MEM_ERROR and reset global.
     - test-top-ecc-walk
   * - ER-13
     - The unit interfaces of the pair sequencer, exposure unit and shared
       unit did not show scrub reads, repairs or error status.
     - Medium
     - The unit interface tables name the new signals.
     - test-pair-sequencer-scrub, test-exposure-directed
   * - ER-14
     - Entry forwarding between two drop-copy records 4 cycles apart was not
       listed, so a model would expect a non-zero syndrome there.
     - Low
     - Listed.
     - test-lane-ecc
   * - ER-15
     - A burst of reports and walk reads, or records every 4 cycles on the
       scrub's handle, can hold an urgent scrub read.
     - Low
     - The pass bound is stated for strategy and drop-copy load, and the
       exceptions are named.
     - test-top-ecc-scrub-pass-layout
   * - ER-16 and ER-17
     - Wording left from before scrubbing in the pairing bullets, table
       access and statistics, and a register header without the new codes.
     - Low
     - Rewritten, and the header updated.
     - test-top-ecc-registers
   * - ER-18
     - A repair could change whether an entry is free, and the source of an
       allocation's generation was not given.
     - Low
     - An allocation takes its generation from the free-list word, and the
       desk must keep an entry free or not as before.
     - test-top-ecc-walk
   * - ER-19
     - The entry decoder lies on the path from the entry RAM to the ladder
       read address, so the stage could need a register.
     - Low
     - The self-match unit only registers the symbol before its stage 4
       read, so the lane core sends it from its stage 2 registers, and the
       decoder ends at the stage 2 entry register. No stage was added.
     - make synth-unit UNIT=pl_lane_core, make synth
   * - RP-1
     - Echo ageing turned on with a message in flight tripped the session at
       once. The age limit reached the compare 3 cycles after a write of
       ECHO_TIMEOUT, but the enable came straight from the register, so
       while the timeout was 0 every head looked expired.
     - High
     - The enable takes the same 3-cycle delay as the limit.
     - test-output-echo-ageing, test-top-echo-timeout-enable, -lost and -off
   * - RP-2
     - A second cancel over an expired one, from the walk or the strategy,
       shared the one cancel bit. The first answer freed the handle, and the
       answer to the second tripped global with an unknown token, or the
       account with a field mismatch.
     - High
     - The entry counts outstanding cancels and marks a gate cancel. Only
       the answer that ends the count stops the timer and frees the handle.
     - test-lane-cancels, test-top-cancel-over-walk, -over-resent,
       -two-rejects and the other test-top-cancel tests
   * - RP-3
     - The arbiter checker compared a cancel bucket's count with the depth of
       the following cycle, so lowering PORT_CANCEL_DEPTH below the tokens
       held fired it although the bucket followed the register rule.
     - Medium
     - The checker compares the count with the depth that made it.
     - test-arbiter-directed, test-top-cancel-depth-lower,
       test-top-rate-depth-lower
   * - RP-4
     - The hold uncertainty was 15 ps against a stated skew of 35 ps.
     - Medium
     - 35 ps of hold before the clock tree, and 15 ps of on-chip variation
       after it, with the reasons in the timing document.
     - make pnr
   * - RP-5
     - The egress drop queue of 32 had no full signal or credit, and its 33rd
       drop overwrote the oldest, losing a KILLED reject and unwind and
       repeating another's. A lint waiver for the whole output area hid its
       open count pin.
     - High
     - A message written while its scope is closed is written dead into the
       FIFO place its credit reserved, so no queue is needed. The waiver
       names each pin and its reason.
     - test-output-egress-storm, make lint
   * - CR-1
     - With one cancel allowed over an expired one, two lost cancels left a
       live order that neither the walk nor the strategy could cancel.
     - High
     - Up to 3 cancels, and the strategy takes the third place only after a
       gate cancel, so the walk always keeps one.
     - test-top-cancel-lost-twice, test-top-cancel-gate-lost
   * - CR-2
     - A lost gate cancel keeps cancel_gate set, so later walks skip the
       order.
     - Medium
     - Stated, with the way out of a strategy cancel under cancel-only.
     - test-top-cancel-gate-lost
   * - CR-3
     - The wheel text said every answer unlinks its timer or withdraws its
       start, which would stop the newest cancel's timer on the answer to an
       older one.
     - Medium
     - Only an answer that clears a request or ends the cancel count
       unlinks, and a cancel report is discarded only at a count of 0.
     - test-lane-cancels, test-top-cancel-answer-order
   * - CR-4
     - The text promised no trip whenever each answer beats its own
       deadline, which two outstanding cancels cannot meet.
     - Low
     - The condition is now the newest cancel's deadline, and the second
       report is stated.
     - test-top-cancel-answer-order
   * - CR-5
     - A walk completes past an order whose cancel has not yet expired. If
       that cancel is then lost and its account is inhibit-only, no gate
       cancel is sent. This was so before the cancel count.
     - Medium
     - Open. Proposed: count such an order as left, so the session is not
       complete until its cancel is answered or expires.
     - None
   * - CR-6 and CR-13
     - Text and the register header still spoke of one cancel bit.
     - Low
     - Reworded, the header gives the new fields, and [220] reads 0.
     - The test-top-cancel tests read the new fields back. No test uses
       the header's macros for them.
   * - CR-7 and CR-12
     - A repair could write entries that no operation leaves, and a new
       order did not say it clears the cancel fields.
     - Low
     - The refused encodings are listed, and a new order clears every
       field but the generation.
     - test-lane-cancels, test-top-cancel-repair-refused,
       test-top-cancel-new-order-clear
   * - CR-8
     - With 3 cancels outstanding and all expired, the way out that the walk
       text named is refused.
     - Medium
     - The text states that the gate then sends no further cancel.
     - test-top-cancel-gate-lost
   * - CR-9
     - An unwind could find the count at 0 after an early answer, and a
       2-bit count would wrap.
     - Low
     - Such an unwind changes nothing.
     - test-top-cancel-unwind-zero
   * - CR-10 and CR-11
     - The meaning of cancel_expired and the wheel's rows did not fit an
       answer that leaves cancels outstanding.
     - Low
     - Defined by the operations that set and clear it, and the rows
       reworded.
     - test-top-cancel-answer-order
   * - DQ-1
     - The hold of a start behind dead entries was given as K + 31, but an
       unwind queue still full in K + 1 takes nothing until K + 2.
     - Medium
     - K + 4n + 4, at most K + 32, with the full-queue case explained.
     - test-output-egress-hold, test-output-egress-storm
   * - DQ-2
     - One drop-copy record stalled after its token beat, on the handle of
       the unwind at the queue head, holds every session whose head is dead,
       and the walk, for as long as it stalls.
     - Medium
     - Stated as the one case without a bound.
     - test-top-dead-head-record
   * - DQ-3, DQ-6 and DQ-9
     - The kill bound, the stamp and the wheel's list of unseen operations
       still spoke of messages dropped at the write.
     - Low
     - Reworded for entries written dead, stamped with the cycle they became
       dead.
     - test-top-kill-queued-account and the other kill tests
   * - DQ-4 and DQ-5
     - The credit count row allowed 3 a cycle, and the cycle of a credit
       return was tied to the beat's acceptance.
     - Low
     - 0 or 1 a session, returned in the cycle the last beat is first
       presented, or after a dead entry's removal.
     - test-output-egress
   * - DQ-7 and DQ-8
     - The hold derivation's wording, and two holds of starts (a full wheel
       start queue and the sweep) missing from the egress list.
     - Low
     - Reworded and listed.
     - test-output-egress-hold
   * - DQ-10
     - The harness guide, comments, the README and the mutant targets still
       named the drop queue.
     - Low
     - Reworded, and the queue's mutant rows retired.
     - make mutants
