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
make -j$(nproc) lint elab test
```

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
- TCP active open with MSS and window scale, cumulative ACK, Reno with fast
  retransmit and recovery, RTO with SRTT, RTTVAR, Karn's rule and backoff,
  FIN and RST close, keepalive and zero-window probe.
- Venue session layer: login with the next expected inbound sequence, login
  accept with the venue's expected sequence and the lost-order sweep,
  heartbeats, silence timeout and logout.
- Order-request port with arm checks in fixed cycles, late fields, go and
  abort, a per-session throttle of exactly N messages in any W cycles, and
  an own-order table with events for acks, fills, rejects, cancels,
  replaces, lost orders, overfills and unknown IDs.
- Deframer at 8 bytes per cycle with up to three message ends per beat,
  length prefixes split across segments, commit and kill of delivered bytes,
  and records released only at commit.
- Per-session 4 KiB retransmit rings with re-segmented retransmission.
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
| Receive at the minimum gap on both ports | line rate | 1,280,000 bytes per port in 203,152 cycles, 5-byte gaps, 5-cycle latency | `top_large_rx_line_rate` (fails its frame-length check, see known issues) |
| Stream commit or kill mark after the terminate on `xgmii_rx` | at most 8 cycles (3 after the terminate beat reaches the stream) | 4 to 5 cycles | every `top_*` test with receive traffic |
| Late fields accepted | at least arm + 7 | start + 3, which is arm + 7 on an idle port, every tag and lane | `tx_late_deadline` |
| Go or abort accepted | at least 2 cycles before the FCS beat | F - 2 | `tx_go_deadline_lane0`, `tx_go_deadline_lane4` |
| Timestamps against the model | to the lane | every stamp matched | every `top_*` test |
| Throttle | exactly N in any W | W - 1 refused, W admitted | `tx_throttle`, `top_small_throttle` |
| Heartbeat interval of 1 ms | 390,625 cycles | 390,624 cycles between heartbeats | `top_small_heartbeat` |
| Reset release to first accepted transfer | stated in the specification | 132 cycles small, 1,028 large | `top_*_reset_access` |

tshark's TCP analysis of every captured frame found no bad checksum and no
flag the test did not cause, and every FCS matched zlib's crc32.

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
| Out-of-order store and drain not built | In-window segments above RCV.NXT are dropped and acknowledged, so the venue must retransmit them. `top_small_rx_reorder` and `top_large_rx_reorder` fail and are listed in `dv/known_issues.txt`. DR-05 and DR-06 have no test. |
| Deframer write-back after the internal commit | RCV.NXT and the ACK state are committed 3 cycles after the terminate, but the deframer state write-back and the release of records come 5 to 6 cycles after it. |
| MSS and window scale have two sources | The SYN carries header template word 10 while gy_tcprx uses SHADOW_MSS. Software must write the same values to both. SHADOW_USER_HI and SHADOW_USER_LO are stored but unused, because the login user comes from template words 8 and 9. |
| Retransmitted segments | Always cut to at most 194 payload bytes, the tagged bound, also for untagged sessions. |
| Reconnect | No automatic reconnect with backoff. A new connection is opened by SESSION_CMD. SESSION_IN_VSEQ and SESSION_OUT_VSEQ are cleared only by reset. |
| Fixed timers | Keepalive runs at twice the heartbeat interval, and TIME-WAIT and FIN-WAIT-2 last 1 s. No register sets them. |
| Session event queues | Their depth rests on the event-rate bound of 0.61 events per cycle. An overflow is caught only by the bound checker. |
| Arm send-limit check | The arm check reads the hot fields, which lag the session's own commits by about 8 cycles, so an arm can pass and then abort at go with ABORT_SEND_LIMIT instead of being refused. |
| Order-table record rate | Below one record per cycle in cycles with a replace arm lookup, a commit write, a replace retire or a sweep step. A flood of replace arms starves venue records. |
| Lost-order sweep | One session at a time, about 2,048 cycles each in the large build. |
| Session pipeline model | The Murphi model checks a three-stage pipeline. The eight-stage RTL pipeline and its per-group forwarding are covered by directed tests only. |
| Timing | `make synth` on the large build fails setup before placement in gy_ordtab (-2,875 ps to the key RAM address and -597 ps in the pipeline, mostly two unbuffered nets of fanout 64 to 195) and in gy_txspec (-32 ps). The gy_txspec path now selects between two precomputed late-field sums and has not been timed again. The small build synthesis (`make synth-small`) was started but had not finished, and `make pnr` has not been run. |
| Formal and coverage | No SymbiYosys proof and no coverage target exist yet. |
| Mutants not in CI | `make mutants` runs the table's rows of the units listed in `dv/mutants/units.txt` and takes about 40 minutes here, so it is run outside CI for now. Its results are recorded in `dv/mutants/table.tsv`. |
