======================
Inyoite-DCOH interface
======================

Inyoite-DCOH (``iny_dcoh``) is a CXL.cache device coherence agent. Four AXI4
engine ports read and write host memory through a 16-way cache of host lines,
and the block keeps that cache coherent with one host over the D2H and H2D
channels of CXL.cache. The link layer, its clock crossing, CXL.io and CXL.mem
sit outside the block. Message opcodes and GO states are enums of
``iny_pkg``, and the link layer maps them to the CXL field encodings.

At the ports the block does the following:

- It splits AXI bursts into 64-byte line operations, serves hits from the
  cache and sends one D2H request per miss, write or flush.
- It answers every snoop on D2H Rsp, with the line on D2H Data when the
  answer forwards data.
- It sends write data on D2H Data when the host pulls it.
- It logs errors, counts events and runs the whole-cache flush under APB
  control.

The behaviour of the two reference documents ("CXL.cache H2D message set" and
"CXL.cache Bogus data in the evict/snoop race") is implemented as they
describe it. Where they leave a choice open, this document decides.

Builds
------

The top module has no parameters. A build is chosen by a define read in
``iny_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 30 24 24 22

   * - item
     - full build
     - ``INY_CACHE_256K``
     - ``INY_FORMAL``
   * - cache
     - 1 MiB, 1024 sets
     - 256 KiB, 256 sets
     - 16 KiB, 16 sets
   * - ways
     - 16
     - 16
     - 16
   * - tag and data banks
     - 4
     - 4
     - 4
   * - sets per bank
     - 256
     - 64
     - 4
   * - read trackers
     - 256 (64 per bank)
     - 256 (64 per bank)
     - 4 (1 per bank)
   * - write trackers
     - 80
     - 80
     - 6
   * - write CQIDs
     - 64
     - 64
     - 4
   * - snoop trackers
     - 64
     - 64
     - 4
   * - CLFlush trackers
     - 4
     - 4
     - 4
   * - replay entries per bank
     - 16
     - 16
     - 16
   * - read reorder buffer per port
     - 128 lines
     - 128 lines
     - 128 lines

The ``INY_CACHE_256K`` build is the layout build. The ``INY_FORMAL`` build
keeps the port list and exists for the unit proofs. Top-level tests and the
reference model run on the other two builds.

Host addresses are 52 bits. The line address ``A`` is byte address bits
[51:6], 46 bits, so ``A[0]`` is byte address bit 6. We pick the bank and set
of a line as follows:

- ``bank = A[1:0] ^ A[3:2] ^ A[5:4] ^ ... ^ A[19:18]``, the XOR of the ten
  low bit pairs, so power-of-two strides up to 2^19 lines spread over the
  four banks.
- The set within the bank is ``A[9:2]`` in the full build, ``A[7:2]`` in the
  256 KiB build and ``A[3:2]`` in the formal build.

Seventeen lines with one bank and one set therefore cannot all be held at
once. The victim of an allocation is the lowest-numbered invalid way, and
otherwise a way chosen by tree pseudo-LRU among the ways that are not waiting
for a fill. Tests must accept any valid line of the set as the victim.

Clock and reset
---------------

Everything runs on ``clk`` (425 MHz target), and every port is sampled and
driven on its rising edge. ``rst_n`` is a synchronous active-low reset and
must be low for at least one rising edge. It resets the whole block, and its
effect is described in `Reset and link recovery`_.

Ports
=====

Every port below is listed once. Widths written as an enum name are the width
of that ``iny_pkg`` enum, given in `Enum encodings`_.

Clock, reset and status
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 26 8 10 56

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - Clock, 425 MHz target.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``link_up``
     - in
     - 1
     - Link layer status. See `Reset and link recovery`_.
   * - ``irq``
     - out
     - 1
     - Level interrupt from the error log.

AXI4 engine ports
-----------------

There are four AXI4 slave ports, ``p`` = 0 to 3, and each port name carries
the prefix ``s<p>_axi_`` (for example ``s0_axi_awvalid``). There are no
AxCACHE, AxPROT, AxQOS or AxREGION ports.

.. list-table::
   :header-rows: 1
   :widths: 20 8 10 62

   * - port
     - dir
     - width
     - meaning
   * - ``awvalid``
     - in
     - 1
     - Write address valid.
   * - ``awready``
     - out
     - 1
     - Write address ready.
   * - ``awid``
     - in
     - 4
     - Write ID.
   * - ``awaddr``
     - in
     - 52
     - Byte address of the first beat.
   * - ``awlen``
     - in
     - 8
     - Beats minus one.
   * - ``awsize``
     - in
     - 3
     - Bytes per beat, 2^``awsize``, at most 64.
   * - ``awburst``
     - in
     - 2
     - FIXED 0, INCR 1, WRAP 2.
   * - ``awlock``
     - in
     - 1
     - Exclusive access.
   * - ``awuser``
     - in
     - 2
     - Write class: 0 ownership, 1 weakly ordered, 2 strong uncached,
       3 flush.
   * - ``wvalid``
     - in
     - 1
     - Write data valid.
   * - ``wready``
     - out
     - 1
     - Write data ready.
   * - ``wdata``
     - in
     - 512
     - Write data. Byte lane i carries the byte at line offset i.
   * - ``wstrb``
     - in
     - 64
     - Write strobes, one per byte lane.
   * - ``wlast``
     - in
     - 1
     - Last beat of the burst.
   * - ``bvalid``
     - out
     - 1
     - Write response valid.
   * - ``bready``
     - in
     - 1
     - Write response ready.
   * - ``bid``
     - out
     - 4
     - Write response ID.
   * - ``bresp``
     - out
     - 2
     - OKAY 0 or SLVERR 2.
   * - ``arvalid``
     - in
     - 1
     - Read address valid.
   * - ``arready``
     - out
     - 1
     - Read address ready.
   * - ``arid``
     - in
     - 4
     - Read ID.
   * - ``araddr``
     - in
     - 52
     - Byte address of the first beat.
   * - ``arlen``
     - in
     - 8
     - Beats minus one.
   * - ``arsize``
     - in
     - 3
     - Bytes per beat, 2^``arsize``, at most 64.
   * - ``arburst``
     - in
     - 2
     - FIXED 0, INCR 1, WRAP 2.
   * - ``arlock``
     - in
     - 1
     - Exclusive access.
   * - ``rvalid``
     - out
     - 1
     - Read data valid.
   * - ``rready``
     - in
     - 1
     - Read data ready.
   * - ``rid``
     - out
     - 4
     - Read ID.
   * - ``rdata``
     - out
     - 512
     - Read data, the whole line in its natural byte lanes.
   * - ``rresp``
     - out
     - 2
     - OKAY 0 or SLVERR 2.
   * - ``rlast``
     - out
     - 1
     - Last beat of the burst.

D2H channels (block sends)
--------------------------

D2H Req has two lanes, ``L`` = 0 and 1.

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - port
     - dir
     - width
     - meaning
   * - ``d2h_req<L>_valid``
     - out
     - 1
     - Lane L carries a request.
   * - ``d2h_req<L>_opcode``
     - out
     - ``d2h_req_op_e``, 4
     - Request opcode.
   * - ``d2h_req<L>_cqid``
     - out
     - 12
     - Command queue ID, see `CQID map`_.
   * - ``d2h_req<L>_addr``
     - out
     - 46
     - Line address (host address bits [51:6]). 0 for CacheFlushed.
   * - ``d2h_req_ready``
     - in
     - 1
     - Ready for both lanes.
   * - ``d2h_req_credit_return``
     - in
     - 2
     - Credits returned this cycle, 0 to 2.
   * - ``d2h_rsp_valid``
     - out
     - 1
     - A snoop response.
   * - ``d2h_rsp_opcode``
     - out
     - ``d2h_rsp_op_e``, 3
     - Response opcode.
   * - ``d2h_rsp_uqid``
     - out
     - 12
     - UQID of the snoop answered.
   * - ``d2h_rsp_ready``
     - in
     - 1
     - Ready.
   * - ``d2h_rsp_credit_return``
     - in
     - 1
     - One credit returned this cycle.
   * - ``d2h_data_valid``
     - out
     - 1
     - A data message.
   * - ``d2h_data_uqid``
     - out
     - 12
     - UQID of the pull or of the snoop the data answers.
   * - ``d2h_data_data``
     - out
     - 512
     - Line data, byte i in lane i.
   * - ``d2h_data_byte_en``
     - out
     - 64
     - Byte enables.
   * - ``d2h_data_bogus``
     - out
     - 1
     - Data already sent once for this line, to be discarded by the host.
   * - ``d2h_data_poison``
     - out
     - 1
     - Data is poisoned.
   * - ``d2h_data_ready``
     - in
     - 1
     - Ready.
   * - ``d2h_data_credit_return``
     - in
     - 1
     - One credit returned this cycle.

H2D channels (block receives)
-----------------------------

H2D Rsp has two lanes, ``L`` = 0 and 1.

