Protocol models
===============

Three Rumur models check the coherence protocol and the transactional rules of the block.
The fabric model covers the messages between two L1s and the home node, the transaction
model adds read and write sets, requester-wins conflicts, commit and abort to the same
system, and the pipeline model follows one L1 cycle by cycle through its load, drain and
snoop pipelines and its commit and abort sequencing. All reachable states of a model are
explored, so a result holds for every interleaving at the modelled sizes.

``make model`` runs the configurations listed in ``dv/model/models.list``. Each line names
a configuration, the model files that make it up, the constants that it overrides, its time
limit in seconds and the expected result. Rumur has no include, so the recipe concatenates
the files in the order given and then sets the constants. The expected result is either a
pass or an error message. A configuration that must fail either keeps the specification as
written where a counterexample has shown it to be wrong, and its partner with the decision
adopted must pass, or breaks the model on purpose to show that a property can fail. The
runs use ``--deadlock-detection stuttering`` and Rumur's default symmetry reduction
(heuristic), and the generated C is compiled with ``-O2 -mcx16``. A run fails when it
reports an error, a deadlock, a liveness violation or an unreached cover, when the expected
error does not appear, when it runs out of memory, or when it does not finish within its
time limit. A run stopped at its limit is reported with the number of states it had
reached.

================= ============= ====================================================
Variable          Default       Use
================= ============= ====================================================
``MODEL_TIMEOUT`` 300           Longest time limit that is run. A configuration with
                                a longer limit is reported as not run.
``MODEL_CONFIGS`` every line    Names of the configurations to run
``MODEL_THREADS`` one per CPU   Threads of each run
``MODEL_MEMORY``  4000000       Address space of each run, in KiB
``MODEL_BUILD``   build/model   Folder for the generated models and logs
================= ============= ====================================================

With the defaults every configuration except ``tx-full`` is run, each within 300 seconds.
``pipe-queue-tx`` took between 231 s and 275 s of its 300 s in the runs measured, so it
is the first to cut down further if the model grows.
``tx-full`` is run on its own with ``make model MODEL_TIMEOUT=3600 MODEL_CONFIGS=tx-full``.

The fabric and transaction models share their message types, credit counts, home node and
ownership invariants. Each is put together from five files of ``dv/model`` in this order:
its constants, the shared types, its state records, the shared core and its rules. The
state records stay with each model because their fields differ, and Rumur needs every type
and variable declared before its first use.

================================================ ================================================
File                                             Contents
================================================ ================================================
``adl_fabric_const.m``, ``adl_tx_const.m``       Constants and the data value type of the model
``adl_fabric_types.m``                           Scalarsets, MESI, request and snoop codes,
                                                 channel slots and the write-back entry (shared)
``adl_fabric_state.m``, ``adl_tx_state.m``       Line, port and home node records and the state
                                                 variables
``adl_fabric_core.m``                            Credit counts, reset, MSHR and write-back entry
                                                 allocation, fill and WB_ACK checks, the home
                                                 node read, snoop response, write-back and grant
                                                 steps, the held-read rule, and the single-owner
                                                 and directory invariants (shared)
``adl_fabric.m``, ``adl_tx.m``                   Start state, rules and the properties of the
                                                 model
``adl_pipe_types.m``                             Data value, MESI, request, snoop, transaction
                                                 and core request codes and the MSHR record
                                                 (shared)
``adl_pipe_state.m``, ``adl_pipe_queue_state.m`` Constants, scalarsets, line and stage records,
                                                 the state variable and the hooks that the shared
                                                 parts call
``adl_pipe_common.m``                            Stage helpers, the snoop, drain, load, fill,
                                                 commit and abort steps of the cycle rule, and
                                                 reset (shared)
``adl_pipe.m``, ``adl_pipe_queue.m``             The cycle rule and the invariants of the model
                                                 with the in-order drain and of the model with
                                                 the drain queue
``adl_pipe_home.m``                              Home node rules and the write-back, transaction
                                                 and directory invariants (shared)
================================================ ================================================

============================== ============ ================================================= ==============================
Configuration                  Model        Cut down or changed                               Expected
============================== ============ ================================================= ==============================
fabric                         fabric       nothing beyond the sizes of the model             pass
tx                             transaction  one transaction at a time, no silent evictions    pass
tx-progress                    transaction  one line                                          pass
tx-progress-broken             transaction  as ``tx-progress``, and a late write-back is      fails with a liveness violation
                                            dropped without WB_ACK (a seeded fault)
tx-as-specified                transaction  as ``tx``, no liveness check, and an errored      fails (case 4)
                                            upgrade that drops an R line does not abort
tx-full                        transaction  nothing beyond the sizes of the model             pass
pipe                           pipeline     no load replay, no SNP_SHARED                     pass
pipe-as-specified              pipeline     as ``pipe``, and an abort that drops an unsent    fails with a deadlock (case 5)
                                            clean copy does not release the held read
pipe-queue                     drain queue  no transactions                                   pass
pipe-queue-tx                  drain queue  no victims, no SNP_SHARED, urgent after one lost     pass
                                            cycle
pipe-queue-room                drain queue  as ``pipe-queue``, and one queue entry            pass
pipe-queue-row-order-broken    drain queue  as ``pipe-queue``, and a younger entry of a row   fails (lost store)
                                            reads before the older has written (seeded)
pipe-queue-snoop-match-broken  drain queue  as ``pipe-queue``, and a plain match in S1 does   fails (L2 old)
                                            not make the snoop take data (seeded)
pipe-queue-d1-broken           drain queue  as ``pipe-queue``, and D1 ignores the S2 and      fails (write to a line not
                                            victim events of its cycle (seeded)               held in E or M)
pipe-queue-victim-match-broken drain queue  as ``pipe-queue``, and a queued drain makes the   fails (snoop data of another
                                            snoop take data also in the invalidation cycle    line, case 6)
                                            of its way's victim (seeded)
============================== ============ ================================================= ==============================

Fabric model
------------

The fabric model holds two L1s, one inclusive home node and two lines, which is the
smallest system in which requests for one line collide and requests for different lines
compete for the same credits and buffers.

