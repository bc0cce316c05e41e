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
| `dv/` | Unit testbenches (`dv/unit/`), top-level testbench, reference model, venue peer and PCS models, proofs (`dv/formal/`), cover points (`dv/cover/`), gate-level checks (`dv/gate/`), mutant table, known issues |
| `doc/` | Interface specification, architecture, design review, verification, formal proofs, physical design, longer results |
| `model/` | Murphi models of the sequence protocol and the session pipeline |
| `syn/` | Elaboration script, OpenROAD flow configuration and constraints |
| `sw/` | Register header |

## Running

The test command, which CI runs through `.ci/run`:

```
make -j$(nproc) COVERAGE=1 lint elab test formal coverage mutants
```

| Target | What it runs | In CI |
|---|---|---|
| `make lint` | Verilator -Wall and slang on both builds | yes |
| `make elab` | Yosys elaboration of both builds, no latch, loop, undriven or multiply driven net | yes |
| `make test` | every unit test, the model and venue peer self-tests, and every top-level test not listed in `TOP_REGRESS` (`dv/top/test.mk`) | yes |
| `make formal` | the SymbiYosys proofs of `FORMAL_TARGETS` | yes |
| `make COVERAGE=1 coverage` | line, branch and cover-point coverage of each build from its top-level CI tests | yes |
| `make mutants` | each row of `dv/mutants/table.tsv` (deliberate test bugs) against its unit test on a copy of the tree | yes |
| `make regress` | all of the above tests and proofs, the tests of `TOP_REGRESS`, the random top-level tests on seeds 2 to 5, and `FORMAL_REGRESS_TARGETS` | no |
| `make model` | the Murphi models with rumur | no |
| `make synth`, `make synth-small`, `make pnr`, `make gate`, `make gate-top_small_order_idle` | the OpenROAD flow, the gate-level reset checks and top-level tests on the small netlist | no |

Gauley-TOE Verification (`doc/verification.rst`) gives the tiers, the
profile of the simulators and the CI budget, and Gauley-TOE Formal Proofs
(`doc/formal.rst`) the proofs with their depths.

`.ci/run` was timed on clean clones of this tree with an empty HOME on
one 8-core machine: the 2-core run pinned to cores 0 and 1 while a layout,
a synthesis and the regress-only tests ran on the other six, and then a
run pinned to cores 2 to 7, which stands for the 8-core case with two cores
fewer, while the layout and one regress seed ran on cores 0 and 1, so
those two figures are upper bounds. The third run, of a tree that differs
from this one in documents only, had the machine to itself:

| Run | Wall time | CPU time | Budget |
|---|---|---|---|
| 6 cores, `taskset -c 2-7 bash .ci/run` | 862 s (14.4 min) | 3,866 s | 30 min on 8 cores |
| 2 cores, `taskset -c 0,1 bash .ci/run` | 1,921 s (32.0 min) | 3,728 s | 75 min |
| 8 cores, `bash .ci/run`, alone on the machine | 793 s (13.2 min) | 4,416 s | 30 min on 8 cores |

All three runs passed. `make regress` (outside CI) was run on this tree as its
regress-only targets (Gauley-TOE Verification, section 1.7): all passed but
one seed, listed under Known issues.

The top-level simulators compile every testbench task as a function of its
own (`/*verilator no_inline_task*/`) at -O2 and run 12 to 24 times faster
than the earlier -O0 build. Design evaluation takes 75 to 94 % of a run.

## Features

- XGMII receive and transmit per port with starts on lane 0 and lane 4,
  CRC-32 at 8 bytes per cycle, deficit idle count, padding, error terminate
  of killed frames, and drop of runt, oversize, bad-FCS and error-coded
  frames.
- Ethernet, 802.1Q, IPv4 and TCP parse with IP and TCP checksums checked on
  the fly, and a 4-tuple CAM that resolves the session one cycle after the
  key. ARP, ICMP, fragments, IP options, non-TCP and unmatched frames go to
  the host receive queue, among them a session's segment received on a port
  that its CAM entry does not name. A segment whose CAM entry names a port
  other than its session's own is dropped and counted.
- TCP active open with MSS and window scale, cumulative ACK, Reno with fast
  retransmit and recovery, RTO with SRTT, RTTVAR, Karn's rule and backoff,
  FIN and RST close, keepalive and zero-window probe. An RST from the venue
  is taken only inside the window, in every state.
