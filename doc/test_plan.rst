=========
Test Plan
=========

Puelo-PTR is verified mainly at ``pl_top``, by the top-level harness and its
transaction-level model (see *Top-Level Harness*). The arbiter, the pair
sequencer, the exposure and shared units, the self-match unit, the two lanes,
the ack-deadline wheels, the control and output units and the common blocks
also have testbenches of their own. This plan lists the
features, corner cases and error cases of the *Puelo-PTR Interface
Specification*, the test that exercises each one and the cover point that
shows it happened. Features that the model checks in every run, and that need
no cover point, are listed at the end with their tests. A test is named by its
make target. A cover point is named by its module and label.

Cover points
============

Each cover point is a labelled SVA ``cover property`` in a checker module
that is bound into the design, one or more modules for each area. The modules
observe only, so they change nothing in the design and are never synthesized.

========================= ===================== ==============================
Module                    Bound into            Observes
========================= ===================== ==============================
``pl_top_cover``          ``pl_top``            Response and egress ports,
                                                drop copy, echo, the trip
                                                requests of every cause and
                                                the walk signals between units
``pl_ingress_cover``      ``pl_arbiter``        Grant stage, cancel buckets,
                                                session credits and tags
``pl_lane_cover``         ``pl_lane_core``      Decision stage of each lane,
                                                walk reads, wheel reports and
                                                the slot forwarding matches
``pl_lane_pair_cover``    ``pl_lane``           The operations selected into
                                                both lanes, the queue heads
                                                left waiting and each wheel's
                                                report
``pl_lane_shared_cover``  ``pl_lane_shared``    Account forwarding from either
                                                lane and the rate buckets taken
                                                by both lanes
``pl_output_cover``       ``pl_echo_session``   Echo comparator outcomes
``pl_egress_cover``       ``pl_egress_session`` Dead writes, dead entries at
                                                the head and the KILLED queue
``pl_control_cover``      ``pl_kill``           Scope latches and the two-key
                                                reset machine
``pl_smp_cover``          ``pl_smp``            Self-match ladder changes,
                                                their forwarding from either
                                                lane, the bank crossbar, the
                                                check answers and the readback
``pl_ack_wheel_checker``  ``pl_ack_wheel``      Bucket laps: loads, bypasses,
                                                lap writes of links and ends
                                                and the walk's running lap
========================= ===================== ==============================

A Verilator build made with ``--coverage-user`` writes every labelled point
with its count into the coverage data of each run, and ``verilator_coverage``
merges and reads them. A point must be hit by at least one test of the suite.

Note that Verilator gives a cover property one count for all the instances of
its module and all the iterations of a generate loop. The points in
``pl_output_cover`` and ``pl_egress_cover`` therefore count over the four
sessions, and those in ``pl_lane_cover`` over both lanes. A point that must
be counted on its own (one per reject reason, trip cause or forwarding
distance) is written out with its own label, not in a loop.

Normal operation
================

=============================================== ============================= ==========================================
Feature                                         Test                          Cover point
=============================================== ============================= ==========================================
A new order passes every check and is sent      test-top-idle-latency         pl_lane_cover.cover_mode_live
Cancel-only session passes a cancel             test-top-session-modes        pl_lane_cover.cover_mode_cancel_only_cancel
Priority cancel granted ahead of the orders     test-top-random-1             pl_ingress_cover.cover_priority_cancel_granted
Unused priority token given back                test-top-random-1             pl_ingress_cover.cover_priority_token_refunded
Cancel granted at order class                   test-top-random-1             pl_ingress_cover.cover_cancel_at_order_class
Session out of credit                           test-top-backpressure         pl_ingress_cover.cover_session_credit_out
Idle finish tag clamped by the sweep            test-top-random-1             pl_ingress_cover.cover_finish_tag_clamped
Echo matches the in-flight head                 test-top-one-port             pl_output_cover.cover_echo_match
Echo of a message whose last beat leaves in     test-output-echo              pl_output_cover.cover_echo_match_with_push
the same cycle
Two-key reset returns a scope to cancel-only    test-top-kill                 pl_control_cover.cover_reset_done
Two-key reset with both keys in one cycle       test-top-dc-overfill          pl_control_cover.cover_reset_keys_same_cycle
Missed-deadline report waits in lane 0          test-lane-deadline-discard    pl_lane_pair_cover.cover_report_waits_lane_0
Missed-deadline report waits in lane 1          test-lane-deadline-discard    pl_lane_pair_cover.cover_report_waits_lane_1
=============================================== ============================= ==========================================

Reject reasons
==============

Every reject reason is counted in the first beat of a response as it leaves
a response port, so each point shows the reason reached at the top level.
The KILLED reject written by the egress mux, and the dead write into the FIFO
that causes one, have points of their own.

================ ============================= ========================================
Reason           Test                          Cover point in ``pl_top_cover``
================ ============================= ========================================
BAD_TYPE         test-top-reasons              cover_reject_bad_type
BAD_LENGTH       test-top-reasons              cover_reject_bad_length
SEQ_DUPLICATE    test-top-reasons              cover_reject_seq_duplicate
SEQ_GAP          test-top-idle-latency         cover_reject_seq_gap
BAD_RESERVED     test-top-reasons              cover_reject_bad_reserved
BAD_SESSION      test-top-reasons              cover_reject_bad_session
BAD_ACCOUNT      test-top-reasons              cover_reject_bad_account
BAD_SLOT         test-top-reasons              cover_reject_bad_slot
BAD_SYMBOL       test-top-reasons              cover_reject_bad_symbol
ZERO_QTY         test-top-reasons              cover_reject_zero_qty
KILLED           test-top-reasons              cover_reject_killed
SESSION_MODE     test-top-session-modes        cover_reject_session_mode
SLOT_OWNER       test-top-reasons              cover_reject_slot_owner
RESTRICTED       test-top-reasons              cover_reject_restricted
NO_PRICE         test-top-price-gap            cover_reject_no_price
COLLAR           test-top-reasons              cover_reject_collar
MAX_QTY          test-top-idle-latency         cover_reject_max_qty
MAX_NOTIONAL     test-top-reasons              cover_reject_max_notional
UNKNOWN_ORDER    test-top-reasons              cover_reject_unknown_order
NOT_OWNER        test-top-reasons              cover_reject_not_owner
ORDER_MISMATCH   test-top-reasons              cover_reject_order_mismatch
ORDER_STATE      test-top-reasons              cover_reject_order_state
BELOW_FILLED     test-top-reasons              cover_reject_below_filled
SLOT_LIMIT       test-top-reasons              cover_reject_slot_limit
ACCOUNT_LIMIT    test-top-reasons              cover_reject_account_limit
PORT_RATE        test-top-rate-edge            cover_reject_port_rate
ACCOUNT_RATE     test-top-rate-edge            cover_reject_account_rate
QUOTA            test-top-table-full           cover_reject_quota
TABLE_FULL       test-top-table-full           cover_reject_table_full
SELF_MATCH       test-top-smp-cross            cover_reject_self_match
SELF_MATCH_DEPTH test-top-smp-depth            cover_reject_self_match_depth
KILLED (egress)  test-top-kill-bound           cover_reject_killed_on_egress
Dead at write    test-top-kill-session         cover_egress_dead_at_write
================ ============================= ========================================

