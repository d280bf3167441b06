=============
Code Coverage
=============

Line coverage, branch coverage and the cover points of the checkers are measured
with Verilator on the same builds and runs as ``make test``. Every Verilator
testbench is built once with ``--coverage-line`` and ``--coverage-user``, each run
of a test writes its counts to its own file, and ``make coverage`` merges the
files of the last ``make test`` and checks them. The tests are never run again for
coverage. The target is 90% of the RTL's lines and 90% of its branches, with a
written reason for every exclusion, and every labelled cover property of the
checkers must be hit at least once.

Running coverage
================

``make ci`` runs ``make coverage`` right after ``make test``. To check coverage by
hand, run both targets in that order::

    make test coverage

``make coverage`` alone reads what the last ``make test`` left and fails if that run
is missing or incomplete. It takes well under a minute, because it only merges and
reports.

How the counts are collected
============================

Every testbench build adds ``scripts/coverage/pl_coverage_dump.sv`` and its C++
half, bound into the testbench top. When a test runs under ``make test``, the test
runner sets ``PL_COVERAGE_DIR`` and ``PL_COVERAGE_TEST``, and the module then creates
a file named after the test with a unique suffix
(``build/coverage/data/test-lane-random.Ab12Cd.dat``) in the first cycle and writes
the counts into it from its final block. The C++ harnesses of the top level and
the CRC have their own ``main``, which never writes the counts, so the final block
writes them for every build. Tests that run in parallel never share a file, and a
test that runs its testbench several times leaves one file per run.

A run that stops before its final block leaves its file empty. This tells an
incomplete run apart from a run that never started. The checker scenarios of
``test-common-checkers`` that break a rule end on the assertion on purpose, so
they run with ``PL_COVERAGE_DIR`` unset and write nothing.

A new Verilator testbench gets the counters and the module by adding
``$(call VERILATOR_COVERAGE,<top>)`` to its Verilator command and
``$(COVERAGE_DEPS)`` to the prerequisites of its build, as every ``test.mk`` does.
A test whose testbench lacks them passes ``make test`` but fails ``make coverage``.

Without the two variables the module does nothing, so a testbench started by hand
behaves as before. ``COVERAGE=0`` builds the testbenches without counters. The mode
is recorded in ``build/coverage-mode``, so switching it rebuilds every testbench.
``make mutants`` builds its copies with ``COVERAGE=0``, because the counters only
slow them down.

The top-level harness is the largest build. It compiles alone before the other
builds, with as many compile jobs as ``nproc`` gives (``TOP_HARNESS_JOBS``
overrides it), and only its per-cycle code is optimized. The code that runs once at
construction, in initial blocks and in final blocks is compiled without
optimization (``OPT_SLOW=-O0``), because
the coverage counters make those functions very large and slow to optimize.

Every Verilator model compiles its C++ files one by one (``--output-groups 0``).
Verilator would otherwise join them into one file per compile job, and the compiler
takes far longer over the joined files of the harness. With two jobs, on a machine
that other builds shared, the harness built in 30 minutes joined and in 15 minutes
file by file. Where ccache is installed, every model compiles through it, and its
cache is kept in ``build/ccache``.

``make mutants`` compiles its copies through the same cache, as described under
Mutant runs below.

The four-state runs (the ``-4state`` tests) and the formal proof of the reset
machine run in other tools and add no counts. They are left out of the list of
counted tests by the patterns in ``COVERAGE_SKIP`` in ``coverage.mk``. A test
that runs no instrumented testbench must be added there.

What makes the target fail
==========================

``make coverage`` fails in each of the cases below.

* A counted test did not run in the last ``make test``, or failed, timed out or
  crashed there without being listed in ``dv/known_failures.txt``.
* A test that passed left no data file, or one of its runs left an empty file.
* ``verilator_coverage`` cannot merge the files, or a record, an exclusion or a
  checker source cannot be read.
* Fewer than 90% of the lines or fewer than 90% of the branches in scope are hit.
* A cover point is not hit, is not in the data because no counted test builds its
  checker, or is in the data but no longer in the sources (a stale build).
* A checker source holds a ``cover property`` without a label, or a ``cover``
  statement that is not a ``cover property``.

A known failure is counted with the runs that completed before it failed. Its
empty files are not an error, and the list of tests in the output names it.