What is modelled
~~~~~~~~~~~~~~~~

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
in the buffer longer. The receiver takes the messages of a channel in any order, and the
model checks on each send that the slot for its L1 and line is free. A WR_* request and its
data beat are sent together and taken together. A SNP_RSP and its data beat are sent
together and can be taken in either order. A fill is installed and its COMP_ACK sent in one
step, so a fill waits for an RSP credit.

Data is tracked as a freshness bit per copy rather than a value. A store marks every other
copy of its line as stale, whether it sits in the other L1, a write-back entry, a message in
flight or the L2. This is exact, whereas a 1-bit value would hide a lost write behind a
later write of the same value.

Sizes
~~~~~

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
~~~~~~~~~~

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
~~~~~~~~~~~~~~~~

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

Transaction model
-----------------

The transaction model adds the transactional rules of the interface chapter to the fabric
protocol: R and W bits per line, BEGIN, transactional loads and stores, COMMIT, aborts and
requester-wins conflicts. It holds the same two L1s, two lines and home node, and every L1
can run transactions, so two transactions can conflict with each other as well as with
plain accesses. Commit and abort are single steps here, because the cycles between them
belong to the pipeline model.

What is modelled
~~~~~~~~~~~~~~~~

An idle L1 loads, stores and evicts clean lines as in the fabric model. BEGIN makes it
active, and from then on every load and store is transactional. A transactional load hit
sets R. A transactional load miss issues RD_SHARED, or joins an open read of its line, and
sets R when the fill is installed. A transactional store is written at once into an E line
(M with W set). Otherwise it waits in the store buffer, where it issues RD_UNIQUE for an I
or S line, and for an M line with W clear it first sends WR_CLEAN. The line stays M until
the WB_ACK turns it E, and only then is the store written and W set. A store waiting on an
E grant is written before COMP_ACK. Plain stores wait for a WR_CLEAN as in the fabric
model (decision 7). A line with R or W set is never evicted.

COMMIT waits until no transactional store waits and no read has a transactional load
waiting. It then makes every W line the committed value in one step and clears R and W.
An abort can happen at any time, which stands for the explicit, capacity, interrupt and
nesting causes. It invalidates every W line, clears R and W, drops the waiting stores and
removes the transactional mark of waiting loads. A sent WR_CLEAN is not recalled.

Snoops follow the table of the interface chapter for read and write sets. A W line is
answered I without data whichever the snoop, an R line hit by SNP_INVAL is answered I with
data when it is M, and both abort the local transaction. SNP_SHARED on an R-only line is
answered as outside transactions. A fill with its error bit set that drops a waiting
transactional store aborts the transaction (capacity).

Data is tracked as in the fabric model, with a third value for a store of the open
transaction. A committed or plain store makes every other copy of the line stale. A ghost
mark per line records what the open transaction read, and it turns to overwritten when a
new value of the line becomes visible elsewhere before the commit.

Properties
~~~~~~~~~~

============================================ ==================================================
Property                                     Check
============================================ ==================================================
Serializable commits                         At COMMIT, no line that the transaction read has
                                             been overwritten since it was read, and every line
                                             it wrote still has W set.
Pre-transaction value in L2                  The L2 copy of every W line holds the last
                                             committed value, checked in every state and for
                                             every written line at the abort.
Aborted stores vanish                        A speculative value is never in L2, a write-back
                                             entry, a fill or a snoop data beat, and W lines
                                             are invalid after the abort.
Loads return the last write                  Every valid line without W holds the last
                                             committed write, a W line holds its own
                                             transaction's store, and transactional loads and
                                             fills return the last committed write.
Clean copy before speculation                A transactional store is written only into an E
                                             line or a line already W, and a W line is M with no
                                             write-back entry.
Single owner, directory, messages            As in the fabric model.
Deadlock and progress                        Rumur deadlock check, and the liveness property of
                                             the fabric model.
============================================ ==================================================

Serializability is checked against a golden memory in commit order. The ghost value Fresh
is the last committed write of a line, and a plain store or a commit makes the new value
Fresh and every older copy Stale in one step. Every transactional load must return Fresh,
and its ghost mark turns to overwritten when another L1 makes a new value of the line
visible before the commit. A commit that finds such a mark fails, so every committed
transaction read the values current at its commit and its writes appear together there.
The committed transactions and plain stores can then be put in one order, that of their
commit steps. A transaction that later aborts is checked only in that each of its loads
returns the last committed write at the time of the load.

The deadlock check fails on a state from which no transition leads to another state. It
does not see a cycle that the model can repeat forever, which is what the progress
property is for. Progress asks that from every reachable state some path leads to a state
with no open read, write-back or home transaction. It assumes no fairness, so a cycle with
an exit is accepted, for example two transactions that keep aborting each other under
requester-wins. No property requires a transaction to commit, because the transactional
memory is best effort.

The covers that must be reached are a commit of reads and writes and a commit of two
written lines (with two lines), a clean copy acknowledged for a waiting store, after its
transaction ended and after an invalidation, a plain store waiting for the clean copy of
an ended transaction, a snoop to an M line with a clean copy outstanding, SNP_SHARED and
SNP_INVAL on a W line, SNP_INVAL on a dirty R line, SNP_SHARED on an R line, a snoop for a
transactional access that conflicts with the other L1's transaction (when both L1s can run
transactions), an upgrade of a read-set line, a transactional load joining RD_UNIQUE, an
errored fill dropping a transactional store, an errored upgrade dropping a read-set line,
a late clean copy dropped by the home node and a read held behind a write-back.

What is left out
~~~~~~~~~~~~~~~~

The home node, the directory, the credits and the channels are those of the fabric model,
with one REQ credit per L1 and three simplifications that the fabric model covers on its
own: the snoop data beat travels with its SNP_RSP, the home node takes COMP_ACK together
with the install of the fill, and dirty lines are not evicted (no WR_BACK). Fill errors are
given only to RD_UNIQUE, where they drop stores and S copies.

Nesting depth, the ABORTED state and the abort report are left out, because they change
no line state. An abort goes straight back to idle. The adl-sig build (signature, WR_CLEAN
of read-set victims, S answers to signature hits) is not modelled. Capacity aborts are
covered by the abort that can happen at any time, and victims by the silent eviction of
lines with R and W clear.