.. list-table::
   :header-rows: 1
   :widths: 28 8 22 42

   * - port
     - dir
     - width
     - meaning
   * - ``h2d_req_valid``
     - in
     - 1
     - A snoop.
   * - ``h2d_req_opcode``
     - in
     - ``h2d_req_op_e``, 2
     - Snoop opcode.
   * - ``h2d_req_uqid``
     - in
     - 12
     - Snoop UQID, returned on D2H Rsp and D2H Data.
   * - ``h2d_req_addr``
     - in
     - 46
     - Line address.
   * - ``h2d_req_ready``
     - out
     - 1
     - Ready.
   * - ``h2d_req_credit_return``
     - out
     - 1
     - One credit returned this cycle.
   * - ``h2d_rsp<L>_valid``
     - in
     - 1
     - Lane L carries a response.
   * - ``h2d_rsp<L>_opcode``
     - in
     - ``h2d_rsp_op_e``, 3
     - Response opcode.
   * - ``h2d_rsp<L>_cqid``
     - in
     - 12
     - CQID of the request answered.
   * - ``h2d_rsp<L>_go_state``
     - in
     - ``go_state_e``, 3
     - GO state. Read only with opcode GO.
   * - ``h2d_rsp<L>_uqid``
     - in
     - 12
     - Pull UQID. Read only with WritePull, GO_WritePull, GO_ERR_WritePull
       and Fast_GO_WritePull.
   * - ``h2d_rsp_ready``
     - out
     - 1
     - Ready for both lanes.
   * - ``h2d_rsp_credit_return``
     - out
     - 2
     - Credits returned this cycle, 0 to 2.
   * - ``h2d_data_valid``
     - in
     - 1
     - A data message.
   * - ``h2d_data_cqid``
     - in
     - 12
     - CQID of the read request.
   * - ``h2d_data_data``
     - in
     - 512
     - Line data, byte i in lane i.
   * - ``h2d_data_poison``
     - in
     - 1
     - Data is poisoned.
   * - ``h2d_data_ready``
     - out
     - 1
     - Ready.
   * - ``h2d_data_credit_return``
     - out
     - 1
     - One credit returned this cycle.

APB
---

.. list-table::
   :header-rows: 1
   :widths: 28 8 10 54

   * - port
     - dir
     - width
     - meaning
   * - ``apb_psel``
     - in
     - 1
     - Select.
   * - ``apb_penable``
     - in
     - 1
     - Access phase.
   * - ``apb_pwrite``
     - in
     - 1
     - Write.
   * - ``apb_paddr``
     - in
     - 12
     - Byte address.
   * - ``apb_pwdata``
     - in
     - 32
     - Write data.
   * - ``apb_pstrb``
     - in
     - 4
     - Write strobes.
   * - ``apb_prdata``
     - out
     - 32
     - Read data.
   * - ``apb_pready``
     - out
     - 1
     - Ready.
   * - ``apb_pslverr``
     - out
     - 1
     - Error, always 0.

Enum encodings
--------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - enum
     - bits
     - values
   * - ``d2h_req_op_e``
     - 4
     - RdShared 0, RdAny 1, RdOwn 2, RdOwnNoData 3, DirtyEvict 4,
       CleanEvict 5, CleanEvictNoData 6, WrInv 7, ItoMWr 8, WOWrInv 9,
       WOWrInvF 10, CLFlush 11, CacheFlushed 12
   * - ``d2h_rsp_op_e``
     - 3
     - RspIHitI 0, RspVHitV 1, RspIHitSE 2, RspSHitSE 3, RspSFwdM 4,
       RspIFwdM 5
   * - ``h2d_req_op_e``
     - 2
     - SnpData 0, SnpInv 1, SnpCur 2
   * - ``h2d_rsp_op_e``
     - 3
     - GO 0, WritePull 1, GO_WritePull 2, GO_WritePull_Drop 3,
       GO_ERR_WritePull 4, Fast_GO_WritePull 5, ExtCmp 6
   * - ``go_state_e``
     - 3
     - I 0, S 1, E 2, M 3, Err 4

The block never sends an encoding outside these lists. Received encodings
outside them are protocol errors (see `Illegal and late messages`_). Inside
the block each line is in one of the states I, S, E, M or P (fill pending).
The states are seen only through behaviour.

CQID map
--------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - CQID
     - user
   * - 0 to 255
     - Read trackers (RdAny, RdShared, RdOwn, RdOwnNoData). CQID[7:6] is the
       bank of the line and CQID[5:0] the tracker within the bank.
   * - 256 to 319
     - Write CQIDs (DirtyEvict, CleanEvict, CleanEvictNoData, WrInv,
       ItoMWr, WOWrInv, WOWrInvF), bound to write trackers at request issue.
   * - 320 to 323
     - CLFlush trackers.
   * - 324
     - CacheFlushed.

A CQID is used again only after its tracker has retired. A tracker retires
after its last expected H2D message, and after any pull data it owes has been
committed to D2H Data. Link recovery frees every CQID.

The full and layout builds have 80 write trackers and 64 write CQIDs (see
`Builds`_ for the formal build). A write tracker is taken when its line
operation is decided, and it is bound to a free write CQID when its request is
issued, which is no later than the first cycle the request is valid on D2H
Req. The CQID stays bound until the tracker retires, and only then can another
write-class request carry it. Which free CQID a request gets is not specified.
At most 64 write-class requests are outstanding at once, and a tracker that
holds no CQID waits for one before its request goes out. Each bank keeps
one write tracker in reserve for its victims whenever one is free, so while
those four are held at most 76 write trackers serve writes.

A write tracker whose request has not gone out still holds its line. Later
operations to the line wait for it, and a snoop of the line cancels an evict
and takes its data (see `Snoops`_). A miss whose victim is M waits for a free
write tracker, never for a free write CQID.

Channel rules
=============

Handshake
---------

A transfer happens on a rising edge of ``clk`` with valid and ready both
high. Once valid is high, valid and the payload hold until the transfer. This
applies in both directions on every channel, the AXI channels included. The
one exception is link recovery, in which the block drops its D2H valids
without a transfer (see `Reset and link recovery`_).

Two-lane channels
-----------------

D2H Req and H2D Rsp carry two lanes because the mixed load needs more than
one message per cycle on them. The rules are:

- Lane 1 is valid only while lane 0 is valid.
- Lane 0 carries the older message.
- The one ready covers both lanes, so both valid lanes transfer together.
- The receiver handles lane 0 before lane 1. Two messages for one tracker in
  one cycle are therefore legal and are taken in lane order.

Credits
-------

Each link channel carries one credit per message. The sender's credit
counter is zero after reset and after every recovery. The receiver returns
its full buffer depth once it is ready, and then one credit per freed entry.
A credit return port carries a count (0 to 2 on the two-lane channels, 0 or 1
on the others). The sender drives valid only for messages it holds a credit
for, so lane 1 needs a second credit. The receiver may still hold ready low.

As the H2D receiver the block has the following depths:

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - channel
     - depth
     - credit returned when
   * - H2D Req
     - 64
     - the snoop tracker frees, once its D2H Rsp is valid on the port and
       any data it read from the data array is valid on D2H Data. Data taken
       from a write tracker's buffer is sent by that tracker and holds no
       snoop tracker. This depends on D2H credits and has no fixed bound.
   * - H2D Rsp
     - 8
     - the message has been applied, at most 16 cycles after it transferred.
   * - H2D Data
     - 8
     - the message has been applied, at most 16 cycles after it transferred.

The block consumes every H2D Rsp and H2D Data message, legal or not. It
never waits on an outside handshake, a D2H credit or the AXI ports before it
consumes them. While the link is active, ``h2d_rsp_ready`` and
``h2d_data_ready`` are never low for more than 8 cycles in a row.

As the D2H sender the block clears its three credit counters when recovery
starts and from then on counts every ``*_credit_return`` pulse, including
pulses that arrive during the sweep. It sends nothing until the link is
active. Each counter holds up to 255 credits, so the link layer must never
have more than 255 credits outstanding to the block on one channel.

Port ordering rule
------------------

The link layer must keep this rule, and the block relies on it:

- An H2D Req is presented only after every H2D Rsp that the host sent before
  it has been accepted by the block. A snoop never overtakes an earlier GO at
  the ports.
- H2D Rsp may pass H2D Req.
- The data channels are independent of Req and Rsp.

Inside the block a snoop is looked up only after every H2D Rsp accepted in
the same cycle as the snoop, or earlier, has been applied to its tracker.
Without the port rule a snoop that overtook its GO would find no GO and
answer RspIHitI, and the install that follows would then write E or M into a
line that the host believes the device no longer holds.

A GO accepted after the snoop may or may not be seen by it. The outcome for
each case is given in `Snoops`_.

AXI behaviour
=============

Bursts and line operations
--------------------------

Each burst is split into line operations. A new line operation starts at the
first beat and at every beat whose line differs from the line of the beat
before it. Beat addresses follow AXI4:

- INCR, any length from 1 to 256 beats. The first beat may be unaligned and
  covers the bytes from its address up to the next boundary of the beat
  size. Later beats are aligned to the beat size.
- WRAP, 2, 4, 8 or 16 beats, with the address aligned to the beat size. The
  wrap boundary is the burst size (beats times bytes per beat). When the
  burst wraps back into the line it started in, that line gets a second
  line operation.
