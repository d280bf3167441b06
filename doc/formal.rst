==============
Formal Proofs
==============

Eight proofs are run with SymbiYosys: the two-key reset machine, in the kill
controller that holds the scope states, the arbiter's grant stage with its
session credit counters, the arbiter's sort and merge networks, the arbiter as
a whole, the self-match ladder update and check, the pair sequencer that
feeds the two check lanes, the bucket walk of the ack-deadline wheel, and the
SECDED encoder and decoder of the protected RAMs. The five before the codec
run at a reduced size. Each proof is a
harness in ``formal/<name>/`` that instantiates the RTL unchanged, constrains
its inputs with assumptions, keeps any history it needs in small registers of
its own and states every property as a clocked assertion of a single
expression. The codec has no clock, so its harnesses use deferred assertions
instead. The same harness runs in the simulator under
random stimulus, where every property is checked as a concurrent assertion.

Running the proofs
==================

``formal/formal.mk`` holds the targets, and ``make ci`` runs ``make formal``. You can
also run one proof at a time:

================================== ==============================================
Target                             What it runs
================================== ==============================================
``make formal``                    Every target below
``make formal-kill``               Two-key reset proof, then its covers
``make formal-arb_grant``          Grant and credit proof, then its covers
``make formal-arb_network``        Sort and merge network proof, then its covers
``make formal-arbiter``            Whole arbiter proof, then its covers
``make formal-smp``                Self-match ladder proof and covers at 2
                                   levels, then at 3 levels
``make formal-pair_sequencer``     Pair sequencer proof, then its covers
``make formal-wheel``              Wheel walk proof at 4 timers, then at 8
                                   timers, then its covers
``make formal-secded``             SECDED codec proof at 247, 218 and 23 data
                                   bits, then its covers
``make formal-sim-kill``           The kill harness in simulation, 20,000 cycles
``make formal-sim-arb_grant``      The grant harness in simulation, 20,000 cycles
``make formal-sim-arb_network``    The network harness in simulation at full
                                   size, 20,000 cycles
``make formal-sim-arbiter``        The whole arbiter harness in simulation,
                                   20,000 cycles
``make formal-sim-smp``            The ladder harness in simulation at 2, 3
                                   and 8 levels, 20,000 cycles each
``make formal-sim-pair_sequencer`` The sequencer harness in simulation at the
                                   proof size and a larger one, 20,000 cycles
                                   each
``make formal-sim-wheel``          The wheel harness in simulation at the
                                   proof size and a larger one, 20,000 cycles
                                   each
``make formal-sim-secded``         The codec harnesses in simulation at the
                                   three widths, 20,000 steps each
================================== ==============================================

Every task prints its engine, its depth, the result and its run time. A proof
target passes only when the engine returns PASS for both the base case and the
induction step, and a cover target only when every cover is reached. An
undecided result, a time-out or a tool error fails the target. Work folders and
logs are written to ``build/formal/``, and a failing proof leaves its trace
there as ``engine_0/trace*.vcd``. Set ``FORMAL_SIM_SEED`` to change the seed of
the simulation runs.

Results
=======

Every proof is unbounded. k-induction closes at the depth given, so the
properties hold in every reachable state and not only within that many
cycles. The codec's harnesses have no state, so their bounded check of depth 1
already covers every input and is a full proof. Its two times are those of the
syndrome step and of the decode (see `SECDED codec`_). The times were measured
on a machine shared with other jobs.

================== ============================ ======== ========== ==============
Proof              Engine                       Depth    Result     Time
================== ============================ ======== ========== ==============
``kill``           k-induction, yices           3        Unbounded  120 s
``kill`` covers    BMC, yices                   12       112 of 112 358 s
``arb_grant``      k-induction, bitwuzla        2        Unbounded  9 to 11 s
``arb_grant``      BMC, bitwuzla                12       22 of 22   46 to 50 s
covers
``arb_network``    k-induction, bitwuzla        6        Unbounded  22 to 34 s
``arb_network``    BMC, bitwuzla                8        2 of 2     3 to 5 s
covers
``arbiter``        k-induction, yices           12       Unbounded  7 to 15 s
``arbiter``        BMC, yices                   14       5 of 5     11 to 16 s
covers
``smp`` 2 levels   k-induction, bitwuzla        2        Unbounded  20 to 22 s
``smp`` 2 levels   BMC, bitwuzla                10       14 of 14   16 s
covers
``smp`` 3 levels   k-induction, bitwuzla        2        Unbounded  20 to 27 s
``smp`` 3 levels   BMC, bitwuzla                10       15 of 15   19 to 20 s
covers
``pair_sequencer`` k-induction, bitwuzla        16       Unbounded  48 s
``pair_sequencer`` BMC, bitwuzla                24       11 of 11   195 s
covers
``wheel``          k-induction, bitwuzla        4        Unbounded  6 to 9 s
``wheel`` 8 timers k-induction, bitwuzla        4        Unbounded  69 to 75 s
``wheel`` covers   BMC, yices                   14       7 of 7     5 to 6 s
``secded`` 247     BMC, bitwuzla                1        Complete   77 to 78 s,
                                                                    5 to 8 s
``secded`` 218     BMC, bitwuzla                1        Complete   122 s, 5 s
``secded`` 23      BMC, bitwuzla                1        Complete   1 s, 1 s
``secded`` covers  BMC, bitwuzla                1        8 of 8     4 to 8 s
================== ============================ ======== ========== ==============

Each simulation run takes about a second. The whole of ``make formal`` took
about 6 minutes on a machine busy with other jobs, of which the network and
arbiter proofs took 43 seconds. The kill times are from one run after the
walk refusal was added, on a machine shared with other jobs. After the ladder
proof was added, the whole of ``make formal`` took 7 minutes 18 seconds, of
which the ladder's four tasks took 85 seconds and the kill covers 176 seconds.