Two constants cut the model down for ``make model``. ``SilentEviction`` allows clean
lines to be evicted, and ``ConcurrentTransactions`` lets both L1s run transactions at
once. A third, ``CheckProgress``, turns the liveness property on. The ``tx`` configuration
runs two lines with one transaction at a time and no silent evictions, ``tx-progress``
runs everything on a single line, and both check liveness. ``tx-full`` runs two lines with
everything on and is the only transaction run that covers two transactions conflicting on
two lines. It takes about 20 minutes, so it has its own time limit and is left out of the
default run. ``tx-as-specified`` is ``tx`` with ``ErrorDropAborts`` off, which is the
specification before decision 9, and without the liveness property.
``tx-progress-broken`` turns ``AckLateWriteBack`` off, so that a WR_CLEAN that arrives
after its L1 lost the line is never acknowledged. Nothing else stops, so the deadlock check
passes and only the liveness property fails.

Pipeline model
--------------

The pipeline model (``dv/model/adl_pipe.m``) follows one L1 cycle by cycle: the state
flops (MESI, R and W) of two lines, the load pipeline, the store buffer and drain
pipeline, the snoop pipeline, the clean-copy path of ``adl_miss``, fills, and the commit
and abort sequencing of ``adl_txc``. One rule is one clock cycle. It takes the core
request and the arriving snoop of that cycle as parameters and computes every stage from
the state before the edge, so two events in one cycle meet exactly as the stage tables of
the microarchitecture chapter say. The home node and the peers are rules between the
edges: a fill arrives, a WR_CLEAN is sent, a WB_ACK arrives, or a peer writes a line that
the directory no longer lists for this L1.

What is modelled
~~~~~~~~~~~~~~~~

================ ==========================================================================
Stage            Model
================ ==========================================================================
C0               Accepted load. Held when a fill writes the tags in this cycle, or when C1
                 replays.
C1               Compare with the MESI flops. A line that S2 invalidates in this cycle
                 counts as invalid. A hit that loses its data way replays C1 (a cycle
                 parameter). A transactional hit sets R at the end of the cycle in which it
                 reads its data. A miss allocates or joins the read of its line, held behind
                 a write-back entry of the line, including one taken by D1 in the same cycle.
D0               Oldest eligible store-buffer entry. Held when the snoop lookup or a fill tag
                 write takes tag copy 1.
D1               Compare. A line with a write-back entry or an unsent clean copy cancels the
                 drain. A transactional drain to an M line with W clear asks for a clean copy
                 and is cancelled. An E or M hit goes to D2. A miss or S hit issues or joins
                 RD_UNIQUE, and the entry waits for its fill, unless the read has its fill
                 already and turns the drain away.
D2               Checks the flops again and writes: the line becomes M, and W is set for a
                 transactional store. Cancelled when the line is no longer E or M or S2
                 changes it in this cycle. A write that loses its data way waits in D2 (a
                 cycle parameter) and is checked again.
S0               Arriving snoop, reads tag copy 1 ahead of every other client.
S1               Compare with MESI, R and W, matched against a transactional load in C1
                 and a drain whose write is granted in this cycle. From the first commit
                 cycle R and W are seen as clear. The outcome is registered.
S2               The line is lowered to S or I at the end of the cycle (I clears R and W),
                 and a conflict raises the abort.
S3               SNP_RSP, and the data read from the line or the write-back entry that S1
                 chose.
Commit           The outermost COMMIT waits until no transactional store, load or read is
                 in flight. The first commit cycle starts only after a cycle without a
                 conflict in S1 or S2 and without an abort. Two cycles, and R and W clear
                 on the edge that ends the second.
Abort            One edge: W lines invalid, R and W clear, the store buffer empty, D0 to D2
                 cancelled with the row write of D2, unsent clean copies dropped, loads lose
                 their transactional mark. Raised by CtrlAbort and by a conflict in S2.
================ ==========================================================================

The store buffer has one entry, so one drain is in flight at a time. A fill is installed in
one cycle without a snoop lookup, and its COMP_ACK waits for the stores bound to an E
grant. A clean copy is copied from the line in the D1 cycle that asks for it, is sent at
some later time, and its WB_ACK turns the line from M to E if it is still M. The WB_ACK
waits while a snoop that chose the entry as its data source is still in S2 or S3. The
home node sends at most one snoop per line at a time, SNP_INVAL only to a listed holder,
SNP_SHARED only to the owner, and none between a fill and its COMP_ACK.

Properties
~~~~~~~~~~

============================================ ==================================================
Property                                     Check
============================================ ==================================================
Ownership                                    The home node lists every E or M line as owned.
                                             A drain that writes a line a snoop is taking shows
                                             as a lost or old value in the data checks.
Data                                         Snoop data carries the last committed write, a
                                             snoop answered without data finds the last write
                                             in L2, every valid line holds the last committed
                                             write or its own transaction's store, and a clean
                                             copy and its WB_ACK carry the line's value.
Order                                        Snoops are ordered against the commit at S1: a
                                             snoop that answered for a W line without data
                                             means the transaction never commits (DR2), and a
                                             snoop that took a W line as committed means it
                                             never aborts. Stores of one line are written in
                                             age order (which one entry makes trivial).
No drain after the abort edge                A transactional drain writes only while its
                                             transaction is active (DR3), and R and W exist
                                             only in a transaction.
Serializable commits                         No line read by the transaction is taken by an
                                             SNP_INVAL that S1 decided before the commit, or
                                             written by a peer, before the commit ends.
Deadlock                                     Rumur deadlock check.
============================================ ==================================================

Progress is left to the deadlock check, because Rumur's liveness pass takes far longer
than the exploration of this model. A request that can never complete ends in a deadlock
state once the core waits on ``CtrlBegin`` or ``CtrlCommit``: BEGIN waits for the store
buffer, COMMIT for every transactional load and store, and a later transactional load of
a stuck read joins it. Case 5 was found this way.

The covers that must be reached include a drain in D2 with a snoop of its line in S1, a
drain in D2 cancelled by S2, a transactional load killed in C1, a replaying load met by a
snoop in S1, conflicts found by the load and drain matches of S1, a snoop that sees a W
line as committed, a commit held by a conflict in S1, a commit that starts with a snoop in
S1, commits of reads and writes and of two written lines, an abort with a transactional
drain in D1, and an abort that drops a clean copy with a read held behind it.

