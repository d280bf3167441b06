======
Timing
======

The gate runs on one clock, ``clk``, at 533 MHz (1876 ps), and is timed at the ASAP7
slow corner (SS, 0.63 V, 100 C) with RVT standard cells. Tables over 4,096 bits are
built from the platform's RAM macros. The clock is never relaxed to meet a path, and a
failing path is fixed in the RTL.

Constraints
-----------

``syn/pl_top.sdc`` constrains the full design and ``syn/pl_unit.sdc`` any single unit.
Both are in picoseconds and femtofarads, the units of the ASAP7 libraries.

=======================  ============  ====================================================
Setting                  Value         Reason
=======================  ============  ====================================================
Clock period             1876 ps       533 MHz
Setup uncertainty        60 ps         25 ps of period jitter and 35 ps of skew before the
                                       clock tree exists
Hold uncertainty         15 ps         Skew only, because jitter is common to both edges
Clock transition         20 ps         Ideal clock before the clock tree
Input delay, max / min   375 / 20 ps   About a fifth of the period for the neighbouring
                                       block's register and wire
Output delay, max / min  375 / -10 ps  The same budget out, and 10 ps of receiver hold
Input drive              BUFx2         Typical on-chip driver
Output load              4 fF          A few gates and a short wire
=======================  ============  ====================================================

Every port but ``clk`` has both delays. A neighbouring block on the same clock tree
launches and captures at the tree's insertion delay, not at the clock port. Once the
layout has a clock tree, the port delays are therefore counted from the clock's arrival
at a register of the block, at each corner. At the top this is the last register of the
reset synchronizer (``u_reset_sync.stage2_q``), and in a unit the first register by
name. The constraints stop with an error if that register is missing. Before the tree
exists the arrival is the ideal edge, so synthesis and placement see the budgets of the
table unchanged. Two exceptions apply:

* At the top, ``rst_n`` is a false path. It is asynchronous to ``clk`` and reaches only
  the clear pins of the reset synchronizer, which resolves its release.
* Synthesis does not time the asynchronous reset pins. The synchronized reset is then
  one unbuffered net to every register, so only data pins are timed. The layout buffers
  the net and times its recovery and removal. The synthesis script selects this by
  setting ``pl_before_placement`` before it reads the constraints.

In a unit, ``rst_n`` comes from the synchronizer's register and is timed like any other
input. The unit budget is conservative for registered outputs of the neighbouring unit
and about right for the few combinational ones.

RAM macros
----------

With the macro ``PL_RAM_MACROS`` defined, as synthesis defines it, every RAM wrapper
over 4,096 bits is built from ASAP7 macros. Simulation leaves the macro undefined and
uses the behavioural arrays. ``make test-macros-ram`` (and its four-state variant) runs
both wrappers on the macro models in ``dv/macros/`` against a reference model.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Macro
     - Tiling
     - Tables at full size
   * - ``pl_ram_1r1w``
     - ``fakeregfile_128x64`` (``fakeregfile_64x64`` under 65 entries)
     - Banks of 128 rows, columns of 64 bits
     - Order entries, free list, slot table, symbol table
   * - ``pl_ram_1rw``
     - ``fakeram7_256x32``
     - Banks of 256 rows, columns of 32 bits
     - Event ring

The two-port wrapper holds each write for one cycle in a register before it reaches
the macros, and a read of that address takes the held data instead. The macros
therefore never see a read and a write of the same row in one cycle, which they do not
define. The one-cycle read latency and the old data on a read during a write are kept.
Both wrappers hold their last read data in a register, because macro outputs are
unknown after a cycle without a read.

One-port ``fakeram7`` macros are not used for two-port tables. A read and a write can
fall in the same bank in any cycle, so banking alone cannot serve them, and a second
clock for double pumping does not exist. Narrow tables (the 14-bit free list) take one
entry per 64-bit macro word. Packing several entries into a word with the write mask
would need the macro to define a read of a word whose other entry is being written.

