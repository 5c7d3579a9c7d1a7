=================
Microarchitecture
=================

The block is built around one set of line-state flops (MESI, R and W per
line, pseudo-LRU per set) that all units read, two identical tag macros and
eight data macros, one per way. Loads, store drains, snoops and fills each
have their own pipeline. They meet only at the macros, whose priorities are
fixed, and at the state flops, which are checked again in the cycle in which a
pipeline writes. The port behaviour is specified in `Interface
<interface.rst>`__, and the signal-level contract between units in `Unit
interfaces <unit_interfaces.rst>`__.

Units
=====

.. list-table:: Units
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Owns
   * - ``adl_pipe``
     - Load pipeline C0 to C3, store accept, the 8-entry merging store buffer,
       store-to-load forwarding, drain pipeline D0 to D2, the load response
       port and the ordering of fill responses into it.
   * - ``adl_tag``
     - The two tag macros, the MESI, R, W and pseudo-LRU flops, tag compare,
       gang clear and gang invalidate, tag-macro enable count.
   * - ``adl_data``
     - The eight data macros, per-way arbitration, the row buffer, data-macro
       enable count.
   * - ``adl_miss``
     - MSHRs, the load-wait pool and overlay table, the write-back buffer,
       fill buffers, victim choice and install, the REQ, DAT in, RSP in and
       DAT out channels with their credits.
   * - ``adl_snoop``
     - Snoop queue and pipeline S0 to S3, conflict check, SNP_RSP and
       COMP_ACK on RSP out, snoop data reads, snoop credit throttling.
   * - ``adl_txc``
     - Control operations, transaction state and depth, commit and abort
       sequencing, abort reports, the enable of the gated clock.
   * - ``adl_sig``
     - Read-set signature. Present in adl-sig only.
   * - ``adl_regs``
     - APB3 registers and counters.

``adl_l1`` instantiates the units and the wrappers ``adl_reset_sync``
(two-flop reset synchronizer), ``adl_clock_gate`` (the clock of the R and W
flops and the signature) and, inside ``adl_tag`` and ``adl_data``,
``adl_sram_1rw`` (a behavioural model in simulation, the macro in synthesis).

Arrays and state
================

.. list-table:: Storage
   :header-rows: 1
   :widths: 26 22 52

   * - Array
     - Implementation
     - Organisation
   * - Data
     - 8 × ``fakeram_256x128``
     - One macro per way. A line is four 128-bit rows. The row address is
       the set and PA[5:4].
   * - Tags
     - 2 × ``fakeram7_64x256``
     - One row per set holds the eight 32-bit tags. Copy 0 serves loads,
       copy 1 serves snoops, drains and fills. The copies are identical.
   * - MESI, R, W
     - flops, 512 lines
     - Reset to I and 0. R and W are clocked by the gated clock.
   * - Pseudo-LRU
     - flops, 7 bits × 64 sets
     - Reset to 0.

The macros are single-port and have no write mask. A store that covers part
of a row is therefore a read followed by a write. A fill writes one tag by
reading the set's row, which it needs for victim choice anyway, and writing
the modified row into both copies in one cycle.

Macro priorities
----------------

Each data macro serves one access per cycle, in this order:

1. snoop data read,
2. fill and victim engine,
3. load read, or an urgent drain,
4. drain.

A drain is urgent when it has lost its way two cycles in a row, or when six or
more store-buffer entries are occupied. An urgent drain goes ahead of the load,
which replays C1 in the next cycle. A load that has replayed twice in a row
goes ahead of a drain that is urgent only because of occupancy, to avoid
starving loads under a steady store stream.

Tag copy 0 serves a fill tag write first and loads second. A load refused copy
0 stays in C0 for that cycle. Tag copy 1 serves the snoop lookup first, then
the fill tag write, then the fill tag read, then the drain lookup. A fill tag
write needs both copies in the same cycle, so it waits for a cycle without a
snoop lookup, and the snoop pipeline never stalls for it. When a fill or a
drain has waited four cycles for copy 1, ``adl_snoop`` holds back its snoop
credits until the waiter has had its cycle.

