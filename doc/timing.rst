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
Setup uncertainty        60 / 40 ps    Before the clock tree, 25 ps of period jitter and
                                       35 ps of skew. After it, the jitter and 15 ps of
                                       on-chip variation
Hold uncertainty         35 / 15 ps    Before the clock tree, the skew alone, because
                                       jitter is common to both edges. After it, the
                                       on-chip variation alone
Clock transition         20 ps         Ideal clock before the clock tree
Input delay, max / min   375 / 20 ps   About a fifth of the period for the neighbouring
                                       block's register and wire
Output delay, max / min  375 / -10 ps  The same budget out, and 10 ps of receiver hold
Input drive              BUFx2         Typical on-chip driver
Output load              4 fF          A few gates and a short wire
=======================  ============  ====================================================

The constraint files hold the figures for the ideal clock, which synthesis and
placement use, and in which 35 ps stands for the skew that the tree will add. Once the
tree is built, the layout times the propagated clock, which carries the computed skew,
so ``syn/clock_tree_uncertainty.tcl`` replaces the figures before clock tree synthesis
and its repairs. Setup then keeps the 25 ps of jitter, and both checks keep 15 ps for
on-chip variation, which the corner libraries do not model. That is about 3 percent of
the tree's insertion delay at the slow corner, and it is counted once, not on top of
the computed skew.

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

Every row was measured on commit ``4e6f03e781c3``.

=================  =====  ==========  =====  ========================================================================================================================================================  =======  =========
Unit               Slack  Unrepaired  Depth  Worst path                                                                                                                                                Cells    Registers
=================  =====  ==========  =====  ========================================================================================================================================================  =======  =========
pl_top             68.2   -539.5      32     u_lane.g_lane[0].u_core.u_order_match.qty_after_s3_q[0] to u_lane.u_shared.g_lane[0].after_partial_s4_q[31]                                               758,942  161,961
pl_arb_sorter      0.4    -189.6      32     g_stage[3].u_stage.stage_words_q[70] to g_stage[4].u_stage.stage_words_q[99]                                                                              14,443   2,640
pl_arb_merger      17.9   -232.3      24     merge_words_in[69] to g_stage[0].u_stage.stage_words_q[625]                                                                                               7,469    1,885
pl_arb_grant       14.2   57.8        19     merge_grant_words[37] to grant_bucket_refund[11]                                                                                                          3,736    120
pl_arbiter         6.1    -96.9       30     u_grant.grant_q[87] to u_request.word_q[154]                                                                                                              83,088   14,763
pl_framer          22.3   37.1        30     u_skid.main_data_q[32] to msg_q[183]                                                                                                                      5,540    1,555
pl_lane_decision   0.7    30.4        20     lane_op_s6[193] to decide_consume_s6                                                                                                                      290      0
pl_exposure        -6.0   -267.4      34     lane_exp_held_qty_before_s3[0] to dq_s4_q[31]                                                                                                             22,334   3,355
pl_order_table     28.4   -83.8       25     u_entry_ram.u_ram.g_macros.u_banked.g_select.read_bank_q[5] to ord_lane_status_s1[9]                                                                      15,969   1,327
pl_symbol_table    61.9   84.8        13     lane_sym_symbol_s1[1] to price_valid_s2_q                                                                                                                 4,277    195
pl_smp             40.0   -561.9      26     update_s7_q[62] to buy_s6_q[74]                                                                                                                           70,316   13,459
pl_pair_sequencer  7.7    60.2        22     wheel_seq_handle[0] to seq_lane_op_s0[252]                                                                                                                5,637    156
pl_lane_shared     44.5   -190.7      41     g_lane[1].before_partial_s4_q[16] to before_product_s5_q[115]                                                                                             52,529   7,502
pl_lane_core       22.4   -318.7      33     u_exposure.request_s4_q[128] to u_exposure.long_base_s5_q[31]                                                                                             71,137   11,815
pl_lane            8.7    -620.2      32     g_lane[1].u_core.u_exposure.dq_s4_q[0] to g_lane[1].u_core.u_exposure.delta_s5_q[33]                                                                      301,582  50,086
pl_ack_wheel       6.2    -905.1      29     u_engine.u_prev_ram.g_bank[0].u_ram.g_macros.u_banked.g_select.read_bank_q[1] to u_engine.u_prev_ram.g_bank[3].u_ram.g_macros.u_banked.pending_data_q[2]  32,062   3,844
pl_egress          8.8    -14.8       19     g_session[1].u_session.read_index_q[1] to g_session[1].u_session.dead_q[4]                                                                                44,742   11,049
pl_response        22.1   -63.3       15     egr_rsp[228] to egr_rsp_ready[1]                                                                                                                          62,164   15,664
pl_echo            65.5   -44.2       30     cycle_q[0] to age_limit_q[31]                                                                                                                             69,811   17,393
pl_kill            0.8    -165.6      16     lane_trip_s1[33] to kill_lane_walk_valid                                                                                                                  20,097   5,174
pl_regfile         20.4   -154.3      25     u_desk.ar_held_q to data_r2_q[15]                                                                                                                         50,618   12,514
pl_watchdog        306.6  215.3       32     g_timer[13].count_q[0] to g_timer[13].count_q[31]                                                                                                         5,027    816
pl_stats           0.9    147.4       19     reg_stats_addr[12] to rdata_q[31]                                                                                                                         14,255   4,055
=================  =====  ==========  =====  ========================================================================================================================================================  =======  =========