Running synthesis
-----------------

``make synth`` synthesizes ``pl_top`` under ``syn/pl_top.sdc``, and
``make synth-unit UNIT=<module>`` one module under ``syn/pl_unit.sdc``. Results go to
``build/syn/<module>/``. There, ``summary.txt`` gives the figures of the table below, and
``commit.txt`` gives the commit that the run read and whether the RTL, constraints or
synthesis files differed from it. ``make -j2 synth-units`` synthesizes every unit of the
table. ``make synth-table`` then prints the table from the summaries of ``pl_top`` and
those units and writes it into the Results section of this document. It fails on a
missing summary, figure or commit record, and on a clock period other than 1876 ps, so
the table is only written for a complete set of runs. The tools used are listed in
``tools/README.rst``.

The worst slack is taken from the synthesis tool's estimate of the layout, which
counts wires, the clock tree and buffers at the ports. The tool trades spare time for
area, so a path that meets the clock shows a slack near zero whatever its margin. The
unrepaired slack times the netlist as built, with ideal clocks and wires by fan-out. It
is pessimistic on nets of wide fan-out, which the layout buffers, and is given so that
you can see which paths depend on that repair.

Results
-------

The block between the two marker comments below is written by ``make synth-table`` and
is not edited by hand. The ``pl_top`` row comes from ``make synth`` and the other rows
from ``make synth-unit UNIT=<unit>``, all at full table sizes. After a change to the RTL,
you rerun the units it touches and ``make synth``, then ``make synth-table``, which
replaces the rows and states the commit of each. Slacks are setup slacks at 1876 ps in
picoseconds, and cells include registers and macros. The ends of the worst path are
named by register, or by port where the path starts or ends at one.

.. begin generated synthesis table

.. This block is written by make synth-table from the synthesis summaries.

The rows of ``pl_top`` and ``pl_lane`` were measured on commit ``8eda088e0a35``. The
rows of ``pl_arb_sorter``, ``pl_arb_merger``, ``pl_arb_grant``, ``pl_arbiter``,
``pl_framer``, ``pl_lane_decision``, ``pl_exposure``, ``pl_order_table``,
``pl_symbol_table``, ``pl_ack_wheel``, ``pl_egress``, ``pl_response``, ``pl_echo``,
``pl_kill``, ``pl_regfile``, ``pl_watchdog`` and ``pl_stats`` were measured on commit
``943c20e96c2c``.