- FIXED, any length. Every beat has the same address, so the whole burst is
  one line operation. For a write, a later beat overrides earlier beats on
  the bytes it strobes. For a read, every beat returns the same line.
- Narrow beats (``AxSIZE`` below 6) fill a line over several beats. Several
  beats that fall in one line form one line operation.

Bursts that cross a 4 KiB boundary are illegal AXI. The block still splits
them per line and runs them like any other burst. A WRAP burst with an
illegal length or an unaligned address, and ``AxSIZE`` of 7, are not
supported. The block stays live and returns the number of beats asked for,
with data and response unspecified. Tests must not generate them.

For a write, the strobes of the beats of one line operation are merged into
one 64-bit byte mask, and the data under it into one line. Strobes on lanes
outside the byte range of their beat are ignored. A write line operation is
**full** when its merged mask has all 64 bits set, and **partial** otherwise.
A write line operation with no strobe set is partial.

The block may wait for the AW of a burst before it accepts its W beats, so a
master must not depend on W being taken ahead of AW. A write line operation
enters the cache only once all its W data has been accepted.

Responses
---------

- RRESP and BRESP are OKAY or SLVERR. The block never returns DECERR or
  EXOKAY.
- An exclusive access (``AxLOCK`` = 1) is performed as a normal access and
  completes with OKAY, which tells the master that the exclusive failed.
- Each R beat carries the response of its line operation. ``rlast`` marks the
  last beat of the burst.
- One B is returned per burst once every line operation of the burst has
  completed. BRESP is SLVERR if any line operation failed.
- R data on OKAY is the line as of the read's ordering point. Every beat
  carries the whole line in its natural lanes, and only the lanes inside the
  beat's byte range are AXI data.
- R data on SLVERR is the received H2D Data for GO-Err, unspecified for a
  poisoned line, and zero in every other case (timeouts, orphaned trackers,
  aborts, link not active).

Order of responses
------------------

- R bursts of one ID return in AR accept order, and B responses of one ID in
  AW accept order.
- Responses of different IDs may return in any order. R beats of different
  IDs may interleave.
- Reads and writes are independent of each other, even on one ID.

Write classes
-------------

``awuser`` gives the class of every line operation of a write burst:

.. list-table::
   :header-rows: 1
   :widths: 12 22 66

   * - awuser
     - class
     - meaning
   * - 0
     - ownership
     - The line is brought into the cache in M and written there.
   * - 1
     - weakly ordered
     - The line is written to host memory with WOWrInv or WOWrInvF.
   * - 2
     - strong uncached
     - The line is written to host memory with WrInv or ItoMWr.
   * - 3
     - flush
     - The line is flushed from every cache with CLFlush. W data is accepted
       and ignored, and the line operation counts as partial.

D2H requests per line operation
===============================

Each line operation is looked up in its bank. The table gives what is sent
for each class and each state found there, and `Completion points`_ gives
when the operation completes. "Evicted" means that the line leaves as a
victim does (see `Victims`_) and the operation waits until that evict has
finished before it goes on as if the line were I.

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - class
     - line found
     - D2H request
   * - read
     - S, E or M
     - none, the data array is read
   * - read
     - I
     - RdAny, or RdShared when ``CTRL.RD_SHARED`` is 1
   * - ownership
     - M or E
     - none, the line is written and becomes M
   * - ownership
     - S
     - the S copy is dropped without a message, then RdOwn (partial) or
       RdOwnNoData (full)
   * - ownership
     - I
     - RdOwn (partial) or RdOwnNoData (full)
   * - weakly ordered
     - S, E or M
     - evicted, then as for I
   * - weakly ordered
     - I
     - WOWrInvF (full) or WOWrInv (partial)
   * - strong
     - S, E or M
     - evicted, then as for I
   * - strong
     - I
     - ItoMWr (full) or WrInv (partial)
   * - flush
     - S, E or M
     - evicted, then as for I
   * - flush
     - I
     - CLFlush

An ownership write merges its data with the fill under its byte mask when
the line is installed, and the line is installed in M whether the GO was M
or E. A line already waiting for a fill (state P) is never used by another
operation. Such an operation waits for the tracker as described in
`Where requests meet`_.

Victims
-------

A miss that allocates takes a way (see `Builds`_). If that way holds a line,
the line leaves as follows:

- M leaves as DirtyEvict.
- E and S are dropped without a message when ``CTRL.CLEAN_VICTIM`` is 0, and
  leave as CleanEvictNoData (1) or CleanEvict (2) otherwise.

The same rule applies to the hits of weak, strong and flush writes and to the
whole-cache flush. A DirtyEvict or CleanEvict keeps the line data in its
write tracker until the host pulls it.

Allocation disabled
-------------------

With ``CTRL.ALLOC_EN`` at 0 no line operation allocates a way:

- A read that misses sends RdShared whatever ``CTRL.RD_SHARED`` holds. GO-S
  and GO-I return the data with OKAY and nothing is cached. GO-Err returns
  SLVERR.
- An ownership write that misses, or hits S, is sent as a strong write
  (ItoMWr for a full line, WrInv for a partial one). An S copy is evicted
  first under the clean victim policy.
- Hits, weak writes, strong writes and flushes behave as with allocation
  enabled.

Host answers
============

Legal answers
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - request
     - legal host answers
   * - RdAny
     - GO-M, GO-E, GO-S, GO-I or GO-Err, and one H2D Data
   * - RdShared
     - GO-S, GO-I or GO-Err, and one H2D Data
   * - RdOwn
     - GO-M, GO-E or GO-Err, and one H2D Data
   * - RdOwnNoData
     - GO-M, GO-E or GO-Err, no data
   * - DirtyEvict, ItoMWr
     - GO_WritePull or GO_ERR_WritePull
   * - CleanEvict
     - GO_WritePull or GO_WritePull_Drop
   * - CleanEvictNoData, CLFlush, CacheFlushed
     - GO-I
   * - WrInv
     - WritePull then GO-I or GO-Err, or GO_WritePull, or GO_ERR_WritePull
   * - WOWrInv, WOWrInvF
     - Fast_GO_WritePull and ExtCmp in either order, or GO_ERR_WritePull

H2D Data and the GO of a read may come in either order. GO-Err after a
WritePull on WrInv is accepted because the "CXL.cache H2D message set"
(section 2) allows GO-I or GO-Err to follow the WritePull. A GO before the
WritePull on WrInv is not legal. GO-Err after a WritePull completes the
WrInv with SLVERR and logs class GO_ERR. On WOWrInv and WOWrInvF a
GO_ERR_WritePull that follows an ExtCmp is taken as the pull, and the write
completes with SLVERR. Once Fast_GO_WritePull has arrived, only ExtCmp is
expected.

GO on a read
------------

The tracker waits for both the GO and the data (the GO alone for
RdOwnNoData), then installs the line:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - GO
     - result
   * - M, E, S
     - The line is installed in that state and the read returns OKAY (SLVERR
       if the data is poisoned). An ownership write is merged in and the line
       is installed in M.
   * - I
     - The read returns the data with OKAY, or SLVERR if it is poisoned, and
       the line is not cached.
   * - Err
     - The read returns the data with SLVERR and the line is not cached. An
       ownership write completes with SLVERR. Class GO_ERR is logged.

H2D Data with poison set is logged (class POISON_RECEIVED) and, when the
line is cached, installed poisoned. An AXI read of a poisoned line returns
SLVERR, and a poisoned line leaves the block with ``d2h_data_poison`` set, on
evict and on snoop data alike. A partial ownership write into a poisoned line
completes with OKAY and the line stays poisoned. A full-line write replaces
the line and clears the poison.

Pulls and D2H Data
------------------

A pull (WritePull, GO_WritePull, GO_ERR_WritePull, Fast_GO_WritePull) makes
the tracker send its data once on D2H Data with these fields:

- ``d2h_data_uqid`` is the UQID of the pull message.
- ``d2h_data_byte_en`` is the merged byte mask for WrInv and WOWrInv, and all
  ones for every other request. Bytes whose enable is 0 carry unspecified
  data.
- ``d2h_data_bogus`` follows the rule in `Bogus`_. It is 0 for every request
  other than DirtyEvict and CleanEvict.
- ``d2h_data_poison`` is set when the data is poisoned. With
  ``d2h_data_poison`` set the data is unspecified.

GO_ERR_WritePull still sends the data. The write it belongs to completes with
SLVERR, and class GO_ERR_WRITEPULL is logged. On a DirtyEvict nothing else
happens. GO_WritePull_Drop on a CleanEvict sends no data and retires the
tracker.

A weak or strong write may complete, and return its B, before its pull data
has left the block.

Illegal and late messages
-------------------------

The block checks every H2D Rsp and H2D Data against the tracker its CQID
names. A message that fails the check is illegal. It is dropped and logged,
and it leaves the tracker exactly as it was. The tracker still completes on a
later legal answer, or times out (see `Timeouts`_), so an illegal message
never loses a dirty line or a partial write.

