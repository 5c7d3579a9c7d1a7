=========
Interface
=========

``adl_l1`` is the L1 data cache of one core. It holds 32 KiB in 64 sets of
8 ways with 64-byte lines, keeps MESI state coherent with an inclusive L2 home
node, and is built to run best-effort transactions whose read and write sets
live in the cache. It has three ports: the core port (loads, stores, control
operations and abort reports), the fabric port (credited channels to the home
node) and an APB3 register port. Everything runs on one clock and one reset.

This chapter specifies what is visible at those ports. It is the reference for
the testbench and the reference model. The units behind the ports are
described in `Microarchitecture <microarchitecture.rst>`__.

Parameters and builds
=====================

The top level takes one configuration struct ``Cfg`` of type
``adl_pkg::adl_cfg_t`` and the payload type of each channel as type
parameters. The defaults are the package structs listed in this chapter, and
the chapter is written for them. The build is selected by ``Cfg``. The macro
``ADL_SIG_BUILD`` changes the default from ``AdlBaseCfg`` to ``AdlSigCfg``.

.. list-table:: Configuration (``adl_cfg_t``)
   :header-rows: 1
   :widths: 20 10 10 18 42

   * - Field
     - adl-base
     - adl-sig
     - Legal values
     - Meaning
   * - ``PaWidth``
     - 44
     - 44
     - 44
     - Physical address bits. Tags are 32 bits.
   * - ``Sets``, ``Ways``, ``LineBytes``
     - 64, 8, 64
     - 64, 8, 64
     - 64, 8, 64
     - Index is PA[11:6], line offset PA[5:0].
   * - ``MshrEntries``
     - 8
     - 8
     - 4 to 15
     - Outstanding line requests (RD_SHARED, RD_UNIQUE).
   * - ``LoadWaitEntries``
     - 32
     - 32
     - 2 to 64
     - Missed loads waiting for fills, shared by all MSHRs.
   * - ``OverlayEntries``
     - 4
     - 4
     - 2 to ``LoadWaitEntries``
     - Missed loads that carry store-buffer bytes.
   * - ``StoreBufferEntries``
     - 8
     - 8
     - 6 to 16
     - Store-buffer entries of 16 bytes.
   * - ``WriteBackEntries``
     - 4
     - 4
     - 2 to 16
     - Outstanding WR_BACK and WR_CLEAN requests.
   * - ``FillBufferEntries``
     - 2
     - 2
     - 1 to ``MshrEntries``
     - Fill (DAT in) credits.
   * - ``SnoopQueueEntries``
     - 4
     - 4
     - 2 to 4
     - Snoop (SNP) credits.
   * - ``MaxNesting``
     - 7
     - 7
     - 1 to 7
     - Deepest transaction nesting.
   * - ``SigEnable``
     - 0
     - 1
     - 0, 1
     - Read-set signature present.
   * - ``SigBits``, ``SigHashes``
     - 2048, 4
     - 2048, 4
     - 2048, 4
     - Signature size and hash count (used when ``SigEnable`` is 1).
   * - ``LoadIdWidth``
     - 6
     - 6
     - 6
     - Load id bits.

``adl_l1`` stops elaboration with an error that names the limit when a field
is outside its legal values. The geometry, the address width, the load id
width and the signature size are fixed by ``adl_pkg`` and the generated hash
matrices. ``MshrEntries`` is limited by the 4-bit ``BUILD.MSHRS`` field, and
``SnoopQueueEntries`` by the SNP_RSP bound of 8 cycles, which counts at most
three older snoops. Only the two builds in this table are simulated.

Clock and reset
===============

``clk_i`` is the only clock (400 MHz). All ports, including APB3, are
synchronous to its rising edge. ``rst_ni`` is an active-low asynchronous
reset. It is asserted asynchronously and released inside the block through a
two-flop synchronizer.

A reset discards all lines (dirty lines too), all buffers, all outstanding
loads, stores, control operations and fills, and any transaction. All
registers return to their reset values. Nothing is written back. The home
node must be reset together with the block, because after a reset the block
holds no line that the directory may still list as owned. A reset of the home
node alone (``hn_link_ready_i`` falling while ``rst_ni`` is high) is not
supported.

What the L2 holds after such a reset is outside this specification. Because
the block writes nothing back, a line whose newer data was in the block, in a
write-back entry or in a snoop data beat that the home node had not taken
has whatever value the home node keeps for it afterwards.

Reset timing is counted from edge 0, the first rising edge of ``clk_i`` at
which ``rst_ni`` is sampled high.

.. list-table:: Reset sequence
   :header-rows: 1
   :widths: 30 70

   * - Time
     - Port behaviour
   * - ``rst_ni`` low
     - All ready, valid and credit outputs, ``link_ready_o`` and
       ``pready_o`` are low. They fall without waiting for a clock edge.
   * - From edge 0 to edge 2 (the two synchronizer cycles)
     - Outputs stay as while ``rst_ni`` is low. No port accepts a transfer.
   * - From edge 2
     - ``ld_req_ready_o``, ``st_req_ready_o``, ``ctrl_req_ready_o`` and
       ``link_ready_o`` are high. APB3 accesses complete with no wait state.
   * - Once ``link_ready_o`` and ``hn_link_ready_i`` are both high
     - Credits start to flow in both directions (see `Credits and link`_).

A request presented in the first cycle in which its ready is high is accepted.
The first load after reset misses, because all lines are invalid, and its
RD_SHARED is sent once the home node has returned a REQ credit. The first
store is written into the store buffer and reaches the cache after its
RD_UNIQUE fill. A load or control response, an abort report or a fabric
message that was due when ``rst_ni`` fell is never delivered. An APB3 access
that is in progress while the block is in reset is held by ``pready_o`` and
completes from edge 2 with reset values.