The grant proof needs bitwuzla because yices had not closed the induction step
after 8 minutes. The ladder proof uses it too, because on an earlier form of
the ladder harness, with prices 0 to 7, yices had not closed the induction step
at 2 levels after 2 minutes, where bitwuzla took 37 seconds. ABC's
property-directed reachability engine gave no answer on the reset proof within
9 minutes and was stopped after 2 minutes on the grant proof, so it is not
used.

Two-key reset
=============

The harness ``pl_kill_formal`` drives every input of ``pl_kill`` freely at the
full sizes of the package (53 scopes, a 24-bit nonce, a 32-bit window). Reset
is asserted in the first cycle only. It maps the trips and cause levels to
scopes from the tables under *Kill controller* in the specification, delays
them by the controller's cause register, and runs a reference model of the
held keys, the nonce, the scope states and the set of walked scopes next to
the design.

The model adds a scope to the walked set when it trips with the
cancel-on-kill action, and clears the set when the walk ends. The end of the
walk is taken from the walk as a free event, so the proof covers the reset
machine's refusal of walked scopes but not when the walk ends. The walk's end
rules are checked by the walk checker's assertions in simulation.

=========================== ===================================================
Property                    Statement
=========================== ===================================================
``ast_state_model``         Every scope state equals the model's
``ast_nonce_model``         The nonce equals the model's
``ast_leave_tripped``       A scope leaves TRIPPED only for CANCEL_ONLY, and
                            only when both ports keyed that scope with the
                            current nonce, the second key within the window,
                            its cause cleared and no trip in that cycle
``ast_walk_refused``        A scope in the walked set does not leave TRIPPED
``ast_pair_resets``         Two current keys for one tripped, cleared scope
                            outside the walked set in one cycle without a
                            trip reset it
``ast_trip_wins``           No scope leaves TRIPPED in a cycle with a trip
``ast_one_scope``           At most one scope leaves TRIPPED per cycle
``ast_nonce_step``          The nonce rises by exactly 1 after a cycle with a
                            trip or a reset and is unchanged otherwise
``ast_arm_only``            A scope becomes ARMED only from CANCEL_ONLY, by an
                            ARM without a trip of that scope
``ast_arm_applied``         An ARM of a CANCEL_ONLY scope without a trip arms it
=========================== ===================================================

The key history behind ``ast_leave_tripped`` is kept apart from the model: the
last current key of each port, its nonce and its age, never cleared by a pair.
The window is read from ``cfg.reset_window`` in the cycle of the second key.
Six invariants (``inv_*``) tie the controller's cause register, held keys,
walked set and state codes to the model, so the induction closes at depth 3.
They are proved like every other assertion.

Covers reach each antecedent: a reset and an arm of every one of the 53
scopes, a pair completed in a trip cycle, a pair refused because the cause has
not cleared, a pair refused because the scope is walked, a reset of a scope
after its walk has ended, a reset from keys in two cycles with a window above
2, and a reset from keys in the same cycle.

The same refusal is also proved for ``pl_kill_reset`` alone, with the walked
set as a free input, by ``test-control-formal-reset``. In the bound checkers,
``pl_kill_reset_checker`` asserts it as concurrent SVA in every simulation of
the controller.

Grants and session credits
==========================

The harness ``pl_arb_grant_formal`` connects ``pl_arb_grant`` and
``pl_arb_credits`` as the arbiter does and leaves the 20 merge outputs, the
order and cancel heads of the 16 ports, the gate requests and the credit
returns free. The modules are not parameterized, so the proof runs at full
size. Two assumptions constrain the inputs:

* the merge output holds exactly one inserter word per session;
* in each cycle a session gets back no more credits than it holds.

The harness counts the messages held per session and finds each session's
expected grant by scanning up from its inserter for the first request of that
session whose port's effective head still queues a message for it.

=========================== ===================================================
Property                    Statement
=========================== ===================================================
``ast_credit_sum``          Free plus held credits equal 8 in every session
``ast_credit_bound``        Free and held credits each stay at or below 8
``ast_grant_needs_credit``  A grant takes a credit only if one is free after
                            the gate cancel of the same cycle
``ast_gate_needs_credit``   A gate cancel takes a credit only if one is free
``ast_gate_served``         A gate request with a free credit is granted
``ast_one_pick``            The grant stage picks at most one word per session
``ast_grant_when_due``      A session takes a credit exactly when it has a
                            free credit and an eligible word above its inserter
``ast_grant_word``          The registered grant carries that first eligible
                            word's port, queue, class and offset
``ast_head_granted``        A session with a free credit and an eligible word
                            directly above its inserter grants that word's
                            port in the same cycle
``ast_refund``              Every priority word that is not granted refunds a
                            token to its port, and no other port is refunded
``ast_message_once``        No message is granted to two sessions in one cycle
=========================== ===================================================

The wait bound is therefore zero grant-stage cycles. A session with a free
credit is never left without a grant while one of its words is eligible. A word
that is first above its inserter and still matches its port's head is granted
in that cycle, and the grant lands one cycle later. The wait of a port across
cycles depends on the sort keys, which hold the start-time fair queuing tags.
This harness does not prove it. The fairness bound in the specification covers
it, and the arbiter tests measure it.

Covers reach, in every session, a grant of the word directly above the
inserter, a grant after a stale word was skipped, a gate cancel and a grant in
one cycle, an eligible word refused for want of a credit, and a gate cancel
that takes the last credit. Two more cover a refund in a grant cycle and grants
in all four sessions at once.

