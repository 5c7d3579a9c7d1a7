Fabric protocol model
=====================

The coherence protocol between the L1, its peer L1 and the home node is checked with a Rumur
model, ``dv/model/adl_fabric.m``. It holds two L1s, one inclusive home node and two lines,
which is the smallest system in which requests for one line collide and requests for
different lines compete for the same credits and buffers. All reachable states of the model
are explored, so a result holds for any interleaving of the messages at the modelled sizes.

What is modelled
----------------

Each L1 keeps MESI state per line, one MSHR and one write-back entry. Its core side acts
at any time the state allows. A load to an invalid line issues RD_SHARED. A store to an
invalid or shared line issues RD_UNIQUE, and a shared line stays readable until the fill
overwrites it. A store to an E or M line makes it M. An S or E line can be evicted silently
and an M line is evicted with WR_BACK. An M line can also be copied with WR_CLEAN, and it
stays M until the WB_ACK, after which it becomes E. The clean copy stands in for the first
transactional store to a dirty line, which is what issues it in the design. A miss to a line
that has an unacknowledged write-back holds its request until that WB_ACK (design review
case DR7). A line with a write-back entry is never evicted. Snoops are answered with the
outcomes fixed for plain lines, including the answer from a write-back entry when the line
is absent.

The home node keeps a directory per line (one owner in E or M, or a set of sharers) and runs
one read transaction per line at a time. The transaction sends its snoops to the other
holders when it starts, waits for all snoop responses and flagged data beats, sends the fill
and ends on the requester's COMP_ACK. It can set the error bit on any fill. An errored fill
removes the requester from the directory, and COMP_ACK is still returned for it. WR_BACK and
WR_CLEAN are taken once the request and its data beat have both arrived, whatever the state
of the line. The data is written to L2 only while the writer is the owner, WR_BACK then
removes the writer from the directory, and WB_ACK is always returned.

Each fabric channel is a credited buffer. A sender needs a credit for each message, and the
receiver returns it when it takes the message out. The delay of the credit pulse is not
modelled, because holding a credit back is the same to the protocol as holding the message
in the buffer longer. The receiver takes the messages of a channel in any order. No channel
ever holds two messages for the same L1 and line (the model checks this on each send), so
this covers all delivery orders, and the protocol depends on no ordering within a channel
or between channels. A WR_* request and its data beat are sent together and taken together.
A SNP_RSP and its data beat are sent together, and the home node can take them in either
order. A fill is installed and its COMP_ACK sent in one step, so a fill waits for an RSP
credit.

Data is tracked as a freshness bit per copy rather than a value. A store marks every other
copy of its line as stale, whether it sits in the other L1, a write-back entry, a message in
flight or the L2. This is exact, whereas a 1-bit value would hide a lost write behind a
later write of the same value.

Sizes
-----

============================== ===== =========================================
Resource                       Model Design
============================== ===== =========================================
L1s                            2     one L1 and its peers
Lines                          2     any
MSHRs per L1                   1     8
Write-back entries per L1      1     4
REQ credits per L1             2     home node parameter
RSP out credits per L1         1     home node parameter
DAT out credits (write-back)   1     home node parameter
DAT out credits (snoop)        1     home node parameter
Fill buffers                   1     2
WB_ACK credits                 1     4 (one per write-back entry)
Snoop queue entries            1     4
============================== ===== =========================================

Both lines fit in each L1, so a fill never needs a victim. Idle fields (free channel slots,
idle MSHRs and write-back entries, the transaction record of an idle line and the data of
an invalid line) are undefined so that they do not multiply the states. The L1s and the
lines are scalarsets, and the run uses symmetry reduction.

Properties
----------

============================================ ==================================================
Property                                     Check
============================================ ==================================================
Single owner                                 At most one L1 holds a line in E or M, and no other
                                             L1 holds it in S meanwhile.
Loads return the last write                  Every valid copy holds the last write to its line
                                             (load hits), and every fill without the error bit
                                             carries it (load misses).
L2 holds the last write                      The L2 copy is fresh whenever no L1 holds the line
                                             in M and no write-back entry or snoop data beat for
                                             it exists.
Clean copy                                   At the WB_ACK of a WR_CLEAN, an M line equals the
                                             L2 copy.
Directory                                    Every E or M copy is listed as owner, and every S
                                             copy is listed, except the S copy of an L1 whose
                                             own RD_UNIQUE is in progress.
Unexpected messages                          A fill without a sent read, a WB_ACK without a
                                             write-back, a SNP_RSP, snoop data beat or COMP_ACK
                                             that no transaction waits for, a shared grant to
                                             RD_UNIQUE, a copy kept after SNP_INVAL, and a second
                                             message in an occupied slot are errors.
