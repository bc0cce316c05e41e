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

The small build has 426,010 cells (``make synth-small``, section 3.1),
far past the 40,000 cells up to which the flow is run on a block whole, so
layout runs unit by unit at the small build's parameters. A unit that is
itself past 40,000 cells is laid out at a reduced size.

The make targets are listed below.

====================================================== ======================================
Target                                                 Action
====================================================== ======================================
``make synth``                                         Synthesis of the large build, timed at WC
``make synth-small``                                   Synthesis of the small build, timed at WC
``make synth-paths-small``                             Paths between units of the small build
``make synth-paths-large``                             Paths between units of the large build
``make synth SYNTH_TOP=u SYNTH_PARAMS="..."``          Synthesis of unit ``u`` alone
``make pnr-synth-u``                                   Synthesis of unit ``u`` at its layout size
``make pnr-u``                                         Layout of unit ``u``, then its sign-off check
``make pnr``                                           Layout of every unit
``make gate``                                          Gate-level reset check of the unit netlists
``make gate-gy_toe_small``                             Gate-level reset check of the small build
``make gate-flat-small``                               Small netlist flattened to gates
``make gate-top_small_t``                              Top-level test ``t`` on the small netlist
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
False path from ``rst_n``, The reset is asynchronous and enters through
whole engine only          ``gy_rst_sync`` only. Its release from the
                           synchronizer reaches the reset pins as an ordinary
                           path, timed by recovery and removal checks wherever
                           those are on. A unit laid out alone has no
                           synchronizer, and its ``rst_n`` is the
                           synchronizer's registered output, so there it keeps
                           the unit budget and is timed.
========================== =====================================================

Recovery and removal checks are off in the timing after synthesis, because
the reset is not yet buffered. The layouts of gy_txsched, gy_txspec and gy_rtx in
section 4.2 time ``rst_n`` as an input of the unit, with recovery and removal
checked at both corners. The other layouts of section 4 ran on trees whose
constraints applied the false path in every unit as well, and no figure in
this document times the release from ``gy_rst_sync`` in the whole engine.

2.2 Port delays
---------------

Every neighbour of the engine runs on ``clk``, so every port is given a
maximum and a minimum delay against it. The maximum is the share of the
period spent outside the engine or outside the unit. Both minimum figures
come from the RVT register library at the fast corner and are applied at
both corners.

The fastest clock-to-output of any register in the FF library is 32 ps
(DFFHQNx1 with a 5 ps clock transition and the smallest load). The minimum
input delay is 15 ps, below that figure, so that 17 ps is left for skew
between a neighbour's clock and the reference flop. The minimum output delay
is minus the hold time of the capturing register, which in the FF library is
at most 18.3 ps with transitions up to 40 ps on both pins (DFFASRHQNx1).
It is rounded to -20 ps, with no credit for the wire to the register. At WC
the hold time rises to 32 ps, but no register's clock-to-output there is
below 69 ps, so the same figures serve that corner.

The budgets are listed below. A unit laid out alone sees its ports to other
units with the unit budget.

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
``rst_n`` of a unit Reset synchronizer     768 ps    --        15 ps   --
=================== ====================== ========= ========= ======= ========

The input share is spent outside on the neighbour's clock-to-output, logic
and route, and the output share on the route, the neighbour's logic and its
setup. The PCS drives and captures its lanes in registers beside the engine,
so only clock-to-output or setup and a short route are spent outside. The
strategy logic registers its requests, stream accepts and the engine's
responses, but can decode them ahead of its registers, so it gets the share
of a neighbouring unit. The AXI4-Lite and AXI4-Stream ports reach the host
interconnect across the die, so the route outside takes the largest share.
The time unit drives ``time_in`` from its counter register. A port between
units gets the share of a neighbouring unit's register and the logic on its
side. Every unit is laid out against that same share, so the unit layouts
alone do not show that a path through two units fits one period. Those paths
are timed on the whole netlist (section 3.4).

Every port delay is given against the clock at one flop of the block laid
out, the first in name order with the macros left out
(``set_input_delay -reference_pin``), not against the ideal clock edge. A
neighbouring register sits on the same balanced clock tree as the block's
own, so its clock arrives with about the same insertion delay. Before clock
tree synthesis the clock is ideal and the reference changes nothing, so the
synthesis figures are the same either way. After it, a delay against the
ideal edge would charge the whole insertion delay to every input hold check
and credit it to every input setup check. In gy_ordtab that delay is
488 ps at WC and 342 ps at BC, and the first layout with the delays against
the ideal edge stopped in hold repair (section 4.3). Skew between a
neighbour's clock and that of the reference flop is not modelled beyond the
17 ps left in the minimum input delay.

3 Synthesis
===========

3.1 Small build
---------------

