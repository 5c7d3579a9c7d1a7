=================
Verification plan
=================

The block is verified at the top level by a module-based SystemVerilog
testbench built from tasks and bus-functional models. The testbench, the
reference model and the expected values are written from `Interface
<interface.rst>`__ without reference to the RTL. Where the two disagree, the
specification decides which one is changed. Each test is self-checking and
runs with assertions enabled.

The status column of each table says whether an item exists, and a test's
row says what the test checks. Neither says whether a test passes.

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
     - exists
   * - Home-node model
     - Inclusive L2 with a directory per line that follows the home-node
       guarantees of the interface. Per-line serialization with the
       COMP_ACK wait, non-blocking write-backs, miss latency as a parameter
       (40 cycles for the streaming target, random 20 to 60 otherwise),
       random credit delays on every channel, fill errors at a set rate and
       a configurable ``hn_link_ready_i`` delay. Every REQ is taken out of
       its credited buffer at once. The L2 keeps its contents across a reset,
       which the interface leaves to the home node. A message that the
       line's state does not expect is an error.
     - exists
   * - Peer L1 models
     - Two transaction-level caches with MESI state per line. They issue
       plain loads and stores to lines shared with the block through the
       home node, and transactional runs whose snoops carry ``req_tx``.
     - exists
   * - Reference model
     - Golden memory per byte. It applies this core's stores in acceptance
       order and the peers' stores in home-node order, and checks each load
       value against the values legal in the window between the load's
       acceptance and its response. Committed transactions apply atomically
       in commit order and aborted ones vanish. Bytes of stores dropped by a
       fill error are marked unknown until the core stores to them again.
     - exists
   * - Single-writer checker
     - Tracks the state of each line in the block from the fabric messages
       (grants, SNP_RSP final states, write-backs) and in the peers, and
       fails when a line has a writer and any other holder.
     - exists
   * - Port monitors
     - Credit counters per channel, the handshake rules, the reset sequence,
       SNP_RSP within 8 cycles of snoop acceptance, data beats after their
       REQ or SNP_RSP, COMP_ACK per fill.
     - exists
   * - Measurement
     - Prints each figure of `Targets`_ from the port monitors and the
       counters read over APB3.
     - exists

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
   * - ``smoke``
     - A load miss and hits on its line, a store miss with RD_UNIQUE,
       partial stores read back, and a store and a load of one doubleword in
       the same cycle.
     -
     - exists
   * - ``reset_first_access``
     - A load, a store, a ``CtrlFence`` and an APB3 access in the first cycle
       in which each ready is high. Outputs during reset and the two
       synchronizer cycles.
     -
     - exists
   * - ``reset_mid_traffic``
     - Reset with every channel busy, at many points. In every third trial
       the home node also probes pool lines in the last six cycles before
       the reset, so snoops are queued and sent across it, and in another
       third the core loads lines outside the pool, so read requests are
       sent up to the reset. No response after reset for a request before
       it. Traffic resumes cleanly.
     -
     - exists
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
   * - ``load_vs_pressure_drain``
     - One partial store a cycle to the other lines of a way keeps six to
       eight store-buffer entries draining into it, urgent by occupancy,
       while loads hit rows of that way with gaps of 0 to 3 cycles. Every
       load is answered within the replay bound of the load pipeline.
     -
     - exists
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
       line of its way. A snoop 39 cycles after the store is accepted
       (``+drain_window``), while the loop still runs, must find it in the
       line, which is the bound of the interface for a store accepted into
       an empty store buffer.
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
     - A plain load of an E or M line is issued from six cycles before to
       eight cycles after the SNP_SHARED or SNP_INVAL of its line, which a
       peer's read or write causes. The sweep places the load in C0 and in
       C1 while the snoop is in S2. The reference model checks every value.
       A hit must return the line before the snoop and a load fetched again
       the line after the peer's write. Under SNP_INVAL a load whose C1 is
       in or after S2 must miss, and both outcomes must occur. The numbers
       of hits and of loads fetched again are printed.
     - 2nd review 2
     - exists
   * - ``snoop_vs_victim``
     - A snoop of a dirty victim during its copy and after its
       invalidation, and a WB_ACK while the snoop reads the entry.
     -
     - exists
   * - ``victim_store_snoop``
     - The least recently used of eight E lines of a set takes a partial
       store from 16 cycles before to 2 cycles after the fill of a ninth
       line, and a SNP_SHARED or SNP_INVAL of it from 1 cycle before to 8
       cycles after that fill. The fill must take the snooped line's way,
       unless the snoop was answered with data first or SNP_SHARED left the
       line S and its store sent RD_UNIQUE first, and then exactly one other
       line of the set must be evicted. The reference model checks
       the snoop data, a peer must read the store afterwards, and the number
       of cases of each outcome is printed.
     -
     - exists
   * - ``victim_judge_snoop``
     - As ``victim_store_snoop``, with the store from 10 cycles before to 6
       cycles after the fill and the snoop from 2 cycles before to 6 cycles
       after it. A snoop of the same kind to an M line of another set is
       accepted in the cycle before, so the snoop data port is still
       reading that line when the victim's snoop reaches S1.
     -
     - exists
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
     - ``CtrlCommit`` and ``CtrlAbort`` outside a transaction answer
       ``StatusError`` and change no state, no abort or commit is counted,
       and ``irq_i`` outside a transaction has no effect.
     -
     - exists
   * - ``regs_access``
     - Each register's reset value and access type, ``pslverr_o`` cases,
       write-one-to-clear, counter clear.
     -
     - exists
   * - ``regs_reset_values``
     - Every register at its reset value after power-on, after a reset of
       an idle block whose counters and ``FILL_ERROR`` were set, and after a
       reset with misses, fills and drains under way. ``CYCLES`` counts from
       the release of the reset.
     -
     - exists
   * - ``regs_access_types``
     - Writes to every read-only register raise ``pslverr_o`` and change
       nothing. ``CONTROL`` acts on bit 0 only and reads 0.
       ``CLEAR_COUNTERS`` clears every counter and leaves ``FILL_ERROR``.
       ``FILL_ERROR`` is cleared only by writing 1 to bit 0. Reads and
       writes of every unmapped word and every misaligned address raise
       ``pslverr_o``, read 0 and change nothing, and reads have no side
       effects.
     -
     - exists
   * - ``regs_counters``
     - ``CYCLES``, ``LOADS`` and ``STORES`` count exactly, a clear one
       cycle after an accepted load or store wins, and ``DATA_ENABLES`` and
       ``TAG_ENABLES`` follow the enable rules of `Microarchitecture
       <microarchitecture.rst>`__ for load hits with and without the row
       buffer, full and partial drains, a load miss and a store miss.
       ``FILL_ERRORS``, ``STORE_DROPS`` and ``MSHR_BUSY`` count, the last at
       least each read from REQ to COMP_ACK. Saturation at 0xFFFF_FFFF is
       not reached, because ``CYCLES`` would need 2\ :sup:`32` cycles.
     -
     - exists
   * - ``regs_under_traffic``
     - Random reads, counter clears, write-one-to-clear and erroring
       accesses while the core, the peers and fill errors keep the block
       busy. Counters never go back without a clear and lie between the
       events up to four cycles before the read and those up to the read.
       After the traffic the counts are exact.
     -
     - exists
   * - ``regs_reset_mid_access``
     - A reset in the setup phase, in the access phase, or before an access
       that then starts during reset. The access is held and completes at
       the first edge with ``pready_o`` high after reset, with reset values
       and the ``pslverr_o`` of the address.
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
   * - ``protocol_clean_copy_order``
     - Second run of counterexample case 1. A WR_CLEAN is sent for a
       transactional store, the transaction aborts, and a plain store B to
       the line waits for the WB_ACK. A peer's RD_UNIQUE snoops the line, and
       the home-node model takes the snoop data, then the WR_CLEAN while the
       block is still listed as owner, then the SNP_RSP. The peer's fill
       cannot hold B yet and is checked by the reference model. B must then
       reach the line through its own RD_UNIQUE, and a later fill of the
       other peer and the block's loads must return it. A second pass does
       the same with a peer's RD_SHARED, after which the WB_ACK must leave
       the line S. The first run of the case is part of
       ``tx_late_wbclean_ack``.
     - 2nd review 1
     - exists