================  =====  ==========  =====  ============================================================================================================================  =======  =========
Unit              Slack  Unrepaired  Depth  Worst path                                                                                                                    Cells    Registers
================  =====  ==========  =====  ============================================================================================================================  =======  =========
pl_top            13.4   -320.4      31     u_lane.u_order_match.qty_before_s3_q[0] to u_lane.u_exposure.dq_s4_q[31]                                                      574,334  130,171
pl_arb_sorter     0.4    -189.6      32     g_stage[3].u_stage.stage_words_q[70] to g_stage[4].u_stage.stage_words_q[99]                                                  14,443   2,640
pl_arb_merger     17.9   -232.3      24     merge_words_in[69] to g_stage[0].u_stage.stage_words_q[625]                                                                   7,469    1,885
pl_arb_grant      14.2   57.8        19     merge_grant_words[37] to grant_bucket_refund[11]                                                                              3,736    120
pl_arbiter        0.4    -112.1      32     u_grant.grant_q[118] to u_request.word_q[286]                                                                                 83,003   14,763
pl_framer         22.3   37.1        30     u_skid.main_data_q[32] to msg_q[183]                                                                                          5,540    1,555
pl_lane_decision  1.4    11.0        21     lane_op_s6[193] to decide_consume_s6                                                                                          273      0
pl_exposure       42.1   -376.4      41     after_product_s5_q[0] to account_alone_s6_q[63]                                                                               45,073   8,112
pl_order_table    27.3   -214.4      13     u_entry_ram.g_macros.u_banked.read_bank_q[6] to ord_lane_entry_s1[74]                                                         21,330   1,160
pl_symbol_table   158.8  82.9        8      u_price_ram.g_macros.u_banked.read_pending_q to sym_lane_price_s2[5]                                                          17,143   4,455
pl_lane           37.9   -334.1      29     u_order_match.qty_after_s3_q[1] to u_exposure.after_partial_s4_q[95]                                                          132,203  22,365
pl_ack_wheel      16.0   -532.7      24     u_engine.walk_tick_q[0] to u_engine.u_prev_ram.g_bank[2].u_ram.g_macros.u_banked.g_bank[2].g_column[0].g_deep.u_macro/ren_in  31,012   3,739
pl_egress         1.6    -153.8      15     g_session[3].u_session.read_index_q[1] to g_session[3].u_session.u_killed_queue.storage_q[1][27]                              51,634   13,101
pl_response       46.5   -100.6      17     egr_rsp[112] to g_port[2].u_port.u_queue.storage_q[7][73]                                                                     61,754   15,664
pl_echo           28.4   -118.6      30     cycle_q[0] to age_limit_q[32]                                                                                                 69,557   17,387
pl_kill           7.9    -124.0      14     echo_trip_s1[170] to kill_lane_walk_valid                                                                                     17,210   4,326
pl_regfile        7.1    -27.3       25     u_desk.ar_held_q to data_r2_q[8]                                                                                              47,814   11,922
pl_watchdog       304.9  188.3       32     g_timer[21].count_q[0] to g_timer[21].count_q[31]                                                                             5,027    816
pl_stats          323.3  271.9       25     counter_q[2240] to counter_q[2271]                                                                                            10,021   2,868
================  =====  ==========  =====  ============================================================================================================================  =======  =========

The ``pl_top`` run has 130,171 registers and 567,588 um2 of cells and macros.

.. end generated synthesis table

No run has a negative slack by the layout estimate. The full design meets the clock
with 13.4 ps on commit ``8eda088e0a35`` (42.1 ps on ``943c20e96c2c``, whose RTL differs
only in the lane sequencer). Four units are met by less than 5 ps:

================  ===========  ==============================================  ==========================================================  =====
Unit              Slack (ps)   Start                                           End                                                         Depth
================  ===========  ==============================================  ==========================================================  =====
pl_arb_sorter     0.4          ``g_stage[3].u_stage.stage_words_q[70]``        ``g_stage[4].u_stage.stage_words_q[99]``                    32
pl_arbiter        0.4          ``u_grant.grant_q[118]``                        ``u_request.word_q[286]``                                   32
pl_lane_decision  1.4          ``lane_op_s6[193]`` (port)                      ``decide_consume_s6`` (port)                                21
pl_egress         1.6          ``g_session[3].u_session.read_index_q[1]``      ``g_session[3].u_session.u_killed_queue.storage_q[1][27]``  15
================  ===========  ==============================================  ==========================================================  =====

For each of the four, the synthesis tool guessed that a build for speed would leave 569
to 1,024 ps of the period unused, so the small slack is the area trade described above
and not a path at its limit. The sorter's path is the two compare levels of one sort
stage. The arbiter's runs from a landed grant through the finish-tag add into the
port's request word. The decision unit has no registers, so its path runs from input
to output and carries the unit budget of 375 ps at both ends.

The worst path of the full design by the layout estimate runs from the order
quantity of the match stage into the exposure unit's quantity register. On commit
``943c20e96c2c`` it ran from a port's rate register to that port's rate bucket level,
so the last few picoseconds move between unrelated paths from one run to the next. The
worst unrepaired path (-320.4 ps) is a compare of the arbiter's sort stage, whose result
drives the exchange select of 64 bits through one unbuffered net, which the layout
buffers. The wheel's own run has its worst unrepaired path (-532.7 ps) from a
start queue's read pointer to the forward register of the bucket head RAM. The
full design holds 1,736 ``fakeregfile_128x64`` and 4 ``fakeram7_256x32`` macros. The
read address of the order-entry macros, which fans out to 512 of them, is the path to
watch in a layout at full size.