The whole small build of this tree was synthesized and timed at WC before
placement (``make synth-small`` with two cores, ``ORFS_CORES=2``, then
``make synth-paths-small``). OpenSTA read the netlist with the slow
libraries and the macro libraries, with ideal clocks and with recovery and
removal checks off, because the reset is not yet buffered. The build has
426,010 cells, of which 60 are macros (4 fakeram7 256x256 and 56
fakeregfile 128x64), 65,657 flops and no latch. The run record is listed
below. The machine was shared with other builds and tests.

================================= =========== ======== ===========
Step                              Wall time   CPU      Peak memory
================================= =========== ======== ===========
Yosys (``1_2_yosys``)             10 min 25 s 627 s    1.3 GB
``make synth-small``, whole       11 min 43 s --       1.8 GB
================================= =========== ======== ===========

The figures of each unit are listed below. Cells (macros included) and
flops are counted on the netlist by OpenSTA, and the slack is that of the
worst path ending in the unit. Synthesis flattens gy_txsched, gy_rtx,
gy_rxparse, gy_mac and gy_rst_sync into gy_toe with dotted instance names,
and their cells are counted by that name. gy_ordtab is kept as its own
level. The row gy_toe holds the glue logic left at the top and the paths
that end on a top-level output.

============ ======== ======= ======= =========== ===================================
Unit         Cells    Flops   Macros  Setup, WC   Start of the worst path
============ ======== ======= ======= =========== ===================================
gy_rst_sync  2        2       0       +2,430.8 ps gy_rst_sync
gy_time      4,932    628     0       +1,146.5 ps gy_time
gy_mac       6,658    386     0       +670.2 ps   ``ord_arm``, through gy_txsched and
                                                  gy_txspec
gy_rxparse   9,975    1,492   0       +1,323.4 ps gy_mac
gy_tcprx     81,375   8,738   4       +682.1 ps   gy_session
gy_frame     35,861   5,337   8       +799.4 ps   gy_frame
gy_session   79,461   16,699  0       +927.4 ps   gy_session
gy_ordtab    29,383   4,853   32      +1,325.2 ps gy_ordtab
gy_txsched   27,979   3,510   1       +1,061.9 ps ``ord_arm``
gy_txspec    73,288   11,473  8       +611.4 ps   ``ord_arm``, through gy_txsched
gy_rtx       39,909   5,948   4       +1,229.6 ps ``ord_arm``, through gy_txsched
gy_csr       36,690   6,590   3       +537.0 ps   ``ord_arm``, through gy_txsched and
                                                  gy_txspec
gy_toe       497      1       0       +495.7 ps   ``s_axil_awaddr``, through gy_csr
============ ======== ======= ======= =========== ===================================

Every slack is positive at 2,560 ps. The worst path of the build runs port
to port, from ``s_axil_awaddr[14]`` to ``s_axil_awready`` through the write
address decode of gy_csr, with +495.7 ps. The worst path through more than
one unit starts at ``ord_arm[132]``, passes the arm checks and the port
arbiter of gy_txsched and the frame assembler of gy_txspec, and ends at the
read enable of the host transmit queue macro of gy_csr, with +537.0 ps. The
worst paths into gy_txspec and gy_mac start at the same input, take the
same way through gy_txsched into the frame assembler, and end at a header
template register of gy_txspec (``u_tpl/u_hdr_even/rdata[0]``) and at
``mac_txspec_lane4`` of gy_mac. The one into gy_tcprx starts at the session
reset valid register of gy_session (``session_tcprx_reset_valid``) and
passes the drain engine, the merge and the run table of the out-of-order
store into the ready flag of a run table row.

gy_txspec, gy_session and gy_tcprx are each past 40,000 cells at the small
build's size. gy_txspec is laid out at a reduced size (sections 4.2 and
4.4), and gy_session and gy_tcprx have no size below 40,000 cells.

3.2 Large build
---------------

The whole large build was synthesized and timed in the same way
(``make synth``, with two cores for ABC). Yosys took 40 min 42 s of wall
time and 2,465 s of CPU with a peak of 3.8 GB, and the whole target
44 min 42 s with a peak of 5.9 GB, on a machine shared with other builds.
The build has 1,463,863 cells, of which 388 are macros (32 fakeram7
256x256, 334 fakeregfile 128x64 and 22 fakeregfile 64x64), 154,607 flops
and no latch. The figures of each unit are listed below.

==================== ========= ======= ======= =========== ======================================
Unit                 Cells     Flops   Macros  Setup, WC   Start of the worst path
==================== ========= ======= ======= =========== ======================================
gy_rst_sync          2         2       0       +2,430.8 ps gy_rst_sync
gy_time              9,390     1,090   0       +1,052.6 ps gy_toe
gy_mac, port 0       6,399     386     0       +120.8 ps   gy_csr
gy_mac, port 1       6,869     386     0       +294.8 ps   gy_csr
gy_rxparse           52,279    7,800   0       +1,258.9 ps gy_mac of port 1
gy_tcprx             461,885   33,386  16      +363.6 ps   gy_session
gy_frame, port 0     21,647    2,480   14      +649.0 ps   gy_frame
gy_frame, port 1     21,690    2,480   14      +747.8 ps   gy_frame
gy_session           179,789   34,075  8       +962.2 ps   gy_session
gy_ordtab            145,055   21,341  256     +1,277.4 ps gy_ordtab
gy_txsched           179,537   11,232  8       +527.7 ps   gy_csr
gy_txspec, port 0    96,542    9,165   16      -6.7 ps     gy_csr
gy_txspec, port 1    96,817    9,166   16      +91.4 ps    gy_csr
gy_rtx               115,043   12,000  32      +668.8 ps   gy_rtx
gy_csr               70,912    9,617   8       +135.6 ps   gy_csr
gy_toe               7         1       0       +569.9 ps   gy_toe
==================== ========= ======= ======= =========== ======================================

