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

`make mutants` applies each row of the mutant table (`dv/mutants/table.tsv`)
to a copy of the tree and runs the one unit test named in the row there. It
fails when a row survives that is not proved equivalent or waived, and
`dv/mutants/README.rst` describes the rules.

The time of the test command on 2 cores was measured with
`taskset -c 0,1 make -j2 lint elab test mutants` from an empty build folder,
on a machine whose other 6 cores were busy with other builds (load about 20).
Lint and elaboration took 9.5 minutes. After 56 minutes 13 of the 21
Verilator simulators were built and no test had run, because make builds
the simulators ahead of the tests. The run was not timed to its end, and on
such a machine the command does not finish within the 120 minutes that CI
allows. Each session testbench build takes about 25 minutes
there, because gcc compiles its 7 MB model at -Os.

`make model` runs the Murphi models with rumur (outside CI). `make synth`
and `make pnr` call the OpenROAD flow and are not run in CI.

## Features

- XGMII receive and transmit per port with starts on lane 0 and lane 4,
  CRC-32 at 8 bytes per cycle, deficit idle count, padding, error terminate
  of killed frames, and drop of runt, oversize, bad-FCS and error-coded
  frames.
- Ethernet, 802.1Q, IPv4 and TCP parse with IP and TCP checksums checked on
  the fly, and a 4-tuple CAM that resolves the session one cycle after the
  key. ARP, ICMP, fragments, IP options, non-TCP and unmatched frames go to
  the host receive queue.
- Automatic reconnect after an RST, a retry or keepalive limit, a silence
  timeout or a venue FIN, with a configured first wait doubling to a
  maximum, a new ISS and replay from the next expected inbound sequence.
- Keepalive, FIN-WAIT-2, TIME-WAIT and reconnect waits set per session by
  register. MSS and window scale come from header template word 10 alone.
- TCP active open with MSS and window scale, cumulative ACK, Reno with fast
  retransmit and recovery, RTO with SRTT, RTTVAR, Karn's rule and backoff,
  FIN and RST close, keepalive and zero-window probe.
- Venue session layer: login with the next expected inbound sequence, login
  accept with the venue's expected sequence and the lost-order sweep,
  heartbeats, silence timeout and logout.
- Order-request port with arm checks in fixed cycles, a send-limit check
  that counts the session's own recent commits and frames in flight, late
  fields, go and abort, a per-session throttle of exactly N messages in any W cycles, and
  an own-order table with events for acks, fills, rejects, cancels,
  replaces, lost orders, overfills and unknown IDs.
- Deframer at 8 bytes per cycle with up to three message ends per beat,
  length prefixes split across segments, commit and kill of delivered bytes,
  and records released only at commit.
- Shared out-of-order store of 256-byte blocks with up to four held runs per
  session. Overlaps with held runs and RCV.NXT are trimmed, touching runs
  merge, killed frames leave no trace, and held runs drain through the
  deframer at one transfer per cycle when RCV.NXT reaches them. The
  advertised window gives up the bytes held.
- Per-session 4 KiB retransmit rings with re-segmented retransmission.
- Per-session 4 KiB retransmit rings. Retransmissions are re-segmented to
  the largest payload of a 256-byte frame, 198 bytes untagged and 194
  tagged.
- Bound checkers that hold every committed new-data segment inside the
  send window and keep aborted frames out of the retransmit store, run by
  every test that instantiates the units.
- Timestamps to the byte lane with per-port, per-direction offsets.
- AXI4-Lite registers with a shadow configuration set, counters and an
  interrupt, and AXI4-Stream host queues.

## Measured results