Self-match prevention
~~~~~~~~~~~~~~~~~~~~~

The generated table above predates self-match prevention. The runs below were made on
commit ``1e9443a``, whose RTL is this tree's, and are not yet in the table, because
``make synth-table`` needs a run of every unit of the table from one tree.

==================================  =====  ==========  =======  =========  ======================================================
Make target                         Slack  Unrepaired  Cells    Registers  Worst path
==================================  =====  ==========  =======  =========  ======================================================
``make synth``                      89.7   -346.4      614,251  135,740    egress session 3 output data to echo session 3 count
``make synth-unit UNIT=pl_smp``     50.3   -94.2       32,110   4,362      committed update to the sell RAM's write data
``make synth-unit UNIT=pl_lane``    66.5   -301.2      165,656  26,814     exposure request to the long headroom base
==================================  =====  ==========  =======  =========  ======================================================

The self-match unit holds 384 ``fakeregfile_128x64`` macros at full size, 192 for each
side, and its unrepaired paths are fan-out nets of 41 to 62 loads out of the update
logic. The check sits at the end of the lane's decision, after TABLE_FULL, and is made
from registers in parallel compares. The lane's worst path in its own run is still
the exposure unit's, as in release 1.0.

The exposure unit offsets both the limit and its cap by the position in parallel, and
the cap compare only selects between the two sums. No compare or mux therefore lies
ahead of the headroom adder. An earlier form, with the compare ahead of the adder,
missed the clock by 8.3 ps in the lane.

Layout
------

``make pnr`` lays out the full design with the OpenROAD flow from the synthesized
netlist, under ``syn/config.mk`` and ``syn/pl_top.sdc``, and checks the result with
``syn/check_layout.py``. A layout passes with every net routed, no router DRC violation,
a GDS file and a netlist, and no negative setup or hold slack at the slow (WC) and the
fast (BC) corner. The check reads the router's metrics and violation report and a
report that ``syn/signoff_report.tcl`` writes at the end of the flow, with the worst
setup and hold slack of each corner and the count of unrouted nets. It fails on a
missing report or section and on a line it does not recognise. The layout is a release
step and does not run in CI. ``NUM_CORES`` sets its cores.

The full design is far over 40,000 cells, so it is laid out at the reduced table sizes
of ``PNR_PARAMS`` in ``syn/asap7.mk``: ``SLOT_DEPTH=64``, ``SYMBOL_DEPTH=256`` and
``HANDLE_DEPTH=64``. These are the smallest sizes at which the top-level harness can
still configure its 64 slots and symbols 100 to 163, so the gate-level test runs on the
netlist that is laid out. Tables over 4,096 bits keep their macros at these sizes (48 in
all: the wheel's head table, the order entries, the slot table, the two symbol tables,
the event ring and the two self-match ladder tables, 12 macros each). ``PNR_TOP=<module>`` lays out a single module under
``syn/pl_unit.sdc`` instead, but most units have more ports (the configuration bus alone
is about 10,000 bits) than a die of their size can place.

The ``fakeregfile`` macros place all their M4 pins on one edge, 144 nm apart, and one
M5 track lies over that column. With the stock settings the router took each pin up to
M5 in place, which put the M5 wires of neighbouring pins end to end on that track, and
the M4 enclosure of the via reached the ends of the macro's own supply rails. A hook
before global routing (``syn/macro_pin_edge.tcl``, set as ``PRE_GLOBAL_ROUTE_TCL``)
therefore places an M5 routing blockage 240 nm either side of the pin edge of every
``fakeregfile`` macro, as the macro is turned. The pins then leave on M4 into the halo
before they turn. Blocking the free M4 strip behind the pins and barring vias inside
M4 pins instead made the result worse (1,896 violations).