One path misses the clock at WC before placement, by 6.7 ps. It starts at
the template write register ``u_csr/u_regs/csr_tpl_wr[34]`` (bit 2 of the
template word index) and ends in the header template forwarding register
``g_port[0].u_txspec/u_tpl/hdr_fwd_data_q[22]``, through the arm checks of
gy_txsched (``u_txsched/u_arm``), the port arbiter and the grant decode of
gy_txspec (``u_asm``). The register has only an inverted output, and one
INVx1 cell restores the true value for 29 loads. With no buffer inserted
before placement that cell takes 579.2 ps of the 2,557.2 ps arrival. The
same start reaches port 1's gy_txspec with +91.4 ps, port 0's gy_mac with
+120.8 ps and the host transmit queue of gy_csr with +135.6 ps. In the
small build the named paths from the same kind of register have +882.6 ps
or more (section 3.3), where the word index drives fewer loads. The
earlier synthesis of this build, of a tree before the mends of gy_txspec,
gy_txsched and five other units, had +70.2 ps on the same path, ending in
port 1's gy_txspec. The build was not placed whole, so no timing after
buffering exists for the path, and the RTL was not changed for it.

The worst path into gy_tcprx starts at a session event register of
gy_session (``session_csr_event_session[4]``) and ends at a ready bit of
the out-of-order run table, with +363.6 ps.

