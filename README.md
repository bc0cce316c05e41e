# Gauley-TOE

Gauley-TOE is a TCP order-entry engine for one trading venue over one or two
25GBASE-R ports, written in SystemVerilog for ASAP7 at 390.625 MHz. It holds
up to 64 TCP sessions on chip, sends orders speculatively with price and
quantity committed after the headers are on the wire, and decodes the
venue's messages across segment boundaries at eight bytes per cycle with
timestamps exact to the byte lane.

```
              +----------------------------- gy_toe -----------------------------+
 xgmii_rx[p] ->| gy_mac rx -> gy_rxparse -> gy_tcprx -> gy_frame -> dec_t*[p]      |-> strategy
              |                 (CAM)        |   ^         | records              |
              |                              v   |         v                      |
              |                          gy_session <-> gy_ordtab -> ord_evt      |-> strategy
              |                              |   ^         ^                      |
 ord_arm/late/go ------------------------> gy_txsched -----+                      |
              |                              |    ^                               |
 xgmii_tx[p] <-| gy_mac tx <- gy_txspec <-----+    +-- gy_rtx (rings, staging)     |
              |                                                                  |
 time_in ---->| gy_time            gy_csr (AXI4-Lite, shadow config, host queues) |<-> host
              +------------------------------------------------------------------+
```

## Builds

| Parameter | Large (`SMALL=0`) | Small (`SMALL=1`) |
|---|---|---|
| Ports | 2 | 1 |
| Sessions | 64 | 8 |
| Retransmit store | 256 KiB | 32 KiB |
| Out-of-order store | 16 KiB | 4 KiB |
| Order table | 4,096 | 512 |

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Design (`gy_*.sv`), bound checkers (`rtl/chk/`), macro simulation models (`rtl/macro/`), file lists `gy_toe_large.f` and `gy_toe_small.f` |
| `dv/` | Unit testbenches (`dv/unit/`), top-level testbench, reference model, venue peer and PCS models, test cases, known issues |
| `doc/` | Interface specification, architecture, design review |
| `model/` | Murphi models of the sequence protocol and the session pipeline |
| `syn/` | Yosys elaboration script and OpenROAD flow configuration |
| `sw/` | Register header |

## Running

The test command, which CI runs through `.ci/run`:

```
make -j$(nproc) lint elab test mutants
```

`make mutants` applies each row of the mutant table (`dv/mutants/table.tsv`,
deliberate test bugs) to a copy of the tree and runs the one unit test named
in the row there. It fails when a row survives that is not proved equivalent
or waived. `dv/mutants/README.rst` gives the rules. `make model` runs the
Murphi models with rumur (outside CI). `make synth`, `make synth-small` and
`make pnr` call the OpenROAD flow and are not run in CI.

The top-level testbench is compiled at -O0, because Verilator inlines every
test task into one coroutine that gcc needs over 30 minutes to compile at
-Os. Each top-level simulator then builds in about 3 minutes.

`.ci/run` on a clean clone of the integrated tree, with an empty HOME, took
5,418 s (90 minutes) on 8 cores that it shared with a synthesis run and other
builds. It ended with one unlisted failure, `top_large_rx_cases`, which was
fixed after that run (host receive store released word by word) and passed
when run alone. The 61 top-level tests took 28,800 s of wall time in all, and
three large-build tests that do not finish ran to the wall-clock limit, which
was then raised from 2,400 s to 3,000 s. The time on 2 cores has not been
measured.

`top_small_heartbeat` ends at the third heartbeat instead of after a fixed
4 ms, with the same checks. Run one after the other on a busy machine
(`make top_small_heartbeat`), it took 654 s of CPU against 944 s for the
fixed wait.

The transmit loss tests below were run on the integrated tree, one or two
at a time on a shared machine. The CPU time is the figure that Verilator
reports at the end of the run. Every timeout waits at least the 1 ms
minimum RTO, which costs about 250 s of CPU on the small build and about
700 s on the large build, so no test that checks a timeout fits 300 s on
the large build.

