Unit interfaces
===============

The units of ``adl_l1`` exchange the signals below. Every signal is named at
the top level without its ``_i`` or ``_o`` suffix. Unless a row says
otherwise, a request and its grant are combinational in the same cycle, read
data arrives in the cycle after a granted read and is valid for that cycle
only, and a state change takes effect at the end of the cycle in which it is
requested. Line addresses are ``PA[43:6]``, sets are ``PA[11:6]`` and data
macro rows are ``{set, PA[5:4]}``.

Shared tag state
----------------

``adl_tag`` exports its flops to every unit as packed arrays.

.. list-table::
   :header-rows: 1

   * - signal
     - source
     - meaning
   * - ``line_state[set][way]``
     - tag
     - MESI state and the R and W bits of each line, as held in the flops
       before the current edge
   * - ``lru_state[set]``
     - tag
     - seven tree pseudo-LRU bits of each set

State writes from several sources can hit the same line in one cycle. They
are applied in this order, the first one winning: transactional gang
invalidate, gang clear, snoop update, victim invalidate, fill install, clean
acknowledge, drain write, load touch. A snoop update only lowers the state
(I below S below E below M), so a snoop never revives a line that a victim
invalidate has just removed.

Load pipe and tag copy 0
------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``ld_tag_req``, ``ld_tag_set``
     - pipe to tag
     - C0 read of tag copy 0, raised only when the load enters C1 if it is
       granted
   * - ``ld_tag_gnt``
     - tag to pipe
     - copy 0 is free this cycle. It is low only in a cycle in which a fill
       writes the tag copies. A load that is not granted stays in C0.
   * - ``ld_tag_line``
     - pipe to tag
     - line address of the load in C1
   * - ``ld_tag_hit_way``
     - tag to pipe
     - one-hot compare of ``ld_tag_line`` against the copy 0 row read in the
       previous cycle, qualified by a valid state. It is meaningful only in
       the cycle after a granted ``ld_tag_req``, so the pipe keeps the hit
       way of a load that stays in C1 and re-checks only ``line_state`` of
       that way in later cycles.
   * - ``ld_touch_valid``, ``ld_touch_set``, ``ld_touch_way``, ``ld_touch_tx``
     - pipe to tag
     - C1 hit: the pseudo-LRU of the set is updated, and R is set when
       ``ld_touch_tx`` is high

Drain pipe and tag copy 1
-------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``dr_tag_req``, ``dr_tag_set``
     - pipe to tag
     - D0 read of tag copy 1, raised only when the entry enters D1 if it is
       granted
   * - ``dr_tag_gnt``
     - tag to pipe
     - copy 1 is given to the drain this cycle. Copy 1 priority is snoop
       lookup, then fill tag write, then fill tag read, then drain lookup.
   * - ``dr_tag_line``
     - pipe to tag
     - line address of the drain in D1
   * - ``dr_tag_hit_way``
     - tag to pipe
     - one-hot compare for the drain, meaningful in the cycle after a granted
       ``dr_tag_req``
   * - ``dr_write_valid``, ``dr_write_set``, ``dr_write_way``, ``dr_write_tx``
     - pipe to tag
     - D2 write: the line becomes M, the pseudo-LRU is updated, and W is set
       when ``dr_write_tx`` is high. Raised only in the cycle in which the
       row write is granted.

Snoop pipe and tags
-------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``snp_tag_req``, ``snp_tag_set``
     - snoop to tag
     - S0 read of tag copy 1, never refused
   * - ``snp_tag_line``, ``snp_tag_hit_way``
     - both
     - S1 compare, meaningful in the cycle after ``snp_tag_req``
   * - ``snp_update_valid``, ``snp_update_set``, ``snp_update_way``,
       ``snp_update_state``
     - snoop to tag
     - S2 downgrade to S or I. Going to I clears R and W.
   * - ``tag_starved``
     - tag to snoop
     - a fill or drain has waited four cycles or more for copy 1. adl_snoop
       returns no snoop credit while it is high.