.. list-table:: Random and measurement tests of the plain path
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Case
     - Status
   * - ``random_plain``
     - Plain traffic of the block and both peers, 100,000 cycles on each of
       ten fixed seeds. The seed draws the line pool, the peer rate, the
       credit delays on every channel, the fill-error rate and the miss
       latency. Random initial state.
     -
     - exists
   * - ``random_reset``
     - As ``random_plain`` with a reset every 2,000 to 20,000 cycles and a
       request in the first ready cycle after each.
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
     - Hit throughput on independent random loads and stores.
     - DR9
     - exists
   * - ``wait_pool_full``
     - Loads miss with the fills held back, on 12 lines with four loads each
       interleaved, on 40 lines with one load each, and on 5 lines with eight
       loads each in turn. The port may hold a load before 32 are waiting
       only while eight MSHRs are busy and four more lines wait for one. On
       5 lines exactly 32 are accepted and the next one is held. One read
       per line of the accepted loads is sent for at most eight lines until
       fills return, and every load is answered without error.
     -
     - exists
   * - ``streaming_miss``
     - MSHR occupancy on the streaming-miss pattern.
     - DR11
     - exists

Drain
-----

The tests below cover the review of the drain-queue revision (`Design review
<design_review.rst>`__, section Review of the drain-queue and timing
revision). They were written while the block still drains in order, so each
sweeps the timing of its events (a snoop, a fill or a commit against the
acceptance of a store) over a window that puts the event against the lookup
and against a waiting write of the store in either drain. The reference
model, the single-writer checks and the port monitors run in all of them.

The load replay bound is checked at the port on streams without misses. A
hit enters C1 in the cycle after its acceptance or, when it waits in C0
behind a load that replays, in the cycle after that load's last C1 cycle,
which is two cycles before that load's response. Its own response must come
at most five cycles after the cycle in which it entered C1.

.. list-table:: Directed tests of the drain
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Case
     - Status
   * - ``drain_random_pressure``
     - One load and one 8-byte store presented every cycle to random
       doublewords of 64 resident M lines, 2,600 of each. Every load meets
       the replay bound and its value is checked. Loads and stores per cycle
       are printed.
     - DR14
     - exists
   * - ``load_vs_one_way_stores``
     - Eight lines placed in one way by the invalid-way search after reset.
       One store a cycle to the next of the 28 rows of seven of them, and
       loads of the eighth, back to back or 0 to 3 cycles apart, in four
       rounds of 900 stores and 300 loads. Every load meets the replay
       bound, the store buffer fills, and the loads end before the stores.
     - DR15
     - exists
   * - ``drain_lookup_vs_invalidation``
     - A single-doubleword store to an E or M line, drained when eight
       cycles old or at once behind a fence, and a peer load, a peer store
       or a SNP_INVAL probe sent from three cycles before to twelve cycles
       after its acceptance. Then a full-row store to the least recently
       used of eight lines of a set, clean or dirty, accepted from nine
       cycles before to ten cycles after the fill of a ninth line that
       evicts it. The store must leave in the snoop or write-back data or
       fetch its line again, a peer must read it afterwards, and both
       outcomes must occur in each sweep.
     - DR16
     - exists
   * - ``drain_full_row_vs_inval``
     - A full-row store to an E line and a SNP_INVAL, from a probe or a
       peer store, sent from seven cycles before to eleven cycles after it,
       with the checks of ``drain_lookup_vs_invalidation``.
     - DR17
     - exists
   * - ``drain_row_buffer_pair``
     - A load of a row, then stores to its bytes 0 to 7 and, 1 to 5 cycles
       later, to its bytes 8 to 15, while the fill of another line of the
       same way lands around the older store. Three store misses hold
       entries so that the older store drains at once. The core and a peer
       read both stores back, and the sweep must place the fill between the
       two stores.
     - DR18
     - exists
   * - ``snoop_vs_queued_write``
     - A single-doubleword store to an E or M line while 48 loads of another
       line of its way run, and each of SNP_SHARED and SNP_INVAL probes, a
       peer load and a peer store sent 0 to 20 cycles after it, with the
       checks of ``drain_lookup_vs_invalidation``.
     - DR17
     - exists
   * - ``victim_vs_queued_write``
     - A single-doubleword store to a dirty victim while loads of another
       line of its way run, accepted cycle by cycle from 27 cycles before to
       6 cycles after the fill that evicts it. The store must be in the
       write-back data or fetch the line again, both must occur, and a peer
       must read it.
     -
     - exists
   * - ``fill_vs_queued_entry``
     - As ``victim_vs_queued_write`` with a clean victim, whose way then
       takes the incoming line, and with a fill into the same way of another
       set. The filled line must hold the L2 data, and a peer must read the
       store.
     -
     - exists
   * - ``drain_same_row_pair``
     - Two stores to one row of an E or M line, the older a full row or a
       half row behind three store misses, the younger 0 to 7 cycles later
       with random byte enables, with loads of the row between and after
       them. The loads, the core's reread and a peer's copy hold both
       stores in order.
     -
     - exists
   * - ``tx_abort_full_buffer``
     - Six transactional store misses and eight stores to rows of E lines
       fill the store buffer, then an explicit, interrupt or conflict abort
       follows 0 to 5 cycles after the last store. The abort is reported
       with its cause, no line answers a snoop with data, and the core and a
       peer read the values from before the transaction.
     -
     - exists
   * - ``tx_commit_vs_queued_write``
     - A transaction stores to four E lines of one way, with and without
       transactional loads of a fifth line of the way, and the outermost
       ``CtrlCommit`` is presented 0 to 9 cycles after the last store. The
       commit answers ``StatusOk`` with no abort report. Each line then
       answers SNP_SHARED with S and data, and its L2 copy and the core's
       reread hold the committed stores.
     -
     - exists
   * - ``drain_miss_full_rest``
     - Every fill is held at the home node. Stores to three rows of a line
       that a peer owns join the core's RD_SHARED of it, two full-row store
       misses and five load misses take the other MSHRs, and a load of a
       ninth line waits for one. The S fill gives its MSHR to that line, so
       the three stores are turned away on every pass. The fills of the two
       store misses then take both fill buffers ahead of the load fills.
       Each COMP_ACK must follow its fill within 32 cycles, the RD_UNIQUE of
       the S line must follow the first freed MSHR within 20 cycles, and the
       core and a peer read the three lines back.
     -
     - exists
   * - ``victim_dirty_store_snoop``
     - The least recently used of eight lines of a set is M, and a partial
       store to it is accepted 16 to 2 cycles before the fill of a ninth
       line that evicts it. SNP_SHARED or SNP_INVAL of it is accepted from 2
       cycles before to 8 cycles after the fill. Snoop data and write-back
       data hold the line with or without the store, and a peer reads the
       store afterwards.
     -
     - exists
   * - ``victim_tx_store_snoop``
     - As ``victim_dirty_store_snoop`` with an E victim and a transactional
       store, with ``req_tx`` set and clear. The line is never answered
       with data. An abort carries the conflict cause of ``req_tx``, and a
       commit refetches the line after the snoop and makes the store
       visible.
     -
     - exists
   * - ``upgrade_fill_snoop``
     - A store to an S line waits for its upgrade, and the line is snooped
       before the fill (answered without data) or after the COMP_ACK
       (answered with data that holds the store). No other line of the set
       is evicted.
     -
     - exists
   * - ``sig_victim_store_snoop``
     - adl-sig only. Every way of the set has R, the victim is E with a
       transactional store waiting, and the snoops of
       ``victim_tx_store_snoop`` follow. SNP_INVAL always aborts.
     -
     - exists
   * - ``victim_load_touch``
     - A plain miss of a ninth line waits at the home node while a
       transaction reads seven lines of the set, so the fill must evict the
       eighth line x, held M, E, or E with a transactional store to the
       loaded doubleword in the cycle before the load. A transactional load
       of x is accepted from 3 cycles before to 6 cycles after the fill. A
       load that read x ends in a capacity abort in adl-base, and in adl-sig
       when it read x in the judging cycle. Otherwise the transaction
       commits, and a dirty read-set victim of adl-sig leaves by WR_CLEAN.
       In adl-sig each run in which a read-set line left is repeated from
       reset with an SNP_INVAL of that line, which must abort with the
       conflict cause and name the line in ``LAST_ABORT_LINE``. The sweep
       must reach a read of x in its judging cycle in each build.
     -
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
     - Per-way priority with reservation vectors and two drain read and
       write ports, urgent drains, loads under pressure and loads that have
       replayed twice, row buffer hits, updates and clears and the row kept
       when a load and drains read together, enables and read data against
       the testbench's own grant model, reset in mid-traffic.
     - exists
   * - ``tb_tag``
     - Hit compare, state-write priority, fill install into both copies,
       copy 1 priority and starvation flag, pseudo-LRU. The model writes
       each load touch in its read cycle, the testbench reports it a cycle
       later, and every read port is compared with the model in every
       cycle. Directed cases put a drain write on either port or a fill
       install in the touched set in the read cycle or the report cycle, a
       gang clear or invalidate in the read cycle, and an upgrade install
       beside a touch of the S copy.
     - exists
   * - ``tb_pipe``
     - Merging, forwarding, same-cycle store and load, lazy drain, replay
       with a younger store, fill-response priority, snoop kill in C1, fill
       errors, drain urgency and load pressure with the replay bound, COMP_ACK
       hold, aborts with a drain in D0, D1 and the queue, transactional marks
       of loads and stores, stores and loads in ABORTED, random traffic with
       and without reset. The load grant and both drain write reports are
       compared every cycle with the testbench's own grant rule, and every
       drain candidate must own its line on a way no reservation holds.
       Each load touch must come exactly one cycle after its hit's read,
       with the read cycle's set, way and mark.
     - exists
   * - ``tb_miss``
     - MSHR merging, load-wait pool and overlays, write-back buffer, fills
       and victims against a tag and data model, fill errors, clean copies
       and their drop at an abort, capacity requests from victim choice and
       from fill errors under transactional stores, R at install.
     - exists
   * - ``tb_snoop``
     - Snoop outcomes with R, W, drain and load matches, the commit mask,
       response bound, credit return and throttling, write-back entry source
       and hold. A model of the fill engine's reservations holds a victim's
       way in its judging and invalidation cycles and writes a clean
       victim's new first row, and a queued drain on a held way is ignored
       and never written. Directed cases take S1 into either cycle, also
       while the data port reads another line.
     - exists
   * - ``tb_txc``
     - Control operations in every state against a model of ``adl_txc``,
       nesting, explicit and asynchronous aborts, races of operations with
       aborts, the commit condition and its two cycles, masking of abort
       sources in the commit cycles, reset in a transaction, random traffic.
     - exists
   * - ``tb_sig``
     - Signature inserts, probes and clears against hash indexes computed
       outside the RTL, inserts dropped in a clearing cycle or with the
       gated clock stopped.
     - exists
   * - ``tb_dqueue``
     - ``adl_pipe_dqueue`` against a model of its issue rule: two writes
       and two reads a cycle on distinct ways outside the reservations, age
       order and the order of entries of one row, the load against
       candidates on its way with urgency after four lost cycles and
       pressure, the merged row of a read, cancellation by S2, victim
       invalidation, fill install and abort with no write in that cycle,
       and the ``free``, ``retry`` and ``queued`` bits. Directed cases and
       60,000 random cycles in three mixes, every output compared in every
       cycle, at least twelve checks a cycle, and every counted case must
       occur.
     - exists
   * - ``tb_regs``
     - Register map against the C header (parsed as text and compiled),
       access types, ``pslverr_o``, counting, clear and saturation of the
       counters from preloaded values, transaction registers, reset in a
       transfer.
     - exists