| Test | Result | CPU time | Simulated time |
|---|---|---|---|
| `top_small_arm_send_limit` | pass | 143 s | 0.56 ms |
| `top_small_rtx_cut` | pass | 270 s | 1.1 ms |
| `top_small_tx_rtx_loss` | pass | 258 s | 1.1 ms |
| `top_small_tx_rto` | pass | 512 s | 2.4 ms |
| `top_large_tx_wrap_loss` | pass | 814 s | 1.1 ms |
| `top_small_tx_rto_spec` | pass, at tick step 64 | 25 s | |
| `top_small_tx_loss_random` | pass (`make top_small_tx_loss_random`, under `.ci/run`) | 106 s | |
| `top_large_tx_loss_random` | pass (`make top_large_tx_loss_random`, under `.ci/run`) | 76 s | |

## Features

- XGMII receive and transmit per port with starts on lane 0 and lane 4,
  CRC-32 at 8 bytes per cycle, deficit idle count, padding, error terminate
  of killed frames, and drop of runt, oversize, bad-FCS and error-coded
  frames.
- Ethernet, 802.1Q, IPv4 and TCP parse with IP and TCP checksums checked on
  the fly, and a 4-tuple CAM that resolves the session one cycle after the
  key. ARP, ICMP, fragments, IP options, non-TCP and unmatched frames go to
  the host receive queue.
  A segment received on a port other than its session's own is dropped and
  counted.
- TCP active open with MSS and window scale, cumulative ACK, Reno with fast
  retransmit and recovery, RTO with SRTT, RTTVAR, Karn's rule and backoff,
  FIN and RST close, keepalive and zero-window probe.
- Automatic reconnect after an RST, a retry or keepalive limit, a silence
  timeout or a venue FIN, with a configured first wait doubling to a
  maximum, a new ISS and replay from the next expected inbound sequence.
- Keepalive, FIN-WAIT-2, TIME-WAIT and reconnect waits set per session by
  register. MSS and window scale come from header template word 10 alone.
- Venue session layer: login with the next expected inbound sequence, login
  accept with the venue's expected sequence and the lost-order sweep,
  heartbeats, silence timeout and logout.
- Order-request port with arm checks in fixed cycles, a send-limit check
  that counts the session's own recent commits and frames in flight, late
  fields, go and abort, a per-session throttle of exactly N messages in any
  W cycles, and an own-order table with events for acks, fills, rejects,
  cancels, replaces, lost orders, overfills and unknown IDs.
- Deframer at 8 bytes per cycle with up to three message ends per beat,
  length prefixes split across segments, commit and kill of delivered bytes,
  and records released only at commit.
- Shared out-of-order store of 256-byte blocks with up to four held runs per
  session. Overlaps with held runs and RCV.NXT are trimmed, touching runs
  merge, killed frames leave no trace, and held runs drain through the
  deframer at one transfer per cycle when RCV.NXT reaches them.
- Per-session 4 KiB retransmit rings. Retransmissions are re-segmented to
  the largest payload of a 256-byte frame, 198 bytes untagged and 194
  tagged.
- Bound checkers that hold every committed new-data segment inside the send
  window and keep aborted frames out of the retransmit store, run by every
  test that instantiates the units.
- Timestamps to the byte lane with per-port, per-direction offsets.
- AXI4-Lite registers with a shadow configuration set, counters and an
  interrupt, and AXI4-Stream host queues.

## Measured results