What is left out
~~~~~~~~~~~~~~~~

To keep the run under five minutes the model is cut down as follows.

* One store-buffer entry, so store merging, two drains in flight and the age order of two
  entries are not exercised, although the model is written for more entries.
* No C2 and C3 stages. R is set at the end of C1, so the match of S1 against a load in C2
  finds nothing that the R bit does not show, and it is not modelled.
* No plain loads and no ABORTED state. Loads are issued only in a transaction, and an abort
  by a conflict returns to idle at once.
* Data-macro arbitration is reduced to the two refusals above, without the urgency rules.
  The snoop credit throttling of DR12 and the RSP out credits are left out, so S3 never
  holds.
* Fill errors, victims, WR_BACK and the adl-sig build are left out. The fill tag read
  before the tag write is merged into the write.
* The rows of a clean copy are read in the cycle that asks for it, and the rows of snoop
  data at S2, because no write can reach the line in between.
* Nesting is not modelled.

Two constants cut the model down further for ``make model``: ``LoadReplay`` allows a load
in C1 to lose its data way, and ``SharedSnoops`` lets the home node send SNP_SHARED. The
``pipe`` configuration runs with both off, so only SNP_INVAL arrives and only the drain
write can be refused. The configuration with both on was run by hand (Results).
``pipe-as-specified`` is ``pipe`` with ``AbortReleasesHeldRead`` off, which is the
specification before decision 10.

Drain queue
~~~~~~~~~~~

The drain-queue model (``dv/model/adl_pipe_queue.m``) is the pipeline model with the drain
of the architecture's revised design in place of D2: D0 picks an entry and reads tag copy
1, D1 compares, and an E or M hit (for a transactional store, E, or M with W set) enters
the drain queue with its way and row. The load, snoop, fill, clean-copy and transaction
parts are those of the pipeline model. The block holds one line of two rows in a set of two
ways, and each row has two byte groups. The store buffer and the queue have two entries,
so both entries can sit in the queue, for one row or for two.

================ ==========================================================================
Part             Model
================ ==========================================================================
Store            A store writes one or both byte groups of a row. It merges into the
                 entry of its row that D0 has not yet picked, or takes a free entry. An
                 entry that D0 has picked never takes a merge again, also while it waits
                 in D0 and after its queue entry is cancelled.
D0               The oldest entry that is not waiting on an MSHR and not in D0, D1 or the
                 queue, picked whenever D0 is free. It reads tag copy 1 and moves to D1
                 only while the free queue slots at the start of the cycle exceed the
                 entries in D1. Held as well when the snoop lookup or a fill takes tag
                 copy 1.
D1               Compare, with the S2 outcome and the victim invalidation of the same
                 cycle applied. An E or M hit enters the queue, and the other outcomes
                 are those of the pipeline model.
Queue issue      Per cycle up to two row reads and two row writes, in age order, each on
                 a way that no snoop data read, fill or victim holds and that no older
                 drain takes in that cycle. A read is needed unless the mask is full. A
                 read of the row held in the row buffer needs no way. A younger entry of
                 a row reads and writes only after every older entry of the row has
                 written. No write issues in the cycle of an abort or of an S2 event on
                 its way, nor while a load of its row that searched the store buffer
                 before the entry's store waits in C1.
Load priority    The candidates are chosen from flops, and the load's hit way then masks
                 them, unless the drain is urgent and the load has replayed fewer than
                 two times. A load that has replayed twice masks every drain on its way.
                 A drain that has lost its way for ``UrgentAfter`` cycles while queued is
                 urgent.
Write            Line M, W for a transactional store, the entry freed. The read row
                 keeps the bytes of the row as they were at the read.
Cancellation     An S2 event on the entry's way, a victim invalidation of the way, a fill
                 into the way and the abort edge return the entry to the store buffer
                 with its own bytes only.
Row buffer       The last row read (way and row). A write of the row keeps it valid, and
                 a fill or victim of its way clears it.
S1               Matches D1 and every queued entry of its line. A transactional match is a
                 conflict. A plain match on a valid line makes the snoop take data.
                 Queued entries do not match while the victim engine holds the line's
                 way, because no queued write issues on a held way and the invalidation
                 cancels them.
Snoop data       Read from the way in S2 and S3, one row a cycle, and the read holds the
                 way in both cycles. The rows are therefore those that the way holds at
                 the end of the S1 cycle, and a fill into a way that a snoop still reads
                 fails an assertion.
Victim           A cycle parameter for the invalidation cycle of the fill and victim
                 engine, which evicts the line of a way for a line of another address if
                 the line has no R, W, MSHR or write-back entry. The way must not have a
                 snoop data read that S1 decided two cycles before (the busy ways that
                 the judgement sees), and an M line is not evicted while the snoop of it
                 that was in S1 at the judgement is in S2. A snoop of the line may be in
                 S1. The way of an E or S line takes the new line's first row in this
                 cycle, unless a snoop data read holds the way. An M line is copied into
                 a write-back entry and sent with WR_BACK.
================ ==========================================================================

Data is tracked per byte group. A store's own bytes are the latest store of the core to
them, or superseded by a younger store. Bytes copied from a row by a queue read stay
current until a write of the row changes them. The line keeps the freshness of the
pipeline model per byte group. A load searches the store buffer in its first C1 cycle and
keeps the result, and each of the other byte groups must not have been written by a
younger store by the time the load reads its row.

============================================ ==================================================
Property                                     Check
============================================ ==================================================
Ownership                                    A queued write finds its line E or M in its way,
                                             and the home node lists every E or M line. A W
                                             line is M.
Data                                         A write applies its own bytes only when they are
                                             the latest store or a younger store of them is
                                             still in the buffer, and writes back copied
                                             bytes only while they are current. A load
                                             returns the last write or its own transaction's
                                             write, and never a store accepted after its
                                             search. Snoop data read from a way holds only
                                             rows of the snooped line. The other snoop data
                                             and L2 checks are those of the pipeline model.