Row buffer
----------

``adl_data`` keeps one row buffer with the last row read by a load or a drain
(valid bit, set, way, row and 128 bits). A load or drain read of that row is
served from it without a macro enable. Each write to that row updates it,
and a fill write to its set and way clears it. The valid bit is reset. A load
reaches the row buffer only after a tag hit, so the buffer does not serve a
line that has since been invalidated and refilled.

Load pipeline
=============

.. list-table:: Load stages
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - C0
     - The load is accepted. Its set addresses tag copy 0.
   * - C1
     - The tags are compared with the MESI flops. A way that the snoop in S2
       or a victim invalidation is invalidating in this cycle counts as
       invalid. The store buffer is searched. The hit way alone is enabled
       for the row, unless the row buffer holds it or the store buffer
       supplies all enabled bytes. A transactional hit sets R. The set's
       pseudo-LRU bits are updated. A miss is handed to ``adl_miss``.
   * - C2
     - The doubleword is selected from the row, the store-buffer bytes are
       merged over it, and the result is registered.
   * - C3
     - ``ld_rsp_valid_o`` is high.

The store-buffer search result (bytes and mask) is taken in the load's first
C1 cycle and kept. It covers the stores accepted before the load and
in the same cycle. If the load loses its way and replays C1, it does not search
again. A store-buffer entry of the load's row that is written after that first
C1 cycle is not drained until the load has read its row, because the younger
bytes would otherwise reach the macro and the load.

A missed load takes a load-wait entry, and an overlay entry when the store
buffer supplied any of its bytes. The overlay is the same kept search result,
so stores accepted later are not seen. A load is admitted into C0 only while
both pools can take the loads in C0 and C1 and the new one, so a miss in C1
never waits. A missed load does not need a free MSHR. It stays in the
load-wait pool until one is allocated.

A load answered from a fill takes the response slot ahead of the pipeline,
which holds for that cycle. Loads behind it are answered a cycle later.

Stores and the store buffer
===========================

A store is written into the store buffer at the end of the cycle in which it
is accepted. It merges into the entry of the same 16-byte row that has not yet
been picked for draining, or takes a free entry. At most one such entry exists
per row, and entries of one row drain in age order. ``st_req_ready_o`` is low
when no entry is free.

An entry holds the row address, 16 bytes of data, a 16-bit byte mask, a
transactional flag, its age and its wait state. It is not drained while it
can still usefully merge. It becomes eligible when its mask is full, when it
is eight cycles old, when four or more entries are occupied, or when a
``CtrlFence``, ``CtrlBegin`` or ``CtrlCommit`` waits for the buffer.

Forwarding merges, in age order, the bytes of all entries of the load's row,
including entries being drained. An entry leaves the buffer only after its row
has been written, so a load finds a store in the buffer, in the line, or in
both with the same value.

Drain pipeline
==============

.. list-table:: Drain stages
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - D0
     - The oldest eligible entry that is not waiting on an MSHR is picked,
       and tag copy 1 is read.
   * - D1
     - Tags are compared with the MESI flops. On an E or M hit the row is
       read unless the mask is full or the row buffer holds it. A miss, or
       an S hit, is handed to ``adl_miss`` as RD_UNIQUE, with the way of the
       S copy, and the entry waits for that MSHR.
   * - D2
     - The state flops are checked again. The merged row is written, the
       line becomes M and, for a transactional store, W is set. The entry is
       freed.

A drain is cancelled and retried from D0 when its line is no longer E or M in
the same way at D2, and when the snoop in S2 downgrades or invalidates its
line in the D2 cycle. A drain in D2 while the snoop of its line is in S1
completes, and the snoop then reads its data. Two drains to the same way
alternate between the read of one and the write of the other.

A transactional store to an M line with W clear first has ``adl_miss`` make a
clean copy (four row reads into a write-back entry and WR_CLEAN). The line
stays M until the WB_ACK, and only then is the store drained and W set. This
path is planned with transactions.

