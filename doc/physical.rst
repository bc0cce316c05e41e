==============================
Gauley-TOE Physical Design
==============================

1 Design
========

Gauley-TOE is implemented on ASAP7 with the stock OpenROAD flow at one clock
of 390.625 MHz (2,560 ps). Every run, whole build or single unit, reads the
one flow configuration ``syn/config.mk`` and the one constraint file
``syn/constraints.sdc``. Synthesis uses Yosys with the slang frontend,
keeps every module above 1,000 gate equivalents as its own level of
hierarchy and maps arrays over 4,096 bits to the platform's fakeram and
fakeregfile macros through the RAM wrappers. Layout is timed at two
corners: WC, with the slow (SS) libraries, and BC, with the fast (FF)
libraries. Both corners read the macro libraries as well.

The small build has 412,024 standard cells and the large build over
920,000. Both are far past the 40,000 cells up to which the flow is run on a
block whole, so layout runs unit by unit at the small build's parameters.
A unit that is itself past 40,000 cells is laid out at a reduced size,
which the layout table states.

The make targets are listed below.

====================================================== ======================================
Target                                                 Action
====================================================== ======================================
``make synth``                                         Synthesis of the large build, timed at WC
``make synth-small``                                   Synthesis of the small build, timed at WC
``make synth SYNTH_TOP=u SYNTH_PARAMS="..."``          Synthesis of unit ``u`` alone
``make pnr-synth-u``                                   Synthesis of unit ``u`` at its layout size
``make pnr-u``                                         Layout of unit ``u``, then its sign-off check
``make pnr``                                           Layout of every unit
``make gate``                                          Gate-level reset check of the unit netlists
====================================================== ======================================

2 Timing constraints
====================

2.1 Clock and exceptions
------------------------

``clk`` is the only clock, with a period of 2,560 ps. The constraints hold a
single timing exception, listed below.

========================== =====================================================
Exception                  Reason
========================== =====================================================
False path from ``rst_n``  The reset is asynchronous and enters through
                           ``gy_rst_sync`` only. Its release from the
                           synchronizer is timed as an ordinary path.
========================== =====================================================

2.2 Port delays
---------------

Every neighbour of the engine runs on ``clk``, so every port is given a
maximum and a minimum delay against it. The maximum is the share of the
period spent outside the engine or outside the unit. The minimum input
delay is the fastest clock-to-output of a small register at the fast corner
(13 ps in the FF library, rounded up to 15 ps). The minimum output delay is
minus the hold time of the capturing register at the fast corner (up to
20 ps), with no credit for the wire to it. A unit laid out alone sees its
ports to other units with the unit budget.

The budgets are listed below.

=================== ====================== ========= ========= ======= ========
Ports               Neighbour              In max    Out max   In min  Out min
=================== ====================== ========= ========= ======= ========
``xgmii_*``         PCS, same clock        640 ps    640 ps    15 ps   -20 ps
``ord_*``,          Strategy and risk      768 ps    768 ps    15 ps   -20 ps
``dec_*``           logic
``s_axil_*``,       Host interconnect      896 ps    896 ps    15 ps   -20 ps
``host_*``, ``irq``
``time_in``         Time unit              512 ps    --        15 ps   --
Unit to unit        Neighbouring unit      768 ps    768 ps    15 ps   -20 ps
=================== ====================== ========= ========= ======= ========

The PCS drives and captures its lanes in registers beside the engine, so
only clock-to-output, setup and a short route are spent outside. The
strategy logic registers its requests and stream accepts but can decode
them ahead of the engine, so it gets the share of a neighbouring unit. The
AXI4-Lite and AXI4-Stream ports reach the host interconnect across the die,
so the route outside takes the largest share. The time unit drives
``time_in`` from its counter register. A port between units gets the share of
a neighbour's register and its output logic, so a path through two units
fits one period.

3 Synthesis
===========

3.1 Unit sizes
--------------

Each unit was synthesized alone at the size at which it is laid out, with
the same configuration and constraints (``make pnr-synth-u``). The cell
counts below decide which units are laid out at the small build's
parameters and which at a reduced size.

============ ========================= ======== ======= ===================== ===========
Unit         Parameters                Cells    Flops   Macros                Area (um2)
============ ========================= ======== ======= ===================== ===========
gy_time      PORTS 1                   5,256    628     --                    720
gy_mac       defaults                  6,542    370     --                    880
gy_rxparse   PORTS 1, SESSIONS 8       9,925    1,492   --                    1,430
gy_txsched   PORTS 1, SESSIONS 8       27,604   3,507   1 fakeregfile 128x64  3,854
gy_frame     SESSIONS 8                36,164   5,337   8 fakeregfile 128x64  7,066
gy_csr       PORTS 1, SESSIONS 8,      36,711   6,590   3 fakeregfile 128x64  5,972
             ORDERS 512