Deadlock                                     Rumur deadlock check, which fails on a state with
                                             no transition to another state.
Progress                                     Liveness: from every reachable state, a state with
                                             no open read, write-back, snoop data beat or home
                                             transaction can be reached.
Scenario coverage                            The races below must each be reached, or the run
                                             fails.
============================================ ==================================================

The races that must be reached are a read held behind a write-back, an upgrade fill, an
errored fill and an errored upgrade fill, a WR_CLEAN acknowledged with the line still M,
after a downgrade to S and after an invalidation, a snoop answered from a write-back entry,
a snoop to an M line with a clean copy outstanding, SNP_INVAL during an upgrade, a read
from an L1 that the directory still lists as owner, snoop data taken ahead of its SNP_RSP,
a late write-back dropped, a write-back taken ahead of the COMP_ACK of the fill that
granted the line, and a read in flight together with the COMP_ACK of the same L1 and line.

What is left out
----------------

Transactions are not in this model. R and W bits, requester-wins conflicts and aborts belong
to a separate model, and here the clean copy is issued for any M line at any time. The
adl-sig rules that evict a dirty read-set line with WR_CLEAN and answer a signature hit S
are left out with them. Cycle timing, the snoop response bound and the pipelines are not
modelled either, because they are the subject of the pipeline model and of the formal
proofs.

Cache capacity and victim choice are left out. The lines always fit, so the dependency of a
fill on a free write-back entry for a dirty victim is not checked. Case 3 below follows
this dependency by reasoning.

Each L1 has one MSHR and one write-back entry, to keep the run of ``make model`` under five
minutes. A second MSHR only adds a second read of the same L1, which competes for the same
credits. The two larger configurations in Results were run by hand and found no error.

The store buffer, secondary-miss merging and load-wait entries are internal to the L1 and
are reduced to one rule, by which a store to a line with an open read waits for the fill.
Reset and link bring-up are left out, and the credits start full. The fill error bit is the
only data error, and the L2 copy stays intact behind it.

Results
-------

``make model`` compiles and runs every model in ``dv/model``. It fails when a model reports
an error, a deadlock, a liveness violation or an unreached cover, and when a run does not
finish within 300 seconds.

================================= =========== ============= ======== ==========
Configuration                     States      Rules fired   Time (s) Result
================================= =========== ============= ======== ==========
``make model`` (sizes above)      1,364,176   7,040,573     51       no error
Two MSHRs per L1                  5,452,322   31,337,387    320      no error
Two MSHRs, two write-back entries 7,963,712   48,304,284    384      no error
================================= =========== ============= ======== ==========

Times are on eight threads. The last two rows were run by hand from copies of the model
with ``MissEntries`` set to 2, and for the last row also ``WriteBackEntries`` and
``AckDepth`` set to 2. They are not part of ``make model`` because they exceed five minutes.

To confirm that each check can fail, single faults were seeded into copies of the model
and each copy was run. Every one was caught.

======================================================= ==================================
Seeded fault                                            Caught by
======================================================= ==================================
Read not held behind a write-back (DR7 removed)         L2 holds the last write
Store allowed during a clean copy                       clean copy assertion
Store allowed during a clean copy, and the WB_ACK       L2 holds the last write
leaves a written line M
Errored upgrade keeps its S copy                        directory, and single owner when
                                                        the directory checks are removed
WB_ACK of WR_CLEAN makes an S line E                    clean copy assertion
Absent line with a write-back entry answered without    L2 holds the last write
data
Late write-back written to L2                           clean copy assertion
Home node ends the transaction without COMP_ACK         directory
Directory updated at COMP_ACK instead of at the fill    L2 holds the last write
RD_SHARED granted E while another L1 holds S            single owner
WR_CLEAN never acknowledged                             deadlock and unreached covers, and
                                                        liveness with both turned off
Snoop waits for the fill of an open read to its line    deadlock
======================================================= ==================================

Rules the model fixed
---------------------

The following rules were open before the model, and each is needed for it to pass. The
interface specification should state them.

#. Messages in one channel and in different channels can arrive in any order. No channel
   carries two messages for the same L1 and line at once.
#. An L1 can send a new read for a line before the home node has received the COMP_ACK for
   its previous fill of that line (for example after an errored fill, or after a silent
   eviction of the line just filled). The home node holds the read until that COMP_ACK ends
   the open transaction. The first version of the model flagged this read as an error, and
   the model was wrong.
#. The home node updates the directory when it sends the fill, not when the COMP_ACK
   arrives. A WR_BACK or WR_CLEAN from the requester can overtake its COMP_ACK, and it is
   dropped as a late write-back if the requester is not yet listed as owner.
#. A read from an L1 that the directory still lists means that the L1 dropped the line
   silently or is upgrading from S. The home node removes it from the directory and snoops
   only the other holders.