Memory protection
=================

The memory protection tests are described in the harness guide. The codec,
the slot ECC, the lane's entry and free-list ECC, the scrubbers and the
registers also have unit tests (``test-common-secded``, ``test-exposure-ecc``,
``test-exposure-random-ecc``, ``test-lane-ecc``, ``test-lane-flips``,
``test-lane-scrub``, ``test-pair-sequencer-scrub`` and its variants, and
``test-control-seed1``), and ``formal-secded`` proves the code at every width.

================================================= ===============================
Feature                                           Test
================================================= ===============================
Single flip in a slot word, read by a new order,  test-top-ecc-single
replace, fill, unwind, table read and scrub read
Single flip in an entry, read by a cancel,        test-top-ecc-single
replace, fill, unwind, report, walk read, table
read and scrub read
Single flip in a free-list word, popped           test-top-ecc-single
Corrected free entry not written back over a new  test-top-ecc-free-entry
allocation, and counted by a stale-token record
MEMORY_ERROR reject of new orders, replaces and   test-top-ecc-double
cancels, on a slot word, an entry and the free
list
Record discarded for its entry, applied beside    test-top-ecc-double
its slot word
Slot write and release refused, raw table read    test-top-ecc-double
Walk over an uncorrectable entry, repair and      test-top-ecc-walk
recovery of global
Unwind and record on an uncorrectable slot word   test-top-ecc-unwind
Counters at saturation, desk-written              test-top-ecc-saturate
Register reset values, types and holes            test-top-ecc-registers
Scrubbing off                                     test-top-ecc-scrub-off
Double error met by a missed-deadline report, a   test-top-ecc-double-unseen
scrub read and the unwind of a cancel
No write by a record that leaves the slot word    test-top-ecc-quiet-writes
as it was
Scrub pass within its bound under full load       test-top-ecc-scrub-pass-layout
Injection into live words and free-list words     test-top-ecc-random-1 to 3
under traffic
================================================= ===============================

The cover points of ``pl_lane_mem_cover`` count over both lanes, and those of
``pl_lane_scrub_cover`` are written out per lane.

=============================================== ==========================================
Event                                           Cover point
=============================================== ==========================================
New order, replace, cancel, drop-copy record,   ``cover_<kind>_corrected`` for kind new,
unwind, report, walk read, table command and    replace, cancel, record, unwind, report,
scrub read meeting a corrected word             walk, table, scrub
The same kinds meeting an uncorrectable word    ``cover_<kind>_uncorrectable``
A new order popping a corrected or              ``cover_free_list_corrected``,
uncorrectable free-list word                    ``cover_free_list_uncorrectable``
A corrected free entry left without write-back  ``cover_free_entry_not_written_back``
Injection into each table                       ``cover_inject_slot``, ``cover_inject_entry``,
                                                ``cover_inject_free_list``
An urgent scrub read taken in each lane         ``cover_scrub_urgent_lane0`` and ``_lane1``
A scrub read beside an operation of the other   ``cover_scrub_paired_lane0`` and ``_lane1``,
lane, and both lanes' scrub reads together      ``cover_scrub_both_lanes``
A completed scrub pass in each lane             ``cover_scrub_pass_lane0`` and ``_lane1``
=============================================== ==========================================

Trip causes, scopes and actions
===============================

A cause is counted when its unit presents the trip request to the kill
controller.

=================== ============================= ========================================
Cause               Test                          Cover point in ``pl_top_cover``
=================== ============================= ========================================
MANUAL_DESK         test-top-kill                 cover_cause_manual_desk
MANUAL_SAFETY       test-top-same-cycle           cover_cause_manual_safety
WDOG_PORT           test-top-kill-bound           cover_cause_wdog_port
WDOG_DESK           test-top-watchdogs            cover_cause_wdog_desk
WDOG_SAFETY         test-top-watchdogs            cover_cause_wdog_safety
WDOG_DROPCOPY       test-top-watchdogs            cover_cause_wdog_dropcopy
WDOG_ECHO           test-top-watchdogs            cover_cause_wdog_echo
WDOG_REFPRICE       test-top-watchdogs            cover_cause_wdog_refprice
ECHO_MISMATCH       test-top-echo-corrupt         cover_cause_echo_mismatch
ECHO_MISSING        test-top-echo-lost            cover_cause_echo_missing
ECHO_EXTRA          test-top-echo-extra           cover_cause_echo_extra
DC_UNKNOWN_TOKEN    test-top-dc-unknown-token     cover_cause_dc_unknown_token
DC_FIELD_MISMATCH   test-top-dc-mismatch          cover_cause_dc_field_mismatch
DC_OVERFILL         test-top-dc-overfill          cover_cause_dc_overfill
DC_ACK_DEADLINE     test-top-ack-deadline         cover_cause_dc_ack_deadline
=================== ============================= ========================================

Each watchdog is counted in the cycle its expiry pulse reaches the kill
controller. test-top-watchdogs lets every one of the 24 watchdogs expire.

=================== ============================= ========================================
Watchdog            Test                          Cover point in ``pl_top_cover``
=================== ============================= ========================================
0 to 15 (ports)     test-top-watchdogs            cover_watchdog_port_0 to
                                                  cover_watchdog_port_15
16 (desk)           test-top-watchdogs            cover_watchdog_desk
17 (safety)         test-top-watchdogs            cover_watchdog_safety
18 (drop copy)      test-top-watchdogs            cover_watchdog_dropcopy
19 to 22 (echo)     test-top-watchdogs            cover_watchdog_echo_0 to
                                                  cover_watchdog_echo_3
23 (price feed)     test-top-watchdogs            cover_watchdog_refprice
=================== ============================= ========================================