gy_rtx       PORTS 1, SESSIONS 8       39,190   5,916   4 fakeram7 256x256    16,314
gy_ordtab    PORTS 1, SESSIONS 8,      26,982   4,561   32 fakeregfile 128x64 12,778
             ORDERS 512
gy_txspec    SESSIONS 8, PORT 0        73,857   11,469  8 fakeregfile 128x64  12,131
gy_session   PORTS 1, SESSIONS 8       78,412   16,643  --                    11,817
gy_tcprx     PORTS 1, SESSIONS 8,      91,053   9,211   4 fakeregfile 128x64  12,613
             OOO_BYTES 4096
============ ========================= ======== ======= ===================== ===========

Cells count standard cells only, and the area includes the macros.

gy_txspec is past 40,000 cells at the small size, and no parameter brings
it below. Three RAMs of 4,096 bits or less are built in flops by the RAM
wrapper: the append buffer (21,421 cells) and the two header template
halves (10,844 and 10,810 cells). Only the template halves shrink with
SESSIONS, and the rest of the unit alone is 52,203 cells. gy_txspec has
therefore not been laid out.

gy_session is past 40,000 cells as well. Its session-context RAM is built
in flops (21,548 cells) for the same reason, and the rest of the unit
(56,864 cells) holds the per-session hot fields and the event pipeline.
A reduced size with fewer sessions has not been synthesized, so gy_session
has not been laid out either.

gy_tcprx is the largest unit at the small size. Its out-of-order store
gy_tcprx_ooo is 53,908 cells even at 8 sessions and 16 blocks, for the
reasons given for the large size in section 3.2. It has not been laid
out.

3.2 Mapping time of gy_tcprx_ooo at the large size
--------------------------------------------------

The last large-build synthesis stopped in technology mapping of
gy_tcprx_ooo. The unit was therefore synthesized alone at the large size
(``make synth SYNTH_TOP=gy_tcprx_ooo SYNTH_PARAMS="PORTS 2 SESSIONS 64
OOO_BYTES 16384"``) with a limit of one hour, and a second run of the same
flow script printed the cell statistics after each major command and stopped
before ABC. Both ran on a machine loaded with about 20 runnable processes on
8 cores, so each got about a fifth of a core, and CPU times are given with
the wall times.

The steps and the cells of the unit's own top level are listed below. The
submodules that synthesis keeps apart (two drain engines of 11,598 cells,
two write queues of 4,696 cells and the store RAM wrapper) stay small.

============================================ ========= ========== =============
Step                                         Wall      CPU        Cells after
============================================ ========= ========== =============
Coarse synthesis, hierarchy kept             222 s     --         10,899 word-level
Coarse synthesis again, with flattening      175 s     --         10,899 word-level
Fine synthesis (techmap and opt)             614 s     --         378,501 gates
``opt -purge``                               194 s     --         378,501 gates
Flop mapping and ``opt``                     330 s     --         426,965 in all
Yosys before ABC, whole                      1,608 s   320 s      --
ABC on the flat gy_tcprx_ooo module          > 2,300 s > 380 s    not finished
============================================ ========= ========== =============

The 378,501 gates of the unit's top level (167,797 multiplexers, 93,446 AND,
54,533 OR and 33,923 XOR gates, 23,627 flops) go to ABC as one netlist and
through its five rounds of restructuring and mapping. Most of them come from
the held-run table, which is 64 sessions of four runs (260 bits) in flops.
It has seven 64-to-1 read ports (the merge pipeline of each port, the drain
end of each port, the release check and the drain pick of each port) and a
write select per session from two merges, two drain ends and the session
reset. Counted by bits, the read ports make about 84,000 of the
multiplexers and the write selects about 70,000. The rest is mostly the 64
per-session subtractors that compare the first run with RCV.NXT every
cycle, the 256 window compares of the block release check and four
64-block tag lookups.

4 Layout
========

4.1 Flow settings
-----------------

Each unit is placed at 40% core utilization with a placement density of
0.55, with the flow's own clock tree synthesis, timing repair after
placement, clock tree and global route, and detailed routing with antenna
repair. Timing after routing uses parasitics extracted by OpenRCX with the
platform's rules. Hold is repaired by the flow at both corners together.