The contents of the SRAM macros and of datapath flops without reset are
don't-care after reset. Line state is held in reset flops, so no sweep of the
arrays follows a reset. Every output port is known after reset, and the
REQ and DAT out payloads are zero until their first message.

Core port
=========

Core signals
------------

.. list-table:: Core port signals
   :header-rows: 1
   :widths: 24 8 20 48

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - Clock.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``ld_req_valid_i``
     - in
     - 1
     - Load request valid.
   * - ``ld_req_ready_o``
     - out
     - 1
     - Load request accepted in this cycle if valid.
   * - ``ld_req_i``
     - in
     - ``load_req_t``
     - Load request payload.
   * - ``ld_rsp_valid_o``
     - out
     - 1
     - Load response valid for one cycle. There is no ready.
   * - ``ld_rsp_o``
     - out
     - ``load_rsp_t``
     - Load response payload.
   * - ``st_req_valid_i``
     - in
     - 1
     - Store request valid.
   * - ``st_req_ready_o``
     - out
     - 1
     - Store request accepted in this cycle if valid.
   * - ``st_req_i``
     - in
     - ``store_req_t``
     - Store request payload.
   * - ``ctrl_req_valid_i``
     - in
     - 1
     - Control operation valid.
   * - ``ctrl_req_ready_o``
     - out
     - 1
     - Control operation accepted in this cycle if valid.
   * - ``ctrl_req_i``
     - in
     - ``ctrl_req_t``
     - Control operation payload.
   * - ``ctrl_rsp_valid_o``
     - out
     - 1
     - Control response valid for one cycle. There is no ready.
   * - ``ctrl_rsp_o``
     - out
     - ``ctrl_rsp_t``
     - Control response payload.
   * - ``abort_valid_o``
     - out
     - 1
     - Asynchronous abort report valid. Held until accepted.
   * - ``abort_ready_i``
     - in
     - 1
     - Core accepts the abort report.
   * - ``abort_o``
     - out
     - ``abort_t``
     - Abort report payload.
   * - ``irq_i``
     - in
     - 1
     - Interrupt pending (level). Aborts an active transaction.

Payloads
--------

Struct fields are packed in the order listed, the first field in the most
significant bits. Addresses are physical. A doubleword address is PA[43:3].
Byte enable bit *i* selects byte *i* of the doubleword, which is
``data[8*i+7:8*i]`` (little-endian).

.. list-table:: ``adl_load_req_t`` (55 bits)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 6
     - Load id. It must not equal the id of a load that is still unanswered.
   * - ``addr``
     - 41
     - Doubleword address, PA[43:3].
   * - ``be``
     - 8
     - Byte enables. At least one bit must be set.

.. list-table:: ``adl_load_rsp_t`` (71 bits)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``id``
     - 6
     - Id of the answered load.
   * - ``data``
     - 64
     - The doubleword. Bytes whose enable was clear are don't-care.
   * - ``error``
     - 1
     - The line fill for this load returned an error. ``data`` is don't-care.

.. list-table:: ``adl_store_req_t`` (113 bits)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``addr``
     - 41
     - Doubleword address, PA[43:3].
   * - ``data``
     - 64
     - Store data. Bytes whose enable is clear are ignored.
   * - ``be``
     - 8
     - Byte enables, any pattern. At least one bit must be set.

.. list-table:: ``adl_ctrl_req_t`` (10 bits)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``op``
     - 2
     - ``CtrlBegin`` (0), ``CtrlCommit`` (1), ``CtrlAbort`` (2),
       ``CtrlFence`` (3).
   * - ``code``
     - 8
     - Abort code, used by ``CtrlAbort`` only.

.. list-table:: ``adl_ctrl_rsp_t`` (16 bits)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``status``
     - 2
     - ``StatusOk`` (0), ``StatusAborted`` (1), ``StatusError`` (2).
   * - ``depth``
     - 3
     - Transaction depth after the operation.
   * - ``cause``
     - 3
     - Abort cause when ``status`` is ``StatusAborted``, else ``CauseNone``.
   * - ``code``
     - 8
     - Abort code of an explicit abort, else 0.

.. list-table:: ``adl_abort_t`` (3 bits)
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - ``cause``
     - 3
     - Cause of an asynchronous abort.

.. list-table:: Abort causes (``adl_cause_e``)
   :header-rows: 1
   :widths: 30 10 60

   * - Name
     - Code
     - Raised by
   * - ``CauseNone``
     - 0
     - No abort.
   * - ``CauseConflict``
     - 1
     - A snoop from a transactional requester hit the read or write set.
   * - ``CauseCapacity``
     - 2
     - A read- or write-set line had to be evicted, or a fill error dropped
       a transactional store or a read-set S copy.
   * - ``CauseExplicit``
     - 3
     - ``CtrlAbort``.
   * - ``CauseNesting``
     - 4
     - ``CtrlBegin`` at depth 7.
   * - ``CauseNontxConflict``
     - 5
     - A snoop from a non-transactional requester hit the read or write set.
   * - ``CauseInterrupt``
     - 6
     - ``irq_i`` high during a transaction.

Handshakes
----------

A request transfers in a cycle in which its valid and ready are both high.
Once the core raises a request valid, it holds the valid and the payload
stable until the request is accepted. The ready outputs are driven from flops
and do not depend on the valid inputs in the same cycle. Load and control
responses are valid for one cycle, and the core must take them in any
cycle. The abort report follows the same valid/ready rule as a request, in
the other direction. ``abort_valid_o`` stays high with a stable payload until
``abort_ready_i`` is high.