Order                                        Two entries of one row are written in age order.
Transactions                                 A transactional drain writes only while its
                                             transaction is active. The commit waits for an
                                             empty store buffer, so a queued transactional
                                             write after the commit would fail the same
                                             check.
Queue room                                   A D1 hit finds a free queue slot at the start
                                             of its cycle.
Replay bound                                 A load that has replayed twice never loses its
                                             way to a drain.
Drain progress                               An urgent drain loses its way to loads at most
                                             as many times as the queue has entries (twice,
                                             or once in ``pipe-queue-room``) between two
                                             cycles in which a snoop data read, fill or
                                             victim takes the way.
Deadlock                                     Rumur deadlock check.
============================================ ==================================================

The covers include a load that loses its way to an urgent drain twice, a load that has
replayed twice going ahead of a queued drain, a row taken from the row buffer with another
entry of its row queued, a plain queued write in the S1 cycle of its line, a queued write
with a younger entry of its row queued, a queued drain cancelled by S2, a victim of a way
with a queued drain, a snoop in S1 of an E victim with a queued drain and of an M victim,
a victim row write refused for a snoop data read, a D1 compare that applies an event of
its cycle, a plain match that makes a snoop of an E line take data, a D0 tag read held for
queue room (with one queue entry), and, with transactions, the conflicts of S1 by load and drain match, a commit of
written lines and an abort with a full queue.

The queue model leaves out the following, in addition to what the pipeline model leaves
out.

* One line and one set. Two lines in one set always sit in different ways, so they never
  meet on a data way, and the second row of one line gives the collisions instead. The
  second line, a second set and other lines in the way are left to the victim parameter.
* Two store-buffer entries instead of eight, and two queue entries instead of four. With
  two of each the room test of D0 never holds an entry, because the two entries cannot
  fill the queue and also sit in D0 or D1. ``pipe-queue-room`` therefore sets
  ``QueueEntries`` to 1, where D0 waits for room and the queue can be full, and checks
  that a D1 hit always finds a free slot. Three covers need two queued entries (a load
  that replayed twice going ahead of a queued drain, a row taken from the row buffer with
  another entry of its row queued, a queued write with a younger entry of its row
  queued), so they are not required with one queue entry and are required in the other
  configurations.
* A fill into a way with a queued entry is modelled, but it cannot happen while the
  other cancellations hold, because the way is freed only by an S2 or victim
  invalidation, which cancels the entry first.
* Four rows per line are reduced to two, and the victim copy of a dirty line takes one
  cycle in which the engine holds the way. A victim copy that spans cycles is not
  modelled.
* The judging cycle of an E or M victim is merged into its invalidation cycle, so drains
  and loads can still take the way in the cycle before the invalidation. Of the new
  line's rows only the first is modelled, in the invalidation cycle, and only as a mark on
  snoop data that reads it. The rows are a scalarset, so the mark does not say which row
  it is. The later row writes reach only a way whose line is already invalid and whose
  snoop data reads are done.
* The pressure rule (six or more entries waiting for their lookup) and the tag copy 1
  waiting rule of DR12 are left out, and the rest count of a cancelled entry is not
  modelled.
* A load served from the row buffer still takes its way.

``UrgentAfter`` is 4 (decision 12), except in ``pipe-queue-tx``, which sets it to 1 to
finish within five minutes and leaves the number itself to ``pipe-queue``. ``Transactions`` lets the core start
transactions, ``Victims`` allows victim invalidations and ``SharedSnoops`` lets the home
node send SNP_SHARED. ``pipe-queue`` runs without transactions and ``pipe-queue-tx`` without
victims and SNP_SHARED, because together they do not finish within five minutes. The
four broken configurations each turn one rule of the queue off: ``RowAgeOrder`` (the
younger entry of a row reads only after the older has written), ``PlainSnoopMatch``,
``D1SeesEvents`` and ``VictimMasksMatch`` (queued entries do not match in S1 in the
invalidation cycle of their way). They are deliberate test bugs that show the model catches the fault,
and they are not results for the design.

Results
-------

``make model MODEL_THREADS=2`` gave the results below, and ``tx-full`` was run on its own
with ``MODEL_TIMEOUT=3600``. The rows of the pipeline model come from later runs of
``make model MODEL_THREADS=2`` with ``MODEL_CONFIGS`` naming its configurations, and the
rows of the drain-queue model from one such run of all of its configurations. Times are
the wall-clock seconds of the model run alone, without translation and compilation, on a
machine shared with other jobs (load average between about 7 and 24 on eight cores, so a
run got between one and two cores). Every state is stored in full, so no state can be
missed and the results carry no omission probability. A configuration that fails stops at its first error, so
its state count depends on the order in which the threads reach the error. The last
column names what a run cuts beyond the sizes and omissions of its model, which are given
in the section of each model.

