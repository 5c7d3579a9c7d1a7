=============
Design review
=============

The plan of the block was reviewed before design work by reviewers who had
only the requirements and the plan. Each fault below was shown with a
concrete case worked through the plan, and the plan was fixed before any RTL
was written. The last column names the tests in ``dv/tests/tests.list`` and
the unit testbenches (``tb_<unit>``) whose checks cover the case. It says
"no test yet" where none does, and it gives no results.

.. list-table:: Review of the plan
   :header-rows: 1
   :widths: 6 38 11 30 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A transactional store to an M line sends its clean copy, the copy waits
       for a credit, and the line takes W. A snoop that hits W is answered
       without data, so the home node serves a stale L2 and later drops the
       clean copy. After commit, a snoop could also be served from the old
       copy.
     - data corruption
     - The line stays M until the WB_ACK of its clean copy, and only then
       is the store drained and W set. Snoop data comes from the line when
       the tag hits. At most one unacknowledged write-back entry per line.
     - ``tx_dr1`` (one WR_CLEAN per line, W hit answered I without data,
       the clean copy in the L2), ``tx_snoop_clean_wb`` (snoop answered from
       the line while its WR_CLEAN waits)
   * - DR2
     - A snoop sees W in S1 in the cycle the commit condition is met. Its
       conflict arrives in the first commit cycle and is ignored, so one W
       line is invalidated while the others commit.
     - data corruption
     - Snoops and commit are ordered at S1. Commit starts only with no
       conflict in S1 or S2 and no abort pending, and from then on S1 sees
       R and W as clear.
     - ``tx_snoop_commit_cycle`` (snoops from five cycles before to eight
       after the commit, none in S1 in a commit cycle may abort),
       ``tx_dr2`` (all lines commit or none), ``tb_snoop`` commit-mask
       cases
   * - DR3
     - A transactional drain to an E line is in D1 at the abort edge. Only D2
       was cancelled, so the drain writes afterwards and leaves the aborted
       value in a valid line.
     - data corruption
     - An abort cancels all drains in D0 to D2 and all pending clean-copy
       requests.
     - ``tx_dr3`` (aborts 0 to 11 cycles after the last store, no line left
       M), ``tb_pipe`` abort with a drain in D0, D1 and D2
   * - DR4
     - An interrupt, or a capacity eviction for an older miss, aborts in the
       second commit cycle after a snoop has already taken a committed line.
     - data corruption
     - From the first commit cycle on, all abort sources are masked and
       victim choice waits.
     - ``tx_dr4`` (``irq_i`` rising in each commit cycle, a capacity fill
       swept around the commit)
   * - DR5
     - An asynchronous abort reported by a pulse meets a nested begin in the
       same cycle. The block starts a new transaction, and the core's
       fallback stores become transactional.
     - data corruption
     - The abort report is a valid/ready channel. The block stays in ABORTED
       until the core accepts it and answers begin and commit with ABORTED
       meanwhile.
     - ``tx_dr5``, ``tx_begin_commit_race`` (nested BEGIN, inner and
       outermost COMMIT against snoop and ``irq_i`` aborts)
   * - DR6
     - The home node returns credits right after its reset while the block
       is still in its synchronizer cycles. The credits are lost and the
       first miss hangs.
     - deadlock
     - The block drives a link-ready output from its synchronized reset,
       and credits flow only while both sides are ready.
     - ``link_credit_start``, ``reset_first_access``
   * - DR7
     - A dirty line is evicted, its data waits for a credit, and a load of
       the line misses. The home node answers from the stale L2.
     - data corruption
     - Each new miss is compared with the write-back buffer and holds its
       request until that entry's WB_ACK.
     - ``miss_behind_writeback``
   * - DR8
     - A store to an S line in the read set gets a new way for its fill. The
       line is then in the set twice, or its S copy and R bit are lost and a
       conflict is missed.
     - data corruption
     - The MSHR records the S way and the fill overwrites it. Ways reserved
       by an MSHR are never victims.
     - ``store_upgrade_shared``, ``tx_dr8``, ``make formal`` proof tag (one copy per set)
   * - DR9
     - An in-place update stream puts a load, a read and a write on one
       single-port macro in one cycle. A drain can starve behind a spin loop,
       a drain model sustains only 0.76 stores per cycle, and after reset a
       small region fills one way.
     - target missed, hang
     - Row buffer in ``adl_data``, lazy drain, drain priority after two lost
       cycles or under occupancy, invalid-way search from way (set mod 8).
       Throughput is measured on the in-place, copy and random streams, and
       the random stream misses it (a listed known issue).
     - ``inplace_stream``, ``copy_stream``, ``random_hit_stream``,
       ``drain_starvation``, ``warmup_spread``, ``load_vs_pressure_drain``,
       ``tb_pipe`` drain urgency and load pressure cases, ``tb_data``
       load under pressure
   * - DR10
     - Two enables per unmerged partial store and four per fill give 1.48
       data enables per access on a 60/40 mix with 2% misses. Counting tag
       enables, a hit alone costs two.
     - target missed
     - Row buffer and lazy drain. The figure counts data-macro and tag-macro
       enables and is missed (a listed known issue). The mix and the
       estimate are in Verification plan, section Random transactional mix.
     - ``tx_power_mix``
   * - DR11
     - A unit-stride load stream needs eight load-wait entries per line, so a
       16-entry pool keeps only two lines in flight and seven busy MSHRs
       cannot be reached.
     - target missed
     - Load-wait pool of 32 entries and a separate 4-entry overlay table.
       The target is measured with one load per cycle, each to the next
       line. Store-miss streams stay limited to two lines by the store
       buffer, which is documented.
     - ``streaming_miss``
   * - DR12
     - The home node sends a snoop every cycle. Snoops always win tag copy 1,
       so fills and drains never get it and every MSHR stalls.
     - hang
     - A fill or drain that has waited four cycles for copy 1 makes the
       snoop unit hold back snoop credits until it has had its cycle. The
       snoop bounds count from acceptance and still hold.
     - ``snoop_flood``
   * - DR13
     - About 11,000 flops (13,000 in adl-sig) give an estimated 45,000 to
       60,000 cells per build, above the size at which layout runs whole.
     - layout budget
     - Synthesis runs early. Layout runs at full size if the machine allows,
       otherwise on a reduced configuration from the same configuration
       struct and constraints, named in the README.
     - ``make synth`` (133,144 and 145,319 cells), ``make pnr`` (blocks
       only, see the README)

