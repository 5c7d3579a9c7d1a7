=================
Verification plan
=================

The block is verified at the top level by a module-based SystemVerilog
testbench built from tasks and bus-functional models. The testbench, the
reference model and the expected values are written from `Interface
<interface.rst>`__ without reference to the RTL. Where the two disagree, the
specification decides which one is changed. Each test is self-checking and
runs with assertions enabled.

The status column of each table says whether an item exists or is planned.
Items of the transactional interface are planned until transactions are
built.

Testbench
=========

.. list-table:: Testbench components
   :header-rows: 1
   :widths: 22 66 12

   * - Component
     - Function
     - Status
   * - Core BFM
     - Tasks for load, store, control operations, abort report acceptance
       and ``irq_i``. Random gaps between requests. Holds valid and payload
       until ready, obeys the control-operation rule and never reuses an
       outstanding load id. Passes all requests and responses to the
       reference model.
     - planned
   * - Home-node model
     - Inclusive L2 with a directory per line that follows the home-node
       guarantees of the interface. Per-line serialization with the
       COMP_ACK wait, non-blocking write-backs, miss latency as a parameter
       (40 cycles for the streaming target, random 20 to 60 otherwise),
       random credit delays on every channel, fill errors at a set rate and
       a configurable ``hn_link_ready_i`` delay. A message that the line's
       state does not expect is an error.
     - planned
   * - Peer L1 models
     - Two transaction-level caches with MESI state per line. They issue
       plain loads and stores to lines shared with the block through the
       home node, and transactional traffic under requester-wins once
       transactions are built.
     - planned
   * - Reference model
     - Golden memory per byte. It applies this core's stores in acceptance
       order and the peers' stores in home-node order, and checks each load
       value against the values legal in the window between the load's
       acceptance and its response. Committed transactions apply atomically
       in commit order and aborted ones vanish. Bytes of stores dropped by a
       fill error are marked unknown until the core stores to them again.
     - planned
   * - Single-writer checker
     - Tracks the state of each line in the block from the fabric messages
       (grants, SNP_RSP final states, write-backs) and in the peers, and
       fails when a line has a writer and any other holder.
     - planned
   * - Port monitors
     - Credit counters per channel, the handshake rules, the reset sequence,
       SNP_RSP within 8 cycles of snoop acceptance, data beats after their
       REQ or SNP_RSP, COMP_ACK per fill.
     - planned
   * - Measurement
     - Prints each figure of `Targets`_ from the port monitors and the
       counters read over APB3.
     - planned

Each random test starts from random initial state (Verilator
``+verilator+rand+reset+2``, random contents in the macro models) and runs on
fixed seeds.

Tests
=====

Plain path
----------