Each scope kind is tripped with each kill action, counted on the action
configured in the trip cycle.

=========== =================== ============================= ========================================
Scope       Action              Test                          Cover point in ``pl_top_cover``
=========== =================== ============================= ========================================
Port        Inhibit only        test-top-kill-port            cover_trip_port_inhibit
Port        Cancel-on-kill      test-top-isolation-walk       cover_trip_port_cancel_on_kill
Account     Inhibit only        test-top-dc-overfill          cover_trip_account_inhibit
Account     Cancel-on-kill      test-top-kill-walk            cover_trip_account_cancel_on_kill
Session     Inhibit only        test-top-kill-session         cover_trip_session_inhibit
Session     Cancel-on-kill      test-top-kill-session-walk    cover_trip_session_cancel_on_kill
Global      Inhibit only        test-top-kill-global          cover_trip_global_inhibit
Global      Cancel-on-kill      test-top-kill-global-walk     cover_trip_global_cancel_on_kill
=========== =================== ============================= ========================================

Session modes are counted at the lane decision of a strategy message on the
session.

=================== ============================= ========================================
Mode                Test                          Cover point in ``pl_lane_cover``
=================== ============================= ========================================
Live                test-top-idle-latency         cover_mode_live
Cancel-only, order  test-top-session-modes        cover_mode_cancel_only_order
Cancel-only, cancel test-top-session-modes        cover_mode_cancel_only_cancel
Inhibited           test-top-session-modes        cover_mode_inhibited
Mode 3              test-top-session-modes        cover_mode_three
=================== ============================= ========================================

Check lanes
===========

A pairing case is counted in the select cycle of its two operations, in
either lane order. A blocked pair is counted when one lane takes an operation,
the other lane stays empty, and an admission queue head of the other lane
waits for the rule named. An unwind is taken ahead of every strategy message,
so a head counted beside an unwind was tried against it. Each of these points
is in ``pl_lane_pair_cover``.

================================================ ============================== ==============================
Pairing case or blocking rule                    Test                           Cover point
================================================ ============================== ==============================
Two new orders or replaces                       test-top-lane-random-1         cover_pair_order_order
A new order or replace and a cancel              test-top-lane-random-1         cover_pair_order_cancel
Two cancels                                      test-top-lane-random-1         cover_pair_cancel_cancel
A strategy message and an unwind                 test-lane-random               cover_pair_message_unwind
A drop-copy record and a cancel                  test-top-lane-dc-cancel        cover_pair_record_cancel
A drop-copy record and a walk read               test-top-lane-kill-walk        cover_pair_record_walk
A drop-copy record and a missed-deadline report  test-lane-deadline-discard     cover_pair_record_report
A walk read and a missed-deadline report         test-top-lane-walk-report      cover_pair_walk_report
A missed-deadline report and a strategy message  test-lane-deadline-discard     cover_pair_report_message
A missed-deadline report and an unwind           test-lane-deadline-discard     cover_pair_report_unwind
Reports of both wheels                           test-top-lane-report-exact     cover_pair_report_report
Head kept out by the port rule                   test-top-lane-random-1         cover_block_port
Head kept out by the session rule of an unwind   test-lane-random               cover_block_session
Head kept out by the port rule of an unwind      test-top-lane-unwind-block     cover_block_unwind_port
Head kept out by the account rule of an unwind   test-top-lane-unwind-block     cover_block_unwind_account
Head kept out by the bank rule of an unwind      test-top-lane-unwind-block     cover_block_unwind_ladder_bank
Head kept out by the account rule                test-top-lane-account-pair     cover_block_account
Head kept out by the ladder bank rule            test-top-lane-smp-distance     cover_block_ladder_bank
New order or replace kept out by a record        test-top-lane-dc-cancel        cover_block_record_order
Message kept out by a walk read                  test-top-lane-random-1         cover_block_walk_message
Message kept out by a table command              test-lane-random               cover_block_table_alone
================================================ ============================== ==============================

The shared unit counts account forwarding by the distance in cycles from the
commit of one lane to the decision of an operation in the other lane, and the
rate buckets when one lane takes a token from a bucket that the other lane took
from in the cycle before. Each of these points is in ``pl_lane_shared_cover``.

================================================ ============================== =====================================
Case                                             Test                           Cover point
================================================ ============================== =====================================
Account from lane 0 into lane 1, 1 to 4 apart    test-exposure-lanes            cover_account_lane_0_to_1_distance_1
                                                                                to cover_account_lane_0_to_1_distance_4
Account from lane 1 into lane 0, 1 to 4 apart    test-exposure-lanes            cover_account_lane_1_to_0_distance_1
                                                                                to cover_account_lane_1_to_0_distance_4
Port bucket taken in lane 0, then in lane 1      test-exposure-random-paired    cover_port_bucket_lane_0_to_1
Port bucket taken in lane 1, then in lane 0      test-exposure-random-paired    cover_port_bucket_lane_1_to_0
Account bucket taken in lane 0, then in lane 1   test-exposure-lanes            cover_account_bucket_lane_0_to_1
Account bucket taken in lane 1, then in lane 0   test-exposure-lanes            cover_account_bucket_lane_1_to_0
Both lanes take bucket tokens in one cycle       test-exposure-lanes            cover_bucket_both_lanes
================================================ ============================== =====================================

The port handle counts are kept per lane inside each lane's order table, so
no operation of one lane forwards a handle count to the other, and they have
no cross-lane point. Ladder forwarding across lanes is listed under
`Self-match prevention`_.

Around the lanes, each point but ``cover_lane_one_only`` counts a cycle in
which both lanes drive the same unit.

================================================ ============================== =====================================
Case                                             Test                           Cover point
================================================ ============================== =====================================
Two egress writes in one cycle                   test-top-lane-random-1         pl_top_cover.cover_lane_two_egress_writes
Two lane responses in one cycle                  test-top-lane-random-1         pl_top_cover.cover_lane_two_responses
Two session credits returned in one cycle        test-top-lane-random-1         pl_top_cover.cover_lane_two_credit_returns
Two wheel reports taken in one cycle             test-top-lane-report-exact     pl_top_cover.cover_lane_two_reports_taken
A cycle with one operation only                  test-top-lane-random-1         pl_top_cover.cover_lane_one_only
A paired cycle                                   test-top-lane-random-1         pl_top_cover.cover_lane_paired
Trip causes from both lanes in one cycle         test-top-lane-two-trips        pl_top_cover.cover_lane_two_trips
Both lane trips applied by the kill controller   test-top-lane-two-trips        pl_control_cover.cover_trip_both_lanes
Both lane trips of one scope in one cycle        test-top-lane-two-trips-scope  pl_control_cover.cover_trip_both_lanes_one_scope
================================================ ============================== =====================================

