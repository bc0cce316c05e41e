===========================
Gauley-TOE Verification
===========================

1 Regression and CI
===================

1.1 Test tiers
--------------

The tests run in two tiers from one set of make fragments and the same
scripts. ``make test`` is the CI tier and ``make regress`` runs every test of
the project. Both record each result through ``scripts/run_test.sh`` and sum
them with ``scripts/test_summary.sh`` against the known-issues list.

``make test`` runs every unit test, the model and venue peer self-tests, and
every top-level test except those listed in ``TOP_REGRESS`` in
``dv/top/test.mk``. ``make regress`` runs these and the ``TOP_REGRESS``
tests, and runs each random test of ``TOP_RANDOM`` again on every seed of
``TOP_SEEDS`` (2 to 5) as ``top_<build>_<test>_s<seed>``, for example
``top_small_rx_ooo_random_s2`` with ``TOP_SEED`` 2. A test in
``TOP_REGRESS`` runs there whole, with the checks and sizes that it has in
CI. A new top-level test is in CI unless it is added to ``TOP_REGRESS``.

The tests that only ``make regress`` runs are listed below with the reason
and the test that keeps the feature in CI.

.. list-table:: Top-level tests run by make regress only
   :header-rows: 1
   :widths: 30 24 46

   * - Test
     - Kind
     - Feature kept in CI by
   * - ``top_small_timer_regs``
     - millisecond timers
     - ``top_small_heartbeat``, ``top_small_tx_retry_limit``
   * - ``top_small_tx_rto_spec``
     - RTO at the reset tick step
     - ``top_small_tx_rto``
   * - ``top_small_reconnect``
     - reconnect waits
     - ``top_small_reconnect_inflight``
   * - ``top_small_reconnect_loss``
     - reconnect under loss
     - ``top_small_reconnect_inflight``
   * - ``top_small_reconnect_disabled``
     - reconnect turned off
     - ``top_small_reconnect_inflight``
   * - ``top_large_reconnect_replay``
     - replay after reconnect
     - ``top_small_reconnect_inflight``
   * - ``top_large_rx_line_rate``
     - receive at line rate
     - ``top_large_two_ports``
   * - ``top_large_event_worst``
     - worst session event rate
     - ``top_large_order_events``
   * - ``top_large_rx_ooo_random``
     - random venue loss
     - ``top_small_rx_ooo_random``
   * - ``top_large_tx_wrap_loss``
     - loss across 2^32
     - ``top_large_seq_wrap``, ``top_small_tx_rtx_loss``

1.2 Top-level simulators
------------------------

Every task of the top-level testbench opens with the Verilator metacomment
``/*verilator no_inline_task*/``. Each test and each helper is then a C++
coroutine of its own, and ``--output-split`` and ``--output-split-cfuncs``
spread the model over files of about 10,000 lines that compile in parallel.
When the tasks were inlined, the whole test set was one coroutine of about
350,000 lines, which gcc needed over 30 minutes to compile at -Os, so the
simulators were compiled at -O0. A non-inlined task that reads a module
variable draws Verilator's IMPURE warning, which the build turns off. A new
test task must carry the metacomment too.

Each simulator was built once with each set of options below
(``TOP_OPT``), with ccache off, and ran ``order_idle`` (203,400 cycles) on
its own build. The CPU figures are user and system time of the build and
Verilator's own figure for the run. The machine was shared with other
builds throughout, so the wall times are high and vary, and the CPU figures
are the ones to compare.

.. table:: Build and run cost by optimisation level (``make build/dv_top/sim_<build> TOP_OPT=<level>``, ``make top_<build>_order_idle``)

   ==================== ============ =========== =========== ==============
   Build, options       Build wall   Build CPU   Run CPU     Cycles per s
   ==================== ============ =========== =========== ==============
   Small, -O0, inlined  208 s        266 s       103.5 s     1,970
   Small, -O0           245 s        113 s       49.4 s      4,120
   Small, -O2           325 s        229 s       5.1 s       39,600
   Small, -O2, fast     483 s        203 s       4.6 s       44,700
   Large, -O2           430 s        436 s       30.2 s      6,700
   Large, -O2, fast     653 s        413 s       25.4 s      8,000
   ==================== ============ =========== =========== ==============

"Inlined" is the earlier testbench, whose tasks Verilator inlined, built
with two jobs. The other builds split the tasks, the -O0 and "fast" builds
(``--x-assign fast``) with one job and the -O2 builds with two. -O1 and -Os
and the large build at -O0 were not measured. The CI top-level tests of the
small build take 151 s of CPU at -O2 (section 1.4), so -O0 would save about
116 s of build and cost about 1,300 s of runs. The simulators are compiled at
-O2 with ``--x-assign fast``. The Verilator runtime is compiled at -O2 and
the start-up code at -O0.