GO_WritePull_Drop is legal only on CleanEvict. On a busy tracker of any other
request (RdAny, RdShared, RdOwn, RdOwnNoData, CLFlush, CacheFlushed,
DirtyEvict, CleanEvictNoData, WrInv, ItoMWr, WOWrInv, WOWrInvF) it is an
illegal drop and logs class ILLEGAL_DROP, whatever answers the tracker has
already received. No data is sent and the tracker keeps waiting for its legal
answers. With ``TIMEOUT_TICK`` at 0 such a tracker waits until a legal
answer, a link-down or a reset, and so does every operation parked on it.

Every other illegal message logs class ILLEGAL_MESSAGE:

- a CQID above 324,
- a CQID whose tracker is free, whatever the opcode (GO_WritePull_Drop
  included),
- a write CQID (256 to 319) that is bound to no write tracker, whatever the
  opcode, which includes every write CQID whose last tracker has retired,
- an opcode or GO state that the request does not allow (see `Legal
  answers`_), or one the tracker does not expect at that point, such as a
  second GO, a second H2D Data, H2D Data for RdOwnNoData or for any write
  tracker, ExtCmp after GO_ERR_WritePull, or GO_WritePull_Drop on a
  CleanEvict that has already had its GO_WritePull or GO_WritePull_Drop,
- an opcode or GO state outside the enum encodings.

Both classes log the CQID and the line of the busy tracker it names. A free
tracker, an unbound write CQID, a CQID above 324 and CacheFlushed give
address 0. The line of a read tracker is looked up after the check, at most
16 cycles after the message is accepted. If the tracker has been allocated
again between the check and the lookup, the event is logged with address 0
and ``LINE_UNKNOWN`` set in ``ERR_FIRST_CLASS``. So a tracker allocated again
within 16 cycles after the message may log either its line or
``LINE_UNKNOWN``, and one that is not is always logged with its line.
Allocation is never held back for the lookup.

The H2D input logs its events in the order the messages were accepted, and
messages accepted in one cycle in the order H2D Rsp lane 0, H2D Rsp lane 1,
H2D Data. It holds eight events, and an illegal message that finds it full is
neither logged nor counted. Messages for a bound write CQID are judged and
logged by the write trackers, not by the H2D input.

An H2D Req whose opcode is not SnpData, SnpInv or SnpCur is dropped without
a response and logged with its UQID. Its credit is returned.

A tracker that times out is orphaned (see `Timeouts`_). Late messages for an
orphaned tracker are legal and are handled as usual, except that nothing more
is returned on AXI.

Snoops
======

Each accepted H2D Req takes a snoop tracker, and H2D Req credits equal the
free snoop trackers. The snoop is looked up in its bank ahead of AXI traffic
and is answered from the first row below that matches in its lookup (S3).

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - found
     - answer
   * - write tracker with a DirtyEvict whose request has not been issued
     - The evict is cancelled and its tracker retires without a message.
       RspIFwdM with the buffered data.
   * - write tracker with a CleanEvict or CleanEvictNoData whose request has
       not been issued
     - The evict is cancelled and its tracker retires without a message.
       RspIHitSE.
   * - write tracker with an issued DirtyEvict whose data has not been
       committed to a pull (pull not yet received, or received and not yet
       committed) and has not left for an earlier snoop
     - RspIFwdM with the buffered data. The tracker's data-left flag is set.
   * - write tracker with an issued CleanEvictNoData, or an issued CleanEvict
       whose data has not been committed
     - RspIHitSE, no data.
   * - any other write tracker, a CLFlush tracker, or an evict whose data is
       already committed to its pull or has already left for an earlier snoop
     - RspIHitI. The block gave the line up with the first answer, so a later
       snoop finds it invalid.
   * - read tracker that has received its GO
     - The snoop waits for the install and is then looked up again. It is
       answered from the installed state.
   * - read tracker without a GO
     - RspIHitI (the line is I or P).
   * - line in M
     - SnpInv and SnpCur: RspIFwdM, line to I. SnpData: RspSFwdM, line to S.
   * - line in E
     - SnpInv: RspIHitSE, line to I. SnpData: RspSHitSE, line to S.
       SnpCur: RspVHitV, line stays E.
   * - line in S
     - SnpInv: RspIHitSE, line to I. SnpData: RspSHitSE, line stays S.
       SnpCur: RspVHitV, line stays S.
   * - line in I
     - RspIHitI.

The tracker rows apply whatever the snoop opcode. They also apply to
orphaned trackers. A snoop that waits on a read tracker waits until its H2D
Data arrives or until link recovery.

A snoop answer that forwards data sends one D2H Data message with the snoop's
UQID, ``d2h_data_bogus`` 0, ``d2h_data_byte_en`` all ones and
``d2h_data_poison`` set when the line is poisoned, in which case the data is
unspecified. The D2H Rsp is sent without waiting for that data or for any
pull, and the D2H Rsp and D2H Data of one snoop may go out in either order. A snoop never waits on a GO_WritePull.

Snoop latency
-------------

The latency of a snoop runs from the cycle its H2D Req transfers to the
first cycle its D2H Rsp is valid. Only cycles in which the block holds a
D2H Rsp credit and ``d2h_rsp_ready`` is high count, and the first such
cycle after one that does not count is not counted either, because a
response offered but not taken is held and goes out next. Each line belongs
to one of four banks, the XOR of the ten 2-bit fields of line address bits
[19:0], and each bank looks up one snoop per cycle. The bounds below assume
that the bank's data queue is not full.

A snoop belongs to one of two classes:

- **Fast**: answered from its first lookup. A snoop is always in this class
  unless its line has a fill that has received its GO and is not yet
  installed.
- **Waiting**: it parked and was looked up again after its wake. Today a
  snoop parks only on a read tracker that has received its GO, and the wake
  is the cycle in which the install of that line retires the tracker (S3).

Each bank takes snoops ahead of every other operation, a new snoop ahead of
a woken one. While a new snoop is offered to the bank, a woken snoop is
taken only on its turn: once S0 has taken 8 new snoops while a woken snoop
was ready, the next snoop slot goes to a woken snoop, and the count starts
again from 0 when a woken snoop is taken. A new snoop lets the install of
its own line go first, and an install that has waited while four snoops
were taken goes next.

D2H Rsp carries one response per cycle. It sends the oldest ready
fast-class response first, by H2D Req order, and a waiting-class response
only when no fast-class response is ready or on the waiting turn. The turn
comes once 2 fast-class responses have been sent while a waiting-class
response was ready, and it sends the oldest ready waiting-class response.
The count starts again from 0 when a waiting-class response is sent and
when recovery starts. A response offered and not taken is held until it is
taken, whatever its class.

A fast-class snoop is answered within
``L0 + k + floor((n + t) / 4) + 4 + t + u`` cycles, where:

- ``L0`` is 7 cycles: two to order the snoop behind the H2D Rsp messages
  accepted with it (the second is the bank queue), four bank stages and the
  response stage.
- ``k`` counts the snoops accepted before it that, when it is accepted, are
  either of its own bank and not yet taken by S0, or in the fast class with
  no D2H Rsp transferred. ``n`` is the number of those in its own bank.
- ``t`` is the number of woken snoops that S0 of its bank takes while it
  waits there. There is at most one per 8 new snoops taken, so ``t`` is at
  most ``1 + floor(n / 8)``.
- ``u`` is the number of waiting-class responses sent while its response
  is ready. There is at most one per 2 fast-class responses sent, so ``u``
  is at most ``1 + floor(k / 2)``.

In its bank the snoop waits one cycle for each of the ``n`` snoops ahead of
it and each of the ``t`` woken snoops, ``floor((n + t) / 4)`` cycles for the
installs those snoops let through, one for the install of its own line and
at most three while the tag-array half of its set is written. At D2H Rsp
each of the other ``k - n`` snoops adds at most one cycle, and each waiting
turn one more. Parked snoops add nothing but the turns ``t`` and ``u``.

With no other snoop ahead the bound is 13 cycles. It is at most 16 cycles
when ``k`` is at most 2, so a host that keeps no more than three snoops
outstanding, not counting parked ones, gets every fast-class snoop
answered within 16 cycles. A host that keeps no more than four snoops
outstanding, parked ones included, cannot supply 8 new snoops of one bank
in a row while D2H Rsp has a credit and is ready in every cycle, so ``t``
is then 0, ``u`` is at most 2 and the bound is at most 16 cycles.

A waiting-class snoop is answered within ``29 + 22 w + 3 v`` cycles of its
wake, where ``w`` is the number of woken snoops that S0 of its bank takes
after its wake and before it, and ``v`` the number of waiting-class
responses sent while its response is ready. The snoop is ready in S0 the
cycle after its wake. Before each turn S0 takes at most 8 new snoops, at
most 8 installs of their own lines, two installs that have waited while
four snoops were taken, and waits at most three cycles for the tag-array
half, so S0 takes it or one of the ``w`` within every 22 cycles. The four
bank stages and the response stage follow, and at D2H Rsp each waiting turn
takes at most 3 counted cycles.

From its H2D Req the latency of a waiting-class snoop also contains the
wait for the host's H2D messages and for the install. A fill is complete
once its GO and its H2D Data have both transferred, or its GO alone for
RdOwnNoData. Each bank installs its complete fills one at a time, in the
order in which they became complete. Fills of one bank that became
complete in the same cycle go in the order of the message that completed
them: H2D Rsp lane 0, H2D Rsp lane 1, then H2D Data. Both messages reach
a read tracker two cycles after they transfer, so this order is the same
at the ports and inside the block. S0 takes a waiting install after at
most four snoops.