.. list-table:: Directed tests of the plain path
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Case
     - Status
   * - ``reset_first_access``
     - A load, a store, a ``CtrlFence`` and an APB3 access in the first cycle
       in which each ready is high. Outputs during reset and the two
       synchronizer cycles.
     -
     - exists
   * - ``reset_mid_traffic``
     - Reset with every channel busy, at many points. No response after
       reset for a request before it. Traffic resumes cleanly.
     -
     - planned
   * - ``reset_lost_data``
     - Reset after an SNP_RSP that announced data and after a WR_BACK, both
       with their data beats held by credits. Both lines are lost, and loads
       of the block and a peer return the L2 copies.
     -
     - exists
   * - ``link_credit_start``
     - Credits returned as early as allowed, with ``hn_link_ready_i`` before
       and after ``link_ready_o``. The first miss completes.
     - DR6
     - exists
   * - ``load_hit_latency``
     - Load-to-use on hits.
     -
     - exists
   * - ``store_forwarding``
     - Byte overlays from one and several entries, same-cycle store and load,
       partial byte enables, loads fully served by the store buffer.
     -
     - exists
   * - ``load_replay_younger_store``
     - Six entries occupied, a load loses its way, a younger store merges
       into the entry it reads. The load returns the older bytes.
     - 2nd review 4
     - exists
   * - ``load_replay_progress``
     - Steady store pressure on the way of a load. The load is answered
       within its replay bound.
     -
     - planned
   * - ``hit_under_miss``
     - Hits answered while misses are outstanding, out of order by id.
     -
     - exists
   * - ``miss_merge_line``
     - Two misses to one line: load and load, load and store, a store
       joining RD_SHARED granted E and granted S.
     -
     - exists
   * - ``miss_behind_writeback``
     - A dirty eviction with its data beat held by credits, then a load of
       the same line. The RD_SHARED waits for the WB_ACK.
     - DR7
     - exists
   * - ``store_upgrade_shared``
     - Store to an S line, with and without an SNP_INVAL before the fill.
       The fill overwrites the recorded way, and no set holds a line twice.
     - DR8
     - exists
   * - ``drain_starvation``
     - A spin loop of loads on the line of a pending store, or on another
       line of its way. A snoop 64 cycles after the store is accepted finds
       it in the line. The interface gives no bound, so the 64 cycles are the
       testbench's figure.
     - DR9
     - exists
   * - ``warmup_spread``
     - After reset, eight lines of one set, filled by loads with lines of
       other sets in between, by stores, and by eight misses in flight
       together, all stay resident. No line is read twice or written back.
     - DR9
     - exists
   * - ``snoop_outcomes``
     - SNP_SHARED and SNP_INVAL on M, E and S lines, on an absent line, on a
       clean line evicted silently, and on a line in a write-back entry whose
       data beat waits for a credit or whose WB_ACK is late. The final state,
       the data flag and the data are checked, and the final state again by
       the next load and store.
     -
     - exists
   * - ``snoop_vs_drain``
     - SNP_SHARED, SNP_INVAL and a peer's store to an E or M line, sent from
       seven cycles before to eleven cycles after a full-row store to it.
       The sweep is meant to place S1 and S2 against D1 and D2, which is not
       observed at the ports. The store is never lost, and both orders of
       snoop and drain occur.
     -
     - exists
   * - ``snoop_vs_load_hit``
     - A load in C0 and C1 while the snoop of its line is in S2.
     - 2nd review 2
     - planned
   * - ``snoop_vs_victim``
     - A snoop of a dirty victim during its copy and after its
       invalidation, and a WB_ACK while the snoop reads the entry.
     -
     - planned
   * - ``snoop_flood``
     - A snoop every cycle with fills and drains waiting. Fills and drains
       progress and all SNP_RSPs meet their bound.
     - DR12
     - exists
   * - ``store_line_contention``
     - The block and both peers store repeatedly to one line. All stores
       land.
     -
     - exists
   * - ``fill_error_waiters``
     - An errored fill with waiting loads, waiting stores and an S upgrade.
       COMP_ACK is sent, the S copy is gone, the retried load is served,
       ``FILL_ERROR``, ``FILL_ERRORS`` and ``STORE_DROPS`` are set.
     - 2nd review 6
     - exists
   * - ``fence_order``
     - ``CtrlFence`` waits for buffered stores, stores waiting on misses and
       stores dropped by a fill error.
     -
     - exists
   * - ``control_error_ops``
     - ``CtrlBegin``, ``CtrlCommit`` and ``CtrlAbort`` answer
       ``StatusError`` and change no state.
     -
     - exists
   * - ``regs_access``
     - Each register's reset value and access type, ``pslverr_o`` cases,
       write-one-to-clear, counter clear against a same-cycle event.
     -
     - exists
   * - ``protocol_errored_upgrade``
     - Counterexample case 2 of `Protocol model <protocol_model.rst>`__. An
       E line is downgraded to S by a peer's read, its upgrade gets an
       errored fill, and a peer then writes the line without a snoop to the
       block. The next load misses and returns the peer's data.
     - 2nd review 6
     - exists
   * - ``protocol_writeback_credits``
     - Counterexample case 3. Two reads parked behind lines whose peer
       transactions stay open until the block acknowledges its last fill,
       five fills into a set of dirty lines, and no REQ credit while the
       write-back entries fill. Every request completes once credits return.
       The home-node model takes each REQ out of its credited buffer at once,
       which is the recommended rule, so the credit shortage is made by
       holding credits back.
     -
     - exists
   * - ``protocol_read_before_ack``
     - Rules 2 and 4 of the model. A load retried after an errored fill
       whose COMP_ACK waits for an RSP credit sends a new read and is
       answered with the line, whether the block sends that read before or
       after the COMP_ACK. A line evicted silently while the directory still
       lists the block as owner is read again.
     -
     - exists
   * - Counterexample case 1
     - Store during a clean copy. Needs transactions.
     - 2nd review 1
     - planned