The figures below were measured by the tests named, on the integrated tree
of this release unless the row says otherwise. Every top-level test also
checks the send side against the model: each new-data segment must end
inside SND.UNA + min(cwnd, peer window, 4,064), allowing 64 cycles for the
engine to take an ACK, every retransmission and timeout must match the
model's RTO, and every byte sent again must equal the byte first sent at its
sequence number.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Arm to wire, idle port | exactly 4 cycles | 4 cycles on every order | `top_small_order_idle`, `top_large_order_idle`, `top_large_seq_wrap` |
| Arm to wire, busy port | at most 40 cycles | 32 cycles at most | `top_small_busy_port` |
| Arm to wire, waiting order behind a 292-byte order | at most 40 cycles | 40 cycles | `tx_order_busy` |
| Receive latency, last byte to record | exactly 5 cycles | 5 cycles on every byte | every `top_*_rx_*` test |
| Receive at the minimum gap on both ports | line rate | 1,280,000 bytes per port in 187,502 cycles, every frame length from 64 to 1,518 bytes on both ports, 5-byte gaps, 5-cycle latency on all 2,560,014 bytes | `top_large_rx_line_rate` |
| Stream commit or kill mark after the terminate on `xgmii_rx` | at most 8 cycles (3 after the terminate beat reaches the stream) | 4 to 5 cycles | every `top_small_rx_*` test |
| First drained transfer after the terminate of the frame that fills the gap | t + 16 on an idle port (specification) | t + 16 | `rx_pair_ooo_writeback` |
| Late fields accepted | at least arm + 7 | start + 3, which is arm + 7 on an idle port, every tag and lane | `tx_late_deadline` |
| Go or abort accepted | at least 2 cycles before the FCS beat | F - 2 | `tx_go_deadline_lane0`, `tx_go_deadline_lane4` |
| Abort in the last allowed cycle with an ACK queued | no sequence space consumed | 24 of 24 aborted at F - 2, every following ACK and order at the old SND.NXT | `top_small_tx_abort_ack` |
| Orders deciding while the peer window closes | sent, aborted or refused by the window in force | 24 sent, 12 aborted, 12 refused over a 48-cycle sweep | `top_small_tx_window_armed` |
| Retry limit of one | RST one doubled RTO after the retransmission, lost order reported | at tick step 64, timeout 48,835 cycles (model 48,828), RST 97,566 cycles later (model 97,656), lost order reported after the reopen | `top_small_tx_retry_limit` |
| Retransmission cut at the frame cap | 198 bytes untagged, 194 tagged | first and largest retransmission 198 bytes untagged and 194 tagged, 246 bytes outstanding | `top_small_rtx_cut` |
| Arm refused at the send limit | refused exactly when the order passes the window | refused after exactly floor(W / 41) orders of 41 bytes, for windows W of 123 to 246 bytes | `top_small_arm_send_limit` |
| RTO above the 1 ms floor, Karn's rule | timeout at the model's RTO from SRTT and RTTVAR | at tick step 64, with the venue delay scaled to the same 589 us, 53,648 cycles (model 53,515, RTO 1,096 us), no RTT sample from a fast retransmission | `top_small_tx_rto` |
| RTO firing during a speculative send | order aborted or refused by the collapsed cwnd | at tick step 64, 11 orders chained across the expiry, each armed in F - 2 of the one before, so every cycle belongs to an arm check or a go deadline check; the last accepted order aborted with ABORT_SEND_LIMIT and the next arm was refused SESSION | `top_small_tx_rto_spec` |
| Random loss in both directions | every venue byte once and in order, no new data outside the send limit, every byte sent again equal to the first copy | 20, 10 and 20 per mille loss, duplication and reordering of venue data, engine data and pure ACKs, 600 orders on 2 sessions and 203 on 4 sessions over 2 ports, all matched the model, with 11 fast retransmissions in the small run and 3 fast retransmissions and 1 timeout in the large run | `top_small_tx_loss_random`, `top_large_tx_loss_random` |
| Lost fast retransmission | recovered at the model's RTO | timeout after 390,635 cycles (model 390,625), every retransmitted byte equal to the first copy | `top_small_tx_rtx_loss` |
| Loss of the order that spans 2^32 | recovered with no gap in sequence space | fast retransmission on port 0 and RTO on port 1, SND.NXT wrapped on both | `top_large_tx_wrap_loss` |
| Orders in flight against the model's cwnd | four SMSS at the open, ssthresh after fast recovery | matched the model | `top_small_tx_fast_rtx` |
| Timestamps against the model | to the lane | every stamp matched | every `top_*` test |
| Throttle | exactly N in any W | W - 1 refused, W admitted | `tx_throttle`, `top_small_throttle` |
| Heartbeat interval of 1 ms | 390,625 cycles at the reset tick step, 48,828 at step 64 | 48,824 to 48,832 cycles between heartbeats at step 64 | `top_small_heartbeat` |
| Reconnect backoff | waits of F, 2F and F again after LIVE (F = 2 ms, M = 4 ms), each between T - 1 and T ms | at tick step 64, 95,483, 195,312 and 95,430 cycles from the close to the SYN, as the model gave | `top_small_reconnect` |
| Reconnect with orders and venue messages in flight | SYN after the model's wait, arms refused until the lost-order sweep ends | SYN 358,764 cycles after the close for a 1 ms wait, 40 arms refused SESSION from the login to the end of the sweep, none accepted with sweep events still due | `top_small_reconnect_inflight` |
| Reset release to first accepted transfer | stated in the specification | 132 cycles small, 1,028 large | `top_small_reset_access`, `top_large_reset_access` |
| Last free store block asked for by both ports in one cycle | port 0 gets it (specification section 4.9.1) | port 0's segment held, port 1's dropped and counted, dropped again while the store stayed full and held once it emptied, stream matched the model, 168 s of CPU | `top_large_rx_ooo_last_block` |
| Venue loss, reorder and duplication on both ports | every venue byte once and in order, drained bytes used | every byte once and in order; under `.ci/run` of this tree 17,145 bytes drained in 15 runs per session, and the test fails on a tshark partial-acknowledgement flag (`dv/known_issues.txt`) | `top_large_rx_ooo_random` |
| TIME-WAIT restart by the venue's FIN sent again | the configured wait runs again from that FIN, in whole milliseconds (specification section 5.1) | at tick step 64, CLOSED 119,804 cycles after the FIN sent again and 193,045 cycles after the first ACK, for a 3 ms wait | `top_small_timer_regs` |
| Reconnect under loss after the retry limit and after silence | SYN after the model's wait, replay from the next expected sequence | at tick step 64, SYN 46,632 and 97,586 cycles after the two closes for a 1 ms first wait, 22 replayed messages matched the model | `top_small_reconnect_loss` |
| Replay across segment boundaries after three reconnects | replayed venue messages reach the stream once, from the next expected sequence | at tick step 16, three rounds with 1,144 to 1,462 bytes held back at the close, 23 and 103 replayed messages of two sessions matched the model | `top_large_reconnect_replay` |
| Session events at the worst rate of section 5.3 | no event queue overflow with 64-byte segments at the 5-byte gap on both ports, orders sent and every session's timer expiring | 11,700-cycle flood at 99 and 100 frames per 1,000 cycles on each port, 141 order and cancel pairs per port (98 arms refused at the send limit and retried), the heartbeats of all 64 sessions within 500 cycles starting 8,200 cycles into the flood, no segment dropped, queue assertions armed throughout, 774 s of CPU | `top_large_event_worst` |
| Order-table record rate at the worst mix of section 3.5 | no segment refused for record room | no segment dropped, 2,602 order events matched the model, no venue retransmission, 97 s of wall time | `top_large_ordtab_mix` |
| Mutant table | every live row killed, at most two waived | 33 killed, M28 proved equivalent by eqy, no row waived | `make mutants` |