gy_tcprx_ooo, the out-of-order store, was also synthesized alone at the
large size (``make synth SYNTH_TOP=gy_tcprx_ooo SYNTH_PARAMS="PORTS 2
SESSIONS 64 OOO_BYTES 16384"``), in 35 min of Yosys wall time and 888 s of
CPU with a peak of 1.3 GB. Alone, every input is given the unit budget of
768 ps (section 2.2). The earlier worst path of the unit, -17.3 ps from
``ooo_beat`` through the block tag lookup and the allocation into the
enable of the tag fields, is gone: the tag fields of a free block are now
loaded in every cycle and only the valid bit waits for the allocation, and
the same input reaches its worst endpoint (``u_tags/pend_port_q``) with
+167.0 ps. The worst path of the unit alone is now -174.9 ps, from
``reset_session`` through the reset check of the port 0 drain engine, the
merge of port 0, the run table read and the merge compare into the ready
bit of a run table row (``u_runs/g_row[22].u_row/ready``), followed by
-24.4 ps on the same start into ``end_check_ready`` of the merge. In the
whole build ``reset_session`` is a register output of gy_session
(``session_tcprx_reset_session``), which leaves about 700 ps of the 768 ps
budget unused, and the same path into gy_tcprx is timed in the whole-build
figures above. The path has not been restructured.

3.3 Paths between units
-----------------------

The paths between units were timed on the same netlists
(``make synth-paths-small`` and ``make synth-paths-large``, both on this
tree) with OpenSTA's
``find_timing_paths`` and ``report_checks -through`` on the ports of the
modules that synthesis keeps. Each row gives the worst path through the
pins named.

The paths are listed below with their figures in the small build.

=========================== ===================================== ============================== ============
Path                        Pins crossed                          Units, start to end            Setup, WC
=========================== ===================================== ============================== ============
Record FIFO head into       ``frame_ordtab_rec*`` into the bank   gy_frame, gy_ordtab, gy_frame  +1,679.6 ps
gy_ordtab                   pipeline
Record pop back into the    ``ordtab_frame_rec_ready`` into       gy_ordtab, gy_frame            +1,592.7 ps
FIFO                        gy_frame
Key RAM through the arm     ``key_new_rdata``, ``key_orig_rdata`` gy_ordtab, gy_txsched,         +755.4 ps
checks                      into the gy_ordtab arm stage          gy_txspec, gy_mac
Arm response into           ``ordtab_txsched_arm_rsp`` into       gy_ordtab, gy_txsched,         +755.4 ps
gy_txspec                   gy_txsched, then ``txsched_txspec_*`` gy_txspec, gy_mac
                            into gy_txspec
Schedule into gy_txspec     ``txsched_txspec_*`` into gy_txspec   ``ord_arm``, gy_txsched,       +537.0 ps
                                                                  gy_txspec, gy_csr
Drain-end selection         ``drain_end*`` of the first           gy_session, gy_tcprx           +682.1 ps
                            gy_tcprx_ooo drain
Staged segment into the     ``rtx_txsched_stage*`` into the port  gy_rtx, gy_txsched, gy_txspec, +822.1 ps
grant                       arbiter                               gy_csr
VLAN tag check on the       ``arm_port_vlan*`` into the port      gy_csr, gy_txsched, gy_txspec, +882.6 ps
retransmission grant        arbiter                               gy_csr
Retransmission grant to     ``txsched_rtx_grant``,                ``ord_arm``, gy_txsched,       +1,229.6 ps
gy_rtx                      ``txsched_rtx_discard``               gy_rtx
=========================== ===================================== ============================== ============

The start and end of each path are named below.

=========================== ======================================================================
Path                        Start and end in the small build
=========================== ======================================================================
Record FIFO head            ``g_port[0].u_frame/u_rec/u_app_fifo/g_ram.held_q[0]`` to
                            ``g_port[0].u_frame/u_rec/u_app_fifo/g_ram.fetch_ptr_q[8]``
Record pop                  ``u_ordtab/u_arm/cb_issue_ptr_q[1]`` to the same FIFO read pointer
Key RAM and arm response    read data 43 of ``u_ordtab/g_bank[0].g_way[1].u_key_b`` to
                            ``g_port[0].u_mac.u_tx/xgmii_tx_data[24]``
Schedule into gy_txspec     ``ord_arm[132]`` to the read enable of the host transmit queue
                            macro of gy_csr (``u_csr/u_txq.g_port[0].u_store``)
Drain-end selection         ``u_session/session_tcprx_reset_valid`` to
                            ``u_tcprx/u_ooo/u_runs/g_row[3].u_row/ready``
Staged segment              ``u_rtx.g_port[0].u_stage/seg_start_q[2]`` to the same read enable
VLAN tag check              ``u_csr/u_regs/csr_tpl_wr[33]`` to the same read enable
Retransmission grant        ``ord_arm[132]`` to ``u_rtx.g_port[0].u_stage/state_q[2]``
=========================== ======================================================================

The key RAM path and the arm response path are the same path, and so is
the path through the arm response into the arm checks alone. In the
small build there is one order-table bank, so the record FIFO feeds the
bank pipeline directly and the bank hash is only the set index fold in the
pipeline.

The same paths in the large build (``make synth-paths-large``, 2 min
9 s with a peak of 5.0 GB) are listed below. The large build has two
order-table banks behind the record dispatcher, so the record path through
the bank hash is timed there on its own.

=============================== ============ ===================================================================
Path                            Setup, WC    Start and end in the large build
=============================== ============ ===================================================================
Record into gy_ordtab           +1,703.9 ps  a queue count of the record dispatcher (``u_ordtab/g_disp.u_disp``)
                                             to another
Record pop into the FIFO        +1,415.4 ps  ``g_port[0].u_frame/u_rec/u_app_fifo`` held flag to its read
                                             pointer
Record through the bank hash    +1,415.4 ps  the same path
Key RAM through the arm checks  +723.7 ps    read data 57 of a key RAM of bank 0 to
                                             ``g_port[0].u_mac.u_tx/xgmii_tx_data[11]``
Arm response into gy_txspec     +723.7 ps    the same path
Schedule into gy_txspec         -6.7 ps      ``u_csr/u_regs/csr_tpl_wr[34]`` to
                                             ``g_port[0].u_txspec/u_tpl/hdr_fwd_data_q[22]``
Drain-end selection             +363.6 ps    ``u_session/session_csr_event_session[4]`` to
                                             ``u_tcprx/u_ooo/u_runs/g_row[57].u_row/ready``
Staged segment into the grant   +734.1 ps    ``u_rtx/g_port[0].u_stage/seg_start_q[1]`` to the same template
                                             register
VLAN tag check on the grant     -6.7 ps      the same path as the schedule into gy_txspec
Retransmission grant to gy_rtx  +834.1 ps    ``u_csr/u_regs/csr_tpl_wr[34]`` to
                                             ``u_rtx/g_port[0].u_stage/state_q[1]``
=============================== ============ ===================================================================

Two named paths are the negative path of section 3.2. Every other named
path is positive.

4 Layout
========

4.1 Flow settings
-----------------

Each unit is placed at 40% core utilization with a placement density of
0.55, with the flow's own clock tree synthesis, timing repair after
placement, clock tree and global route, and detailed routing with antenna
repair. Timing after routing uses parasitics extracted by OpenRCX with the
platform's rules. Hold is repaired by the flow at both corners together,
to a margin of 20 ps (40 ps for gy_txspec, section 4.4). gy_csr alone is
placed at 30% utilization, for the reason given in section 4.3. No layout
recorded here has yet run with that setting. Of the layouts recorded here,
only those of gy_txsched, gy_txspec and gy_rtx ran with the reset timed in the unit
(section 2.1).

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

The units that have passed ``scripts/pnr_check.sh`` are listed below, each
at the small build's parameters (gy_txspec at its reduced size of section
4.4) and with the port delays against a unit flop. Setup is read at WC and
hold at BC from ``6_gy_signoff.rpt``, and the DRC count is the router's.
Cells are standard cells after routing.