.. list-table:: Random and measurement tests of the plain path
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Case
     - Status
   * - ``random_plain``
     - Plain traffic of the block and both peers on fixed seeds, random
       credit delays on every channel, fill errors, random initial state.
     -
     - exists
   * - ``random_reset``
     - As ``random_plain`` with resets at random cycles and a request in the
       first ready cycle after each.
     -
     - exists
   * - ``inplace_stream``
     - Hit throughput on the in-place update stream.
     - DR9
     - exists
   * - ``copy_stream``
     - Hit throughput on the copy stream.
     - DR9
     - exists
   * - ``random_hit_stream``
     - Hit throughput on independent random loads and stores (reported).
     - DR9
     - exists
   * - ``streaming_miss``
     - MSHR occupancy on the streaming-miss pattern.
     - DR11
     - exists

Unit testbenches
----------------

The units with the densest local rules also get a testbench of their own,
with expected values from a small model of the unit's rules in
`Unit interfaces <unit_interfaces.rst>`__.

.. list-table:: Unit testbenches
   :header-rows: 1
   :widths: 26 62 12

   * - Testbench
     - Checks
     - Status
   * - ``tb_data``
     - Per-way priority, urgent drains, row buffer hits, updates and clears,
       enable count.
     - planned
   * - ``tb_tag``
     - Hit compare, state-write priority, fill install into both copies,
       copy 1 priority and starvation flag.
     - planned
   * - ``tb_snoop``
     - Snoop outcomes, response bound, credit return and throttling,
       write-back entry source and hold.
     - planned
   * - ``tb_regs``
     - Register map, access types, ``pslverr_o``, counting and clear of the
       counters. Saturation at 0xFFFF_FFFF is not reached in simulation.
     - planned

Transactions
------------

.. list-table:: Transactional tests
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Case
     - Status
   * - ``tx_clean_copy_snoop``
     - A transactional store to an M line, WR_CLEAN held by credits, then
       snoops before and after commit. A snoop hitting a line whose clean
       write-back is still in the buffer is answered from the line.
     - DR1
     - planned
   * - ``tx_commit_snoop_race``
     - A conflicting snoop in S1 and S2 in the cycles around the first
       commit cycle, including a snoop arriving in the commit cycle.
     - DR2
     - planned
   * - ``tx_abort_drain``
     - An abort with transactional drains in D0, D1 and D2.
     - DR3
     - planned
   * - ``tx_commit_irq``
     - ``irq_i`` and a capacity eviction in each commit cycle.
     - DR4
     - planned
   * - ``tx_async_abort_begin``
     - An asynchronous abort together with a nested ``CtrlBegin``, and every
       control operation in ABORTED.
     - DR5
     - planned
   * - ``tx_late_wb_ack``
     - WR_CLEAN sent, explicit abort, plain store to the line, then the
       WB_ACK. The line stays M. A variant downgrades it to S first.
     - 2nd review 1
     - planned
   * - ``tx_load_snoop_c0``
     - A transactional load in C0 while SNP_INVAL of its line is in S1.
       The transaction aborts or the load misses.
     - 2nd review 2
     - planned
   * - ``sig_evicted_read_set``
     - adl-sig: dirty and clean read-set victims, then a peer reads and
       writes the line. The transaction aborts.
     - 2nd review 3
     - planned
   * - ``tx_fill_error_store``
     - A transactional store whose RD_UNIQUE fill returns an error. The
       transaction aborts with ``CauseCapacity``.
     - 2nd review 5
     - planned
   * - ``tx_fill_after_abort``
     - A fill for a transactional load arriving after the abort does not
       set R.
     -
     - planned
   * - ``tx_nesting``
     - Depths 1 to 7, ``CtrlBegin`` at depth 7, inner commits.
     -
     - planned
   * - ``tx_commit_latency``
     - Commit time with write sets of 1 to 64 lines.
     -
     - planned
   * - ``tx_conflict_bounds``
     - Abort report and SNP_RSP time for conflicting snoops of every kind.
     -
     - planned
   * - ``tx_capacity``
     - Eviction of W lines, and of R lines in adl-base.
     -
     - planned
   * - ``tx_interrupt``
     - ``irq_i`` during a transaction, before it and in ABORTED.
     -
     - planned
   * - ``sig_insert_at_clear``
     - adl-sig: an R line evicted in the cycle the signature clears.
     -
     - planned
   * - ``random_mix``
     - The random transactional mix on fixed seeds with the block, both
       peers and the reference model. Prints the enable and gating figures.
     - DR10
     - planned