.. list-table::
   :header-rows: 1
   :widths: 14 10 6 14 28 28

   * - Configuration
     - States
     - Time (s)
     - Result
     - Checks
     - Leaves out
   * - fabric
     - 1,364,176
     - 121
     - no error
     - Deadlock and progress. No transactions, so serializability does not apply, and coherence is checked instead (single owner, loads return the last write, directory).
     - Transactions, cycle timing, capacity and victims, and a second MSHR and write-back entry per L1.
   * - tx
     - 589,886
     - 64
     - no error
     - Deadlock, progress and serializable commits on two lines.
     - Two transactions at once, so conflicts between transactions, and silent evictions.
   * - tx-progress
     - 10,596
     - 0
     - no error
     - Deadlock, progress and serializable commits, with both L1s in transactions and silent evictions.
     - The second line, so commits of two lines and lines competing for credits and buffers.
   * - tx-progress-broken
     - 13,323
     - 2
     - liveness violation, as expected
     - That the progress property fails on a write-back that is never acknowledged, which the deadlock check does not see.
     - It is not a result for the design.
   * - tx-as-specified
     - 95,207
     - 5
     - fails as expected (case 4)
     - That the serializability check fails on the specification before decision 9.
     - Progress. It is not a result for the design.
   * - tx-full
     - 5,891,625
     - 944
     - no error
     - Deadlock, progress and serializable commits on two lines, with both L1s in transactions and silent evictions.
     - Nothing beyond the transaction model, which leaves out a second MSHR, write-back entry and REQ credit per L1, dirty victims, the separate snoop data beat, fill errors on RD_SHARED, the cycles of commit and abort, nesting and the adl-sig build.
   * - pipe
     - 293,339
     - 37
     - no error
     - Deadlock and serializable commits of one L1, cycle by cycle, against the snoops, fills and writes of its peers.
     - Progress, load replay, SNP_SHARED, a second store-buffer entry, fill errors and victims. The peers are rules without state of their own.
   * - pipe-as-specified
     - 55,289
     - 5
     - deadlock, as expected (case 5)
     - That the deadlock check fails on the specification before decision 10.
     - It is not a result for the design.
   * - pipe-queue
     - 741,701
     - 146
     - no error
     - Ownership, data per byte group, row order, the replay bound, the urgent-drain bound and deadlock of the drain queue, with victims, snoops in their invalidation cycle and SNP_SHARED.
     - Transactions, a second line and set, a queue and store buffer of more than two entries, so the room test of D0 never holds an entry, the pressure rule and the tag copy 1 waiting rule.
   * - pipe-queue-tx
     - 1,273,342
     - 275
     - no error
     - As ``pipe-queue``, and transactional drains, conflicts by S1 match, the abort edge and the commit against the queue.
     - As ``pipe-queue``, and victims and SNP_SHARED. A drain is urgent after one lost cycle.
   * - pipe-queue-room
     - 771,301
     - 165
     - no error
     - As ``pipe-queue`` with one queue entry, so D0 waits for room and the queue fills, and that a D1 hit always finds a free slot.
     - As ``pipe-queue``, and the three covers that need two queued entries.
   * - pipe-queue-row-order-broken
     - 56,503
     - 5
     - lost store, as expected
     - That the data check fails when the younger entry of a row reads before the older has written (DR18).
     - It is not a result for the design.
   * - pipe-queue-snoop-match-broken
     - 270,519
     - 37
     - L2 old, as expected
     - That the snoop checks fail when a plain S1 match does not take data (DR17).
     - It is not a result for the design.
   * - pipe-queue-d1-broken
     - 68,786
     - 5
     - write to a line not held in E or M, as expected
     - That the ownership check fails when D1 ignores the events of its cycle (DR16).
     - It is not a result for the design.
   * - pipe-queue-victim-match-broken
     - 22,992
     - 2
     - snoop data of another line, as expected (case 6)
     - That the snoop data check fails when a queued drain makes the snoop take data in the invalidation cycle of its way's victim.
     - It is not a result for the design.

The L1s and the lines are scalarsets in both the fabric and the transaction model, and the
runs use Rumur's heuristic symmetry reduction. The exhaustive reduction was measured on
``tx`` without the liveness property: it stored 445,858 states instead of 589,886 but took
100 s instead of 61 s, because every new state is compared under each permutation, so the
heuristic reduction is kept. Rumur has no hash compaction. None is needed, because memory
is not the limit (``tx-full`` held about 440 MB at the end of its search) and a compacted
state set would not cut the time.

In the ``tx-full`` run above the search ended after about 650 s, and Rumur's final
liveness pass, which is single-threaded, took the remaining 300 s or so. Two earlier runs
of the same configuration, before the cover of a conflict between two transactions was
added, found the same counts in 1064 s and 1145 s. The run that was stopped at 3.94
million states after 1943 s, before the time limits were set per configuration, had
explored about two thirds of the states.

The larger configurations below were run by hand, outside ``make model``.

========================================= =========== ============= ======== ======= ============================
Larger configuration (by hand)            States      Rules fired   Time (s) Threads Result
========================================= =========== ============= ======== ======= ============================
Fabric, two MSHRs per L1                  5,452,322   31,337,387    320      8       no error
Fabric, two MSHRs, two write-back entries 7,963,712   48,304,284    384      8       no error
Transaction model, ``tx`` with silent     904,848     5,803,334     119      2       no error (no liveness check)
evictions
Transaction model, ``tx`` with two        2,030,000   7,919,598     264      2       no error in the explored
transactions at once                                                                 part, stopped unfinished
Pipeline model, all behaviour on          1,067,219   13,215,513    1091     4       no error
Drain-queue model, ``pipe-queue-tx`` with 1,620,000   7,036,113     300      2       no error in the explored
victims                                                                              part, stopped unfinished
========================================= =========== ============= ======== ======= ============================

The two fabric rows set ``MissEntries`` to 2, and the second also ``WriteBackEntries``
and ``AckDepth``. The two transaction rows show where the states of ``tx-full`` come from.
Both ran without the liveness property. The second was stopped by a 300 s limit, and its
last complete progress line (shown) had 105,491 states still queued, so it is not a
complete result. The pipeline model with its defaults (``LoadReplay`` and
``SharedSnoops`` on) was explored to the end, and every cover was reached. The drain-queue
row sets ``Victims`` back on in ``pipe-queue-tx``, so that transactional queue matches meet
victim invalidations. It was stopped by a 300 s limit with 79,220 states still queued at
its last progress line (shown), so it is not a complete result.

Seeded faults
-------------

To confirm that each check can fail, single faults were seeded into copies of the models
and each copy was run. The fabric faults were run on the fabric model and the transaction
faults on the ``tx`` configuration. The pipeline faults were run on the ``pipe``
configuration, and the first four also on the pipeline model with its defaults, where
each was caught as well.

======================================================= ==================================
Seeded fault (fabric model)                             Caught by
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

========================================================= ================================
Seeded fault (transaction model)                          Caught by
========================================================= ================================
A W line hit by a snoop is answered with data             snoop data assertion
SNP_INVAL on an R line does not abort                     serializable commits
A plain store does not wait for the WB_ACK of a clean     clean copy assertion at the
copy                                                      WB_ACK
A transactional store is written into an M line without   L2 holds the last committed
a clean copy                                              write
An abort leaves W lines valid                             every copy holds the last
                                                          committed write
========================================================= ================================

========================================================= ================================
Seeded fault (pipeline model)                             Caught by
========================================================= ================================
Commit starts with a conflict in S1 (DR2)                 snoop saw part of the commit
An abort cancels only D2, not D0 and D1 (DR3)             drain after the abort edge
C1 does not treat a line that S2 invalidates as invalid   serializable commits
(second review, case 2)
D2 is not cancelled by S2 on its line                     snoop answered without data
                                                          while L2 is old