With room in the bank's data queue, the install of a fill leaves S3 within
``10 + 5 r`` cycles of the transfer of its last GO or H2D Data. Here ``r``
is the number of fills of the same bank that are ahead of it in that order
and have not left S3 when its last message transfers. While read trackers
of the bank have timeout installs due, one timeout install can go ahead of
each of those fills and of the fill itself, so the window grows to
``15 + 10 r`` cycles. An install that logs GO_ERR or POISON_RECEIVED is
offered to S0 only after the error events of earlier installs of the bank
have left for the error log, which takes at most 4 cycles for each event,
and the window of the fill grows by that wait, for the fill itself and for
each fill ahead of it. Until then a snoop whose lookup finds the GO parks,
so the fill counts as pending for the whole window.

A read tracker that has timed out installs its late fill only after its
timeout install. If the last message of that fill transfers before S0 has
taken the timeout install, the fill joins the order in the cycle S0 takes
it, behind the fills completed in that cycle, and its window runs from
that cycle. S0 always takes the timeout install before the SLVERR of the
operation leaves on R or B.

Bogus
-----

Bogus is 1 on pull data exactly when data for that line left the block after
the evict was issued. An evict request counts as issued once it is committed
to the D2H Req output, which is no later than the first cycle its valid is
high. An evict that has not been issued can still be cancelled by a snoop,
and then it never appears on D2H Req.

A snoop decision and the issue of the evict or the commit of its pull, for
one write tracker, never fall in the same cycle. The snoop sees either the
state before or the state after. This gives the following at the ports:

- Every dirty line reaches the host exactly once with Bogus 0.
- No evict is sent for a line that the block no longer holds.
- DirtyEvict issued, SnpInv answered RspIFwdM with data, then GO_WritePull:
  the data is sent again with Bogus 1.
- The same race where the snoop returns no data (a clean evict, or a pull
  already committed): the pull data goes out with Bogus 0.
- GO_WritePull that arrives ahead of a snoop it overtook commits first. The
  snoop then finds the data committed and answers RspIHitI.

The host never has a WritePull and a snoop active on one line at once
("CXL.cache Bogus data in the evict/snoop race", section 1.3), and the block
does not depend on it.

Bogus is only ever set on DirtyEvict and CleanEvict pull data. Snoop data and
the pull data of WrInv, ItoMWr, WOWrInv and WOWrInvF always carry Bogus 0.

CleanEvict pull data can carry Bogus 0 after the host has already taken the
line away with a snoop answered RspIHitSE, because no data left the block for
that snoop. The data is still the line's current value, since a clean line
was never written. A host should answer a CleanEvict for a line its snoop
filter no longer lists with GO_WritePull_Drop, or discard the data.

The message model of the protocol (``make rumur``) checks these rules on two
lines with both channel orders: a single writer per line, no stale or Bogus
data consumed, and every dirty line written back exactly once.

Completion and ordering
=======================

Completion points
-----------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - class
     - a line operation completes
   * - read
     - at its ordering point: the lookup (S3) for a hit, the GO for a miss
   * - ownership
     - at the lookup (S3) that hits M or E, or at the install for a miss or
       a hit in S
   * - strong
     - at GO-I, or at the GO of GO_WritePull
   * - weakly ordered
     - at ExtCmp, once both Fast_GO_WritePull and ExtCmp have arrived
   * - flush
     - at the GO-I of its CLFlush

A read returns the data of its line as of its ordering point. Each line
operation takes effect on its line as a whole, so a read sees either all or
none of the bytes of a write line operation. After the B of a write has been
returned with OKAY, every read accepted later returns the written bytes or
newer ones.

Ordered IDs
-----------

``ORDERED_IDp`` marks IDs of port ``p`` as ordered. A write of any class on an
ordered ID is held before it enters the cache until every line operation of
every weakly ordered burst whose AW was accepted earlier on the same port, on
any ID, has completed (Fast_GO_WritePull and ExtCmp both in) or has failed.
Reads are never held.

- A weak write that completes with SLVERR (GO_ERR_WritePull, recovery
  abort) has failed and no longer holds the fence. An illegal Drop changes
  nothing, so the write keeps holding the fence until its legal answers or
  its timeout.
- A weak write that has timed out counts as outstanding until its CQID is
  freed. A write held behind it completes with SLVERR at once, on every line
  operation, without any D2H message.
- Whether later writes on other IDs of the port pass a held write is free.
  Writes of one ID stay in AW order.

The scenario this serves is packet data written with WOWrInvF, followed by a
descriptor write on an ordered ID while ExtCmp is still outstanding. The
descriptor write enters the cache only after the ExtCmp of every packet line.

Where requests meet
===================

Operations on one line are ordered by their entry into the bank pipeline
(S1). The block holds at most one tracker per line, so at most one D2H
request per line is outstanding, from its D2H Req transfer until its last
H2D message. An operation that finds its line busy waits on that tracker and
is looked up again when the tracker retires. Newer operations to that line
wait behind it in arrival order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - case
     - outcome
   * - AXI operations on one line from two ports
     - The order is free. Each operation sees the line as left by the ones
       ahead of it.
   * - two writes on one line, one port, one ID
     - They take effect in AW order.
   * - two operations on one line, one port, two IDs
     - The order is free.
   * - a read and a write on one line, on any ports or IDs
     - The order is free. The read returns the line as of its ordering
       point, before or after the whole write line operation.
   * - AXI operation and snoop on one line
     - The order is free. An ownership write that gets in first makes the
       line M, and the snoop forwards the new data. A snoop that gets in
       first changes the state the AXI operation then finds.
   * - snoop and a pending evict
     - See `Snoops`_ and `Bogus`_.
   * - snoop and a pending fill
     - With the GO received, the snoop waits for the install and is answered
       from the installed state. Without it, RspIHitI.
   * - GO and snoop
     - A GO accepted in the same cycle as the snoop or earlier is always
       seen. A later GO may or may not be seen, and either outcome is
       correct.
   * - pull and snoop on one evict
     - Never decided in one cycle. Whichever comes first decides, as in
       `Bogus`_.
   * - two snoops on one line
     - The host never sends them. If it does, the second is answered from
       the state the first left, and no error is logged.
   * - operation on a line whose tracker is orphaned
     - Completes with SLVERR at once, without any D2H message. Operations
       already waiting on it do the same.
   * - whole-cache flush and AXI traffic
     - See `Whole-cache flush`_.
   * - link-down or reset and traffic
     - See `Reset and link recovery`_.
   * - trackers, replay entries or buffers full
     - The operation waits. Nothing is dropped. AXI ready may go low.
   * - every way of a set waiting for a fill
     - An operation that needs a way in that set waits until an install
       frees one.
   * - CSR write and traffic
     - See `Registers`_.

Resource rules
--------------

These rules keep the block free of deadlock and bound the snoop latency.
They are stated here because they set how full queues behave at the ports.

- H2D Rsp and H2D Data are always consumed (see `Credits`_).
- Every destination of a data-array read is reserved before the read is
  issued: the reorder-buffer slot, the write-tracker buffer at allocation,
  and the snoop data entry with the snoop tracker.
- A data-array queue entry is reserved when an operation is issued into the
  bank pipeline, and some entries are held back for snoops, so the last
  pipeline stage never waits.
- Weak writes hold at most ``WEAK_WRITE_CAP`` write trackers at once.
  Operations that wait for a write tracker use at most 8 of the 16 replay
  entries of a bank. Evicts and strong writes therefore always find write
  trackers, and reads always find replay entries.
- Snoops go ahead of installs, and both ahead of all other work in each
  bank, under the rules of `Snoop latency`_.
- On D2H Data, snoop data goes ahead of pull data. While pull data waits, at
  most ``SNOOP_DATA_BOUND`` snoop-data messages are granted in a row before
  one pull-data message is granted.

Errors
======

Data array ECC
--------------

The data array keeps SECDED per 64-bit word.

- A single-bit error is corrected and counted (class ECC_CORRECTED). The
  array is not rewritten unless the operation writes the line anyway.
- A double-bit error makes the data read poisoned (class
  ECC_UNCORRECTABLE). An AXI read returns SLVERR, and data that leaves for the
  host carries ``d2h_data_poison``. A partial write merged into such a line
  stores it poisoned.
- Both classes count once per line read, whatever the number of words hit.
  Every such read is counted, also when all four banks find an error in the
  same cycle and keep doing so cycle after cycle. A count stops only at the
  saturation value of its ``ERR_COUNT`` register.
- A line stored poisoned (from H2D Data, or by a partial write into a line
  with a double-bit error) counts in neither class when it is read.