#. The home node can take a SNP_RSP and its data beat in either order. The snoop is complete
   once both have arrived, and the data is always written to L2.
#. The WB_ACK of a WR_CLEAN makes the line E only if it is still M. A line downgraded or
   invalidated by a snoop meanwhile keeps its S or I state.
#. A store to a line with an unacknowledged WR_CLEAN waits for its WB_ACK (case 1 below).
   Leaving a written line M at the WB_ACK is not enough on its own.
#. An errored fill for an upgrade from S invalidates the S copy (case 2 below).

Counterexamples
---------------

Case 1. Store during a clean copy
  *Stimulus.* The L1 holds line X in M with value A. A transactional store to X makes the
  clean copy, and WR_CLEAN with data A is sent. The transaction aborts before the WB_ACK,
  which cancels the waiting drain but not the WR_CLEAN already sent. A plain store of B to X
  then drains into the M line. The home node writes A to L2 and returns WB_ACK.

  *Expected.* The line keeps B, and a later load of X by the peer L1 returns B.

  *Observed.* The WB_ACK turns the line E while it holds B and the L2 holds A. X is evicted
  silently, or the peer reads it through a snoop answered without data, and B is lost.

  A second form of the rule lets the store go ahead and leaves the line M at the WB_ACK
  when it was written after the copy. It fails on a different order. After the store of B,
  the peer's RD_UNIQUE snoops X, and the L1 answers I with data B. The home node takes the
  data beat first (L2 holds B), then the WR_CLEAN while the L1 is still listed as owner
  (L2 holds A), and then the SNP_RSP. The peer's fill carries A.

  *Recommended rule.* A store to a line with an unacknowledged WR_CLEAN waits for the
  WB_ACK, as the transactional store already does. The WR_CLEAN data then always equals the
  line, and the order in which the home node takes the messages does not matter. The model
  uses this rule. The second form also passes when the home node takes each SNP_RSP before
  its data beat (2,241,081 states, run by hand), but that moves the burden to the home node.

  *Directed test.* Line X in M, BEGIN, transactional store to X, home node holds the
  WB_ACK, ABORT, plain store of B to X. In one run the WB_ACK is released and X is then
  evicted by eight conflicting fills into its set before a load of X. In a second run the
  peer issues RD_UNIQUE for X and the home node BFM takes the snoop data beat, then the
  WR_CLEAN, then the SNP_RSP. The load and the peer's fill must return B. The test needs
  transactions and waits for that release.

Case 2. Errored fill for an upgrade
  *Stimulus.* The L1 holds line X in E. The peer reads X, and SNP_SHARED leaves the L1 in
  S. A store to X issues RD_UNIQUE. The home node answers with an errored fill, removes the
  L1 from the directory and receives COMP_ACK. The peer then issues RD_UNIQUE for X, gets E
  without a snoop to the L1, and stores C.

  *Expected.* The L1 no longer holds X, and its next load of X misses and returns C.

  *Observed.* An errored fill installs nothing, so the L1 keeps its S copy. The peer holds
  E while the L1 holds S, and the L1 load hits and returns the old value.

  *Recommended rule.* An errored fill for an MSHR that recorded an S way invalidates that
  way. The waiting store is dropped and counted as for any errored fill. The interface
  specification states this rule.

  *Directed test.* The sequence above with a one-time fill error on the RD_UNIQUE. The home
  node BFM, whose directory no longer lists the L1, sends it no snoop for the peer's
  RD_UNIQUE. The L1 load of X must then miss and return C.

Case 3. Write-back waiting for a REQ credit (found by reasoning, not by the model)
  *Stimulus.* With capacity in play, a fill can wait for a write-back entry for its dirty
  victim, and the entries wait for REQ credits to send their WR_BACK. If the home node
  leaves reads for busy lines in its credited REQ buffer, every REQ credit of the L1 can be
  held by reads parked behind lines whose transactions wait for the peer's COMP_ACK, while
  the peer is stuck the same way behind this L1's COMP_ACK.

  *Expected.* Every fill is installed and every transaction ends.

  *Observed.* Neither L1 can send a WR_BACK, so no fill is installed and no COMP_ACK is sent.

  *Recommended rule.* The home node takes every REQ out of its credited buffer without
  waiting for its line, queueing reads for busy lines internally. A separate credit pool
  for WR_BACK and WR_CLEAN, as on DAT out, is an equivalent fix.

  *Directed test.* Home node BFM with two REQ credits. Two reads of the L1 are parked
  behind lines held by the peer BFM, which withholds its COMP_ACKs until the L1 sends a
  COMP_ACK for a third line. The fill of that line needs a dirty victim while all four
  write-back entries are full and unsent. The test must end with every request completed.
