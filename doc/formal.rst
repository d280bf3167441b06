==============
Formal Proofs
==============

Two parts of the design are proved with SymbiYosys: the two-key reset machine,
in the kill controller that holds the scope states, and the arbiter's grant
stage with its session credit counters. Each proof is a harness in
``formal/<name>/`` that instantiates the RTL unchanged, constrains its inputs
with assumptions, keeps any history it needs in small registers of its own and
states every property as a clocked assertion of a single expression. The same
harness runs in the simulator under random stimulus, where every property is
checked as a concurrent assertion.

Running the proofs
==================

``formal/formal.mk`` holds the targets, and ``make ci`` runs ``make formal``. You can
also run one proof at a time:

================================ ==============================================
Target                           What it runs
================================ ==============================================
``make formal``                  Every target below
``make formal-kill``             Two-key reset proof, then its covers
``make formal-arb_grant``        Grant and credit proof, then its covers
``make formal-sim-kill``         The kill harness in simulation, 20,000 cycles
``make formal-sim-arb_grant``    The grant harness in simulation, 20,000 cycles
================================ ==============================================

Every task prints its engine, its depth, the result and its run time. A proof
target passes only when the engine returns PASS for both the base case and the
induction step, and a cover target only when every cover is reached. An
undecided result, a time-out or a tool error fails the target. Work folders and
logs are written to ``build/formal/``, and a failing proof leaves its trace
there as ``engine_0/trace*.vcd``. Set ``FORMAL_SIM_SEED`` to change the seed of
the simulation runs.

Results
=======

Both proofs are unbounded. k-induction closes at the depth given, so the
properties hold in every reachable state and not only within that many cycles.
The times were measured on a two-core machine.

================ ============================ ======== ========== ==============
Proof            Engine                       Depth    Result     Time
================ ============================ ======== ========== ==============
``kill``         k-induction, yices           3        Unbounded  120 s
``kill`` covers  BMC, yices                   12       112 of 112 358 s
``arb_grant``    k-induction, bitwuzla        2        Unbounded  9 to 11 s
``arb_grant``    BMC, bitwuzla                12       22 of 22   46 to 50 s
covers
================ ============================ ======== ========== ==============

Each simulation run takes under a second. The kill times are from one run
after the walk refusal was added, on a machine shared with other jobs.

The grant proof needs bitwuzla because yices had not closed the induction step
after 8 minutes. ABC's property-directed reachability engine gave no answer on
the reset proof within 9 minutes and was stopped after 2 minutes on the grant
proof, so it is not used.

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

A bounded check of the whole arbiter was also tried, with four active ports of
equal weight, orders only, and one credit returned per cycle. Stale words of
the lower-numbered ports, which carry tags up to 10 grants old, win ties for
several cycles, so the last port's wait grew by one cycle with every step of
depth up to 18. With three ports ahead and up to 10 stale grants each, a
bound would take well over 40 steps to reach, and a step already took about 20
seconds at depth 33, so the check is not part of ``make formal``.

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
================================== ============================================

No fault was found in the RTL.