Reduced sizes
=============

The sort and merge networks and the whole arbiter are proved at 4 ports, 2
sessions and 12-bit tags. Their harnesses compile the arbiter's RTL against
``formal/arbiter/pl_pkg_reduced.sv``, a copy of the shared package that holds
only what the arbiter reads, at those sizes. The RTL derives everything else
from the package:

============================ ============= ============= ======================
Quantity                     Full size     Proof size    Rule
============================ ============= ============= ======================
Ports (sort words)           16            4             A power of two
Sessions (inserters)         4             2             No more than the ports
Sort levels, stages          10, 5         3, 2          *p(p+1)/2* levels for
                                                         2^p ports, two a stage
Merge levels, stages         5, 3          3, 2          *p+1* levels, two a
                                                         stage
Tag width                    24 bits       12 bits       12 bits or more
Step for weight 1 and 15     65536, 4369   16, 1         Table shifted down by
                                                         24 minus the tag width
Priority lead                2^20          2^8           A sixteenth of the
                                                         tag range
Session credits, admission   8, 8          4, 4
queue depth
Queued message               Every field   Port and
                                           session
============================ ============= ============= ======================

Each network is built by the same odd-even merge construction at both sizes
(Batcher, *Sorting networks and their applications*, section Odd-even merging
networks), and both sizes have the fused two-level stage that compares four
word pairs in parallel. A stage that is left with one level registers it alone,
as the merge's last stage does at full size. You can pass
``-D PL_FORMAL_PORTS=8 -D PL_FORMAL_SESSIONS=4`` to ``read_slang`` in a proof's
``.sby`` file to run it at 8 ports and 4 sessions, which takes far longer (see
*Results of other runs*).

Sort and merge networks
=======================

The harness ``pl_arb_network_formal`` drives ``pl_arb_sorter`` and
``pl_arb_merger`` from free inputs, each on its own. The merger's input is
assumed to be in key order, as the sorter gives it. The harness keeps each
network's inputs for as many cycles as the network has stages, starting from
idle words at reset as the stage registers do.

=========================== ===================================================
Property                    Statement
=========================== ===================================================
``ast_sort_order``          The sorter's outputs are in key order
``ast_sort_permutation``    Every sorter output word occurs among the outputs
                            as often as among the inputs of 2 cycles before
``ast_merge_order``         The merger's outputs are in key order
``ast_merge_permutation``   Every merger output word occurs among the outputs
                            as often as among the inputs of 2 cycles before,
                            with the inserter words added
=========================== ===================================================

Both sides of a permutation check hold the same number of words, so the counts
make the output a permutation of the input. Words are compared whole, with the
queue bit, and keys may tie. Covers reach a sort with the last port's word
entering at the bottom and a live word of port 0 leaving at the top, and a
merge with an inserter at the top.

In simulation the harness runs at full size, with 16 ports and 4 sessions, on
words drawn from narrow fields so that keys tie often.

Whole arbiter
=============

The harness ``pl_arbiter_formal`` instantiates ``pl_arbiter`` at the proof
size. Each port's order and cancel queues are modelled as a head and the entry
behind it, which are filled from free arrivals of any session whenever they are
empty and move up when the arbiter pops the queue. Weights, cancel rates and
cancel depths take any value, so priority cancels are reached. The lane's
pops, the gate requests and the credit returns are free, within four
assumptions:

* reset is asserted in the first cycle only;
* the configuration does not change after reset;
* the lane pops only a queue that holds a message;
* egress and the lane return a session's credits only for messages that have
  landed and left its admission queue.

The harness finds, in every cycle, the first request word of each session in
key order as it leaves the request register, and carries its port and queue
through the 4 stages of the two networks. That word is *due* at the grant stage
if its port's effective head still queues a message of the session and the
session has a credit.

=========================== ===================================================
Property                    Statement
=========================== ===================================================
``ast_first_granted``       A due word is granted and lands in the next cycle,
                            with its port and queue
``ast_land_bound``          Every landing grant finds a queued head of its own
                            session in the port and queue it names
``ast_pop_per_land``        The number of queue pops equals the number of
                            landing grants, so no message is popped twice or
                            for two sessions
``ast_one_queue``           No port is popped from both queues in one cycle
``ast_one_pick``            The grant stage picks at most one word per session
``ast_credit_sum``          Free plus held credits equal 4 in every session
``ast_credit_bound``        Free and held credits each stay at or below 4
``ast_admission_held``      Messages landing or in the admission queue never
                            exceed the credits held
=========================== ===================================================

So a request that is first in its session's key order, still queued and with a
credit, lands exactly ``LANDING_DELAY`` cycles after its word is formed: 6 at
the proof size and 10 at full size. Covers reach, in each session, a due word
and a cycle in which the first word is stale while another word of the session
is granted, and they reach a priority grant.

How the proofs combine
======================

Together the three arbiter proofs make the bounded-wait argument from a port's
request to its grant:

1. The whole arbiter proof shows, at 4 ports, that the word first in its
   session's key order is granted after a fixed delay whenever its port still
   queues a message of the session and the session has a credit, and that
   every landing binds to exactly one queued message of its own session.
2. The network proof shows, at the same size, that the sorter and the merger
   each put out a sorted permutation of their inputs after their fixed latency,
   so every word reaches the grant stage in its place above its session's
   inserter. The whole arbiter proof does not show this, because it follows
   only the first word of each session.
3. The grant proof shows, at full size, that the grant stage grants the first
   eligible word above each inserter in the same cycle, also when stale words
   sit ahead of it.

The arbiter's checker asserts the statement of ``ast_first_granted`` at full
size, so every arbiter and top-level simulation checks it at 16 ports.

