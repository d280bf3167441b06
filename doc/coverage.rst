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
builds, and it runs the tests ``JOBS`` at a time. A run from an empty folder took
28 minutes on eight cores, almost all of it in the build of the instrumented
top-level harness. Later runs rebuild only what changed.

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

These figures were measured by ``make coverage`` over the 82 Verilator test runs of
the design with the mass-cancel walk and the ack-deadline timer wheel, with the
exclusions below. No test was listed as a known failure. The target is met in every
area. The run took 28 minutes from an empty ``build/coverage/`` on eight cores, most of
it in the build of the instrumented top-level harness.

============= ================= ============ ================= ============
Area          Lines hit         Lines        Branches hit      Branches
============= ================= ============ ================= ============
common        98 of 98          100.0%       55 of 55          100.0%
ingress       296 of 296        100.0%       160 of 161        99.4%
lane          1265 of 1285      98.4%        548 of 563        97.3%
output        369 of 369        100.0%       155 of 155        100.0%
control       681 of 684        99.6%        349 of 353        98.9%
top level     10 of 10          100.0%       none
**Total**     **2719 of 2742**  **99.2%**    **1267 of 1287**  **98.4%**
============= ================= ============ ================= ============

The top level is ``rtl/pl_top.sv``. Eight files have no points at all, because
they hold only declarations, continuous assignments or package functions:
``pl_pkg.sv``, ``pl_control_pkg.sv``, ``pl_ingress_pkg.sv``,
``pl_arb_step_pkg.sv``, ``pl_lane_pkg.sv``, ``pl_arb_merger.sv``,
``pl_arb_sorter.sv`` and ``pl_egress_scope.sv``.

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

Eight files miss something, and every other file with coverage points is complete.
What the uncovered lines do is read from the source.

=================================== ======== ========= ========================
File                                Lines    Branches  What is missed
=================================== ======== ========= ========================
``lane/pl_lane_sequencer.sv``       95.8%    90.9%     A missed-deadline report
                                                       that waits for its
                                                       guaranteed lane slot
                                                       (lines 162, 163, 241,
                                                       242).
``lane/pl_ack_wheel.sv``            95.1%    94.4%     A timer due behind the
                                                       walk position, the link
                                                       of a timer the walk
                                                       moved, and lines 718 to
                                                       771.
``control/pl_kill_walk.sv``         96.8%    95.3%     A walk that starts with
                                                       no handle allocated, and
                                                       a scope or trip joining
                                                       while the walk reads
                                                       (lines 95 to 104).
``lane/pl_dropcopy_ingest.sv``      100.0%   93.8%     The beat count holding
                                                       at its overlong value
                                                       (line 53), which needs
                                                       a drop-copy record of
                                                       six or more beats.
``lane/pl_order_match.sv``          99.6%    97.1%     Unwinding a replace
                                                       after the order was
                                                       filled or left the live
                                                       state (lines 245 to
                                                       249).
``control/pl_kill.sv``              100.0%   97.7%     The else branch at line
                                                       325.
``lane/pl_lane.sv``                 99.2%    98.4%     The table command
                                                       decode for table 3, a
                                                       table that does not
                                                       exist (line 176).
``ingress/pl_framer.sv``            100.0%   98.8%     The beat index holding
                                                       past the longest
                                                       message (line 247),
                                                       which needs a message
                                                       of six or more beats.
=================================== ======== ========= ========================

Paths are relative to ``rtl/``.
