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
make lint elab test
```

`make model` runs the Murphi models with rumur (outside CI). `make synth`
and `make pnr` call the OpenROAD flow and are not run in CI.