1.3 Profile
-----------

Both simulators were profiled with ``perf record -e cpu-clock`` (the
machine has no hardware counters) on one short test each, and the samples
were grouped by symbol. Design evaluation is the ``_eval`` and ``_nba``
functions of the model and the Verilator runtime that they call. DPI is the
C environment, reference model and venue peer. Testbench coroutines are the
test tasks and the timing scheduler. tshark checks the capture once at the
end of each test and is counted with the run.

.. table:: Where the CPU time of one run goes

   ============================ ============ ============ =============
   Share                        Small, -O0   Small, -O2   Large, -O2
                                inlined
   ============================ ============ ============ =============
   Test                         rx_deframe   rx_deframe   order_idle
   Cycles                       78,516       78,516       203,400
   CPU time                     31.5 s       1.28 s       30.2 s
   Cycles per second            2,500        61,000       6,700
   Design evaluation            94 %         75 %         94 %
   DPI calls                    0.7 %        3.4 %        1.7 %
   Testbench coroutines         2.2 %        1.4 %        0.6 %
   pcap writing                 0.0 %        0.1 %        0.0 %
   tshark at the end            1.6 %        18 %         1.6 %
   ============================ ============ ============ =============

At -O0 the inline helpers of the generated model (``VlWide`` indexing and
the like) are calls, and they took a fifth of the time. At -O2 design
evaluation is three quarters or more of every run, and the per-cycle DPI
calls and the testbench coroutines take a few percent, so batching the DPI
calls or moving checks from every cycle to events would save at most that.
In the large build one combinational function of the out-of-order store
lookup in ``gy_tcprx`` takes 18 % of the run. ``--x-assign fast`` against
``--x-assign unique`` saved about a tenth of each run and build (section
1.2), which is within the spread of single runs on the shared machine
(``top_large_order_idle`` took 25.4 s and 31.6 s on the same simulator).
With it the 52 CI top-level tests gave the same results as before, all
passing but ``top_large_ordtab_mix``, which fails on its known issue. Every build keeps
``--x-initial unique``, and every test starts from random initial state with
``+verilator+rand+reset+2``.

1.4 CI budget
-------------

``.ci/run`` must take at most 30 minutes on 8 cores and 75 minutes on 2
cores (``taskset -c 0,1``, ``make -j2``), so its CPU sum must stay under
about 110 core-minutes, with room for the formal target (about 8
core-minutes) and for coverage instrumentation (about a quarter more
simulation time). Each component below was run alone, one job at a time,
with ccache off, on a machine shared with other builds. The figure is user
and system CPU time as given by ``/usr/bin/time`` around the make target.

.. table:: CPU time of the CI components

   ========================================= =========== =====================================
   Component                                 CPU         Make target
   ========================================= =========== =====================================
   Lint, both builds                         35 s        ``make lint``
   Elaboration, both builds                  151 s       ``make elab``
   Model and peer self-tests, with builds    6 s         ``make model_tcp`` and the others
   Unit testbench builds, 16 measured        1,259 s     each simulator file
   Unit testbench builds, 5 predicted        388 s       see the note below
   Unit tests, 223 runs                      120 s       each unit test, 10 s predicted
   Small top-level simulator and library     203 s       ``make build/dv_top/sim_small``
   Large top-level simulator                 413 s       ``make build/dv_top/sim_large``
   Top-level tests, 38 small                 151 s       each ``make top_small_*``
   Top-level tests, 14 large                 205 s       each ``make top_large_*``
   Mutants, 34 rows and one eqy proof        660 s       predicted from three rows
   Sum                                       3,590 s     60 core-minutes
   Formal, reserved                          480 s
   Coverage, a quarter of simulation         120 s
   Total                                     4,190 s     70 core-minutes
   ========================================= =========== =====================================

The unit builds are at -O0 (``UNIT_OPT`` in the Makefile) except those of
gy_frame, whose tests run for 44 s, and of gy_mac, gy_rxparse and gy_time,
which keep -O1. At -O0 a gy_csr build took 61 s against 114 s at -Os, and
its tests stayed under 2 s in all. The builds of gy_ordtab and gy_rtx are
predicted as 0.53 times their measured -Os figure, and the large gy_session
build and its 24 tests as the small ones, because they had not been measured
at -O0 when this was written.

The component table above is from an earlier tree. ``.ci/run`` itself was
timed on clean clones of the current tree with an empty HOME, with the
formal and coverage targets in the test command. The 2-core run was pinned
to cores 0 and 1 of an 8-core machine while a layout, a synthesis and the
regress-only tests ran on cores 2 to 7. The other run was pinned to cores
2 to 7 after it, while the layout and one regress seed ran on cores 0 and
1, so it stands for the 8-core budget with two cores fewer. Both figures
are upper bounds. A last run with all 8 cores and nothing else on the
machine was of the tree with only documents and the known-issue list
changed since. All three runs passed.