========== ==================== ======= =========== ========== ========= =========== ========= ===== ======= ======================
Unit       Size                 Cells   Area        Setup WC   Hold BC   Setup BC    Hold WC   DRC   Wall    Make target
========== ==================== ======= =========== ========== ========= =========== ========= ===== ======= ======================
gy_time    PORTS 1              6,651   800.6 um2   +586.9 ps  +18.5 ps  +1,238.4 ps +22.1 ps  0     19 min  ``make pnr-gy_time``
gy_mac     defaults             7,162   909.4 um2   +355.7 ps  +26.6 ps  +1,134.0 ps +47.6 ps  0     22 min  ``make pnr-gy_mac``
gy_rxparse PORTS 1, SESSIONS 8  10,832  1,500.5 um2 +414.2 ps  +27.2 ps  +1,138.6 ps +46.9 ps  0     48 min  ``make pnr-gy_rxparse``
gy_txsched PORTS 1, SESSIONS 8  32,557  3,951.9 um2 +61.1 ps   +18.0 ps  +579.1 ps   +27.1 ps  0     39 min  ``make pnr-gy_txsched``
gy_rtx     PORTS 1, SESSIONS 8  42,851  5,606.1 um2 +483.5 ps  +20.8 ps  +1,150.4 ps +37.9 ps  0     84 min  ``make pnr-gy_rtx``
gy_txspec  SESSIONS 2, PORT 0,  36,836  4,471.6 um2 +323.9 ps  +12.7 ps  +761.0 ps   +52.6 ps  0     58 min  ``make pnr-gy_txspec``
           APPEND_DEPTH 128
========== ==================== ======= =========== ========== ========= =========== ========= ===== ======= ======================

gy_txsched, gy_txspec and gy_rtx were laid out from this tree with its
``syn/config.mk`` and ``syn/constraints.sdc``, gy_txsched and gy_txspec with
four cores (``ORFS_CORES=4``) and gy_rtx with three, on a machine shared with
other builds and tests. Every net is routed in each. Their run records are listed below, with the slack
of the recovery and removal checks on the reset pins, which
``scripts/pnr_check.sh`` also requires to be positive.

========== =========== =========== ================ ============ ===========
Unit       Wall time   Peak memory Detailed routing Recovery, WC Removal, BC
========== =========== =========== ================ ============ ===========
gy_txsched 39 min 10 s 10.3 GB     1,474 s          +1,059.4 ps  +31.8 ps
gy_txspec  57 min 58 s 12.4 GB     2,525 s          +1,190.9 ps  +45.2 ps
gy_rtx     84 min 21 s 19.9 GB     3,860 s          +1,199.3 ps  +23.2 ps
========== =========== =========== ================ ============ ===========

The worst setup path of gy_txsched at WC runs port to port, from
``csr_tpl_wr[42]`` through the forwarding of a VLAN template write in the
arm stage (``arm_port_vlan``) and the port arbiter to
``txsched_txspec_grant[133]``, and is charged the unit budget of 768 ps at
both ends (section 2.2). In the whole small build that logic lies on the
VLAN tag check path of section 3.3, with +882.6 ps. The worst hold path of
gy_txspec at BC runs from the input ``csr_mtpl_wr[8]`` into a message
template macro (``u_tpl/u_msg_even``). The detailed routing of gy_rtx
converged from 10,664 violations after its first pass to none, and the
setup path of its final report starts at the input ``txspec_rtx_append``
and ends in the append queue of ``u_merge``.

gy_rxparse was laid out from the RTL of this tree, with the constraints
before ``rst_n`` was timed in a unit laid out alone. Its first detailed
routing was killed for lack of memory, and the second resumed from the
saved global route and converged (2,450 violations after the first pass,
382 after the second, none at the end). The wall time is the sum of the
flow's stages. With the port delays against a unit flop, clock tree
synthesis of gy_rxparse inserted one hold buffer, where its earlier layout
against the ideal clock edge had needed 1,523. gy_time and gy_mac were laid
out from an earlier tree. The sources of gy_time are those of this tree.
gy_mac has since had its FCS lane select written as a concatenation
(section 6), which restores 16 flops that this layout lacks. The
constraints have since changed only in their comments and in timing
``rst_n`` as an ordinary input in a unit laid out alone (section 2.1), where
both layouts took it as a false path. The 20 ps hold margin was added
because +1.7 ps of hold on gy_time after global routing, in its first
layout, left no room for the change from the global-route estimate to
extracted parasitics. That layout (7,753 cells, +613.7 ps setup at WC,
+11.0 ps hold at BC) and the first layout of gy_mac (7,569 cells,
+415.7 ps and +13.4 ps) were placed and routed without the margin and are
superseded by the rows above. The earlier layouts of
gy_txsched, gy_txspec and gy_rtx are superseded by theirs.

4.3 Failed and unfinished layouts
---------------------------------