All tests run in ``make test``.

Cover points
============

The points of the plain path are concurrent cover properties at the end of
the module that holds their signals, with labels starting ``c_``. ``make
coverage`` runs the test list on both builds and fails while any of them is
never hit. The status column gives the module and the result of that target.
The replays of a load are counted over consecutive C1 cycles in which it loses
its way, starting with its first C1 cycle.

.. list-table:: Cover points
   :header-rows: 1
   :widths: 64 36

   * - Point
     - Status
   * - SNP_SHARED and SNP_INVAL on M, E and S lines, on an absent line and on
       a line held only in a write-back entry
     - ``adl_snoop``, hit
   * - Each snoop outcome with ``req_tx`` set
     - planned
   * - Snoop in S1 with a drain of its line in D1 or D2
     - ``adl_snoop``, hit
   * - Snoop in S2 with a drain of its line in D1 or D2
     - ``adl_pipe_drain``, hit
   * - Load in C1 while S2 or a victim invalidation takes its line
     - ``adl_pipe_load``, hit
   * - Load replayed once, twice, three times or more
     - ``adl_pipe_load``, hit
   * - Urgent drain by lost cycles and by occupancy
     - ``adl_pipe_drain``, hit
   * - Store buffer full, six or more entries occupied
     - ``adl_pipe_sbuf``, hit
   * - Store to the row of a draining entry. A store never merges into such an
       entry, so the point covers the store taking another entry in a cycle in
       which D1 or D2 releases the draining one.
     - ``adl_pipe_sbuf``, hit
   * - Load-wait pool full
     - ``adl_miss_wait``, never hit
   * - Overlay table full
     - ``adl_miss_wait``, hit
   * - Eight MSHRs busy, miss held behind a write-back
     - ``adl_miss_mshr``, hit
   * - Four write-back entries busy, WB_ACK while a snoop reads its entry
     - ``adl_miss_wb``, hit
   * - Both fill buffers busy
     - ``adl_miss_fill``, hit
   * - Fill error with loads only, stores only, both, on an S upgrade, and
       with the S copy dropped
     - ``adl_miss_fill``, hit
   * - Row buffer serving a load and a drain, row buffer cleared by a fill
     - ``adl_data``, hit
   * - Fill and drain waiting four cycles for tag copy 1
     - ``adl_tag``, hit
   * - Snoop credits held back for a waiting fill or drain
     - ``adl_snoop``, hit
   * - REQ, write-back data and snoop data credits at zero while a message
       waits
     - ``adl_miss_fabric``, hit
   * - RSP out credits at zero while a message waits
     - ``adl_snoop``, hit
   * - Reset during a transfer on each channel, a request in the first ready
       cycle
     - planned
   * - Fill response waiting for the C3 slot
     - ``adl_pipe_load``, hit
   * - COMP_ACK held for waiting stores
     - ``adl_miss_fill``, hit
   * - Each abort cause, each control operation in each state, commit with a
       snoop in S1 and S2
     - planned