The ``pl_top`` run has 161,961 registers and 724,333 um2 of cells and macros.

.. end generated synthesis table

Every row was measured on one commit, so the table is the timing of this tree. Only
the exposure unit's own run misses the clock (by 6.0 ps, below), and the full design
meets it with 68.2 ps. Four runs meet it by less than 1 ps. That is the area trade
described above, and each of them carries a port budget or a single short stage. The
sorter's path is the two compare levels of one sort stage, the lane decision unit has
no registers and its path runs from port to port, the kill controller's runs from the
lane trip input to the walk request output, and the statistics path runs from the read
address into the read data register.

Stage 1 of each lane core holds the entry RAM's read data, the entry decoder and the
forwarding of entries that the operations in stages 7 and 8 write, and it ends at the
stage 2 entry register. The architecture marked this path as the one to watch, because
the entry's symbol selects the self-match ladder word. The self-match unit reads the
ladders in stage 4 and only registers the symbol before that, so the lane core sends
it from its stage 2 registers (``lane_smp_symbol_s2``, from the entry register or the
operation register). The decoder therefore drives no port of the lane core and no
register of another unit, and no lane stage was added for it. The slot decoder sits
ahead of the stage 4 forwarding mux. The exposure unit's stage 4 change of the fill
was moved to stage 3 to make room for the status muxes.

The static checks form the notional (price times quantity) over two stages. Stage 1
makes eight 16 x 8 products of the price halves and the quantity bytes, and stage 2
joins each pair into one of the four 16 x 16 partial products, which stage 3 sums. A
whole 16 x 16 product in one stage, taken from the stage 2 price and quantity bits at a
fan-out of about 28, missed the clock in the lane core's own run. The collar band is
still one 16 x 16 product in stage 3 (``band_s3_q`` to ``band_partial_s4_q``), which
meets the clock in every run.

The exposure unit's own run misses the clock by 6.0 ps on the held-quantity subtract
that forms ``dq`` from two input ports. It carries the unit's input budget of 375 ps. In
the lane core and the full design both operands come from registers of the order match
stage, and the lane core's run and the full design meet the clock.

The worst unrepaired path of the full design is the ladder bank net described below.
In the wheel's own run it is the issue bucket address, which reaches the bucket head
and bucket lap RAMs and their forwarding compares (20 loads, about 92 fF) through one
unbuffered gate, and arrives after 2.7 ns at the lap RAM's forward register. The layout
buffers that net. The head and lap RAMs keep their 1,024 words at the layout sizes, so
the layout below carries this net at its full load.

The full design holds 2,208 ``fakeregfile_128x64`` and 4 ``fakeram7_256x32`` macros.
Each lane has 256 macros of order entries, 128 of slots, 64 of free list, 64 of symbol
table and 400 in its ack-deadline wheel, and the self-match ladders hold 384. The
protected words (slot word 256 bits, entry 227, free-list word 29, check bits included)
fit the same macros as their data alone. The read address of a lane's order entries,
which fans out to its 256 macros, is the path to watch in a layout at full size.

Self-match ladder banks
~~~~~~~~~~~~~~~~~~~~~~~