Fill engine and tags
--------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``fill_tag_rd_req``, ``fill_tag_rd_set``, ``fill_tag_rd_gnt``
     - miss to tag
     - read of the copy 1 row of a set
   * - ``fill_tag_rd_tags``
     - tag to miss
     - the eight tags of the last granted fill read. Held by adl_tag from the
       cycle after the grant until the next fill read.
   * - ``fill_tag_wr_req``, ``fill_tag_wr_set``, ``fill_tag_wr_way``,
       ``fill_tag_wr_tag``, ``fill_tag_wr_state``, ``fill_tag_wr_r``,
       ``fill_tag_wr_gnt``
     - miss to tag
     - install: the held row with one tag replaced is written into both
       copies, and the line state, R and the pseudo-LRU are set. The miss
       unit must have done a fill read of the same set before and no other
       fill write since. Granted only in a cycle without a snoop lookup, and
       then ``ld_tag_gnt`` is low.
   * - ``victim_inval_valid``, ``victim_inval_set``, ``victim_inval_way``
     - miss to tag, pipe
     - the chosen victim becomes I with R and W clear. The same port drops
       the S copy of an upgrade whose fill had an error. The drain pipe
       cancels a D2 write to the same set and way in that cycle.
   * - ``clean_ack_valid``, ``clean_ack_set``, ``clean_ack_way``
     - miss to tag
     - WB_ACK of a clean copy: M becomes E if the line is still M and was not
       written since the copy was read. The miss unit tracks the second
       condition.

Data array
----------

Every client names a way and a macro row. Per way and cycle, the priority is
snoop read, then fill and victim engine, then load read, then drain. A drain
that raises ``dr_data_urgent`` goes ahead of the load. A read that hits the
row buffer (the last row read, with its set, way and row) is granted without
a macro enable and returns the buffered row in the next cycle. Every write
to that row updates the buffer, and a fill write to its set and way clears
it. Read data reflects the row before any write granted in the same cycle.

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``ld_data_req``, ``ld_data_way``, ``ld_data_row``, ``ld_data_gnt``,
       ``ld_data_rdata``
     - pipe to data
     - C1 load read, data in C2
   * - ``dr_data_rd_req``, ``dr_data_rd_way``, ``dr_data_rd_row``,
       ``dr_data_rd_gnt``, ``dr_data_rdata``
     - pipe to data
     - D1 drain read for the merge, data in D2
   * - ``dr_data_wr_req``, ``dr_data_wr_way``, ``dr_data_wr_row``,
       ``dr_data_wdata``, ``dr_data_wr_gnt``
     - pipe to data
     - D2 row write. Between the two drain requests the write goes first.
   * - ``dr_data_urgent``
     - pipe to data
     - the drain has lost its way two cycles in a row, or six or more
       store-buffer entries are occupied
   * - ``fill_data_req``, ``fill_data_we``, ``fill_data_way``,
       ``fill_data_row``, ``fill_data_wdata``, ``fill_data_gnt``,
       ``fill_data_rdata``
     - miss to data
     - victim copy reads and fill writes, one row a cycle
   * - ``snp_data_req``, ``snp_data_way``, ``snp_data_row``,
       ``snp_data_rdata``
     - snoop to data
     - snoop data read, never refused
   * - ``data_enables``
     - data to regs
     - per-way macro enable of this cycle

Pipe and miss unit
------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``ld_miss_valid``, ``ld_miss``
     - pipe to miss
     - a load that missed in C1, with its store-buffer overlay. Always
       accepted.
   * - ``ld_miss_room1``, ``ld_miss_room2``
     - miss to pipe
     - the load-wait pool and the overlay table have room for at least one
       (two) more load misses. The pipe admits a load into C0 only while the
       loads in C0 and C1 plus the new one fit, so a C1 miss never waits.
       A load miss does not need a free MSHR: the miss unit keeps it in the
       load-wait pool until an MSHR can be allocated.
   * - ``dr_miss_valid``, ``dr_miss``, ``dr_miss_ready``, ``dr_miss_id``
     - pipe to miss
     - D1 drain miss or S hit (``upgrade`` with the way). When ready, the
       store-buffer entry waits for MSHR ``dr_miss_id``. When not ready, the
       drain is cancelled and tried again later.
   * - ``fill_rsp_valid``, ``fill_rsp``, ``fill_rsp_ready``
     - miss to pipe
     - a load answered from a fill buffer with its overlay. It takes the load
       response slot ahead of the pipe.
   * - ``mshr_done_valid``, ``mshr_done_id``, ``mshr_done_error``
     - miss to pipe
     - an MSHR writes the tag of its line in this cycle, or an MSHR whose fill
       had an error is freed. Store-buffer entries waiting for it may drain
       again (or are dropped on an error). A drain miss that joins the MSHR in
       the same cycle is released by it too.
   * - ``sb_mshr_wait``
     - pipe to miss
     - bit *m*: a store-buffer entry is bound to MSHR *m*, from the cycle
       after its drain miss was accepted until the cycle after its row is
       written or the entry is dropped. A drain that misses again binds to
       its new MSHR, and a D1 pass that ends without an accepted miss (turned
       away or cancelled) unbinds the entry. While the
       bit is high, adl_miss holds the COMP_ACK of a fill granted E, so the
       waiting stores land before the home node can take the line. A fill
       granted S or with an error is not held.