The layouts that have not passed are listed below with the last stage they
reached. All ran on earlier trees. Cells, setup and hold are the flow's
global-route metrics, with setup and hold taken over both corners, unless
the row says otherwise. They are not sign-off figures.

========== =================== ============ ================== ======= ========== ========
Unit       Size                Result       Stage reached      Cells   Setup      Hold
========== =================== ============ ================== ======= ========== ========
gy_frame   SESSIONS 8          killed twice detailed routing   37,865  +2.8 ps    +27.8 ps
gy_csr     PORTS 1, SESSIONS   failed       global routing     41,767  +423.9 ps  +20.0 ps
           8, ORDERS 512                                       (CTS)   (CTS)      (CTS)
gy_ordtab  PORTS 1, SESSIONS   stopped      detailed routing   37,297  +487.9 ps  +17.9 ps
           8, ORDERS 512       (earlier
                               tree)
========== =================== ============ ================== ======= ========== ========

gy_frame and gy_csr were run together on one earlier tree
(``make pnr-gy_frame``, ``make pnr-gy_csr``), each with two cores on a
machine shared with other layouts and syntheses.

gy_frame was killed by the operating system for lack of memory in the
first pass of detailed routing, after 2 h 11 min of wall time, with the
router at 60% of the pass, 3,814 violations and 10.4 GB. The run says
nothing about the design. It can be run again with the same settings, and
``make pnr-u`` then resumes at detailed routing from the saved global
route, but only with enough free memory for the router (the router of
gy_rtx peaked at 19.9 GB). It was started again in that way and was killed
again early in the first pass.

gy_csr failed in global routing (``GRT-0116 Global routing finished with
congestion``) after 1 h 21 min of wall time. After 30 extra iterations 280
overflows were left, 218 of them on M6, 33 on M4, 14 on M2 and the rest on
M3, M5 and M7. All 267 congested routing cells (255 horizontal, 12
vertical) lie within 20 um of the left die edge, between 80 um and 130 um
up, beside the densest of its 2,830 pins. Their nets are mostly the
``session_hot`` input bus from gy_session, the host transmit data and the
host transmit queue input. The placement was not dense (37.6% standard-cell
utilization after detailed placement), so the overflow is one of pin
density at the edge. ``syn/config.mk`` now places gy_csr at 30%, which
gives 15% more die edge and a third more routing tracks, and a second
layout with that setting is likely to route. That layout, with the
present configuration and constraints, which also time ``rst_n`` in the
unit, was started twice and killed for lack of memory in synthesis both
times, so the setting is untested.

gy_frame reached global routing with +2.8 ps of setup. The worst path runs
from the pre-decode register ``u_pre/pre_q[513]`` through 30 cells of the
boundary chain (``u_chain``) to the carry register ``wb_carry_q1[21]``,
which is the one-cycle carry loop of the deframer. At floorplan, with no
wires, the worst path of the unit had +686.2 ps (another path), so this one
had at least as much. It had +102.7 ps after detailed placement, +87.9 ps
after clock tree synthesis and +2.8 ps after global routing, with fanouts
of 17 to 39 along the chain. Detailed routing and extraction can take that
slack below zero.


The first layout of gy_ordtab (``make pnr-gy_ordtab``, port delays against
the ideal edge) stopped in hold repair after clock tree synthesis with
``RSZ-0060 Max buffer count reached``, after 6,678 hold buffers and with
-314.1 ps of hold slack left. Its worst hold path ran from the input port
``txsched_ordtab_arm_req[128]`` through one input buffer to the flop
``u_arm/arm_q[148]``, whose clock arrived 487.9 ps after the ideal edge at
WC (342.2 ps at BC) while the input's minimum delay of 15 ps was counted
from the ideal edge. The tree is that deep because it is balanced against
the clock pins of the 32 fakeregfile macros. The port delays were then
given against the clock of a unit flop (section 2.2). The same clock tree,
built again without repair and timed by hand in OpenROAD with that
reference (no make target runs this), had -15.7 ps of hold at WC and
-15.1 ps at BC on the same inputs, an amount that hold repair can cover.