The composition leaves these out:

* The networks at 16 ports are not proved. The network harness was run at full
  size and had not finished its base case after 5 minutes, so it was stopped.
  The full-size networks are checked by the network harness in simulation and
  by the arbiter's splits test.
* The whole arbiter is proved only at the proof size. The 8-port run is listed
  under *Results of other runs*.
* How many cycles pass before a port's request becomes first in key order is
  not proved. It depends on the start-time fair queuing tags, the cancel
  tokens, the credits and the stale copies in flight. The fairness bound in the
  specification covers it, and the arbiter tests measure it.
* The arithmetic of the finish tags and the virtual time, including the clamp
  sweep and the priority lead, runs free in the whole arbiter proof. None of
  its properties depends on the tag values.
* The admission queues are checked for their count only. Their contents were
  not proved, because the queue storage can hold a value for longer than any
  induction depth, and the arbiter's checker asserts them in simulation.
* The framer queues are replaced by the head-and-next model, and the message
  fields other than port and session are left out.

Results of other runs
---------------------

These runs were made while the whole arbiter proof was developed and are not
part of ``make formal``.

At 8 ports and 4 sessions the whole arbiter proof, at depth 8, passed its base
case 14 seconds after it started, but its induction step had not finished
after 15 minutes and was stopped. At the same size the network proof had
finished neither its base case nor its induction step after 10 minutes, with
bitwuzla and again with yices, and was stopped both times.

A bound on the wait of a port across cycles was tried on the whole arbiter at
the proof size. A counter per port counted the cycles in which the session of
its current request had a credit, until the port was popped or its request
changed, with cancels at order class only. ABC's BMC engine found a wait of 13
such cycles at step 17. With a bound of 24 it reached step 25 without a
counterexample after 9 minutes, each step taking about 2 minutes by then. ABC's
property-directed reachability engine, with a bound of 62, had not finished
after 10 minutes and was stopped. In simulation with random weights the
longest wait seen in four runs of 20,000 cycles was 26. With smtbmc and
bitwuzla, BMC took 5 minutes for step 13 alone. A bound of this kind would need
at least 30 steps, so it is not part of ``make formal``.

An earlier bounded check of the whole arbiter at full size, with four active
ports of equal weight, orders only, and one credit returned per cycle, found
the same growth. Stale words of the lower-numbered ports, which carry tags up
to 10 grants old, win ties for several cycles, so the last port's wait grew by
one cycle with every step of depth up to 18, and a step took about 20 seconds
at depth 33.

Self-match ladders
==================

The harness ``pl_smp_formal`` holds both sides of one symbol's ladder in
registers. Every cycle it passes one update through ``pl_smp_update`` and writes
the result back to the side that the update names. Next to the ladder it keeps
a shadow multiset, which is a count for every side and price, and for every
side and price the set of handles that track it. Updates use eight prices whose
neighbours differ in the lowest bit, across bit 16, in the highest bit and at
both ends of the range: 0, 1, 0xFFFF, 0x10000, 0x7FFFFFFF, 0x80000000,
0xFFFFFFFE and 0xFFFFFFFF. Reset is asserted in the first cycle only. The
update and the handle it belongs to are free, within four assumptions:

* an insert names one of the eight prices, the handle does not track that
  price yet, and the price has a level on its side or the side has a free
  level;
* a removal names a price that the handle tracks on the update's side, and two
  removals in one update name different prices;
* no update inserts and removes together;
* the checked operation would add a price (``insert``) only when ``check`` is
  high, as in the lane.

The fields that an update does not use are free. Inserts are not refused for
crossing the other side, so crossed ladders, which the lane never builds, are
covered too.

In the same cycle ``pl_smp_check`` answers for a free operation, whose price can
be any 32-bit value, against the registered ladders. When ``ahead_apply`` is
high, its ahead update is the update being applied in that cycle, and the
expected answer is taken from the shadow after that update. When it is low, the
ahead update is free and the expected answer is taken from the shadow before it.

=========================== ===================================================
Property                    Statement
=========================== ===================================================
``ast_level_count``         Every taken level holds one of the eight prices,
                            with the shadow's count for that price and side
``ast_shadow_level``        Every price with a non-zero shadow count has a
                            taken level on its side
``ast_contiguous``          A taken level above level 0 has a taken level
                            directly before it
``ast_order``               Taken levels fall strictly in price on the buy side
                            and rise strictly on the sell side
``ast_free_zero``           A level with count 0 has price 0
``ast_cross``               ``smp_cross`` is high exactly when ``check`` is
                            high and the opposite side of the shadow holds a
                            crossing price (at or below a buy, at or above a
                            sell), after the ahead update when it is applied
``ast_depth``               ``smp_depth`` is high exactly when ``insert`` is
                            high, the price has no count on its own side and
                            that side holds ``SMP_LEVELS`` distinct prices,
                            after the ahead update when it is applied
``ast_shadow_tracked``      Every shadow count equals the number of handles
                            that track the price
``ast_count_room``          An insert finds the shadow count of its price below
                            the largest count value
=========================== ===================================================

The first five properties together make the ladder equal to the shadow
multiset, and the two check properties give SELF_MATCH and SELF_MATCH_DEPTH as
the specification defines them under *Self-match prevention*, *Ladders*.

The counts are proved to fit rather than assumed to. A handle tracks a price at
most once, so a count can reach the number of handles. The harness has 7
handles, which is the largest value of a 3-bit count, just as 16,384 handles
fit the 15-bit counts at full size. ``ast_shadow_tracked`` and
``ast_count_room`` show that an insert never meets a count at its largest
value, and ``ast_level_count`` shows that the ladder's count never wraps. With
8 handles ``ast_count_room`` fails.