``make pnr-u`` runs the flow to its final report and then
``scripts/pnr_check.sh``. The flow's final report step also runs
``syn/signoff.tcl``, which writes the routing state (``design_is_routed``)
and the worst setup and hold slack of each corner to
``6_gy_signoff.rpt``. The check fails when a report or one of its sections
is missing, when it meets a line it cannot place, when a net is unrouted,
when the router's DRC count is not zero, or when any of the four slacks
(setup and hold at WC and at BC) is negative.

4.2 Results
-----------

The per-unit layout results are listed below. Every unit is laid out at
the small build's parameters. gy_txspec, gy_session and gy_tcprx are past
40,000 cells (section 3.1) and are not laid out until their flop RAMs and
held-run table are restructured. Setup is read at WC and hold at BC from
``6_gy_signoff.rpt``, and the DRC count is the router's.

========== ================= ======= ========= ========== ========= ===== ================
Unit       Size              Cells   Area      Setup WC   Hold BC   DRC   Make target
========== ================= ======= ========= ========== ========= ===== ================
gy_time    PORTS 1           7,753   881 um2   +613.7 ps  +11.0 ps  0     ``make pnr-gy_time``
gy_mac     defaults          7,569   939 um2   +415.7 ps  +13.4 ps  0     ``make pnr-gy_mac``
========== ================= ======= ========= ========== ========= ===== ================

Both units were routed with every net and passed ``scripts/pnr_check.sh``.
At the other corners the worst setup slack is +1,255.7 ps (gy_time) and
+1,164.2 ps (gy_mac) at BC, and the worst hold slack +23.5 ps and +35.2 ps
at WC.

Both units were placed and routed without a hold margin. The 20 ps hold
margin of ``syn/config.mk`` was added after their hold repair had run,
because +1.7 ps of hold on gy_time after global routing left no room for
the change from the global-route estimate to extracted parasitics. The
layout of gy_txsched was started and stopped before its routing. The other
units (gy_frame, gy_ordtab, gy_rxparse, gy_rtx and gy_csr) have not been
laid out.

5 Gate-level reset check
========================

``make gate`` simulates synthesized unit netlists in Icarus Verilog with the
ASAP7 RVT cell models and the macro simulation models. Every flop, the
clock and the reset start unknown. Reset is asserted after the first clock
edge and held for 8 cycles, and the run goes on for 432 cycles after its
release with every input idle. The check fails when any control output
listed below is unknown in any cycle from the first edge in reset to the
end.

The units, the control outputs checked and the results are listed below.
Each unit netlist is the synthesized netlist of ``make pnr-synth-u``.

========== ================================================================ ======
Unit       Control outputs checked                                          Result
========== ================================================================ ======
gy_mac     ``xgmii_tx_ctrl``, receive beat and end valids, start marks to   Pass
           gy_time, ``mac_txspec_ready``, receive and transmit counter
           events
gy_txsched ``ord_arm_ready``, ``ord_refuse_valid``, ``ord_start_valid``,    Pass
           ``ord_status_valid``, retransmit and host grants, late and go
           valids to gy_txspec, order-table arm take
gy_csr     ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,         Pass
           ``s_axil_arready``, ``s_axil_rvalid``, ``irq``,
           ``host_rx_tvalid``, ``host_tx_tready``, host request,
           ``csr_init_done``
gy_frame   ``dec_tvalid``, ``dec_tlast``, record valids, init done          Pass  
gy_ordtab  ``ord_evt_valid``, record ready, sweep done, init done           Pass   
========== ================================================================ ======

A copy of the gy_mac testbench that leaves ``rst_n`` unknown instead of
asserting it fails with 3,472 unknown samples, so the check does see an
unknown output. The make target of every row is ``make gate``
(``make gate-gy_mac`` for one unit).

The whole small build is not simulated at gate level, and no top-level test
runs on a netlist. The unit testbenches drive their neighbours' ports with
constants, so the check covers each unit's own reset and not the start-up
order between units.

6 Not run
=========

``make synth`` and ``make synth-small`` were not run on this tree, so
there are no whole-build figures and the chip-level paths between units
(the record FIFO pop through the bank hash into gy_ordtab, the key RAM
through the arm checks into gy_txspec, the drain-end selection and the tag
check on the retransmission grant) are not timed. gy_tcprx_ooo at the large
size did not finish technology mapping (section 3.2). No netlist was run
against a top-level test.