The figures below were measured by the top-level tests of `make test`, on
both builds unless a test name says otherwise. The test that measured each
one is named.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Arm to wire, idle port | exactly 4 cycles | 4 cycles on every order | `top_small_order_idle`, `top_large_order_idle`, `top_large_seq_wrap` |
| Arm to wire, busy port | at most 40 cycles | 32 cycles at most | `top_small_busy_port` |
| Arm to wire, waiting order behind a 292-byte order | at most 40 cycles | 40 cycles | `tx_order_busy` |
| Receive latency, last byte to record | exactly 5 cycles | 5 cycles on every byte | every `top_*_rx_*` test |
| Receive at the minimum gap on both ports | line rate | 1,280,000 bytes per port in 187,502 cycles, 5-byte gaps, every frame length from 64 to 1,518 bytes on both ports, 5-cycle latency | `top_large_rx_line_rate` |
| Stream commit or kill mark after the terminate on `xgmii_rx` | at most 8 cycles (3 after the terminate beat reaches the stream) | 4 to 5 cycles | every `top_*` test with receive traffic |
| Late fields accepted | at least arm + 7 | start + 3, which is arm + 7 on an idle port, every tag and lane | `tx_late_deadline` |
| Go or abort accepted | at least 2 cycles before the FCS beat | F - 2 | `tx_go_deadline_lane0`, `tx_go_deadline_lane4` |
| Timestamps against the model | to the lane | every stamp matched | every `top_*` test |
| Throttle | exactly N in any W | W - 1 refused, W admitted | `tx_throttle`, `top_small_throttle` |
| Heartbeat interval of 1 ms | 390,625 cycles | 390,624 cycles between heartbeats | `top_small_heartbeat` |
| First drained transfer after the terminate of the frame that fills the gap | stated in the specification (t + 16 on an idle port) | t + 16 | `rx_pair_ooo_writeback` |
| Reset release to first accepted transfer | stated in the specification | 132 cycles small, 1,028 large | `top_*_reset_access` |
| RTO at the 1 ms floor and its doubling | 390,625 and 781,250 cycles (model) | 390,335 and 781,248 cycles, a third timeout 390,633 | `top_small_tx_rtx_loss` (fails its payload check, see known issues) |
| Retry limit of one | RST one doubled RTO (781,250 cycles) after the retransmission, lost order reported | timeout 390,438 cycles, RST 781,161 cycles later, LOST event after the reopen | `top_small_tx_retry_limit` |
| Orders in flight against the model's cwnd | four SMSS at the open, ssthresh after fast recovery | 22 orders of 41 bytes in a cwnd of 935, 11 in 460 after recovery | `top_small_tx_fast_rtx` |
| Abort in the last allowed cycle with an ACK queued | ABORT_STRATEGY, no sequence space consumed | 24 of 24 aborted at F - 2, every following ACK and order at the old SND.NXT | `top_small_tx_abort_ack` |
| Orders deciding while the peer window closes | SENT, ABORT_SEND_LIMIT or SEND_LIMIT by the window in force | 24 sent, 12 aborted, 12 refused over a 48-cycle sweep | `top_small_tx_window_armed` |
| Keepalive, FIN-WAIT-2 and TIME-WAIT from SHADOW_KEEPALIVE and SHADOW_CLOSE | T - 1 to T ms plus 2 x SESSIONS + 32 cycles | not run | `top_small_timer_regs` |
| Reconnect waits F, 2F, up to max(F, M), new ISS per wait | stated in the specification | first wait of 1 ms: SYN from the next ISS 358,764 cycles after the venue's RST (`top_small_reconnect_inflight`). The backoff sequence was not run | `top_small_reconnect`, `top_small_reconnect_loss` |
| Arm refusal at the send limit | exact, no ABORT_SEND_LIMIT without a window change | windows of 123 to 246 bytes: every order that fit was sent and the next was refused SEND_LIMIT, arms 1 to 12 cycles after the previous status | `top_small_arm_send_limit` |
| Retransmission payload | at most 198 untagged, 194 tagged, the cap used when enough is outstanding | 198 untagged and 194 tagged, first and largest, but with a bad TCP checksum (known issue) | `top_small_rtx_cut` |
| Session events at the stated worst rate | no queue overflow | not run | `top_large_event_worst` |
| Order table at the stated worst mix | no killed frame, every record reaches the table | not run | `top_large_ordtab_mix` |

tshark's TCP analysis of every captured frame found no bad checksum and no
flag the test did not cause, and every FCS matched zlib's crc32, except in
`top_small_tx_fast_rtx` and `top_small_tx_rtx_loss` (see known issues).

Every top-level test also checks the send side: each new-data segment must
end inside SND.UNA + min(cwnd, peer window, 4,064) as the model tracks them,
allowing 64 cycles for the engine to take an ACK, every retransmission and
timeout must match the model's RTO, and every byte sent again must equal the
byte first sent at its sequence number. The `top_*_tx_*` tests make the
venue lose, duplicate and reorder the engine's own segments.

### Synthesis and timing

`make synth` synthesizes the large build in the OpenROAD flow (Yosys with the
slang frontend, hierarchy kept) and times the netlist with OpenSTA at the slow
corner against `syn/constraints.sdc`. Timing is before placement, so it
covers data pins only and no net is buffered. `make synth-small` does the same
for the small build. `scripts/synth_report.sh` prints the figures below from
the flow's reports. The timed netlist is from the tree before the late-field
fix in gy_txspec (see known issues).

