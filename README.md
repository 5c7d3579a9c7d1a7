# Adularia-HTM

Adularia-HTM (`adl_l1`) is the L1 data cache controller of one core: 32 KiB,
8 ways, 64-byte lines, non-blocking with 8 MSHRs, one load and one store per
cycle. It keeps MESI coherence with an inclusive L2 home node over credited
channels and is built to run best-effort hardware transactions whose read and
write sets live in the cache. It is written in SystemVerilog for ASAP7 at
400 MHz. Two builds come from one configuration struct: adl-base, and adl-sig,
which adds a read-set signature.

This is release 1.0 (the `ID` register reads 0x4144_4C10). It misses some
of its targets, and every miss and every check not met is listed under
Known issues with its reason.

The specification is in [doc/](doc/index.rst), and the port-level contract is
[Interface](doc/interface.rst). The register header is `sw/adl_regs.h`.

```
                    +-----------------------------------------------------------+
  load req/rsp <--->|  adl_pipe -------------------- adl_tag                    |
  store req    ---->|  load C0-C3, store buffer,     2 tag macros,              |
                    |  drain D0-D2                   MESI/R/W and LRU flops     |
                    |     |        \                    |                       |
                    |     |         `--------------- adl_data                   |
                    |     |                          8 data macros, row buffer  |
                    |     |                             |                       |
  ctrl req/rsp <--->|  adl_txc                       adl_miss                   |---> REQ
  abort status <----|  transactions,                 MSHRs, write-back buffer,  |<--- DAT in (fill)
  irq          ---->|  clock-gate enable             fill buffers, victims      |<--- RSP in (WB_ACK)
                    |                                   |                       |---> DAT out
  APB3         <--->|  adl_regs                      adl_snoop                  |<--- SNP
                    |  registers, counters           snoop queue S0-S3          |---> RSP out
                    |                                adl_sig (adl-sig build)    |
                    +-----------------------------------------------------------+
                    core port                                        fabric port