The target of DR10 counts every SRAM macro enable, tags included. A tag-first
hit needs one tag enable and one data enable by construction, so the row
buffer and the lazy drain bring the figure down only to about two. The
data-macro figure is reported beside it.

Second review
=============

A second review of the plan, by reading only, found the cases below. Each
rule is now part of `Interface <interface.rst>`__ or `Microarchitecture
<microarchitecture.rst>`__.

.. list-table:: Second review of the plan
   :header-rows: 1
   :widths: 4 34 11 27 12 12

   * - No.
     - Failing case
     - Severity
     - Resolution
     - Status
     - Covered by
   * - 1
     - A clean copy is sent, the transaction aborts, a plain store rewrites
       the M line, and the late WB_ACK turns it E. The new value is lost on
       the next silent eviction. The same ack can raise an S line to E while
       a peer holds S.
     - data corruption
     - A store to a line whose WR_CLEAN is not yet acknowledged waits for
       the WB_ACK, and the WB_ACK turns M into E only if the line is still
       M. The protocol model showed that the rule first proposed (leave a
       written line M) still loses the store (Interface, section Write-backs
       and WB_ACK).
     - built
     - ``tx_late_wbclean_ack`` (plain store behind the late WB_ACK leaves by
       WR_BACK with its data, an S line stays S),
       ``protocol_clean_copy_order`` (the home node takes the snoop data,
       then the WR_CLEAN, then the SNP_RSP)
   * - 2
     - A transactional load in C0 meets an invalidating snoop in S1. The
       snoop does not see it, the load hits in C1 as the line is invalidated
       and sets R on a dead line, and the transaction commits a stale value.
     - data corruption
     - In C1 a line that S2 or a victim invalidation is taking counts as
       invalid, so the load misses and fetches the line again. The rule
       applies to every load (Microarchitecture, section Load pipeline).
     - built
     - ``tb_pipe`` snoop-kill case, ``tx_load_vs_inval`` (load from four
       cycles before to four after the snoop, including C0 against S1),
       ``snoop_vs_load_hit`` (plain load from six cycles before to eight
       after the snoop)
   * - 3
     - In adl-sig a read-set line leaves the cache by WR_BACK or silently,
       and a later SNP_SHARED is answered invalid. The directory drops the
       block, a peer's write sends no snoop, and a stale read commits.
     - data corruption
     - Dirty read-set victims use WR_CLEAN, and an SNP_SHARED that hits the
       signature is answered S (Interface, section Read sets beyond the
       cache).
     - built
     - ``tx_sig_dirty_r_victim``, ``tx_sig_clean_r_victim``,
       ``tx_sig_conflict``
   * - 4
     - A load loses its way to a drain while a younger store merges into the
       entry it reads. On replay the load returns the younger data, and a
       younger store to other bytes of the row can reach the macro first.
     - data corruption
     - The load keeps the store-buffer result of its first C1 cycle, and an
       entry of its row written after that is not drained until the load has
       read (Microarchitecture, section Load pipeline).
     - fixed
     - ``tb_pipe`` replay case, ``load_replay_younger_store``
   * - 5
     - A fill error drops a transactional store, the buffer is then empty
       and the transaction commits without it.
     - data corruption
     - The transaction aborts with ``CauseCapacity``, the cause on which
       software falls back instead of retrying. ``FILL_ERROR`` still records
       the error (Interface, section Aborts).
     - built
     - ``tx_fill_error_store``, ``tb_miss`` capacity check on fill errors
   * - 6
     - An errored fill is not acknowledged, so the home node blocks the line
       and a retry of the load hangs, together with any commit waiting on
       it.
     - hang
     - COMP_ACK is sent for every fill. After an error the home node treats
       the block as holding no copy, and the block invalidates an S copy it
       was upgrading (Interface, section Fills and errors).
     - fixed
     - ``fill_error_waiters``, ``protocol_errored_upgrade``, ``tb_miss``
       fill-error checks