The second layout of gy_ordtab, with that reference, passed clock tree
synthesis with 3,939 hold buffers and global routing with 22 more. After
global routing it had 37,297 standard cells, +487.9 ps of setup and
+17.9 ps of hold over both corners, read from the flow's global-route
metrics. Detailed routing ended its first pass with 11,555 violations
(gy_rxparse's first pass had 1,816) and was stopped at 30% of its second
pass, with 8,778 violations, at the end of the time given to that work.

The reports of that layout do not show congestion near the 32 fakeregfile
macros. The violations of the first pass by layer are listed below.

=========== ========= ====================================================
Layer       Count     Kinds
=========== ========= ====================================================
M1          307       spacing 306, recheck 1
M2          8,244     end-of-line keep-out 4,740, recheck 1,393,
                      short 913, end-of-line 889, spacing 309
M3          1,980     recheck 632, spacing 499, end-of-line keep-out 476,
                      short 223, end-of-line 150
M4          569       recheck 213, end-of-line keep-out 182, spacing 71,
                      short 59, end-of-line 44
M5 to M7    246       short 104, recheck 70, other 72
Vias        209       cut spacing 172, short 37
=========== ========= ====================================================

Nearly nine in ten sit on M2 and M3, where the standard-cell pins are
reached, and 569 on M4, the layer of every macro pin. Global routing left
no overflow on any layer, and the busiest layer (M3) used 26.7% of its
tracks. The standard cells fill 20.1% of the core. With the placement
binned at 5 um, the densest bin is 75% full and 19 of the 589 bins that
hold cells are over 60%, 4 of them within 6 um of a macro. The router
peaked at 14.8 GB with 3 threads. The stop was therefore one of time, with
the count falling, and a lower utilization or a larger macro halo has no
finding to address.

The sources that gy_ordtab reads are those of the second layout, apart from
package constants and a record type that it does not use, and it ran with
the configuration and constraints of an earlier tree. A third layout can
therefore continue the second from its global route, with the reset still
untimed in the unit, and the falling count suggests that it would route
with no change of setting. It has not been run, because no layout slot was
free.

4.4 Reduced sizes
-----------------

gy_txspec, gy_session and gy_tcprx are each past 40,000 cells at the small
build's size. Each was synthesized at smaller parameters
(``make pnr-synth-u`` with the ``pnr_params_u`` of the Makefile), and the
figures are listed below. Cells are standard cells only, and the area
includes the macros. The gy_txspec row is the synthesis of this tree made
by the layout of section 4.2. The rows of gy_session and gy_tcprx, and the
cell counts of parts of units given after the table, are of an earlier
tree.

========== ====================================== ======= ====== ======================= ==========
Unit       Parameters                             Cells   Flops  Macros                  Area (um2)
========== ====================================== ======= ====== ======================= ==========
gy_txspec  SESSIONS 2, PORT 0, APPEND_DEPTH 128   31,089  4,047  9 fakeregfile 128x64    6,561.3
gy_session PORTS 1, SESSIONS 2                    50,865  11,328 --                      7,850.3
gy_tcprx   PORTS 1, SESSIONS 2, OOO_BYTES 2048    52,323  6,343  4 fakeregfile 64x64     7,800.4
gy_tcprx   PORTS 1, SESSIONS 2, OOO_BYTES 1024    48,173  6,210  6 fakeregfile 32x46     6,901.6
========== ====================================== ======= ====== ======================= ==========

gy_txspec has a parameter for the depth of its append buffer
(``APPEND_DEPTH``, 64 words in both builds). At 128 words the RAM wrapper
places the buffer in one fakeregfile macro in place of about 21,400 cells
of flops, and the unit fits below 40,000 cells with 2 sessions. The 24 unit
tests of gy_txspec passed with the default and, in a copy of the tree, with
128 words. The large build of section 3.2 ran before the parameter was
added, and its default gives the same RTL. gy_session stays past
40,000 cells at its smallest size, because its eight-stage event pipeline
(21,863 cells) does not shrink with SESSIONS, and SESSIONS 1 is refused by
the RAM wrapper. gy_tcprx stays past it because its receive lane, write
queue and merge (about 30,000 cells together) do not shrink either. The
OOO_BYTES 1024 row needs a macro that ``syn/config.mk`` does not list and
was only measured. Both units need a layout below the unit level, for
example gy_tcprx_ooo alone, which is not set up.

Hold of gy_txspec is repaired to a margin of 40 ps, because its earlier
layout of this tree, repaired to the 20 ps margin, routed with -3.7 ps of
hold at BC. Its layout with the 40 ps margin is signed off (section 4.2).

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
Each unit netlist is the synthesized netlist of ``make pnr-synth-u``. The
unit checks ran on this tree (``make gate`` with ``ORFS_CORES=1``, which
synthesizes each unit first) in 5 min 22 s of wall time with a peak of
0.4 GB, and every unit passed with its control outputs known from reset for
440 cycles.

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

On an earlier tree, a copy of the gy_mac testbench that leaves ``rst_n``
unknown instead of asserting it failed with 3,472 unknown samples, so the
check does see an unknown output. The make target of every row is
``make gate`` (``make gate-gy_mac`` for one unit).

The unit testbenches drive their neighbours' ports with constants, so the
unit checks cover each unit's own reset and not the start-up order between
units. That order is covered by the check of the whole small build
(``make gate-gy_toe_small``), which runs the netlist of ``make synth-small``
in the same way with the receive lanes idle (control 0xFF, data 0x07 in
every lane), no order, host or register traffic, and every response and
received frame accepted. Reset is held for 8 cycles and the run goes on for
1,000 cycles after its release. It has not been run on this tree. Its
control outputs and its result on the small netlist of an earlier tree are
listed below.

========== ================================================================ ======
Build      Control outputs checked                                          Result
========== ================================================================ ======
Small      ``xgmii_tx_ctrl``, ``dec_tvalid``, ``dec_tlast``,                Pass
           ``ord_arm_ready``, ``ord_refuse_valid``, ``ord_start_valid``,
           ``ord_status_valid``, ``ord_evt_valid``, ``host_rx_tvalid``,
           ``host_tx_tready``, ``s_axil_awready``, ``s_axil_wready``,
           ``s_axil_bvalid``, ``s_axil_arready``, ``s_axil_rvalid``,
           ``irq``
========== ================================================================ ======

Icarus compiled the 425,496-cell netlist in about 4 minutes with a peak of
4.6 GB, and the whole target took 18 min 19 s of wall time on the shared
machine. A copy of the testbench that leaves ``rst_n`` unknown throughout
fails with 15,106 unknown samples. Every control output but
``ord_refuse_valid`` is unknown in each of the 1,007 checked cycles. The
run does not show that the start-up sequence completes, only that no
control output is unknown while it runs.

6 Gate-level top-level tests
============================

``make gate-top_small_order_idle`` and ``make gate-top_small_rx_deframe``
run the top-level tests ``order_idle`` and ``rx_deframe`` on the netlist of
``make synth-small``, with the same testbench, reference model, venue peer
and checks as the RTL runs. Verilator did not finish translating that
netlist with the ASAP7 cell models in 39 minutes, so ``make
gate-flat-small`` first has Yosys read the ASAP7 RVT liberty files with
their cell functions, flatten the netlist and write it as simple gates
(``syn/gate_flat.tcl``). The fakeram and fakeregfile macros stay instances
of their simulation models. The step fails if any cell other than a macro
is left unmapped or if the number of loaded flops, latches or macros
changes. Every flop starts from a random value, so reset has to bring the
design up.

The first netlist run (the tree before the FCS fix) failed both tests on
the FCS alone. Every frame that the netlist transmitted carried a wrong
FCS (28 of 28 and 8 of 8), while every other check passed and the
measurements matched the RTL run to the cycle. The fault was in synthesis.
The Yosys slang frontend sign-extends the part-select ``offset[1:0]`` of a
signed variable in the FCS lane select of gy_mac_tx
(``fcs_source[8*offset[1:0]+:8]``), so FCS bytes 2 and 3 selected no data
and the flops of ``fcs_q[31:16]`` were removed. The netlist's gy_mac_tx,
simulated alone with the ASAP7 Verilog cell models against the RTL with
random frames, differed in the same bytes in 228 of 3,008 cycles. The
index is now a concatenation, ``{offset[1:0], 3'b000}``, and gy_mac in the
synthesis of section 3.1 keeps the flops of ``fcs_q[31:16]``. No other
part-select of a signed variable is used as an index in the RTL (a search
of ``rtl/``), but other constructs that this frontend could read wrongly
are checked only by these netlist tests and the reset checks of section 5.

On the small netlist of an earlier tree, with the index fixed, both tests
pass. They have not been run on the netlist of this tree (section 3.1). The
figures of that run are listed below. The build steps shared the machine
with syntheses, layouts and two CI runs.

================================== ========== =========== =====================================
Step                               Wall time  Peak memory Result
================================== ========== =========== =====================================
``make gate-flat-small``           4 min      4.9 GB      63,938 loaded flops and 60 macros
                                                          kept, 792,970 gates
Verilator translation and C++      33 min     4.2 GB      Built
compilation, 2 jobs
``make gate-top_small_order_idle`` 128 s      0.15 GB     Pass, arm to wire 4 cycles on 12
                                                          orders, receive latency 5 cycles
``make gate-top_small_rx_deframe`` 66 s       0.15 GB     Pass, 11,525 bytes decoded with 5
                                                          cycles of latency, 651 frames
================================== ========== =========== =====================================

Reset to the first accepted transfer took 132 cycles, as in the RTL run.
Only seed 1 of the two tests was run, and no large-build netlist was
simulated.

7 Not run
=========

The following were not run on this tree, or did not finish.

* Large build: ``make synth`` ran on this tree and misses the clock by
  6.7 ps at WC before placement (section 3.2). It was not placed, and no
  large netlist was simulated.
* Layouts: gy_frame was killed for lack of memory, gy_csr
  failed in global routing and its retry at 30% utilization was killed in
  synthesis, and a third layout of gy_ordtab has not been run, all on
  earlier trees (section 4.3). gy_session and gy_tcprx have no size below
  40,000 cells, and no layout below the unit level is set up.
* Reset release: recovery and removal are not checked before placement, and
  the layouts of gy_time, gy_mac and gy_rxparse took ``rst_n`` of the unit
  as a false path. The release is timed only in the layouts of gy_txsched,
  gy_txspec and gy_rtx, against the unit budget (section 4.2), and not from
  ``gy_rst_sync`` in the whole engine.
* Gate level: the reset check of the whole small build (section 5) and the
  two top-level tests of section 6, on seed 1 only, ran on a small netlist
  of an earlier tree, and no large netlist was simulated.
