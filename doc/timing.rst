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

Every port but ``clk`` has both delays. Two exceptions apply:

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
``build/syn/<module>/``, and ``summary.txt`` there gives the figures of the table below.
``make -j2 synth-units`` synthesizes every unit of the table, and ``make synth-table``
then prints the table from the summaries of ``pl_top`` and those units. It fails on a
missing summary or figure, so the table is only printed for a complete set of runs.
The tools used are listed in ``tools/README.rst``.

The worst slack is taken from the synthesis tool's estimate of the layout, which
counts wires, the clock tree and buffers at the ports. The tool trades spare time for
area, so a path that meets the clock shows a slack near zero whatever its margin. The
unrepaired slack times the netlist as built, with ideal clocks and wires by fan-out. It
is pessimistic on nets of wide fan-out, which the layout buffers, and is given so that
you can see which paths depend on that repair.

Results
-------

The first row was measured by ``make synth`` on the present tree and the others by
``make synth-unit UNIT=<unit>``, all at full table sizes. Slacks are setup slacks at
1876 ps in picoseconds, and cells include registers and macros. The ``pl_top`` row was
measured after the wheel's per-timer state moved into its RAMs and after the kill
controller's ring overflow count, walk timeout and written epoch were added. The
``pl_ack_wheel`` row was measured on the same wheel. The other unit rows were measured
before the mass-cancel walk, the timer wheel and the arbiter's present virtual-time
rule were added and were not repeated, so the rows of ``pl_arbiter``, ``pl_kill``,
``pl_egress``, ``pl_lane`` and ``pl_regfile``, which later changes touched, are out of
date. Moving the wheel's per-timer state from flops into RAM took the wheel from
68,611 registers and 371,352 cells to 3,739 registers and 31,012 cells. The
wheel's worst unrepaired path runs from a start queue's read pointer through
the choice of start and its bucket to the address compare that forwards a
write to the bucket head RAM's read.

================  ========  ==========  =====  ======================================  =======
Unit              Slack     Unrepaired  Depth  Worst path                              Cells
================  ========  ==========  =====  ======================================  =======
pl_top            42.1      -258.0      36     Port rate register to rate bucket       572,668
pl_arb_sorter     0.4       -189.6      32     Sort stage 3 to stage 4 words           14,443
pl_arb_merger     17.9      -232.3      24     Sorted words in to merge stage 0        7,469
pl_arb_grant      14.2      57.8        19     Merged words in to bucket refund out    3,736
pl_arbiter        3.1       -253.7      34     Grant register to request word          82,839
pl_framer         15.5      21.1        26     Skid buffer to cancel queue             5,881
pl_lane_decision  24.7      23.7        18     Operation in to consume out             259
pl_exposure       42.3      -373.3      28     Commit in to account candidate          44,703
pl_order_table    9.8       -209.3      13     Entry RAM bank select to entry out      20,043
pl_symbol_table   104.8     67.1        7      Price RAM read to price out             16,983
pl_lane           51.8      -431.5      38     Static check carry to lane reason       126,689
pl_egress         7.6       14.1        17     Session read index to killed queue      52,211
pl_response       13.4      -211.4      13     Egress response valid in to ready out   60,767
pl_echo           67.2      -47.9       31     Cycle counter to age limit              69,666
pl_kill           23.6      -183.9      22     Ring batch FIFO pointer to storage      14,746
pl_regfile        9.5       -135.0      16     Desk write address to watchdog write    47,781
pl_watchdog       307.0     226.7       32     Timer count increment                   5,028
pl_stats          370.9     311.7       31     Counter increment                       10,267
pl_ack_wheel      16.0      -532.7      35     Start queue head to bucket head read    31,012
================  ========  ==========  =====  ======================================  =======

The full design has 130,163 registers and 567,542 um2 of cells and macros. Its worst
path by the layout estimate runs from a port's rate register in the register file to
that port's rate bucket level in the lane. Its worst unrepaired path (-258.0 ps) is
the wheel's, from a start queue's read pointer to the bucket head RAM's forward
register, as in the wheel's own run. The read address of the
order-entry macros, which reaches 512 macros, is the path to watch in a layout at
full size.

An earlier run of the lane missed by 8.3 ps on a chain of 23 full adders from the
exposure request register to the long headroom base. The exposure unit now offsets
both the limit and its cap by the position in parallel, and the cap compare only
selects between the two sums, so the compare and its mux no longer lie ahead of the
adder. The ``pl_exposure`` and ``pl_lane`` rows were measured after this change by
``make synth-unit UNIT=pl_exposure`` and ``make synth-unit UNIT=pl_lane``, and the
headroom base is the worst path of neither run. Before the change the same two targets
gave 39.4 ps for the exposure unit, on the sum of the held-quantity partial products,
and 50.0 ps for the lane, in the static check, so the miss had not recurred there
either.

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
netlist that is laid out. Tables over 4,096 bits keep their macros at these sizes (25 in
all: the wheel's head table, the order entries, the slot table, the two symbol tables
and the event ring). ``PNR_TOP=<module>`` lays out a single module under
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