Transactions
------------

.. list-table:: Transactional tests
   :header-rows: 1
   :widths: 26 52 10 12

   * - Test
     - Checks
     - Case
     - Status
   * - ``tx_dr1``, ``tx_snoop_clean_wb``
     - A transactional store to an M line, WR_CLEAN held by credits, then
       snoops before and after commit. A snoop hitting a line whose clean
       write-back is still in the buffer is answered from the line.
     - DR1
     - exists
   * - ``tx_dr2``, ``tx_snoop_commit_cycle``
     - A conflicting snoop in S1 and S2 in the cycles around the first
       commit cycle, including a snoop arriving in the commit cycle.
     - DR2
     - exists
   * - ``tx_dr3``
     - An abort with transactional drains in D0, D1 and D2.
     - DR3
     - exists
   * - ``tx_dr4``
     - ``irq_i`` and a capacity eviction in each commit cycle.
     - DR4
     - exists
   * - ``tx_dr5``, ``tx_begin_commit_race``
     - An asynchronous abort together with a nested ``CtrlBegin``, an inner
       and an outermost ``CtrlCommit``, and a ``CtrlCommit`` answered in
       ABORTED.
     - DR5
     - exists
   * - ``tx_dr8``
     - A transactional load of an S line, then a store that upgrades it. A
       peer's write before and after the fill aborts, and the line holds one
       way.
     - DR8
     - exists
   * - ``tx_late_wbclean_ack``
     - WR_CLEAN sent, explicit abort, plain store to the line, then the
       WB_ACK. The line stays M. A variant downgrades it to S first.
     - 2nd review 1
     - exists
   * - ``tx_load_vs_inval``
     - A transactional load in C0 while SNP_INVAL of its line is in S1.
       The transaction aborts or the load misses.
     - 2nd review 2
     - exists
   * - ``tx_sig_dirty_r_victim``, ``tx_sig_clean_r_victim``
     - adl-sig: dirty and clean read-set victims, then a peer reads and
       writes the line. The transaction aborts.
     - 2nd review 3
     - exists
   * - ``tx_fill_error_store``
     - A transactional store whose RD_UNIQUE fill returns an error. The
       transaction aborts with ``CauseCapacity``.
     - 2nd review 5
     - exists
   * - ``tx_fill_after_abort``
     - A fill for a transactional load arriving after the abort does not
       set R.
     -
     - exists
   * - ``tx_nesting``
     - Depths 1 to 7, ``CtrlBegin`` at depth 7, inner commits.
     -
     - exists
   * - ``tx_explicit_abort``
     - ``CtrlAbort`` with its code over E and M lines. The stores vanish
       and the L2 keeps the values from before the transaction.
     -
     - exists
   * - ``tx_aborted_stale``
     - Loads and stores accepted in ABORTED. The stores are dropped, and no
       load leaves a line in the next read set.
     -
     - exists
   * - ``tx_commit_latency``
     - Commit time with drained write sets of 1, 2, 8, 32 and 64 lines,
       clean and dirty, measured as the response time minus the cycle of
       acceptance and compared with 2. A commit behind buffered stores is
       reported only.
     -
     - exists
   * - ``tx_conflict_latency``
     - One conflicting snoop per case (home probe, peer store, peer load, on
       R and W lines, ``req_tx`` set and clear): outcome, SNP_RSP state and
       data flag, abort report and SNP_RSP times against 4 and 8 cycles,
       ``LAST_ABORT`` and ``LAST_ABORT_LINE``.
     -
     - exists
   * - ``tx_model_smoke``
     - Commit, explicit abort, nesting, operations in IDLE, conflicts of
       both kinds and an interrupt, checked by the reference model.
     -
     - exists
   * - ``random_tx``, ``random_tx_reset``
     - The harsher random transactional mix of `Random transactional mix`_
       on eight seeds each, with conflicts, interrupts, explicit and nesting
       aborts, fill errors and backpressure, checked by the reference model.
       The second adds resets in the middle of transactions.
     -
     - exists
   * - ``tx_error_upgrade_r``
     - Counterexample case 4 of `Protocol model <protocol_model.rst>`__. A
       transaction reads a line held in S and stores to it, and the upgrade
       fill returns with the error bit. The transaction aborts with
       ``CauseCapacity`` (report, or the answer of a waiting COMMIT), the S
       copy is gone, the store is never visible and the fill-error status
       and counters are set. ``tb_miss`` checks the same abort without a
       waiting store, and its absence in abort and commit cycles.
     -
     - exists
   * - ``tx_abort_releases_read``
     - Counterexample case 5. A clean copy stays unsent for lack of REQ
       credits, a snoop takes the line, and a transactional load or the
       store's own upgrade is held behind the clean copy. An explicit abort
       drops it, and every held request completes without a WR_CLEAN.
     -
     - exists
   * - ``tx_abort_load_touch``
     - A transactional load hit of a resident line outside the rest of the
       read set reads from four cycles before the abort cycle to two cycles
       after it. The abort comes from a conflicting SNP_INVAL of another
       read-set line, an ``irq_i`` pulse or ``CtrlAbort``, and the abort
       report is taken at once or held. The load returns the line's value,
       also when answered in ABORTED. The next transaction does not access
       the line and receives SNP_INVAL, or SNP_SHARED and then SNP_INVAL, of
       it, answered I and S without data, with no abort and a commit. In two
       control cases per source the transaction aborts: the line is read
       well before the abort and snooped in the same transaction, or the
       next transaction reads it. Reads in the cycle before the abort and
       in the abort cycle must occur for each source, and reads in ABORTED
       for the snoop and ``irq_i``.
     -
     - exists
   * - ``tx_error_commit_hold``
     - An upgrade left open by an explicit abort, then a transaction that
       reads the S copy and commits. The errored fill is released from 8
       cycles before to 12 cycles after the COMMIT. An early fill aborts
       with ``CauseCapacity``, and a fill that lands in the two commit
       cycles drops the S copy while the commit completes. The sweep must
       give both outcomes, and the copy misses afterwards in every run.
     -
     - exists
   * - ``tx_copy_rechoose``
     - A fill into a set of eight dirty lines against a transactional store
       to its learned victim, the store issued 0 to 48 cycles after the load
       and every run started from reset. A clean copy taken as the victim
       is chosen makes the victim engine choose again. Every run commits.
       A copied victim leaves one write-back in the set, and an evicted one
       at most two because the store refills it. The sweep must give both
       outcomes.
     -
     - exists
   * - ``tx_capacity_abort``
     - Eviction of W lines, and of R lines in adl-base.
     -
     - exists
   * - ``tx_interrupt``
     - ``irq_i`` during a transaction, before it and in ABORTED.
     -
     - exists
   * - ``tx_sig_clear_race``
     - adl-sig: an R line evicted in the cycle the signature clears.
     -
     - exists
   * - ``tx_sig_evict_no_abort``, ``tx_sig_conflict``
     - adl-sig: read-set evictions without abort, an SNP_SHARED of an
       evicted line answered S, an SNP_INVAL of it aborting in bound.
     -
     - exists
   * - ``tx_sig_false_positive``
     - adl-sig: SNP_SHARED of 1,000 lines never read while 208 read-set
       lines are in the signature. Prints the false-positive count.
     -
     - exists
   * - ``tx_power_mix``
     - The random transactional mix with the block, both peers and the
       reference model. Compares the SRAM macro enables per access (data
       and tag macros together) and the gate figure with the targets, and
       prints the data- and tag-macro enables beside them.
     - DR10
     - exists