.. table:: Measured runs of .ci/run

   ==================================== ============ =========== ==========
   Run                                  Wall time    CPU time    Budget
   ==================================== ============ =========== ==========
   6 cores, ``taskset -c 2-7``          862 s        3,866 s     1,800 s
   2 cores, ``taskset -c 0,1``          1,921 s      3,728 s     4,500 s
   8 cores, alone                       793 s        4,416 s     1,800 s
   ==================================== ============ =========== ==========

The CPU time is user and system time from ``/usr/bin/time`` around the
script.

The CI top-level tests are those of ``TOP_SMALL`` and ``TOP_LARGE`` that
are not in ``TOP_REGRESS``, 94 of the small build and 49 of the large build
on this tree. The most costly of them in the 2-core run were
``top_large_ack_race_order`` (295 s), ``top_large_ack_race_cancel`` (159 s)
and ``top_large_tx_rto_chain`` (105 s).

1.5 Watchdogs
-------------

Every top-level test ends on the cycle watchdog of the testbench, 2,000,000
cycles unless the test raises it for its own length (at most 8,000,000
cycles), and ``+MAXCYCLES=<n>`` sets the default. At the rates of section
1.2 the longest watchdog ends within about 1,200 s of CPU in the large build,
so no test needs a watchdog of its own in ``dv/top/test.mk``, and the
wall-clock limit of 3,000 s (``TOP_TIME``) only guards a stuck machine.
The unit testbenches of gy_mac, gy_rxparse, gy_frame, gy_csr, gy_ordtab, gy_rtx,
gy_tx, gy_txsched, gy_session and the RAM wrappers end on watchdogs of their
own (a cycle count or a simulated-time limit). Those of gy_tcprx, the frame
smoke tests, the receive pair and gy_time end a test that runs past 4,000,
30,000, 15,000 and 3,200,000 cycles, about four times their longest passing
test, and ``+max_cycles=<n>`` raises the limit. A hung copy of one test of
each bench ended on its watchdog with a FAIL line.

1.6 Mutants
-----------

Each mutant row builds, in a copy of the tree, only the unit testbench that
its test needs, at -O0 with the options of the unit builds of the tree. The
compiler cache (ccache, which ``.ci/run`` installs) then returns every file
of the model that the fault leaves unchanged. Three rows of the gy_csr
testbench were run after the unchanged build with ``scripts/mutants.sh run``
and took the CPU times below. A row that finds nothing in the cache rebuilds
the whole testbench, which for gy_csr at -O0 is 59 s with three tests.
Splitting the model into more files (``--output-split 2000``) gained
nothing, so the unit builds keep Verilator's default split.

.. table:: CPU time of mutant rows with the cache warmed by the unit build

   ====== ======================== ============ ===================
   Row    Test                     CPU          Cache hits
   ====== ======================== ============ ===================
   M03    ``csr_counters_small``   29.6 s       9 of 16 compiles
   M05    ``csr_host_tx_small``    8.7 s        14 of 16
   M04    ``csr_host_rx_small``    13.0 s       14 of 16
   ====== ======================== ============ ===================

Before this change the unit builds were compiled at -Os and the copies at
-O0, so no model file could come from the cache.

1.7 Regression results
----------------------

The targets that only ``make regress`` runs (``REGRESS_TARGETS``: the tests
of ``TOP_REGRESS``, the random tests on seeds 2 to 5 and the regress
proofs, with the CI proofs again) were run on this tree with ``make -k -j2``
in one build directory, and the CI targets ran in ``.ci/run`` on the same
code (section 1.4). Every regress-only target passed except
``top_small_tx_loss_random_s5``. In its cycle 250,848 the store model held
7,263 outcomes, more than its limit of 4,096, so its check could not decide
and the test failed. It is listed in ``dv/known_issues.txt``.

.. table:: Regress-only targets on this tree

   ======================================= ============================================
   Targets                                 Result
   ======================================= ============================================
   ``TOP_REGRESS`` (9 tests)               All passed
   Random tests on seeds 2 to 5 (20 runs)  19 passed, ``top_small_tx_loss_random_s5``
                                           undecided as above
   Regress proofs (``formal_arm_deep``,    All passed
   ``formal_frame_records_deep``,
   ``formal_frame_replay``,
   ``formal_rtx_ring``,
   ``formal_rtx_stage``)
   ======================================= ============================================

1.8 Proof results
-----------------