Each side of the ladders is split into four bank RAMs of 1,024 words of 376 bits, and
each bank RAM is 8 row groups of 6 ``fakeregfile_128x64`` macros (48 macros, 384 in
all). The worst unrepaired path of the full design (-539.5 ps), of the two-lane wrapper
(-620.2 ps) and of the self-match unit's own run (-561.9 ps) is the same path in a
bank's two-port wrapper. One bit of the held write row drives the write address pins
of all 48 macros of the bank and the read bypass compare through one unbuffered
inverter, about 50 loads and 264 fF, and arrives after 1.8 ns. The layout buffers that
net, and the estimate, which counts those buffers, has the self-match unit met with
40.0 ps. At the reduced sizes of the layout a bank RAM is a single row group, so a
layout at those sizes does not show this net at its full load.

The exposure unit's worst unrepaired path (-267.4 ps) is the held-quantity subtract,
which the area build makes a ripple-carry adder, fed from an input with the unit budget
of 375 ps.

The exposure unit offsets both the limit and its cap by the position in parallel, and
the cap compare only selects between the two sums. No compare or mux therefore lies
ahead of the headroom adder. An earlier form, with the compare ahead of the adder,
missed the clock by 8.3 ps in the lane.

SECDED codec
~~~~~~~~~~~~

The encoder and decoder of the protected RAMs are combinational, so each is timed in a
wrapper that registers its inputs and outputs (``pl_secded_enc_timing`` and
``pl_secded_dec_timing``), at each data width. The wrapper's registers have enables, as
a pipeline register of the lane has. The runs below were made on commit ``f766386``
with a clean tree, except those at 218 bits, which were made on commit ``2fa7838`` with
a clean tree. The delay is the arrival of the worst path at the output register by
the layout estimate, counted from the clock edge at the input register, so it includes
the clock-to-output time of that register.

=====================================================================  =======  ==========  =====  =====  =========  ========
Make target                                                            Slack    Unrepaired  Depth  Cells  Registers  Delay
=====================================================================  =======  ==========  =====  =====  =========  ========
``make synth-unit UNIT=pl_secded_dec_timing SYN_PARAMS="DATA_W=247"``  18.5     341.7       13     2,411  516        1,779 ps
``make synth-unit UNIT=pl_secded_dec_timing SYN_PARAMS="DATA_W=218"``  141.2    380.6       16     2,145  458        1,655 ps
``make synth-unit UNIT=pl_secded_dec_timing SYN_PARAMS="DATA_W=23"``   721.1    915.2       11     293    62         1,076 ps
``make synth-unit UNIT=pl_secded_enc_timing SYN_PARAMS="DATA_W=247"``  537.5    792.3       9      1,904  505        1,259 ps
``make synth-unit UNIT=pl_secded_enc_timing SYN_PARAMS="DATA_W=218"``  528.9    789.5       9      1,688  447        1,268 ps
``make synth-unit UNIT=pl_secded_enc_timing SYN_PARAMS="DATA_W=23"``   1,003.4  1,158.1     6      195    54         793 ps
=====================================================================  =======  ==========  =====  =====  =========  ========

The decoder's worst path runs from a data register through a syndrome tree and the
flag logic into the ``uncorrectable`` register at 247 and 218 bits. Nothing else in the wrapper needs the time, so the synthesis tool
builds the trees from full adders as three-input XORs, the smallest form, and stretches
the path to the clock. The delay is therefore what the area build leaves and not the
fastest the decoder can be. The unrepaired netlist of the 247-bit wrapper reaches the
data register of bit 237 after 1,470 ps.

The cells above include the wrapper's registers and their enable logic. The codec
alone is measured by the same target with the module itself as the unit, which puts
the unit port budgets of 375 ps at both ends and leaves the path 1,066 ps:

==============================================================  =====  ==========  =====  =====  ============
Make target                                                     Slack  Unrepaired  Depth  Cells  Port to port
==============================================================  =====  ==========  =====  =====  ============
``make synth-unit UNIT=pl_secded_dec SYN_PARAMS="DATA_W=247"``  9.6    121.1       11     1,125  1,013 ps
``make synth-unit UNIT=pl_secded_dec SYN_PARAMS="DATA_W=218"``  5.5    113.8       16     1,062  1,016 ps
``make synth-unit UNIT=pl_secded_dec SYN_PARAMS="DATA_W=23"``   85.6   149.2       14     113    939 ps
``make synth-unit UNIT=pl_secded_enc SYN_PARAMS="DATA_W=247"``  51.4   223.6       8      386    971 ps
``make synth-unit UNIT=pl_secded_enc SYN_PARAMS="DATA_W=218"``  38.7   258.1       8      363    977 ps
``make synth-unit UNIT=pl_secded_enc SYN_PARAMS="DATA_W=23"``   415.1  519.6       6      32     602 ps
==============================================================  =====  ==========  =====  =====  ============