``ld_req_ready_o`` is low while the load pipeline cannot take a load, for
example when the load-wait pool or the overlay table has no room, when a fill
response takes the response slot, and while a load replays.
``st_req_ready_o`` is low when no store-buffer entry is free, whatever the
address of the next store, and high whenever one is free. Only one control
operation is outstanding at a time. ``ctrl_req_ready_o`` is low from the cycle
after an acceptance through the cycle of that operation's response, and high
otherwise.

Loads
-----

A load that hits and wins its data way is answered exactly three cycles after
it is accepted (accepted in cycle *t*, ``ld_rsp_valid_o`` in cycle *t* + 3).
That is the minimum latency. A load whose enabled bytes all come from the
store buffer is answered like a hit, whether or not its line is present. A
load delayed inside the block by a fill, a snoop data read or a drain, or by
a fill response taking the response slot, is answered later, and a miss is
answered after its fill. Loads are answered out of order by id. Each accepted
load is answered once unless a reset intervenes.

A load answered with ``error`` set carries no data. The error comes from a
fill with its error bit set (see `Fills and errors`_). The load is not
retried by the block.

Stores
------

Stores are posted and have no response. An accepted store is held in the
store buffer until it is written into its line in state M. From then on, it
is visible to other agents through the home node, or, for a transactional
store, from the commit of its transaction. A store is visible only to this
core's loads before that.

An accepted plain store becomes visible without any later request of the
core, whatever loads the core presents in the meantime, as long as the home
node answers its requests. A plain store to a line held in E or M, accepted
while the store buffer holds no other store, is written into its line at most
39 cycles after its acceptance when no snoop, fill or victim access takes a
data way meanwhile. No bound is specified otherwise. A core that needs the
store visible at a known point uses ``CtrlFence``.

Control operations
------------------

The core presents a control operation only after all earlier loads and stores
have been accepted, and presents no later load or store until the operation is
answered. The block does not check this rule. A control response comes at
least one cycle after its operation is accepted.

.. list-table:: Control operations
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - Response
   * - ``CtrlFence``
     - ``StatusOk``, the current depth (0 outside a transaction),
       ``CauseNone``, code 0, once every store accepted before the fence has
       been written into its line or dropped. Loads accepted before the fence
       may still be unanswered.
   * - ``CtrlBegin``, ``CtrlCommit``, ``CtrlAbort``
     - As given in `Transactional interface`_. Outside a transaction
       ``CtrlCommit`` and ``CtrlAbort`` answer ``StatusError``, depth 0,
       ``CauseNone``, code 0, and have no other effect.

Memory ordering
---------------

Outside transactions the block is weakly ordered. The rules are:

* A load sees all stores of this core to its bytes that were accepted before
  it or in the same cycle. A store and a load accepted in the same cycle are
  ordered store first.
* A load never sees a store accepted after it.
* Stores to the same bytes become visible in the order they were accepted.
  Stores to different 16-byte rows, and in particular to different lines, can
  become visible in any order.
* Loads to different addresses can be satisfied in any order. A later load of
  a byte never returns an older value than an earlier load of that byte
  (per-location coherence).
* A load takes its value at some point between its acceptance and its
  response. Any value that the byte holds in the coherence order at such a
  point is correct.
* ``CtrlFence`` orders stores only. A core that needs an earlier load ordered
  before later accesses waits for the load response.

Fabric port
===========

Fabric signals
--------------

All fabric channels are valid-only. A message transfers in each cycle in
which its valid is high, and the receiver must take it. The sender needs a
credit for each message.

.. list-table:: Fabric port signals
   :header-rows: 1
   :widths: 22 8 18 52

   * - Signal
     - Dir
     - Type
     - Meaning
   * - ``link_ready_o``
     - out
     - 1
     - The block is out of reset and ready to exchange credits.
   * - ``hn_link_ready_i``
     - in
     - 1
     - The home node is out of reset.
   * - ``req_valid_o``
     - out
     - 1
     - REQ message valid.
   * - ``req_o``
     - out
     - ``fab_req_t``
     - REQ payload.
   * - ``req_credit_i``
     - in
     - 1
     - One REQ credit from the home node.
   * - ``fill_valid_i``
     - in
     - 1
     - DAT in (fill) message valid.
   * - ``fill_i``
     - in
     - ``fab_fill_t``
     - Fill payload.
   * - ``fill_credit_o``
     - out
     - 1
     - One fill credit to the home node.
   * - ``ack_valid_i``
     - in
     - 1
     - RSP in (WB_ACK) message valid.
   * - ``ack_i``
     - in
     - ``fab_ack_t``
     - WB_ACK payload.
   * - ``ack_credit_o``
     - out
     - 1
     - One WB_ACK credit to the home node.
   * - ``snp_valid_i``
     - in
     - 1
     - SNP message valid.
   * - ``snp_i``
     - in
     - ``fab_snp_t``
     - Snoop payload.
   * - ``snp_credit_o``
     - out
     - 1
     - One snoop credit to the home node.
   * - ``rsp_valid_o``
     - out
     - 1
     - RSP out message valid (SNP_RSP or COMP_ACK).
   * - ``rsp_o``
     - out
     - ``fab_rsp_t``
     - RSP out payload.
   * - ``rsp_credit_i``
     - in
     - 1
     - One RSP out credit from the home node.
   * - ``dat_valid_o``
     - out
     - 1
     - DAT out beat valid (write-back or snoop data).
   * - ``dat_o``
     - out
     - ``fab_dat_t``
     - DAT out payload.
   * - ``dat_wb_credit_i``
     - in
     - 1
     - One write-back data credit from the home node.
   * - ``dat_snp_credit_i``
     - in
     - 1
     - One snoop data credit from the home node.

Credits and link
----------------