On this tree every proof passed in the runs of section 1.7 and of
``.ci/run``. The figures below are of an earlier tree. The proofs were run with
``make BUILD_DIR=build-formal formal`` (one job) and
``make BUILD_DIR=build-formal -j2 formal-regress`` on the shared 8-core
machine, while synthesis and layout runs kept its load near 13. The results
are listed below. Wall time is the time that ``scripts/run_test.sh``
reports, and CPU time is the process time of the sby summary. A failed or
undecided proof and a time-out fail their target.

.. table:: Proof results on an earlier tree

   ================================ ================ ========== ======== ========
   Target                           Make target      Result     CPU      Wall
   ================================ ================ ========== ======== ========
   ``formal_arm``                   formal           pass       27 s     52 s
   ``formal_frame``                 formal           pass       149 s    181 s
   ``formal_frame_records``         formal           pass       49 s     52 s
   ``formal_frame_drain_verdict``   formal           pass       133 s    168 s
   ``formal_rtx``                   formal           pass       64 s     61 s
   ``formal_arm_deep``              formal-regress   pass       58 s     60 s
   ``formal_frame_records_deep``    formal-regress   pass       439 s    470 s
   ``formal_frame_replay``          formal-regress   pass       320 s    338 s
   ``formal_rtx_ring``              formal-regress   pass       65 s     68 s
   ``formal_rtx_stage``             formal-regress   pass       613 s    807 s
   ================================ ================ ========== ======== ========

``make formal`` took 456 s of CPU in all, within the 480 s reserved for it
in section 1.4. The deframer proofs now offer replayed duplicates and the
framing error of R > N. The induction of CI keeps R = N to stay near its
earlier time, and ``formal_frame_replay`` proves the same properties with
any R in regress.

``formal_rtx_stage`` ran from empty rings to depth 28 until this tree and
never finished. yices was still in step 15 after 7 minutes, and abc bmc3
had not finished step 16 after 8 minutes, because the solver time grows
steeply once the first append reaches the ring in step 13, and the staged
read of an appended byte, which depth 28 was chosen to reach, comes more
than ten steps later. The target now starts from preloaded rings
and sends no new data, so its first staged read of the watched byte is in
step 17, and it proves the read-back to depth 19, which took 807 s of the
1,200 s that its target allows on the loaded machine. Staged reads that
meet new appends are left to simulation. ``make formal-regress`` took
1,273 s of wall time with two jobs.

2 Coverage
==========