S1 does not match the drain granted in D2                 snoop answered without data
                                                          while L2 is old
S1 does not match a transactional load in C1              serializable commits
A transactional drain to an M line with W clear writes    L2 holds the pre-transaction
without a clean copy                                      value
Commit starts with a conflict in S2                       not caught: redundant
========================================================= ================================

The last fault is not caught because the term is redundant in the timing of the model. A
conflict in S2 raises the abort in the same cycle, so "no abort pending" already keeps the
commit from starting. The term matters only if the abort is registered a cycle after S2.

Decisions for the specification
-------------------------------

The protocol was open on the following points before the models, and each decision is
needed for them to pass. Decisions 1 to 8 come from the fabric model, 9 from the
transaction model, 10 from the pipeline model and 11 to 13 from the drain-queue model,
where the architecture leaves the choice open.

#. Messages in one channel and in different channels can arrive in any order, and the
   protocol depends on no ordering. No channel carries two messages for the same L1 and
   line at once.
#. An L1 can send a new read for a line before the home node has received the COMP_ACK for
   its previous fill of that line (for example after an errored fill, or after a silent
   eviction of the line just filled). The home node holds the read until that COMP_ACK ends
   the open transaction.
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
#. A store, plain or transactional, to a line with an unacknowledged WR_CLEAN waits for
   its WB_ACK (case 1).
#. An errored fill for an upgrade from S invalidates the S copy (case 2). The waiting store
   is dropped and counted as for any errored fill.
#. An errored fill that invalidates the S copy of an upgrade aborts the transaction with
   ``CauseCapacity`` when that copy has R set (case 4).
#. A read held behind a write-back entry is released when an abort drops the entry before
   its WR_CLEAN is sent, as it is by a WB_ACK (case 5).
#. When a load and drain reads meet in one cycle, the row buffer keeps the row that the
   load read from the macro. Without a load read it keeps the row of the oldest drain read
   from the macro, and a read served from the row buffer leaves it unchanged. The load's
   row is kept because the store of an in-place update drains into the row that its load
   has just read, so the drain then needs no macro read, whereas a drain read is needed
   again only by a younger entry of the same row, which may read only after the older
   entry has written and the write keeps the row buffer valid.
#. A queued drain becomes urgent after 4 lost cycles, counted while it is queued, over its
   read and its write together, in the cycles in which it could issue but a snoop data
   read, the fill or victim engine or the load held its way. The count is kept until the
   entry is written or cancelled. On random hits the load falls on a given way in about
   one cycle in eight, so an entry that needs a read and a write loses four cycles in
   about one case in 900, against one in 140 for 3 lost cycles and one in 23 for 2. The
   resulting load replays then cost less than 0.005 loads a cycle, which keeps the random
   hit stream at 1.00 loads a cycle to two decimals, and the drain is still bounded behind
   a load stream on its way.
#. D0 picks an entry whenever it is free, and it reads tag copy 1, which moves its entry
   to D1, only while the free queue slots at the start of the cycle exceed the number of
   entries in D1. Only a D1 hit takes a slot, so the next cycle starts with at least one
   free slot for the entry that moves, and a D1 hit never waits for a slot. The test uses the room from flops and leaves out the slots that the writes of
   the cycle free, to keep the load's hit way out of the tag request. Of two drains on one
   way in a cycle the older goes first. A store-buffer entry that D0 has picked never takes
   a merge again, also while it waits in D0 for room and after its queue entry is
   cancelled, because a store merged into it would become older than a younger entry of
   its row.

The pipeline model also takes the following timing where the microarchitecture chapter is
silent, and its results hold for this timing.

* An abort takes effect at the end of the cycle in which it is raised: the S2 cycle of a
  conflicting snoop, which is also the edge at which the snoop changes its line, or the
  cycle in which ``CtrlAbort`` is accepted.
* A D2 that is cancelled writes neither its row nor the state flops, in the abort cycle
  as well.
* The commit condition is evaluated in the cycle before the first commit cycle, with the
  S1 conflict computed from the real R and W bits.
* A transactional load in C1 counts as R for SNP_INVAL in S1, also while it replays, and
  sets R only in the C1 cycle in which it reads its data. A load in C1 at the abort edge
  sets no R.
* The outcome of a snoop is decided in S1, and S2 applies it without looking at the flops
  again.

Counterexamples
---------------

The drain-queue model found no counterexample of the queue as the architecture states it,
in ``pipe-queue`` and ``pipe-queue-tx``. The rules of the queue that the runs depend on are
decisions 11 to 13, the rules of the architecture's Drain paragraph and the S1 rule of
case 6, and four of them are shown to be needed by the broken configurations. Two points were found by reasoning
and are outside the model: a victim copy of a dirty line takes four row reads, and a
queued write between the last read and the invalidation of the victim would be lost
unless the engine holds the way until the invalidation. The snoop data of an invalidated
line is read after S3, so a fill must not choose that way until the read is done. Both
must be stated by the specification of the fill and victim engine.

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

  *Decision 7.* With it the WR_CLEAN data always equals the line, and the order in which
  the home node takes the messages does not matter. The second form also passes when the home
  node takes each SNP_RSP before its data beat (2,241,081 states, run by hand), but that
  moves the burden to the home node.

  *Directed test.* Line X in M, BEGIN, transactional store to X, home node holds the
  WB_ACK, ABORT, plain store of B to X. In one run the WB_ACK is released and X is then
  evicted by eight conflicting fills into its set before a load of X. In a second run the
  peer issues RD_UNIQUE for X and the home node BFM takes the snoop data beat, then the
  WR_CLEAN, then the SNP_RSP. Under decision 7 the store of B waits for the WB_ACK, so the
  snoop finds A, the peer's RD_UNIQUE fill carries A, and B is written only after the store
  takes the line back. A later fill of X by a peer and the load must return B. The first
  run is part of ``tx_late_wbclean_ack``, and the second is ``protocol_clean_copy_order``.