Bucket laps
-----------

Each lap point is counted in the write stage of the link or load it names, or
in the cycle of the end's lap write. The wheel's checker holds them beside
its lap assertions.

================================================ ============================== ==============================
Case                                             Test                           Cover point
================================================ ============================== ==============================
A load that bypasses a bucket of a later lap     test-wheel-laps                cover_wheel_lap_bypass
A load that finds its bucket empty               test-wheel-laps                cover_wheel_lap_load_empty
A link that sets the lap of an empty bucket      test-wheel-laps                cover_wheel_lap_link_set
A link that lowers the lap of a bucket           test-wheel-laps                cover_wheel_lap_link_lower
A link into the loaded bucket that lowers the    test-wheel-laps                cover_wheel_lap_link_loaded
running lap
A link into the loaded bucket in the end's cycle test-wheel-laps                cover_wheel_lap_link_end
A passed step that lowers the running lap        test-wheel-laps                cover_wheel_lap_step_lower
An end that writes a later lap                   test-wheel-laps                cover_wheel_lap_end_write
================================================ ============================== ==============================

Corner cases
============

=============================================== ============================= ==========================================
Corner case                                     Test                          Cover point
=============================================== ============================= ==========================================
A fill arriving before its echo                 test-top-random-2             pl_top_cover.cover_fill_before_echo
A replace below the filled quantity             test-top-reasons              pl_lane_cover.cover_replace_below_filled
Finish-tag wraparound under traffic             test-top-fairness             pl_ingress_cover.cover_finish_tag_wrap
Virtual-time wraparound under traffic           test-top-fairness             pl_ingress_cover.cover_virtual_time_wrap
A reset key and a new trip in the same cycle    test-top-same-cycle           pl_control_cover.cover_reset_key_meets_trip
A full order table during a mass cancel         test-top-table-full-walk      pl_lane_cover.cover_walk_read_table_full
Gate cancel written while the table is full     test-top-table-full-walk      pl_lane_cover.cover_walk_cancel_table_full
TABLE_FULL reject while the walk runs           test-top-table-full-walk      pl_lane_cover.cover_table_full_during_walk
Slot forwarding, 1 operation apart              test-top-pairs                pl_lane_cover.cover_forward_slot_distance_1
Slot forwarding, 2 operations apart             test-top-random-1             pl_lane_cover.cover_forward_slot_distance_2
Slot forwarding, 3 operations apart             test-top-random-1             pl_lane_cover.cover_forward_slot_distance_3
Slot forwarding, 4 operations apart             test-top-random-1             pl_lane_cover.cover_forward_slot_distance_4
Account forwarding in one lane, 1 apart         test-exposure-lanes           pl_lane_shared_cover.cover_account_same_lane_distance_1
Account forwarding in one lane, 2 apart         test-exposure-lanes           pl_lane_shared_cover.cover_account_same_lane_distance_2
Account forwarding in one lane, 3 apart         test-exposure-lanes           pl_lane_shared_cover.cover_account_same_lane_distance_3
Account forwarding in one lane, 4 apart         test-exposure-lanes           pl_lane_shared_cover.cover_account_same_lane_distance_4
A cancel wins over an order in one cycle        test-top-random-1             pl_ingress_cover.cover_cancel_beats_order
A cancel waits with its bucket empty            test-top-random-1             pl_ingress_cover.cover_cancel_bucket_empty
A stale word skipped for a later one            test-top-random-1             pl_ingress_cover.cover_grant_stale_skipped
A grant dropped as stale, no other word left    test-top-random-1             pl_ingress_cover.cover_grant_stale_dropped
A gate cancel and a grant take credits          test-top-kill-walk            pl_ingress_cover.cover_gate_cancel_with_grant
in one cycle
Walk finds a session without credit             test-top-kill-walk-stall      pl_top_cover.cover_walk_gate_credit_refused
Walk leaves an order for its next pass          test-top-kill-walk-stall      pl_top_cover.cover_walk_order_left_for_credit
Walk ends after a session ran out of credit     test-top-kill-walk-stall      pl_top_cover.cover_walk_end_after_credit_stall
A closed-scope write queued dead                test-output-egress            pl_egress_cover.cover_dead_at_write
A dead write into the last free FIFO entry      test-output-egress-storm      pl_egress_cover.cover_dead_at_write_full
A dead entry at the head holds a start          test-output-egress-storm      pl_egress_cover.cover_dead_head_holds_start
A dead head waits only for its unwind           test-output-egress-storm      pl_egress_cover.cover_dead_head_waits_unwind
KILLED queue full with rejects still owed       test-output-egress-storm      pl_egress_cover.cover_killed_queue_full
A scope joins a running walk                    test-top-table-full-walk      pl_control_cover.cover_walk_joined
TRIP writes from both ports in one cycle        test-top-same-cycle           pl_control_cover.cover_trip_both_ports
TRIP and ARM of one scope in one cycle          test-top-same-cycle           pl_control_cover.cover_trip_meets_arm
Several scopes tripped in one cycle             test-top-same-cycle           pl_control_cover.cover_trip_several_scopes
A tripped scope tripped again                   test-top-kill-bound           pl_control_cover.cover_trip_tripped_scope
A cancel-only scope tripped                     test-top-same-cycle           pl_control_cover.cover_trip_cancel_only_scope
Missed-deadline report found answered           test-lane-deadline-discard    pl_lane_cover.cover_deadline_report_discarded
Answered report meets its handle taken again    test-lane-deadline-reuse      pl_lane_cover.cover_deadline_report_reused
Echo ageing turned on with a head 20 cycles     test-top-echo-timeout-enable  pl_output_cover.cover_echo_match
old, and its echo in time
Echo ageing turned on with a head 20 cycles     test-top-echo-timeout-lost    pl_output_cover.cover_echo_missing_by_age
old, and its echo lost
Echo ageing turned off 4 and 5 cycles before    test-top-echo-timeout-off     pl_output_cover.cover_echo_missing_by_age
the head's timeout, and on with the head past
it
Cancel bucket depth lowered below its tokens    test-top-cancel-depth-lower   pl_ingress_cover.cover_cancel_bucket_empty
Port and account rate depths lowered below      test-top-rate-depth-lower     pl_top_cover.cover_reject_port_rate
their tokens
Second cancel over an expired strategy cancel   test-lane-cancels             pl_lane_cover.cover_cancel_over_expired_cancel
Gate cancel over an expired strategy cancel     test-lane-cancels             pl_lane_cover.cover_gate_over_expired_cancel
Gate cancel over two expired strategy cancels   test-lane-cancels             pl_lane_cover.cover_gate_over_two_expired
Strategy cancel over an expired gate cancel     test-lane-cancels             pl_lane_cover.cover_cancel_over_expired_gate
Third cancel admitted after a gate cancel       test-lane-cancels             pl_lane_cover.cover_cancel_third_after_gate
Cancel refused at two without a gate cancel     test-lane-cancels             pl_lane_cover.cover_cancel_refused_two_without_gate
Cancel refused at three, all expired            test-lane-cancels             pl_lane_cover.cover_cancel_refused_three
An answer lowers two cancels to one             test-lane-cancels             pl_lane_cover.cover_cancel_answer_two_to_one
An answer lowers three cancels to two           test-lane-cancels             pl_lane_cover.cover_cancel_answer_three_to_two
The newest of two cancels unwound               test-lane-cancels             pl_lane_cover.cover_cancel_unwind_from_two
The newest of three cancels unwound             test-lane-cancels             pl_lane_cover.cover_cancel_unwind_from_three
A cancel unwound after its answer               test-lane-cancels             pl_lane_cover.cover_cancel_unwind_at_zero
Walk passes over its own expired gate cancel    test-lane-cancels             pl_lane_cover.cover_walk_refused_by_gate
Release command with two cancels outstanding    test-lane-cancels             pl_lane_cover.cover_release_two_cancels
Order repair refused for an unreachable entry   test-lane-cancels             pl_lane_cover.cover_repair_refused
=============================================== ============================= ==========================================