The cover point check was tried on a copy of the tree with two cover properties
added to the FIFO checker and only ``test-common-fifo`` counted. With one of them
unreachable (a count above the depth), the target failed and named it
``NOT HIT``, with its three instances at zero. With both reachable, it passed. A
labelled point added to a checker that the FIFO testbench does not build failed
as not in the data, an unlabelled one failed as unreadable, and a deleted or
emptied data file failed the target.

What is counted
===============

Every ``.sv`` file under ``rtl/`` is in scope for lines and branches except the
checkers in ``rtl/checkers/`` and ``rtl/*/checkers/``. Testbenches, harnesses and
macro models are never counted. ``scripts/coverage/coverage.vlt`` turns the
counters off for everything under ``dv/`` and ``scripts/``, because counters in
the large tasks of the testbenches slow their C++ compile.

A line counts as hit when any Verilator point that spans it ran in any test.
Verilator places line points only in procedural code, so a continuous assignment
has no line unless it holds a conditional operator. A branch is one arm of an
``if``, ``else if``, ``else``, ``case`` item or conditional operator, as Verilator
records it. Counts are summed over all instances and parameter sets of a module,
so an arm counts as hit when any instance took it.

A cover point is a labelled ``cover property`` in a checker source, named by its
file and label. Its count is the sum over every instance in every testbench, so a
point in a checker bound into both lanes (``pl_lane_cover`` in ``pl_lane_core``) is
hit when either lane reached it.
The report lists each point with its source line and total, and below it every
instance (the hierarchy as written in the source, with ``[*]`` for a generate loop
that Verilator counts as one point) with its own count. Cover points outside the
checkers are listed but not checked.

Note the following limits:

* Verilator places no points in package functions, so the register address
  decode in ``rtl/control/pl_control_pkg.sv`` and the message packing
  functions in ``rtl/pl_pkg.sv`` are not measured.
* The counts include the cycles before and during reset, when the builds
  start from random register values.
* Only the legal scenario of ``test-common-checkers`` is counted.

Output
======

================================== ============================================
File or folder in build/coverage/  Contents
================================== ============================================
``data/``                          Counts of each run of the last ``make test``
``report.txt``                     The printed report: every file, every area,
                                   the total, the least covered files and every
                                   cover point
``uncovered.txt``                  Every missed line and branch, one a line
``annotated/``                     Sources annotated by ``verilator_coverage``,
                                   with missed points marked
``merged.dat``, ``merged.info``    Merged counts, and the same in lcov format
``merge.log``                      Output of ``verilator_coverage``
================================== ============================================

Results
=======

The figures below were measured on a fresh clone of this tree, on a machine of 8
cores, by ``.ci/run``, on commit ``5668a29`` of release 1.3.2, which differs from this
tree only in documents. ``make test`` ran 269 tests and all passed, with none listed in
``dv/known_failures.txt``. ``make coverage`` counted the runs of the 245 tests that run
in Verilator with coverage counters, and found all 280 cover points hit.

============= ================= ============ ================= ============
Area          Lines hit         Lines        Branches hit      Branches
============= ================= ============ ================= ============
common        135 of 135        100.0%       71 of 71          100.0%
ingress       300 of 300        100.0%       161 of 161        100.0%
lane          1975 of 1988      99.3%        839 of 851        98.6%
output        367 of 367        100.0%       153 of 153        100.0%
control       842 of 842        100.0%       418 of 420        99.5%
top level     10 of 10          100.0%       none
**Total**     **3629 of 3642**  **99.6%**    **1642 of 1656**  **99.2%**
============= ================= ============ ================= ============

The top level is ``rtl/pl_top.sv``. The files that hold only declarations,
continuous assignments or package functions have no points at all, among them
``pl_pkg.sv``, ``pl_control_pkg.sv``, ``pl_lane_pkg.sv``, ``pl_secded_pkg.sv``,
``pl_arb_merger.sv`` and ``pl_arb_sorter.sv``. The least covered file is the wheel's
engine (``pl_ack_wheel_engine.sv``, 95.5% of lines and 91.4% of branches).

The times below are from the same run. ``.ci/run`` took 44 minutes (2,656 s) on a machine
that an equivalence proof (3 threads) and gate-level runs loaded, with the compiler
cache of earlier builds (``CCACHE_DIR`` set to a warm cache). A run with an empty cache
builds the two top-level harnesses for several minutes more. The step times are taken
from the times of the run's log files.

=================================== ==========================================
Step of the run                     Time
=================================== ==========================================
Packages, lint and model builds     2 minutes (128 s), from the warm cache
Test runs, 8 at a time              19 minutes (1,127 s)
Coverage report and elab            under 1 minute
Mutant step                         15 minutes (922 s)
Formal proofs, side by side         7.5 minutes (453 s)
=================================== ==========================================

Each SECDED decoder and encoder gathers its parity-check rows from the generated
column table when the simulator elaborates it. A first version marked the unused
syndromes by comparing every syndrome value with every column, which took Verilator
about 13 GB and 9 minutes for one 247-bit decoder and ran the machine out of memory
when several models built at once. The set is now marked in one pass over the columns,
and a decoder elaborates in under a second.

Least covered files
===================

Six files miss something, and every other file with coverage points is
complete. ``build/coverage/uncovered.txt`` lists every missed line and branch.

=================================== ======== =========
File                                Lines    Branches
=================================== ======== =========
``lane/pl_ack_wheel_engine.sv``     95.5%    91.4%
``lane/pl_pair_sequencer.sv``       97.7%    89.8%
``lane/pl_dropcopy_ingest.sv``      100.0%   93.8%
``lane/pl_lane_output.sv``          98.9%    95.2%
``control/pl_kill_ring.sv``         100.0%   97.3%
``control/pl_kill_walk.sv``         100.0%   98.6%
=================================== ======== =========

Paths are relative to ``rtl/``. The one line and branch that the lane's output
misses is the default arm of its table readback case (line 125), which no table
number reaches since table 3 holds the self-match ladders. The pair sequencer
misses the five ``return`` arms of its pairing function ``independent`` (lines 79 to
91), which Verilator does not count, as below. Every arm runs: the pairing cover
points of ``pl_lane_pair_cover`` for a table command alone, a report beside each kind, a
record beside a cancel and a walk read, and a walk read beside a record are all hit,
and the pair sequencer's testbench fails unless each pair kind and each refusal occurs.
The wheel's engine misses 7 lines and 5 branches, in two groups, and neither group is a
case that the wheel tests miss.

=============================== =================== ==============================
Missed lines                    Missed branches at  Cause
=============================== =================== ==============================
86, 87, 89                      86, 88              Arms of ``bucket_of`` that end
                                                    in ``return``, which Verilator
                                                    does not count
496, 502, 525, 526              495, 501, 524       Move of a timer that the walk
                                                    finds not yet due, which the
                                                    lane's slot rate rules out
=============================== =================== ==============================

Verilator 5.052 never counts an ``if`` arm of a function that ends in
``return``, although the arm runs. A small function of the same shape, run
alone, showed the same pattern, with its last arm counted and its two
``return`` arms at zero. All three arms of ``bucket_of`` do run. ``test-wheel-behind`` starts
timers in the first cycles of their own due tick, once with another timer due
in that bucket, so that the walk has loaded it, and once with the bucket empty,
so that the walk has skipped it. The test fails unless starts are issued in
both positions and every timer is reported once, never before its due cycle
and within a tick plus the work that the specification counts. It was run on
copies of the tree with one line of ``bucket_of`` changed. With line 89
returning the bucket being walked, the checker stopped the small wheel with
``timer 70 reported 2050 cycles after its due cycle 2561``, a full turn late.
With line 87 returning the bucket after the due tick's, it stopped with
``timer 6 reported 197 cycles after its due cycle 2496``. With the checker's
assertions turned off, the test's own checks failed on both faults.

A link puts a timer whose due tick is after the walk position into the bucket
of its due tick, where the walk passes over it until it is due. A timer due at
or before the walk position goes into the bucket walked next, and it is due
when the walk reaches it. The move therefore needs the modular compare of due
ticks to wrap, which happens only when the walk lags the time by 2^32 cycles
or more. Apart from a cycle or two for each start and unlink, the walk waits
only for a lane slot for its reports. Each lane has its own wheel, and the
section Check lanes of the interface specification (subsection Bounds) selects
a report within 3 cycles once no operation on its handle is in flight or close,
so the lag stays far below that. A run on a copy of the
tree confirmed the cause. The lane took no report while the walk waited on a
loaded bucket, and the cycle counter was set about 2^32 + 2^31 cycles ahead. A start
with a timeout of 2^31 cycles was then moved once, and the run reached every
line and branch of this group. In the same run, a timer started with a
timeout of 2^32 - 1 cycles was reported 6 cycles after its start, so the
wheel's due times rely on that slot rate.

Rerun with coverage, the four wheel tests (``test-wheel-small``,
``test-wheel-full``, ``test-wheel-long`` and ``test-wheel-behind``) give the
same 142 of 154 lines and 52 of 58 branches for the engine as before.

Exclusions
==========

Exclusions are listed in ``scripts/coverage/exclusions.txt``, one a line, as a
file, a line or range of lines, and the reason. An excluded line and every
branch that starts on it are dropped from the counts. The report warns about an
entry that matches nothing.

=============================== ======= =======================================
File                            Lines   Reason
=============================== ======= =======================================
``rtl/common/pl_crc32_64.sv``   20-33   The matrix function is called only to
                                        set a localparam, so it runs at
                                        elaboration and never in simulation
``rtl/common/pl_secded_pkg.sv`` 509-530 The width and column lookups size
                                        ports and set localparams, so in the
                                        RTL they run at elaboration
``rtl/common/pl_secded_enc.sv`` 14-24   The row function sets a localparam,
                                        so it runs at elaboration only
``rtl/common/pl_secded_dec.sv`` 20-52   The row, column and unused-syndrome
                                        functions set localparams, so they
                                        run at elaboration only
=============================== ======= =======================================

Mutant runs
===========

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own copy of
the tree in ``build/mutants/``, builds the row's test there and runs it. A row is
killed when its test fails on the copy and passes on the clean tree. A build error, a
time-out or a line that no longer reads as the row says is not a kill, but the stop
of a testbench's own cycle watchdog is. Each row names the cheapest test that kills
it, which is a test of the unit's own testbench where the unit has one. The two rows
of the framer, which has no testbench of its own, use ``test-top-flood``.

The clean-tree run is taken from the last ``make test`` when that run passed the test
after the last change to the sources, as it does in ``make ci``. Any other test is
first built and run on an unmutated copy, built as the mutant copies are, and a
failure there stops the step.

Each copy is built without coverage counters and without Verilator's data-flow
optimization (``scripts/mutants/verilator.sh``), whose temporaries are numbered
across the whole model. A one-line change then alters only a few C++ files of the
model, and the cache supplies the rest. The first row of each test builds the whole
model, and later rows of the same test wait for that build. No separate build of the
unchanged models is made. The first row of the top-level harness starts first,
because it builds and runs longest, and its second row goes last.

The table gives one run of ``make mutants JOBS=2`` on this tree, on a shared machine
of 8 cores that other builds kept at a load average of 5 to 10, with an empty cache
and no ``make test`` before it. Every test was therefore run on an unmutated copy
first. The run killed 29 rows, and the 2 waived rows survived as expected. The
kill ring's row (``M018``) still named ``test-control-kill-seed1`` in this run. It
now names ``test-control-seed1``, whose build the other control rows share, and a
copy with that fault failed that test on its first ring record.

====================================================  =========
Part of ``make mutants JOBS=2``                       Time (s)
====================================================  =========
Build of the unmutated models, cold cache             1,197
Clean-tree runs of the 14 tests                       32
31 rows, with ``M025`` (exposure) alone taking 501    593
Whole step                                            1,822
====================================================  =========

In the clean-clone ``.ci/run`` of commit ``1e9443a`` on the same machine, with 8 jobs
and a layout and an equivalence proof running beside it, the step ran the 41 rows of
the table, the 6 rows of the self-match unit among them, in 644 s: 35 killed, 4 proved
equivalent and not run, and 2 waived.

The egress row (``M035``) used to name a top-level test. On the cache that this run
left, a copy with that fault took 135 s to build the harness and fail
``test-top-kill-queued-account``, against 11 s for ``test-output-egress``.

In ``make ci`` the clean-tree runs come from ``make test``, so the first row of each
test builds its model instead of the unmutated copy. That build is the work that the
step did before these changes only to fill the cache, and it is the larger part of the
step's time with two jobs. The whole step was not timed before the change on this
machine, and ``make ci`` was not timed after it.

A copy's one-line change alters 2 of the 37 C++ files of the top-level harness
without the data-flow optimization, but 16 of 35 with it. The builds of ``make test``
keep the optimization and add coverage counters, so the copies cannot take their
files from the cache.