- A fixed receive window of 0xFFFF, whose right edge never moves left,
  because in-order data is consumed at line rate and the out-of-order store
  drops what it cannot hold.
- Automatic reconnect after an RST, a retry or keepalive limit, a silence
  timeout or a venue FIN, with a configured first wait doubling to a
  maximum, a new ISS and replay from the next expected inbound sequence.
  Replayed messages below that sequence are dropped from the stream and the
  order table, and a message cut by a close is marked (`cut`) on the next
  segment of its session.
- Keepalive, FIN-WAIT-2, TIME-WAIT and reconnect waits set per session by
  register. MSS and window scale come from header template word 10 alone.
- Venue session layer: login with the next expected inbound sequence, login
  accept with the venue's expected and next sequences and the lost-order
  sweep,
  heartbeats, silence timeout and logout.
- Order-request port with arm checks in fixed cycles, a send-limit check
  that counts the session's own recent commits and frames in flight, late
  fields, go and abort, a per-session throttle of exactly N messages in any
  W cycles, and an own-order table with events for acks, fills, rejects,
  cancels, replaces, lost orders, overfills and unknown IDs. A template
  written under an undecided order aborts it.
- Deframer at 8 bytes per cycle with up to three message ends per beat,
  length prefixes split across segments, commit and kill of delivered bytes,
  and records released only at commit.
- Shared out-of-order store of 256-byte blocks with up to four held runs per
  session. Overlaps with held runs and RCV.NXT are trimmed, touching runs
  merge, killed frames leave no trace, and held runs drain through the
  deframer in the cycles that live frames leave free, sessions in rotation,
  at 5 transfers in every 10 cycles or more under minimum-size frames.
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