All tests run in ``make test``.

Running the tests
=================

Each top-level test is a task of ``tb_top``, kept in one of the files under
``dv/tests`` that ``tb_top`` includes. A line ``ADL_TEST(name, call)`` at the
end of the file registers the test as an initial block of its own, which makes
the call when the run is started with ``+test=name``. A new test therefore
needs its task, one ``ADL_TEST`` line and a line in ``dv/tests/tests.list``
with its name, seed and build (``base``, ``sig`` or ``both``). A new file of
tests is included in ``tb_top`` beside the others. The tests must stay in
separate processes because Verilator inlines every task that a process calls.
A single process that runs every test compiles into one C++ function that the
compiler cannot optimize in reasonable time.

``make test`` builds one binary per build with every test and runs the list
``NPROC`` runs at a time. The generated C++ files that hold mostly test
processes are compiled without optimization (``TB_OPT_TESTS``) and the rest,
that is the design, the bus models and the checkers, with ``-O2``
(``TB_OPT``). ``TESTS="name ..."`` runs only the named tests, and with
``TB_ONLY=1`` the binaries are built with only those tests compiled in, as the
mutant runner does. ``COVERAGE=1`` builds the binaries with line, branch and
cover point coverage and makes every top-level run write its data for ``make
coverage``.

The unit testbenches are built the same way, with the files of test
processes at ``TB_OPT_TESTS`` and the rest at ``-Os`` (``UNIT_OPT``). They
are also built without Verilator's dfg pass, except ``tb_pipe``, where the
pass breaks a false combinational loop through the data-macro model and the
drain. The pass names its temporaries by a count over the whole model and
declares them in the model header, so that without it a one-line fault
usually leaves the header, and with it every other generated file,
unchanged (see Mutants). Every build goes through ccache when it is
installed, with the cache in ``build/ccache`` unless ``CCACHE_DIR`` is set.

CI runs ``.ci/run``, which calls ``make lint``, ``make elab``, ``make test
COVERAGE=1``, ``make coverage COVERAGE_RUN=0``, ``make formal`` and ``make
mutants`` in turn and prints the wall and CPU time of each step and the CPU
total of the run (user and system time of every child process). Each step
runs ``NPROC`` jobs at a time, ``nproc`` unless it is set, so the same run
fits a machine of two cores. Where a proof task has a clearly faster
engine, its ``.sby`` file names that engine for the task, and the time of
each candidate is given in a comment there.

Cover points
============

The points of the plain path are concurrent cover properties at the end of
the module that holds their signals, with labels starting ``c_``. ``make
coverage`` measures the top-level tests on both builds from the data of
``make test COVERAGE=1``. It fails when a build has less than 90% of its RTL
lines or branches covered, when a cover point is hit in neither build, and
when a run writes no coverage data, as a crashed or timed-out run does. A
point that cannot be reached is removed from the RTL rather than excluded.
Lines and branches left out of the figures are listed with their reasons in
``dv/tb/coverage_exclusions.txt``. The status column gives the module and the
result of that target.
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
     - ``adl_snoop`` has conflicts with and without ``req_tx`` only, not
       each outcome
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
     - ``adl_miss_wait``, hit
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
     - ``adl_txc`` has commit start, commit held by a conflict, nesting and
       explicit aborts, an asynchronous abort with an operation open, a held
       abort report and an operation in ABORTED. Points per asynchronous
       cause and per operation and state do not exist yet.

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

``tx_power_mix`` runs this mix. Each run waits until every earlier access
has been accepted. Outside a transaction a run starts one with the
probability that places the stated share of runs in transactions (11.8% for
40% and a mean of five runs), and a nested pair encloses a random span of the
transaction's runs. The counters are cleared once the hot region has been
touched and are read over APB3 when the core and the home node are idle. For
the gate figure the testbench counts a cycle as transactional from the
``CtrlBegin`` response up to the response that ends the transaction or the
acceptance of its abort report. It takes the clock as enabled in each of
those cycles, except the four before an abort report and those while the
report waits, which may already be ABORTED. ``random_tx`` checks a
harsher variant (60% of runs in transactions of 1 to 8 runs, 10% in the
shared region, more nesting and aborts, interrupts, fill errors and snoops
aimed at the running transaction) and measures no power figure.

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

The data-macro estimate is sensitive to the mix. With single-doubleword store
runs the store term alone rises to 0.80 and the total to about 1.6. If
transactions held 60% of the runs, the clean-copy term would be 0.38 and the
total about 1.4. The clean copies that clean-before-speculate requires are the
largest term that the row buffer and lazy drain cannot reduce.

Tag-macro enables are estimated at about 1.0 per access (0.60 for loads, 0.27
for drains, the rest for fills, snoops and drains retried after clean
copies). The target of 1.3 counts the enables of both macros, so the estimate
for it is about 2.3 per access.