Each macro kind was laid out in a wrapper of 512 words of 64 bits:

.. list-table::
   :header-rows: 1

   * - Make target
     - Macros
     - Router DRC
     - Setup / hold slack (ps)
   * - ``make pnr PNR_TOP=pl_ram_1rw SYN_PARAMS="WIDTH=64 DEPTH=512"``
     - 4 ``fakeram7_256x32``
     - 0
     - 830.9 / 23.9 (before the blockage, which does not touch this macro)
   * - ``make pnr PNR_TOP=pl_ram_1r1w SYN_PARAMS="WIDTH=64 DEPTH=512"``
     - 4 ``fakeregfile_128x64``
     - 293 without the blockage, 0 with it
     - 822.2 / 18.7

The hold repair after the clock tree and after global routing aims 15 ps beyond the
check (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``). A margin is needed because the
detailed router's parasitics differ from the global estimate. Without it, the write data
pin of a ``fakeregfile_64x64`` macro in the slot table met hold at global routing and
missed it by 6.44 ps at BC once routed.

The layout of the full design at these sizes was run with ``make pnr NUM_CORES=6`` on
commit ``2f0833c`` (RTL, constraints and layout settings as in this tree) of a shared
machine, in 29 minutes (5 minutes of synthesis and 24 of layout), with a peak of 8.2 GB
in detailed routing. It passes the check:

==========================================  ===========================================
Figure                                      Value
==========================================  ===========================================
Router DRC violations                       0
Signal nets / unrouted nets                 648,338 / 0
Cells in the synthesized netlist / macros   570,112 / 48 (44 ``fakeregfile``,
                                            4 ``fakeram7``)
Core area (um2)                             253,644
Clock buffers                               3,570
Hold buffers inserted                       3,104 after the clock tree, 4,365 after
                                            global routing
Setup worst slack, WC / BC (ps)             98.4 / 788.6
Hold worst slack, WC / BC (ps)              16.5 / 11.9
==========================================  ===========================================

The slacks are from the report that ``syn/signoff_report.tcl`` writes at the end of the
flow, the buffer counts from the flow's logs, and the cell count from the synthesis at
the layout sizes. A first run on commit ``9d11a1c``, before the bank select of the
two-port RAM wrapper was rewritten, passed as well, with setup 137.4 / 825.1 ps and hold
45.3 / 13.1 ps at WC / BC, in 22 minutes of layout with ``NUM_CORES=4``. Release 1.0
(commit ``8eda088``, without self-match prevention) passed with setup 125.4 ps and hold
19.6 ps at WC. Before the port delays were counted from the clock at a register, a run
with the port delays taken from the ideal clock edge found 29,329 endpoints that missed
hold by up to 423 ps after the clock tree and inserted 57,833 hold buffers there.

Equivalence
-----------

``make equiv`` runs after ``make pnr``. It writes a reference of the RTL at the same
table sizes and proves both the synthesized netlist and the routed netlist equal to it.
After ``make pnr-netlist`` alone, ``make equiv EQUIV_KINDS=synth`` proves the
synthesized netlist.
Registers are matched freely, macros are compared at their pins, and tap, fill and
decap cells are ignored. The checker climbs the inner stages that the synthesis writes,
from the reference through each stage to the netlist, so that every step is a small
proof. Only a proof passes, and a run that ends without an answer fails. The settings
are listed in ``tools/README.rst``.

The proof is one-way: every power-up state of the netlist must behave as some power-up
state of the RTL, and from then on the outputs and the macro pins must agree on every
cycle. Where the reference holds an x, the netlist must agree whatever value the x
takes, so an unknown of the RTL that reaches an output, a register or a macro pin fails
the proof. No indexed read of the RTL can pass the end of its array, at full size or at
the layout sizes, and the target fails before any proof when the reference warns of
one. Two things are not proved:

