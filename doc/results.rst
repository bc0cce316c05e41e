===========================
Gauley-TOE Measured Results
===========================

These sections hold the longer notes behind the results tables of the
README. The CPU times below were measured on the earlier tree whose
top-level simulators were compiled at -O0, which ran 12 to 24 times slower
than the present -O2 build (Gauley-TOE Verification, section 1.2).

1 Transmit loss tests
=====================

The transmit loss tests below were run on the integrated tree, one or two
at a time on a shared machine. The CPU time is the figure that Verilator
reports at the end of the run. Every timeout waits at least the 1 ms
minimum RTO, which costs about 250 s of CPU on the small build and about
700 s on the large build, so no test that checks a timeout fits 300 s on
the large build.

.. list-table:: Transmit loss tests
   :header-rows: 1

   * - Test
     - Result
     - CPU time
     - Simulated time
   * - ``top_small_arm_send_limit``
     - pass
     - 143 s
     - 0.56 ms
   * - ``top_small_rtx_cut``
     - pass
     - 270 s
     - 1.1 ms
   * - ``top_small_tx_rtx_loss``
     - pass
     - 258 s
     - 1.1 ms
   * - ``top_small_tx_rto``
     - pass
     - 512 s
     - 2.4 ms
   * - ``top_large_tx_wrap_loss``
     - pass
     - 814 s
     - 1.1 ms
   * - ``top_small_tx_rto_spec``
     - pass, at tick step 64 with its orders chained across the expiry (-O2 build)
     - 25 s
     - 
   * - ``top_small_tx_loss_random``
     - pass (``make top_small_tx_loss_random``, under ``.ci/run``)
     - 106 s
     - 
   * - ``top_large_tx_loss_random``
     - pass (``make top_large_tx_loss_random``, under ``.ci/run``)
     - 76 s
     - 



2 Timer tests at a larger tick step
===================================


The timer tests write TIME_TICK_STEP after reset, 64 in the small build (a
millisecond is 48,828 cycles) and 16 in the large build (195,312 cycles),
which is the largest power of two within the step limit of the
specification, section 6.1. The model and the tests' millisecond figures
follow the step, and every check is kept. The table below gives the CPU time
that Verilator reported, before from the last CI run at the reset step and
after from runs of the make target named, two at a time on a shared machine.

.. list-table:: Timer tests at a larger tick step
   :header-rows: 1

   * - Make target
     - Step
     - CPU before
     - CPU after
     - Result
   * - ``top_small_reconnect``
     - 64
     - 1,750 s
     - 242 s
     - pass
   * - ``top_small_reconnect_disabled``
     - 64
     - 1,772 s
     - 237 s
     - pass
   * - ``top_small_reconnect_loss``
     - 64
     - 1,488 s
     - 223 s
     - pass
   * - ``top_large_reconnect_replay``
     - 16
     - 1,776 s
     - 1,099 s
     - pass
   * - ``top_small_timer_regs``
     - 64
     - 1,437 s
     - 222 s
     - pass
   * - ``top_small_config_live``
     - 64
     - 805 s
     - 136 s
     - pass
   * - ``top_small_tx_retry_limit``
     - 64
     - 594 s
     - 91 s
     - pass
   * - ``top_small_heartbeat``
     - 64
     - 559 s
     - 91 s
     - pass
   * - ``top_small_tx_rto``
     - 64
     - 455 s
     - 83 s
     - pass
   * - ``top_small_tx_rto_spec``
     - 64
     - 420 s
     - 25 s (-O2 build)
     - pass
   * - ``top_small_tx_window_armed``
     - 64
     - 364 s
     - 65 s
     - pass


``top_small_tx_rto`` scales its venue delay, given in cycles, so that the RTT
stays 589 us at the new step. ``top_small_tx_rto_spec`` failed its abort
check at step 64 because of its timing, not the design. Its arms started
500 cycles before the model's expiry and used up the cwnd room some 100
cycles before it, so no order was undecided when the timer fired. The test
now chains its orders across the expiry, each armed in cycle F - 2 of the
one before, so the expiry falls on an arm check or a go deadline check.