Case 2. Errored fill for an upgrade
  *Stimulus.* The L1 holds line X in E. The peer reads X, and SNP_SHARED leaves the L1 in
  S. A store to X issues RD_UNIQUE. The home node answers with an errored fill, removes the
  L1 from the directory and receives COMP_ACK. The peer then issues RD_UNIQUE for X, gets E
  without a snoop to the L1, and stores C.

  *Expected.* The L1 no longer holds X, and its next load of X misses and returns C.

  *Observed.* An errored fill installs nothing, so the L1 keeps its S copy. The peer holds
  E while the L1 holds S, and the L1 load hits and returns the old value.

  *Decision 8.* The interface specification states it.

  *Directed test.* The sequence above with a one-time fill error on the RD_UNIQUE. The home
  node BFM, whose directory no longer lists the L1, sends it no snoop for the peer's
  RD_UNIQUE. The L1 load of X must then miss and return C. The test is
  ``protocol_errored_upgrade``.

Case 3. Write-back waiting for a REQ credit (found by reasoning, not by the model)
  *Stimulus.* With capacity in play, a fill can wait for a write-back entry for its dirty
  victim, and the entries wait for REQ credits to send their WR_BACK. If the home node
  leaves reads for busy lines in its credited REQ buffer, every REQ credit of the L1 can be
  held by reads parked behind lines whose transactions wait for the peer's COMP_ACK, while
  the peer is stuck the same way behind this L1's COMP_ACK.

  *Expected.* Every fill is installed and every transaction ends.

  *Observed.* Neither L1 can send a WR_BACK, so no fill is installed and no COMP_ACK is sent.

  *Rule.* The home node takes every REQ out of its credited buffer without waiting for its
  line, queueing reads for busy lines internally. A separate credit pool for WR_BACK and
  WR_CLEAN, as on DAT out, is an equivalent fix. The interface specification states the
  first form.

  *Directed test.* Home node BFM with two REQ credits. Two reads of the L1 are parked
  behind lines held by the peer BFM, which withholds its COMP_ACKs until the L1 sends a
  COMP_ACK for a third line. The fill of that line needs a dirty victim while all four
  write-back entries are full and unsent. The test must end with every request completed.
  The test is ``protocol_writeback_credits``.

Case 4. Errored upgrade drops a read-set line (transaction model)
  *Stimulus.* The L1 holds line X in S, because the peer has read it. A transaction stores
  to X, which issues RD_UNIQUE, and the home node holds the fill. ``CtrlAbort`` drops the
  store, and the RD_UNIQUE stays open. ``CtrlBegin`` starts a new transaction, whose load
  of X hits the S copy and sets R. The home node answers the RD_UNIQUE with an errored
  fill and removes the L1 from the directory. The fill invalidates the S copy and clears
  its R bit, and no transactional store waits on it, so nothing aborts. The peer issues
  RD_UNIQUE for X, which sends no snoop to the L1, and stores C. The L1 commits.

  *Expected.* The transaction aborts, because a line of its read set was lost before the
  commit.

  *Observed.* The commit succeeds with the old value of X in its read set, after the
  peer's store of C. The committed transactions are not serializable. Configuration
  ``tx-as-specified`` shows the trace.

  *Decision 9.* Configuration ``tx`` passes with it.

  *Directed test.* The sequence above, with the home node BFM holding the RD_UNIQUE fill
  until the second transaction has loaded X, then returning it with the error bit, then
  letting the peer take X with RD_UNIQUE and store C. ``CtrlCommit`` must answer
  ``StatusAborted`` or an abort report must arrive with ``CauseCapacity``. The test is
  ``tx_error_upgrade_reread``. ``tx_error_upgrade_r`` covers the variant in which the store
  still waits on the fill, and ``tb_miss`` the abort alone.

Case 5. Abort drops a clean copy with a read held behind it (pipeline model)
  *Stimulus.* The L1 holds line X in M with W clear. A transaction stores to X. Its drain
  in D1 asks for a clean copy, and ``adl_miss`` takes a write-back entry whose WR_CLEAN
  waits for a REQ credit. A peer's SNP_INVAL invalidates X (no R or W, so no conflict), and
  a transactional load of X misses. Its read is held behind the write-back entry of X.
  ``CtrlAbort`` drops the unsent clean-copy request together with its entry.

  *Expected.* The held read is sent once the entry is gone, and the load is answered.

  *Observed.* The read waits for a WB_ACK that never comes. The load is never answered,
  and a later store to X that joins the read keeps the store buffer from draining, so the
  next ``CtrlBegin`` or ``CtrlFence`` never completes. Configuration
  ``pipe-as-specified`` reports this as a deadlock.

  *Decision 10.* Configuration ``pipe`` passes with it.

  *Directed test.* Line X in M. The home node BFM withholds REQ credits. ``CtrlBegin``, a
  store to X, then a peer RD_UNIQUE for X whose SNP_INVAL the L1 answers with data, then a
  load of X, then ``CtrlAbort``. The BFM then returns REQ credits. The load must be
  answered with the peer's value, and a following ``CtrlBegin`` must complete. The test is
  ``tx_abort_releases_read``, in which the held request is a transactional load or the
  store's own upgrade.

Case 6. Snoop in the invalidation cycle of a clean victim (drain-queue model)
  *Stimulus.* The L1 holds line X in E after an RD_SHARED fill granted E. A plain store to
  one row of X enters the drain queue. The home node sends SNP_SHARED for X. In the cycle
  in which the snoop is in S1, the fill and victim engine invalidates the way of X for a
  line of another address and writes the first row of that line into the way. The queued
  drain has not written.

  *Expected.* The invalidation cancels the queued drain in the same cycle, so X was never
  written and L2 holds its value. The snoop is answered without data.

  *Observed.* When the queued drain counts in S1, the snoop takes X as M and reads the
  way from S2 on, and the row that the engine wrote is sent as data of X. Configuration
  ``pipe-queue-victim-match-broken`` shows the trace, which fails the check that snoop
  data holds only rows of the snooped line.

  *Rule.* A queued drain counts neither as M nor as W in S1 while the fill and victim
  engine holds the way that S1 hits. The design holds a clean E victim's way in its
  judging cycle and in its invalidation cycle, and the model merges the two into the
  invalidation cycle. Configuration ``pipe-queue`` passes with the rule.