* The checker does not look for pulses on clocks and clears, because with registers
  matched freely it gives the reset synchronizer no partner and stops. Instead,
  ``syn/check_controls.py`` checks each netlist first: every clock pin must be driven
  from ``clk``, and every clear and preset pin from the synchronizer (from ``rst_n``
  for the synchronizer itself) or a tie cell, through buffers and inverters alone. A
  latch or an unconnected pin also fails.
* Macros are compared at their pins, so their contents are taken from their Liberty
  models.

In the run below, ``make equiv`` listed one source of x in the reference at the layout
sizes, and none from an indexed read. It is the unused default that the reference
writes into the enable logic of three registers loaded by an ``if``/``else if`` chain
(``sweep_q`` and ``dirty_q`` of the wheel's engine and the prefetch buffer of the
order table). The register keeps its value whenever that default is selected, so the x
never reaches it.

The table gives the run of ``make equiv EQUIV_THREADS=4`` on the layout of commit
``2f0833c``, whose RTL is this tree's, at ``SLOT_DEPTH=64 SYMBOL_DEPTH=256
HANDLE_DEPTH=64``, on a shared machine of 8 cores that a clean-clone CI run kept busy
during the first proof. The whole target took 18 minutes, and the report of each proof
says that the stage hints served. The earlier runs are given for comparison: the
synthesized netlist of commit ``75a24d8`` (the RTL of release 1.0 with the rewritten
wrapper and the package definitions of self-match prevention) was
proved with every x free and two threads, and the runs of release 1.0 (commit
``8eda088e0a35``) treated x as don't care.

==============================  =========  =========  ==========  ===========
Netlist                         Cells      Registers  Proof time  Result
==============================  =========  =========  ==========  ===========
Synthesized, ``2f0833c``        570,112    139,240    451 s       Equivalent
Routed, ``2f0833c``             640,366    139,240    510 s       Equivalent
Synthesized, ``75a24d8``        549,869    133,717    1,691 s     Equivalent
Synthesized, ``8eda088e0a35``   544,020    133,685    468 s       Equivalent
Routed, ``8eda088e0a35``        611,424    133,683    507 s       Equivalent
==============================  =========  =========  ==========  ===========

The cells of the routed netlist count its standard cells without fill and tap cells,
and both netlists of ``2f0833c`` hold 48 macros, which the proof compares at their pins.
The reference names one source of x, the unused default described above, and the
netlists must match whatever it holds. The control check took about a minute for each
netlist.

The reference check was tried on a copy of the tree that held the earlier two-port
wrapper, synthesized as ``pl_ram_1r1w`` with ``WIDTH=128 DEPTH=64``, where the wrapper
has a single bank. ``make equiv`` stopped on the warning of its bank select before the
proof. The proof alone passed on that netlist, because the select register holds 0
after the first read, and a power-up state with 0 serves. A small module whose
register loads an x that reaches its output passed with x as don't care and ended
without an answer with x free, which fails the target.

With the pulse rule on, the climb ends at the reset synchronizer and the checker falls
back to a search that gave no answer on the synthesized netlist in 90 minutes.

A faulty netlist does not pass, but the checker may end without an answer rather than
with a difference. A copy of the synthesized ``pl_echo`` netlist with one AND gate
changed to an OR gate ran for 888 s and stopped without an answer, naming 65 register
inputs that differ, so ``make equiv`` fails on it. A copy of the routed ``pl_top``
netlist with the NAND gate before one egress data register changed to a NOR gate
stopped without an answer at its 3,600 s budget, which fails as well. The control check
failed on three
copies of a small netlist, with a clock pin and a clear pin fed through an AND gate and
a clear pin fed from a data register.

Gate-level simulation
---------------------

