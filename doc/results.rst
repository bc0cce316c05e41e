===========================
Gauley-TOE Measured Results
===========================

These sections hold the longer notes behind the results tables of the
README. Every CPU time is the figure that Verilator reports at the end of
the run, with the simulators compiled at -O2 (Gauley-TOE Verification,
section 1.2). The CI tests were run by ``.ci/run`` of this tree, whose
simulators carry the coverage instrumentation, and the tests that only
``make regress`` runs by a run of those targets on the same tree
(Gauley-TOE Verification, section 1.7). The simulated time is the figure
of Verilator's closing line, which it rounds.

1 Transmit loss tests
=====================

Every test that checks a timeout waits at least the 1 ms minimum RTO.
About 1 ms of simulated time took 13.5 s of CPU in the small build
(``top_small_rtx_cut``) and 35.8 s in the large build
(``top_large_tx_wrap_loss``).

.. list-table:: Transmit loss tests
   :header-rows: 1

   * - Test
     - Run
     - Result
     - CPU time
     - Simulated time
   * - ``top_small_arm_send_limit``
     - ``.ci/run``
     - pass
     - 6.7 s
     - 561 us
   * - ``top_small_rtx_cut``
     - ``.ci/run``
     - pass
     - 13.5 s
     - 1 ms
   * - ``top_small_tx_rtx_loss``
     - ``.ci/run``
     - pass
     - 13.6 s
     - 1 ms
   * - ``top_small_tx_rto``
     - ``.ci/run``
     - pass
     - 4.2 s
     - 316 us
   * - ``top_large_tx_wrap_loss``
     - regress
     - pass
     - 35.8 s
     - 1 ms
   * - ``top_small_tx_rto_spec``
     - ``.ci/run``
     - pass
     - 1.9 s
     - 141 us
   * - ``top_small_tx_loss_random``
     - ``.ci/run``
     - pass
     - 14.0 s
     - 1 ms
   * - ``top_large_tx_loss_random``
     - ``.ci/run``
     - pass
     - 10.3 s
     - 163 us

2 Timer tests at a larger tick step
===================================

The timer tests write TIME_TICK_STEP after reset, 64 in the small build (a
millisecond is 48,828 cycles) and 16 in the large build (195,312 cycles),
which is the largest power of two within the step limit of the
specification, section 6.1. The model and the tests' millisecond figures
follow the step, and every check is kept.

The table below gives the CPU time of each test. The first figure is from a
CI run of an earlier tree at the reset step, whose simulators were compiled
at -O0. The second is from the runs of this tree named above, so the two
differ by the step and by the optimisation level together.

.. list-table:: Timer tests at a larger tick step
   :header-rows: 1

   * - Make target
     - Step
     - CPU at the reset step, earlier tree, -O0
     - CPU on this tree
     - Run
     - Result
   * - ``top_small_reconnect``
     - 64
     - 1,750 s
     - 5.2 s
     - regress
     - pass
   * - ``top_small_reconnect_disabled``
     - 64
     - 1,772 s
     - 5.0 s
     - regress
     - pass
   * - ``top_small_reconnect_loss``
     - 64
     - 1,488 s
     - 4.9 s
     - regress
     - pass
   * - ``top_large_reconnect_replay``
     - 16
     - 1,776 s
     - 48.3 s
     - regress
     - pass
   * - ``top_small_timer_regs``
     - 64
     - 1,437 s
     - 4.6 s
     - regress
     - pass
   * - ``top_small_config_live``
     - 64
     - 805 s
     - 6.6 s
     - ``.ci/run``
     - pass
   * - ``top_small_tx_retry_limit``
     - 64
     - 594 s
     - 5.2 s
     - ``.ci/run``
     - pass
   * - ``top_small_heartbeat``
     - 64
     - 559 s
     - 4.7 s
     - ``.ci/run``
     - pass
   * - ``top_small_tx_rto``
     - 64
     - 455 s
     - 4.2 s
     - ``.ci/run``
     - pass
   * - ``top_small_tx_rto_spec``
     - 64
     - 420 s
     - 1.9 s
     - ``.ci/run``
     - pass
   * - ``top_small_tx_window_armed``
     - 64
     - 364 s
     - 3.0 s
     - ``.ci/run``
     - pass

``top_small_tx_rto`` scales its venue delay, given in cycles, so that the RTT
stays 589 us at the new step. ``top_small_tx_rto_spec`` chains its orders
across the expiry, each armed in cycle F - 2 of the one before, so the
expiry falls on an arm check or a go deadline check. Arms started at a
fixed distance before the expiry would use up the cwnd room before it at
this step and leave no order undecided when the timer fires.