Link up is the condition ``link_ready_o`` and ``hn_link_ready_i`` both high.
``link_ready_o`` rises at edge 2 after reset (see `Clock and reset`_). A
credit pulse is a credit input or output high for one cycle and stands for one
credit. Credit pulses are sent only while link up holds. Each sender keeps a
credit counter per channel that is zero after reset, adds one per credit pulse
and subtracts one per message sent. A message is sent only with a credit.
After link up, each receiver returns its full depth one credit per cycle, and
after that one credit for each buffer slot it frees. The first credit pulses
of the block come at most two cycles after link up.

.. list-table:: Credit pools
   :header-rows: 1
   :widths: 24 18 58

   * - Channel
     - Depth
     - Returned by
   * - DAT in (fill)
     - 2
     - The block, when a fill buffer is freed.
   * - RSP in (WB_ACK)
     - 4
     - The block, when a WB_ACK has been processed.
   * - SNP
     - 4
     - The block. Each credit after the initial four follows an SNP_RSP
       already sent, so at most four snoops are unanswered at any time. The
       block may hold credits back (see `Snoops`_).
   * - REQ
     - home node
     - The home node. Its depth is a home-node parameter.
   * - RSP out
     - home node
     - The home node. SNP_RSP and COMP_ACK share this pool.
   * - DAT out, write-back data
     - home node
     - The home node. Used by beats with op ``DatWriteBack``.
   * - DAT out, snoop data
     - home node
     - The home node. Used by beats with op ``DatSnoop``.

Messages
--------

A line address is PA[43:6]. Line data is 512 bits with byte *k* of the line in
bits ``[8*k+7:8*k]``. Ids are 4 bits wide. An MSHR id is 0 to 7 and a
write-back id is 0 to 3.

.. list-table:: Fabric messages
   :header-rows: 1
   :widths: 14 12 20 54

   * - Channel
     - Message
     - Encoding
     - Fields and rules
   * - REQ
     - RD_SHARED
     - ``req_o.op`` = ``ReqRdShared`` (0)
     - ``id`` = MSHR id, ``addr`` = line address. Asks for a readable copy.
   * - REQ
     - RD_UNIQUE
     - ``ReqRdUnique`` (1)
     - ``id`` = MSHR id, ``addr``. Asks for an exclusive copy. A store to an
       S line also uses RD_UNIQUE and receives the line again.
   * - REQ
     - WR_BACK
     - ``ReqWrBack`` (2)
     - ``id`` = write-back id, ``addr``. Write back a dirty victim. The block
       gives up the line.
   * - REQ
     - WR_CLEAN
     - ``ReqWrClean`` (3)
     - ``id`` = write-back id, ``addr``. Write back a clean copy. Sent for
       the first transactional store to an M line, which keeps the line, and
       in adl-sig for a dirty read-set victim, which does not (see `Read
       sets beyond the cache (adl-sig)`_).
   * - DAT in
     - fill
     - ``fill_i``
     - ``id`` = MSHR id, ``state`` = ``MesiS`` or ``MesiE``, ``error``,
       ``data`` = line. RD_UNIQUE is always granted E. When ``error`` is set,
       ``state`` and ``data`` are don't-care.
   * - RSP in
     - WB_ACK
     - ``ack_i``
     - ``id`` = write-back id. Returned for each WR_BACK and WR_CLEAN.
   * - SNP
     - SNP_SHARED
     - ``snp_i.op`` = ``SnpShared`` (0)
     - ``id`` = snoop id, ``req_tx`` = requester is transactional,
       ``addr`` = line address. Asks for a downgrade to S.
   * - SNP
     - SNP_INVAL
     - ``SnpInval`` (1)
     - ``id``, ``req_tx``, ``addr``. Asks for invalidation.
   * - RSP out
     - SNP_RSP
     - ``rsp_o.op`` = ``RspSnoop`` (0)
     - ``id`` = snoop id, ``state`` = final state (``MesiI`` or ``MesiS``),
       ``data`` = 1 when a snoop data beat follows.
   * - RSP out
     - COMP_ACK
     - ``RspCompAck`` (1)
     - ``id`` = MSHR id. ``state`` and ``data`` are 0.
   * - DAT out
     - write-back data
     - ``dat_o.op`` = ``DatWriteBack`` (0)
     - ``id`` = write-back id, ``data`` = line.
   * - DAT out
     - snoop data
     - ``DatSnoop`` (1)
     - ``id`` = snoop id, ``data`` = line.

The sequencing rules are:

* Each WR_BACK and WR_CLEAN is followed, in the same cycle or later, by one
  write-back data beat with the same id. The data beat never comes first.
* An SNP_RSP with ``data`` set is followed by one snoop data beat with the
  same id, again never ahead of it.
* COMP_ACK is sent for every fill, including a fill with ``error`` set, once
  the block has finished with the fill. After an errored fill the home node
  treats this block as holding no copy of the line, and the block holds none.
* An MSHR id is reused only after its COMP_ACK has been sent. A write-back id
  is reused only after its WB_ACK has been received.
* When SNP_RSP and COMP_ACK are due in the same cycle, SNP_RSP goes first.
  When snoop data and write-back data are due in the same cycle, snoop data
  goes first. Beats of different ids can be sent in any order.

Home-node guarantees
--------------------

The block relies on the following behaviour of the home node, which the
testbench model implements:

* Each line is serialized. A read transaction on a line ends when the
  requester's COMP_ACK arrives. The home node sends nothing more for a line to
  this block between a fill of that line and this block's COMP_ACK for it, so
  a snoop never overtakes a fill.
* RD_SHARED is granted E when no other cache holds the line, and S otherwise.
  RD_UNIQUE invalidates all other holders first and is granted E.
* WR_BACK and WR_CLEAN are accepted without blocking on the line. The data is
  written to the L2 only while this block is still the owner in the
  directory, and dropped otherwise. WR_BACK removes the block from the
  directory. WR_CLEAN leaves it as the owner of a now clean copy. WB_ACK is
  always returned.