The figures below were measured by the tests named on this tree: the CI
tests by `.ci/run`, and the tests and proofs that only `make regress` runs
(Gauley-TOE Verification, section 1.7) by a run of those targets on the
same tree. Every top-level test also checks the send side against the model:
each new-data segment must end inside SND.UNA + min(cwnd, peer window,
4,064), every retransmission and timeout must match the model's RTO, and
every byte sent again must equal the byte first sent at its sequence
number. tshark's TCP analysis of every capture must find no bad checksum
and no flag the test did not cause, and every FCS must match zlib's crc32.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Arm to wire, idle port | exactly 4 cycles | 4 cycles on every order | `top_small_order_idle`, `top_large_order_idle`, `top_large_seq_wrap` |
| Arm to wire, busy port | at most 40 cycles | 32 cycles at most | `top_small_busy_port` |
| Arm to wire, waiting order behind a 292-byte order | at most 40 cycles | 40 cycles | `tx_order_busy` |
| Receive latency, last byte to record | exactly 5 cycles | 5 cycles on every byte | every `top_*_rx_*` test |
| Receive at the minimum gap on both ports | line rate | 1,280,000 bytes per port in 187,502 cycles, every frame length from 64 to 1,518 bytes on both ports, 5-byte gaps, 5-cycle latency on all 2,560,022 bytes | `top_large_rx_line_rate` |
| Stream commit or kill mark after the terminate on `xgmii_rx` | at most 8 cycles (3 after the terminate beat reaches the stream) | 4 to 5 cycles | every `top_small_rx_*` test |
| First drained transfer after the terminate of the frame that fills the gap | t + 15 on an idle port (specification) | t + 15 | `rx_pair_ooo_writeback` |
| First drained transfer after the session becomes ready, between minimum frames | at most 25 cycles (specification) | 19 cycles, then 5 transfers in every 10 cycles | `rx_pair_drain_between` |
| Drain under back-to-back 64-byte frames of other sessions at the minimum gap | first transfer within 25 cycles of ready, at least 5 transfers in every 10 cycles (specification section 4.9.2) | 17 cycles, at least 5 transfers in every 10 cycles over a run of 151 transfers, in both builds | `top_small_drain_line_rate`, `top_large_drain_line_rate` |
| Ready runs on many sessions under the same load | longest wait 2,804 cycles small and 25,036 large, sessions in rotation (section 4.9.2) | 306 cycles over 6 sessions small, 1,414 over 10 sessions large, in rotation order | `top_small_drain_many`, `top_large_drain_many` |
| Drain order of ready sessions | rotation from the last run's session (section 4.9.2) | 5, 6, 7, 0, 2, 5 small and 61, 62, 63, 0, 2, 40, 61 large, where lowest-first would give 5, 0, 2, 5, 6, 7 and 61, 0, 2, 40, 61, 62, 63 | `top_small_drain_rotation`, `top_large_drain_rotation` |
| Late fields accepted | at least arm + 7 | start + 3, which is arm + 7 on an idle port, every tag and lane | `tx_late_deadline` |
| Go or abort accepted | at least 2 cycles before the FCS beat | F - 2 | `tx_go_deadline_lane0`, `tx_go_deadline_lane4` |
| Abort in the last allowed cycle with an ACK queued | no sequence space consumed | 24 of 24 aborted at F - 2, every following ACK and order at the old SND.NXT | `top_small_tx_abort_ack` |
| Orders deciding while the peer window closes | sent, aborted or refused by the window in force | 24 sent, 12 aborted, 12 refused over a 48-cycle sweep | `top_small_tx_window_armed` |
| Retry limit of one | RST one doubled RTO after the retransmission, lost order reported | at tick step 64, timeout 48,835 cycles (model 48,828), RST 97,566 cycles later (model 97,656), lost order reported after the reopen | `top_small_tx_retry_limit` |
| Retransmission cut at the frame cap | 198 bytes untagged, 194 tagged | first and largest retransmission 198 bytes untagged and 194 tagged, 246 bytes outstanding | `top_small_rtx_cut` |
| Staged retransmission and an ACK or window change before its grant | checked at the grant, a segment outside [SND.UNA, SND.NXT) or past the send limit discarded and the rest cut again from the larger of its start and SND.UNA within the send limit (section 8) | with the window cut to 41 bytes while the first cut of 198 bytes was on the wire, 1 segment followed and it lay inside the window, and with an ACK of 164 bytes and that window before the first cut's grant, the cut left as the 41 bytes from the new SND.UNA 14 cycles (small) and 11 cycles (large) after the holding arms released the port and 2 segments followed inside the window, the next timeout resent those 41 bytes from SND.UNA, the other session's order went again at its own timeout, and every order arrived once the window reopened, in both builds | `top_small_rtx_shrink_window`, `top_large_rtx_shrink_window`, `top_small_rtx_shrink_ack`, `top_large_rtx_shrink_ack` |
| Arm refused at the send limit | refused exactly when the order passes the window | refused after exactly floor(W / 41) orders of 41 bytes, for windows W of 123 to 246 bytes | `top_small_arm_send_limit` |
| RTO above the 1 ms floor, Karn's rule | timeout at the model's RTO from SRTT and RTTVAR | at tick step 64, with the venue delay scaled to the same 589 us, 53,648 cycles (model 53,515, RTO 1,096 us), no RTT sample from a fast retransmission | `top_small_tx_rto` |
| RTO firing during a speculative send | order aborted or refused by the collapsed cwnd | at tick step 64, 11 orders chained across the expiry, each armed in cycle F - 2 of the one before; the last accepted order aborted with ABORT_SEND_LIMIT and the next arm was refused SESSION | `top_small_tx_rto_spec` |
| Random loss in both directions | every venue byte once and in order, no new data outside the send limit, every byte sent again equal to the first copy | 20, 10 and 20 per mille loss, duplication and reordering of venue data, engine data and pure ACKs, 600 orders on 2 sessions and 200 on 4 sessions over 2 ports, all matched the model, with 10 fast retransmissions and 1 timeout in the small run and 7 fast retransmissions in the large run | `top_small_tx_loss_random`, `top_large_tx_loss_random` |
| Lost fast retransmission | recovered at the model's RTO | timeout after 390,670 cycles (model 390,625), every retransmitted byte equal to the first copy | `top_small_tx_rtx_loss` |
| Loss of the order that spans 2^32 | recovered with no gap in sequence space | fast retransmission on port 0 and RTO on port 1, SND.NXT wrapped on both | `top_large_tx_wrap_loss` |
| Orders in flight against the model's cwnd | four SMSS at the open, ssthresh after fast recovery | matched the model | `top_small_tx_fast_rtx` |
| Timestamps against the model | to the lane | every stamp matched | every `top_*` test |
| Throttle | exactly N in any W | W - 1 refused, W admitted | `tx_throttle`, `top_small_throttle` |
| Heartbeat interval of 1 ms | 390,625 cycles at the reset tick step, 48,828 at step 64 | 48,824 to 48,832 cycles between heartbeats at step 64 | `top_small_heartbeat` |
| Reconnect backoff | waits of F, 2F and F again after LIVE (F = 2 ms, M = 4 ms), each between T - 1 and T ms | at tick step 64, 95,483, 195,312 and 95,430 cycles from the close to the SYN, as the model gave | `top_small_reconnect` |
| Reconnect with orders and venue messages in flight | SYN after the model's wait, arms refused until the lost-order sweep ends | SYN 358,749 cycles after the close for a 1 ms wait, 56 arms refused SESSION from the login to the end of the sweep, none accepted with sweep events still due | `top_small_reconnect_inflight` |
| Reset release to first accepted transfer | stated in the specification | 132 cycles small, 1,028 large | `top_small_reset_access`, `top_large_reset_access` |
| Last free store block asked for by both ports in one cycle | port 0 gets it (specification section 4.9.1) | port 0's segment held, port 1's dropped and counted, dropped again while the store stayed full and held once it emptied, stream matched the model | `top_large_rx_ooo_last_block` |
| Last free block taken by both ports with frames of unequal length | the earlier take first, each store word at its take cycle (section 4.9.1) | 200 and 40 bytes, 40 and 200 bytes and 300 and 60 bytes raced, outcomes and ACKs matched the model | `top_large_store_race` |
| Last free block wanted by both ports in one take cycle | port 0 (section 4.9.1) | port 1's byte in lane 7 one cycle before port 0's in lane 0, both words taking in the same cycle: port 0's segment held, port 1's dropped and counted | `top_large_store_tie` |
| Replay from three and four messages below the requested sequence | every venue message once on the stream and in the order table (section 5) | 9 duplicates dropped and 42 sequenced messages counted once small, 9 and 41 large, 14 and 56 in the random run, strategy stream matched the venue's | `top_small_replay_early`, `top_large_replay_early`, `top_small_replay_random` |
| Message cut by a close and replayed whole | `cut` on the first transfer of the next segment, the partial copy dropped (section 5.2) | every cut found where the model expected it, including after a killed first segment, and no cut without an open message | `top_small_cut_on_close`, `top_large_cut_on_close`, `top_small_cut_none` |
| Frame of a closed connection waiting behind an order | nothing but the RST leaves after the close (section 5.2) | pure ACK and FIN met a venue RST and a SESSION_CMD reset at 24 offsets, none left | `top_small_close_wait_rst`, `top_small_close_cmd_ack`, `tx_close_pending` |
| Venue loss, reorder and duplication on both ports | every venue byte once and in order, drained bytes used | every byte once and in order at seeds 1 to 5 | `top_large_rx_ooo_random` and its seeds in `make regress` |
| TIME-WAIT restart by the venue's FIN sent again | the configured wait runs again from that FIN, in whole milliseconds (specification section 5.1) | at tick step 64, CLOSED 119,804 cycles after the FIN sent again and 193,045 cycles after the first ACK, for a 3 ms wait | `top_small_timer_regs` |
| Reconnect under loss after the retry limit and after silence | SYN after the model's wait, replay from the next expected sequence | at tick step 64, SYN 46,632 and 97,586 cycles after the two closes for a 1 ms first wait, 28 replayed messages matched the model | `top_small_reconnect_loss` |
| Replay across segment boundaries after three reconnects | replayed venue messages reach the stream once, from the next expected sequence | at tick step 16, three rounds with 1,222 to 2,188 bytes held back at the close, 23 and 99 replayed messages of two sessions matched the model | `top_large_reconnect_replay` |
| Session events at the worst rate of section 5.3 | no event queue overflow with 64-byte segments at the 5-byte gap on both ports, orders sent and every session's timer expiring | 11,700-cycle flood at 99 and 100 frames per 1,000 cycles on each port, 141 order and cancel pairs per port (98 arms refused at the send limit and retried), the heartbeats of all 64 sessions within 500 cycles starting 8,200 cycles into the flood, no segment dropped, queue assertions armed throughout | `top_large_event_worst` |
| Order-table record rate at the worst mix of section 3.5 | no segment refused for record room | no segment dropped, 2,602 order events matched the model, no venue retransmission | `top_large_ordtab_mix` |
| Right edge of the receive window | RCV.NXT + RCV.WND never moves left (RFC 9293, section 3.8.6) | checked by the venue peer on every ACK of every top-level test and by the assertion `a_edge_not_left` | every `top_*` test |
| Venue answer starting right after the engine's frame | SEG.ACK checked against SND.NXT of the frames committed before the answer's header is parsed, a SYN-ACK taken at ISS + 1 once the SYN counts, SEG.ACK above SND.NXT dropped and acknowledged (section 4.6) | 596 cases in each build, answers starting 1 to 18 cycles after the end of the engine's frame, 182 to cancels, 308 to orders with another session's segments or frames on the same port, 66 to SYNs and 40 with SEG.ACK one above SND.NXT, no case failed | `top_*_ack_race_cancel`, `top_*_ack_race_order`, `top_*_ack_race_synack`, `top_*_ack_race_above` |
| Drained run joining stored segments | decodes as the same bytes delivered live | heartbeat segments joined in one run, a length prefix split at the seam, three ends in one beat, matched the live stream byte for byte | `rx_pair_ooo_join` |
| RST from the venue in every state | as section 5.5 states | SYN-SENT, ESTABLISHED at and beyond the window, FIN-WAIT-1, FIN-WAIT-2, TIME-WAIT and a reconnect wait matched the model, nothing sent back | `top_small_rst_syn_sent`, `top_small_rst_window`, `top_small_rst_closing` |
| Reconnect wait capped at the larger of F and M | F, 2F and so on up to the cap | at tick step 64, F = 1 ms and M = 3 ms gave 1, 2, 3 and 3 ms; F = 2 ms and M = 1 ms gave 2 and 2 ms | `top_small_reconnect_cap` |
| Karn's rule after a timeout | no RTT sample from a segment sent again | timeouts at 48,831, 97,679 and 195,327 cycles (model 48,828, 97,656 and 195,312) | `top_small_tx_karn_rto` |
| Two timeouts in a row under loss | second timeout at twice the RTO | 97,656 cycles in the small build, 390,592 cycles in the large build (model 390,625) | `top_small_tx_rto_chain`, `top_large_tx_rto_chain` |
| Arm across the end of fast recovery | send limit seen at t + 13 after the new ACK (section 3.1) | arm at t + 12 accepted, at t + 13 refused; go check at t + 12 sent, at t + 14 aborted | `top_small_tx_fr_arm` |
| Template write during an undecided order | aborted with ABORT_TEMPLATE from cycle 0 to the last go cycle (section 6.3) | every write cycle checked | `tx_mtpl_write_undecided` |
| Lost-order sweep per session | t + 411 small and t + 1,565 large after the login accept's terminate, plus 385 or 1,537 per sweep queued ahead (section 5.6) | 411 and 1,565 alone, 7 and 63 queued sessions within their bounds | `top_small_sweep_time`, `top_large_sweep_time` |
| Timer latency at the worst event rate | at most 672 cycles in the large build with no flag of the session ahead (section 5.3) | 618 cycles at most over 62 sessions, measured to the heartbeat's start character | `top_large_event_worst` |
| Line and branch coverage of the shipped RTL | at least 90 % of lines and of branches per build | small build 96.5 % of lines and 94.8 % of branches, large build 96.0 % and 94.1 %, no exclusion | `make COVERAGE=1 coverage` |
| Cover points of the test plan | every point hit | 63 of 63, over the CI tests of both builds | `make COVERAGE=1 coverage` |
| Deframer proof at two sessions | every committed message delivered once, in order and intact, nothing released before its commit, a killed segment leaves its state, replayed duplicates dropped | proved by k-induction (stream and state) with R = N in CI and with any replay number in regress, records bounded at depth 9 in CI and 12 in regress | `make formal`, `make formal-regress` |
| Retransmit ring proof | appends only on go, none from an aborted frame, frees only on ACK | bounded at depth 24 on a 64-byte ring, contents to depth 15, staged read-back from preloaded rings to depth 19 in regress | `make formal`, `make formal-regress` |
| Arm wait proof | start exactly 4 cycles after an arm on an idle port, within 40 on a busy one | bounded at depth 64 in CI and 96 in regress | `make formal` |
| Mutant table | every live row killed, at most two waived | 33 killed, M28 proved equivalent by eqy, no row waived | `make mutants` |