Error handling summary
----------------------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - event
     - effect
   * - poisoned H2D Data
     - Installed poisoned, see `GO on a read`_.
   * - GO-Err
     - Data returned with SLVERR and not cached, see `GO on a read`_.
   * - GO_ERR_WritePull
     - Data still sent. The write completes with SLVERR.
   * - illegal GO_WritePull_Drop
     - Dropped, tracker unchanged, see `Illegal and late messages`_.
   * - other illegal H2D message
     - Dropped, tracker unchanged, see `Illegal and late messages`_.
   * - timeout
     - Tracker orphaned, see `Timeouts`_.
   * - recovery
     - Every tracker aborted, see `Reset and link recovery`_.

Every event is recorded in the error log described under `Registers`_. The
first error is kept with its class, ID and address, each class has a count,
and each class sets its bit of ``IRQ_STATUS``.

Timeouts
--------

With ``TIMEOUT_TICK`` nonzero a tick is generated every ``TIMEOUT_TICK``
cycles. Each read, write and CLFlush tracker and the CacheFlushed request has
an age that is cleared at allocation and counts ticks. The tracker times out
when its age reaches 8 ticks, between 7 and 8 tick periods after allocation.
Allocation falls between the AXI address handshake and the first cycle the
request is valid on D2H Req, so a test can expect the timeout no earlier than
``7 * TIMEOUT_TICK`` cycles after the address handshake and no later than
``8 * TIMEOUT_TICK + 16`` cycles after the request first shows valid. Writing
0 stops the ticks and the ages hold. Snoop trackers never time out.

A tracker that times out is orphaned and class TIMEOUT is logged:

- Its AXI line operation completes with SLVERR, and so does every operation
  waiting on it.
- Its CQID and its way stay reserved until the message it was waiting for
  arrives or until link recovery.
- A late GO and H2D Data on a read tracker are installed in the GO state as
  usual, because a late GO-M can carry the only current copy of the line.
  Only the AXI response is suppressed, since it was already given. GO-I and
  GO-Err free the way.
- For RdOwn and RdOwnNoData the write data is kept until the GO and merged in
  at the install, so the write takes effect even though it was answered with
  SLVERR.
- A late pull on a write tracker sends the data as usual.
- A write held by the ordered-ID fence behind an orphaned weak write
  completes with SLVERR without being issued.
- A whole-cache flush that finds an orphaned tracker ends with an error (see
  `Whole-cache flush`_).

The operations that fail are fixed when the tracker is orphaned. A read or
CLFlush tracker is orphaned on its eighth tick, and a write tracker when its
timeout is answered, a few cycles before its TIMEOUT is logged. At that
moment every AXI line operation waiting in the bank for the tracker is
bound to fail, and so is every operation of the line waiting behind one of
them, because operations of a line keep their order. They complete with
SLVERR whatever happens to the tracker afterwards. A snoop can still cancel
an orphaned evict that has not gone out, and a late answer can retire the
tracker, but neither lets those operations complete with OKAY.

An operation of the line that enters the bank after the orphaning completes
with SLVERR only if it finds the tracker still orphaned. Once a snoop has
cancelled the tracker, or its last message has retired it, such an
operation proceeds as usual, even while operations bound to fail are still
waiting ahead of it.

Write trackers age from allocation whether or not they hold a CQID. One that
times out before its request has gone out is orphaned like any other: its AXI
line operation and every operation waiting on it complete with SLVERR, and
TIMEOUT is logged with ID 4095. It keeps its line data and still sends its
request once it is bound to a CQID, so the data of a DirtyEvict reaches the
host exactly once. Until then a snoop of the line can still cancel it and take
its data, and the snoop is answered as for any evict that has not been issued
(see `Snoops`_).

As an example, take a host that stops answering write-class requests but
still answers reads. All 64 write CQIDs time out and stay reserved. A read
miss whose victim X is M then takes a spare write tracker for the DirtyEvict
of X, which cannot go out. That tracker times out 7 to 8 tick periods after
allocation, and from then on every read of X completes with SLVERR instead of
waiting behind it.

Write trackers answer their timeouts through two lanes shared with
retirement, and the TIMEOUT events leave through a queue that takes one a
cycle. When several write trackers time out on one tick, the bound of
``8 * TIMEOUT_TICK + 16`` cycles therefore grows by two cycles for every
other write tracker that times out on that tick, up to
``8 * TIMEOUT_TICK + 174`` cycles when all 80 do. It holds while the host
sends no illegal write-class H2D Rsp, because logging those delays the
TIMEOUT events. A write tracker that has not issued its request counts from
its allocation, which comes no later than the D2H Req of the read or
ownership miss that chose it as the victim. A weak or strong write allocates
its tracker after all its W data has been accepted, with no event at the
ports.

Read trackers of one bank answer their timeouts one after the other, lowest
CQID first, and alternate with the installs of complete fills of that bank.
When several read trackers of one bank time out on one tick, the bound of
``8 * TIMEOUT_TICK + 16`` cycles therefore grows by 14 cycles for every
other read tracker of the same bank that times out on that tick, up to
``8 * TIMEOUT_TICK + 898`` cycles when all 64 do. The growth covers one fill install and up to four snoops
ahead of each install, and holds while the bank's data queue has room and
the fills of that bank carry neither GO-Err nor poison, because logging
those delays the TIMEOUT events.

Reset and link recovery
=======================

Reset and link-down run one recovery sequence:

1. The D2H queues are emptied. D2H valids drop, messages not yet transferred
   are discarded, and the D2H credit counters are cleared.
2. Every tracker is aborted. AXI line operations in flight complete with
   SLVERR. DirtyEvict data not yet sent, and the pull data not yet sent of
   a strong or weak write that returned OKAY, is lost and counted once per
   line (class DIRTY_LOST). Snoops in flight are dropped without an answer.
3. The state array is swept to I. Each M line found is lost and counted
   the same way. The sweep takes about 256 cycles in the full build and 64
   in the 256 KiB build, and never more than 1024. After a link-down, each
   M line adds up to one cycle, because every lost line is reported on its
   own, so a bank whose lines are all M takes up to 1024 + 4096 cycles.
4. When the sweep ends, the AXI ports open. ``STATUS.RECOVERY`` reads 1 from
   the start of recovery until here.
5. The link becomes active at the first rising edge of ``link_up`` (sampled
   low, then high) seen after the sweep began, or at the end of the sweep if
   the edge came during it. At that point the block returns its H2D credits
   (64 Req, 8 Rsp, 8 Data) and coherent traffic starts.

From the start of recovery to the end of the sweep no AXI port accepts a
transfer (AR, AW and W ready low) and no credit is returned. R and B of
aborted operations may still be sent. The H2D readies stay low until the
link is active.

After the sweep and until the link is active, every AXI line operation
completes with SLVERR without any D2H message, and reads return zero data.
The outcome is decided by the cycle of the burst's address handshake, not by
the time its line operations reach the cache, so a burst accepted before
activation fails even when it is looked up afterwards. Only a burst whose
address handshake falls in the window given under `Recovery timing`_ may
take either outcome.

A burst whose address handshake comes before the first cycle of recovery
after a link-down completes with SLVERR on every line operation that has not
completed by that cycle. This holds however long the operation waits in its
port and however many link-downs and activations pass in that time. Lines
that completed before recovery started keep their result, so a read burst
cut by a link-down can return OKAY beats followed by SLVERR beats.

APB is open whenever ``rst_n`` is high, including during recovery and in the
first cycle after reset.

Reset
-----

``rst_n`` low clears every register and tracker. While it is low, every
valid, ready and credit-return output is 0, ``apb_pready`` is 0 and ``irq``
is 0. AXI transactions in flight are forgotten without a response, so the
engines are reset with the block or before it.

When ``rst_n`` rises, recovery starts at step 3 and counts no lost lines,
because the array holds nothing valid after a reset. With ``link_up`` held
high through the reset no rising edge is seen, so a reset of the block alone
needs the link layer to retrain (drop and raise ``link_up``). This keeps the
host from sending on credits returned before the reset. A rise of
``link_up`` counts only if ``link_up`` was sampled low in cycle R (the first
cycle with ``rst_n`` high) or later, so a rise in cycle R is not an edge.

Link-down
---------

``link_up`` falling while the link is active starts recovery at step 1. The
block then waits for the next rising edge. ``link_up`` falling while the link
is not active changes nothing, and a rising edge seen before that fall no
longer counts. A whole-cache flush running when the link goes down ends with
an error.

Recovery timing
---------------

