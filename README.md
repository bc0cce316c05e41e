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
| Stream commit or kill mark after the terminate on `xgmii_rx` | at most 8 cycles (3 after the terminate beat reaches the stream) | 4 to 5 cycles | every `top_*` test with receive traffic |
| Late fields accepted | at least arm + 7 | start + 3, which is arm + 7 on an idle port, every tag and lane | `tx_late_deadline` |
| Go or abort accepted | at least 2 cycles before the FCS beat | F - 2 | `tx_go_deadline_lane0`, `tx_go_deadline_lane4` |
| Timestamps against the model | to the lane | every stamp matched | every `top_*` test |
| Throttle | exactly N in any W | W - 1 refused, W admitted | `tx_throttle`, `top_small_throttle` |
| Heartbeat interval of 1 ms | 390,625 cycles | 390,624 cycles between heartbeats | `top_small_heartbeat` |
| Reset release to first accepted transfer | stated in the specification | 132 cycles small, 1,028 large | `top_*_reset_access` |

tshark's TCP analysis of every captured frame found no bad checksum and no
flag the test did not cause, and every FCS matched zlib's crc32.