The slot forwarding distance counts operations of one lane between an
operation that commits a change to a slot and a later operation on the same
slot. The account distance counts cycles between an operation that commits a
change to an account and a later operation of either lane on the same
account. At 5 or more the later operation reads the table after the write.

Self-match prevention
=====================

=============================================== ============================= ==========================================
Feature                                         Test                          Cover point
=============================================== ============================= ==========================================
Ladder change reaching an operation 1 apart     test-smp-random               pl_smp_cover.cover_forward_distance_1
Ladder change reaching an operation 2 apart     test-smp-random               pl_smp_cover.cover_forward_distance_2
Ladder change reaching an operation 3 apart     test-smp-random               pl_smp_cover.cover_forward_distance_3
Ladder change reaching an operation 4 apart     test-smp-random               pl_smp_cover.cover_forward_distance_4
Ladder change reaching an operation 5 apart     test-smp-random               pl_smp_cover.cover_forward_distance_5
Ladder change reaching an operation 6 apart     test-smp-random               pl_smp_cover.cover_forward_distance_6
Ladder change of the other lane, 1 apart        test-smp-directed             pl_smp_cover.cover_cross_lane_distance_1
Ladder change of the other lane, 2 apart        test-smp-directed             pl_smp_cover.cover_cross_lane_distance_2
Ladder change of the other lane, 3 apart        test-smp-directed             pl_smp_cover.cover_cross_lane_distance_3
Ladder change of the other lane, 4 apart        test-smp-directed             pl_smp_cover.cover_cross_lane_distance_4
Ladder change of the other lane, 5 apart        test-smp-directed             pl_smp_cover.cover_cross_lane_distance_5
Ladder change of the other lane, 6 apart        test-smp-directed             pl_smp_cover.cover_cross_lane_distance_6
Both lanes read ladder banks in one cycle       test-smp-directed             pl_smp_cover.cover_two_reads
Both lanes write ladder banks in one cycle      test-smp-directed             pl_smp_cover.cover_two_writes
Check with an insert committed one ahead        test-smp-directed             pl_smp_cover.cover_ahead_insert
Check with a removal committed one ahead        test-smp-directed             pl_smp_cover.cover_ahead_removal
Insert of the other lane committed one ahead    test-smp-directed             pl_smp_cover.cover_ahead_other_lane_insert
Removal of the other lane committed one ahead   test-smp-directed             pl_smp_cover.cover_ahead_other_lane_removal
A side with every level taken                   test-top-smp-depth            pl_smp_cover.cover_side_full
Insert taking a new level                       test-top-smp-cross            pl_smp_cover.cover_insert_new_level
Insert onto an existing level                   test-top-smp-cross            pl_smp_cover.cover_insert_existing_level
Removal closing one level                       test-top-smp-cross            pl_smp_cover.cover_removal_closes_one
Removal of both prices of an order, closing     test-top-smp-finish           pl_smp_cover.cover_removal_closes_two
two levels
SELF_MATCH answer                               test-top-smp-cross            pl_smp_cover.cover_self_match
SELF_MATCH_DEPTH answer                         test-top-smp-depth            pl_smp_cover.cover_self_match_depth
Table 3 readback of the counts                  test-top-smp-cross            pl_smp_cover.cover_readback_counts
=============================================== ============================= ==========================================

The distance counts cycles from an operation that commits a ladder change to
a later operation on the same symbol, in the same lane or in the other. At 1
the check of the later operation
selects the case that the change leaves, at 2 the change is forwarded into
the decision stage and at 3 it is taken from the last ladder written. From 4
on, the later operation reads the change from the RAM. A removal closes two
levels only with two or more levels, so the point is unreachable at
``SMP_LEVELS`` = 1.

The unit cannot tell a table read from other operations. The readback point
therefore counts an operation in the commit stage that changes no ladder and
views the counts of a side that holds a level. It is hit by a table 3 read of
a symbol with a tracked price. Another operation that changes nothing can
also hit it if the lane drives the view inputs from its payload.

Self-match removals are counted at the lane decision of the operation that
removes a tracked price, when it commits. A participation change is counted
at an order decision whose participation bit differs from the one sampled at
the previous order decision of the same account.