Review of the closure work
==========================

A code review of the complete block, both builds, found the cases below.

.. list-table:: Review of the complete block
   :header-rows: 1
   :widths: 4 34 11 27 12 12

   * - No.
     - Failing case
     - Severity
     - Resolution
     - Status
     - Covered by
   * - 1
     - Random hit addresses, one load and one store offered per cycle. The
       drain reads its row in D1 and writes it in D2, and about a quarter of
       those cycles fall on the way that the load reads in C1. The drain
       pipe holds, the store buffer fills, and the block carries 0.74 loads
       and 0.86 stores per cycle.
     - target missed
     - A way-tagged queue of four drains behind the tag compare was built,
       in which a busy way holds only its own drains. It carried 0.96 loads
       and 0.90 stores per cycle, still short, because a partial store needs
       a row read and a row write and the queue issues one of each per
       cycle. It was taken out again, because ``load_replay_younger_store``
       no longer reached its replay case and ``reset_mid_traffic`` lost one
       of its setup conditions. The drain queue of the second review (DR14
       to DR18) issues two reads and two writes a cycle on registered
       reservations and carries 1.00 loads and 0.84 stores per cycle
       (``make test``, ``random_hit_stream``). Each partial store holds a
       slot for its read and its write, and a candidate that loses its way
       to the load or a reservation keeps its slot, so the queue's room then
       holds D0. A revision that picks whenever D0 is free and holds only
       the copy 1 read for room (decision 13) carried the same 1.00 loads and
       0.84 stores per cycle. The stores remain short of the target, listed
       as a known issue.
     - built, target missed
     - ``random_hit_stream``
   * - 2
     - A fill that grants S but installs E, or snoop data sent by a block
       that is no longer owner, breaks the single-writer rule, and no proof
       looked for it.
     - verification gap
     - A SymbiYosys proof over ``adl_l1`` in its smallest configuration
       checks one free line against the grants seen at the fabric port. It
       is bounded to depth 16, where a line first reaches E at step 15, so
       only the E and M rule is reached by the solver. The same rules run as
       concurrent assertions on every line in every top-level test.
     - built
     - ``make formal`` (``single_writer``), every top-level test
   * - 3
     - Synthesized unit by unit with port budgets, one path runs in a single
       cycle from the fill unit's victim choice through the snoop unit's busy
       ways, the load pipe, the data-macro arbitration and the drain to the
       tag-macro enables and the register counters, across nine unit
       boundaries, and misses 2,500 ps by 916.5 ps (adl-base) and 906.5 ps
       (adl-sig). ``adl_tag`` exported the state of every line (2,048 bits)
       and the pseudo-LRU bits (448 bits), and as a block it failed global
       routing on congestion at 40% utilization.
     - timing (layout)
     - ``adl_tag`` serves line state through set-indexed read ports, and no
       port carries the whole array, and its hit compares take their state
       from those ports. The load reads tag copy 0 whenever it is in C0, the
       register counters count registered pulses, the snoop unit's busy ways
       come from flops, and the signature is probed with the snoop's accept
       and answers from flops. The snoop and fill accesses reserve their
       ways from flops a cycle ahead, the pipe and the data array compute the
       load and drain grants from the same signals, the urgency is a flop,
       and the victim choice, the victim invalidation and the fill tag write
       leave their units from flops, and so does the load's pseudo-LRU
       touch, which ``adl_tag`` folds into its state a cycle after the read.
       The drain queue takes its second picks from the candidates directly,
       and ``adl_data`` computes each macro's enable and address from the
       decoded ways, so the drain reads no longer follow the first pick.
       Unit by unit adl-base meets 2,500 ps with +455.7 ps and adl-sig with
       +432.1 ps, and every crossing keeps at least that. ``adl_tag`` is
       36,465 cells in adl-base. After layout only ``adl_sig`` meets the
       clock, and the two-boundary paths leave the blocks they cross no time
       for wire, which is a known issue.
     - built, target missed
     - ``make synth`` (crossing table), ``make pnr`` (block step).
       ``adl_tag`` at 26% utilization, with its macros at one edge facing
       the logic, finishes global routing with no overflow, and ``adl_data``
       with hand-placed macros passes power-grid insertion and global
       routing. ``adl_sig`` routed with no DRC violation and met timing.
   * - 4
     - Every MSHR is busy, and both fill buffers hold installed E fills
       whose COMP_ACK waits for the stores bound to them. An older store of
       an S line needs an MSHR for its RD_UNIQUE, is turned away in D1 and
       is picked again every few cycles, always ahead of the younger bound
       stores. No fill buffer frees, so no MSHR frees (``random_plain``
       seed 5 in the coverage build, a home-node transaction stuck for
       5,000 cycles).
     - hang
     - An entry turned away by the miss unit rests for seven cycles, like
       an entry turned away for a clean copy, so the bound stores drain,
       COMP_ACK leaves and the MSHRs free.
     - built
     - ``random_plain`` (seed 5, both builds, coverage build),
       ``drain_miss_full_rest``

