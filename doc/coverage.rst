=============
Code Coverage
=============

Line and branch coverage of the RTL is measured with Verilator. The unit
testbenches and the top-level harness are built a second time with
``--coverage-line``, every test that runs in Verilator is run on these builds
with the same commands as its own make target, and the counts of all runs are
merged with ``verilator_coverage``. The target is 90% of the RTL's lines and
90% of its branches, with a written reason for every exclusion.

Running coverage
================

Run ``make coverage``. It is not part of ``make ci``. The target builds in
``build/coverage/`` only, so it never disturbs ``obj_dir/`` or the normal test
builds, and it runs the tests ``JOBS`` at a time. A first build takes about 45
minutes on eight cores shared with other jobs, almost all of it for the
top-level harness. Later runs rebuild only what changed, and the 68 test runs
take about two minutes.

================================== ============================================
File or folder in build/coverage/  Contents
================================== ============================================
``report.txt``                     The printed report: every file, every area,
                                   the total and the least covered files
``uncovered.txt``                  Every missed line and branch, one a line
``annotated/``                     Sources annotated by ``verilator_coverage``,
                                   with missed points marked
``merged.dat``, ``merged.info``    Merged counts, and the same in lcov format
``data/``, ``logs/``               Counts and log of each test run
================================== ============================================

The target fails when a build fails, when a test crashes, times out or fails
without being listed in ``dv/known_failures.txt``, or when the counts cannot
be merged or read. A total below 90% does not fail it. The last line of the
report then says that the target is not met.

What is counted
===============

Every ``.sv`` file under ``rtl/`` is in scope except the checkers in
``rtl/checkers/`` and ``rtl/*/checkers/``. Testbenches, harnesses and macro
models are never counted.

A line counts as hit when any Verilator point that spans it ran in any test.
Verilator places line points only in procedural code, so a continuous
assignment has no line unless it holds a conditional operator. A branch is one
arm of an ``if``, ``else if``, ``else``, ``case`` item or conditional operator,
as Verilator records it. Counts are summed over all instances and parameter
sets of a module, so an arm counts as hit when any instance took it.

Note the following limits:

* Verilator places no points in package functions, so the register address
  decode in ``rtl/control/pl_control_pkg.sv`` and the message packing
  functions in ``rtl/pl_pkg.sv`` are not measured.
* The four-state runs and the formal proof of the reset machine run in other
  tools and add no counts.
* The counts include the cycles before and during reset, when the builds
  start from random register values.
* The checker scenarios that break a rule end on the assertion and write no
  counts. Only the legal scenario of ``test-common-checkers`` is counted.

Results
=======

These figures were measured by ``make coverage`` over the 68 Verilator tests,
with the exclusions below. The three known failures ran and their counts are
included. The target is met in every area.

============= ================= ============ ================= ============
Area          Lines hit         Lines        Branches hit      Branches
============= ================= ============ ================= ============
common        98 of 98          100.0%       55 of 55          100.0%
ingress       296 of 296        100.0%       160 of 161        99.4%
lane          909 of 911        99.8%        395 of 400        98.8%
output        353 of 353        100.0%       149 of 149        100.0%
control       566 of 566        100.0%       278 of 278        100.0%
top level     10 of 10          100.0%       none              
**Total**     **2232 of 2234**  **99.9%**    **1037 of 1043**  **99.4%**
============= ================= ============ ================= ============

The top level is ``rtl/pl_top.sv``. Eight files have no points at all, because
they hold only declarations, continuous assignments or package functions:
``pl_pkg.sv``, ``pl_control_pkg.sv``, ``pl_ingress_pkg.sv``,
``pl_arb_step_pkg.sv``, ``pl_lane_pkg.sv``, ``pl_arb_merger.sv``,
``pl_arb_sorter.sv`` and ``pl_egress_scope.sv``.

The figures were measured before the mass-cancel walk and the ack-deadline
timer wheel were added, so their code is missing from them, and
``make coverage`` has not been run on the design with them.

Exclusions
==========

Exclusions are listed in ``scripts/coverage/exclusions.txt``, one a line, as a
file, a line or range of lines, and the reason. An excluded line and every
branch that starts on it are dropped from the counts. The report warns about an
entry that matches nothing.

============================= ======= =========================================
File                          Lines   Reason
============================= ======= =========================================
``rtl/common/pl_crc32_64.sv`` 20-33   The matrix function is called only to
                                      set a localparam, so it runs at
                                      elaboration and never in simulation
============================= ======= =========================================

Least covered files
===================

Only four files miss anything. The other files below are complete and are
listed in the order of the report, which ranks files by the share of lines and
branches missed and then by size.

=================================== ======== ========= ========================
File                                Lines    Branches  What is missed
=================================== ======== ========= ========================
``lane/pl_dropcopy_ingest.sv``      100.0%   93.8%     The beat count holding
                                                       at its overlong value
                                                       (line 53), which needs
                                                       a drop-copy record of
                                                       six or more beats.
``lane/pl_order_match.sv``          99.5%    96.9%     Unwinding a replace
                                                       after the order was
                                                       filled or left the live
                                                       state (lines 234 to
                                                       238).
``lane/pl_lane.sv``                 99.1%    98.3%     The table command
                                                       decode for table 3, a
                                                       table that does not
                                                       exist (line 147).
``ingress/pl_framer.sv``            100.0%   98.8%     The beat index holding
                                                       past the longest
                                                       message (line 247),
                                                       which needs a message
                                                       of six or more beats.
``lane/pl_exposure.sv``             100.0%   100.0%    Nothing
``control/pl_reg_config.sv``        100.0%   100.0%    Nothing
``output/pl_echo_session.sv``       100.0%   100.0%    Nothing
``output/pl_egress_session.sv``     100.0%   100.0%    Nothing
``control/pl_kill.sv``              100.0%   100.0%    Nothing
``control/pl_kill_ring.sv``         100.0%   100.0%    Nothing
``lane/pl_symbol_table.sv``         100.0%   100.0%    Nothing
``control/pl_axil_slave.sv``        100.0%   100.0%    Nothing
``control/pl_stats.sv``             100.0%   100.0%    Nothing
``lane/pl_lane_sequencer.sv``       100.0%   100.0%    Nothing
``lane/pl_order_table.sv``          100.0%   100.0%    Nothing
``lane/pl_lane_output.sv``          100.0%   100.0%    Nothing
``output/pl_egress.sv``             100.0%   100.0%    Nothing
``control/pl_reg_table.sv``         100.0%   100.0%    Nothing
``output/pl_response_port.sv``      100.0%   100.0%    Nothing
``lane/pl_static_check.sv``         100.0%   100.0%    Nothing
=================================== ======== ========= ========================

Paths are relative to ``rtl/``.