* The home node updates its directory when it sends a fill, so it lists the
  requester of an E grant as owner from that fill on. A WR_BACK or WR_CLEAN
  sent between a fill and its COMP_ACK is therefore written to the L2.
* Snoops are limited by the snoop credits. Snoop responses and snoop data are
  always taken.
* Every REQ is taken out of the credited REQ buffer as it arrives, and its
  credit returned, without waiting for its line. Reads of busy lines queue
  inside the home node. Otherwise reads parked behind busy lines can hold all
  REQ credits while a fill waits for a WR_BACK that needs one (`Protocol model
  <protocol_model.rst>`__, counterexample case 3).

Snoops
------

A snoop is accepted in the cycle ``snp_valid_i`` is high. Its SNP_RSP is sent
at most 8 cycles later, provided an RSP out credit is available. Normally the
response leaves 3 cycles after acceptance. Snoops are answered in any order
and matched by id. The block may hold back snoop credits for a few cycles to
let a waiting fill or drain use the tags. That delays later snoops but not
the response to an accepted one.

.. list-table:: Snoop outcomes outside transactions
   :header-rows: 1
   :widths: 34 18 20 28

   * - State of the line in the block
     - Snoop
     - Final state
     - Data
   * - M
     - SNP_SHARED
     - S
     - yes, from the line
   * - M
     - SNP_INVAL
     - I
     - yes, from the line
   * - E or S
     - SNP_SHARED
     - S
     - no
   * - E or S
     - SNP_INVAL
     - I
     - no
   * - absent, unacknowledged write-back entry for the line
     - either
     - I
     - yes, from the write-back entry
   * - absent, no write-back entry
     - either
     - I
     - no

When the line is present, its data comes from the line even if a write-back
entry of the line is also pending (a clean copy). The rules for lines in a
read or write set are in `Transactional interface`_.

Write-backs and WB_ACK
----------------------

A dirty line leaves the cache through a write-back entry. Clean lines are
evicted silently. At most one unacknowledged write-back entry exists per
line. A read request for a line waits until the WB_ACK of that line's
write-back entry, also when the entry is created in the cycle in which the
read misses.

A WB_ACK frees its entry. A WB_ACK of a WR_CLEAN also changes the line from M
to E if the line is still M. A store to a line whose WR_CLEAN is not yet
acknowledged waits in the store buffer for that WB_ACK, transactional or not,
so the line cannot be written while the home node may still take the clean
copy. A WR_CLEAN is never recalled, so its WB_ACK can arrive after the
transaction that asked for it has ended. The protocol model showed that
leaving a written line M at the WB_ACK is not enough, because the home node
can take the stale clean copy after the snoop data of the newer value (see
Protocol model).

Fills and errors
----------------

A fill is installed into the way chosen for it. Waiting loads are answered
from the fill, and the store-buffer entries waiting on it are written
afterwards. When the fill grants E, its COMP_ACK is sent only after those
entries are in the line, so a snoop that follows the fill finds them there. A
store accepted after the entry of its row has stopped taking merges takes an
entry of its own, which does not wait on the fill and can be written after a
later fill of the line. A fill that grants S leaves the waiting entries to
issue their own RD_UNIQUE.

A fill with ``error`` set installs nothing. The loads waiting on it are
answered with ``error``, and the store-buffer entries waiting on it are
dropped and counted in ``STORE_DROPS``. A load or store of the line accepted
before the block has sent the fill's COMP_ACK and answered its waiting loads
can still join the fill, and it is then answered with ``error`` or dropped
like the others. The fill sets ``FILL_ERROR`` and is counted in
``FILL_ERRORS``. A shared copy that the request was upgrading is invalidated,
and the transaction aborts when that copy was in its read set (see
`Aborts`_). COMP_ACK is sent. A later access to the line starts a new
request. Until the core stores to a dropped byte again, a load of it can
return either the dropped value or the value held by the home node.

Requests that meet
==================

The table gives the outcome for each pair of requests that can meet on one
address or resource. "Order free" means that each order is correct and the
testbench must accept both.