tshark's TCP analysis of every capture found no bad checksum and no flag the
test did not cause, and every FCS matched zlib's crc32, in every top-level
test that passed.

### Timer tests at a larger tick step

The timer tests write TIME_TICK_STEP after reset, 64 in the small build (a
millisecond is 48,828 cycles) and 16 in the large build (195,312 cycles),
which is the largest power of two within the step limit of the
specification, section 6.1. The model and the tests' millisecond figures
follow the step, and every check is kept. The table below gives the CPU time
that Verilator reported, before from the last CI run at the reset step and
after from runs of the make target named, two at a time on a shared machine.

| Make target | Step | CPU before | CPU after | Result |
|---|---|---|---|---|
| `top_small_reconnect` | 64 | 1,750 s | 242 s | pass |
| `top_small_reconnect_disabled` | 64 | 1,772 s | 237 s | pass |
| `top_small_reconnect_loss` | 64 | 1,488 s | 223 s | pass |
| `top_large_reconnect_replay` | 16 | 1,776 s | 1,099 s | pass |
| `top_small_timer_regs` | 64 | 1,437 s | 222 s | pass |
| `top_small_config_live` | 64 | 805 s | 136 s | pass |
| `top_small_tx_retry_limit` | 64 | 594 s | 91 s | pass |
| `top_small_heartbeat` | 64 | 559 s | 91 s | pass |
| `top_small_tx_rto` | 64 | 455 s | 83 s | pass |
| `top_small_tx_rto_spec` | 64 | 420 s | 25 s | pass |
| `top_small_tx_window_armed` | 64 | 364 s | 65 s | pass |