=================== ============== ============= ===============================
Quantity            Full size      Proof size    Simulation sizes
=================== ============== ============= ===============================
Levels per side     8              2 and 3       2, 3 and 8
Count width         15 bits        3 bits        3, 3 and 15 bits
Handles             16,384         7             7, 7 and 24
Prices in updates   Any            8 listed      8, 8 and 16 drawn at random
Price of a check    Any            Any           Mostly listed or next to one
=================== ============== ============= ===============================

Covers reach, on each side, a full side, a count at its largest value and a
full side that holds both price 0 and price 0xFFFFFFFF. They also reach an
insert ahead of level 0, an insert between levels 0 and 1 at 3 levels, two
removals that each empty a level of a full side (at 3 levels the last level
then moves up two places), a cross at exactly the checked price, a depth answer
without a cross, and an ahead update that sets and one that clears each of the
two answers. That is 14 covers at 2 levels and 15 at 3 levels.

In simulation the bench ``pl_smp_formal_bench`` drives three copies of the
harness, at the sizes in the table, with legal updates that fill and drain the
ladders in phases of 300 cycles. Each copy draws its prices at random in
increasing order at the start, either narrow or spread over the 32-bit range,
and sometimes with both ends of the range. A copy fails if it never sees a
double removal, a full side, a cross, a depth answer, an ahead update that
changes an answer, or, at 3-bit counts, a count at its largest value.

Other ladder runs
-----------------

These runs were made while the ladder harness was developed and are not part
of ``make formal``.

With the eight prices free instead of fixed (``FREE_PRICES``, any increasing
values chosen in reset), the proof at 2 levels passed in 407 seconds, and at 3
levels its induction step had not finished after 10 minutes and was stopped.
An earlier harness added up the handles' prices in every cycle instead of
keeping the shadow counts in registers. With yices its induction step at 2
levels had not finished after 10 minutes, and with bitwuzla after 5 minutes.

Pair sequencer
==============

The harness ``pl_pair_sequencer_formal`` instantiates ``pl_pair_sequencer``
with the package's widths, table sizes and four sessions, and with the two
scrubbers inside it. It keeps handles below 8, ports below 4 and accounts below
4, so that operations meet often. It stands in for
the lanes and the drop-copy ingest. It carries each selected operation through
the 4 stages after select of its lane and drives the sequencer's busy inputs
from them, and it delays records through three stages with a look-ahead as the
ingest does. The inputs are free within these assumptions:

* reset is asserted in the first cycle only, and initialization ends once and
  stays ended;
* every source holds what it offers until it is taken, except that a wheel may
  withdraw its report, and a table command is followed by one idle cycle;
* each wheel offers only handles of its own lane;
* each admission queue head carries its own session and is a new order, a
  replace or a cancel;
* a record's token beat is in hand at least one cycle before its last beat,
  and records come at most one every 4 cycles;
* the scrub interval is at most 7 and may change in any cycle, so that reads
  fall due within the depth of the covers, and the never-used counters are
  free.

The pairing rule is written out again in the harness from the
*Pairing* section of the specification, as a function of what each operation
carries at select.

=================================== ============================================
Property                            Statement
=================================== ============================================
Pairing                             The two operations of a cycle are a pair the
                                    rule allows
Routing                             Every operation enters the lane its kind and
                                    handle or slot name
Takes                               Each source is taken exactly when one of its
                                    operations is selected, and only while it
                                    offers one. Queue pops equal the messages
                                    selected
Handle spacing                      An operation other than a record finds no
                                    operation on its handle in the 4 stages of
                                    its lane and no record on it within 4 cycles
Bubble                              After a slot table write only a report enters
                                    the write's lane, and no table command is
                                    taken
Report hold                         Only a record or a report names the handle
                                    of an offered report
Urgent order command                Once an order table command has waited 8
                                    cycles, no unwind, walk read or scrub read
                                    of an entry names its handle
Order command and new orders        An order table command is taken with no new
                                    order in the 4 stages of its lane, and holds
                                    new orders of that lane unless a record on
                                    its handle is close
Record                              A record is selected into its lane in the
                                    cycle it arrives
Walk                                A walk read is never taken while an unwind
                                    is offered, nor in two cycles in a row while
                                    a queue holds a message
Table command bound                 A table command is taken within 11 cycles of
                                    its first offer, or within 8 cycles of the
                                    last cycle its handle is held
Report bound                        Reports are taken only in even cycles. A
                                    report whose handle is free is taken in the
                                    first even cycle without a record in its
                                    lane, so within 3 cycles
Round robin                         A ready queue head is passed over in at most
                                    3 cycles that select only messages
Scrub read                          A scrub read is taken only while offered,
                                    names its entry only below the never-used
                                    counter, and never goes beside a table
                                    command
Scrub lane                          A ready scrub read never leaves its lane
                                    empty beside anything but a table command
Urgent scrub read                   A scrub read is urgent exactly when it has
                                    been offered for 16 cycles. An urgent read
                                    that is ready is taken unless a record,
                                    report, table command, unwind or walk read
                                    takes its lane
Scrub bound                         Once urgent and ready, a scrub read is
                                    passed over in at most 3 cycles in a row in
                                    which no table command, unwind or walk read
                                    takes its lane
=================================== ============================================

The pairing, routing, handle spacing, bubble and report hold properties apply
to scrub reads as to every other operation, with the pairing rule extended by
the scrub read's row of the specification's table.

The properties are unlabelled assertions, grouped in the harness under these
headings. Further assertions tie the harness's stage history, urgency count,
phase, turn counters and scrub ages to the sequencer's own registers, so the
induction closes at depth 16. The base case does not reach an urgent scrub
read, which needs 16 cycles of offer after initialization, so the scrub
urgency properties rest on the induction step.