Here the decoder again fills its budget, so you should take about 1 ns as the figure
for a decoder on a path of its own, not as its limit. Where a decoder joins a path
that was already tight, such as the entry's slot and symbol fields that feed the next
read address, it must be timed in that path. Each run writes its summary to
``build/syn/<module>/``, so a run at another width replaces the last one.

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
netlist that is laid out. Each lane holds half of the slots and handles. Tables over
4,096 bits keep their macros at these sizes (92 in all: 64 ``fakeregfile_64x64``, 24
``fakeregfile_128x64`` and 4 ``fakeram7_256x32``, of which the eight self-match ladder
banks take 48). ``PNR_TOP=<module>`` lays out a single module under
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

The layout of the full design at these sizes was run with ``make pnr NUM_CORES=4
SYN_THREADS=4`` on a copy of commit ``b4af481`` (shipped RTL, constraints and layout
settings of release 1.2) on a machine that other builds kept at a load of 17 to 20, in
64 minutes (about 6 of synthesis and 57 of layout), with a peak of 10.2 GB in detailed
routing. It passes the check:

==========================================  ===========================================
Figure                                      Value
==========================================  ===========================================
Router DRC violations                       0
Signal nets / unrouted nets                 821,525 / 0
Cells in the synthesized netlist / macros   700,584 / 92 (88 ``fakeregfile``,
                                            4 ``fakeram7``)
Registers                                   164,944
Core area (um2)                             325,667, utilization 43 percent
Clock buffers                               5,951
Hold buffers inserted                       6,323 after the clock tree, 5,024 after
                                            global routing
Setup worst slack, WC / BC (ps)             133.9 / 695.4
Hold worst slack, WC / BC (ps)              28.0 / 12.6
==========================================  ===========================================

The slacks are from the report that ``syn/signoff_report.tcl`` writes at the end of the
flow, the buffer counts from the flow's logs, and the cell count from the synthesis at
the layout sizes. The worst setup path at WC runs in lane 1's collar band multiply
(``band_s3_q`` to ``band_partial_s4_q``), and the worst hold at BC is the write data of
a symbol table macro of lane 0, under the 15 ps repair margin as before. Release 1.1
(commit ``2f0833c``, one lane) passed with setup 98.4 / 788.6 ps and hold 16.5 / 11.9 ps
at WC / BC, 570,112 cells and 48 macros, in 29 minutes on 6 cores. Release 1.0
(commit ``8eda088``, without self-match prevention) passed with setup 125.4 ps and hold
19.6 ps at WC. Before the port delays were counted from the clock at a register, a run
with the port delays taken from the ideal clock edge found 29,329 endpoints that missed
hold by up to 423 ps after the clock tree and inserted 57,833 hold buffers there.

Release 1.2.1 was laid out with ``make pnr NUM_CORES=4 SYN_THREADS=4`` on commit
``6df553f``, whose RTL, constraints and layout settings were that release's, in 29 minutes
(about 5 of synthesis and 24 of layout) on a machine shared with other jobs. Its lap RAMs
add 16 ``fakeregfile_128x64`` macros. It passes the check:

==========================================  ===========================================
Figure                                      Value
==========================================  ===========================================
Router DRC violations                       0
Signal nets / unrouted nets                 827,669 / 0
Cells in the synthesized netlist / macros   704,519 / 108 (40 ``fakeregfile_128x64``,
                                            64 ``fakeregfile_64x64``, 4 ``fakeram7``)
Registers                                   165,154
Core area (um2)                             337,702
Setup worst slack, WC / BC (ps)             118.7 / 812.3
Hold worst slack, WC / BC (ps)              33.6 / 12.3
==========================================  ===========================================