============================================= ============================= ==============================================
Removal or change                             Test                          Cover point in ``pl_lane_cover``
============================================= ============================= ==============================================
EXCH_REJECT removes the price                 test-top-smp-cross            cover_smp_remove_exch_reject
A FILL that finishes removes the price        test-top-smp-finish           cover_smp_remove_fill_finished
A FILL to the larger quantity with a replace  test-top-smp-fill-replace     cover_smp_remove_fill_replace_pending
pending removes both prices
CANCELLED removes the price                   test-top-smp-cross            cover_smp_remove_cancelled
REPLACED removes the old price                test-top-smp-replace          cover_smp_remove_replaced_old
REPLACED at full fill removes both prices     test-top-smp-finish           cover_smp_remove_replaced_both
REPLACE_REJECT removes the new price          test-top-smp-replace          cover_smp_remove_replace_reject_new
REPLACE_REJECT that finishes removes both     test-top-smp-finish           cover_smp_remove_replace_reject_both
A new order unwound removes its price         test-top-smp-kill             cover_smp_remove_unwind_new
A replace unwound removes the new price       test-top-smp-kill             cover_smp_remove_unwind_replace
A replace unwound that finishes removes both  test-top-smp-finish           cover_smp_remove_unwind_replace_both
Participation changes between two decisions   test-top-smp-participation    cover_smp_participation_change
============================================= ============================= ==============================================

Error cases
===========

=============================================== ============================= ==========================================
Error                                           Test                          Cover point
=============================================== ============================= ==========================================
Echo matches only the next entry                test-top-echo-lost            pl_output_cover.cover_echo_missing_by_next
Echo head older than the timeout                test-top-echo-aged            pl_output_cover.cover_echo_missing_by_age
Echo matches neither entry                      test-top-echo-corrupt         pl_output_cover.cover_echo_mismatch
Echo with the in-flight FIFO empty              test-top-echo-extra           pl_output_cover.cover_echo_extra
Echo dropped while draining after a trip        test-top-echo-duplicate       pl_output_cover.cover_echo_dropped_while_draining
In-flight FIFO emptied after the drain          test-top-echo-lost            pl_output_cover.cover_echo_flush
Starts held at 62 messages in flight            test-top-echo-aged            pl_output_cover.cover_echo_inflight_full
Missed ack deadline trips the account           test-top-ack-deadline         pl_lane_cover.cover_deadline_report_trips
Replace whose slot and token lie in different   test-top-lane-replace-cross   pl_top_cover.cover_reject_order_mismatch
lanes
No handle free in the lane of the slot          test-top-lane-quota-fill      pl_top_cover.cover_reject_table_full
Port at its quota in the lane of the slot       test-top-lane-quota-fill      pl_top_cover.cover_reject_quota
Reset refused while the cause holds             test-top-watchdogs            pl_control_cover.cover_reset_refused_cause
Reset refused for a scope that is not tripped   test-top-same-cycle           pl_control_cover.cover_reset_refused_not_tripped
Reset key with a wrong nonce                    test-top-same-cycle           pl_control_cover.cover_reset_key_wrong_nonce
Event ring queue full, newest records lost      test-top-ring-overflow        pl_control_cover.cover_ring_overflow
=============================================== ============================= ==========================================

The cover points of the three rows on lanes count their reason whatever
lanes the operation involved, so they show the reason reached but not the lane
case. test-top-lane-replace-cross and test-top-lane-quota-fill check the lane
case of each outcome themselves.

The remaining rows of the specification's error table are shown by the
reject reasons and trip causes above: malformed strategy messages by the
framer reasons, closed scopes and modes by KILLED and SESSION_MODE, risk
checks by the lane reasons, drop-copy anomalies and missed deadlines by the
DC causes, missing heartbeats by the WDOG causes, and a full order table by
TABLE_FULL. Register access errors, table command errors and malformed
drop-copy and price records have no cover point. The model checks them in
test-top-registers, test-top-random-1 and test-top-price-gap.

Checked by the model
====================

These features are checked by the model or the testbench in the tests named,
and have no cover point of their own.

=============================================== ==========================================
Feature                                         Test
=============================================== ==========================================
Idle latency target                             test-top-idle-latency
Isolation target                                test-top-isolation
Fairness target                                 test-top-fairness, test-arbiter-fairness
Kill bound                                      test-top-kill-bound
Kill bound with messages queued at egress       test-top-kill-queued-account,
                                                test-top-kill-queued-port,
                                                test-top-kill-queued-session
Kill bound with messages queued at egress,      test-top-kill-queued-account-mismatch,
tripped by a drop-copy anomaly                  test-top-kill-queued-account-overfill
Kill bound with messages queued at egress,      test-top-kill-queued-account-deadline
tripped by a missed ack deadline
Start held behind 7 dead entries in the session test-output-egress-hold
served last, with the unwind queue full, first
beat at the bound of 32 cycles
Starts and gate cancels held while a drop-copy  test-top-dead-head-record
record stalls on the handle of the unwind at
the head of the unwind queue
Hardware inhibit outputs                        test-top-kill-session, test-top-kill-walk,
                                                test-control-kill-seed1
Event ring records and RING_COUNT               test-top-kill, test-top-same-cycle
Register access rules and ERROR_ADDR            test-top-registers
Tenant windows                                  test-top-registers
Table commands, their errors and the release    test-top-registers, test-top-ack-deadline
command
A gate cancel over a lost strategy cancel, both test-top-cancel-over-walk
answered 40 cycles apart, nothing tripped and
the handle freed once
A cancel re-sent over an expired one, answered  test-top-cancel-over-resent
CANCELLED then CANCEL_REJECT
Both of two cancels rejected, the order live    test-top-cancel-two-rejects
with no cancel and cancelled again
A third strategy cancel refused ORDER_STATE     test-top-cancel-third
with two outstanding and no gate cancel, the
newer running or expired, and admitted over an
expired gate cancel, then a fourth refused
No gate cancel over the walk's own expired      test-top-cancel-walk-own
gate cancel, while a later walk cancels others
Release with two cancels outstanding, refused   test-top-cancel-release
until the newer expires, and order repairs
refused for unreachable encodings
A second cancel killed on egress unwound from   test-top-cancel-unwind-second
2 with cancel_expired set, then the walk's gate
cancel over the first
The newer of two cancels answered first, and    test-top-cancel-answer-order
the older one's deadline reported again
Two strategy cancels lost, then a gate cancel   test-top-cancel-lost-twice
in the third place, and all three answered
A strategy cancel and a gate cancel lost, a     test-top-cancel-gate-lost
third from the strategy after a reset to
cancel-only, a fourth refused, and no second
gate cancel from a later walk
A queued cancel answered before it is sent,     test-top-cancel-unwind-zero
then killed on egress, its unwind changing
nothing, and the handle freed once
Every unreachable order entry encoding refused  test-top-cancel-repair-refused
by a repair with the entry unchanged, and
reachable ones taken
A new order on a handle released with cancels   test-top-cancel-new-order-clear
outstanding reads every other field 0
Statistics counters                             test-top-reasons, test-top-watchdogs
Reference prices and feed gaps                  test-top-price-gap
Drop-copy record timing                         test-top-dc-timing
Fills while a replace is pending                test-top-fill-during-replace
MAX_NOTIONAL at the limit, one above and one    test-top-notional-edges
below, with products across every byte, half
and word of the operands up to (2^32 - 1)^2,
and its rank among the reasons around it
Tokens from before a reset                      test-top-reset-stale-token, test-top-dc-epoch
Reset in mid-traffic and the first cycle after  test-top-reset
Exposure unit boundary and forwarding           test-exposure-directed, test-exposure-random
Arbiter boundary and finish tag lead range      test-arbiter-directed, test-arbiter-random
Ack-deadline timers longer than the wheel span  test-wheel-long
Starts due at or before the walk position       test-wheel-behind
Bucket laps: a link into the loaded bucket,     test-wheel-laps
laps set after reset and after a stop, a
bucket of due and later timers, links beside a
load and an end, ACK_TIMEOUT 0xFFFF_FFFF
Every report offer and start issue of the wheel test-wheel-small, test-wheel-full,
at its exact cycle, against the cycle model     test-wheel-long, test-wheel-behind,
                                                test-wheel-laps