Two targets run the synthesized netlist of ``make pnr-netlist`` (the one that is laid
out) with the platform's RVT cell models and the macro models of ``dv/macros``:

* ``make gls-top`` builds the top-level C++ harness on the netlist and runs
  ``--scenario=idle-latency``. The scenario goes through the harness's whole
  configuration, so a register that the harness comes to write there is exercised on
  the netlist once the netlist (``make pnr-netlist``) and the harness are rebuilt from
  the same tree. ``GLS_SCENARIO`` picks another scenario.
* ``make gls-reset`` runs ``dv/gls/pl_gls_reset_tb.sv`` without timing checks. Every
  register starts unknown, reset is held for 16 cycles with every valid input low, and
  the test fails if any tready, tvalid, session inhibit or AXI4-Lite ready or valid
  output is unknown on any of the 2,000 cycles after release, or if the ingress ports
  never become ready.

The runs below were made on commit ``1e9443a``, with the netlist that ``make pnr``
synthesized at the sizes of ``PNR_PARAMS`` (570,112 cells and 139,240 registers), the
one that was laid out. Each ``make gls-top`` run set ``GLS_SCENARIO`` to the scenario
and ``+verilator+rand+reset+2`` with a seed, so the netlist started from random
register values. Only these scenarios configure slots and symbols within the layout
sizes. They ran on a shared machine with other jobs, so take the times as a guide.

=============================================================  ======  ========
``GLS_SCENARIO`` of ``make gls-top``, or the target            Result  Time (s)
=============================================================  ======  ========
``--scenario=idle-latency +verilator+rand+reset+2``            Pass    96
``--scenario=one-port +verilator+rand+reset+2``                Pass    30
``--scenario=idle-latency --smp +verilator+rand+reset+2``      Pass    26
``make gls-reset``                                             Pass    13
=============================================================  ======  ========

The first time includes the build of the harness on the netlist. The other two
scenarios ran the harness that this build left. ``idle-latency`` took 26 cycles from
the first ingress beat to the first egress beat and to the response of a lane reject,
and 7 cycles to the response of a framer reject, the same as the RTL harness. With
``--smp`` it also tracked a price and rejected a crossing sell SELF_MATCH in 26
cycles. ``one-port`` sent an order, a replace and a cancel with their
acknowledgements, read back the slots and account notionals after each, and had the
cancel of a freed order rejected. After reset the ingress ports were ready 260 cycles
after release. On the netlist of release 1.0 (``8eda088``), ``idle-latency`` and
``one-port`` passed from zeroed registers. A copy of the reset testbench that never
asserts reset failed on the netlist of commit ``943c20e96c2c``, with control outputs
unknown on all 2,000 cycles and the ingress ports never ready.

At these sizes the slot and handle tables have 64 entries, so their two-port wrappers
hold a single bank of macros. Such a wrapper takes the macro data without a bank
select, and a wrapper whose bank count is not a power of two reads zeros from the
slots past its last bank, so no read of the bank data passes its end. ``make
pnr-netlist`` on this tree gave no warning of an indexed read past the end.

Known issues
------------

* The layout was measured at the reduced table sizes only (see Layout).
* The equivalence proof leaves pulses on clocks and clears to a structural check (see
  Equivalence).
* The routed netlist of this tree has not been proved equal to its RTL (see
  Equivalence).
* Narrow two-port tables (the free list) use a quarter of each macro word.
* The ``fakeregfile`` macros route clean only with the M5 blockage at their pin edge.
  A routable macro view would make the hook unnecessary.
* At full size the unrepaired paths of the timer wheel (-532.7 ps in its own run), of
  the exposure unit's partial products (-376.4 ps in its own run, -334.1 ps in the lane)
  and of an arbiter sort stage (-320.4 ps, the full design's worst) meet the clock only
  by the layout estimate, which a layout at full size would have to confirm (see
  Results).
