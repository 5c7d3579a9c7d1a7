# Adularia-HTM

Adularia-HTM (`adl_l1`) is the L1 data cache controller of one core: 32 KiB,
8 ways, 64-byte lines, non-blocking with 8 MSHRs, one load and one store per
cycle. It keeps MESI coherence with an inclusive L2 home node over credited
channels and is built to run best-effort hardware transactions whose read and
write sets live in the cache. It is written in SystemVerilog for ASAP7 at
400 MHz. Two builds come from one configuration struct: adl-base, and adl-sig,
which adds a read-set signature.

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
  and one load plus one store per cycle on hit streams.
- 8-entry merging store buffer of 16-byte rows with store-to-load forwarding,
  lazy drain and a drain pipe with read-modify-write. A load that hits in its
  first compare cycle is answered at most 5 cycles later under drain pressure.
- Tag-first access: one tag read per set, then exactly one data way. A row
  buffer serves repeated reads of one row without a macro enable.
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
`N passed, N failed`. `make test TESTS="name ..."` runs the named tests only.

| Target | Content |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build |
| `make elab` | Yosys elaboration checks on each build |
| `make test` | unit and top-level tests, directed and random, with the measured figures |
| `make model` | Rumur models of the fabric protocol, transactions and pipelines (outside CI) |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make coverage` | line, branch and cover-point coverage of the top-level tests |
| `make synth` | synthesis and timing of both builds at both corners |
| `make pnr` | layout (see below) |

CI (`.ci/run`) runs `make lint`, `make elab`, `make test COVERAGE=1`,
`make coverage COVERAGE_RUN=0`, `make formal` and `make mutants`, and prints
the time of each step and of the whole run. The tests run once.
`make test COVERAGE=1` runs the same list as `make test` with the top-level
binaries built for coverage, and `make coverage COVERAGE_RUN=0` measures the
data of that run. On its own, `make coverage` runs `make test COVERAGE=1`
first. It needs 90% of the RTL lines and branches in each build, every cover
point hit in at least one build and data from every run. Lines and branches
that are left out are listed with their reasons in
`dv/tb/coverage_exclusions.txt`, which is empty.

The top-level testbench is one binary per build. Verilator inlines every task
into the test process that calls it, so the generated files that hold mostly
test processes are compiled without optimization and the rest with `-O2`.
The times below were measured with `NPROC=3` on an 8-core machine shared with
other jobs (load average 10 to 22), so they are longer than on an idle one.
CPU time is the sum over all processes.

| Step | Wall | CPU | Make target |
| --- | --- | --- | --- |
| Build of `Vtb_top`, adl-base | 773 s | 787 s | `make build/tb/base/Vtb_top NPROC=3` |
| Build of `Vtb_top`, adl-sig | 723 s | not measured | `make test NPROC=3` |
| Build of `Vtb_top` with coverage, adl-base | 536 s | not measured | `make test NPROC=3 COVERAGE=1` |
| Build of `Vtb_top` with coverage, adl-sig | 650 s | not measured | `make test NPROC=3 COVERAGE=1` |
| Build of `Vtb_top` with `random_plain` only, adl-base and adl-sig | 107 s and 123 s | not measured | `make test NPROC=3 TB_ONLY=1 TESTS=random_plain` |
| The 210 top-level runs of both builds, binaries already built | 472 s | 933 s | `make test NPROC=3 TESTS="..."` |
| Both coverage builds and the 210 top-level runs | 2,096 s | 3,083 s | `make test NPROC=3 COVERAGE=1 TESTS="..."` |
| Coverage figures from that run | 6 s | 6 s | `make coverage COVERAGE_RUN=0` |

`TESTS="..."` names every top-level test of `dv/tests/tests.list`, so the
unit testbenches were neither built nor run in these measurements. The 210
runs take 1,399 s when their wall times are added up without coverage and
2,717 s with it.

Coverage of the top-level tests (`make coverage COVERAGE_RUN=0`):

| Build | Lines | Branches | Cover points hit |
| --- | --- | --- | --- |
| adl-base | 1,907 of 1,934 (98.6%) | 837 of 846 (98.9%) | 120 of 124 in either build |
| adl-sig | 1,934 of 1,958 (98.8%) | 849 of 856 (99.2%) | |

## Measured results

| Target | Figure | Measured | Make target |
| --- | --- | --- | --- |
| Load-to-use on a hit | 3 cycles | 3 cycles | `make test` |
| Hit throughput, in-place stream | 1 load + 1 store per cycle | 1.00 + 1.00 | `make test` |
| Hit throughput, copy stream | 1 load + 1 store per cycle | 1.00 + 1.00 | `make test` |
| Hit throughput, random stream | 1 load + 1 store per cycle | 0.74 + 0.86, missed | `make test` |
| MSHRs busy, streaming misses, 40-cycle L2 | at least 7 | 7.69 | `make test` |
| SNP_RSP after snoop acceptance | at most 8 cycles | checked on every snoop | `make test` |
| Commit after drain, write sets of 1 to 64 lines | 2 cycles | 2 cycles | `make test` |
| Conflicting snoop to abort report | at most 4 cycles | 3 cycles | `make test` |
| Conflicting snoop to SNP_RSP | at most 8 cycles | 3 cycles | `make test` |
| Data-macro enables per access, random transactional mix | at most 1.3 | 1.16 (tag enables 1.06) | `make test` |
| Gated R/W and signature clock off, non-transactional cycles | at least 95% | 97.6% | `make test` |
| Signature false positives, 1,000 snoops to unread lines after 208 R-line evictions | reported | 1.3% (estimate 1.24%) | `make test` |
| Clock, both builds, before placement | 400 MHz | met, see below | `make synth` |
| Clock, both builds, after layout | 400 MHz | not run | `make pnr` |

Synthesis (`make synth`, before placement, data pins only). The same run
checks that no output port is reached from an input port through logic alone
(806 input ports checked, no path found in either build).

| Build | Cells | Flops | Macros | Setup WNS, slow corner | Setup WNS, fast corner |
| --- | --- | --- | --- | --- | --- |
| adl-base | 127,108 | 13,820 | 10 | +711.6 ps | +1392.3 ps |
| adl-sig | 139,148 | 15,868 | 10 | +425.9 ps | +1348.4 ps |

Both builds are above the 40,000 cells at which layout runs whole, so
`make pnr` lays out the design unit by unit from the same configuration and
constraints. It has not been run for this release.

`make formal` proves the snoop response bound, the MSHR fill accounting, tag
uniqueness, the drain-busy equivalence and the transaction controller's
properties unbounded, and the miss unit's progress to depth 28. `make
mutants` runs 47 deliberate one-line RTL faults: 46 are killed and one is
waived as equivalent, with its proof in `make formal`.

Protocol models (`make model MODEL_THREADS=2`, outside CI):

| Model | States | Result |
| --- | --- | --- |
| Fabric, two caches, two lines | 1,364,176 | no error |
| Transactions, two lines, no liveness | 589,886 | no error |
| Transactions, one line, with liveness | 10,596 | no error |
| Pipelines, cycle by cycle | 293,339 | no error |
| Transactions and pipelines as first specified | | fail as expected, each failure is now a rule |

## Known issues

- The random hit stream misses the hit throughput target: 0.74 loads and
  0.86 stores per cycle against 1 + 1 (`make test`). Random rows make loads
  and drains collide on one way's single-port macro, and the row buffer
  rarely helps.
- `make pnr` and the gate-level simulation from unknown state have not been
  run.
- `make coverage` fails because four cover points are hit in neither build:
  `c_error_read_set_held` and `c_rechoose_copy` in `adl_miss_fill`,
  `c_copy_refused_line` in `adl_miss_wb` and `c_tag_gang_inval_drain` in
  `adl_tag`. No test has been written for them yet. Lines and branches are
  above 90% in both builds (see Tests).
- Loads waiting for a fill are answered from the load-wait pool lowest index
  first, not oldest first.
- The load replay bound of 5 cycles holds under drain pressure only. Snoop
  and fill traffic on the load's way is outside it.
- The miss unit's progress proof is bounded (depth 28), not unbounded, and
  the full two-line transaction model is cut down to the configurations
  above, because the complete one did not finish.
- Two cases of the verification plan have no test yet: `snoop_vs_load_hit`
  at the top level (the unit testbench has it), and the second run of the
  clean-copy counterexample of the protocol model (snoop data taken ahead of
  the WR_CLEAN).
- The mutants drawn for the transactional units hit none of the `adl_tag`
  lines that set or clear R and W.
- `.ci/run` has not been timed whole since the testbench is built
  optimized. The figures in Tests come from a shared machine.