The same run measures the gated logic. A cycle is non-transactional when
``adl_txc`` is IDLE. With about one transaction every 50 cycles and one
enabled cycle after each, the gated clock is estimated to be off in 96% of
non-transactional cycles. Each further enabled cycle per transaction costs
about four points, so the enable must not rise before the first ACTIVE cycle.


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
     - 1 load and 1 store per cycle
     - ``random_hit_stream``, independent random loads and stores to
       resident lines
     - ``make test``
   * - SRAM macro enables per access, random transactional mix
     - at most 1.3
     - ``tx_power_mix``, ``DATA_ENABLES`` plus ``TAG_ENABLES`` over
       accepted loads and stores
     - ``make test``
   * - Data- and tag-macro enables per access, each
     - reported
     - ``tx_power_mix``, ``DATA_ENABLES`` and ``TAG_ENABLES``
     - ``make test``
   * - Gated logic idle
     - at least 95% of non-transactional cycles
     - ``tx_power_mix``
     - ``make test``
   * - Commit
     - 2 cycles after drain, any write-set size
     - ``tx_commit_latency``
     - ``make test``
   * - Conflicting snoop
     - abort report within 4 cycles, SNP_RSP within 8
     - ``tx_conflict_latency``, ``random_tx``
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

A test prints each figure on a line ``MEASURE <name> <value> target
<target> met`` or ``missed``, or ``MEASURE <name> <value> reported`` for a
figure without a target. A missed target fails its test once the test's other
checks have run. A test that misses a target is marked ``known`` at the end of
its line in ``dv/tests/tests.list`` and is listed among the known issues.
``make test`` reports such a run as known and never as failed, whatever the
cause. A test that judges a met target beside a missed one is therefore listed
twice on the same seed, and ``+targets=<name>[,<name>]`` names the figures
each line judges. The other figures of that run are printed with ``not judged
in this run``, and a name in ``+targets`` that the test never measures fails
it. ``tx_power_mix`` is listed in this way, judging the gate figure on one
line and the SRAM macro enables on the known one.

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
     - exists
   * - ``make test``
     - Every line of ``dv/tests/tests.list`` on the builds it names, and the
       unit testbenches, with the figures printed.
     - exists
   * - ``make elab``
     - Yosys reads each build and finds no unintended latch, combinational
       loop, undriven or multiply driven net.
     - exists
   * - ``make model``
     - The Rumur models of `Protocol model <protocol_model.rst>`__. Runs
       outside CI.
     - exists
   * - ``make coverage``
     - 90% of lines and branches, every exclusion with a reason, and the
       cover points above.
     - exists
   * - ``make formal``
     - Every task of every ``.sby`` file in ``dv/formal``, listed in `Formal
       proofs`_. The target fails unless each task ends in PASS, and it
       prints for each task whether it was proved unbounded, passed to a
       stated depth or reached all its cover points.
     - exists
   * - ``make mutants``
     - 63 one-line RTL faults, each run against the test that should catch
       it. See `Mutants`_.
     - exists
   * - ``make synth``, ``make pnr``
     - Synthesis of the full design, and layout of each build at 400 MHz.
     - exists
   * - ``make gls``
     - The synthesized netlist of each build in Icarus from unknown state,
       with its own harness, and under Verilator with ``smoke``,
       ``tx_commit_latency``, ``tx_conflict_latency`` and
       ``reset_mid_traffic``. Runs outside CI.
     - exists

Formal proofs
-------------

Each proof reads the RTL with its simulation assertions ignored, and its
harness in ``dv/formal`` holds the assumptions, assertions and cover points.
A unit proof drives the neighbours of its unit from free inputs limited by
their contracts. A ``prove`` task is k-induction at the depth given and its
result is unbounded. A ``bmc`` task checks every trace from reset up to the
depth given.

.. list-table:: Formal proofs
   :header-rows: 1
   :widths: 20 54 26

   * - File
     - Properties
     - Tasks
   * - ``busy.sby``
     - Each drain stage of the store buffer holds its own entry, a busy drain
       keeps ``sb_empty_o`` low, and the drain-busy term of ``sb_empty_o``
       changes nothing (mutant m25).
     - prove at depth 4, cover to 12
   * - ``miss.sby``
     - A read request names a free MSHR, and each fill gets one COMP_ACK and
       one completion and is held in a fill buffer until both. With the
       neighbours granting at once and the line state of a held way kept,
       each fill completes within 24 cycles.
     - prove at depth 16, cover to 24, progress bmc to 32
   * - ``snoop.sby``
     - SNP_RSP within 8 cycles and once per snoop, SNP_INVAL answered I and
       taking its line to I, the time of the conflict report, a write-set
       line answered I without data, and the data flag of every response,
       with a queued drain ignored while the fill engine holds the hit way.
     - prove at depth 8 on each build, cover to 16
   * - ``tag.sby``
     - No line in two valid ways of a set, the two tag copies agree, W
       implies M, R or W implies a valid line, commit, abort and snoop
       updates take effect at their edge, and every read port returns the
       flops of the set it is given.
     - prove at depth 3, cover to 8
   * - ``txc.sby``
     - A transaction has one end, a conflict in ACTIVE is reported in the
       next cycle, the abort report is held until taken, the commit takes two
       cycles after the drain, and no operation after an abort answers OK
       except a fence.
     - prove at depth 12, cover to 32
   * - ``single_writer.sby``
     - The single-writer property at the fabric port on the whole block,
       described below.
     - bmc to depth 12 on each build from reset or a warm set, cover to 21
   * - ``single_writer_units.sby``
     - The same properties on ``adl_tag``, ``adl_miss`` and ``adl_snoop``
       with the pipes as free inputs, described below.
     - bmc to depth 9 on each build from reset or a warm set, cover to 15,
       race cover to 11

The single-writer proof runs on the whole block in a reduced configuration
with 4 MSHRs, 2 load-wait and 2 overlay entries, 6 store-buffer entries, 2
write-back entries, 1 fill buffer, 2 snoop-queue entries and a nesting depth
of 1. The solver picks one line address and holds it, and the tag macros keep
only the word of that line's set. The data macros return arbitrary data. The
clock gate passes every edge, so its enable is checked in simulation only.
The script splits wide cells by the bits that are read, so the line data,
which no property reads, is left out of the model.

A run starts from reset or from a warm set. The line-state and pseudo-LRU
flops of ``adl_tag`` take free values in the reset cycle and the two
synchronizer cycles (the Yosys ``abstract`` pass), and the harness limits
them at those steps to what a run from reset leaves once its requests have
completed. Each valid way of the chosen set holds its own tag, the same in
both copies, and the flag below is set when the chosen line is held E or M
and clear when it is held S. R and W keep their reset values, and the rest
of the block starts from reset, so the link comes up and the credits flow as
after any reset. A set with every way invalid is one of these states, so
every trace from reset is kept. The warm set saves the eight misses that
would otherwise fill the set before a valid line can be evicted. The warm
state itself pairs a full set with link and credit counters at their reset
values, which no run from reset reaches, so it adds traces to the proof and
removes none. The other sets can hold any state, as their tag reads are
free. The first reset lasts one cycle, and later resets are free.

The environment is the core and the home node of `Interface
<interface.rst>`__, with the register port idle. Requests are held until
taken, load ids are not reused while open, and the home node holds two
credits in each of its pools. A fill answers an open read with a grant that
its request allows, a WB_ACK follows the write-back data, and snoops use ids
0 to 3, none reused while its SNP_RSP or data beat is due. Lines are
serialized, so no fill arrives while a snoop of its line is open, no snoop
of a line arrives from its fill to its COMP_ACK, and a snoop of a line waits
for the SNP_RSP and data beat of the one before it.

A monitor at the fabric port keeps a unique flag for the chosen line. A fill
of the line that grants E sets the flag. A fill that grants S or has
``error`` set clears it, as do an SNP_RSP for the line, a WR_BACK of the line
and reset. WR_CLEAN leaves the block the owner and keeps the flag. Together
with the directory rule of the home node, which grants E only when no other
cache holds the line, the properties below give one writer per line.