Release 1.3 was laid out with ``make pnr NUM_CORES=4`` on commit ``2856e89``, whose RTL,
constraints and layout settings were that release's. The wider protected words fit the same
macros, so the macro count is unchanged. The first run synthesized and placed the
design in 11 minutes and was killed for memory at clock tree synthesis, with a peak of
8.3 GB, while CI and an equivalence proof shared the machine. The same target, run again
with the netlist marked as made (``make -o pnr-netlist pnr``), went on from the
placement and finished in 16 minutes. It passes the check:

==========================================  ===========================================
Figure                                      Value
==========================================  ===========================================
Router DRC violations                       0
Signal nets / unrouted nets                 849,899 / 0
Cells in the synthesized netlist / macros   722,831 / 108 (40 ``fakeregfile_128x64``,
                                            64 ``fakeregfile_64x64``, 4 ``fakeram7``)
Registers                                   168,268
Core area (um2)                             345,910
Setup worst slack, WC / BC (ps)             127.4 / 807.6
Hold worst slack, WC / BC (ps)              41.5 / 7.8
==========================================  ===========================================

Release 1.3.1 was laid out with ``make pnr NUM_CORES=4 SYN_THREADS=4`` on commit
``2fa7838``, whose RTL, constraints and layout settings were that release's, in 16 minutes,
with the hold uncertainty of 35 ps before the clock tree and 15 ps after it. A run that
kept 35 ps of hold after the clock tree, on commit ``c0d5dd4``, inserted 67,841 hold
buffers and ended with 1,199 router DRC violations and a failed extraction. The clock
tree's insertion delay in this layout is 435 to 541 ps at the slow corner, so 15 ps is
about 3 percent of it. It passes the check:

==========================================  ===========================================
Figure                                      Value
==========================================  ===========================================
Router DRC violations                       0
Signal nets / unrouted nets                 823,671 / 0
Cells in the synthesized netlist / macros   706,256 / 108
Registers                                   163,944
Core area (um2)                             339,241
Setup worst slack, WC / BC (ps)             92.3 / 806.7
Hold worst slack, WC / BC (ps)              29.0 / 11.6
==========================================  ===========================================

Release 1.3.2 was laid out with ``make pnr NUM_CORES=4 SYN_THREADS=4`` on commit
``4e6f03e``, whose RTL, constraints and layout settings are this tree's, in 37 minutes
on a machine that other synthesis runs and tests shared. It passes the check:

==========================================  ===========================================
Figure                                      Value
==========================================  ===========================================
Router DRC violations                       0
Signal nets / unrouted nets                 840,939 / 0
Cells in the synthesized netlist / macros   710,145 / 108
Registers                                   164,304
Core area (um2)                             340,248
Setup worst slack, WC / BC (ps)             79.2 / 828.2
Hold worst slack, WC / BC (ps)              44.4 / 9.9
==========================================  ===========================================