| Figure | Large build | Small build | Target |
|---|---|---|---|
| Standard cells | 920,952 | not finished | `make synth`, `make synth-small` |
| Flops | 106,988 | not finished | `make synth`, `make synth-small` |
| Latches | 0 | not finished | `make synth`, `make synth-small` |
| Macros | 246 fakeregfile 128x64, 20 fakeregfile 64x64, 32 fakeram7 256x256 | not finished | `make synth`, `make synth-small` |
| Synthesis wall time, peak memory | 1 h 48 min, 2.4 GB | not finished | `make synth`, `make synth-small` |

The worst setup slack of each unit in the large build, in ps at 2,560 ps, is
listed below. A unit with two ports gives the worse port.

| Unit | Worst slack | Start of the worst path |
|---|---|---|
| gy_ordtab | -2,875 | gy_frame record FIFO, through the key hash to the key RAM address |
| gy_txspec | -32 | order-table key RAM, through the arm checks to the late-field sum |
| gy_csr | 191 | input port `ord_arm` |
| gy_mac | 368 | input port `ord_arm` |
| gy_frame | 620 | gy_frame |
| gy_rtx | 717 | gy_rtx |
| gy_time | 769 | input port `time_in` |
| gy_txsched | 803 | input port `ord_arm` |
| gy_toe (glue) | 833 | gy_toe |
| gy_session | 1,198 | gy_session |
| gy_rxparse | 1,280 | gy_mac |
| gy_tcprx | 1,356 | gy_rxparse |

`make pnr` has not been run. The large build has 920,952 cells, far past the
40,000 at which the requirements allow a reduced size or unit-by-unit
layout, so `make pnr` lays out the small build.

## Known issues

Each line below is a feature not yet built, a missed target, a failing test
kept in the suite or a weakness found by reasoning.

