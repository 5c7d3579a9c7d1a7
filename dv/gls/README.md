# Gate-level run

`make gls` simulates the synthesized netlist of each build, as written by
`make synth` (`1_2_yosys.v`), in two simulators. It needs `make synth` first
and fails when a netlist is missing.

## Icarus Verilog, from unknown state

`gls_tb.sv` drives the netlist with the platform cell models
(`$FLOW_HOME/platforms/asap7/verilog/stdcell`, RVT, and `empty.v`) and the
macro models of `gls_macros.v`. No flop, latch or macro word is initialized,
so the block starts with every state element unknown. A macro access with an
unknown enable, address or write enable makes the whole array unknown and is
an error once the first reset has been released.

The harness plays the core, the home node and the APB master itself. Its
expected values come from its own line model (`home_mem` and `core_view`),
not from the design. The home node grants every read E and takes every
write-back and snoop beat.

| Step | Content |
| --- | --- |
| Power-on reset | Clock runs with `rst_ni` high, then `rst_ni` falls between edges for 4 cycles |
| Link-up | `hn_link_ready_i` rises, credits are exchanged |
| Registers | `ID`, `BUILD`, `STATUS` |
| Smoke | Store and load misses and hits, a partial store, `CtrlFence` |
| Commit | A transaction with a store and two loads commits; SNP_SHARED then returns the committed line |
| Abort | A transaction reads one line and writes another; SNP_INVAL with `req_tx` set aborts it, the written line is read back with its old value, `LAST_ABORT`, `LAST_ABORT_LINE` and `ABORTS_CONFLICT` are read |
| Reset in traffic | `rst_ni` falls with two loads waiting, a fill delivered and a read still queued; afterwards stored lines read their home-node values |

| Check | When |
| --- | --- |
| Every ready, valid and credit output, `link_ready_o`, `pready_o` and `pslverr_o` known | Every cycle from the fall of `rst_ni` |
| Those outputs low, and readies and `link_ready_o` low until edge 2 | While `rst_ni` is low and up to edge 2 |
| Every bit of every output known, payloads included, whether their valid is set or not | Every cycle from link-up |
| Every flop with reset and the clock-gate latch known | After each reset and after link-up |
| Load data, control responses, snoop responses and data, register values | As each arrives |
| Fabric credits, ids and message order | As each message arrives |

`state.py` writes the state scan from the netlist. The scan of each step
lists every unknown flop in `build/gls/<build>/unknown_<step>.txt`, and the
run prints them grouped by register. Before the first reset the scan must see
unknown flops, which shows that it can.

## Verilator, top-level testbench

Yosys writes the cell functions from the Liberty files, `gls_icg.sv` models
the clock gate, whose Liberty cell has only a state table, and the macros use
the models of `rtl/sim`. `adl_l1_netlist.sv` takes the name `adl_l1`, so
`tb_top` runs unchanged on the netlist. The tests are `smoke`,
`tx_commit_latency`, `tx_conflict_latency` and `reset_mid_traffic`, seed 1.
Verilator has no unknown values, so this part shows function only.

## Options

| Variable | Default | Meaning |
| --- | --- | --- |
| `GLS_BUILDS` | `base sig` | Builds to run |
| `GLS_SIMULATORS` | `icarus verilator` | Simulators to run |
| `GLS_TESTS` | the four tests above | Top-level tests for Verilator |
| `GLS_TIMEOUT` | 3600 | Wall-clock limit of one simulation, in seconds |

## Results

Netlists of `make synth` on this branch, run on a shared machine.

| Check | adl-base | adl-sig |
| --- | --- | --- |
| Reset flops and clock-gate latch known after each reset | 5,699 of 5,699 | 7,747 of 7,747 |
| Flops without reset, unknown after the power-on reset | 8,112 of 8,112, all datapath | 8,112 of 8,112, all datapath |
| Data, response and register checks of the harness | 38 passed | 38 passed |
| Macro accesses with unknown controls after the first release | 0 | 0 |
| Control outputs unknown after reset | none | none |
| Payload outputs unknown after link-up | `req_o` and `dat_o`, see below | `req_o` and `dat_o`, see below |
| Verilator: `smoke`, `tx_commit_latency`, `tx_conflict_latency`, `reset_mid_traffic` | passed | passed |

The Icarus run fails its output check in both builds. `req_o` (43 bits) and
`dat_o` (517 bits) come from the payload registers of the fabric unit, which
have no reset, so they are unknown from link-up until the first REQ (23
cycles in this run) and the first DAT out beat (111 cycles). Their valids are
low in all those cycles. No other output carries an unknown bit after reset.
Those two registers have had a reset since this run, and the gate-level run
has not been repeated on a netlist with it.

One Icarus run takes about 2 minutes per build. The Verilator testbench takes
15 to 26 minutes to compile per build and is kept while its sources are
unchanged, and its four tests take 1 to 2 minutes. `make gls` therefore stays
outside CI.