The hold repair inserted 184 buffers at the floorplan, 9,608 after the clock tree and
11,691 after global routing, and the clock tree has 7,289 buffers.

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
writes into the enable logic of registers loaded by an ``if``/``else if`` chain
(``sweep_q`` and ``dirty_q`` of each wheel's engine and the prefetch buffer of each
lane's order table). The register keeps its value whenever that default is selected, so the x
never reaches it.

The first two rows of the table are the run of ``make equiv EQUIV_THREADS=3`` on the
layout of commit ``4e6f03e`` above, whose RTL is this tree's, in 35 minutes with a CI
run and gate-level runs on the machine. Its reference named the one source of x
described above, each proof compared the 108 macros at their pins, and the control
check passed on both netlists. The rows of ``2fa7838``, ``2856e89`` and ``6df553f`` are
those of releases 1.3.1, 1.3 and 1.2.1, and the run of ``2fa7838`` took 12 minutes.
The run of ``6df553f`` took 22 minutes with other jobs on the machine. Its reference again named the one source of x described above, and
each proof compared the 108 macros at their pins. The routed row's cell and register
counts were not taken. The rows that follow are the run of ``make equiv
EQUIV_THREADS=3`` on the layout of a copy of commit ``b4af481``, whose shipped RTL is
that of release 1.2, at ``SLOT_DEPTH=64
SYMBOL_DEPTH=256 HANDLE_DEPTH=64``, on a shared machine of 8 cores. The whole target
took 30 minutes, each proof peaked at about 11 GB, and the report of each proof says
that the stage hints served. The synthesized proof compared 14,320 points (1,428
outputs and 12,892 macro pins) with no difference. The routed netlist holds 32
registers fewer than the synthesized one: the upper handle bits of each egress
session's wheel start register, which nothing reads at 64 handles. The earlier runs
are given for comparison. The runs of release 1.1 (commit ``2f0833c``, one lane) and
of the synthesized netlist of commit ``75a24d8`` (the RTL of release 1.0 with the
rewritten wrapper and the package definitions of self-match prevention) were proved
with every x free, and the runs of release 1.0 (commit ``8eda088e0a35``) treated x as
don't care.

==============================  =========  =========  ==========  ===========
Netlist                         Cells      Registers  Proof time  Result
==============================  =========  =========  ==========  ===========
Synthesized, ``4e6f03e``        710,145    164,304    975 s       Equivalent
Routed, ``4e6f03e``                                   1,022 s     Equivalent
Synthesized, ``2fa7838``        706,256    163,944    296 s       Equivalent
Routed, ``2fa7838``                                   408 s       Equivalent
Synthesized, ``2856e89``        722,831    168,268    750 s       Equivalent
Routed, ``2856e89``                                   354 s       Equivalent
Synthesized, ``6df553f``        704,519    165,154    627 s       Equivalent
Routed, ``6df553f``                                   579 s       Equivalent
Synthesized, ``b4af481``        700,584    164,944    1,019 s     Equivalent
Routed, ``b4af481``             808,951    164,912    709 s       Equivalent
Synthesized, ``2f0833c``        570,112    139,240    451 s       Equivalent
Routed, ``2f0833c``             640,366    139,240    510 s       Equivalent
Synthesized, ``75a24d8``        549,869    133,717    1,691 s     Equivalent
Synthesized, ``8eda088e0a35``   544,020    133,685    468 s       Equivalent
Routed, ``8eda088e0a35``        611,424    133,683    507 s       Equivalent
==============================  =========  =========  ==========  ===========

The cells of the routed netlist count its standard cells without fill and tap cells,
both netlists of ``b4af481`` hold 92 macros and both of ``2f0833c`` 48, which the proof compares at their pins.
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

Release 1.3.2 ran both targets on commit ``4e6f03e``, whose RTL and harness are this
tree's, with the netlist that ``make pnr`` synthesized from it and laid out (710,145
cells and 164,304 registers). Each passing ``make gls-top`` run below took 1 to 3
minutes with its harness build. The netlist matched the model in every passing run,
and ``make gls-reset`` found every ingress port ready 260 cycles after release. The
``notional-edges`` scenario of the last row configures slots 300 and above, which the
layout sizes do not hold, so the desk's slot writes ended with an error and its orders
were rejected BAD_SLOT. It was stopped after 16 minutes and is not counted as a result.

==============================================================================================================  ======
``GLS_SCENARIO`` of ``make gls-top``, or the target                                                             Result
==============================================================================================================  ======
``make gls-reset``                                                                                              Pass
``--scenario=ecc-single --seed=203 +verilator+seed+203 +verilator+rand+reset+2``                                Pass
``--scenario=idle-latency +verilator+rand+reset+2``                                                             Pass
``--scenario=one-port +verilator+rand+reset+2``                                                                 Pass
``--scenario=cancel-over-walk --seed=221 +verilator+seed+221 +verilator+rand+reset+2``                          Pass
``--scenario=cancel-third --seed=224 +verilator+seed+224 +verilator+rand+reset+2``                              Pass
``--scenario=notional-edges --seed=241 +verilator+seed+241 +verilator+rand+reset+2``                            Fail
==============================================================================================================  ======

Release 1.3.1 ran both targets on commit ``2fa7838``, whose RTL and harness were that
release's, with the netlist that ``make pnr`` synthesized from it and laid out (706,256
cells and 163,944 registers). Each ``make gls-top`` run below took under a minute with
its harness build. The netlist matched the model in every passing run, and ``make
gls-reset`` found every ingress port ready 260 cycles after release. The kill scenario
of the last row failed with 6,296 mismatches, all TABLE_FULL rejects that the netlist
gives and the model does not expect, because that scenario fills more handles than the
layout sizes hold and the harness fits its tables to those sizes only for the
throughput scenario. It is not counted as a result.