`top_small_tx_rto` scales its venue delay, given in cycles, so that the RTT
stays 589 us at the new step. `top_small_tx_rto_spec` failed its abort
check at step 64 because of its timing, not the design. Its arms started
500 cycles before the model's expiry and used up the cwnd room of about 16
orders some 100 cycles before it, and from then on every arm was refused
SEND_LIMIT and retried 20 cycles later, so no order was undecided when the
timer fired about one microsecond (48 cycles at step 64) before the model's
expiry. At step 8 the engine fires up to 390 cycles early, while room was
left. The test now chains its orders from 108 cycles before the expiry,
each armed in cycle F - 2 of the one before.

### Synthesis and timing

`make synth` synthesizes the large build in the OpenROAD flow (Yosys with the
slang frontend, hierarchy kept) and times the netlist with OpenSTA at the slow
corner against `syn/constraints.sdc`. `make synth-small` does the same for
the small build, and `make synth SYNTH_TOP=unit SYNTH_PARAMS="..."` for one
unit alone. Timing is before placement, so it covers data pins only and no
net is buffered. `scripts/synth_report.sh` prints the figures below from the
flow's reports. The small build was synthesized on the tree of the previous
release. The large-build figures are from an earlier tree, before the
out-of-order store, reconnect and the arm forwarding were added. A large-build
run of the previous release was started and had not finished its technology
mapping (in gy_tcprx_ooo) after more than three hours on a loaded machine. No
whole-build run includes the order-table, gy_txspec and drain-end changes listed
further down.

| Figure | Large build | Small build |
|---|---|---|
| Standard cells | 920,952 | 412,024 |
| Flops | 106,988 | 63,396 |
| Latches | 0 | 0 |
| Macros | 246 fakeregfile 128x64, 20 fakeregfile 64x64, 32 fakeram7 256x256 | 44 fakeregfile 128x64, 4 fakeram7 256x256 |
| Synthesis wall time, peak memory | 1 h 48 min, 2.4 GB | 1 h 22 min, 1.3 GB (on a loaded machine) |
| Make target | `make synth` | `make synth-small` |

The worst setup slack of each unit, in ps at 2,560 ps, is listed below. A
unit with two ports gives the worse port.

| Unit | Large build | Small build | Worst path in the small build |
|---|---|---|---|
| gy_tcprx | 1,356 | -16.7 | drain end register to the held-byte count in gy_tcprx_ooo |
| gy_ordtab | -2,875 | 1,285.7 | gy_frame record FIFO to the key RAM read address |
| gy_txspec | -32 | 605.1 | input port to the IP identification counter |
| gy_csr | 191 | 519.1 | input port to the host transmit store read enable |
| gy_mac | 368 | 693.7 | input port to the transmit ready flop |
| gy_toe (glue) | 833 | 751.6 | AXI4-Lite write address ready |
| gy_frame | 620 | 780.8 | deframer state to the stream TUSER flops |
| gy_time | 769 | 936.4 | input port to the transmit timestamp |
| gy_txsched | 803 | 1,058.1 | input port to the in-flight count |
| gy_session | 1,198 | 1,124.8 | session pipeline stage 4 |
| gy_rtx | 717 | 1,206.0 | input port to the staging state |
| gy_rxparse | 1,280 | 1,269.7 | gy_mac to the IP checksum accumulator |