Snoop pipeline
==============

.. list-table:: Snoop stages
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Work
   * - S0
     - The snoop is accepted into the 4-entry queue. The snoop at the head
       reads tag copy 1. It waits in the queue only behind an older snoop.
   * - S1
     - Tags are compared with MESI, R and W. The address is matched against
       the write-back entries, the MSHRs, transactional loads in C1 and C2
       and drains in D1 and D2. The signature is probed (adl-sig).
   * - S2
     - The outcome is registered. The line is downgraded or invalidated at
       the end of the cycle, and a conflict is passed to ``adl_txc``.
   * - S3
     - SNP_RSP is sent when an RSP out credit is available, otherwise S3
       holds. The abort report leaves ``adl_txc``.

When data is needed, its four rows are read in the cycles after S3 at the
highest priority of the way, into a line buffer, and sent as one snoop data
beat when a snoop data credit is available. The source is the line when the
tag hits and the write-back entry only when the tag misses. A way whose snoop
data has not been read yet is excluded from victim choice, and a write-back
entry being read by a snoop is not freed by its WB_ACK until the read is done.

A snoop credit is returned when a queue entry is released, which is after
its SNP_RSP has been sent. This bounds the snoops in flight to four. With an
RSP out credit available, a snoop waits at most three cycles in the queue, so
its SNP_RSP leaves within six cycles of acceptance.

An MSHR match needs no action. The home node sends no snoop of a line between
its fill and the COMP_ACK, and an assertion checks that no snoop matches an
MSHR whose fill has arrived.

Misses and write-backs
======================

Each new load or drain miss is compared with the MSHRs and with the
write-back buffer. A match with an MSHR joins it. A match with a write-back
entry makes the new MSHR hold its request until that entry's WB_ACK, because
the home node would otherwise answer from a stale L2. REQ messages are sent
oldest first, one per cycle, when a REQ credit is available.

A drain miss that joins an RD_SHARED MSHR waits for that fill and is retried.
It writes if the grant was E and sends its own RD_UNIQUE if it was S. When all
eight MSHRs are busy, missed loads wait in the load-wait pool and drain
misses are cancelled and retried.

Stores waiting on misses keep their store-buffer entries. A store-miss stream
is therefore limited to two lines in flight by the eight 16-byte entries. A
load-miss stream needs one load-wait entry per line when each load goes to
the next line, so all eight MSHRs can be busy. A unit-stride doubleword
stream needs eight entries per line and keeps four lines in flight.

The write-back buffer has four entries. Each holds the line address and data,
the kind (WR_BACK or WR_CLEAN) and the progress of its REQ, data beat and
WB_ACK. A drain to a line with an unacknowledged WR_CLEAN entry waits for its
WB_ACK. On that WB_ACK the line goes from M to E if it is still M. An entry is
freed by its WB_ACK.
Write-back data goes out after snoop data on DAT out.

Fills
=====

A fill waits in one of two fill buffers. For a line not already in the set,
the engine reads the set's tags and chooses a victim. A dirty victim is first
copied into a write-back entry by four row reads, and the line is invalidated
in the cycle in which that entry becomes visible to snoops, so a snoop always
finds the dirty data in one of the two places. The four rows are written after
the invalidation, and the tag write into both copies comes last, together with
the granted state. An S upgrade writes into the recorded way and needs no
victim.

Loads waiting on the MSHR are answered from the fill buffer with their
overlays. The MSHR stays matchable until the tag write is visible to C1, so a
load arriving during install either joins the MSHR or hits the new line. The
store entries waiting on the MSHR are released in the cycle of the tag write
and drain into the installed line.

When the line was granted E, COMP_ACK is held until every store entry bound to
the MSHR has been written. Without this hold the home node could pass the line
to another core before the stores are written, and two cores storing to one
line could take it from each other indefinitely. Nothing can stop those
drains, because the home node sends no snoop for the line before COMP_ACK and
the way stays reserved until the MSHR is freed. A grant of S or a fill error
is never held. The MSHR and its fill buffer are freed once COMP_ACK has been
sent and every waiting load has been answered.