Random transactional mix
========================

The mix stands for lock-elided critical sections of a database or key-value
store between ordinary code. It was fixed before any RTL result was available
and is not changed to meet a target.

.. list-table:: Mix definition
   :header-rows: 1
   :widths: 26 74

   * - Parameter
     - Value
   * - Operation shares
     - 60% loads and 40% stores, inside and outside transactions.
   * - Runs
     - Accesses come in runs of 1 to 4 consecutive doublewords (uniform),
       all loads or all stores, inside one line. Within a run the core issues
       one access per cycle. Between runs it waits 0 to 3 cycles (uniform).
   * - Byte enables
     - 80% full doubleword, 20% one aligned field of 1, 2 or 4 bytes.
   * - Footprint
     - Each run picks its region: 95% a private hot region of 16 KiB (256
       lines), 3% a shared region of 16 lines that the peers also use, 2% a
       private cold region of 1 MiB. The address within the region is
       uniform.
   * - Transactions
     - 40% of runs lie in transactions of 2 to 8 runs (uniform). 10% of
       transactions contain one nested ``CtrlBegin``/``CtrlCommit`` pair.
       5% end with ``CtrlAbort``.
   * - Peers
     - Each peer starts a run in the shared region every 32 cycles on
       average, 50% stores, half of its runs transactional.
   * - Home node
     - Miss latency uniform from 20 to 60 cycles, no fill errors, random
       credit delays.
   * - Length
     - The hot region is touched once, then 100,000 cycles are measured.
   * - Expected miss rate
     - About 2% of accesses (one miss per cold or shared run).

Estimate of data-macro enables
------------------------------

The estimate below was worked out from the mix and the rules in
`Microarchitecture <microarchitecture.rst>`__ before any RTL ran. Its
assumptions are:

* A run (2.5 doublewords on average) touches 1.71 rows and covers 0.79 rows
  completely. A completely covered row skips its read only when both stores
  have full byte enables (0.64).
* Loads after the first in a row are served by the row buffer, except 10% of
  them, whose row was replaced by an intervening drain read.
* Stores of one run merge into one entry per row, and no merging across runs
  is counted.
* Every cold and shared run misses once. 30% of victims are dirty.
* Every store run of the block to the shared region leads to one snoop with
  data.
* Each transaction writes two lines, both M with W clear, so each needs a
  clean copy. 6% of transactions abort and their two lines are fetched
  again.

.. list-table:: Estimated data-macro enables per access
   :header-rows: 1
   :widths: 34 22 22 22

   * - Source
     - Events per access
     - Enables per event
     - Enables per access
   * - Load reads
     - 0.60
     - 0.714
     - 0.429
   * - Store drains (writes and reads)
     - 0.40
     - 1.163
     - 0.465
   * - Fills and dirty-victim copies
     - 0.020
     - 5.2
     - 0.104
   * - Snoop data reads
     - 0.0048
     - 4
     - 0.019
   * - Clean copies
     - 0.064
     - 4
     - 0.256
   * - Fills after aborts
     - 0.0038
     - 4
     - 0.015
   * - Total
     -
     -
     - 1.288

The estimate lies just below the target of 1.3, and the figure is sensitive to
the mix. With single-doubleword store runs the store term alone rises to 0.80
and the total to about 1.6. If transactions held 60% of the runs, the clean-
copy term would be 0.38 and the total about 1.4. The clean copies that clean-
before-speculate requires are the largest term that the row buffer and lazy
drain cannot reduce.

