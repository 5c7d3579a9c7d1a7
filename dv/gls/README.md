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
expected values come from its own line model (`home_mem` and `core_view`) and
its own counts of loads, stores, commits and errored fills, not from the
design. The home node grants reads E unless a step asks for an S grant or an
errored fill of the line, and takes every write-back and snoop beat. An
errored fill carries state S and inverted data, which the block must ignore.
Every wait is on a handshake or a message and ends the run after 3,000
cycles. A fixed number of cycles is checked only where the interface
chapter gives a bound, for the snoop response and the conflict abort.

| Step | Content |
| --- | --- |
| Power-on reset | Clock runs with `rst_ni` high, then `rst_ni` falls between edges for 4 cycles |
| Link-up | `hn_link_ready_i` rises, credits are exchanged |
| Registers | `ID`, `BUILD`, `STATUS` |
| Smoke | Store and load misses and hits, a partial store, `CtrlFence` |
| Commit | A transaction with a store and two loads commits; SNP_SHARED then returns the committed line |
| Abort | A transaction reads one line and writes another; SNP_INVAL with `req_tx` set aborts it, the written line is read back with its old value, `LAST_ABORT`, `LAST_ABORT_LINE` and `ABORTS_CONFLICT` are read |
| Write-back | Stores fill the eight ways of set 40 with dirty lines and a ninth line misses; exactly one WR_BACK of one of the eight and one data beat equal to its stored line are sent, its WB_ACK credit comes back, and all nine lines are read back |
| Shared grant | A load miss is answered from an RD_SHARED granted S; a store to the line then sends RD_UNIQUE, the line is read back and SNP_SHARED returns it with the store |
| Fill error | An errored fill answers its waiting load with `error` and drops a waiting store; `FILL_ERROR`, `FILL_ERRORS` and `STORE_DROPS` are read, `FILL_ERROR` ignores a write of 0 to bit 0 and clears on a write of 1, and the lines are fetched again |
| Interrupt | `irq_i` rises in a transaction with a store in its line; the report with cause interrupt is held while `abort_ready_i` is low and taken once, the store is gone, `LAST_ABORT`, `LAST_ABORT_LINE` and `ABORTS_INTERRUPT` are read and `CtrlCommit` answers `StatusError` |
| Register writes | `LOADS`, `STORES`, `COMMITS` and `FILL_ERRORS` match the harness counts; writes to 0x060, 0xFFC, 0x00E and `ID` and a read of 0x060 get `pslverr_o` and change nothing; a write of `CONTROL.CLEAR_COUNTERS` clears the counters, `CONTROL` reads 0, `CYCLES` restarts and `LAST_ABORT` is kept |
| Reset in traffic | `rst_ni` falls with two loads waiting, a fill delivered and a read still queued; afterwards stored lines read their home-node values, and `LOADS`, `STORES` and `FILL_ERROR` count from the reset |

| Check | When |
| --- | --- |
| Every ready, valid and credit output, `link_ready_o`, `pready_o` and `pslverr_o` known | Every cycle from the fall of `rst_ni` |
| Those outputs low, and readies and `link_ready_o` low until edge 2 | While `rst_ni` is low and up to edge 2 |
| Every bit of every output known, payloads included, whether their valid is set or not | Every cycle from link-up |
| Every flop with reset and the clock-gate latch known | After each reset and after link-up |
| Load data and errors, control responses, snoop responses and data, write-back data, register values and `pslverr_o` | As each arrives |
| Fabric credits, ids, message order and REQ opcodes | As each message arrives |
| Abort report held with a stable cause until taken, and taken once | While `abort_ready_i` is low and after it rises |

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

Netlists of `make synth` (`1_2_yosys.v`) of the RTL in which the REQ and DAT
out payload registers have a reset, run on a shared machine with
`make gls GLS_SIMULATORS=icarus` and `make gls GLS_SIMULATORS=verilator`.

| Check | adl-base | adl-sig |
| --- | --- | --- |
| Reset flops and clock-gate latch known after each reset | 6,259 of 6,259 | 8,307 of 8,307 |
| Flops without reset, unknown after the power-on reset | 7,552 of 7,552, all datapath | 7,552 of 7,552, all datapath |
| Data, response and register checks of the harness | 116 passed | 116 passed |
| REQ reads, write-backs, S grants, errored fills | 35, 3, 1, 2 | 35, 3, 1, 2 |
| Abort report after `irq_i` rose | 2 cycles | 2 cycles |
| Macro accesses with unknown controls after the first release | 0 | 0 |
| Control outputs unknown after reset | none | none |
| Payload outputs unknown after link-up | none | none |
| Verilator: `smoke`, `tx_commit_latency`, `tx_conflict_latency`, `reset_mid_traffic` | passed | passed |

The write-back step sends three WR_BACKs, the first for the ninth miss and
two more while the evicted lines are read back, and the data beat of each
matches the harness's line.

One Icarus run takes 70 to 90 seconds per build. The Verilator testbench
took 10.5 minutes to compile for adl-base and 10 minutes for adl-sig (15 to
26 minutes in earlier runs) and is kept while its sources are unchanged, and
its four tests take 13 seconds. `make gls` therefore stays
outside CI.