.. list-table:: Single-writer properties
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Rule
   * - ``p_held_unique``
     - A way of the line's set holds the line (by either tag copy) in E or M
       only while the flag is set.
   * - ``p_writeback_unique``
     - WR_BACK or WR_CLEAN of the line is sent only while the flag is set.
   * - ``p_snoop_data_owner``
     - An SNP_RSP for the line with ``data`` set is sent only while the flag
       is set or a write-back of the line that was sent with the flag set is
       not yet acknowledged.
   * - ``p_wb_beat_owner``, ``p_snoop_beat_owner``
     - A data beat of the line is sent only if its WR_BACK, WR_CLEAN or
       SNP_RSP met the rules above.

The cover task narrows the environment to loads of the chosen set, stores
and snoops of the chosen line, no control operations or interrupts, fills
without errors and a home node that returns each credit as soon as it may.
Each trace it finds is therefore also a trace of the proof. The link is up
from step 4 in every run.

.. list-table:: Single-writer cover points
   :header-rows: 1
   :widths: 24 52 12 12

   * - Cover point
     - Event
     - Step, whole block
     - Step, units
   * - ``c_snoop_downgrade``
     - SNP_SHARED takes an M line to S, and its SNP_RSP carries data.
     - 9
     - 6
   * - ``c_goes_m``
     - A store turns the chosen line from E to M.
     - 10
     - 3
   * - ``c_snoop_writeback``
     - A snoop of the line is answered with data from a WR_BACK that has no
       WB_ACK yet.
     - 15
     - 11
   * - ``c_snoop_beat``
     - The data beat of an SNP_RSP of the line with data.
     - not a cover point
     - 11
   * - ``c_writeback_beat``
     - The data beat of a WR_BACK of the line, evicted dirty by a fill of
       another line of its set.
     - 18
     - 14

The whole-block proof is bounded to depth 12 on both builds, that is steps
0 to 11. It takes in a line going M and a snoop downgrade with owner data,
and ends before the snoop that meets a write-back and the write-back's data
beat. Eight steps past its deepest cover point would need depth 25.

The unit-level proof (``single_writer_units.sby``) checks the same five
properties, with the same monitor and home node, on ``adl_tag``,
``adl_miss`` and ``adl_snoop`` in the same configuration. These are the
units that hold and change line state. The load and drain pipes, the data
array, the transaction controller and the signature are replaced by free
inputs, limited by the rules in the table below. The drain queue is
replaced by four slots in the harness. A slot is filled from a D1 hit in the
lowest free slot, holds its line, way and transactional flag, and is freed
by its write or cancelled by an abort or by a snoop update, victim
invalidate or granted fill tag write of its set and way. The slots drive
``dr_q_valid``, ``dr_q_line`` and ``dr_q_tx`` of ``adl_snoop``. The queue's
choice of which slot writes and when, its row order and its data reads are
left free within the rules, so the slots keep every trace of the queue and
add more. No tool checks this, and it rests on a reading of
``adl_pipe_dqueue`` and ``adl_pipe_drain``. The inputs that no rule limits
take any value in every cycle, which adds traces and removes none.
They are the tag lookups of both pipes, the data grants and read data, the
transactional loads in C1 and C2, ``fill_rsp_ready``, ``sb_mshr_wait``,
``tx_active``, ``victim_hold`` and ``sig_hit``. The link may come up in the
first cycle after reset, earlier than ``adl_l1`` raises it, which also only
adds traces. Reset is held for the first cycle only, and later resets are
free.

The chosen line's set is fixed to set 0, and the script makes the
line-state, R, W and pseudo-LRU flops of every other set free in every cycle
(the Yosys ``abstract -state`` pass). The free flops keep every trace of the
other sets. Set 0 stands for every set because the three units treat sets
alike. No tool checks this, but a search of the three units for arithmetic
on set numbers found only the one-hot set decodes of ``adl_tag``. In one
comparison at a similar load, the run with set 0 began step 6 after 25 s
and the run with the set left to the solver after 39 s. The line state and
pseudo-LRU bits of set 0 are free in the reset cycle and limited in the
first cycle after it by the warm-start rule of the whole-block proof. The
harness and script name ``mesi_q``, ``lru_q``, ``r_q`` and ``w_q`` of
``adl_tag`` and the tag macro instances inside it, so a change of those
names must be carried into them.

.. list-table:: Unit-level rules for the replaced units
   :header-rows: 1
   :widths: 26 54 20

   * - Assumption
     - Rule
     - Source
   * - ``u_load_miss``, ``u_load_touch``, ``u_load_one``
     - A load misses only on a line that no valid way of its set holds,
       unless a snoop or victim invalidate removes that way in the same
       cycle. A hit touches a valid way that is not being removed. A miss and
       a touch do not come in the same cycle.
     - C1 of ``adl_pipe_load``
   * - ``u_load_room``, ``u_load_tx``
     - A load miss comes only while ``ld_miss_room1`` is high and has byte
       enables set. A transactional miss or touch comes only while
       ``tx_active`` is high.
     - Pipe and miss unit
   * - ``u_drain_miss``, ``u_drain_upgrade``
     - A drain miss names a line that no valid way holds, or it is an upgrade
       naming the way that holds the line in S.
     - D1 of ``adl_pipe_drain``
   * - ``u_drain_clean``
     - A clean copy is asked for by a transactional drain whose way holds the
       line in M with W clear, and only while no queue slot holds the line.
     - Clean copies
   * - ``u_drain_free``, ``u_drain_one``, ``u_drain_tx``
     - A drain miss, clean copy or queue entry does not come while
       ``dr_clean_busy`` is high or in an abort cycle, and a miss or clean
       copy not for a way that a snoop update or victim invalidate hits in
       that cycle. At most one of the three comes, and a transactional one
       comes only while ``tx_active`` is high.
     - D1 of ``adl_pipe_drain``
   * - ``u_drain_go``
     - A D1 hit enters the queue only while a slot is free, on a way that
       holds the line E or M and that no snoop update or victim invalidate
       hits in that cycle. A transactional hit needs E or W set, and a plain
       one W clear.
     - D1 of ``adl_pipe_drain``
   * - ``u_write_owned``, ``u_write_apart``
     - Each of the two write reports takes a valid slot and reports its set,
       way and transactional flag. The way is held E or M, never M with W
       clear for a transactional store, and the write is never granted in an
       abort cycle or in a cycle in which a snoop update, victim invalidate,
       granted fill tag write or clean acknowledge hits that way. The two
       reports of a cycle name different ways.
     - Drain queue
   * - ``u_tx_edges``
     - At most one of ``tx_abort``, ``tx_commit`` and ``tx_gang_clear`` is
       high in a cycle.
     - Transaction control
   * - ``u_clean_snoop``, ``u_snoop_clean``
     - No snoop of the chosen line is accepted from the cycle its clean copy
       is taken until the WB_ACK of its WR_CLEAN or the next reset, and no
       clean copy of it is asked for while a snoop of it is open.
     - Known issue below

The sources are sections of `Unit interfaces <unit_interfaces.rst>`__ and
the stage logic of the pipes as read. No task checks these rules as
assertions on the pipes. The whole-block proof runs the real pipes with
these units, to its own depth. The unit-level cover task runs in the
environment of its proof with no further narrowing, so every trace it finds
is a trace of the proof.

A snoop of a line that is absent but has an unacknowledged write-back entry
is answered with data from the entry, and a snoop of a present line with a
clean copy pending is answered from the line, as the Snoops section of
`Interface <interface.rst>`__ prescribes. Neither cancels the entry. When
the entry's WR_CLEAN or WR_BACK has not left by then, it leaves after
ownership has passed to the home node, and ``p_writeback_unique`` fails,
as does ``p_wb_beat_owner`` for its beat. The home-node guarantees of the
same chapter let the home node drop the data of a write-back from a block
that is no longer the owner, so the fabric contract holds, but the
single-writer rule here and the simulation checker ``a_single_writer_wb``
do not allow it. The whole-block proof is too short to reach either case.
Both are known issues until either ``adl_miss`` stops sending such a
message or the rule allows it. The ``race`` task runs without the rules
``u_clean_snoop`` and ``u_snoop_clean`` and shows both cases.