The covers reach two messages paired, a record beside a message, a walk read
beside a record, reports of both wheels, an unwind beside a message, an urgent
order table command taken, a table command that has waited 9 cycles, a
ready head that waits while another queue's head of the same port is taken,
the scrub reads of both lanes together, a scrub read of an entry beside a
record, and an urgent scrub read beside a message.

In simulation the bench ``pl_pair_sequencer_formal_bench`` drives two copies
of the harness, one at the proof size and one with 64 handles, 16 ports and
32 accounts, with random offers, walks, reports, records, scrub intervals and
never-used counters. Each copy fails unless it pairs, takes a table command,
takes a report and takes a scrub read. With seed 1 the two copies paired
10,768 and 14,283 of their 20,000 cycles, and took 1,653 and 1,707 table
commands, 4,871 and 6,617 reports and 7,607 and 4,168 scrub reads.

The proof covers the sequencer's choice, not what the lanes then change. The
scrubbers' interval counting, their order of reads and the time of a pass are
checked in simulation only, by the sequencer checker and its unit testbench.
That
two operations of one cycle change nothing in common is asserted at the
commit stage by ``pl_lane_pair_checker`` in every simulation of the lanes. The
wait of a drop-copy record is zero by construction and is proved, but the
fixed latency of the ingest is checked in simulation only.

Ack-deadline wheel
==================

The harness ``pl_wheel_formal`` instantiates ``pl_ack_wheel_engine`` and
stands in for the rest of the wheel. The proof runs at the two sizes below,
and the covers at the first.

=========== ====== ======= ======== ===== =========== ========================
Task        Timers Buckets Due tick Banks Clock ahead Start due tick
                           width          of walk
=========== ====== ======= ======== ===== =========== ========================
``prove``   4      2       4 bits   2     1 tick      The clock to 3 ticks
                                                      after it
``prove_8`` 8      4       6 bits   2     2 ticks     1 tick before the clock
                                                      to 8 ticks after it
=========== ====== ======= ======== ===== =========== ========================

Laps are 3 bits wide at the first size, so they wrap every 16 ticks, and 4
bits at the second, where they wrap every 64. The harness keeps the unlink
queue, 2 deep, and drives the engine's ``step_suppressed`` from it and from
the unlink arriving in the cycle. The stop input is free and ``off`` is the
stop registered, as the wheel does. The tick starts at any value and
advances by 0 or 1 a cycle. Reset is asserted in the first cycle only. The
inputs are free within these assumptions:

* the tick is never further ahead of the walk than the table gives;
* a start's due tick lies within the range in the table, so that every lap
  the engine compares lies within the exact range of the compare, as the
  specification requires of the 16-bit one;
* a session does not offer a start in the cycle its start is in the write
  stage, and no start names a timer whose unlink is queued or arriving;
* no unlink arrives while the queue is full.

The harness keeps a shadow of the linked timers from the starts that the
engine takes, the reports it pushes and the unlinks. For each timer it holds
the due tick and the tick by which the specification requires the report: the
due tick when it is after the walk's tick at the link's issue, and otherwise
the walk's tick, or the next tick when the walk has loaded its bucket. The
walk's tick and loaded flag are read from the engine.

=========================== ===================================================
Property                    Statement
=========================== ===================================================
Take                        A start is taken only in the write stage of its
                            issue
Report                      A report names a linked timer with no unlink
                            queued or arriving
Never early                 A report's due tick is not after the walk's tick,
                            and the walk's tick is not after the clock's
Walk position               The walk's tick is never more than one tick after
                            the clock's
Never late                  The walk never leaves a tick while a linked timer
                            without an unlink is required by that tick
=========================== ===================================================

The never-late property covers the bucket laps: a bypass of a bucket that
holds a due timer, or a lap word that hides one, leaves that tick with the
timer still linked. The harness states no progress bound, because the walk
waits for report space that the lane may withhold.

Covers reach a report, a report after the due ticks have wrapped, a report of
a timer linked behind the walk, and for each timer the walk leaving its bucket
a lap before the timer is due.

Invariants
----------

k-induction needs invariants that tie the shadow to the engine, because its
induction step may start from any state in which the assertions hold. The
harness reads the engine's state, previous, next, head and lap words, its
head-valid bits, write stage, cursor and running lap through hierarchical
references. It also keeps two records of its own: the order in which the
timers were linked, and the timers that the walk has met in the bucket it
has loaded, that is, passed by a step or linked into that bucket while it
was loaded. The invariants are assertions like the properties, so the
simulation checks them as well.

=========== ==================================================================
Invariant   Statement
=========== ==================================================================
Stopped     While the wheel is stopped, the head-valid bits, the write stage,
            the walk, the running lap, the unlink queue and the shadow are
            clear. No state word is linked unless a link has come since the
            last sweep, and a sweep has cleared every row below its counter
Clock       The clock is at most one tick behind the walk, no further ahead
            than the table gives, and never behind a loaded bucket
Write stage The words that the operation read at issue equal the words held
            now. A load finds no met timer and no running lap, and a step's
            timer is the cursor or is no longer linked
Start       No moved timer waits, because every due tick lies within range of
            the walk. A link in the write stage is therefore a start, with
            the shadow's due tick and bucket
Lists       A linked head is named by its bucket's head word, with its mark,
            and the bucket's head-valid bit is set. Every other linked timer
            is named by the next word of its previous timer. A next word names
            an older linked timer of the same bucket, with no linked timer of
            the bucket between them in link order. A bucket whose head-valid
            bit is clear holds no timer