Coverage is measured on the shipped RTL (``rtl/*.sv``) from every
top-level CI test of each build. The bound checkers, the macro models, the
testbench and the cover modules are left out by
``dv/cover/gy_cover_scope.vlt``. ``make COVERAGE=1`` builds the top-level
simulators with ``--coverage-line --coverage-user`` and the cover modules
of ``dv/cover``, so the CI tests run once and each writes its own coverage
file. ``make COVERAGE=1 coverage`` runs three recorded checks.
``coverage_small`` and ``coverage_large`` merge the files of one build with
``verilator_coverage`` and fail when its line or branch figure is under
90 %. ``coverage_points`` merges the files of both builds and fails when a
cover point is hit in neither, because the cover points are items of the
test plan and not of a build. Each also fails when a coverage file or a
summary line is missing. The annotated sources
are written to ``build/coverage/small`` and ``build/coverage/large``, and
an lcov tracefile of each build beside them.

2.1 Measures
------------

Verilator counts the following points, and the figures are the share of
points hit at least once.

.. table:: Coverage measures

   ========== ==================================================================
   Measure    Points
   ========== ==================================================================
   Line       Every statement block: each always or initial block, each arm of
              an if with statements on both sides, each case item
   Branch     Each arm of an if without an else, the empty else included, and
              both arms of every conditional operator
   Cover      Each ``cover property`` of the modules in ``dv/cover``
   ========== ==================================================================

Expression coverage (``--coverage-expr``) counts the terms of every
condition and is not part of the target. The unit tests are not merged,
because a unit testbench gives each point its own hierarchy, so its points
would count beside those of the top level instead of with them.

2.2 Exclusions
--------------

Exclusions are listed in ``dv/cover/gy_cover_exclude.vlt``, one
``coverage_off`` line with its reason each, and the report counts them. An
exclusion is only a parameter branch that the other build takes or a
defensive default that cannot be reached. Code that no test reaches is
covered by a new test or removed.

2.3 Cover points
----------------

The cover points are bound to the units below.

.. table:: Cover points

   ===================== ======================================================
   Module                Points
   ===================== ======================================================
   gy_mac_cov            Receive and transmit starts on lane 0 and lane 4
   gy_frame_cov          A committed segment that ends after the first length
                         byte, a one-byte segment holding the second, three
                         heartbeats ending in one beat, a duplicate in the
                         beat of its LOGIN_ACCEPT's end, a beat of duplicates
                         only, a duplicate count written back, a cut mark
   gy_tcprx_cov          A retransmitted segment delivered from RCV.NXT over
                         delivered bytes, RCV.NXT wraparound
   gy_tcprx_ooo_cov      Store outcomes: stored, merged, trimmed, dropped,
                         drained
   gy_session_cov        The TCP state transitions of the specification
                         (18, RST and session reset included)
   gy_txsched_cov        Every refusal cause and order status, an abort in its
                         last allowed cycle with an ACK of the session queued
   gy_ordtab_cov         Every order event kind
   gy_toe_cov            A zero window received under an undecided order, an
                         RTO under an undecided order, SND.NXT wraparound
   ===================== ======================================================

2.4 Results
-----------

The figures below come from the last ``.ci/run`` of this tree, from the
coverage files of every top-level CI test of both builds. No exclusion was
needed. The line and branch figures meet the target in both builds, and
every one of the 63 cover points was hit in one build or the other.

.. table:: Coverage of the top-level CI tests

   ====================== =================== ===================
   Figure                 Small build         Large build
   ====================== =================== ===================
   Line                   95.7 % (1390/1452)  95.1 % (1607/1689)
   Branch                 93.8 % (2027/2162)  93.0 % (2287/2460)
   Exclusions             0                   0
   ====================== =================== ===================

An earlier run, before the tests below and ``tx_rto_spec`` joined CI, hit
54 of the 59 cover points. The tests that reach the missing ones are listed
below, with the cover point each was written for.

.. table:: Tests of the cover points missed in the earlier run

   ============================== ================ =========================================
   Cover point                    Test             Stimulus
   ============================== ================ =========================================
   c_rto_order_undecided          tx_rto_spec      Orders chained across the RTO expiry
   c_refuse_set_full              set_full         Four live orders whose IDs share one
                                                   set, then a fifth ID of that set
   c_abort_session                abort_session    Venue RST, with an order armed 4 cycles
                                                   after its terminate
   c_fin_wait_1_to_time_wait      fin_ack_close    Close command, and the venue answers
                                                   with one FIN+ACK segment
   c_close_wait_to_closed         close_wait_rst   Venue FIN and RST back to back, with an
                                                   order holding the port after the FIN
   ============================== ================ =========================================

The venue peer sends FIN+ACK as one segment after PEER_SET_FIN_WITH_ACK.
In ``close_wait_rst`` the engine's FIN of lower priority waits behind the
order, which keeps the session in CLOSE-WAIT until the RST retires.

The lines that are not covered are mostly the keepalive, silence,
reconnect and venue logout paths of gy_session and the shadow register
readback of gy_csr, which the regression tests outside CI (``timer_regs``,
``reconnect`` and others) reach. The unit tests are not merged.

3 Out-of-order store model
==========================

3.1 Outcomes kept by the model
------------------------------

The reference model decides the outcome of every segment taken into the
out-of-order store from the Interface Specification (section 4.9) alone. It
never reads the design's RCV.NXT or its runs. RCV.NXT moves in the model at
the verdict of a segment delivered live and at the end of a drained run, as
the specification states, and every drained run is checked against the runs
that the model holds before RCV.NXT moves.

Where the specification gives a cycle, the model uses it, and where it
gives a range, the model keeps every outcome that the range allows. Each
store word of a segment takes or finds its block in its take cycle (section
4.9.1, table Header and block takes), 3 cycles after the beat that holds its
last byte in the segment, or 4 for a word spilled by the last beat. Takes of
both ports are applied in take-cycle order, port 0 first within a cycle, so
a free block goes to the earlier take whatever the order of the bytes on
``xgmii_rx``. A word takes no block when none of its bytes is new, that is
when all of them are below RCV.NXT or held by the session at the header.

A block that a release check frees is free at the earliest 5 cycles and at
the latest SESSIONS + 8 cycles after the request. When a word needs a block
while no block is certainly free and a release is inside its range, the
model splits its state in two, one in which the release came first and the
word takes the block, and one in which the word finds no block and its
segment is dropped. Both are carried forward and checked against every later
observation. A drained run removes every outcome that did not hold its bytes
as the head of the session's first run, and an error is reported only when
no outcome holds them. Outcomes that differ only in their drop counters are
merged, keeping the lower count, and blocks are compared as a set, because
the physical block that holds a window is not visible at the ports.

A first run that RCV.NXT has passed stays one of the session's four runs and
keeps its blocks until its discard writes the runs (section 4.9.1, table
Discard of a passed first run). The discard is never a drain under way, so a
header of the session meets it as any other header. The write falls from
V + 7 on, where V is the verdict that passed the run. The model takes exactly
V + 7 when the port has no frame or session reset after the verdict and no
other session of the port is ready, draining or waiting for a discard.
Otherwise it allows any cycle up to 14 + 397k cycles after the port's last
frame or session reset, with k the number of such other sessions seen since
the verdict, and a drained run of the session closes the range at its start.
A merge of the session inside the range whose outcome the discard would
change splits the state, with the discard at least 7 cycles before the merge
in one outcome and no earlier than the merge in the other. The blocks of the
discarded run are free from 5 cycles after the earliest write to
SESSIONS + 8 cycles after the latest.

The outcomes kept are the exact set the specification allows, with the
simplifications listed in the table below. More than 4,096 outcomes at once
leave the result undecided, which fails the test. The model reports the
largest set and the number of splits in a ``MEASURE ... store_model`` line.

.. table:: Simplifications of the model

   ================================== ==========================================
   Point                              Model
   ================================== ==========================================
   Cycle in which the header is       The cycle after the first payload byte,
   parsed                             which section 4.9.1 gives for a segment
                                      without TCP options. The model is not
                                      told the tag, the start lane or the
                                      options, so where the first payload byte
                                      comes later than s + 8 it allows both
                                      s + 8 and s + 9, and an untagged frame
                                      from lane 0 with 4 to 8 option bytes is
                                      placed one cycle late. The venue peer
                                      sends no option on a data segment
   Discard of a passed first run      The specification bounds the write for
   under traffic other than           an idle port and for minimum-size frames
   minimum-size frames                only. The model keeps the range open
                                      while frames arrive and closes it
                                      14 + 397k cycles after the port's last
                                      frame. Host frames on the port and store
                                      writes that outlast their frame are not
                                      seen, for the V + 7 of an idle port too
   Two passed runs of one session     Discarded together, with one more run
                                      ahead for each run after the first
   Later takes of a frame that has    Not split. The earliest release it could
   found no block                     have taken stays possible until its own
                                      blocks are released
   A word that finds its own window's The block is kept in every outcome, which
   block inside a release range       gives the same count as a release and a
                                      new take. A take of the other port in
                                      the same cycle is not raced against it
   ================================== ==========================================

A segment that starts at or below RCV.NXT and delivers nothing, with no drain
of its session under way, is taken as refused for record room (section 4.3)
and counted as a drop. With the drain under way at its header, a segment
below the right edge of the window is taken into the store whatever its
SEG.SEQ, and only its bytes at or above RCV.NXT are merged. The outcome of
every segment is replayed 256 cycles after it arrived, once its live
delivery and the drained runs around it have been seen, so model queries
lag the ports by that time. RST and FIN acceptance read RCV.NXT in real
time from the same two events.

3.2 Store and drain tests
-------------------------

The table below lists the tests written for the store race and for drain
progress, with the figure each checks.

.. table:: Store race and drain progress tests

   =================== ======== ====================================================
   Test                Build    Check
   =================== ======== ====================================================
   ``store_race``      large    Both ports need the last free block with frames of
                                200 and 40 bytes that start in one cycle, in both
                                orders, and port 0 gets it. Then port 0 needs its
                                block 56 bytes into its segment, inside a held
                                window, and port 1 gets it. Drop counters, the immediate ACKs and the
                                drained bytes of both sessions are checked
   ``store_tie``       large    One block free. Port 1 reaches its next window with
                                a byte in lane 7 of cycle c and port 0 with a byte
                                in lane 0 of c + 1, both from lane-0 starts in one
                                cycle. Both store words take in c + 7, port 0
                                gets the block (section 4.9.1), and port 1's
                                segment is dropped and counted. The immediate
                                ACKs, CNT_DROP, the held window and segment of
                                port 0 on the stream, and port 1's retransmission
                                stored once the store empties are checked
   ``drain_line_rate`` both     First wait and drain rate (section 4.9.2, Drain
                                progress under minimum-size frames) under
                                back-to-back 64-byte frames of other sessions at
                                the 5-byte gap on every port
   ``drain_many``      both     A run of the middle session drains alone first.
                                Then ready runs of the other 5 (small) or 9
                                (large) sessions of port 0 come under the same
                                load. Each wait is at most
                                the first wait plus one run ahead per run under
                                way or begun in it, no wait exceeds the longest wait, and
                                runs follow the session order from the last one
                                served
   ``drain_rotation``  both     A held run of 1,800 bytes, which drains as two
                                runs, starts alone on each port. While its first
                                run drains, the holes of the other sessions of
                                the port are filled (4 in the small build, 5 and
                                3 in the large), so all are ready when it ends.
                                The sessions of each port must reach the stream
                                in the rotation order, which differs from
                                lowest-first and from the order of readiness.
                                Each wait is at most the first wait plus one run
                                ahead per run that the rotation puts ahead of it
   ``release_burst``   both     A killed segment of session SESSIONS - 1 takes the
                                last free block, and its merge asks for the
                                release check in cycle E. A segment of session
                                SESSIONS - 2 that needs a new block takes it in
                                E + 4 (large build), where it must be dropped and
                                counted, in E + 5 (large) or E + 6 (small), where
                                either outcome is allowed, and in E + SESSIONS + 8,
                                where it must be held and later drained. The races
                                are repeated with SESSION_CMD resets of every
                                session that has no other part, written back to
                                back from 2 or 3 cycles before E, and in the
                                large build with killed duplicates of the two
                                filling sessions every 10 cycles on both ports
   =================== ======== ====================================================

The drain figures are those of the Interface Specification, section 4.9.2,
table Drain progress under minimum-size frames. The drain rate is measured
over every 10 cycles from the first transfer of the run to 2 cycles before
its last, because the last transfer waits for a quiet cycle and can leave
the 2 free cycles before it unused. The order of ``drain_many`` is checked
against the rotation of section 4.9.2, but its stimulus gives the same order
under a lowest-first pick. ``drain_rotation`` works out its expected order
from the rule of section 4.9.2 and fails when the stimulus would give the
lowest-first order as well. Its sessions are chosen so that the search wraps
from session SESSIONS - 1 to session 0 on port 0.

In ``release_burst`` the cycle E is the terminate of the killed frame on
``xgmii_rx`` plus 6, its verdict coming 3 cycles after the terminate and its
merge 3 cycles after the verdict. The racer's take is placed from its start
character and lane by the table Header and block takes of section 4.9.1, and
every frame is checked to end where a 54-byte header without options puts
it. The outcome is read from CNT_DROP of the racer. Its bytes are then sent
again, which holds them or drops them as a duplicate, so the counters agree
with the model either way, and the drain after its hole is filled is
checked. The sessions that hold the store are below the killed frame's
session, so their killed duplicates are requests that its check waits for.
The AXI4-Lite port took the back-to-back SESSION_CMD writes one every 3
cycles. The outcomes of ``make top_large_release_burst`` and ``make
top_small_release_burst`` are listed below.

.. table:: Takes of the racer and their outcomes

   ========= ====== ================ ========== ==============================
   Build     Take   Burst            Outcome    Specification
   ========= ====== ================ ========== ==============================
   Large     E + 4  none             Dropped    Dropped
   Large     E + 5  none             Held       Either
   Large     E + 72 none             Held       Held
   Large     E + 4  from E - 2       Dropped    Dropped
   Large     E + 5  from E - 2       Held       Either
   Large     E + 6  from E - 3       Held       Either
   Large     E + 7  from E - 3       Held       Either
   Large     E + 72 from E - 2, E    Held       Held
   Small     E + 6  none             Held       Either
   Small     E + 16 none             Held       Held
   Small     E + 16 from E - 2       Held       Held
   ========= ====== ================ ========== ==============================

The bound held in every round, and in the burst rounds from E + 5 on the
block was already free at the take. A burst that exceeds the bound needs a
request of a lower session waiting in every cycle for about SESSIONS
cycles, which SESSION_CMD at one write per 3 cycles cannot give. Session
resets from timer expiries can, and the case in which the rule of section
4.9.1 then frees blocks past the bound is listed with the known issues. No
test drives it.

A drained run reaches the stream as one or more drained segments. The model
takes a drained segment of a session with no run under way as the start of a
run, under way for certain from 6 cycles before its first transfer, which is
the latest start that section 4.9.2 allows, and possibly from 5 cycles after
the session became ready. A segment at or below RCV.NXT that is not
delivered, with its header in that span or while its session is ready and
no run of it has been seen yet, is taken into the store in one outcome and
refused for record room in the other. Later segments of the session continue the
run, and each must start where the one before it ended. The run ends with
the segment that reaches the end of the first run as it stood at the start,
the segment that brings the run to 1,460 bytes or more, or a killed segment,
whose end is cancelled. RCV.NXT and the runs move only at that end, and a run
of more than 1,467 bytes is reported. Where the kept outcomes differ in the
end of the first run, each end that one of them holds counts, not only
the shortest and the longest. A segment that reaches one of these ends
ends the run, so a run that goes on past it is seen as a second run from
the new RCV.NXT.

The model does not rely on the order in which ready sessions are served.
RST and FIN acceptance move their RCV.NXT at the commit of every drained
segment instead of at the end of the run. A segment is taken as delivered
live when any of its bytes is in a live transfer, including bytes whose
lanes the deframer cleared as replayed duplicates.

A replayed duplicate keeps no lane (Interface Specification, section 5), so
where a drained segment ends among duplicates is not seen at the ports. The
last transfer may end at its group's end, at the end of the run, or hold no
byte when a header ended the segment. The model then keeps the range of
offsets the segment can have reached, from its transfer count, and moves
the deframer only over the bytes it certainly held. A later drained segment
is placed by its first kept byte, which must be the next byte the deframer
delivers, in its own lane and inside the range. When that byte is in the
segment's first transfer, the leading zero elements of ``end_type`` tell
how many duplicate ends the segment holds before it. The placed start then
narrows the range of each earlier segment of the same stretch whose end
still waits for the store model. The store model takes a segment end as
that range and ends the run at the latest end that the first run may have
had inside it, so its RCV.NXT is never behind the engine's. A run that went
on is seen as a second run, as above. The engine's RCV.NXT can then be
lower until the next run end, down to the earliest end in the range, or to
the start of the run when the segment may have ended without ending the
run, and its session can be ready or draining. In that span a segment that
delivers nothing is taken into the store in one outcome and refused for
record room in the other, and a drained segment may start anywhere from
that lowest RCV.NXT to the model's. A drained transfer whose lanes are
all duplicates is checked only through that range, so one that is lost or
added inside a stretch of duplicates is not detected. The known-issues list
records this.

3.3 Results
-----------

The store tests were run on seed 1, the test's own run, and the random tests
also on seeds 2 to 5, the ``_s<seed>`` targets of ``make regress``. Every
model self-test of ``MODEL_TESTS`` passed, ``model_rx_store_discard``
included.

.. table:: Store and drain tests on this tree

   ================================== ========== ================================
   Make target                        Result     Figure or cause
   ================================== ========== ================================
   ``top_small_rx_ooo_*`` (8 directed Passed
   tests)
   ``top_small_rx_reorder``,          Passed
   ``top_large_rx_reorder``
   ``top_large_rx_ooo_last_block``    Passed
   ``top_large_store_race``           Passed
   ``top_large_store_tie``            Passed     Both segments started in one
                                                 cycle on lane 0, and port 0 got
                                                 the block
   ``top_small_drain_line_rate``,     Passed     First wait 17 cycles, at least 5
   ``top_large_drain_line_rate``                 drained transfers in every 10
                                                 cycles
   ``top_small_drain_many``           Passed     Longest wait 306 cycles, order
                                                 3, 5, 0, 1, 2, 4
   ``top_large_drain_many``           Passed     Longest wait 1,414 cycles, order
                                                 5, 9, 0 to 4, 6 to 8
   ``top_small_drain_rotation``       Passed     Order 5, 6, 7, 0, 2, 5 against
                                                 5, 0, 2, 5, 6, 7 lowest-first,
                                                 longest wait 255 cycles
   ``top_large_drain_rotation``       Passed     Port 0 order 61, 62, 63, 0, 2,
                                                 40, 61 and port 1 order 10, 20,
                                                 33, 5, 10, against 61, 0, 2,
                                                 40, 61, 62, 63 and 10, 5, 10,
                                                 20, 33 lowest-first, longest
                                                 wait 305 cycles
   ``top_small_rx_ooo_random``,       Seeds 1 to
   ``top_large_rx_ooo_random``        5 pass
   ``top_small_tx_loss_random``,      Passed     Seed 1 only
   ``top_large_tx_loss_random``
   ``top_small_replay_reorder``,      Seeds 1 to Two drained segments placed by a
   ``top_large_replay_reorder``       4 pass     kept byte after duplicates in each
                                                 build and seed
   ================================== ========== ================================

Before the model kept a lower RCV.NXT after a run end chosen among several,
``top_large_replay_reorder`` failed in its third round. A drained segment
among duplicates ended somewhere from stream offset 79 to 103, which held
two ends that the model allowed for the first run, 92 and 97. The model
moved RCV.NXT to 97. The next live segment started at 97 and its header came
in the cycle of that drained segment's last transfer, so the model allowed
only live delivery or refusal for record room. The design had ended the run
at 92, the only end that section 4.9.2 allows because the run started before
the merge that reached 97 was written. It stored the segment (section 4.9.1)
and drained it in its next run, which no outcome of the model held.
``model_rx_store_run`` now includes this case and fails on the earlier
model with the same message.

Linked against the earlier store model, which ordered two ports by the
cycle of the byte on ``xgmii_rx`` and gave the block to port 1, the
``store_tie`` test failed on the model's outcome and on both sessions'
CNT_DROP.
In the random store tests the model kept at most 320 outcomes at once, in
``top_large_rx_ooo_random_s4``, with up to 1,443 splits per run
(``MEASURE ... store_model``), and every run ended with one outcome.

A print added to the model for one run and not kept in the tree counted 3
passed first runs in each of ``top_large_rx_ooo_random`` seeds 1 and 2.
Each discard was settled by the idle rule (V + 7) or, with one session
ahead, by its load bound, and no merge fell inside a discard range, so the
split of a merge against a due discard is checked by
``model_rx_store_discard`` alone.