Review of the drain-queue and timing revision
=============================================

One reviewer, with only the requirements and the revised plan, worked cases
through the drain queue, the registered data-way reservations and the rule
that a one-cycle path crosses at most one unit boundary. The plan was fixed
as below before the queue was designed. The block now drains through the
queue (`Microarchitecture <microarchitecture.rst>`__, section Drain
pipeline), and the tests named pass on it in both builds. The tests sweep
the timing of their events so that they reach each case in the in-order
drain and in the queue. ``make model`` was not run again for the queue RTL.

.. list-table:: Review of the drain-queue and timing revision
   :header-rows: 1
   :widths: 6 34 11 27 10 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Status
     - Covered by
   * - DR14
     - Random hits, one load and one 8-byte store a cycle. The front end
       looks up one entry a cycle, so the three entries that wait before
       the first pick never clear, and with four or five looked-up entries
       in flight the store buffer stays at seven. The pressure flag (six or
       more entries occupied) stays set, every drain goes ahead of the load,
       and loads fall to about 0.75 to 0.8 a cycle.
     - target missed
     - Pressure counts only the entries still waiting for their lookup. A
       queued drain goes ahead of the load only after a stated number of
       lost cycles, chosen so that random loads practically never replay.
     - built
     - ``drain_random_pressure`` (replay bound and value of every load),
       ``random_hit_stream`` (throughput, 1.00 loads and 0.84 stores per
       cycle, see row 1 of the first review)
   * - DR15
     - All lines of a small region are in one way, and the core stores to
       their rows in turn every cycle while it loads one of them. Under
       pressure the queue always holds a candidate on that way, and the load
       replays for as long as the stores go on.
     - hang (load starvation)
     - A load that has replayed twice goes ahead of every drain on its way
       and masks the queue's candidates on that way from flops. The replay
       bound of five cycles stays.
     - built
     - ``load_vs_one_way_stores``
   * - DR16
     - A plain store is in D1 in the cycle in which S2 of a SNP_INVAL or
       SNP_SHARED, or a victim invalidation, changes its line. D1 still sees
       E, the entry is queued after the only event of the line, and its
       write later makes the line M while the requester owns it. A
       transactional store would also set W without a conflict.
     - data corruption, two writers
     - D1 applies the S2 and victim events of its own cycle to its compare,
       as C1 does. No queued write issues in the cycle of an S2 event on its
       set and way or of an abort.
     - built
     - ``drain_lookup_vs_invalidation``, ``victim_vs_queued_write``,
       ``fill_vs_queued_entry``, ``make model`` (``pipe-queue`` passes,
       ``pipe-queue-d1-broken`` fails as expected), ``tb_dqueue`` (no
       queued write in the cycle of an event or an abort)
   * - DR17
     - A plain full-row entry of an E line is queued when a SNP_INVAL
       reaches S1. S1 sees a clean line and decides on no data, while the
       write issues in the same cycle, because it depends on the load's late
       hit way. S2 invalidates the line and the 16 stored bytes are lost.
     - data corruption
     - A plain match in D1 or in the queue makes the snoop treat the line
       as dirty, so data follows. Whether the write issues in the S1 cycle
       or is cancelled at S2, the data read after S3 is consistent.
     - built
     - ``drain_full_row_vs_inval``, ``snoop_vs_queued_write``, ``make
       model`` (``pipe-queue-snoop-match-broken`` fails as expected)
   * - DR18
     - The row buffer holds row X. An entry A for bytes 0 to 7 and a
       younger entry B for bytes 8 to 15 of X both take the unmodified row
       from the row buffer, so neither reads the macro. A waits behind a
       fill on its way and writes, then B writes its stale copy of bytes 0
       to 7, and A's store is lost.
     - data corruption
     - A row taken from the row buffer counts as the entry's read. It is
       taken at the read slot, only after every older entry of the row has
       written, and the macro is read when the row buffer no longer holds
       the row.
     - built
     - ``drain_row_buffer_pair``, ``drain_same_row_pair``, ``make model``
       (``pipe-queue-row-order-broken`` fails as expected), ``tb_dqueue``
       (row order in the queue)

The reviewer also asked the specification of the queue to state three
points: that a queued write in an abort cycle sets no W after the gang
invalidate, that the first-commit decision is a same-cycle path across units
which the timing rule covers as well, and which row the row buffer keeps when
a load and two drain reads meet in one cycle. The tests
``tx_abort_full_buffer`` and ``tx_commit_vs_queued_write`` place an abort
and an outermost commit against waiting transactional writes.