Self-match ladders empty after reset, under     test-smp-directed, test-smp-full-size,
traffic too, and the length of the sweep        test-smp-random, test-smp-random-4state
A self-match side filled to SMP_LEVELS levels,  test-smp-directed,
and a further price rejected on that side only  test-smp-directed-levels3,
                                                test-smp-directed-levels2
Quotes moved away by replace leave no level     test-smp-directed,
behind                                          test-smp-directed-levels3,
                                                test-smp-directed-levels2
Ladder readback past the last level, exact in   test-smp-directed-levels3-4state
four states
Self-match levels closing up after the removal  test-smp-directed,
of one level, or of both prices of one order    test-smp-directed-levels3,
                                                test-smp-directed-levels2
Self-match inserts at the most and least        test-smp-directed,
aggressive ends and at every place between      test-smp-directed-levels3,
                                                test-smp-directed-levels2
Self-match check, depth and readback with a     test-smp-directed, test-smp-random,
same-symbol change 1 to 8 lane slots ahead      test-smp-random-levels3,
                                                test-smp-random-levels2,
                                                test-smp-random-levels1
Self-match prices 0 and 2^32 - 1, and their     test-smp-directed
order across bit 31
Self-match operations of accounts that do not   test-smp-directed
participate, and replaces at the tracked price
Self-match ladder counts up to HANDLE_DEPTH     test-smp-counts
Self-match ladder readback of prices and counts test-smp-directed, test-smp-random
Self-match at an equal price, both directions   test-top-smp-cross
An account crossing its own order               test-top-smp-cross
Cancels unchecked, prices kept until answered   test-top-smp-cross
Non-participating account unchecked, untracked  test-top-smp-nonparticipant
Crossing replace rejected, order kept tracked   test-top-smp-replace
Replace at the tracked price adds nothing       test-top-smp-replace, test-top-smp-table-full
Both prices removed when an order finishes      test-top-smp-finish, test-top-smp-kill
Ladder forwarding at distances 1 to 6           test-top-smp-distance
SELF_MATCH_DEPTH on the full side only          test-top-smp-depth
SELF_MATCH ranked ahead of SELF_MATCH_DEPTH     test-top-smp-depth
TABLE_FULL ranked ahead of SELF_MATCH           test-top-smp-table-full
Participation written in the select cycle       test-top-smp-participation
Ladder count of a level with every handle       test-top-smp-table-full
Kill flush and walk over tracked orders         test-top-smp-kill
Ladders empty after reset in mid-traffic        test-top-smp-reset
Self-match reject counters                      test-top-smp-cross, test-top-smp-depth
Same-price replace of an order admitted before  test-top-smp-same-price-join
its account joined keeps the price tracked
Price of an account that stopped participating  test-top-smp-leave
crossed until its order is finished
Ladder removals that take the symbol from an    test-top-smp-entry-symbol
entry written 4 or 5 cycles earlier, in all
four banks, clean and with a corrected flip in
the entry's symbol or another field
Both orders of every paired cycle give the same Every top-level test
result
Throughput targets on the 100GbE session model  test-top-throughput-orders,
                                                test-top-throughput-cancels,
                                                test-top-throughput-cancels-dc
The same with every account participating       test-top-throughput-orders-smp,
                                                test-top-throughput-cancels-smp,
                                                test-top-throughput-cancels-dc-smp
Paired operations at the layout sizes, with     test-top-throughput-layout
handles recycled by drop-copy records
Throughput with ack timeouts above the wheel    test-top-throughput-orders-ack,
span, from one span to 16, for each mix         test-top-throughput-cancels-ack
                                                and the tests named
                                                test-top-throughput-*-ack-*
The same after the wheel is turned off and on   test-top-throughput-orders-off-on,
                                                test-top-throughput-cancels-off-on,
                                                test-top-throughput-cancels-dc-off-on
Due and not yet due timers in one bucket, and   test-top-deadline-laps
a long timeout rewritten short with timers      test-top-deadline-rewrite
linked, each report in its exact cycle
One account on slots of both lanes, in one      test-top-lane-account-pair
cycle and back to back
One port in both lanes back to back             test-top-lane-port-pair
A drop-copy record beside a cancel              test-top-lane-dc-cancel
An unwind beside a new order                    test-top-lane-unwind-new
Unwinds that keep heads of the other lane out   test-top-lane-unwind-block
by the port, account and bank rules
A lane filled to its quota sum while the other  test-top-lane-quota-fill
has room
Port 0 flooding one slot in the isolation run   test-top-isolation-one-slot
PORT_QUOTA lowered below a port's count         test-top-lane-quota-lowered
A freed handle and its port count back from     test-top-lane-free-gap
the fourth decision after the free
Reset with uneven allocation, then a            test-top-reset-uneven-lanes
cancel-on-kill trip and stale table reads
Same-symbol self-match operations across lanes  test-top-lane-smp-distance
at distances 1 to 6
Participation written at select                 test-top-lane-smp-select
Kill flush and walk over both lanes             test-top-lane-kill-walk
Reset in mid-traffic, then an order in the      test-top-lane-reset-first
first cycle that ports accept
Missed-deadline reports placed at their cycle   test-top-lane-report-exact
beside walk reads and table reads
Lane and paired-cycle counters                  test-top-lane-counters
Frequent cross-lane conflicts on accounts,      test-top-lane-random-1,
ports, sessions and symbols                     test-top-lane-random-2,
                                                test-top-lane-random-3
