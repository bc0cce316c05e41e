=============================
Gauley-TOE Verification
=============================

1 Coverage
==========

Coverage is measured on the shipped RTL (``rtl/*.sv``) from the CI
top-level tests of each build. The bound checkers, the macro models, the
testbench and the cover modules are left out by
``dv/cover/gy_cover_scope.vlt``. ``make COVERAGE=1`` builds every Verilator
simulator with ``--coverage-line --coverage-user`` and the cover modules of
``dv/cover``, so the CI tests run once and each writes its own coverage
file. ``make COVERAGE=1 coverage`` merges the files of each build with
``verilator_coverage``, prints the figures and fails when either figure of
either build is under 90 %, when a cover point of a build has no hit, or
when a coverage file or a summary line is missing. The annotated sources
are written to ``build/coverage/small`` and ``build/coverage/large``, and
an lcov tracefile of each build beside them.

1.1 Measures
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

1.2 Exclusions
--------------

Exclusions are listed in ``dv/cover/gy_cover_exclude.vlt``, one
``coverage_off`` line with its reason each, and the report counts them. An
exclusion is only a parameter branch that the other build takes or a
defensive default that cannot be reached. Code that no test reaches is
covered by a new test or removed.

1.3 Cover points
----------------

The cover points are bound to the units below.

.. table:: Cover points

   ===================== ======================================================
   Module                Points
   ===================== ======================================================
   gy_mac_cov            Receive and transmit starts on lane 0 and lane 4
   gy_frame_cov          A committed segment that ends after the first length
                         byte, a one-byte segment holding the second, three
                         heartbeats ending in one beat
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

1.4 Results
-----------

The figures below were merged by ``scripts/coverage.sh``, the script that
``make COVERAGE=1 coverage`` runs, from the coverage files of the tests
named. No exclusion was needed. The line and branch figures meet the
target in both builds, and the cover points do not.

.. table:: Coverage of the top-level tests that were run

   ====================== =================== ===================
   Figure                 Small build         Large build
   ====================== =================== ===================
   Line                   94.8 % (1324/1397)  93.3 % (1520/1629)
   Branch                 92.6 % (1913/2066)  90.8 % (2142/2358)
   Cover points hit       53 of 59            34 of 59
   Exclusions             0                   0
   Tests merged           25 of 25            10 of 10
   ====================== =================== ===================

In the small build ``tcp_states`` ran in a first version that stopped with
a failure after TIME-WAIT, because it polled a TIME-WAIT of 0 ms, before
the CLOSING reset step. The large list
has no test that refuses an arm, receives an order event, aborts an order
at its send limit or trims a stored segment, so 25 of its cover points stay
unhit until such tests join it.

The cover points that no test of either list reaches are listed below.

.. table:: Cover points not hit in either build

   ============================== ==========================================
   Cover point                    Reason
   ============================== ==========================================
   c_refuse_set_full              No top-level test fills an order-table set
   c_abort_session                No top-level test ends the login of a
                                  session under an undecided order
   c_rto_order_undecided          Reached by ``tx_rto_spec``, which is not
                                  in the lists
   c_fin_wait_1_to_time_wait      The venue peer sends its FIN after its ACK
                                  of the engine's FIN
   c_close_wait_to_closed         The engine sends its FIN at once in
                                  CLOSE-WAIT
   ============================== ==========================================

Most of the lines that are not covered in both builds are the keepalive,
silence, reconnect and venue logout paths of gy_session and the shadow
register readback of gy_csr, which the regression tests outside the lists
(``timer_regs``, ``heartbeat``, ``reconnect`` and others) reach. The large
build also misses the order-table and throttle logic that its list does not
exercise.

The coverage build was not compared with a plain build of the same tree.
``order_idle`` took 80 s of CPU in the small build with the cover modules
and 78 s with line and user coverage alone, and ``tx_window_armed`` took
51 s against 65 s for the plain build of an earlier tree in the README,
so the instrumentation cost is within the spread of a loaded machine.