Tag-macro enables are estimated at about 1.0 per access (0.60 for loads, 0.27
for drains, the rest for fills, snoops and drains retried after clean
copies). They are reported beside the data figure.

The same run measures the gated logic. A cycle is non-transactional when
``adl_txc`` is IDLE. With about one transaction every 50 cycles and one
enabled cycle after each, the gated clock is estimated to be off in 96% of
non-transactional cycles. Each further enabled cycle per transaction costs
about four points, so the enable must not rise before the first ACTIVE cycle.

Until transactions are built, ``random_mix`` can run with ``CtrlFence`` in
place of the outermost ``CtrlBegin`` and ``CtrlCommit``. Its figure then lacks
the clean copies and is not a measurement of the target.

Targets
=======

.. list-table:: Targets and where they are measured
   :header-rows: 1
   :widths: 22 22 36 20

   * - Target
     - Figure
     - Stream and measurement
     - Make target
   * - Load-to-use on a hit
     - 3 cycles
     - ``load_hit_latency``, accept to response
     - ``make test``
   * - Hit throughput
     - 1 load and 1 store per cycle, both printed as 1.00
     - ``inplace_stream`` (each cycle a load of doubleword *i* and a store
       to doubleword *i* − 8 of a resident 8 KiB region) and
       ``copy_stream`` (sequential loads from one resident region, stores to
       another), 10,000 cycles each after warm-up
     - ``make test``
   * - Random hit throughput
     - reported
     - ``random_hit_stream``, independent random loads and stores to
       resident lines
     - ``make test``
   * - Data-macro enables per access
     - at most 1.3
     - ``random_mix``, ``DATA_ENABLES`` over accepted loads and stores
     - ``make test``
   * - Tag-macro enables per access
     - reported
     - ``random_mix``, ``TAG_ENABLES``
     - ``make test``
   * - Gated logic idle
     - at least 95% of non-transactional cycles
     - ``random_mix``
     - ``make test``
   * - Commit
     - 2 cycles after drain, any write-set size
     - ``tx_commit_latency``
     - ``make test``
   * - Conflicting snoop
     - abort report within 4 cycles, SNP_RSP within 8
     - ``tx_conflict_bounds``, ``random_mix``
     - ``make test``, ``make formal``
   * - Streaming misses
     - at least 7 MSHRs busy with a 40-cycle L2
     - ``streaming_miss``, one load per cycle each to the next line. An MSHR
       is busy from allocation to free. The testbench measures the part seen
       at the fabric port, from the read request to its COMP_ACK, averaged
       in steady state, and prints the MSHR_BUSY register figure and the
       request-to-fill figure beside it
     - ``make test``
   * - Clock
     - 400 MHz, both builds, slow and fast corners
     - synthesis and layout
     - ``make synth``, ``make pnr``

Other checks
============

.. list-table:: Make targets
   :header-rows: 1
   :widths: 16 70 14

   * - Target
     - Content
     - Status
   * - ``make lint``
     - Verilator ``-Wall`` and slang on each build, every waiver with a
       reason.
     - planned
   * - ``make test``
     - All tests above on both builds, with the figures printed.
     - planned
   * - ``make elab``
     - Yosys reads each build and finds no unintended latch, combinational
       loop, undriven or multiply driven net.
     - planned
   * - ``make model``
     - The Rumur models of `Protocol model <protocol_model.rst>`__. Runs
       outside CI.
     - planned
   * - ``make coverage``
     - 90% of lines and branches, every exclusion with a reason, and the
       cover points above.
     - planned
   * - ``make formal``
     - SymbiYosys proofs of the single-writer property, of every MSHR
       request getting one fill and one COMP_ACK, and of the SNP_RSP bound.
       Each bounded proof states its depth. Each property is also a
       concurrent assertion in simulation.
     - planned
   * - ``make mutants``
     - 30 one-line RTL faults, each run against the test that should catch
       it.
     - planned
   * - ``make synth``, ``make pnr``
     - Synthesis of the full design, and layout of each build at 400 MHz.
     - planned