==============================================================================================================  ======
``GLS_SCENARIO`` of ``make gls-top``, or the target                                                             Result
==============================================================================================================  ======
``make gls-reset``                                                                                              Pass
``--scenario=ecc-single --seed=203 +verilator+rand+reset+2``                                                    Pass
``--scenario=idle-latency +verilator+rand+reset+2``                                                             Pass
``--scenario=one-port +verilator+rand+reset+2``                                                                 Pass
``--scenario=cancel-over-walk --seed=221 +verilator+seed+221 +verilator+rand+reset+2``                          Pass
``--scenario=cancel-third --seed=224 +verilator+seed+224 +verilator+rand+reset+2``                              Pass
``--scenario=kill --scope=account:7 --action=cancel-on-kill --seed=4 --expect-walk +verilator+rand+reset+2``    Fail
==============================================================================================================  ======

Release 1.3 ran both targets on commit ``2856e89``, with its harness and the netlist
that ``make pnr`` synthesized from it and laid out (722,831 cells and 168,268
registers). ``make gls-top`` ran each scenario below as its ``GLS_SCENARIO``, and
``ecc-single`` plants single-bit errors at the first, last and middle data and check
bits of slot words, entries and free-list words through the injection register, reads
each with a new order, replace, cancel, record, unwind, report, walk read, table read
and the scrubbers, which run at their default interval, and checks every count. The
netlist matched the model in every run, and ``make gls-reset`` again found every
ingress port ready 260 cycles after release. The machine was shared with CI and the
layout, so the runs were not timed.

=================================================================================  ======
``GLS_SCENARIO`` of ``make gls-top``, or the target                                Result
=================================================================================  ======
``make gls-reset``                                                                 Pass
``--scenario=ecc-single --seed=203 +verilator+seed+203 +verilator+rand+reset+2``   Pass
``--scenario=idle-latency +verilator+rand+reset+2``                                Pass
``--scenario=one-port +verilator+rand+reset+2``                                    Pass
=================================================================================  ======

Release 1.2.1 ran both targets on commit ``6df553f``, with its harness and the netlist
that ``make pnr`` synthesized from it and laid out (704,519 cells and 165,154 registers).
``make gls-top`` ran ``--scenario=idle-latency`` first and built the harness, and the
other scenarios then ran that harness (``build/gls/top/Vpl_top_tb``) by hand with their
options. The last row sets ``ACK_TIMEOUT`` to 263,500 cycles, one span and 1,356 cycles,
so the wheels link every timer into a bucket of a later lap and bypass those buckets,
which the model counted (4 buckets).

=========================================================  ======  =========
Options of ``make gls-top`` or its harness, or the target  Result  Time (s)
=========================================================  ======  =========
``make gls-reset``                                         Pass    not taken
``--scenario=idle-latency``                                Pass    22
``--scenario=idle-latency +verilator+rand+reset+2``        Pass    22
``--scenario=one-port +verilator+rand+reset+2``            Pass    42
``--scenario=idle-latency --smp +verilator+rand+reset+2``  Pass    25
Throughput at the layout sizes, seed 107                   Pass    64
Throughput at the layout sizes, long timeout, seed 109     Pass    39
=========================================================  ======  =========

The two throughput rows ran the following, the second with ``--ack-timeout=263500``,
``--seed=109`` and ``+verilator+seed+109`` in place of the seed options:

.. code-block:: sh

   build/gls/top/Vpl_top_tb --scenario=throughput --mac=100g --mix=cancels \
     --layout-sizes --sessions=port --seed=107 +verilator+seed+107 +verilator+rand+reset+2

``make gls-reset`` found every ingress port ready 260 cycles after release. The
throughput run at the layout sizes decided two operations in 271 cycles, and with the
long timeout in 262, and matched the model on every response, record and lane
counter. The runs of the first four rows of the next table were made on a copy of
commit ``b4af481`` with
the harness of commit ``918b68e``, whose shipped RTL is the same, with the netlist that
``make pnr`` synthesized at the sizes of ``PNR_PARAMS`` (700,584 cells and 164,944
registers), the one that was laid out. The runs of the last three rows were made with
the harness of commit ``0773ae5``, whose RTL and synthesis settings are those of
``b4af481``, and with the netlist that ``make pnr-netlist`` synthesized in 161 s from
its parent ``abeea7a``, whose RTL is the same (again 700,584 cells and 164,944
registers). Each ``make gls-top`` run set
``GLS_SCENARIO`` to the scenario and ``+verilator+rand+reset+2`` with a seed, so the
netlist started from random register values. Only these scenarios configure slots and
symbols within the layout sizes. They ran on a shared machine with other jobs, so take
the times as a guide.