Shadow      A linked state word holds the shadow's due tick and the bucket of
            its deadline, and the walk is not past that deadline. An
            unanswered timer of the shadow is linked, and a linked timer that
            is answered has its unlink queued or in the write stage
Laps        A bucket's lap, counting the end's pending write, is not after the
            lap of any timer of the bucket that the walk has not met. It lies
            from 2 laps before to 2 laps after the lap in which the walk next
            loads the bucket (3 after at the second size). A met timer is
            due after the walk's tick, and the running lap is set and not
            after its lap
Cursor      In a loaded bucket the cursor names a linked timer that the walk
            has not met, the met timers are exactly those linked after it,
            and with no cursor every timer of the bucket is met
=========== ==================================================================

The proof closes at depth 4 at both sizes. Without these invariants the
check was bounded: BMC with ABC's ``bmc3`` reached depth 14 in 211 s, ABC's
property-directed reachability engine had not finished after 12 minutes,
and at 2 timers it had not finished after 14 minutes. A run at the size of
the larger simulation (16 timers, 8 buckets, 7-bit due ticks) passed its base
case but had not closed the induction step after 4 minutes and was stopped,
so that size is checked only in simulation. The covers are the only bounded
task. Note that the harness replaces the start queues and the report queue
of the wheel with free inputs and stands for the full-size engine only
through its parameters.

In simulation the bench ``pl_wheel_formal_bench`` drives two copies of the
harness, one at the proof size and one with 16 timers, 8 buckets, 7-bit due
ticks, a tick up to 4 ticks ahead of the walk and due ticks from 2 ticks before
the clock to 24 after it. Each copy fails unless it sees a report, a stop, a
tick wrap with timers linked and a timer left linked as the walk leaves its
bucket a lap early.

SECDED codec
============

Two harnesses check ``pl_secded_enc`` and ``pl_secded_dec`` at each data width
of the protected RAMs (247, 218 and 23 bits), over every data value. Their
inputs are free: the data, two codeword bit positions, and a word of codeword
width. Assumptions keep both positions below the codeword width and apart.

``pl_secded_formal`` encodes the data and decodes the codeword clean, with the
first position flipped, and with both positions flipped. A fourth decoder reads
the free word, whose syndrome may name any codeword bit or none.

=========================== ===================================================
Property                    Statement
=========================== ===================================================
``ast_zero_check``          Zero data encodes to zero check bits
``ast_clean_data``,         A clean codeword decodes to its data, with a zero
``ast_clean_syndrome``,     syndrome and neither flag
``ast_clean_flags``
``ast_single_data``         One flipped bit, data or check, gives back the data
``ast_single_syndrome``     and the syndrome of its column, with ``corrected``
``ast_single_flags``        set and ``uncorrectable`` clear
``ast_double_flags``        Two flipped bits give ``uncorrectable`` set and
                            ``corrected`` clear
``ast_word_data``           Any word is decoded with the bit its syndrome names
                            flipped, and no other
``ast_word_corrected``      ``corrected`` is set when the syndrome names a bit
``ast_word_uncorrectable``  ``uncorrectable`` is set when the syndrome is not
                            zero and names no bit
=========================== ===================================================

The columns come from the table in ``pl_secded_pkg``, which the proof takes as
the specification of the code. The unit testbench ``test-common-secded`` checks
that the table is a Hsiao code.

The syndrome step
-----------------

A single flip changes one leaf of a parity tree, and the solver must find that
the data terms of the two trees cancel. With both flips in one harness this
took 22 minutes at 247 bits and 9 minutes at 216, the order entry's earlier width.
The proof is therefore split.
``pl_secded_formal_step`` decodes a free word and the same word with one free
position flipped, and proves ``ast_syndrome_step``: the second syndrome is the
first plus the column of the flipped bit. This holds for every word and every
position, so ``pl_secded_formal`` takes two instances of it as assumptions: the
single-flip syndrome is the clean one plus the first column, and the
double-flip syndrome is the single-flip one plus the second column. Each width
proves its step before its decode, and ``make formal-secded`` fails when either
task fails. The decode tasks then take seconds, and the whole of ``make
formal-secded`` took 3 to 4 minutes.

Covers reach a single flip of the lowest and highest data bits and of the top
check bit, double flips within the data, within the check bits and across both,
and a step that flips a data bit and one that flips a check bit of a word with
a non-zero syndrome. They are run at 247 bits.

In simulation ``pl_secded_formal_bench`` drives both harnesses at each width
with random data and positions, zero data one time in 16, and words with up to
three flips from a codeword or random words. It fails unless the free words
include a corrected and an uncorrectable one. With seed 1 the words at 247 bits
were corrected 9,994 times and uncorrectable 6,273 times in 20,000 steps.

Checking the proofs
===================

A proof that cannot fail proves nothing, so each was also run against faulty
copies of the RTL, made outside the repository:

================================== ============================================
Fault                              Result
================================== ============================================
Reset allowed in a trip cycle      Fails ``ast_trip_wins``,
                                   ``ast_leave_tripped``, ``ast_state_model``
Held key live one cycle past the   Fails ``inv_held_key`` at step 5 of the
window                             base case
Grant ready with any free credit,  Fails ``ast_grant_needs_credit``,
ignoring the gate cancel           ``ast_grant_when_due``, ``ast_refund``
The two first-level swap flags     ``arb_network`` fails ``ast_sort_order`` at
that select the second level's     step 4 of the base case, and ``arbiter``
compare exchanged in the fused     fails ``ast_first_granted`` at step 9. In
stage                              simulation at full size the network harness
                                   fails ``ast_sort_order`` and
                                   ``ast_merge_order``, and the checker's
                                   first-request assertion stops the
                                   arbiter's directed test