Victim choice
-------------

Ways are excluded when they are reserved by an MSHR (a recorded S way, or a
way another fill is writing), when snoop data is still to be read from them,
or when their line has an unacknowledged write-back entry. Among the rest the
victim is:

1. an invalid way, searching upward from way (set mod 8) so that lines
   spread over the ways after reset,
2. otherwise the pseudo-LRU way among ways with R and W clear,
3. otherwise, in adl-sig, a way with R set and W clear.

If only ways remain that a capacity abort would free, ``adl_txc`` aborts with
``CauseCapacity`` and the choice is made again. If no way is allowed, the fill
waits.

Fill errors
-----------

A fill with its error bit set installs nothing. The loads waiting on it are
answered with error. A recorded S way is invalidated, because the home node no
longer lists this block for the line. The store entries waiting on the MSHR
are dropped and counted in ``STORE_DROPS``. If a dropped store was
transactional, the transaction aborts with ``CauseCapacity``. COMP_ACK is sent
and the fill buffer and the MSHR are freed.

Transactions
============

This section describes the planned design. In this release ``adl_txc``
answers ``CtrlBegin``, ``CtrlCommit`` and ``CtrlAbort`` with ``StatusError``,
and R, W and the signature stay clear.

``adl_txc`` holds IDLE, ACTIVE, COMMIT and ABORTED and the depth. The
outermost ``CtrlCommit`` waits until the store buffer holds no transactional
store, no transactional load or store is in a pipeline, and no MSHR has a
transactional waiter. Snoops and commit are ordered at S1. The first commit
cycle starts only in a cycle in which neither S1 nor S2 holds a conflict and
no abort is pending. From that cycle, S1 sees R, W and the signature as
clear, all abort sources are masked and victim choice waits. At the end of
the second cycle R, W and the signature clear on one edge. The response is
valid in the next cycle.

An abort takes one edge. All lines with W set becomes invalid, R, W and the
signature clear, the store buffer is emptied, waiting loads lose their
transactional mark, and all drains in D0 to D2 and pending clean-copy
requests are cancelled. A WR_CLEAN already sent cannot be recalled, which is why
its WB_ACK checks the line state. A fill for a load that lost its mark does
not set R.

R is set in C1 for a transactional hit and at install for a transactional
waiter. The C1 rule that treats a line being invalidated by S2 as invalid
keeps R from being set on a line whose invalidation the snoop did not see.

In adl-sig an R-only victim is inserted into the four 512-bit banks of the
signature, one H3 hash per bank, and a dirty one is written back with
WR_CLEAN. Each snoop probes the signature in S1. An insert in the cycle in
which the signature clears is dropped, because it belongs to the transaction
that is ending.

Power
=====

A load hit enables one tag macro and one data macro at most, and a snoop miss
enables no data macro. The R and W flops, their clear logic and the signature
run on a clock from ``adl_clock_gate``. Its enable is high in ACTIVE and
COMMIT, in the cycle of an abort, and for one cycle after each. Commit and
abort do not access a macro. ``adl_regs`` counts data-macro enables, tag-macro
enables and enabled cycles of the gated clock.

Errors and reset
================

A fill error is handled as in `Fill errors`_ and sets a sticky register bit. A
control operation that the core presents at a wrong time is answered with
``StatusError`` and is caught by an assertion.

``rst_ni`` goes through ``adl_reset_sync``. The synchronized reset resets
all units, so all control flops, credit counters and valid bits are reset,
including the row buffer and the line state. Ready outputs and
``link_ready_o`` come from flops that are first set at the edge after the
synchronized reset is released, which is edge 2 of the reset sequence in
`Interface <interface.rst>`__. No array is swept.

The fabric protocol, including the write-back races, is modelled in `Protocol
model <protocol_model.rst>`__.
