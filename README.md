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
  lazy drain and a drain pipe with read-modify-write.
- Tag-first access: one tag read per set, then exactly one data way. A row
  buffer serves repeated reads of one row without a macro enable.
- Hit under miss, 8 MSHRs with secondary-miss merging, a 32-entry load-wait
  pool and a 4-entry overlay table, S upgrades into the recorded way.
- 4-entry write-back buffer, misses held behind an unacknowledged write-back
  of their line, fill errors answered with error and acknowledged.
- MESI snoops at one per cycle, answered from the line or from a write-back
  entry, SNP_RSP normally 3 cycles after acceptance.
- Credited fabric channels with link-ready after reset, and snoop credits
  held back when a fill or drain starves for the snoop tag copy.
- FENCE. BEGIN, COMMIT and ABORT answer ERROR in this release.
- APB3 registers with PSLVERR: identification, build, fill-error status and
  counters for loads, stores, macro enables, MSHR occupancy and cycles. The C
  header is checked against the RTL by the register unit test.
- adl-base and adl-sig builds from one configuration struct. The adl-sig
  signature is built but not yet written, because transactions are not.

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
| `make model` | Rumur model of the fabric protocol (outside CI) |
| `make formal` | SymbiYosys proofs |
| `make mutants` | the deliberate one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make coverage` | line, branch and cover-point coverage of the top-level tests |
| `make synth` | synthesis and timing of both builds at both corners |
| `make pnr` | layout (see below) |

## Measured results

| Target | Figure | Measured | Make target |
| --- | --- | --- | --- |
| Load-to-use on a hit | 3 cycles | 3 cycles | `make test` |
| Hit throughput, in-place stream | 1 load + 1 store per cycle | 1.00 + 1.00 | `make test` |
| Hit throughput, copy stream | 1 load + 1 store per cycle | 1.00 + 1.00 | `make test` |
| Hit throughput, random stream | 1 load + 1 store per cycle | 0.71 + 0.89, missed | `make test` |
| MSHRs busy, streaming misses, 40-cycle L2 | at least 7 | 7.84 (6.40 from request to fill) | `make test` |
| SNP_RSP after snoop acceptance | at most 8 cycles | checked on every snoop | `make test` |
| Data-macro enables per access, random transactional mix | at most 1.3 | not measured (needs transactions) | `make test` |
| Gated logic idle | at least 95% of non-transactional cycles | not measured | `make test` |
| Commit after drain | 2 cycles | not measured | `make test` |
| Conflicting snoop: abort report, SNP_RSP | 4 cycles, 8 cycles | not measured | `make test`, `make formal` |
| Clock, both builds, before placement | 400 MHz | met, see below | `make synth` |
| Clock, both builds, after layout | 400 MHz | not run | `make pnr` |

Synthesis (`make synth`, before placement, data pins only):

| Build | Cells | Flops | Macros | Setup WNS, slow corner | Setup WNS, fast corner |
| --- | --- | --- | --- | --- | --- |
| adl-base | 110,977 | 12,232 | 10 | +674.4 ps | +1301.9 ps |
| adl-sig | 120,299 | 14,280 | 10 | +609.3 ps | +1304.2 ps |

Both builds are above the 40,000 cells at which layout runs whole, so
`make pnr` lays out the design unit by unit from the same configuration and
constraints. It has not been run for this release.

## Known issues

- Transactions are not built. BEGIN, COMMIT and ABORT answer ERROR,
  `abort_valid_o` stays low and `irq_i` has no effect. The signature is never
  written, the gated R/W clock stays off outside reset, and the transaction
  registers read 0.
- The targets that need transactions (data-macro enables over the
  transactional mix, gated logic idle, commit time, conflicting-snoop abort)
  are not measured. On the random hit stream the data-macro figure is 1.49
  enables per access and the tag figure 1.00, which is a plain stream and not
  the target's mix.
- The random hit stream misses the hit throughput target: 0.71 loads and
  0.89 stores per cycle against 1 + 1 (`make test`). Random rows make loads
  and drains collide on one way's single-port macro, and the row buffer
  rarely helps.
- `make pnr` and the gate-level simulation from unknown state have not been
  run.
- The test `reset_lost_data` fails and is listed as known: after a reset
  between a SNP_RSP and its data beat it counts 11 lines as lost where it
  expects 2. Whether the block or the testbench's count is wrong is not yet
  settled.
- Coverage is measured by `make coverage` (97.1% of lines and 96.5% of
  branches over the top-level tests) but is not yet in CI, because the cover
  points of the verification plan are not yet in the RTL.