.. list-table:: Write-backs sent after a snoop took the line
   :header-rows: 1
   :widths: 20 62 18

   * - Cover point
     - Trace
     - Step
   * - ``c_clean_after_snoop``
     - The line starts M in the warm set. A snoop of the line is accepted at
       step 3, a transactional drain of the line in D1 has its clean copy
       taken at step 4, the SNP_RSP leaves at step 6, and the WR_CLEAN at
       step 7.
     - 7
   * - ``c_writeback_after_snoop``
     - The line starts E. Drains enter the queue at steps 1 to 3, and a
       queued write at step 2 makes the line M. A fill of another line of
       its set arrives at step 4, the line is invalidated as its victim at
       step 8, a snoop of the line is answered at step 9, and the WR_BACK
       leaves at step 10.
     - 10

The proof tasks assume the two rules, because the clean-copy case comes
early enough to end the proof at step 7. This also leaves snoop data of the
line during a clean copy unchecked. The dirty-victim case needs step 10, so
the proof tasks at depth 9 do not reach it and no rule removes it. A deeper
bound fails there until the issue is settled.

The unit-level proof is bounded to depth 9 on both builds, that is steps 0
to 8. It ran to depth 10 in 934 s and 872 s on a loaded machine, and in a
``make formal`` run beside a synthesis and a layout both tasks reached the
1,200 s task limit at depth 10, so the tasks run to depth 9. It takes in the line going M through a queued write and a snoop
downgrade with data. It ends before the snoop that meets a WR_BACK and the
first snoop data beat of the line, both at step 11, and before the WR_BACK
data beat at step 14. ``p_snoop_beat_owner`` is therefore not exercised
by it, and the WR_BACK beat is checked only in simulation. With the drain
queue and the registered fill, victim and snoop accesses, the snoop that
meets a WR_BACK moved from step 9 to step 11 and out of the bound. Whether
the whole-block proof meets a snoop data beat of the line by step 11 was
not checked. The aim of eight steps past the deepest cover point is not met
by either proof, and neither is unbounded.