Order head seen by the arbiter     ``arbiter`` fails ``ast_land_bound`` in the
ignores the pop in flight          induction step, and BMC to depth 14 reaches
                                   it at step 10. The harness fails it in
                                   simulation
Inserter words placed below the    ``arb_network`` fails ``ast_merge_order`` at
sorted requests at the merge input step 4 of the base case. ``arbiter``
                                   passes at 4 ports
Pair sequencer pairs two messages  ``pair_sequencer`` fails the pairing
of one port                        property at step 2 of the base case
Reports ready in odd cycles too    ``pair_sequencer`` fails the even-cycle
                                   report property at step 3 of the base case
Table command urgent after 12      ``pair_sequencer`` fails the urgent order
cycles instead of 8                command property and the urgency count
                                   invariant at step 10 of the base case
Scrub read pairs with a table      ``pair_sequencer`` fails the pairing and
command                            scrub read properties at step 4 of the
                                   base case
Urgent scrub read ranked below     ``pair_sequencer`` fails the urgent scrub
the strategy messages beside a     read property in the induction step
first pick
Scrub read urgent after 15 cycles  ``pair_sequencer`` fails the scrub age
instead of 16                      property in the induction step
================================== ============================================

The ladder harness was written before the ladder RTL could be run, and it was
checked against a stand-in for ``pl_smp_update`` and ``pl_smp_check`` written
from the specification outside the repository. Each fault below was planted in
the stand-in alone. Every one fails the proof at 3 levels in the induction
step, and every one fails the harness in simulation.

================================== ============================================
Fault in the stand-in              Result
================================== ============================================
An insert adds to any level of its Fails ``ast_depth``
price, taken or free
A level that empties keeps its     Fails ``ast_free_zero``
price
Sell inserts placed in buy order   Fails ``ast_order``
Buy inserts placed by a signed     Fails ``ast_order``
compare
The check ignores ``ahead_apply``  Fails ``ast_cross``
A buy crosses only a sell below    Fails ``ast_cross``
its price
A buy compares only the low 16     Fails ``ast_cross``
bits of the sell prices
Depth reported for a price that    Fails ``ast_depth``
already has a level
================================== ============================================

The wheel harness was checked against the faults below, each planted in a
copy of the engine or of its lap logic. Each copy was run with the
``prove`` task, which fails on every one of them in the induction step, and
with BMC (ABC ``bmc3``) on the harness as it stood before the invariants
were added, which holds the properties alone, to see the property itself
fail on a trace from reset. The simulation was run on the four lap faults.

================================== ============================================
Fault in the copy                  Result
================================== ============================================
A load bypasses its bucket when    ``prove`` fails the shadow invariant in 11
the bucket's lap equals the walk's s. BMC fails never-late at step 7, and the
                                   simulation fails it
A link into the loaded bucket does ``prove`` fails the met-timer invariant in
not lower the running lap          12 s. BMC with 2 timers fails never-late at
                                   step 12, and the simulation fails it
A link into the loaded bucket is   ``prove`` fails the met-timer invariant in
taken for one into another bucket, 8 s. BMC with 2 timers reached depth 15 in
so it writes the lap word and the  5 minutes without a failure and was
end writes the running lap over it stopped. The simulation fails never-late
                                   at the larger size
A link into an empty bucket only   ``prove`` fails the bucket lap range in 7
lowers its lap word                s. BMC fails never-late at step 8, and the
                                   simulation fails it
A step reports every timer found   ``prove`` fails never-early in 10 s. BMC
in its own bucket, whatever its    fails it at step 10
lap
The walk loads a bucket up to one  ``prove`` fails the clock invariant in 6
tick ahead of the clock            s. BMC fails the walk position at step 6
A report ignores                   ``prove`` fails the report property in 6
``step_suppressed``                s. BMC fails it at step 8
``start_issue`` is withheld while  ``prove`` fails the start invariant in 7 s.
it is the walk's turn              BMC fails the take property at step 7
================================== ============================================

The third and fourth rows stand for the two faults of the bucket laps that
the design review names. They were planted here by editing the lap logic
rather than through a wrapper.

The codec proof was run against the faults below, each planted in a copy of
the tree. The first was run through ``make formal-secded``, which stopped with
an error at ``prove_247``, and through ``make formal-sim-secded``, which failed
on the same property. The others were run task by task. They were run while the
order entry had 216 data bits, so its tasks were then named ``step_216`` and
``prove_216``.

================================== ============================================
Fault in the copy                  Result
================================== ============================================
Data bit 5 never corrected         ``prove_247`` and ``prove_23`` fail
                                   ``ast_word_data``
Flags from the syndrome's parity   ``prove_216`` and ``prove_23`` fail
alone, without the odd values the  ``ast_word_corrected`` and
code leaves out                    ``ast_word_uncorrectable``. ``prove_247``
                                   passes, because at 247 bits the code leaves
                                   no odd value out and the two forms are the
                                   same
Flags from any non-zero syndrome   ``prove_247`` fails ``ast_double_flags``
The column of data bit 0 taken for ``prove_216`` and ``prove_23`` fail
a value the code leaves out        ``ast_word_corrected`` and
                                   ``ast_word_uncorrectable``
Data bit 10 left out of the        ``step_23`` and ``step_247`` fail
decoder's first syndrome tree      ``ast_syndrome_step``, and ``prove_23``
                                   fails the clean and single-flip properties
Encoder's first check bit inverted ``prove_247`` and ``prove_23`` fail the
                                   clean, single-flip and double-flip
                                   properties
================================== ============================================

No fault was found in the RTL.