Cycles are counted from the first cycle in which an input shows its new
value, so that cycle's rising edge of ``clk`` is the first to sample it. The
block registers ``link_up`` once.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - event
     - outputs
   * - ``rst_n`` high in cycle R
     - Recovery starts in cycle R. A D2H credit-return pulse in cycle R or
       later is counted. From R the AXI readies stay low until the ports
       open, and the H2D readies and credit returns stay low until the link
       is active.
   * - ``link_up`` low in cycle N, link active
     - Recovery starts in cycle N+1. From N+1 the D2H valids, the H2D
       readies and the AXI readies are low. The credit-return outputs are
       registered, so cycle N+1 may still carry credits for messages
       accepted before N+1. The link layer discards them with its counters.
       From N+2 no H2D credit is returned until activation. A D2H
       credit-return pulse in cycle N+1 or later is counted. A rising edge
       of ``link_up`` from cycle N+1 on counts as seen after the sweep
       began.
   * - end of the sweep in cycle E
     - E is the first cycle after the start of recovery in which an AXI
       ready is high, at most 1024 cycles after the sweep began (plus the M
       lines of the fullest bank after a link-down, see step 3). Every port
       takes an AR waiting in cycle E, and an AW waiting in cycle E unless
       AWs it accepted earlier still wait for W beats. Such an AW is taken
       after those beats.
   * - ``link_up`` high in cycle N, after the sweep began
     - The link becomes active in cycle A = N+1, or A = E when N+1 is
       earlier than E. A burst whose address handshake falls in cycles A-2
       to A+1 may take either outcome. Earlier bursts fail, and later ones
       are served.
   * - link active from cycle A
     - All three H2D readies are high in cycle A. D2H valids may rise from
       A, each on a credit the block holds.
   * - initial H2D credits
     - The credit returns start in cycle A+2 and carry the full count of
       their port every cycle until the depth is returned: 1 on Req in
       cycles A+2 to A+65, 2 on Rsp in A+2 to A+5 and 1 on Data in A+2 to
       A+9. Freed entries return their credits after that.

Whole-cache flush
=================

Writing 1 to ``FLUSH_CTRL.START`` runs these steps, with snoops served
throughout:

1. ``FLUSH_STATUS`` becomes BUSY 1, DONE 0, ERROR 0. Allocation stops,
   replays included, and new AXI line operations are held before they enter
   the cache. The AXI ports still accept transfers while their buffers have
   room. Waiting operations that hit without needing a tracker may still
   complete.
2. The flush waits until every read, write and CLFlush tracker has retired.
3. From here no AXI line operation is looked up. Every set is swept and each
   valid line is evicted (M as DirtyEvict, clean lines under the clean victim
   policy).
4. The flush waits for those evicts to retire.
5. CacheFlushed (CQID 324, address 0) is sent.
6. At its GO-I, AXI traffic resumes and ``FLUSH_STATUS`` becomes BUSY 0,
   DONE 1.

The flush ends with ``FLUSH_STATUS.ERROR`` (and class FLUSH_ERROR) when it
finds an orphaned tracker in step 2, 3 or 4 (an evict of the sweep can time
out), when CacheFlushed times out, when
the link goes down, or when it is started while the link is not active. It
then sends no CacheFlushed (or no more messages), sets DONE with ERROR and
releases AXI traffic at once. A write to ``FLUSH_CTRL.START`` while the flush
runs is ignored.

No line is installed between the CacheFlushed request and its GO-I.

Registers
=========

The CSRs sit on an APB4 port in the ``clk`` domain. Addresses are byte
addresses on the 12-bit ``apb_paddr``, and every register is 32 bits wide and
word aligned. The port behaves as follows:

- ``apb_pready`` is high in every access phase, so each transfer takes the
  two cycles of a zero-wait-state APB access. The one exception is a
  transfer whose setup phase fell while ``rst_n`` was low. Its first access
  phase with ``rst_n`` high has ``apb_pready`` low, and it completes in the
  next cycle.
- The address is decoded in the setup phase (``apb_psel`` high,
  ``apb_penable`` low). The read data is formed from the values the registers
  take at the end of the setup phase and is registered there, so
  ``apb_prdata`` comes from a flop and is valid for the whole access phase. A
  read returns the register as it is in its access phase, including every
  write and every event up to the setup edge. Outside the access phase of a
  read, ``apb_prdata`` is unspecified.
- ``apb_pslverr`` is always 0. A read of an unmapped address returns 0, and a
  write to an unmapped address is ignored.
- ``apb_paddr[1:0]`` is ignored.
- ``apb_pstrb`` selects the bytes a write changes. A byte whose strobe is 0
  keeps its value, and for write-one-to-set or write-one-to-clear fields its
  bits count as written with 0. The one exception is ``ERR_COUNT``, where any
  write with at least one strobe set clears the whole counter. Events of
  the class in the cycle that the clear takes effect are counted after it,
  so the counter then reads the number of those events.
- Reserved bits read 0 and ignore writes.
- A write takes effect at the end of its access phase. A control change
  applies to line operations whose S3 decision comes after that edge.
  Operations already decided keep the old setting.
- The port is open whenever ``rst_n`` is high, including during recovery.

Access types in the table: RW read-write, RO read-only (writes ignored),
W1S write one to set, W1C write one to clear, WC cleared by any write.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 10 20 14 16 40

   * - offset
     - register
     - bits
     - access, reset
     - field
   * - 0x000
     - CTRL
     - [0]
     - RW, 1
     - ``ALLOC_EN``. 1 lets misses allocate a way. 0 stops allocation as
       described in `Allocation disabled`_.
   * -
     -
     - [1]
     - RW, 0
     - ``RD_SHARED``. Read opcode for a read miss, 0 RdAny, 1 RdShared.
   * -
     -
     - [3:2]
     - RW, 0
     - ``CLEAN_VICTIM``. Clean victim policy, 0 silent drop,
       1 CleanEvictNoData, 2 CleanEvict. 3 is reserved and acts as 0.
   * - 0x004
     - SNOOP_DATA_BOUND
     - [7:0]
     - RW, 4
     - ``BOUND``. Most snoop-data grants in a row on D2H Data while pull data
       is waiting. 0 acts as 1.
   * - 0x008
     - TIMEOUT_TICK
     - [23:0]
     - RW, 0
     - ``TICK``. Cycles per age tick. 0 disables tracker timeouts.
   * - 0x00C
     - WEAK_WRITE_CAP
     - [6:0]
     - RW, 32
     - ``CAP``. Most write trackers held by weak writes (WOWrInv, WOWrInvF)
       at once. 0 acts as 1 and values above 64 act as 64. A write applies
       to weak writes that enter a bank pipeline from the third cycle after
       its access phase, so weak writes already in a pipeline can still take
       trackers above a lowered cap.
   * - 0x010
     - ORDERED_ID0
     - [15:0]
     - RW, 0
     - ``MASK``. Bit i marks AXI ID i of port 0 as ordered.
   * - 0x014
     - ORDERED_ID1
     - [15:0]
     - RW, 0
     - Same for port 1.
   * - 0x018
     - ORDERED_ID2
     - [15:0]
     - RW, 0
     - Same for port 2.
   * - 0x01C
     - ORDERED_ID3
     - [15:0]
     - RW, 0
     - Same for port 3.
   * - 0x020
     - FLUSH_CTRL
     - [0]
     - W1S, 0
     - ``START``. Writing 1 starts a whole-cache flush. Reads 0. Ignored
       while ``FLUSH_STATUS.BUSY`` is 1.
   * - 0x024
     - FLUSH_STATUS
     - [0]
     - RO, 0
     - ``BUSY``. A flush is running.
   * -
     -
     - [1]
     - RO, 0
     - ``DONE``. The last flush has ended. Cleared when a flush starts.
   * -
     -
     - [2]
     - RO, 0
     - ``ERROR``. The last flush ended with an error. Cleared when a flush
       starts.
   * - 0x028
     - PERF_CTRL
     - [0]
     - W1S, 0
     - ``CLEAR``. Writing 1 clears all six PERF counters in the next cycle.
       Reads 0.
   * - 0x030
     - STATUS
     - [0]
     - RO, 1
     - ``RECOVERY``. The recovery sweep is running.
   * -
     -
     - [1]
     - RO, 0
     - ``LINK_ACTIVE``. The link is active and coherent traffic runs.
   * -
     -
     - [2]
     - RO, pin
     - ``LINK_UP``. The ``link_up`` pin, registered once.
   * - 0x034
     - ORPHAN_COUNT
     - [8:0]
     - RO, 0
     - ``COUNT``. Trackers now orphaned by a timeout: read, write and
       CLFlush trackers and the CacheFlushed request. An orphan leaves the
       count when its late message arrives, when a snoop cancels it, or at
       recovery.
   * - 0x040
     - ERR_FIRST_CLASS
     - [3:0]
     - RO, 0
     - ``CLASS``. Class number of the first error.
   * -
     -
     - [8]
     - RO, 0
     - ``ID_IS_UQID``. 1 when ``ID`` holds a UQID, 0 for a CQID.
   * -
     -
     - [9]
     - RO, 0
     - ``LINE_UNKNOWN``. 1 when the first error is an illegal H2D message
       for a read tracker that was allocated again before its line was
       looked up. The address then reads 0.
   * -
     -
     - [27:16]
     - RO, 0
     - ``ID``. CQID or UQID of the first error, 0 when the class has none.
   * -
     -
     - [31]
     - W1C, 0
     - ``VALID``. A first error is held. Writing 1 clears the record and
       re-arms it for the next error.
   * - 0x044
     - ERR_FIRST_ADDR_LO
     - [31:0]
     - RO, 0
     - Host physical address bits [31:0] of the first error. Bits [5:0]
       are 0.
   * - 0x048
     - ERR_FIRST_ADDR_HI
     - [19:0]
     - RO, 0
     - Host physical address bits [51:32] of the first error.
   * - 0x050
     - IRQ_STATUS
     - [9:0]
     - W1C, 0
     - Bit n is set by every error of class n.
   * - 0x054
     - IRQ_ENABLE
     - [9:0]
     - RW, 0
     - Bit n lets ``IRQ_STATUS`` bit n drive ``irq``.
   * - 0x060
     - ECC_INJECT_CTRL
     - [0]
     - W1S, 0
     - ``ARM``. Writing 1 arms a one-shot injection into the next data-array
       line write that matches. The bit reads 1 until that write, then 0.
       Writing 0 has no effect, and a write with ``ARM`` at 1 while armed
       changes nothing.
   * -
     -
     - [1]
     - RW, 0
     - ``TWO_BITS``. 0 flips ``BIT_A`` only, 1 flips ``BIT_A`` and
       ``BIT_B``.
   * -
     -
     - [2]
     - RW, 0
     - ``MATCH_LOC``. 0 takes the next line write in any bank. 1 takes only
       a write to ``BANK``, ``SET`` and ``WAY`` of ``ECC_INJECT_LOC``.
   * - 0x064
     - ECC_INJECT_BITS
     - [9:0]
     - RW, 0
     - ``BIT_A``. Bit of the stored line to flip. Bits 0 to 511 are data
       (word w holds bits 64w to 64w+63), and bits 512 to 575 are check
       bits (the check byte of word w is 512+8w to 512+8w+7). Values above
       575 flip nothing.
   * -
     -
     - [25:16]
     - RW, 0
     - ``BIT_B``. Second bit, flipped when ``TWO_BITS`` is 1. Equal to
       ``BIT_A`` it flips nothing more.
   * - 0x068
     - ECC_INJECT_LOC
     - [7:0]
     - RW, 0
     - ``SET``. Set within the bank (the full build uses [7:0], the 256 KiB
       build [5:0]). In the 256 KiB build SET[7:6] read 0 and ignore writes.
   * -
     -
     - [19:16]
     - RW, 0
     - ``WAY``.
   * -
     -
     - [25:24]
     - RW, 0
     - ``BANK``.
   * - 0x080 + 4n
     - ERR_COUNT0 .. ERR_COUNT9
     - [31:0]
     - WC, 0
     - Errors of class n. Saturates at 0xFFFFFFFF.
   * - 0x0C0
     - PERF_LOOKUPS
     - [31:0]
     - RO, 0
     - AXI line operations looked up, counted at their first lookup (S3).
       Later lookups of the same operation are not counted.
   * - 0x0C4
     - PERF_HITS
     - [31:0]
     - RO, 0
     - Lookups that found the line in S, E or M.
   * - 0x0C8
     - PERF_MISSES
     - [31:0]
     - RO, 0
     - Lookups that found the line in I or P. HITS plus MISSES equals
       LOOKUPS.
   * - 0x0CC
     - PERF_SNOOPS
     - [31:0]
     - RO, 0
     - H2D Req messages accepted, illegal ones included.
   * - 0x0D0
     - PERF_EVICTIONS
     - [31:0]
     - RO, 0
     - Valid lines removed by the block itself: victims, the hits of weak,
       strong and flush writes, S copies dropped by ownership writes and
       lines evicted by the whole-cache flush. Snoops and recovery do not
       count.
   * - 0x0D4
     - PERF_PULLS
     - [31:0]
     - RO, 0
     - D2H Data messages transferred for a pull, Bogus ones included.