The layout of the full design at these sizes was run with ``make pnr`` on four cores
of a shared machine under heavy load, in 110 minutes. It routes every net with no
router DRC violation and writes the GDS, but misses both slacks by a few picoseconds,
so the check fails:

========================================  ===========================================
Figure                                    Value
========================================  ===========================================
Router DRC violations                     0
Signal nets / unrouted nets               652,689 / 0
Standard cells (without fill) / macros    668,517 / 25 (21 ``fakeregfile``,
                                          4 ``fakeram7``)
Core area (um2)                           221,881
Clock tree insertion delay (ps)           446 to 463, 16.6 skew
Setup worst slack, WC / BC (ps)           -0.36 / 799.9 (2 endpoints fail)
Hold worst slack, WC / BC (ps)            24.8 / -6.44 (37 endpoints fail)
========================================  ===========================================

The worst setup path runs from ``egress_tready[1]`` to the in-flight count of echo
session 1 (``u_echo.g_session[1].u_session.count_q[3]``). The worst hold path runs
from the held write data of the slot table's two-port wrapper
(``u_lane.u_exposure.u_slot_ram``, ``pending_data_q[8]``) to the data pin of its
``fakeregfile_64x64`` macro.

After clock tree synthesis 29,329 endpoints missed hold, by up to 423 ps (at
``u_regfile.u_safety.r_valid_q``), and hold repair inserted 57,833 buffers to close
them. The minimum port delays are taken from the ideal clock edge at the port, while
the registers see the whole insertion delay of the tree, so every path from an input
port to a register arrives early by about that delay. Timing the ports against a clock
that carries the tree's insertion delay would avoid these buffers, but has not been
tried. The layout figures measured earlier, at sizes that kept every two-port table in
flops and before the mass-cancel walk and the timer wheel, no longer apply.

Equivalence
-----------

``make equiv`` runs after ``make pnr``. It writes a reference of the RTL at the same
table sizes and proves both the synthesized netlist and the routed netlist equal to it.
Registers are matched freely, macros are compared at their pins, and tap, fill and
decap cells are ignored. The checker climbs the inner stages that the synthesis writes,
from the reference through each stage to the netlist, so that every step is a small
proof. Only a proof passes, and a run that ends without an answer fails. The settings
are listed in ``tools/README.rst``.

The proof is one-way: every power-up state of the netlist must behave as some power-up
state of the RTL, and from then on the outputs and the macro pins must agree on every
cycle. Three things are not proved by it:

* Where the RTL simulates to x, the netlist may hold any value. The reference lists
  these places in its findings, and the target relaxes the proof only when there are
  any. At the commit below there were five. They come from indexed reads that can pass
  the end of an array, of which the synthesis warned of seven, in the register
  read-back, the kill reset and the RAM wrappers.
* The checker does not look for pulses on clocks and clears, because with registers
  matched freely it gives the reset synchronizer no partner and stops. Instead,
  ``syn/check_controls.py`` checks each netlist first: every clock pin must be driven
  from ``clk``, and every clear and preset pin from the synchronizer (from ``rst_n``
  for the synchronizer itself) or a tie cell, through buffers and inverters alone. A
  latch or an unconnected pin also fails.
* Macros are compared at their pins, so their contents are taken from their Liberty
  models.

The table gives the run on the layout of commit ``91a4d28`` at ``SLOT_DEPTH=64
SYMBOL_DEPTH=256 HANDLE_DEPTH=64``, with two threads for each proof on a shared
eight-core machine. The whole ``make equiv`` took 29 minutes.

===========  =========  ==================  ==========  ===========
Netlist      Cells      Registers           Proof time  Result
===========  =========  ==================  ==========  ===========
Synthesized  525,144    128,640             946 s       Equivalent
Routed       646,394    128,636             689 s       Equivalent
===========  =========  ==================  ==========  ===========

The reference holds 132,959 register bits, and the synthesis removed or merged the
rest as constant, unread or equal. The layout removed four more unread registers. The
control check took about a minute for each netlist.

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

Both passed on the netlist at the layout sizes. ``idle-latency`` gave the same
latencies as the RTL (26 cycles to the first egress beat and to a lane reject,
7 cycles to a framer reject), and ``--scenario=one-port`` also passed. After reset the
ingress ports were ready 260 cycles after release. With reset never asserted, the same
testbench failed with every control output unknown.

Known issues
------------

* The layout at the reduced sizes misses setup by 0.36 ps at WC and hold by 6.44 ps at
  BC (see Layout), so ``make pnr`` fails.
* Input ports get some 58,000 hold buffers because their minimum delays are not
  referenced to the clock tree's insertion delay (see Layout).
* The equivalence proof treats the RTL's x values as free and leaves pulses on clocks
  and clears to a structural check (see Equivalence).
* Narrow two-port tables (the free list) use a quarter of each macro word.
* The ``fakeregfile`` macros route clean only with the M5 blockage at their pin edge.
  A routable macro view would make the hook unnecessary.
* At full size the unrepaired paths of the echo comparator (-368.9 ps) and of the
  symbol table's held write (from an admission queue's read address, -295.0 ps) depend
  on the buffering of wide fan-out nets, which only a layout at full size would show.