A load can join an MSHR until the cycle in which the tag write of its fill
takes effect. The MSHR answers every load that joined it, including one that
joined in that cycle, before it is freed. It is freed once its loads are
answered and its COMP_ACK is sent, and until then it keeps its way reserved
and turns away drain misses to its line.

Miss unit and registers
-----------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``mshr_busy``
     - miss to regs
     - number of allocated MSHRs, from the MSHR valid flops

Pipe and snoop unit
-------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``dr_d1_valid``, ``dr_d1_line``
     - pipe to snoop
     - a drain in D1
   * - ``dr_d2_valid``, ``dr_d2_line``
     - pipe to snoop
     - a drain whose row write is granted this cycle. A snoop in S1 that
       matches it treats the line as M.
   * - ``ld_c1_tx_valid``, ``ld_c1_line``, ``ld_c2_tx_valid``, ``ld_c2_line``
     - pipe to snoop
     - transactional loads in C1 and C2
   * - ``snp_s2_valid``, ``snp_s2_set``, ``snp_s2_way``
     - snoop to pipe
     - S2 changes the state of that line this cycle. A drain in D2 to the
       same set and way is cancelled and retried.

Snoop unit and miss unit
------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``snp_miss_line``, ``snp_wb_hit``, ``snp_wb_id``, ``snp_mshr_hit``
     - snoop to miss and back
     - S1 match against unacknowledged write-back entries and MSHRs
   * - ``snp_wb_rd_id``, ``snp_wb_rd_data``, ``snp_wb_rd_ready``
     - snoop to miss and back
     - line of a write-back entry. Ready when the entry holds all four rows.
   * - ``snp_wb_hold``
     - snoop to miss
     - write-back entries that a pending snoop will still read. The miss
       unit keeps such an entry after its WB_ACK until the hold drops.
   * - ``snp_dat_valid``, ``snp_dat``, ``snp_dat_ready``
     - snoop to miss
     - snoop data beat. adl_miss owns DAT out and both credit pools, and
       snoop data goes ahead of write-back data.
   * - ``comp_ack_valid``, ``comp_ack_id``, ``comp_ack_ready``
     - miss to snoop
     - COMP_ACK for an MSHR. adl_snoop owns RSP out, and SNP_RSP goes ahead
       of COMP_ACK.
   * - ``victim_set``, ``victim_busy_ways``
     - miss to snoop and back
     - ways of the set whose line a pending snoop will still read from the
       data array. They are never chosen as victims, and a fill does not
       write their rows while they are busy.

Transaction control
-------------------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``drain_req``
     - txc to pipe
     - a FENCE, BEGIN or COMMIT waits, so every store-buffer entry drains
       without waiting to merge
   * - ``sb_empty``
     - pipe to txc
     - the store buffer is empty and no drain is in D0 to D2
   * - ``tx_active``, ``tx_aborted``
     - txc to units
     - state ACTIVE (accesses are transactional) and ABORTED (stores are
       dropped, loads set no R)
   * - ``tx_commit``
     - txc to snoop
     - first commit cycle. S1 sees R, W and the signature as clear.
   * - ``tx_gang_clear``
     - txc to tag, sig
     - second commit cycle. R and W clear at its end.
   * - ``tx_abort``
     - txc to all
     - abort edge. W lines become invalid, R and W clear, the store buffer
       empties, drains in D0 to D2 and clean-copy requests are cancelled.
   * - ``tx_pipe_busy``, ``tx_miss_busy``
     - pipe, miss to txc
     - a transactional store is buffered or a transactional access is in a
       pipe; an MSHR has a transactional waiter
   * - ``capacity_abort_req``, ``victim_hold``
     - miss to txc and back
     - victim choice needs a capacity abort; victim choice must wait (commit
       cycles)
   * - ``conflict_valid``, ``conflict_cause``, ``conflict_line``,
       ``conflict_pending``
     - snoop to txc, regs
     - S2 conflict with its cause and line; a conflict is held in S1 or S2
   * - ``gate_en``
     - txc to clock gate
     - enable of the R, W and signature clock ``clk_rw``