``irq`` is the registered OR of ``IRQ_STATUS & IRQ_ENABLE`` and is a level.
When an error event and a W1C write hit the same status bit in one cycle, the
event wins and the bit stays set.

Error classes
-------------

.. list-table::
   :header-rows: 1
   :widths: 8 26 16 50

   * - class
     - name
     - ID
     - event
   * - 0
     - ECC_CORRECTED
     - not logged
     - A data-array read of a line found at least one 64-bit word with a
       single-bit error and none with a double-bit error. Counted once per
       line read.
   * - 1
     - ECC_UNCORRECTABLE
     - none
     - A data-array read found a double-bit error in some word of a line.
       Counted once per line read. Reads of a line stored poisoned count in
       neither class 0 nor class 1.
   * - 2
     - POISON_RECEIVED
     - CQID
     - H2D Data accepted with ``h2d_data_poison`` set.
   * - 3
     - GO_ERR
     - CQID
     - GO with state Err on a read tracker (RdAny, RdShared, RdOwn,
       RdOwnNoData), or after the WritePull of a WrInv.
   * - 4
     - GO_ERR_WRITEPULL
     - CQID
     - GO_ERR_WritePull on a write tracker.
   * - 5
     - ILLEGAL_DROP
     - CQID
     - GO_WritePull_Drop on a busy tracker whose request is not CleanEvict.
       The message is dropped and the tracker is unchanged.
   * - 6
     - ILLEGAL_MESSAGE
     - CQID or UQID
     - An H2D Rsp or Data dropped because its CQID is out of range, names a
       free tracker or an unbound write CQID (any opcode, GO_WritePull_Drop
       included), or carries an opcode or GO state the tracker does not
       expect at that point. Also an H2D Req with an opcode outside
       SnpData, SnpInv and SnpCur (ID is its UQID).
   * - 7
     - TIMEOUT
     - CQID
     - A tracker reached the age limit and was orphaned. A write tracker
       that holds no CQID logs ID 4095.
   * - 8
     - DIRTY_LOST
     - none
     - An M line, or DirtyEvict data or the pull data of a completed write
       not yet sent, was discarded by recovery. Counted once per line.
   * - 9
     - FLUSH_ERROR
     - none
     - A whole-cache flush ended with ``FLUSH_STATUS.ERROR``.

``ERR_FIRST_CLASS``, ``ERR_FIRST_ADDR_LO`` and ``ERR_FIRST_ADDR_HI`` load
together on the first error seen while ``VALID`` is 0. Every class except
ECC_CORRECTED loads them, because a corrected error needs no follow-up. The
address is the line address of the tracker, snoop or line concerned. It is 0
for class 9, for an illegal H2D Rsp or Data whose CQID names no busy tracker
(an unbound write CQID among them) or names CacheFlushed, which has no line,
and with ``LINE_UNKNOWN`` (see `Illegal and late messages`_).

When errors reach the log in the same cycle, the lowest class number is
recorded. Among errors of that class, the one from the lowest source is
recorded. The sources, from lowest to highest, are:

1. the data banks 0 to 3 (ECC_UNCORRECTABLE),
2. the H2D input (illegal H2D Rsp and Data, except those for a bound write
   CQID),
3. the read trackers,
4. the write trackers,
5. the snoop trackers,
6. the whole-cache flush,
7. the CLFlush trackers, then CacheFlushed,
8. the recovery sweep of banks 0 to 3.

Each source passes at most one event per cycle to the log. Of the trackers
of one source that time out on the same tick, the first one logged has the
lowest CQID, so ``ERR_FIRST`` records it. The order of the others is not
specified.

- For read trackers the lowest CQID is taken over all four banks. A read
  tracker's TIMEOUT is logged when its timeout install enters the bank, so
  the rule holds while no other operation of those banks waits in the bank
  ahead of the timeout installs.
- For write trackers the lowest CQID is taken over the trackers that hold a
  CQID when they time out. A write tracker that holds none logs ID 4095 and
  comes after them.
- For CLFlush trackers the lowest CQID is taken over the four of them, and
  CacheFlushed comes after them.

The H2D input passes its events in the
order given in `Illegal and late messages`_, so of two illegal messages it
logs, the one accepted first, or on the lower lane in the same cycle, is
recorded. Events of different sources reach the log after internal delays
that differ, so for two events of different sources whose causes (message
accepted, tick, data read) lie within 32 cycles of each other, which one is
recorded is not specified. Causes further apart are recorded in order,
except for events that a read tracker logs when one of its installs enters
the bank, because an install can wait behind other operations of the bank.
These are the TIMEOUT of a read tracker, logged with its timeout install,
and the GO_ERR and POISON_RECEIVED of a read fill, logged with the install
of the fill, which waits for the fills ahead of it (see `Snoop latency`_).
Counts and status bits take every error that reaches the log, recorded or
not.

Targets
=======

The harness measures these targets in ``make test``:

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - scenario
     - target
   * - ``stream_rd``, four ports, 600 ns host latency, no snoops
     - at least 92% of 27.2 GB/s on H2D Data
   * - ``mixed``: every line operation is a miss that allocates a way, 60%
       are reads and 40% are ownership writes, so that 40% of the
       allocations evict an M line. The snoop rate is 10%, aimed at recently
       used lines, and host answers are drawn from 200 to 900 ns.
     - at least 80% of line rate in each data direction
   * - snoop latency, from the H2D Req transfer to the first cycle its D2H
       Rsp is valid, no fill pending, at most three snoops outstanding (see
       `Snoop latency`_)
     - at most 16 cycles
   * - snoop latency under ``mixed``, 99.9th percentile
     - at most 64 cycles

Line rate is 64 bytes per cycle at 425 MHz in each direction. With 64 write
CQIDs and host answers drawn from 200 to 900 ns, Little's law bounds D2H
write data to about 0.67 lines per cycle at best and 0.26 at the mean latency,
so the D2H half of the ``mixed`` target cannot be met at those latencies. The
harness still measures it against the target and reports it as a known
issue.