.. list-table:: Outcomes of requests that meet
   :header-rows: 1
   :widths: 32 68

   * - Requests
     - Outcome
   * - Load and store to the same bytes accepted in the same cycle
     - The load returns the store data.
   * - Load and an older store still in the store buffer
     - The load returns the store's bytes merged over the line.
   * - Load and a store accepted after it, including while the load replays
       or waits for a fill
     - The load never returns the younger store's bytes.
   * - Load and the drain of an older store to its row
     - The load returns the store data, whether it reads it from the store
       buffer or from the line. Order free.
   * - Load hit and a snoop that invalidates the line
     - Order free. The load returns the value before the snoop, or misses
       and returns the value after it.
   * - Load miss and an outstanding write-back of the same line
     - The read request waits for the WB_ACK. The load returns the
       written-back value or a later one.
   * - Two misses to one line (loads, stores or both)
     - One request is sent and later misses join its MSHR. A store that
       joins an RD_SHARED request waits for the fill and then writes if the
       grant was E, or sends RD_UNIQUE if it was S.
   * - Load miss and a line whose fill is being installed
     - The load is answered from the fill, either by joining the MSHR or by
       hitting the installed line.
   * - Store to an S line and a snoop to that line
     - SNP_SHARED leaves the line S and the RD_UNIQUE continues.
       SNP_INVAL invalidates it, and the fill then takes the same way. The
       store becomes visible after the other requester's access.
   * - Store to an E or M line being drained and a snoop to that line
     - Order free. The store is written before the snoop, and its data is in
       the snoop data when the line was or becomes M, or the drain is
       cancelled and the store fetches the line again. The store is never
       lost.
   * - Store waiting on a fill and a later snoop to the line
     - With an E grant the stores are written before COMP_ACK, so the snoop
       finds them. With an S grant they fetch the line again.
   * - Snoop and a clean line being evicted while a store to it waits to
       drain
     - Order free. The snoop finds the line in the cache, where the waiting
       store may make it answer with data as for M, or finds it absent.
       Data, when sent, is the line's own value, with the store only if
       the store was written first. A store that the eviction cancels
       fetches the line again.
   * - Snoop and a dirty line being evicted
     - The snoop finds the line either in the cache or in its write-back
       entry and takes the data from where it finds it.
   * - Snoop and a write-back entry whose WB_ACK arrives
     - The entry stays until the snoop data has been read from it.
   * - Snoop and an outstanding request of the same line
     - The snoop is answered from the current state. Between a fill and its
       COMP_ACK no snoop of the line arrives (home-node guarantee).
   * - Fill with error and waiting loads and stores
     - Loads answered with ``error``, store-buffer entries dropped and
       counted, COMP_ACK sent (see `Fills and errors`_).
   * - ``CtrlFence`` and outstanding stores
     - The response waits for all earlier stores, including stores waiting
       on fills. A store dropped by a fill error no longer holds the fence.
   * - ``CtrlFence`` and outstanding loads
     - Order free. The fence does not wait for loads.
   * - Control operation and load or store traffic
     - The core presents none in between, so every load and store is on one
       side of a ``CtrlBegin`` or ``CtrlCommit``.
   * - Snoop and the outermost ``CtrlCommit``
     - Ordered by the cycle of acceptance against the first commit cycle
       (see `Commit and snoops`_).
   * - Asynchronous abort and a ``CtrlBegin``, ``CtrlCommit`` or
       ``CtrlAbort`` of the transaction
     - The operation is answered ``StatusAborted`` with the abort's cause,
       and the abort report is raised.
   * - ``irq_i`` or a capacity eviction and the commit cycles
     - The commit wins and no abort is raised.
   * - Fill for a transactional load and an abort before it
     - The line is installed outside every read set.
   * - Read-set eviction and the clearing of the signature (adl-sig)
     - The line is not inserted, because its transaction has ended.
   * - SNP_RSP and COMP_ACK due in the same cycle
     - SNP_RSP first.
   * - Snoop data and write-back data due in the same cycle
     - Snoop data first.
   * - APB3 counter clear and a counted event in the same cycle
     - The clear wins and the event is not counted.
   * - APB3 write-one-to-clear of ``FILL_ERROR`` and a new error in the same
       cycle
     - The bit stays set.
   * - Reset and any request
     - Reset wins. Outstanding requests are discarded without a response.

Transactional interface
=======================

The core runs a transaction between ``CtrlBegin`` and the outermost
``CtrlCommit``. The lines its loads read form the read set and the lines its
stores write form the write set. Both are kept per line in the cache, and in
the adl-sig build the read set can also spill into a signature.

States
------

The transaction state is IDLE, ACTIVE, COMMIT or ABORTED. The depth is 1 to
7 in ACTIVE and 0 in every other state. All loads and stores accepted in
ACTIVE are transactional. Requests carry no transactional flag, and the
control-operation rule of the core port keeps the boundary exact. Every
transaction ends with exactly one of the following: a ``StatusOk`` response
to its outermost ``CtrlCommit``, a ``StatusAborted`` response to a control
operation (explicit and nesting aborts), or an abort report on ``abort_o``
(all other causes).

.. list-table:: Control operations with transactions
   :header-rows: 1
   :widths: 18 22 60

   * - Operation
     - State and depth
     - Response and effect
   * - ``CtrlBegin``
     - IDLE
     - Waits until the store buffer is empty, then answers ``StatusOk`` with
       depth 1. The state is ACTIVE at depth 1 from the cycle of that
       response.
   * - ``CtrlBegin``
     - ACTIVE, depth 1 to 6
     - Depth plus one, ``StatusOk``.
   * - ``CtrlBegin``
     - ACTIVE, depth 7
     - Aborts with ``CauseNesting``, ``StatusAborted`` with depth 0 and
       code 0. The state returns to IDLE.
   * - ``CtrlCommit``
     - ACTIVE, depth 2 to 7
     - Depth minus one, ``StatusOk``.
   * - ``CtrlCommit``
     - ACTIVE, depth 1
     - Waits until no transactional store or load is in flight, commits in
       two cycles (the commit cycles), and answers ``StatusOk`` with depth 0
       in the cycle after the second.
   * - ``CtrlAbort``
     - ACTIVE
     - Aborts with ``CauseExplicit``. ``StatusAborted``, depth 0, the request
       ``code`` echoed. The state returns to IDLE.
   * - ``CtrlCommit``, ``CtrlAbort``
     - IDLE
     - ``StatusError``, no effect.
   * - ``CtrlBegin``, ``CtrlCommit``, ``CtrlAbort``
     - ABORTED
     - ``StatusAborted`` with the pending cause and depth 0, no effect.
   * - ``CtrlFence``
     - any
     - As outside transactions. A transactional store counts as done once
       it is written into its line.

An asynchronous abort that is raised while a ``CtrlBegin``, ``CtrlCommit``
or ``CtrlAbort`` waits or is being accepted answers that operation with
``StatusAborted`` and the abort's cause, and the abort report is raised as
well.

Atomicity and isolation
-----------------------

* No data written by a transaction leaves the cache before its commit. The
  home node holds the value from before the transaction for each line the
  transaction wrote.
* At commit, all the transaction's stores become visible together. Every
  snoop is ordered wholly before or wholly after the commit (see `Commit and
  snoops`_), so no snoop observes part of a commit.
* At an abort, all lines the transaction wrote become invalid, the stores
  vanish, and the read and write sets are cleared, all at one clock edge.