.. list-table:: Single-writer faults, deliberate test faults applied to scratch copies only
   :header-rows: 1
   :widths: 22 56 22

   * - Property
     - One-line fault
     - Unit-level ``base`` bmc
   * - ``p_held_unique``
     - ``adl_tag``, the snoop update never lowers the line state
       (``1'b0 &&`` added to its condition)
     - fails at step 7, also with the drain queue slots
   * - ``p_writeback_unique``
     - ``adl_miss_wb``, a clean copy keeps its line with the lowest tag bit
       inverted
     - fails at step 3
   * - ``p_snoop_data_owner``
     - ``adl_snoop``, a line in S is answered with data
       (``s1_line_data = s1_mesi != MesiI``)
     - fails at step 6
   * - ``p_wb_beat_owner``
     - harness, a write-back records the inverse of the flag as its owner
     - fails at step 8
   * - ``p_snoop_beat_owner``
     - harness, a snoop answered with data records the inverse of its
       owner
     - passes at depth 10, fails at step 11 at depth 12 (see below)

The beat rules take their owner from the record of their message, and an RTL
fault that sends a message without ownership breaks the message's rule in
the same step or earlier, so the faults for the two beat rules are in the
harness. Each fault was run with the unit-level ``base`` task before the
drain queue was added, and only the ``p_held_unique`` fault was run
again on the current harness (``base`` at depth 9, 162 s). The first
snoop data beat of the line comes at step 11, so the ``p_snoop_beat_owner``
fault was also run at depth 12. There ``p_writeback_unique`` fails first, at
step 10, by the dirty-victim case above, so a second copy with that fault
and with ``p_writeback_unique`` and ``p_wb_beat_owner`` removed was run, and
``p_snoop_beat_owner`` failed at step 11.

.. list-table:: Single-writer task times (bitwuzla)
   :header-rows: 1
   :widths: 22 36 18 24

   * - Task
     - Result
     - Time
     - Machine load
   * - ``single_writer.base``
     - passed, bounded to depth 12
     - 374 s (346 s CPU)
     - 9.7 (8.6 to 11.7)
   * - ``single_writer.sig``
     - passed, bounded to depth 12
     - 354 s (336 s CPU)
     - 11.3 (9.4 to 12.0)
   * - ``single_writer.cover``
     - every point reached by step 18 (cover to 21, run in ``make formal``
       beside a synthesis and a layout)
     - 828 s
     - 10.6 (8.6 to 13.5)
   * - ``single_writer_units.base``
     - passed, bounded to depth 10 (depth 9 in the task file)
     - 934 s (882 s CPU)
     - 13.1 (8.3 to 17.8)
   * - ``single_writer_units.sig``
     - passed, bounded to depth 10 (depth 9 in the task file)
     - 872 s (830 s CPU)
     - 13.1 (8.3 to 17.8)
   * - ``single_writer_units.cover``
     - every point reached by step 14
     - 307 s (312 s CPU)
     - 10.7 (7.9 to 13.3)
   * - ``single_writer_units.race``
     - both race covers reached, by step 10
     - 152 s (139 s CPU)
     - 13.3 (11.8 to 14.4)

The whole-block rows were measured with ``make formal``, beside one other
task of their proof, before the unit-level tasks were added. The unit-level
rows come from ``sby -f dv/formal/single_writer_units.sby`` with the task
name (``base`` beside ``sig``, ``race`` beside a depth-13 run of ``cover``,
and ``cover`` alone). The time is the elapsed time that sby reported, with
the CPU time that sby reported in brackets. The load is the one-minute load
average of the eight-core machine, mean and range, with other work on the
machine. For the ``race`` and ``cover`` rows it was sampled every 30 seconds
during the run.
For ``base`` and ``sig`` it is ten readings, four in the first 13 minutes
and six in the last three. The last step takes most of each proof task.
The four unit-level tasks add 2,163 s of CPU time.

The engines were compared on the whole block before the set-indexed
line-state ports. Yices and abc ``bmc3`` spent more than two and four
minutes on step 4, where the pipes first see the warm set, and boolector
more than six minutes on step 9, so each task runs bitwuzla alone. A
depth-26 run of the adl-base task with bitwuzla finished step 11 after 5
minutes 50 seconds and was stopped two minutes into step 12, at a load of
about 13. Abc ``pdr``, tried for an unbounded result, was stopped after three
minutes at frame 9.

On the unit-level harness the time of each bitwuzla step grows quickly.
Steps 7, 8 and 9 took 73 s, 104 s and 376 s in one run of the adl-base task
and 79 s, 165 s and 370 s in one run of the adl-sig task, so depth 21 is out
of reach. Boolector, with set 0, took 67 s for step 4 and had not finished
step 5 after four minutes. With the set left to the solver, yices had not
finished step 2 after three minutes and abc ``bmc3`` had not finished frame
2 after two, and ``bmc3`` with set 0 had not finished frame 2 after 90
seconds. K-induction at depth 6 with set 0 fails from a state that no run
reaches (the line held M in several ways), and the invariants that would
tie the MSHRs, write-back entries and snoop queue to the monitor have not
been written. Abc ``pdr`` with set 0 was stopped after 14 minutes at frame
9 with none of the five properties proved.

The same rules are concurrent assertions (``a_single_writer_held``,
``a_single_writer_wb``, ``a_single_writer_snoop`` and
``a_single_writer_beat``), for every line, in every top-level test. They
are held in the checker ``adl_single_writer_check`` in ``dv/tb``, which the
top-level testbench binds into ``adl_l1``, and read the line state from the
flops of ``adl_tag`` through the bind's port connections. They keep the
grant of each line address and shadow the tags from the fill writes. Each
is reported one cycle after the cycle that breaks it. The same checker
holds ``a_rw_outside`` (no R or W outside a transaction and its commit),
and the gate-level run, whose netlist has no ``adl_tag`` flops, leaves it
out.

Mutants
-------

Each row of ``dv/mutants/mutants.tsv`` is a one-line RTL fault. The rows
are drawn by ``dv/mutants/draw.py`` and only ever added, and a row is
removed only when it does not build or its line is gone. ``make mutants``
runs ``dv/mutants/run.sh``, which applies each fault to a copy of the tree
and runs the test named in its row there. A failing test kills the
mutant, and the testbench cycle watchdog counts as a failure. A build
error, a wall-clock time-out or a line that can no longer be found gives
no verdict and fails the target. At most two survivors can be waived, each
with a written reason in the table. One is waived (m25, an equivalent
mutant of the drain busy flag).

The runner builds only what the named test needs. A row that names a unit
testbench builds that testbench alone, and a row that names a top-level
test builds the top-level testbench of each build with that test compiled
in alone (``TB_ONLY=1``). Each copy is the source tree without ``build``
and ``.git`` (about 2 MB), and every copy compiles into the cache of the
tree, so a unit testbench built by ``make test`` or by an earlier mutant
gives every generated file that the fault leaves unchanged. Rows run
``NPROC / 2`` at a time (``MUTANT_JOBS``) with two build jobs each, the
top-level test first and then the unit testbenches from the largest down,
so that no long build starts last. The copy of a killed mutant is removed
and its log kept.
The last whole run (``MUTANT_JOBS=2 make mutants NPROC=2``, two rows at a
time with one build job each, on a compiler cache already filled by earlier
builds) took 1,650 s, and 2,505 compilations of 3,098 came from the cache.

The table holds 87 rows. Six rows (m18, m19, m20, m22, m26 and m28) were
removed because their lines were rewritten for transactions, and two (m21
and m27) because the registered victim and tag-write logic of
``adl_miss_fill`` replaced their lines, and three (m83, m86 and m87) because
the queue's candidate choice was rewritten. Rows m31 to
m53 cover the transactional logic and were drawn unit by unit from
``adl_txc`` (6), ``adl_tag`` (6), ``adl_snoop`` (6), ``adl_sig`` (1) and
``adl_regs`` (4). Rows m54 to m69 were drawn with ``draw.py --regions tx``
from named line ranges: the lines of ``adl_tag`` that set and clear R and W,
the gang clear and gang invalidate in ``adl_txc``, the signature insert,
probe and clear, the commit masking in ``adl_snoop`` and the capacity and
error aborts in ``adl_miss_fill``. Those ranges hold only six control lines,
so all six were drawn and ten datapath lines make up the rest. Rows m70 to
m79 were drawn with ``draw.py --regions timing --count 10`` from the lines
added or changed by the registered crossings and the set-indexed line state
ports. These are the reads of that state in the drain, the load pipe and the
fill buffers, the tag line flop of the load pipe, the registered busy ways and
busy flag of ``adl_snoop``, the set-unchanged gating in ``adl_miss_fill`` and
the registered signature probe. The ranges hold three control lines, so all
three were drawn with seven datapath lines. The read-port muxes of
``adl_tag``, the set flops of the drain, the ungated tag request of the load
pipe and the registered event pulses of ``adl_regs`` carry none of the
operators of ``draw.py``, so they cannot be drawn and have no row.

Two of these rows survived their first run. m76 inverts the set comparison of
the set-unchanged gating and was missed because ``tb_miss`` drives its busy
ways without a set. The miss testbench now takes the driven busy ways as the
answer for the ``victim_set`` of the previous cycle, and fails a choice, a row
write or a capacity request in a cycle whose set changed while the busy flag
was high. m77 raises the busy flag for every snoop in S1. The snoop testbench
now counts the rows read for each snoop and compares the busy flag with the
line reads its scoreboard held in the previous cycle. Both rows were killed on
the next run.

When the drain queue replaced D2, four rows lost their lines and were moved
to the lines that took over their function, with the same operator: m06 to
the row-buffer update by write port 0 of ``adl_data``, m29 to the merge of
the two reservation vectors there, m37 to the gang invalidate of a
transactional drain write in ``adl_tag``, and m25 to the busy flag of the
drain with the queue, whose waiver rests on the busy proof over the queue.
The rows whose text moved in ``adl_tag`` and ``adl_snoop`` were given their
new line numbers. Of these rows and the other rows of ``adl_pipe`` and
``adl_data``, m02, m04, m06 to m09, m14, m16, m17, m23, m24, m29, m37 and
m70 were run again (``bash dv/mutants/run.sh`` with their ids) and killed,
and m25 survived as waived. The 21 rows of ``adl_tag`` and ``adl_snoop``
whose lines moved (m13, m15, m30, m44 to m48, m54, m56, m58, m59, m61, m63 to
m65, m67, m72, m74, m77 and m78) were run again the same way and killed.

Rows m80 to m95 were drawn over the drain queue and the registered macro
accesses, with ``--region`` ranges taken from the lines that the queue and the
registered accesses added or changed. Eight rows (m80 to m87, ``tb_dqueue``) come from the whole
of ``adl_pipe_dqueue``. Four (m88 to m91, ``tb_data``) come from the changed
lines of ``adl_pipe_drain`` and ``adl_data`` together, and the draw fell on
the way arbitration, a macro enable and the row-buffer hit of ``adl_data``,
so the new D0 and D1 lines of the drain have no new row. Four (m92 to m95)
come from the registered victim outputs of ``adl_miss_fill`` (``tb_miss``)
and the row counter and line-read flops of ``adl_snoop`` (``tb_snoop``).
m85 sets the slot-clash flag of ``adl_pipe_dqueue``, which feeds only the
assertion that no store-buffer entry sits in two slots, so it is killed by
that assertion and tests no function. All 16 were killed on their first run
(``bash dv/mutants/run.sh`` with their ids) and again in a whole run, so
no check was added for them. The queue's candidate choice was then rewritten
as parallel age compares, so the lines of m83, m86 and m87 are gone and those
rows were removed. Rows m96 to m98 were drawn over the new choice lines
(``--region`` over the choice functions and assignments, ``tb_dqueue``) and
were killed, as were the moved rows of ``adl_pipe_dqueue`` when run again.

When the registered victim and tag-write logic replaced the old lines of
``adl_miss_fill``, rows m21 and m27 were removed. The 27 rows whose text
moved in ``adl_pipe_drain``, ``adl_miss_fill`` and ``adl_snoop`` were given
their new line numbers, and each still matches exactly one line of its file.

Every row names a unit testbench except m10, so the table needs no top-level
build beyond that one.

.. list-table:: Mutant results (``make mutants``)
   :header-rows: 1
   :widths: 30 30 40

   * - Rows
     - Tests
     - Result
   * - m01 to m53 (45 rows)
     - unit testbenches, ``random_plain`` for m10
     - 44 killed, m25 survived (waived), none without a verdict
   * - m54 to m69 (16 rows)
     - ``tb_tag``, ``tb_txc``, ``tb_snoop``, ``tb_sig``, ``tb_miss``
     - 16 killed
   * - m70 to m79 (10 rows)
     - ``tb_pipe``, ``tb_snoop``, ``tb_sig``, ``tb_miss``
     - 10 killed (m76 and m77 after the checks above)
   * - m80 to m98 without m83, m86 and m87 (16 rows)
     - ``tb_dqueue``, ``tb_data``, ``tb_miss``, ``tb_snoop``
     - 16 killed (m85 by an assertion of the unit)

Gate-level run
--------------

``make gls`` simulates the netlist that ``make synth`` writes for each build.
Icarus starts it with every flop, latch and macro word unknown, under a
harness that plays the core, the home node and the APB3 master and takes its
expected values from its own line model and counts. The harness resets the
block, brings the link up and reads the identification registers. It then
runs plain loads and stores, a commit, a conflict abort, a WR_BACK of a dirty
victim with its WB_ACK, an S grant upgraded by RD_UNIQUE, errored fills for a
load and a store, an abort on ``irq_i`` with the report held until it is
taken, register writes and refused accesses, and a reset in traffic. Every
wait is on a handshake or a message and is bounded by a cycle watchdog.

The run fails unless every control output is known from the fall of
``rst_ni`` and low until edge 2, every output bit is known from link-up, every flop with a reset
and the clock-gate latch is known after each reset, no macro is accessed
with an unknown control after the first release, and every data, response,
message and register check passes. Verilator then runs ``smoke``,
``tx_commit_latency``, ``tx_conflict_latency`` and ``reset_mid_traffic`` of
the top-level testbench on the netlist, which checks function without
unknown values.