Pairing rule, source priority and wait bounds   test-pair-sequencer-random,
of the pair sequencer                           test-pair-sequencer-conflict,
                                                test-pair-sequencer-tables,
                                                test-pair-sequencer-walk,
                                                test-pair-sequencer-4state,
                                                formal-pair_sequencer
Account notional and rate buckets with two      test-exposure-lanes,
requests a cycle                                test-exposure-random-paired,
                                                test-exposure-random-paired-tight
Self-match ladders with both lanes issuing      test-smp-random-paired
every allowed pair
Two wheels, each with its own lane's handles    test-wheel-pair
Two lanes behind the wrapper, per-lane free     test-lane-random, test-lane-full,
lists, quotas, TABLE_FULL and handle gap        test-lane-gap-cases,
                                                test-lane-gap-flood
=============================================== ==========================================

Every test that builds ``pl_lane`` with the lane checkers (the lane tests and
the top-level tests) also runs ``pl_lane_pair_checker``.
At the commit stage it fails when the two operations of a cycle changed a
common slot, handle, account, port, session, egress FIFO, response FIFO or
ladder bank, judged from what each operation actually changed.

The same tests also run ``pl_static_check_checker``. The static check starts
its notional multiply in stage 1 and ends it in stage 2, and the checker keeps
the stage 2 price and quantity of every operation. In stage 3 it fails when a
16x16 partial or the summed notional differs from the product of those values,
compared with case equality so that unknown operands must give the same unknown
result.

The self-match unit testbench drives the unit as the two lanes do, with one
operation or a bubble a cycle in each lane, and its model applies every
operation in order to a multiset of tracked prices per symbol and side. It
predicts the SELF_MATCH and SELF_MATCH_DEPTH outputs of every operation in the
decision stage and the table 3 words of every operation in the commit stage. A checked
operation that the model rejects never commits, and the others commit at
random, as if a different reason rejected them. Removals come from the
tracked prices of the testbench's own orders, following the flag table of the
specification.

The self-match forwarding distance counts cycles between an operation of
either lane that commits a ladder change and a later operation on the same
symbol. test-smp-random and its reduced variants print, for each distance from
1 to 8, how many changes lay ahead of an operation, how many of those decided
a check and how many showed in the operation's readback, in all and for
changes of the other lane. The model finds this by taking the change back for
a moment. A test fails unless each distance from 1 to 6 has a check and a
readback that depended on the change, and also a check and a readback that
depended on a change of the other lane.
test-smp-directed builds the same cases one by one at each distance, with
bubbles, reads or other symbols between.

Status
======

The rows of the check lanes, the shared unit and the cross-lane self-match
points were read from the coverage data of single runs of the tests named, on
builds of the tree with the two lanes. ``cover_pair_walk_report`` was first hit
by test-top-lane-walk-report (7 times) and
``pl_control_cover.cover_trip_both_lanes_one_scope`` by
test-top-lane-two-trips-scope (once), each written for its case and checking it
itself. test-top-lane-unwind-block was written the same way for the three rows
of a head kept out by an unwind, and hits the port, account and bank points 3,
4 and 4 times. test-lane-random and test-lane-deadline-discard also hit the port
and account points, and test-top-lane-unwind-new hits the account point once.
``make coverage`` gives the count of every point over the whole suite.

The self-match rows that name a top-level test, and the corner-case rows of
echo ageing and lowered bucket depths, name the directed test that drives
each case, and the test checks the outcome itself. They have not yet
been read from coverage data, so a cover point in them may still be hit first
by another test.

The other rows that name a top-level test or test-output-echo were read from
the coverage data of every top-level test in ``dv/top/test.mk``, run on a
build of the harness with ``--coverage-user``, and of test-output-echo built
the same way. The self-match rows that name a test-smp test were read from the
coverage data of the self-match unit tests, whose testbench binds the unit's
checker and cover modules as the lane does. The row of
``cover_deadline_report_discarded`` was read from test-lane-deadline-discard,
in which the lane testbench stands in for the wheel. It reports the timer of
every request or cancel that a drop-copy record has just answered, from the
record's decision until the lane's unlink withdraws the report. The lane must
neither trip nor set an expired bit for a report it takes, and the testbench
reads the entry back while the handle still holds its order. The test fails
unless some report is taken. The row of ``cover_deadline_report_reused`` was
read from test-lane-deadline-reuse. There the testbench answers a new order
with an exchange reject while the free list is empty, offers the report of its
request from 1 cycle before to 2 cycles after the record's decision, and keeps
new orders coming, so that the freed handle is taken again 4 cycles after the
record's decision and before the report's. The test fails on any trip, and
unless every report is decided after that new order, one of them is selected
in the unlink's cycle, and the new order's entry reads back with its request
pending and not expired. The rows that name test-lane-cancels were read from
its coverage data. There the testbench also stands in for the kill controller,
offers missed-deadline reports and walk reads of chosen handles, grants every
gate credit, and reads the entry back after each step of a case. Each case
fails on a trip other than its own missed deadlines. Its repair case writes
each refused encoding in turn, expects the error bit for each, and then reads
the entry back unchanged. At the top level no test aims an answer at the few
cycles between the wheel's report and its lane slot.

test-top-echo-extra sends its extra echo only once the session's statistics
show as many echoes matched as messages sent, with no echo trip, so nothing is
in flight. The test fails unless the event ring holds exactly one trip record
for the session, with cause ECHO_EXTRA and the CRC of the extra echo as its
detail. This check reads the ring itself and does not depend on the model.

A timer that the walk finds not yet due is left in its bucket, and the
wheel's ports do not show the walk passing over it, so it has no cover point.
test-wheel-long checks its outcome instead. On the full wheel (1,024 buckets of 256 cycles) it starts timers of
about 300,000 and 600,000 cycles, which the walk passes once or twice before
they fall due, and several timers due in one bucket over three turns of the
wheel together with short timers due in the first. Every unanswered timer
must be reported exactly once, never before its due time and within the
testbench's bound on lateness, counted from the timers, answers and reports it
saw. Every answered timer must
never be reported. These are timers answered after one or two passes, and 80
timers of the shared bucket's second turn answered 4 cycles apart, from 40
cycles before the first turn's due time until after its walk. A further 48
timers of another bucket are started again 8 cycles apart while the walk
passes that bucket, and each must be reported once, in the window of its new
due time.