* A transactional load either takes its value before an invalidating snoop of
  its line, and then that snoop aborts the transaction, or takes the value
  after the snoop and joins the read set with it. In particular, a load
  accepted while a snoop is about to invalidate its line misses and fetches
  the line again.
* A fill that arrives after the abort of the transaction whose load asked for
  it does not add its line to any read set.
* The first transactional store to a dirty line sends WR_CLEAN of the line
  and waits for its WB_ACK before it is written. The line stays M until then.
* Neither commit nor abort touches the SRAM macros.

Commit and snoops
-----------------

The first commit cycle is the cycle two cycles before the ``StatusOk``
response. A snoop accepted in the cycle before the first commit cycle or
later is ordered after the commit and gets the plain outcome of `Snoops`_,
with the committed data. A snoop accepted earlier is ordered before the
commit. If it conflicts, the transaction aborts and ``CtrlCommit`` answers
``StatusAborted``. From the first commit cycle on no abort is raised: a
conflict found then is resolved in favour of the commit, ``irq_i`` is
ignored, and no capacity abort is raised.

Aborts
------

A snoop conflicts when SNP_INVAL hits a line of the read set, any snoop hits
a line of the write set, or, in the adl-sig build, SNP_INVAL hits the
signature. The local transaction always loses. The cause is
``CauseConflict`` when ``req_tx`` is set and ``CauseNontxConflict`` when it
is clear. The abort takes effect at the same clock edge at which the snoop
changes the state of its line. ``abort_valid_o`` rises at most 4 cycles after
the conflicting snoop is accepted, and its SNP_RSP is sent at most 8 cycles
after.

A capacity abort (``CauseCapacity``) is raised in four cases:

* a fill can only be placed by evicting a line of the write set, or, in the
  adl-base build, of the read set,
* a fill with ``error`` set drops a transactional store,
* a fill with ``error`` set for an upgrade invalidates an S copy that is in
  the read set,
* a victim line takes its read-set mark from a transactional load in the
  cycle before it is evicted, too late to give the line up. The abort
  follows one cycle after the eviction.

Capacity is the closest existing cause for the two fill errors. The
transaction cannot complete as issued, and capacity is the cause on which
software stops retrying and takes its fallback path, which is the right
reaction to a failing line. ``FILL_ERROR`` tells the cases apart. A
transactional load answered with ``error`` does not abort the transaction
by itself, because the core sees the error.

``irq_i`` is sampled into a flop. A transaction that is in ACTIVE in the
cycle after ``irq_i`` was high aborts with ``CauseInterrupt``.

After an asynchronous abort the state is ABORTED until the core accepts the
abort report. By accepting it the core states that it presents no further
request of the aborted transaction. In ABORTED, stores are dropped, loads are
answered without joining a read set, and ``CtrlBegin``, ``CtrlCommit`` and
``CtrlAbort`` answer ``StatusAborted`` with no other effect. A store accepted
in the cycle of the abort is dropped too. The transaction still ends with
the abort report. Explicit and nesting aborts return to IDLE at once. The
cause and the code are recorded in ``LAST_ABORT``, the snooped line of a
conflict in ``LAST_ABORT_LINE`` and ``LAST_ABORT_LINE_HI``, and the abort in
its ``ABORTS`` counter.

An abort drops every clean copy whose WR_CLEAN has not been sent, except
one whose WR_CLEAN leaves in the cycle after the abort or whose data a snoop
is still reading. Those complete like a WR_CLEAN already sent (see
`Write-backs and WB_ACK`_). A read of the line that waited for a dropped copy
is sent without waiting for a WB_ACK.

Snoop outcomes with transactions
--------------------------------

These rows replace the rows of `Snoops`_ for lines in a read or write set
and for signature hits. For a snoop ordered after the commit (see `Commit and
snoops`_) the read and write sets and the signature are seen as clear, and
the plain rows apply.

.. list-table:: Snoop outcomes on read and write sets
   :header-rows: 1
   :widths: 36 16 14 14 20

   * - Line in the block
     - Snoop
     - Final state
     - Data
     - Abort
   * - W set (any state)
     - either
     - I
     - no
     - yes
   * - R set only, M
     - SNP_INVAL
     - I
     - yes, from the line
     - yes
   * - R set only, E or S
     - SNP_INVAL
     - I
     - no
     - yes
   * - R set only
     - SNP_SHARED
     - as outside transactions
     - as outside transactions
     - no
   * - present outside both sets, signature hit (adl-sig)
     - SNP_INVAL
     - I
     - as outside transactions
     - yes
   * - absent, signature hit (adl-sig)
     - SNP_INVAL
     - I
     - from a write-back entry if one exists
     - yes
   * - absent, signature hit (adl-sig)
     - SNP_SHARED
     - S
     - from a write-back entry if one exists
     - no

A W line is answered invalid without data because the home node, or a
write-back entry, holds its value from before the transaction.

A transactional load that has looked up its line but not yet set R counts as
a read of the line, and a transactional store on its way into its line counts
as a write. A snoop that meets such a store on an M line outside the write
set, whose clean copy has not been acknowledged, is answered invalid with the
line's data, and the transaction aborts.

Read sets beyond the cache (adl-sig)
------------------------------------

In the adl-sig build a read-set line may be evicted. Its address is inserted
into the signature. A dirty read-set victim is written back with WR_CLEAN, not
WR_BACK, so that the directory keeps this block as owner and a later write by
another core still snoops it. An SNP_SHARED that hits the signature is
answered S, so that the directory keeps this block as a sharer for the same
reason. A signature false positive therefore only causes extra snoops or a
needless abort. The signature is cleared at the end of the second commit
cycle and at the abort edge. A line evicted in the cycle of that clear
belongs to the transaction that ends and is not inserted.

Registers
=========

APB3 access
-----------