| Item | Reason |
|---|---|
| `top_large_rx_line_rate` fails | Both ports ran at the 5-byte minimum gap with every byte delivered once in 5 cycles, but the venue peer skips frame lengths when it trims segments to the receive window, so the test's every-length check fails. The test is listed in `dv/known_issues.txt`. |
| Out-of-order store at the top level | `top_small_rx_reorder`, `top_small_rx_kill`, `top_small_rx_impair`, `top_small_rx_deframe` and `top_small_rx_cases` pass with the store. `top_large_rx_reorder` has not been run against it and stays in `dv/known_issues.txt`. |
| Drains wait for a quiet port | A drain starts only 6 cycles after the port's last verdict and stops at the next header. Under back-to-back frames at the minimum gap a held run can wait, and frames of its session that arrive while it drains are stored and delivered by a later run. |
| Session messages in a drained run | A drained run is one segment for the deframer, so a fifth session-layer message in one run is a framing error even when the venue sent it in two segments. Runs are cut at 1,460 bytes. |
| Window and held bytes | The window field is 0xFFFF less the bytes held when RCV.NXT last moved, in units of the scale. It stays fixed between moves so duplicate ACKs stay duplicates, and a move while more bytes are held than before moves the right edge of the window left. |
| Store timing | The merge stage S3 (list build and held-byte sum) and the block lookup with allocation are the longest new paths. `make synth` has not been run on them. |
| Out-of-order store and drain not built | In-window segments above RCV.NXT are dropped and acknowledged, so the venue must retransmit them. `top_small_rx_reorder` and `top_large_rx_reorder` fail and are listed in `dv/known_issues.txt`. DR-05 and DR-06 have no test. |
| Checksum counter and drained kill mark | CNT_CSUM_ERR also counts a frame with an error character, which the specification excludes (`top_small_rx_kill`, `top_small_rx_ooo_kill`). A session reset in mid-drain puts the drained run's kill mark on a null transfer (`top_small_rx_ooo_reset_drain`). The tests are listed in `dv/known_issues.txt`. |
| Deframer write-back after the internal commit | RCV.NXT and the ACK state are committed 3 cycles after the terminate, but the deframer state write-back and the release of records come 5 to 6 cycles after it. |
| MSS and window scale have two sources | The SYN carries header template word 10 while gy_tcprx uses SHADOW_MSS. Software must write the same values to both. SHADOW_USER_HI and SHADOW_USER_LO are stored but unused, because the login user comes from template words 8 and 9. |
| Reconnect | No automatic reconnect with backoff. A new connection is opened by SESSION_CMD. SESSION_IN_VSEQ and SESSION_OUT_VSEQ are cleared only by reset. |
| Fixed timers | Keepalive runs at twice the heartbeat interval, and TIME-WAIT and FIN-WAIT-2 last 1 s. No register sets them. |
| Session event queues | Their depth rests on the event-rate bound of 0.61 events per cycle. An overflow is caught only by the bound checker. |
| Order-table record rate | The table takes one operation per cycle. Two ports of back-to-back 12-byte REJECTs bring 1.27 records per cycle (16-byte ACKs 0.95), and back-to-back replace orders on both ports take 0.44 more, so at that mix the application FIFOs fill and segments are refused for record room until the venue retransmits them (Gauley-TOE Interface Specification, section 3.5). A second update pipeline on RAMs with two write ports would be needed. Every arm with a usable template looks up the table in its cycle 1, refused or not, so replace arms presented every cycle keep records out of the table altogether. |
| Forwarded SND.NXT after a retransmission | The table of recent commits in gy_txspec also takes retransmission commits. One that commits before session_hot shows an earlier commit of the same session replaces that commit's end with a lower one, and the next new-data frame of the session can then reuse sequence space. Found by reasoning, no test yet. |
| Order-table timing | Synthesis before placement at the slow corner shows the record set address into the key RAM read addresses at -2.9 ns (fanout of 64 or more per net) and the write address into the forwarding compare at -0.6 ns. A register stage ahead of the key read is needed and not built. |
| Out-of-order store and drain not built | In-window segments above RCV.NXT are dropped and acknowledged, so the venue must retransmit them. `top_small_rx_reorder` and `top_large_rx_reorder` fail and are listed in `dv/known_issues.txt`. DR-05 and DR-06 have no test. |
| Deframer write-back after the internal commit | RCV.NXT and the ACK state are committed 3 cycles after the terminate, but the deframer state write-back and the release of records come 5 to 6 cycles after it. |
| MSS and window scale have two sources | The SYN carries header template word 10 while gy_tcprx uses SHADOW_MSS. Software must write the same values to both. SHADOW_USER_HI and SHADOW_USER_LO are stored but unused, because the login user comes from template words 8 and 9. |
| Reconnect | No automatic reconnect with backoff. A new connection is opened by SESSION_CMD. SESSION_IN_VSEQ and SESSION_OUT_VSEQ are cleared only by reset. |
| Fixed timers | Keepalive runs at twice the heartbeat interval, and TIME-WAIT and FIN-WAIT-2 last 1 s. No register sets them. |
| Session event queues | Their depth rests on the event-rate bound of 0.61 events per cycle. An overflow is caught only by the bound checker. |
| Order-table record rate | The table takes one operation per cycle. Two ports of back-to-back 12-byte REJECTs bring 1.27 records per cycle (16-byte ACKs 0.95), and back-to-back replace orders on both ports take 0.44 more, so at that mix the application FIFOs fill and segments are refused for record room until the venue retransmits them (Gauley-TOE Interface Specification, section 3.5). A second update pipeline on RAMs with two write ports would be needed. |
| Commit record keeps `login_user` | SHADOW_USER_HI and SHADOW_USER_LO are removed and their addresses are reserved, but the field stays in `gy_sess_cfg_t`, always zero, because gy_tcprx and gy_txsched name it in their unused-signal lists. |
| Reconnect at the top level | `top_small_reconnect`, `top_small_reconnect_loss`, `top_small_reconnect_disabled`, `top_small_reconnect_inflight`, `top_small_timer_regs` and `top_large_reconnect_replay` run reconnect and the timer registers against the venue peer and the model. They are listed in `dv/known_issues.txt` until they have run on this RTL. Their 1 ms intervals leave a lower bound of 0 ms on a 1 ms wait, so a doubling that is missing only from the first wait could pass. LOGIN_REJECT and a framing error are not run as disarm causes, and the keepalive default of twice the heartbeat interval is not measured. |
| Replay duplicates | Venue messages are numbered implicitly, so gy_frame cannot tell a replayed message below the requested sequence from a new one. A venue that replays from below the requested number delivers those messages twice. |
| Session event queues | They have no backpressure. Their depth rests on the rate bound of 0.6 events per cycle stated in the specification (section 5.3), which assumes that the out-of-order drain posts at most one commit per 10 cycles per port. No top-level test drives the stated worst case yet, and an overflow is caught only by the bound checker. |
| FIN received again in TIME-WAIT | The TIME-WAIT timer is not restarted by a retransmitted venue FIN, because gy_tcprx passes the FIN flag only for a FIN taken in order. `top_small_timer_regs` (written on the verification branch) fails on this check. The SHADOW_CLOSE value itself is applied. |
| Session event queues | They have no backpressure. Their depth rests on the rate bound of 0.6 events per cycle stated in the specification (section 5.3), which assumes that the out-of-order drain posts at most one commit per 10 cycles per port. No top-level test drives the stated worst case yet, and an overflow is caught only by the bound checker. |
| Session event queues | They have no backpressure. Their depth rests on the rate bound of 0.6 events per cycle stated in the specification (section 5.3), which assumes that the out-of-order drain posts at most one commit per 10 cycles per port. `top_large_event_worst` drives the stated worst case, and an overflow is caught only by the bound checker's assertion, which fails the test. |
| Session control stage size | `gy_session_ctl.sv` holds about 790 lines, over the 600-line guide, because the reconnect decisions share the close and open logic of the TCP state machine. |
| Arm send-limit check | The arm check reads the hot fields, which lag the session's own commits by about 8 cycles, so an arm can pass and then abort at go with ABORT_SEND_LIMIT instead of being refused. |
| Order-table record rate | Below one record per cycle in cycles with a replace arm lookup, a commit write, a replace retire or a sweep step. A flood of replace arms starves venue records. |
| Arm send-limit check | The arm check reads the hot fields, which lag the session's own commits by about 8 cycles, so an arm can pass and then abort at go with ABORT_SEND_LIMIT instead of being refused. |
| Order-table record rate | Below one record per cycle in cycles with a replace arm lookup, a commit write, a replace retire or a sweep step. A flood of replace arms starves venue records. |
| Order-table record rate | The table takes one operation per cycle. Two ports of back-to-back 12-byte REJECTs bring 1.27 records per cycle (16-byte ACKs 0.95), and back-to-back replace orders on both ports take 0.44 more, so at that mix the application FIFOs fill and segments are refused for record room until the venue retransmits them (Gauley-TOE Interface Specification, section 3.5). A second update pipeline on RAMs with two write ports would be needed. |
| Retransmission checksum | In `top_small_rtx_cut` the retransmitted 198-byte and 194-byte segments leave with a bad TCP checksum, found by the venue peer and by tshark. |
| Lost-order sweep | One session at a time, about 2,048 cycles each in the large build. |
| Session pipeline model | The Murphi model checks a three-stage pipeline. The eight-stage RTL pipeline and its per-group forwarding are covered by directed tests only. |
| Timing | `make synth` on the large build fails setup before placement in gy_ordtab (-2,875 ps to the key RAM address and -597 ps in the pipeline, mostly two unbuffered nets of fanout 64 to 195) and in gy_txspec (-32 ps). The gy_txspec path now selects between two precomputed late-field sums and has not been timed again. The small build synthesis (`make synth-small`) was started but had not finished, and `make pnr` has not been run. |
| Formal and coverage | No SymbiYosys proof and no coverage target exist yet. |
| Mutant rows of gy_tcprx not yet run | Rows M34 to M37 were drawn from the tree with the out-of-order store and committed, but their run had not finished when this was written. gy_tcprx is therefore not yet listed in `dv/mutants/units.txt`, and `make mutants` reports the four rows as not run. The other 29 live rows were killed by the test in their row, and M28 survives as proved equivalent. |
| Mutant rows on the merged deframer | M06 to M08 were run on the tree after the out-of-order store merge, while their test had passed on the tree before it. |
| M28 proof size | eqy proves M28 equivalent with 2 sessions and 1 port. The clamp does not depend on the session count, but the proof was not run at 64 sessions, where eqy makes about 7,000 partitions. |
| Retransmission payload | A 194-byte retransmission of a run of orders from SND.UNA, fast or by RTO, carried zeros from about payload offset 104 on, under a bad TCP checksum. Single-order retransmissions were byte-exact. `top_small_tx_fast_rtx` and `top_small_tx_rtx_loss` fail and are listed in `dv/known_issues.txt`. |
| Send-side figures | The interface specification does not state SMSS, the initial cwnd and ssthresh, the RTT sample rules, the initial RTO or whether a backed-off RTO is kept after an ACK that gives no sample. The model takes the rules of the architecture document and RFC 6298, and the tests time one clean order after every backoff so that both readings of the last point agree. |
| Transmit tests not all run | `top_small_tx_rto`, `top_small_tx_rto_spec`, `top_small_tx_loss_random`, `top_large_tx_loss_random` and `top_large_tx_wrap_loss` were written but had not finished a run when this was recorded, so they have no result. Each retransmits runs of orders, so each is expected to meet the retransmission payload fault above. The doubling of the RTO is measured only at the 1 ms floor. |
| Mutants not in CI | `make mutants` runs the table's rows of the units listed in `dv/mutants/units.txt` and takes about 40 minutes here, so it is run outside CI for now. Its results are recorded in `dv/mutants/table.tsv`. |