Gauley-TOE Measured Results (`doc/results.rst`) keeps the longer notes on
the loss and timer tests, and Gauley-TOE Physical Design
(`doc/physical.rst`) the synthesis, layout and gate-level figures.

## Physical design

Both builds are synthesized whole and timed at the slow corner (WC) before
placement, and each unit is laid out alone from one flow configuration
(`syn/config.mk`) and one set of constraints (`syn/constraints.sdc`) with
separate minimum and maximum delays on every port. Gauley-TOE Physical
Design (`doc/physical.rst`) gives every figure with its path and run.

| Build | Cells | Flops | Macros | Worst setup at WC, 2,560 ps | Named paths between units | Make target |
|---|---|---|---|---|---|---|
| Small | 426,010 | 65,657 | 60 | +495.7 ps (from `s_axil_awaddr` to `s_axil_awready`) | +537.0 ps or more | `make synth-small`, `make synth-paths-small` |
| Large | 1,463,863 | 154,607 | 388 | -6.7 ps (gy_csr template write into port 0's gy_txspec), a miss | -6.7 ps on the same path, +363.6 ps or more on the others | `make synth`, `make synth-paths-large` |

The per-unit figures are below: cells (macros included), flops, macros
and the worst setup slack of paths ending in the unit, in the whole-build
netlists. Both builds were synthesized from this tree. The one negative
path of the large build starts at a template write register of gy_csr,
whose inverted output drives 29 loads through one unbuffered INVx1 cell
(579 ps of the path), and ends in the header template forwarding register
of port 0's gy_txspec after the arm checks of gy_txsched and the grant of
gy_txspec. The netlist is timed before placement, where no buffer is
inserted (Known issues).

| Unit | Small: cells, flops, macros | Small: setup | Large: cells, flops, macros | Large: setup |
|---|---|---|---|---|
| gy_time | 4,932, 628, 0 | +1,146.5 ps | 9,390, 1,090, 0 | +1,052.6 ps |
| gy_mac (per port) | 6,658, 386, 0 | +670.2 ps | 6,399 and 6,869, 386, 0 | +120.8 and +294.8 ps |
| gy_rxparse | 9,975, 1,492, 0 | +1,323.4 ps | 52,279, 7,800, 0 | +1,258.9 ps |
| gy_tcprx | 81,375, 8,738, 4 | +682.1 ps | 461,885, 33,386, 16 | +363.6 ps |
| gy_frame (per port) | 35,861, 5,337, 8 | +799.4 ps | 21,647 and 21,690, 2,480, 14 | +649.0 and +747.8 ps |
| gy_session | 79,461, 16,699, 0 | +927.4 ps | 179,789, 34,075, 8 | +962.2 ps |
| gy_ordtab | 29,383, 4,853, 32 | +1,325.2 ps | 145,055, 21,341, 256 | +1,277.4 ps |
| gy_txsched | 27,979, 3,510, 1 | +1,061.9 ps | 179,537, 11,232, 8 | +527.7 ps |
| gy_txspec (per port) | 73,288, 11,473, 8 | +611.4 ps | 96,542 and 96,817, 9,165 and 9,166, 16 | -6.7 and +91.4 ps |
| gy_rtx | 39,909, 5,948, 4 | +1,229.6 ps | 115,043, 12,000, 32 | +668.8 ps |
| gy_csr | 36,690, 6,590, 3 | +537.0 ps | 70,912, 9,617, 8 | +135.6 ps |

The units are laid out at the small build's parameters or, for a unit past
40,000 cells, at a reduced size. Each layout must route every net with no DRC and
no negative setup or hold slack at WC and BC (`scripts/pnr_check.sh`).

| Unit | Size laid out | Result | Cells | Area | Setup WC | Hold BC | DRC | Make target |
|---|---|---|---|---|---|---|---|---|
| gy_time | PORTS 1 | routed, earlier tree | 6,651 | 800.6 um2 | +586.9 ps | +18.5 ps | 0 | `make pnr-gy_time` |
| gy_mac | defaults | routed, earlier tree (before the FCS select fix) | 7,162 | 909.4 um2 | +355.7 ps | +26.6 ps | 0 | `make pnr-gy_mac` |
| gy_rxparse | PORTS 1, SESSIONS 8 | routed, this tree's RTL with `rst_n` a false path | 10,832 | 1,500.5 um2 | +414.2 ps | +27.2 ps | 0 | `make pnr-gy_rxparse` |
| gy_txsched | PORTS 1, SESSIONS 8 | routed, this tree | 32,557 | 3,951.9 um2 | +61.1 ps | +18.0 ps | 0 | `make pnr-gy_txsched` |
| gy_txspec | SESSIONS 2, APPEND_DEPTH 128 | routed, this tree, hold repaired to 40 ps | 36,836 | 4,471.6 um2 | +323.9 ps | +12.7 ps | 0 | `make pnr-gy_txspec` |
| gy_rtx | PORTS 1, SESSIONS 8 | routed, this tree | 42,851 | 5,606.1 um2 | +483.5 ps | +20.8 ps | 0 | `make pnr-gy_rtx` |
| gy_frame | SESSIONS 8 | killed twice for lack of memory in detailed routing; +2.8 ps setup after global route on the deframer's carry loop | 37,865 | | | | | `make pnr-gy_frame` |
| gy_csr | PORTS 1, SESSIONS 8, ORDERS 512 | failed in global routing, 280 overflows beside its densest pins; a retry at 30% utilization was killed in synthesis | 41,767 | | | | | `make pnr-gy_csr` |
| gy_ordtab | PORTS 1, SESSIONS 8, ORDERS 512 | earlier tree, stopped in detailed routing with 8,778 violations and falling | 37,297 | | | | | `make pnr-gy_ordtab` |
| gy_session | none | no size below 40,000 cells (50,865 at 2 sessions) | | | | | | `make pnr-synth-gy_session` |
| gy_tcprx | none | no size below 40,000 cells (48,173 at 2 sessions) | | | | | | `make pnr-synth-gy_tcprx` |

Cells of the unfinished layouts are the flow's counts after global routing.

The small-build netlist passes the top-level tests `order_idle` and
`rx_deframe` in Verilator, flattened to simple gates from the ASAP7 cell
functions (`make gate-top_small_order_idle`, `make
gate-top_small_rx_deframe`). The first netlist failed both on the FCS of
every transmitted frame: the Yosys slang frontend sign-extended a
part-select of a signed variable in the FCS lane select of gy_mac_tx, so
FCS bytes 2 and 3 were lost. The RTL now builds that index by
concatenation. Started from unknown state in Icarus Verilog, the netlists
of five units leave reset with every control output known (`make gate`, on
this tree), and so does the netlist of the whole small build (`make
gate-gy_toe_small`, on an earlier tree).

## Release

This tree is not released as 1.0. Both builds are synthesized from this
tree, but the large build misses the clock at WC before placement by
6.7 ps, and gy_frame, gy_csr, gy_ordtab, gy_session and gy_tcprx have no
signed-off layout (tables above). The unit reset
checks, `make model`, coverage, formal, the regress-only tests and the
regress proofs ran on this tree. The reset check of the whole small build
and the top-level tests on its netlist ran on an earlier tree.

## Known issues

Each line is a feature not yet built, a missed target, a failing test kept
in the suite or a weakness found by reasoning or review. Failing tests are
also listed in `dv/known_issues.txt`, and open review findings in
`doc/design_review.rst`.

| Item | Reason |
|---|---|
| Drained duplicates | A drained transfer whose lanes are all replayed duplicates keeps no lane, so the reference model checks it only through the range of offsets its transfer count allows (Gauley-TOE Verification, section 3.2). A lost or added transfer of that kind inside a stretch of duplicates is not detected. |
| Replay at a transfer end | A message whose first length byte ends a transfer while replayed duplicates remain is dropped from the stream as a duplicate before its type is known, and a session message dropped this way still makes its record (specification section 5). The frame proofs offer this case; the CI induction keeps R = N and proves replay only in regress. |
| Store model | The store model takes the cycles of section 4.9.1 as stated, but moves the RCV.NXT that accepts an RST or FIN at every drained segment's commit instead of at the end of the run, orders a session reset after the bytes of its own cycle, and places the header of every frame as if untagged and without options. After a run end chosen among several inside a stretch of duplicates it accepts any RCV.NXT between the lowest and the latest end, so a segment stored there wrongly is not caught (Gauley-TOE Verification, section 3). |
| Store release bound | Blocks are freed within SESSIONS + 8 cycles of the event that releases them (section 4.9.1). Closes of 58 lower sessions by timer expiries in consecutive cycles, with merges of two more, would free the highest session's blocks at E + 78 against E + 72 (NR-38, found by reasoning). A segment dropped for want of a block then is sent again by the venue. `top_large_release_burst` holds the bound under the burst the ports let it build. |
| Store word forwarding | A drain read of a store word that a stored frame writes in the same cycle takes the written word (NR-33). The test that found the collision passes, and no test builds the cycle on purpose. |
| Drain spacing and merge | Drained commits 9 cycles apart and a merge and a drain end or discard of one session in one cycle rest on assertions (`a_drain_commit_gap`, `a_merge_end_apart`). The header cut with an empty transfer is reached in the unit test only by refusing store reads, and no test builds the discard timing of NR-28. |
| Template write | Covered by the unit test `tx_mtpl_write_undecided` only. |
| Arm check window | Exact only while the hot fields show a commit within 32 cycles, and an entry is dropped after 255 cycles. |
| RST challenge ACK | The RFC 5961 challenge ACK is not built (specification section 5.5). |
| Receiving port | A segment whose CAM entry names a port other than its session's own is dropped and counted, driven only by the unit test `tcprx_foreign_port`. |
| Random loss seeds | Of the random loss tests of the small build on seeds 1 to 5, only seed 1 drew a timeout (one, on session 0), so timeouts under loss are exercised mostly by the directed `tx_rto_chain` tests. |
| Capture order | A pure ACK that starts within a few cycles of a venue segment's terminate can be written to the capture after that segment. |
| Model of closing states | The model learns that a session is CLOSED only from an RST, not from a FIN-WAIT-2 or TIME-WAIT expiry. |
| Formal depth | The record properties of the deframer are bounded (depth 9 in CI, 12 in regress), the ring contents of gy_rtx are checked to depth 15 on a 64-byte ring only, the staged read-back to depth 19 from preloaded rings with no new data, replay is proved by induction in regress only (CI checks it to depth 8, short of a dropped duplicate's end), the arm wait is bounded at depth 64, and no proof covers store ownership. |
| Session pipeline model | The Murphi model checks a three-stage pipeline, and the eight-stage RTL pipeline is covered by directed tests only. |
| M28 proof size | eqy proves M28 equivalent with 2 sessions and 1 port only. |
| Synthesis | The large build misses the clock by 6.7 ps at WC before placement, on the path from the template write register `csr_tpl_wr[34]` of gy_csr through the arm checks of gy_txsched and the grant of gy_txspec into the header template forwarding register of port 0's gy_txspec. 579 ps of it is one INVx1 cell that drives 29 loads, because the netlist is timed before any buffer is inserted. Its earlier synthesis, of a tree before the mends of gy_txspec, gy_txsched and five other units, had +70.2 ps on the same path. Neither build was placed whole, so no timing after buffering exists for this path. gy_tcprx_ooo synthesized alone at the large size has -174.9 ps from its input `reset_session` under the unit budget of 768 ps; in the whole build that input is a register output of gy_session. |
| Acknowledgment check | The receive lane checks SEG.ACK against the frames committed on the port before the segment's header, and gy_session against the commits it has taken before the segment's event. A frame that commits between the two can let the session take an ACK that the lane dropped, and in SYN-SENT open the session without the lane's load of RCV.NXT. Only a peer that acknowledges bytes before they have left can cause it (found by reasoning, no test). |
| Retransmission at the send limit | A timeout's range that the send limit clips is not resumed when an ACK opens the window during the recovery, because gy_session has already moved its resume point to the end of the range. The clipped bytes are sent again at the next timeout (found by reasoning, no test). |
| Layout | gy_rxparse, gy_time, gy_mac, gy_txsched, gy_txspec and gy_rtx have signed-off layouts (gy_time and gy_mac of earlier trees, gy_mac before the FCS select fix). gy_txspec met hold only after its hold repair margin was raised from 20 to 40 ps: with 20 ps it routed with -3.7 ps of hold at BC. The layout of gy_frame was killed for lack of memory in detailed routing on an earlier tree, gy_csr failed in global routing on pin congestion at its left edge (a retry at 30% utilization was killed in synthesis), and gy_ordtab was stopped in detailed routing with its violations falling. gy_frame had +2.8 ps of setup after global routing on the deframer's carry loop. gy_session and gy_tcprx have no size below 40,000 cells (50,865 and 48,173 at 2 sessions). |
| Regress seed | `top_small_tx_loss_random_s5` fails: in cycle 250,848 the store model held 7,263 outcomes, more than its limit of 4,096, so its check could not decide. The other 19 seeded runs pass. |
| Gate level | The unit reset checks (`make gate`) ran on this tree, but the check of the whole small build (`make gate-gy_toe_small`) and the top-level tests `order_idle` and `rx_deframe`, on seed 1 only, ran on a small netlist of an earlier tree. No large netlist was simulated, and no formal check compares RTL and netlist, so another fault of the synthesis frontend outside what those tests exercise would not be found. |