The register port is APB3 on ``clk_i`` with a 12-bit address. Registers are 32
bits at word offsets from 0x000. ``pready_o`` is high in each access phase
from edge 2 after reset, so there are no wait states. ``prdata_o`` and
``pslverr_o`` are valid in the access phase. They are driven from flops: the
address is decoded in the setup phase and registered for the access phase,
so neither depends on an input in the same cycle. ``pslverr_o`` is set for an
address that is not in the map, an address whose two low bits are not zero,
and a write to a read-only register. An access with an error has no effect,
and a read with an error returns 0. Reads have no side effects. Writes to
reserved bits are ignored, and reserved bits read 0.

.. list-table:: APB3 signals
   :header-rows: 1
   :widths: 20 8 12 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``psel_i``
     - in
     - 1
     - Select.
   * - ``penable_i``
     - in
     - 1
     - Access phase.
   * - ``pwrite_i``
     - in
     - 1
     - Write when high.
   * - ``paddr_i``
     - in
     - 12
     - Byte address.
   * - ``pwdata_i``
     - in
     - 32
     - Write data.
   * - ``prdata_o``
     - out
     - 32
     - Read data.
   * - ``pready_o``
     - out
     - 1
     - Access complete.
   * - ``pslverr_o``
     - out
     - 1
     - Access error.

Register map
------------

The C header ``sw/adl_regs.h`` gives the same map as offsets, masks,
shifts, access types and reset values. Each counter is 32 bits, saturates at
0xFFFF_FFFF, is cleared by reset and by ``CONTROL.CLEAR_COUNTERS``, and is
read-only.

.. list-table:: Register map
   :header-rows: 1
   :widths: 10 20 8 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x4144_4C10
     - [31:8] 0x41444C ("ADL"), [7:4] major and [3:0] minor version
       (release 1.0).
   * - 0x004
     - ``BUILD``
     - RO
     - per build
     - [0] ``SIG_ENABLE`` (1 in adl-sig), [7:4] ``WAYS_LOG2``, [11:8]
       ``SETS_LOG2``, [15:12] ``LINE_LOG2``, [19:16] ``MSHRS``, [23:20]
       ``MAX_NESTING``, taken from ``Cfg``. adl-base reads 0x0078_6630 and
       adl-sig 0x0078_6631.
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - [0] ``TX_ACTIVE``, 1 in ACTIVE and 0 in IDLE, COMMIT and ABORTED.
       [6:4] ``DEPTH``, the transaction depth.
   * - 0x00C
     - ``CONTROL``
     - RW
     - 0
     - [0] ``CLEAR_COUNTERS``. Writing 1 clears all counters. Reads 0.
       ``LOADS``, ``STORES``, ``DATA_ENABLES``, ``TAG_ENABLES``,
       ``MSHR_BUSY`` and ``STORE_DROPS`` count an event one cycle after it,
       so the clear drops the events of the cycle before its write and keeps
       those of its own cycle.
   * - 0x010
     - ``FILL_ERROR``
     - RW1C
     - 0
     - [0] ``FLAG``, set by every fill with ``error``. Sticky, cleared by
       writing 1. A new error in the cycle of the write keeps it set.
   * - 0x014
     - ``LAST_ABORT``
     - RO
     - 0
     - [2:0] ``CAUSE``, [15:8] ``CODE`` of the last abort. ``CODE`` is the
       request code of an explicit abort and 0 otherwise.
   * - 0x018
     - ``LAST_ABORT_LINE``
     - RO
     - 0
     - Line address bits [31:0] (PA[37:6]) of the snoop that caused the
       last abort when its cause was a conflict, else 0.
   * - 0x01C
     - ``LAST_ABORT_LINE_HI``
     - RO
     - 0
     - [5:0] line address bits [37:32] (PA[43:38]).
   * - 0x020 + 4 × (cause − 1)
     - ``ABORTS_<cause>``
     - RO
     - 0
     - Aborts per cause, at 0x020 (``CONFLICT``), 0x024 (``CAPACITY``),
       0x028 (``EXPLICIT``), 0x02C (``NESTING``), 0x030
       (``NONTX_CONFLICT``) and 0x034 (``INTERRUPT``).
   * - 0x038
     - ``COMMITS``
     - RO
     - 0
     - Outermost commits, counted in the second commit cycle.
   * - 0x03C
     - ``LOADS``
     - RO
     - 0
     - Loads accepted.
   * - 0x040
     - ``STORES``
     - RO
     - 0
     - Stores accepted.
   * - 0x044
     - ``DATA_ENABLES``
     - RO
     - 0
     - Data-macro enables, summed over the eight ways each cycle. A read-
       modify-write counts two.
   * - 0x048
     - ``TAG_ENABLES``
     - RO
     - 0
     - Tag-macro enables, summed over the two copies each cycle.
   * - 0x04C
     - ``GATED_CYCLES``
     - RO
     - 0
     - Cycles in which the read/write-set clock is enabled.
   * - 0x050
     - ``STORE_DROPS``
     - RO
     - 0
     - Store-buffer entries dropped by fill errors. Stores merged into one
       entry count once.
   * - 0x054
     - ``FILL_ERRORS``
     - RO
     - 0
     - Fills received with ``error`` set.
   * - 0x058
     - ``MSHR_BUSY``
     - RO
     - 0
     - Allocated MSHRs, summed over cycles. An MSHR counts from its
       allocation, before its REQ, until it is freed after its COMP_ACK, so
       each cycle adds at least the number of reads between REQ and
       COMP_ACK. Divided by ``CYCLES`` it gives the average occupancy.
   * - 0x05C
     - ``CYCLES``
     - RO
     - 0
     - Clock cycles since reset or the last counter clear.

Offsets from 0x060 to 0xFFC are not mapped.