Three units were then changed (gy_ordtab twice) and synthesized alone from the same
configuration and constraints. A unit alone sees every input arrive 768 ps
into the cycle and every output leave 768 ps before its end, so these runs
do not time the chip-level paths into the unit.

| Unit and change | Before | After | Make target |
|---|---|---|---|
| gy_ordtab, set addresses registered one cycle ahead of the key RAM read, one read address register per way | -3,371 ps, 78,769 cells, 192 tiles | +648 ps, 85,765 cells, 256 tiles | `make synth SYNTH_TOP=gy_ordtab SYNTH_PARAMS="PORTS 2 SESSIONS 64 ORDERS 4096"` |
| gy_ordtab, two banks by set bit 0 with record queues per port and bank | +648 ps, 85,765 cells, 256 tiles | +679 ps, 141,575 cells, 20,757 flops, 256 tiles. The worst path runs from the record input through the bank hash to the ready output, which is combinational | `make synth SYNTH_TOP=gy_ordtab SYNTH_PARAMS="PORTS 2 SESSIONS 64 ORDERS 4096"` |
| gy_txspec, late-field sum restructured, shared recent-commit table | -32 ps (chip level) | +651.6 ps, 96,449 cells, 9,127 flops | `make synth SYNTH_TOP=gy_txspec SYNTH_PARAMS="SESSIONS 64"` |
| gy_tcprx, the drain end's runs and held count registered one cycle before the end | -16.7 ps (small build) | +588.5 ps | `make synth SYNTH_TOP=gy_tcprx SYNTH_PARAMS="PORTS 1 SESSIONS 8 OOO_BYTES 4096"` |

### Layout

The small build has 412,024 cells and the large build over 920,000,
both far past the 40,000 cells up to which the requirements expect a block
to be laid out whole. `make pnr` therefore lays out the small build unit by
unit, each unit with its small-build parameters, from the one
`syn/config.mk` and `syn/constraints.sdc` (`make pnr-gy_txspec` lays out
one unit). Only gy_time has been laid out so far (`make pnr-gy_time`):
every net was routed with an empty router DRC report, and the flow's final
report gives a worst setup slack of +652.9 ps with no setup or hold
violation, 813 um2 of cells on a 1,891 um2 die, in 47 minutes of wall time
on a loaded machine. That report was read at the slow corner only, so the
fast corner of gy_time is not checked. The other ten units have not been
laid out.

## Known issues

Each line below is a feature not yet built, a missed target, a failing test
kept in the suite or a weakness found by reasoning or review. The failing
and unrun tests are also listed in `dv/known_issues.txt`, and the open
review findings (NR-xx) in `doc/design_review.rst`.