=============================================================  =======  ======  ========
``GLS_SCENARIO`` of ``make gls-top``, or the target            Commit   Result  Time (s)
=============================================================  =======  ======  ========
``--scenario=idle-latency +verilator+rand+reset+2``            b4af481  Pass    about 300
``--scenario=one-port +verilator+rand+reset+2``                b4af481  Pass    30
``--scenario=idle-latency --smp +verilator+rand+reset+2``      b4af481  Pass    23
``make gls-reset``                                             b4af481  Pass    28
Throughput at the layout sizes with ``--mix=cancels``          0773ae5  Pass    86
Throughput at the layout sizes with ``--mix=orders``           0773ae5  Pass    47
``--scenario=idle-latency +verilator+rand+reset+2``            0773ae5  Pass    64
=============================================================  =======  ======  ========

The two throughput rows set ``GLS_SCENARIO`` to the following, with ``--mix=orders``,
``--seed=108`` and ``+verilator+seed+108`` in the second:

.. code-block:: sh

   --scenario=throughput --mac=100g --mix=cancels --layout-sizes --sessions=port \
     --seed=107 +verilator+seed+107 +verilator+rand+reset+2

The time of a ``make gls-top`` run includes the build of the harness on the netlist,
which took about 34 s on ``0773ae5``. The one-port and ``--smp`` rows ran the harness
that the first row's build left, and the ``--mix=orders`` row ran
``build/gls/top/Vpl_top_tb`` by hand with its options. Run that way, the options of
the ``--mix=cancels`` row took 52 s.

``idle-latency`` took 26 cycles from the first ingress beat to the first egress beat
and to the response of a lane reject, and 7 cycles to the response of a framer reject,
on both netlists and the same as the RTL harness. With ``--smp`` it also tracked a
price and rejected a crossing sell SELF_MATCH in 26 cycles. ``one-port`` sent an
order, a replace and a cancel with their acknowledgements, read back the slots and
account notionals after each, and had the cancel of a freed order rejected. After
reset the ingress ports were ready 260 cycles after release.

With ``--layout-sizes`` the throughput scenario keeps to the tables of the netlist
(see *Top-Level Harness*, section "100GbE session model"), so paired operations pass
on it. With ``--mix=cancels`` the run lasted 22,506 cycles, and the reference model
checked its 1,324 responses and the 1,274 drop-copy records it applied without a
mismatch. Two operations were decided in 271 cycles, 152 of them by the end of the
4,096-cycle window, and LANE_PAIRED read back 271. In the window each session started
255 or 256 messages (22.3 or 22.4 percent of the MAC's message rate) with 764 to 768
busy cycles, and the drop-copy stream carried 1,024 records. With ``--mix=orders``
two operations were decided in 27 cycles, and each session started 128 messages
(11.2 percent) with 512 busy cycles. Both runs gave the same cycle counts and figures
as the RTL harness at the layout sizes with the same options.

The throughput and lane scenarios without ``--layout-sizes`` need full-size tables.
The throughput scenario without it, run once on the ``b4af481`` netlist, decided 2,154
cycles with two operations without a lane-decision mismatch until the slot writes
past its 64 slots and the 32 handles of a lane ended it as a failure. On the netlist
of release 1.0 (``8eda088``), ``idle-latency`` and ``one-port`` passed from zeroed
registers. A copy of the reset testbench that never asserts reset failed on the
netlist of commit ``943c20e96c2c``, with control outputs unknown on all 2,000 cycles
and the ingress ports never ready.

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
* Narrow two-port tables (the free list) use a quarter of each macro word.
* The ``fakeregfile`` macros route clean only with the M5 blockage at their pin edge.
  A routable macro view would make the hook unnecessary.
* At full size the unrepaired paths of the self-match ladder banks (-539.5 ps, the
  full design's worst), of the timer wheel's issue bucket address (-905.1 ps in its own
  run) and of the exposure unit's quantity change (-267.4 ps in its own run) depend on
  the buffering that only the layout estimate counts, which a layout at full size would
  have to confirm (see Results).