```

## Features

- Plain loads and stores end to end, with a load-to-use of 3 cycles on a hit
  and one load plus one store per cycle on in-place and copy hit streams.
- 8-entry merging store buffer of 16-byte rows with store-to-load forwarding,
  lazy drain. Drains are looked up in D0 and D1 and then wait in a 4-entry
  drain queue that issues up to two row reads and two row writes a cycle on
  ways that no snoop, fill or load holds. A load that hits in its first
  compare cycle is answered at most 5 cycles later under drain pressure.
- Tag-first access: one tag read per set, then exactly one data way. A row
  buffer serves repeated reads of one row without a macro enable. Snoop and
  fill accesses reserve their ways a cycle ahead from flops, and the pipe and
  the data array compute the same grants from them, so no grant is returned
  between units.
- Hit under miss, 8 MSHRs with secondary-miss merging, a 32-entry load-wait
  pool and a 4-entry overlay table, S upgrades into the recorded way.
- 4-entry write-back buffer, misses held behind an unacknowledged write-back
  of their line, fill errors answered with error and acknowledged.
- MESI snoops at one per cycle, answered from the line or from a write-back
  entry, SNP_RSP normally 3 cycles after acceptance.
- Credited fabric channels with link-ready after reset. REQ and DAT out leave
  from registers and every credit output comes from a flop, so no output port
  follows an input port in the same cycle.
- Best-effort transactions: flat nesting to depth 7, read and write sets as
  R and W bits beside the tags, a two-cycle commit that touches no macro,
  abort in one edge with six causes, requester-wins conflicts checked in the
  snoop pipe, clean copies (WR_CLEAN) before the first speculative store to a
  dirty line, victim choice around R and W lines with capacity aborts.
- adl-sig: a 2,048-bit read-set signature in four H3-hashed banks, so that R
  lines may leave the cache without an abort.
- R/W flops and the signature on a gated clock, running only around
  transactions.
- APB3 registers with PSLVERR: identification, build, transaction status,
  last abort cause, code and line, a saturating counter per abort cause,
  commits, fill-error status and counters for loads, stores, macro enables,
  MSHR occupancy and cycles. The C header is checked against the RTL by the
  register unit test.

## Tests

```
make test
```

`make test` runs the unit testbenches and every line of
`dv/tests/tests.list` on the builds it names, and ends with a line
`N passed, N failed`. A test fails when a figure it measures misses its
target. A line marked `known` belongs to a listed known issue, and its
failure is counted on a line of its own and does not fail the run.
`make test TESTS="name ..."` runs the named tests only, and `TB_ONLY=1`
compiles only those tests into the top-level testbench. A test is added as
described in the verification plan, section Running the tests.

| Target | Content |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make elab` | Yosys elaboration checks on each build |
| `make test` | unit and top-level tests, directed and random, with the measured figures |
| `make coverage` | line, branch and cover-point coverage of the top-level tests, per build |
| `make formal` | SymbiYosys proofs, every task in parallel |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make model` | Rumur models of the fabric protocol, transactions and pipelines (outside CI) |
| `make synth` | synthesis and timing of both builds at both corners, with cells and flops per unit |
| `make pnr` | layout of both builds as hardened blocks and a top each (outside CI, see below) |
| `make gls` | gate-level run of both netlists, Icarus from unknown state and four top-level tests under Verilator (outside CI, needs `make synth`) |

CI (`.ci/run`) runs `make lint`, `make elab`, `make test COVERAGE=1`,
`make coverage COVERAGE_RUN=0`, `make formal` and `make mutants`, and prints
the wall and CPU time of each step and the CPU total of the run. Every step
runs `NPROC` jobs at a time, `nproc` unless set. The tests run once, with
binaries built for coverage, and `make coverage COVERAGE_RUN=0` measures the data of that run.
On its own, `make coverage` runs `make test COVERAGE=1` first. It needs 90%
of the RTL lines and branches in each build, every cover point hit in at
least one build and data from every run. `dv/tb/coverage_exclusions.txt`
lists excluded lines and cover points with their reasons. It holds five cover
points of the drain queue, the drain and the snoop match of D1 that no
top-level test reaches (see the known issues).

The top-level testbench is one binary per build, with every test in a
process of its own. Generated files that hold mostly test processes are
compiled without optimization and the rest with `-O2`, or `-Os` in the unit
testbenches. Repeated builds share a ccache cache when ccache is installed,
and every mutant copy compiles into the cache of the tree.

One `.ci/run` on a clean clone of main with an empty HOME and an empty
compiler cache, on this 8-core machine with a synthesis on two of the cores
beside it, took 29.1 minutes and 159 CPU minutes (user and system time of
every process), against the aims of 40 minutes and 160 CPU minutes. Run on
two cores alone (`taskset -c 0,1`, so `nproc` gives 2), with layout runs and
tests on the other cores, the same steps took 104 minutes and 168 CPU
minutes, inside the 120 minutes that CI allows.

| Step | Wall | CPU | Result |
| --- | --- | --- | --- |
| `make lint` | 4 s | 4 s | passed |
| `make elab` | 18 s | 18 s | passed |
| `make test COVERAGE=1` | 498 s | 3,378 s | 301 passed, 0 failed, 4 known |
| `make coverage COVERAGE_RUN=0` | 4 s | 4 s | passed |
| `make formal` | 649 s | 3,059 s | 19 tasks passed |
| `make mutants` | 570 s | 3,097 s | 93 killed, m25 waived |

Coverage of the top-level tests (`make coverage`): 131 of the 136 cover
points in the RTL are hit in at least one build, and the other five are
excluded with their reasons.

| Build | Lines | Branches |
| --- | --- | --- |
| adl-base | 2,433 of 2,459 (98.9%) | 1,050 of 1,060 (99.1%) |
| adl-sig | 2,469 of 2,491 (99.1%) | 1,066 of 1,074 (99.3%) |

## Measured results

| Target | Figure | Measured | Make target |
| --- | --- | --- | --- |
| Load-to-use on a hit | 3 cycles | 3 cycles | `make test` |
| Hit throughput, in-place stream | 1 load + 1 store per cycle | 1.00 + 1.00 | `make test` |
| Hit throughput, copy stream | 1 load + 1 store per cycle | 1.00 + 1.00 | `make test` |
| Hit throughput, random stream | 1 load + 1 store per cycle | 0.9998 + 0.84, missed | `make test` |
| MSHRs busy, streaming misses, 40-cycle L2 | at least 7 | 7.70 | `make test` |
| SNP_RSP after snoop acceptance | at most 8 cycles | checked on every snoop | `make test` |
| Commit after drain, write sets of 1 to 64 lines | 2 cycles | 2 cycles | `make test` |
| Conflicting snoop to abort report | at most 4 cycles | 3 cycles | `make test` |
| Conflicting snoop to SNP_RSP | at most 8 cycles | 3 cycles | `make test` |
| SRAM macro enables per access, random transactional mix | at most 1.3 | 2.27 (data 1.18, tag 1.09), missed | `make test` |
| Gated R/W and signature clock off, non-transactional cycles | at least 95% | 97.6% | `make test` |
| Signature false positives, 1,000 snoops to unread lines after 208 R-line evictions | reported | 1.6% (estimate 1.24%) | `make test` |
| Lines and branches covered, each build | at least 90% | 98.9% and 99.1% (adl-base), 99.1% and 99.3% (adl-sig) | `make coverage` |
| Clock, both builds, before placement | 400 MHz | met by the whole design and unit by unit (+455.7 ps adl-base, +432.1 ps adl-sig), every crossing at +432.1 ps or more | `make synth` |
| Clock, both builds, after layout | 400 MHz | not met: `adl_sig` meets it, the other blocks miss setup, no top laid out, see the known issues | `make pnr` |

Synthesis (`make synth NUM_CORES=3`, before placement, data pins only, ideal
clock), run on the RTL as it stands. The flow reads the 2,500 ps period from the SDC. The same run checks that no
output port is reached from an input port through logic alone (no path
found in either build).

| Build | Cells | Flops | Macros | Setup WNS, slow corner | Hold WNS, slow corner | Setup WNS, fast corner | Hold WNS, fast corner |
| --- | --- | --- | --- | --- | --- | --- | --- |
| adl-base | 133,144 | 14,877 | 10 | +876.0 ps | +35.3 ps | +1502.9 ps | +19.4 ps |
| adl-sig | 145,319 | 16,931 | 10 | +821.9 ps | +35.3 ps | +1497.7 ps | +6.4 ps |

`make synth` also synthesizes the design unit by unit, prints cells and
flops per unit, times the units together at the slow corner and prints the
worst setup and hold path of every crossing between blocks, with the units
each path runs through. It fails when a crossing keeps less than 300 ps of
setup slack or any path misses the clock (Microarchitecture, section Port
budgets). Unit by unit adl-base meets 400 MHz with +455.7 ps and adl-sig
with +432.1 ps, every crossing keeps at least that, and `make synth`
passes. The worst path of each build starts at the drain's D1 flops and
runs through the tag compare, to the fill engine's tag-write flop through
the MSHRs in adl-base and through the fill engine's clean-copy block and
the write-back buffer to the MSHRs in adl-sig. Hold slack is at least +35.3 ps in both
builds. `adl_tag` is 36,465 cells in adl-base.

Both builds are above the 40,000 cells at which layout runs whole, so `make
pnr` hardens seven units as blocks (`adl_tag`, `adl_pipe`, `adl_data` and
`adl_miss_wb` once for both builds, `adl_miss_fill` and `adl_snoop` per
build, `adl_sig` for adl-sig) and lays out `adl_l1` of each build with them
as macros. Each block gets port delays from the paths of the unit-by-unit
synthesis and its own floorplan (Microarchitecture, section Layout). The
blocks run `PNR_JOBS` at a time, by default as many as the cores (`nproc`
divided by `NUM_CORES`) and the memory (12 GB a job) allow, and a block that
fails does not stop the others. A single
layout runs as `make build/pnr/reports/<block>-<variant>.rpt`. No top has
been laid out (see the known issues for the blocks).

`make formal` proves the snoop response bound, the MSHR fill accounting, tag
uniqueness, the set-indexed state reads and the hit compares, the drain-busy
equivalence and the transaction controller's properties unbounded. The miss
unit's progress is bounded to depth 32. The single-writer properties are
proven twice, both times bounded. On the whole block, in its smallest
configuration and from reset or from a watched set whose legal line state
the solver picks during reset, they hold to depth 12 on both builds, and the
cover task reaches a snoop downgrade of an M line with data at step 9, a
line going M at step 10, a snoop meeting a WR_BACK before its WB_ACK at step
15 and the data beat of a dirty victim's WR_BACK at step 18. On `adl_tag`,
`adl_miss` and `adl_snoop`, with the pipes as free inputs constrained by
the unit interfaces and the drain queue as four slots, they hold to depth 9
on both builds, and the covers reach a line going M at step 3, a snoop
downgrade with data at 6, a snoop meeting a WR_BACK and the first snoop data
beat at 11 and a WR_BACK data beat at 14. A `race` task reaches a write-back
that leaves after a snoop took its line (see the known issues). The same
rules run in every top-level test, in a checker bound to `adl_l1`. `make
mutants` runs 94 deliberate one-line RTL faults, and m25 is waived as
equivalent, with its proof in `make formal`. The other 93 are killed (CI
figures above).

Protocol models (`make model MODEL_THREADS=2`, outside CI; the last row with
`MODEL_TIMEOUT=3600 MODEL_CONFIGS=tx-full`). What each run checks and leaves
out is in the protocol model chapter.

| Model | States | Result |
| --- | --- | --- |
| Fabric, two caches, two lines | 1,364,176 | no error |
| Transactions, two lines, one transaction at a time, with liveness | 589,886 | no error |
| Transactions, one line, both caches in transactions, with liveness | 10,596 | no error |
| Pipelines, cycle by cycle | 293,339 | no error |
| Transactions, two lines, both caches in transactions, with liveness | 5,891,625 | no error (944 s) |
| Transactions and pipelines as first specified, progress with a lost WB_ACK | | fail as expected |
| Pipelines with the drain queue, plain stores, victims and SNP_SHARED | 741,701 | no error (146 s) |
| Pipelines with the drain queue, transactions | 1,273,342 | no error (275 s) |
| Pipelines with a one-slot drain queue, D0 held for room | 771,301 | no error (165 s) |
| Drain queue without the same-row order, the S1 match, the D1 events or the S1 rule for a held victim way | | each fails as expected |

Gate-level run (`make gls`, outside CI, here `dv/gls/run.sh` per simulator
and build as `make gls` calls it), on netlists of `make synth` from the
release RTL. In Icarus, from unknown state, every flop with a reset and the
clock-gate latch is known after each reset (6,769 in adl-base, 8,823 in
adl-sig), no output carries an unknown bit after link-up, payloads included,
and all 116 checks of the harness pass in both builds. Besides loads,
stores, a commit, a conflict abort and a reset in traffic, the netlist sends
a WR_BACK of a dirty victim and takes its WB_ACK, takes an S grant and
upgrades the line by RD_UNIQUE, receives errored fills, aborts a
transaction on `irq_i` and takes register writes. The top-level tests
`smoke`, `tx_commit_latency`, `tx_conflict_latency` and `reset_mid_traffic`
pass on both netlists under Verilator, which shows function but no unknown
values.

## Known issues

- The random hit stream misses the hit throughput target: 0.9998 loads and
  0.84 stores per cycle against 1 + 1 (`make test`, `random_hit_stream`,
  marked `known`), with the drain queue and one revision of its D0 rule
  (both measured at 0.84 stores). Each partial store holds a queue slot for a row read and a
  row write on its way, a candidate that loses its way to the load or to a
  snoop or fill reservation keeps its slot, and the queue's room then holds
  the copy 1 read of D0. The in-order drain it replaces carried 0.74 + 0.86.
- The random transactional mix takes 2.27 SRAM macro enables per access
  against at most 1.3 (`make test`, `tx_power_mix` with
  `+targets=sram_enables_per_access`, marked `known`): 1.18 data-macro and
  1.09 tag-macro enables. Tag-first access reads a tag macro before the one
  data way of a lookup, so a hit that reads its way costs two enables, and
  only the row buffer saves the data enable.
- `make pnr` fails: no block but `adl_sig` meets timing after layout, and
  no top has been laid out. `adl_sig` (adl-sig) routed with no DRC
  violation and met setup and hold at both corners (+383.9 and +50.6 ps at
  the slow corner, +767.0 and +38.0 ps at the fast one). The routing
  congestion of `adl_tag` and the power-grid failure of `adl_data` are
  mended by their floorplans (Microarchitecture, section Layout). The other
  blocks miss setup on paths that run from an input port to an output port
  in one cycle, and on flop-to-output paths:
  - Each port budget puts the block edge at half the slack of the worst
    path through the net, so a block that a path crosses from input to
    output keeps only the logic delay that synthesis gave it, a port takes
    the budget of its latest bit, and a block shared by both builds takes
    each port's tighter budget on its own, which leaves the pair
    `snp_wb_hold_i` to `gone_o` of `adl_miss_wb` 12 ps less than no time.
    These are the two-boundary paths of the Crossings section, among them
    the set-indexed reads and hit compares of `adl_tag`, the D1 miss and
    clean-copy requests and `ld_miss.tx` of `adl_pipe`, and
    `conflict_pending` of `adl_snoop`.
  - The clock trees of the blocks have 115 to 294 ps of insertion delay,
    and the budgets assume 80 ps, so every flop-to-output path pays the
    difference.
  - Detailed routing of `adl_tag`, `adl_data` and `adl_pipe` needed 7.5 to
    over 15 GB, and none of their runs ended.

  Best figures of the last runs of the block step of `make pnr`, at the slow
  corner, each block alone on one to three cores. Earlier budgets are those
  of the RTL before the drain queue's pick change and the restructured port
  paths, and differ from the present ones port by port.

  | Block | RTL and budgets | Reached | Setup WNS | Hold WNS |
  | --- | --- | --- | --- | --- |
  | `adl_sig`, adl-sig | present RTL, laid out with the earlier budgets and timed again with the present ones | routed, no DRC violation | +383.9 ps | +50.6 ps |
  | `adl_tag`, shared | present RTL, earlier budgets | global routing with no overflow; detailed routing stopped at 30% of its first pass with 8,177 open violations at 15 GB | -383.9 ps | +20.1 ps |
  | `adl_pipe`, shared | RTL before the drain queue's pick change, earlier budgets | global routing; detailed routing ended by lack of memory at 7.5 GB | -643.2 ps (fast corner -490.5 ps) | -2.4 ps (estimate) |
  | `adl_data`, shared | RTL before its decoded macro selection, ports buffered, earlier budgets | global routing with no overflow; detailed routing ended by lack of memory at 9.3 GB | -98.1 ps (fast corner +163.7 ps) | +33.0 ps |
  | `adl_miss_fill`, adl-base | present RTL and budgets | routed, no DRC violation | -30.4 ps on `dr_block_o` and `copy_block_o` (fast corner +46.5 ps) | +33.6 ps |
  | `adl_miss_fill`, adl-sig | present RTL, earlier budgets | clock tree | -25.3 ps | not measured |
  | `adl_miss_wb`, shared | present RTL, earlier budgets | clock tree | -175 ps | not measured |
  | `adl_snoop`, adl-base | RTL before the snoop lookup moved to the top, earlier budgets | global routing | -67.3 ps (fast corner -38.1 ps) | +20.1 ps |
  | `adl_snoop`, adl-sig | as adl-base | clock tree | -151.2 ps (fast corner -32.7 ps) | +1.3 ps |

  A later run of `adl_data` on the present RTL and budgets was stopped in
  global routing. Figures before detailed routing are from the flow's
  estimated wires. The
  worst `adl_snoop` paths were `conflict_pending_o` and the snoop lookup's
  set, which now goes to `adl_tag` from the top without passing the block.
  Besides the port budgets, mending the rest needs the two-boundary paths
  registered or computed where they end, which changes unit interfaces.
- Neither single-writer proof holds eight steps beyond its deepest cover,
  and neither is unbounded. On the whole block it is bounded to depth 12
  with covers at steps 9 to 18. On `adl_tag`, `adl_miss` and `adl_snoop`
  with the pipes as constrained free inputs it is bounded to depth 9 with
  covers at steps 3 to 14. Simulation checks the same rules in every
  top-level test.
- A WR_CLEAN or WR_BACK whose entry waits for a REQ credit can leave after a
  snoop has taken its line (the unit-level `race` cover task reaches both at
  steps 7 and 10). The interface lets the home node drop a write-back from a
  block that is no longer the owner, so no data is lost, but the
  single-writer rule as written forbids the message, and the unit-level
  proof assumes the clean-copy case away.
- The miss unit's progress proof is bounded (depth 32), not unbounded.
- Five cover points are not reached by any top-level test and are excluded
  from `make coverage` with their reasons: `c_row_order_wait` (two entries
  of one row in the queue, which the store buffer's order prevents in the
  whole block), `c_abort_full` (an abort with four queued entries),
  `c_drain_clean_wait` (a clean copy waiting for a queued plain write of its
  line), and `c_snoop_s1_drain_d1` and `c_snoop_drain_d1_tx` (a snoop in S1
  meeting a drain in D1, which now lasts one cycle). `tb_dqueue` drives the
  first, and `tb_snoop` drives the D1 match inputs of the last two.
- A transactional load reaches a victim in its judging cycle at the top
  level only when it takes every byte from the store buffer
  (`victim_load_touch`, one offset in each build). The test fails if its
  sweep no longer reaches that cycle.
- The testbench's reference model watches a line of the write set for
  conflicting snoops only after a `CtrlFence` answered in the transaction,
  so write-set conflicts without a fence are checked by their directed tests
  alone, and signature false positives are not modelled.
- Some checks of the unit testbench `tb_pipe` follow the design's internal
  state rather than a model of their own: which loads the replay bound
  watches, the store buffer's MSHR waits and dropped stores, and the line of
  each drain write. `tb_pipe` does not check `ld_c1_tx_valid`,
  `ld_c2_tx_valid` or `ld_c2_line`, which the top-level tests reach through
  conflicts. `victim_load_touch` sorts its trials by the victim invalidation
  and load touch signals inside the block to choose the adl-sig outcome it
  expects.
- Loads waiting for a fill are answered from the load-wait pool lowest index
  first, not oldest first.
- The load replay bound of 5 cycles holds under drain pressure only. Snoop
  and fill traffic on the load's way is outside it.
- Mutant m85 sets a flag that feeds only an assertion of `adl_pipe_dqueue`,
  and m88 is killed by the one-client-per-macro assertion of `adl_data`
  rather than by the testbench's model.