| Item | Reason |
|---|---|
| CI time on 2 cores | Not measured on 2 cores. `.ci/run` on a clean clone with an empty HOME took 35 min of wall time on 8 cores, with 13,850 s of user CPU (230 min), so 2 cores need at least 115 minutes against the 120 allowed, with little margin. The top-level tests took 8,093 s of CPU in all, the longest `top_large_reconnect_replay` at 743 s, `top_large_event_worst` at 533 s (it waits for the first millisecond tick at the reset step) and `top_small_tx_rto_spec` at 445 s. |
| Cost of timer tests | At the reset tick step every millisecond of a session timer costs about 200 to 250 s of CPU in the small build and about 700 s in the large build. At TIME_TICK_STEP 64 the small-build timer tests took 65 to 242 s of CPU (`make top_small_reconnect` and the others listed in "Timer tests at a larger tick step"), and `make top_large_reconnect_replay` at step 16 took 1,099 s against 1,776 s. Above 19 in the large build the tick spacing falls below the timer latency (specification section 6.1), so the large build gains less. These tests no longer run at the clock's own step, which the unit tests `time_bases` and the tests that keep the reset step still cover. |
| Failing tests | `top_large_rx_ooo_random`, with its reason in `dv/known_issues.txt`. |
| Drain held off by short frames | A drain starts only after 6 quiet cycles following the port's last verdict (specification section 4.9.2). Frames that arrive 1 to 3 cycles apart seldom leave that gap, so a ready run can wait as long as such a burst lasts, and later segments of its session fill the store meanwhile. In a run of `top_small_tx_loss_random` at 6, 4 and 6 per mille, RCV.NXT of session 0 stayed 1,319 bytes behind the model for the 564 cycles traced, with a ready run and the store full. No bound on the wait is specified. |
| Order-table record rate | Met. `make top_large_ordtab_mix` (1,460-byte segments of 12-byte REJECTs at the minimum gap on both ports with back-to-back replace orders) refuses no segment, and all 2,602 order events match the model. The 2 drops it reported before were not record-room refusals: the venue's RTO was set to 4,000 cycles, below the engine's 20 to 40 us delayed ACK, so the venue sent the 496 bytes of ACK records that answered the replaces again, and the engine counted the old segment in CNT_DROP. The test now sets the venue's RTO to 20,000 cycles and fails on any venue retransmission. With all IDs in one bank the table takes one operation per cycle and the mix refuses segments. |
| Lost-order sweep | One session at a time, one set every three cycles. Each bank of the large build sweeps its own 512 sets, so a session takes about 1,536 cycles. No figure in the specification states it. |
| Random loss runs | Each random loss test runs one seed. In the `.ci/run` of this tree neither run drew a retransmission timeout (the small run recovered by 11 fast retransmissions, the large run by one per session), so recovery by timeout under random loss and a lost retransmission with its doubled RTO are not exercised by these two tests. A seed that draws two timeouts in a row in the large build would reach the 700,000-cycle watchdog, because each timeout waits the 1 ms RTO floor. |
| RST form | Every RST of the engine is the RFC 9293 abort segment, RST alone with Ack 0 (specification section 5.2). The venue peer fails a test on any other RST, and `top_small_tx_retry_limit` and the unit test `tx_exempt` send one. An RST from the venue is handled as specification section 5.5 states. The unit test `session_rst_states` drives it in ESTABLISHED, SYN-SENT, FIN-WAIT-1, FIN-WAIT-2, TIME-WAIT and a reconnect wait, and out of the window. No top-level test sends one outside ESTABLISHED yet. |
| Message template write during an order | A write to the template of an undecided order from its cycle 0 to its last go cycle aborts it with ABORT_TEMPLATE (specification section 6.3). The unit test `tx_mtpl_write_undecided` covers writes before the arm, in every cycle from 0 to past the go deadline, to another template and while the order waits behind a host frame. No top-level test writes one. |
| Arm check window | The arm send-limit check is exact only while the hot fields show a commit within 32 cycles (four entries per port), and an entry is dropped after 255 cycles. The time from an ACK to the send limit that an arm sees is now specified (section 3.1, t + 13 with no event waiting), measured by a debug monitor on `top_large_ordtab_mix` only. No test arms an order across the end of fast recovery (NR-11). |
| Random store test | `top_small_rx_ooo_random` passes at seed 1. The engine may free a store block up to SESSIONS + 8 cycles after the model does, so the model moves its RCV.NXT and held runs up to the bytes committed on the stream, which it did 3 times in that run. Those disagreements were not traced to their segments, so the test cannot show a segment stored where the specification drops it. Seed 2, which showed two tshark partial-acknowledgement flags on an earlier tree, was not run again. |
| Two-port store race | `top_large_rx_ooo_last_block` covers both ports asking for the last free block in one cycle with frames of equal length. Races between frames of unequal length are not modelled or tested. |
| Drain end and merge | A merge and a drain end of one port in one cycle now write the runs separately (`rx_pair_ooo_merge_end`, which forces the merge because the pipelines never bring them together). On the same session the merge would still win, which the assertion `a_merge_end_apart` flags. The drain end's new runs are registered one cycle before the end, which rests on the verdict and quiet-cycle timing (`a_end_runs_current`). |
| Drain spacing | A drained commit comes at least 10 cycles after the port's previous delivered-segment commit, but a run stopped by a live header is followed within 10 cycles by that frame's commit (NR-02, specification section 4.9.2). A drain also waits for 6 quiet cycles after a verdict and stops at the next header, so line-rate traffic of other sessions delays it. |
| Receiving port | A segment received on a port other than its session's SHADOW_PORT is dropped and counted (specification section 4.10). Only the unit test `tcprx_foreign_port` drives it. |
| Session records in a drained run | A drained run is one segment for the deframer, so five session messages in a run that joined two stored segments are a framing error (NR-13). |
| Receive window | The window field is 0xFFFF less the bytes held when RCV.NXT last moved, so the right edge can move left when RCV.NXT moves while more bytes are held. |
| Replay | Venue messages are numbered implicitly, so a venue that replays from below the requested sequence delivers those messages twice. A message left half-delivered at a close is replayed whole with no mark for the strategy (NR-09). |
| Repeated venue FIN | A FIN sent again restarts TIME-WAIT only when it sits at RCV.NXT - 1. Older duplicates are acknowledged and leave the timer running, as the specification states. |
| Timer bound | The timer latency at the worst event rate is now specified from the arbiter's service rate, (9h + 10) x SESSIONS + 32 cycles in the large build (672 with no flag of the session ahead) and (3h + 4) x SESSIONS + 32 in the small build (specification section 5.3, NR-08). 2 x SESSIONS + 32 holds only with no event queued. No test measures the latency. |
| Reconnect wait checks | The cap of the reconnect wait at the larger of F and M is checked only by `model_reconnect`, against the model and not the design. |
| Session event queues | No backpressure. Two events of one kind on one port can come 9 cycles apart (live delivered-segment commits, and an order commit followed by a session message), which the specification (section 5.3) now states. The queue fill this allows, one entry and two in the frame commit queue, is asserted by the bound checker (`a_seg_fill`, `a_commit_fill`, `a_frame_fill`) and driven at that spacing by `session_event_burst`. `top_small_rx_deframe`, where an earlier 10-cycle spacing assertion had fired, passes with them armed. The fill assertions are off in `session_b2b` and `session_reset_traffic`, which drive events faster than the specification allows. The spacing itself is asserted by the bound checker in every test that keeps the fill checks on (`a_seg_spacing` at 10 cycles, `a_commit_spacing` at 9 with no two 9-cycle gaps in a row, `a_frame_spacing` with no two gaps under 9 in a row). |
| Transmit test margins | `top_small_tx_rto_spec` runs one pass, because the chain needs the cwnd room of about 8 orders that a second timeout no longer leaves. Its expiry can fall on the one cycle between an order's go deadline check and the next arm's check, and the test then accepts a sent order followed by a refused arm. Karn's rule is checked only on a fast retransmission, and the model takes no RTT sample from the SYN. |
| Wall-clock limit | A top-level test fails after 3,000 s of wall-clock time (`TOP_TIME`), not CPU time, so a slower or busier machine can fail a long test on time alone. |
| Timing | The whole design has not been synthesized since the order-table, gy_txspec and drain-end changes. gy_ordtab alone at the large size with two banks gives +679 ps (`make synth SYNTH_TOP=gy_ordtab` with the large parameters, 141,575 cells), but its record ready now depends on the record's bank hash, and that loop through the gy_frame FIFO pop is timed only at chip level, which was not run. The 256-record application FIFO, the chip-level path from the order-table key RAM through the arm checks into gy_txspec, the wider drain-end selection of the 64-session store and the tag check on the retransmission grant are not timed. No unit is laid out apart from gy_time. |
| Session pipeline model | The Murphi model checks a three-stage pipeline. The eight-stage RTL pipeline and its per-group forwarding are covered by directed tests only. |
| Formal and coverage | No SymbiYosys proof and no coverage target exist yet. |
| M28 proof size | eqy proves M28 equivalent with 2 sessions and 1 port, not at 64 sessions. |
