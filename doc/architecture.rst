Inyoite-DCOH microarchitecture
==============================

Inyoite-DCOH is a CXL.cache device coherence agent. Four AXI4 engine ports read and write host memory through a
1 MiB, 16-way cache of host lines, and the agent keeps that cache coherent with one host over the CXL.cache D2H and
H2D channels. Everything runs on one clock (``clk``, 425 MHz on ASAP7) with one synchronous active-low reset
(``rst_n``). The link layer, its clock crossing, CXL.io and CXL.mem sit outside the block. What is visible at the
ports is specified in the interface specification; this note describes how the block is built.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - parameter
     - full build
     - layout build (``INY_CACHE_256K``)
     - formal build (``INY_FORMAL``)
   * - cache
     - 1 MiB, 16 ways, 1024 sets
     - 256 KiB, 16 ways, 256 sets
     - 16 sets
   * - tag banks
     - 4
     - 4
     - 4
   * - read trackers
     - 256, 64 per bank
     - 256
     - 4, 1 per bank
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

All sizes live in ``iny_pkg`` and are selected by a define, so every unit is written once.

Address mapping
---------------

A line address is bits [51:6] of the host physical address. The bank is the XOR of the ten two-bit pairs of line
bits [19:0], so power-of-two strides spread over the four banks. The set index within the bank is the next
``SetW`` bits above the lowest pair, and the tag is everything above the set index. Because the lowest pair is folded
into the bank, a line address is rebuilt from bank, set and tag by XOR-ing the bank with the fold of the other bits
(``line_of`` in the package).

Units
-----

.. code-block:: text

   AXI p0..p3 -> iny_axi_in x4 --line ops--> iny_tag (4 banks, S0..S3) --data ops--> iny_data (4 banks, SECDED)
       ^  R/B          |                      |   |   |   \                          |   |   |
       |               v done/fence            |   |   |    `-- snoop results -> iny_snp   |   `--> snoop data
       +--- iny_ord <--- completions ----------+   |   `-- alloc/lookup --> iny_wb <-- victim and write data
       |                                           `-- alloc/lookup/install --> iny_mshr (fill buffer)
       +<-------------------- return network (read data, installs) --------------------+
   H2D Req -> iny_snp      H2D Rsp, Data -> iny_h2d_in -> iny_mshr / iny_wb / iny_maint
   iny_mshr, iny_wb, iny_snp, iny_maint -> iny_d2h_arb -> D2H Req (2 lanes), Rsp, Data
   APB -> iny_maint (registers, recovery sweep, error log, counters)

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``iny_axi_in``
     - One per port. Splits bursts into line operations, merges W beats and strobes per line in a 32-line write
       buffer, classifies each line (read, ownership, weak, strong, flush; full or partial), keeps a 128-line read
       reorder buffer and returns R and B in order per ID. The read side (``iny_axi_in_rd``), the write side
       (``iny_axi_in_wr``) and the fence with the bank lane queues and weak token (``iny_axi_in_lanes``) are laid
       out as separate units.
   * - ``iny_tag``
     - Four bank pipelines: arbitration, tag and state arrays, victim choice, replay buffer, and every coherence
       decision.
   * - ``iny_data``
     - Four banks of data array with SECDED per 64 bits, an in-order operation queue per bank, and the return network
       to the ports, the write-tracker buffer and the snoop data buffer.
   * - ``iny_mshr``
     - 64 read trackers per bank, CQID allocation, same-line CAM, fill buffer and installs in the order the fills
       completed.
   * - ``iny_wb``
     - 80 write trackers with a line buffer each and the 64 write CQIDs: evictions, weak and strong writes, pulls,
       Bogus, timeouts.
   * - ``iny_snp``
     - 64 snoop trackers, H2D Req credits, snoop operations into the banks, responses and snoop data.
   * - ``iny_ord``
     - Completion counting per write burst and the ordered-ID fence per port.
   * - ``iny_d2h_arb``
     - Credit counters and output stages for the two-lane D2H Req, D2H Rsp and D2H Data.
   * - ``iny_h2d_in``
     - H2D Rsp (two lanes, ``iny_h2d_rsp``) and H2D Data (``iny_h2d_data``) buffers, credits, CQID demultiplexing
       with the write CQID table and legality checks, and the error lane with the read-tracker line copies
       (``iny_h2d_err``).
   * - ``iny_maint``
     - APB registers, the recovery sweep and link status, the error log and interrupt (``iny_maint_log``), and
       counters.

Every unit boundary is a SystemVerilog interface with modports (``rtl/if``). Boundaries that have one lane per port
or per bank carry arrays indexed by port or bank, and each port instance drives only its own lane. RAMs sit behind
three wrappers, ``iny_sram_1p`` (one port, no mask), ``iny_sram_1p_reg`` (one port, with the request given a cycle
ahead) and ``iny_rf_1r1w`` (one read and one masked write port). Under ``INY_ASAP7`` they tile the ASAP7 fakeram and
fakeregfile macros; otherwise they are behavioral models that start with random contents and return random data for
a read that the macro leaves undefined.

``iny_sram_1p_reg`` registers the enable, write and address of each macro row in a row copy of its own, so no net
drives the pins of more than one row. The data array uses it because the synthesis flow does not buffer high-fanout
nets before placement, and a single address net into 48 macros did not meet the clock. The data bank keeps its head
op in a register ahead of its queue, so the next head is known a cycle early. The request is the write held in the
merge stage, or else a read for the next head. The head is read whether or not it issues, and a read that does not
issue is repeated in the next cycle.

AXI ports
---------

Each port splits bursts into line operations on two independent paths. The read path walks AR bursts in accept
order, takes a reorder slot for every line and steers the line operation by bank. The write path merges W beats per
line in the write buffer and hands each finished line, in AW and W order, to the fence and then to its bank.

Line operation issue
^^^^^^^^^^^^^^^^^^^^

Every port has eight lane queues of four entries, a read and a write queue for each bank, and each queue head drives
its own lane into the bank's S0. The bank arbitrates its eight lanes round robin. An op that its bank holds back
(tag-half hold, no replay room, no write-tracker room, flush hold) therefore stops only the ops behind it in the same
queue. A weak write waiting for a write tracker never stops a read, and a busy bank never stops another bank. A
walker stalls only when the queue of its next op is full.

Writes of one line always reach the same bank queue, so two writes of one ID to one line enter the pipeline in AW
order. Nothing else is ordered between queues, which the interface allows.

The ordered-ID fence sits at the head of the write path, ahead of the bank queues. An ordered write waits there
while the ordering unit reports weak writes pending, while a weak op sits in a write queue of the port, or in the
cycle after a weak op was taken (it is counted in ``weak_pending`` one cycle later). Writes behind a held write wait
with it, and reads pass. When the ordering unit raises ``weak_orphaned`` for the port, the held write leaves the
fence at once without entering a bank. Its write-buffer line is freed, and the ordering unit counts it as a failed
line of its burst, which then returns SLVERR.

The ordering unit counts at most one weak issue per port and cycle. Only the write queue that holds the port's weak
token may offer a weak op, and the token passes between queues round robin when its op is taken. Other ops are not
affected.

.. list-table::
   :header-rows: 1

   * - queue
     - entries
     - filled by
     - drained by
   * - read lane, per bank
     - 4
     - the AR line walker, with a reorder slot
     - the bank's S0, lane ``2p``
   * - write lane, per bank
     - 4
     - the fence, in AW and W order
     - the bank's S0, lane ``2p + 1``

Read return
^^^^^^^^^^^

R is returned in order per ID and interleaved between IDs at burst granularity. The 128 reorder slots are handed out
from a free vector, lowest first, because slots come back in R order per ID. Each ID links its slots in AR order. The
beat walk of a burst (start offset, length, size, burst type) is written to a register file at the slot of its first
line, and copied to a register of its ID when that line becomes the head of the ID. The copy arrives one cycle after
the head moves, and a pick of the ID in that cycle takes the walk from the register-file read port. Each ID also keeps
a copy of the filled bit of its head slot, which is set by a compare of the returning slot against the 16 heads. The
ID select therefore reads no per-slot array.

The write side keeps the done bit of the head burst of each ID in the same way, so the B select reads no per-burst
array either.

An ID is ready when every line of its oldest burst has arrived, for bursts of 2 to 16 lines (``CompleteBurstMax``).
A burst of one line, or of more than 16 lines, is ready when its first line has arrived, because a long burst may not
fit in the free slots. A round-robin pick among ready IDs starts a burst, and the beat walker then returns that whole
burst before it picks again, so only a long burst can hold R on a later line. The ID whose burst has just ended is
not a candidate in that cycle, and two bursts of one ID are separated by one idle cycle when no other ID is ready.

Arrived lines are counted at the first slot of each burst of 2 to 16 lines. The walker writes with every slot the
first slot of its burst and whether the burst is counted, and with the first slot the number of line operations it
cuts (one for FIXED, and one more than the lines spanned for a WRAP that comes back into its first line). Every fill
of a slot, whether data, poison, an error or the zero data of a failed read, is the one return write of the port in
that cycle, and the count is taken from that write one cycle later. Lines of a longer burst are not counted, because R
frees its first slot while later lines are still arriving and a younger burst can reuse that slot. Each ID keeps a
complete bit for its head burst, set by a compare of the counted first slot against the 16 heads. When the head moves
to the next burst, the bit is loaded from the count that burst will hold after the edge, so a line counted in that
cycle is not lost. The select takes the complete bit for a counted head and the filled bit otherwise, and the beat
walker still checks the filled bit of every line. The count makes a counted burst ready one cycle later than the
filled bit of its last line would, and a single-line read is judged on its filled bit alone.

A burst longer than the buffer cannot deadlock. The walker hands out slots in AR order, so every burst older than the
one being walked has all its slots and completes. A counted burst needs at most 16 slots, which the older bursts free,
and a longer burst frees its own slots for its later lines. ``CompleteBurstMax`` must not exceed the 128 slots, and
elaboration fails if it does.

Bank pipeline
-------------

Each bank takes one operation per cycle through four stages, and a write stage after S3 writes the tag and state
arrays.

S0, arbitration
  Snoops go first. A new snoop goes ahead of a snoop woken in the replay buffer, so a snoop that parked never
  delays one that has not. A woken snoop gets the snoop turn when no new snoop is ready, or once eight new snoops
  have been taken while it was ready, and that count restarts after each woken turn. A bank looks up one snoop per
  cycle. A snoop lets a waiting install of its own line go first, because taken ahead of it the snoop would only
  park on that install. An install that has waited while four snoops were taken goes next, which bounds the
  install wait. Then come installs, replays of AXI operations, recovery sweep sets that still hold M lines,
  maintenance operations, and the port lanes round robin (a read and a write lane per port). An operation is not
  held because its set is in S1 to S3. Only maintenance operations and sweep sets keep the set-hazard stall. The
  tag array is two one-port halves by set parity, and S0 issues no tag read to the half that the write stage
  writes in that cycle. Installs do not read tags.

  A tag write blocks its half in the cycle its operation is in the write stage, four cycles after that operation
  entered S0. A snoop that arrives behind four allocations of its half would therefore wait four cycles, one more
  than the specification allows. ``iny_snp`` announces each snoop, with the tag half of its set, one cycle before
  the bank sees it (``next_valid``, ``next_half``). When every operation in S1 to S3 may write that half (an AXI
  read or ownership write of the half, and in S3 a miss that may allocate), S0 takes no port operation of that half
  and no replayed AXI operation in that cycle. It also takes no port operation of the half of a snoop that is
  offered and waits, so the snoop waits for at most three cycles. Replays are not held while a snoop waits, because
  the snoop may wait for the replay entries they free, so a snoop that waits for a free replay entry can see a
  replayed allocation of its half go first. ``iny_tag_chk`` counts the tag-half waits of every snoop. Woken snoops need no announcement, because the install that
  wakes them is in the write stage when they become ready and writes no tag.

S0 credits
  An operation is issued only with a data-queue credit in hand. Each bank queue has eight entries, and two are held
  back for snoops. Credits return when the data bank pops an entry, so S3 never waits on the data array, and a
  read-modify-write that takes two array cycles slows the issue of new operations instead of stalling S3. An AXI
  operation is issued only while the free replay entries outnumber the AXI operations already in S1 to S3.

S0 write entries
  A write that needs its own write tracker (weak, strong, and ownership writes while allocation is disabled) is
  issued only while the bank's write register holds an entry, and a weak write only while the bank also holds a
  weak slot. Issue claims both: the register empties on that edge, and the index and slot travel with the
  operation to S3. A woken write passes the same check. Otherwise the write waits at the head of its lane, where
  it stops only the writes behind it, and it never parks for an entry or a slot. An ownership write claims on the
  ``ALLOC_EN`` of its S0 cycle, which a register write can change before its S3. One that holds a claim and finds
  allocation on in S3 gives the entry back, and one that finds allocation off without a claim replays and claims on
  its next pass. Operations that are to fail (link down, accepted before activation) claim nothing.

S1, array read
  The tag row and the state word of the set come out of the arrays, read on the clock edge that ends S0. The line
  address is looked up in the bank's read trackers, in every write tracker, in the CLFlush trackers and in the
  replay buffer.

S2, compare
  The 16-way tag compare, the state of the hit way and the victim (first invalid way, else pseudo-LRU among ways not
  in P). The tracker lookups return their registered match here. A flush-class write that finds no line to send
  asks for a CLFlush tracker, under the clean victim policy of its S2 cycle. When S3 sees another policy, the grant
  goes unused or the write waits in the replay buffer for a free tracker. The compare reads the rows with every
  registered write applied, and the write of the operation in S3 reaches it only through final selects (see
  `Same-set forwarding`_).

S3, decision
  One decision: the state word with a bit mask (state and LRU bits), the tag row only when a way is allocated,
  tracker allocation, one data operation, a snoop result or a completion. The array writes are registered into
  the write stage. Every ``CTRL`` field the decision uses is read from the register in the S3 cycle, so a decision
  follows either the old or the new value of a register write, never a mix. The flags of the matched read
  and write trackers are read in S2 and corrected in S3 (see `Tracker flags`_), and only the four CLFlush trackers
  are read live in S3. A write or CLFlush tracker that retired while the operation was in S1, S2 or S3 is dropped
  from the match, and the operation replays at once.

S3, write-tracker entries
  A write allocates its own tracker with its claimed index, or, when it hits a line that must leave first, sends
  that evict on the claimed index and parks on it. A miss whose victim leaves, a flush-class write whose line
  leaves and a whole-cache flush line take the entry of the bank's victim register, and replay (or, for the flush,
  come again) while it is empty. Every other outcome of a claiming operation returns the index, and the weak slot
  unless a weak write's own tracker consumed it. The index is free in the next cycle. The count of slots out
  takes returned and consumed slots off one cycle later, from registers, so a returned slot can be granted again
  two cycles after its return. The decision reads only the
  bank's own registers and the operation, never a grant or another bank, so up to four banks allocate in one
  cycle.

S3, orphaned trackers
  An AXI operation whose lookup matches an orphaned read, write or CLFlush tracker completes at once with SLVERR
  (a read returns zero data, a write frees its port buffer line) and never parks on that tracker. If an older
  operation of the line is parked, the new one parks behind it first, so answers keep their order. An install
  with the timeout flag answers its AXI operation the same way (an ownership write keeps its data in the port
  buffer) and leaves the tag, the state and the tracker unchanged. The late GO then arrives as a normal install
  with the orphan flag, which writes the GO state and the data but forwards and completes nothing.

W, write stage
  Registers the state word, its mask, the tag row and the set that S3 decided, and drives the macro pins from
  them in the next cycle. No net of the decision reaches a macro pin.

Same-set forwarding
  Operations of one set follow each other one cycle apart, so an operation can read a row that an older one is
  still to write. The write stage holds the whole new row (tag row, or state word with the pseudo-LRU bits), and a
  holding register keeps it one more cycle, because the operation in S0 reads the arrays on the edge the write
  stage writes them and gets the old row. The forwards are:

  - S1 takes the holding register, then the write stage.
  - S2 takes the write stage, then the recovery sweep of its set in S3, which depends only on registers.
  - S2 takes every other S3 write through the outcome selects below.

  The youngest older writer wins.

  An S3 operation other than the recovery sweep changes at most one way of its set: the state of the install's
  way, or of the evict way (the flush line, else the hit way, else the victim), the tag of that way at an
  allocation, and the pseudo-LRU touch of that way. The way, the set match and S3's tag come from S3 registers.
  ``iny_tag_outcome`` therefore works out the S2 compare from the rows alone for the other 15 ways, and for the
  written way once for each class it can end in (invalid, present, pending) and each pseudo-LRU value (touched or
  not), six victim choices in all. The decision then drives only the selects: whether the way was written and
  with which state, whether the tag was written, and whether the way was touched. ``iny_tag_outcome_chk`` checks
  every S2 result against a plain compare of the row with the S3 write merged in. Maintenance operations keep the
  set-hazard stall, so the flush pick sees no S3 write of its set.

  S3 also forwards every tracker and replay change to younger operations of the same line in S1 and S2: a write
  tracker allocated (from a claim or from the victim register, with its index), a read tracker retired by its
  install, a replay entry taken by a parking operation and a replay entry freed. The S2 and S3 CAM hits are
  corrected with them, as they already are for write trackers that retire on their own, cancelled by a snoop
  included. A read or CLFlush tracker allocated in the window has no index at S2, so an AXI operation of its line
  replays and finds it in the CAM, and a snoop answers from the forwarded state, RspIHitI for a fill without a GO.
  The data a snoop takes from a write tracker is forwarded as well. S3 registers the tracker index with the
  data-left flag it sets, and the next S3 sets that flag in the operation it holds if the index matches (see
  `Tracker flags`_). A second snoop of the line right behind the first therefore answers from the state the first
  one left. An operation in S0 looks its trackers up one cycle later and needs none of this. No operation parks on
  a free tracker or replay entry, and operations of one line keep the order in which they entered S1.

Tracker flags
^^^^^^^^^^^^^

``iny_tag_flags`` reads the flags of the matched read and write trackers in S2 and hands S3 the values the trackers
hold in S3. The read uses the registered match indexes from the tracker CAMs, and the 64-to-1 and 80-to-1 selects
therefore start and end at flops. The flags can change on the edge between S2 and S3. Each owning unit sends the
bank a register of what changed on that edge, and S3 applies it with an index compare and an OR, because every such
change sets one flag of one tracker. No flag that the decision uses passes through a tracker-wide multiplexer in S3.

.. list-table::
   :header-rows: 1

   * - flag
     - corrected in S3 with
     - sent by
   * - write ``busy``, ``is_evict``, ``is_dirty``
     - nothing, they change only at allocation and retirement
     -
   * - write ``req_issued``
     - the tracker whose request the D2H scheduler took
     - ``iny_wb_issue``
   * - write ``pull_committed``
     - the tracker whose pull was committed
     - ``iny_wb_issue``
   * - write ``data_left``
     - the tracker whose data this bank's S3 snoop took
     - the bank itself
   * - write ``orphaned``
     - the tracker of the timeout taken by a retire lane
     - ``iny_wb_retire``
   * - write ``retiring``
     - not read in S2, the two retire lane indexes of the S3 cycle
     - ``iny_wb_retire``
   * - read ``busy``
     - nothing, it changes only at allocation and at the install's S3
     -
   * - read ``go_received``
     - the trackers of the bank's two H2D Rsp lanes
     - ``iny_mshr_bank``
   * - read ``orphaned``
     - the age tick, the link abort and the H2D Data index, together with the GO lanes
     - ``iny_mshr_bank``

A read tracker is orphaned on a tick that finds it at age 7 and still waiting, and every tracker of the bank that
meets this on one tick is orphaned on the same edge. One index per cycle cannot carry that, and S2 therefore reads
``at_limit`` (busy, not orphaned, not picked for its install, age 7) and ``data_done`` (H2D Data in or none
expected). S3 recomputes the timeout from them with the registered tick, abort, GO and H2D Data, through
``rt_times_out`` in ``iny_pkg``, the function that ``iny_mshr_bank`` uses for its own orphaned flag. The link abort
needs no other correction. A read tracker leaves only through its install's S3, which the match already drops, and
a write tracker at the abort retires through the retire lanes.

A write tracker that S3 allocates for the same line in the S2 cycle or the cycle before is not in the S2 read. Its
flags follow from the opcode (busy, and ``is_evict`` and ``is_dirty`` of an evict) with every other flag 0, and S3
applies the same corrections. Every change index leaves a register of its unit, and the data-left index a register
of the bank, so no new path crosses a bank or a unit. ``iny_tag_flags_chk``, bound at ``iny_dcoh``, checks on every
cycle that each flag S3 decides on equals the tracker's own flag.

Held write entries
^^^^^^^^^^^^^^^^^^

``iny_tag_held`` keeps the entries a bank holds ahead of use. ``iny_wb`` refills an empty register from its free
list, and an entry held in a register or claimed by an operation in S1 to S3 is neither free nor busy.

.. list-table::
   :header-rows: 1

   * - register
     - filled by
     - emptied by
   * - write register
     - ``refill_write`` with ``refill_idx``, while ``write_want`` is high
     - the S0 claim of a write, or ``return_valid`` after two cycles with no write waiting
   * - victim register
     - ``refill_victim`` with ``refill_idx``
     - an S3 evict of a miss victim or a flush-class line
   * - weak slot
     - ``weak_grant``
     - the S0 claim of a weak write, or ``weak_return``

The three valid bits go out unchanged as ``held_write_valid``, ``held_victim_valid`` and ``weak_slot_valid``.
``write_want`` is registered and is high while a write that needs its own tracker waits at an offered lane head or
is woken in the replay buffer, and the write register will be empty after the current edge. ``weak_want`` is the
same for a weak write and the slot. The write taken in the cycle does not count, so a claim raises no want for
itself. An idle bank therefore holds only its victim entry. The return port takes one entry a cycle, and a claim
that S3 gives back goes ahead of an idle write entry. The bank gives an unclaimed slot back when no weak write waits, and on
``weak_recall``. ``weak_return`` carries one slot per cycle, so a slot that S3 gives back goes first, and a register
slot due in the same cycle goes one cycle later (a recall is kept until then). ``held_drop`` clears the three
registers, and the operations in S0 to S3 lose their claims on the same edge, so they neither allocate nor return
them. S3 takes no victim entry in the ``held_drop`` cycle.

Replay buffer
-------------

Each bank has 16 replay entries. An AXI operation that cannot finish in S3 (same-line tracker, no read tracker free,
an empty victim register, every way of the set in P) takes an entry and records what it waits for. A newer operation
to a line with parked operations parks behind them, found by the replay CAM, and they wake in order. A replayed
operation keeps its entry until it leaves S3. Parked operations hold no write entry or weak slot, so a woken write
claims again in S0.

An AXI operation also wakes when its tracker is orphaned, and is then marked to fail. Every other AXI operation of the
line in the buffer is marked in the same cycle. A marked operation leaves the buffer with ``inactive`` set, like one
accepted before link activation, so S0 gives it no write entry or weak slot and its S3 answers SLVERR (zero data for a
read, the port line released for a write) without looking at the trackers. A snoop that cancels the orphaned evict
before that S3, or a late answer that retires the tracker, therefore cannot let a marked operation finish with OKAY.
An operation that parks behind the line later is marked when its own S3 saw the tracker orphaned, and parks unmarked
when it found no tracker, because the cancel or the retirement came first.

Each entry keeps a group vector of the other AXI entries of its line. A chained operation takes the group of the tail
it parks behind, with the tail added, and is added to the vector of each member. A freed entry leaves every group.
Snoops take no part, since the CAM matches AXI entries only and an AXI operation never chains behind a snoop.

.. list-table::
   :header-rows: 1

   * - Wait
     - Parks when
     - Wakes when
   * - read, write or CLFlush tracker
     - a tracker of the line is busy
     - that tracker retires, or for an AXI operation is orphaned
   * - older operation
     - the line has a parked operation
     - that entry is freed
   * - next install
     - the line is in P with no tracker found, or every way of the set is in P
     - any read tracker of the bank retires
   * - free read tracker
     - no read tracker of the bank can be allocated
     - a read tracker of the bank retires, or the bank's free flag is set
   * - free write tracker
     - a miss victim or a flush-class line must leave and the victim register is empty
     - the victim register holds an entry
   * - free CLFlush tracker
     - no CLFlush grant
     - any CLFlush tracker retires, or one is free

The waits for a free read tracker and for the victim register also wake on a level, because a bank's free list or
victim register can fill again with no tracker of the kind retiring in that bank. The next-install wait needs no level, because a way in P always has a busy read
tracker of the bank. Every parked victim wakes on a refill and all but one park again, which costs S0 slots only
while the write trackers are exhausted.

Writes never park for a write tracker or a weak slot. They wait at their lane heads instead, so weak writes at
``WEAK_WRITE_CAP`` take no S0 slots from reads, and the tag unit keeps no count of weak writes of its own.

Snoops that wait for an install park in the same buffer, so two entries are kept for them. AXI operations are
admitted only while the free entries outnumber the new AXI operations in S1 to S3 plus those two, so AXI operations
hold at most 14 entries. A snoop is admitted while the free entries outnumber the new operations in flight.

Woken snoops are picked ahead of woken AXI operations and enter S0 in the snoop turn, so a snoop that waited for an
install never queues behind the AXI operations that the same retire woke. A woken snoop's result carries
``waited``, which puts it in the waiting class at D2H Rsp. Snoops park only on a read tracker whose GO has arrived,
so a snoop never replays at once and a snoop answered in its first pass is always in the fast class. A snoop keeps
waiting on an orphaned read tracker whose GO has arrived, because the late install still comes.

Trackers and CQIDs
------------------

.. list-table::
   :header-rows: 1

   * - CQID
     - tracker
   * - 0 to 255
     - read trackers, bank in bits [7:6], index in bits [5:0]
   * - 256 to 319
     - write CQIDs, bound to a write tracker from request issue to retirement
   * - 320 to 323
     - CLFlush trackers
   * - 324
     - CacheFlushed

A CQID stays reserved from its request until its last H2D message or link recovery, so a late message never reaches a
reused tracker. Read trackers retire at the S3 of their install. Write trackers retire on their last answer. Each
bank allocates its write trackers from entries it already holds, so the four banks can allocate one each in the same
cycle and no S3 decision waits for another bank. Weak writes hold at most ``WEAK_WRITE_CAP`` write trackers, counted
with the weak slots handed to the banks, so that evictions keep most of them. Write trackers outnumber write CQIDs,
and a write tracker is bound to a CQID only when its request is issued (see `Write trackers`_).

A retired read tracker can be allocated again before the data bank has read its fill entry for the install. Its new
request then waits in the bank's request queue until that read has happened, so H2D Data for the new use can never
overwrite a line that is still to be installed. The wait is a few cycles and only arises when the free list is
nearly empty.

One counter in ``iny_mshr`` divides the clock by ``TIMEOUT_TICK`` and pulses every read tracker. Each tracker keeps a
3-bit age that is cleared at allocation and counts ticks while the tracker still waits for a GO or H2D Data. A
tracker that holds every message it expects no longer ages, because it only waits for its install. On the eighth
tick the tracker is orphaned: it sends one install with ``timeout`` set, which answers its AXI operation with SLVERR
and leaves the tracker busy, and the TIMEOUT error is logged when that install is taken. The late messages then
complete the tracker, and its normal install goes out with ``orphan`` set. An abort during recovery also frees an
orphan, and answers the operation itself when the timeout install had not gone out yet.

Each bank sends its timeout installs lowest index first, in parallel with the other banks:

- A tracker that times out is marked due. A bank loads all its due trackers into a batch, and only once its own
  batch is empty, so a later tick never overtakes an earlier one in the bank.
- The head of the batch is the lowest tracker, kept in a register so that the search over the batch stays off the
  path from the pick to S0.
- While both are ready, the head and a normal install (a fill with its GO and data) alternate. A fill therefore
  waits for at most one timeout install ahead of it, and a ready head for at most one fill.
- The head is picked only while the error slot is empty and no install is filling it. A timeout install then
  never holds the read stage while its TIMEOUT waits for the error lane, and fills go past it in the meantime.

The four error slots share one lane into the error log (``iny_err_merge``). Events leave in the order they reached
the slots, and of events that arrived in the same cycle the lowest bank goes first, so no event waits more than
three cycles. With no other operation waiting in the banks, the first timeout install of a tick enters every bank
that has one in the same cycle, three cycles after the tick. The lowest of those banks logs first, and its head has
the lowest CQID of the tick. The later events of the tick are interleaved over the banks.

Install order
^^^^^^^^^^^^^

The install pick of each bank (``iny_mshr_pick``) takes its fills in the order they became complete. The order is a
FIFO of tracker indexes in flops (``iny_multi_push_fifo``), with one entry per tracker of the bank, that takes up to
four indexes per cycle in a fixed order:

- GO lane 0, then GO lane 1. A GO enters its tracker when the data is already in or is applied in the same cycle.
- The H2D Data lane. Data enters its tracker only when the GO came in an earlier cycle, so a tracker that gets both
  messages in one cycle is entered once, on its GO lane.
- A timed-out tracker whose timeout install S0 takes in this cycle, when its late messages are already in.

A tracker with a timeout install due or in the read stage is not entered from the message lanes, because its normal
install must follow the timeout install. It is entered when S0 takes that install instead, so it never blocks the
head. A tracker is in the order at most once per use and leaves it at its pick, before it can retire, so 64 entries
never overflow. Both H2D channels apply a message two cycles after its transfer, so the order by application is the
order the host sees.

The pick reads the head of the order, a 64-to-1 select of six bits from flops, with no search over the trackers. When
the order is empty it takes the first fill completed on a GO or data lane in the same cycle, which keeps the pick in
the cycle the last message is applied. The timeout lane stays out of that bypass because it depends on the S0 grant
of the same cycle. While the link is down the order is held clear, nothing is entered, and the pick takes the lowest
busy tracker not yet picked, one per cycle, whatever it has received.

Write trackers
--------------

A write tracker is allocated in S3 and takes its line from the data array or the port write buffer, as before the
CQID is known. The entry it uses was handed to the bank ahead of time.

Each bank has two registers, the write register that S0 claims for a weak or strong write, and the victim register
that S3 takes for an eviction. ``iny_wb`` refills an empty register from a registered free vector, one refill per
bank per cycle. The victim register goes first, whenever it is empty, so a bank keeps one entry for its victims
whenever one is free. The write register is refilled only while the bank raises ``write_want`` (a write that needs a
tracker waits at an offered lane head or is woken in the replay buffer), and a bank gives an unclaimed write entry
back when no such write has waited for two cycles. Bank b picks the lowest free entry of
quarter b + t (the entries whose index modulo 4 is that quarter), where t advances every cycle, so the four picks
of a cycle never collide and every bank sees every quarter once in four cycles. An entry in a
register, or claimed by an op in S1 to S3, is held. A held entry is marked in neither ``busy`` nor the free vector,
holds no line, matches no lookup, does not age, and is not seen by the flush and idle checks. S3 either allocates a
held entry (``alloc_valid``) or gives a claimed one back (``return_valid``), and the entry is free in the next
cycle. An entry that retires in cycle c is likewise free in c+1.

.. list-table::
   :header-rows: 1

   * - event
     - entry
     - weak count
   * - refill of a bank register
     - free to held
     -
   * - S3 allocation
     - held to busy
     - a weak write moves its slot to the weak trackers
   * - S3 return
     - held to free
     - a returned slot leaves slots out
   * - retirement
     - busy to free
     - a weak tracker leaves the weak trackers
   * - ``held_drop``
     - every held entry to free
     - slots out to 0

Every field written at allocation sits in flops with one write port per bank. A refill also writes the bank's
number into the entry's owner register, which selects the write port of that entry, so the select is a register
ahead of any allocation and only the index compare of the owning bank is on the allocation path. The line, the
opcode, the completion port and the burst are read from these flops by index for the offered request, the two
retire lanes and the two answer lanes, each into a register, in place of the earlier register-file copies.

We also built the other option of the design review, entries partitioned by bank (entry i owned by bank i modulo 4,
20 per bank, with the register-file copies split into four files of 20). It needs no write select, but a bank can
never use more than its 20 entries, and it lost about a point of ``stream_rd_bw``:

.. list-table::
   :header-rows: 1

   * - ``stream_rd`` seed
     - partitioned by bank
     - shared, write port per bank
   * - 1
     - 92.8%
     - 93.5%
   * - 2
     - 91.9%
     - 93.0%
   * - 3
     - 92.4%
     - 93.5%

``mixed_bw`` gave 51.3% / 25.6% partitioned and 52.2% / 25.8% shared. The drop from the 60.7% / 26.1% of the
single-grant design comes with the held entries and the write admission at the lane heads, which both options
share.

Weak writes are admitted through slots. ``iny_wb`` counts the slots out (granted and not yet consumed or returned)
and the weak trackers busy. A bank raises ``weak_want`` while it has a weak write to offer and holds no slot, and
``iny_wb`` grants one slot per cycle, round robin, to a bank whose slot register is empty, while slots out plus weak
trackers are below ``WEAK_WRITE_CAP``. A slot is consumed when its weak write allocates in S3, so the sum changes
only by grants, returns and retirements. A write of ``WEAK_WRITE_CAP`` pulses ``weak_recall`` one
cycle later, and the banks give back their unclaimed slots and ask again under the new cap.

At a link-down ``iny_wb`` takes the abort from its own register, one cycle after ``link_active`` falls, and pulses
``held_drop`` in the first cycle of it. The banks clear their registers and slot and drop their claims, and
``iny_wb`` frees every held entry and zeroes slots out. No refill or grant is made while the abort lasts.

``iny_wb`` keeps a free vector of the 64 write CQIDs. The issue stage loads a request with the lowest
free CQID that is not already on offer, and the CQID is bound to the tracker in the cycle the D2H scheduler takes the
request. An offer that a snoop cancels leaves its CQID free. Binding writes the CQID into the tracker's register-file
entry and into the write CQID table of ``iny_h2d_in``. Retirement reads the bound CQID from the register file, and
one cycle later the CQID returns to the free vector and its table entry is cleared. Recovery frees every CQID with
the trackers.

``iny_h2d_in`` looks up a write CQID in its 64-entry table in the check stage and forwards the message with the
tracker index. A write CQID with no valid entry is dropped there and logged as ILLEGAL_MESSAGE with address 0,
because it names no tracker. Messages for a bound CQID go to the tracker, which judges the opcode and logs illegal
ones with its own line. The binding also writes the request's line into a register file of ``iny_h2d_in``, read as
H2D Data is accepted, so Data sent to a bound write CQID is logged with the tracker's line.

Messages that ``iny_h2d_in`` drops for a busy read tracker are logged with that tracker's line as well. Each bank
exports its allocations, and ``iny_h2d_err`` writes the line into a register file per bank. The drops of both Rsp
lanes and Data enter one eight-entry queue, up to three a cycle in lane order, so the log sees them in the order they
were accepted. The queue head is read once a cycle, and the line copy is read for it in the next cycle, at most ten
cycles after the check. A tracker seen busy in the check stage may retire and be allocated again before that read.
We do not hold allocation for it. Instead ``iny_h2d_err`` keeps a two-bit generation per read tracker in flops,
advanced at each allocation. The check captures the generation with the drop, and at the read the line is logged
only if it still matches and no allocation of that tracker falls in the read cycle. Otherwise the event carries
address 0 and ``LINE_UNKNOWN``. A read tracker lives at least about six cycles, so aliasing needs four
reallocations and at least 19 cycles, longer than the window. A busy CLFlush tracker's line is taken from
``iny_clflush`` in the check stage. CacheFlushed has no line and logs address 0.

GO_WritePull_Drop to a busy read, CLFlush or CacheFlushed tracker is dropped in the check stage with class
ILLEGAL_DROP. Every other drop there is ILLEGAL_MESSAGE. The write trackers judge the opcode for a bound write CQID
themselves.

A tracker without a CQID is simply one whose request has not been issued. It matches lookups, a snoop cancels it
and takes its data, and operations to its line park on it. Every tracker ages from allocation. An
unbound tracker that times out is orphaned, answers its AXI write with SLVERR, wakes what is parked on it, keeps its
data, and still issues its request once a CQID is free. This covers the case of a host that answers reads but no
writes: all 64 CQIDs are held by orphans, the spare trackers still take dirty victims, and reads of those lines fail
after one timeout instead of parking for ever.

``iny_wb`` only connects six modules, each laid out as a unit of its own:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``iny_wb_alloc``
     - held and free vectors, bank register refill, entry owners, weak slots and their counts, the registered link
       abort
   * - ``iny_wb_entry``
     - tracker state flags and fields, host answer decode, snoop actions and ages
   * - ``iny_wb_lines``
     - the line of every tracker, written at allocation, and the five registered line reads by index
   * - ``iny_wb_cam``
     - the lookup CAM of the four banks against the lines of the busy trackers
   * - ``iny_wb_issue``
     - request offer, CQID free vector and binding, data buffer, pull and snoop data to D2H Data, and in
       ``iny_wb_unsent`` a record of each message not yet transferred
   * - ``iny_wb_retire``
     - the two retire lanes, timeout answers, completions, CQID return and the error queue

The modules exchange their signals unregistered, so the cycle behaviour is that of a single unit. Paths that cross
modules are timed whole only by the block synthesis. Every pick inside the unit starts from registers: the refill
picks from the registered free vector, the retire lanes from the tracker flags, the registered abort and a
registered error-queue room, and the pull, snoop-data and issue arbiters from the tracker flags. A snoop that names
a tracker in S3 still holds back its request and its pull commit in the same cycle, as a mask on the picked index
after the arbiter. A pull held back that way has already read the buffer row and is read again later.

The banks read the live flags of a tracker only in S2. For their S3, ``iny_wb_issue`` registers the index of the
request the scheduler took and of the pull it committed, and ``iny_wb_retire`` registers the index of an orphaned
tracker one cycle after the flag is set, with the tracker of each retire lane in the retirement cycle (see
`Tracker flags`_).

The line stays in flops because the CAM compares it every cycle, and so do the opcode and the state flags that the
answer decode reads. Lane 0 of the retire stage serves the even trackers and lane 1 the odd ones. The bound CQID
has one writer and stays in an ``iny_rf_1r1w`` copy of 40 entries per lane, read in the retirement cycle.

``iny_wb_lines`` passes all 80 lines to ``iny_wb_cam`` straight from the flops as one packed port
(``wr_trk_lines_t``), which gives each of the two units about 4,000 pins. The die of ``iny_wb_cam`` is therefore
sized by its pins rather than its cells. The five line reads are AND-OR trees under a decoded index. An indexed
select of the flat array maps the unit to about 55,000 ASAP7 cells instead of about 37,000.

GO_WritePull_Drop is an answer of CleanEvict alone. On any other write tracker the decode logs it as ILLEGAL_DROP
with the tracker's line and changes nothing, and the tracker completes on a later legal answer or times out.

Retire pick
^^^^^^^^^^^

Each cycle a retire lane either retires a tracker or answers a timeout, and the pick is registered. A tracker picked
in cycle c retires in c+1. Its ``retiring`` bit is high in that cycle, its busy flag clears at the end of it, and
the entry is free from c+2. A timeout picked in c orphans its tracker in c+1 in the same way. The retiring vector
that every bank reads in S2 is therefore a register, and so are the lane indexes that S3 compares. We added this
stage because the two 40-wide picks, started at the error-queue room and the ready flags, ran on through the
retiring vector into the tag compare, the replay wake and the S3 victim choice of every bank, and that path missed
425 MHz by about 0.8 ns.

A tracker picked in c is still busy and ready in c+1, so the picks of c+1 leave it out. The pick fixes its kind
(retirement or timeout), whether a timeout logs a CQID (the tracker was bound at the pick) and whether a retirement
belongs to an abort, which is what makes it log DIRTY_LOST. Everything else works from the registered pick as
before: the weak-slot return and the free vector in the retirement cycle, the lane field reads in that cycle, and
the completion and the CQID return one cycle later. A completion takes its error from the abort and the link state
of the retirement cycle, so a retirement in the first cycle of recovery, which the registered abort does not see
yet, still gets SLVERR. The races around the extra cycle resolve as follows:

- A timeout whose tracker gets its last answer in the cycle after the pick is still orphaned. The tracker is done
  and orphaned a cycle later and retires without a second completion.
- An abort that arrives between pick and retirement does not stop it. A timeout then answers with SLVERR and logs
  TIMEOUT, and its orphan retires in the abort like every other tracker.
- A tracker bound after its tick, while its timeout still waits for the lane, logs ID 4095, because it timed out
  before its request went out.

TIMEOUT and DIRTY_LOST events enter the unit's error queue, which drains one event a cycle, and a lane picks a
timeout or a dirty-lost retirement only while the queue has room. An event reaches the queue two cycles after its
pick, and the room is registered a cycle before the pick. It therefore counts the queue, the event stage and the
events of the registered picks, and reserves the answers of the current cycle and every push (five: two answer
lanes, two retire lanes and discarded pull data) of each of the next two cycles. A pick is allowed while that count
is at most 4 of the 16 entries, which still keeps the queue
from running dry while events wait. When many trackers time out on one tick the answers therefore leave at about one
a cycle, within the two cycles per tracker that the interface specification allows.

Timeout order
^^^^^^^^^^^^^

The interface specification orders the TIMEOUT events of write trackers that time out on one tick. Trackers bound to
a CQID come first, lowest CQID first, and the trackers that held none follow in any order. The lanes take these
timeouts in that order, one a cycle, so their events enter the error queue, and leave it, in that order.

- A table in ``iny_wb_retire`` holds the tracker bound to each write CQID. It is written at binding, and a valid bit
  per CQID is set at binding and cleared at the CQID return.
- A tracker counts as bound when it was bound at its tick. One that is bound later, while its timeout waits, is
  marked and stays in the unbound class.
- Every cycle two due vectors are registered from the ready flags, a 64-bit vector of the CQIDs whose bound
  tracker is ready to time out, read through the table, and an 80-bit vector of the unbound trackers that are.
- A priority pick takes the lowest due CQID, or the lowest unbound tracker when no CQID is due, into the candidate
  register. The due vectors lag the orphan flags by a cycle, so the candidate and the timeout taken in the cycle
  before are masked out of the pick.
- The candidate is offered to its lane and goes ahead of the lane's retirements, except in the cycle after that
  lane took a timeout while a retirement waits. A burst of timeouts thus takes at most every other pick of a lane,
  and retirements delay a timeout by at most one cycle.
- A candidate whose tracker gets its last answer before it is taken is dropped, and the tracker retires as usual.

Every timeout of a tick is due in the same cycle, and the pick always takes the lowest due CQID, so the order also
holds when the timeouts of two ticks overlap (with a short ``TIMEOUT_TICK``). A later tick can then put its lower
CQIDs ahead of the rest of an earlier tick.

The first timeout of a tick is taken three cycles after the tick (ready flag, due vector, candidate), two cycles
later than the plain lane pick, and its completion leaves two cycles after that. The others follow one a cycle
while the error queue has room, or every other cycle while retirements compete for the lane, which keeps the bound
of the interface specification. The largest part of the logic is the 64 reads of the ready flags through the
table, each an 80-to-1 multiplexer. They are off every critical path because the due vectors are registered.

Flows
-----

- A read hit returns the line from the data array to the reorder slot that was reserved at AR accept.
- A read miss takes a way in state P and a read tracker and sends RdAny (RdShared by register). The victim leaves as
  DirtyEvict when it is M. Clean victims are dropped silently unless a register selects CleanEvictNoData or
  CleanEvict. H2D Data and the GO may arrive in either order; the install writes the state from the GO, writes the
  data array and forwards the line.
- An ownership write that hits M or E writes the array (read-modify-write when partial) and completes at S3. A hit in
  S or a miss sends RdOwn or RdOwnNoData. The write data stays in the port write buffer and the install merges it,
  so the fill buffer has one writer.
- Weak and strong writes first evict a present line and park on that eviction, then take a write tracker, copy the
  line and its strobes from the port buffer and send WOWrInvF or WOWrInv, ItoMWr or WrInv.

Snoops
------

A snoop takes a snoop tracker and waits two cycles (the fixed H2D Rsp apply latency), then enters its bank at snoop
priority. Every H2D Rsp accepted in the same or an earlier cycle has been applied by then, and the link layer never
presents a snoop ahead of an earlier GO, so a GO that the host sent before a snoop is always seen by it. S3 answers
from the first matching row of the snoop table in the interface specification. The response goes out without waiting
for data or for a pull.

Results from the four banks set the trackers' pending flags, one vector per class: a result with ``waited`` set
(the snoop parked and was woken) is a waiting response, any other a fast one. The single D2H Rsp output takes one
response per cycle, the oldest fast one first by H2D Req accept. A waiting response goes when no fast one is ready,
or on its turn: a counter of the fast responses sent while a waiting one is ready reaches ``RspTurnSends`` (2), and
the oldest waiting response goes next. The counter clears when a waiting response is sent and when recovery starts.
It counts sends rather than cycles, so cycles without a D2H Rsp credit or ready never bring a turn forward.
``RspTurnSends`` is a parameter of ``iny_snp`` and only sets this turn. The S0 turn of woken snoops is
``WokenSnoopWait`` of ``iny_tag_pkg`` and stays at 8. Without the classes the responses of snoops woken by one
install come ready together and, being older, hold up every fast response behind them.

The order is kept in an age matrix (``iny_age_matrix``) with one bit per pair of trackers, 2,016 flops for 64
trackers, written when the younger of the pair is allocated. Both classes are picked from the same matrix in
parallel: each tracker ANDs its class vector with its matrix row and reduces 64 bits. The class select and the held
pick follow as one mux level, and the one-hot grant selects the opcode and UQID into the output stage of
``iny_d2h_arb``. The class select depends only on registers and on the OR of the fast vector, which is reduced beside
the matrix. In a generic Yosys synthesis the pick is about eight levels of two-input gates and the select about seven
more, with no carry chain. ``make synth`` has not measured it yet. We chose the matrix over sequence numbers, because a snoop can wait on
a fill for any length of time, so a number of any width can wrap past it, and because a 64-way compare tree is
deeper. A pick that is not taken is held, so the offer stays stable, and an older response that arrives meanwhile
goes out next. Only a missing D2H Rsp credit or ready holds an offer.

A snoop that parks on a fill waits for its install. Each bank installs its fills one at a time in the order they
became complete (see `Install order`_), alternating with the timeout installs while those are due, and S0 takes an
install after at most four snoops. The install window of the interface specification follows from that order.

A snoop decision in S3 and the issue of an evict request, or its pull commit, never fall in one cycle for the same
write tracker: the bank names the tracker on ``wt.snoop_valid`` and the write-tracker unit holds both for that cycle.
Bogus on pull data is the tracker's data-left flag.

A write-tracker request counts as issued only when the D2H scheduler takes it, which it does only with a credit in
hand. Until then a snoop can still cancel it. To keep the take out of the snoop's cycle, the write-tracker unit drops
its request valid in a cycle when a bank names the offered tracker. This is the one internal source whose valid may
fall before it is taken, and the scheduler decides on each cycle's valid alone. A pull is committed when its data is
read into the write-tracker unit's own output queue, which always sends it. The tracker may retire before that
data transfers, so ``iny_wb_unsent`` keeps a record of each message in the queue and in the D2H Data stage.
PERF_PULLS counts a pull message when it transfers at the port. When recovery discards a DirtyEvict pull with
Bogus 0, or the pull of a strong or weak write whose tracker retired with OKAY, its line goes to the error queue
as DIRTY_LOST, through the same room check as the retire lanes. Pull data still in a busy tracker is counted at
its abort as before.

Flow control and deadlock
-------------------------

- H2D Rsp and H2D Data are always consumed. Applying them only updates tracker state or the fill buffer.
- Every destination of a data-array read is reserved before the read is issued: the reorder slot at AR accept, the
  write-tracker buffer at allocation and the snoop data entry with the snoop tracker. A bank output waits only on the
  return network, where each port, the write-tracker buffer and the snoop buffer take one line per cycle, banks in
  turn.
- A snoop waits only on a read tracker whose GO has arrived, or in S0 on an install of its line. That tracker needs
  only H2D Data, which is always consumed, and an install, which S0 serves after at most four snoops.
- A write line operation enters a bank only with all its data in the port write buffer.

Recovery
--------

Reset and link-down share one sequence in ``iny_maint``. The state array is swept to I, one set per sweep
operation, and each sweep operation reads the tag row and state word of its set like any lookup. After a link-down
a set loses one M line per pass. S3 clears the ways that are not M and the first M way, pulses ``sweep_lost`` with
that line address one cycle later, and puts the set into a four-entry redo queue if M ways remain. S0 serves the redo
queue ahead of new sweep operations, and takes a new one only while the queue has a free slot for every sweep
operation in S1 to S3. The bank holds ``trackers_idle`` low until the queue is empty, so the ports open only after
the last M line is cleared. The sweep after a reset reports nothing, because the array holds nothing valid.

A clean array is swept at one set per cycle. Each M line costs one more pipeline pass, so a bank full of M lines takes
about 4,100 cycles instead of 256.

The AXI ports open when the sweep ends and answer SLVERR until the link is active. The link becomes active at the
first rising edge of ``link_up`` seen after the sweep began, and only then are H2D credits returned. A reset of the
block alone therefore needs the link to retrain. APB stays open whenever ``rst_n`` is high.

Maintenance pulses ``link_down`` in the first cycle of recovery after a link-down, and each port marks every
operation it holds at that edge as stale. A stale operation leaves its port marked inactive, so it fails at S3 even
when the link is active again by then. This covers operations that sat behind the sweep and W beats that arrive after
the ports open, because the link can become active in the same cycle as the ports open. The mark is kept per
operation, so a second link-down changes nothing for an operation that is already stale.

- The queues of a port (AR, AW, W walker, line and lane queues) are FIFOs, and the operations present at a link-down
  are always the oldest ones. Each queue therefore keeps a stale count instead of a bit per entry. The count is loaded
  with the occupancy at the link-down and counts down as the head leaves, and the head is stale while it is nonzero.
- The AR line walker and the W beat walker each keep a stale bit for the burst they walk. It is set at the link-down
  and loaded from the queue head with the next burst.

Flush and CLFlush
-----------------

A flush-class line operation first evicts a present line (M as DirtyEvict, clean lines under the clean-victim
policy) and parks on that write tracker. It then takes one of four CLFlush trackers in ``iny_maint``, granted to one
bank per cycle, which sends CLFlush and completes the AXI write at its GO-I. ``iny_clflush`` registers the S2
requests and grants in the cycle the operations reach S3, from its own flops only.

The whole-cache flush raises ``flush_hold``. The ports stop issuing line operations and the banks stop allocating,
replays included. Operations that need a tracker park until the hold drops, while hits that need none still
complete. When every read, write and CLFlush tracker is idle, each bank sweeps its sets with maintenance operations
that evict at most one valid line each, and repeats whole passes until a pass finds nothing left. A full set takes 17
passes. When the evicts have retired, CacheFlushed goes out on the maintenance request lane, and its GO-I ends the
flush.

CLFlush trackers that time out log TIMEOUT one per cycle, lowest index first, on the lane they share with
retirement, which goes first. The TIMEOUT of CacheFlushed is held in a register until no CLFlush tracker has a
timeout left to log, so it comes after theirs and the source passes one event a cycle. CacheFlushed is sent only
while no CLFlush tracker is busy, and the flush keeps new ones out until it ends, so in practice the two never time
out on one tick.

Memories
--------

.. list-table::
   :header-rows: 1

   * - array
     - per bank, 1 MiB build
     - wrapper
   * - data, 576 bits per line
     - 4096 lines
     - ``iny_sram_1p_reg``, 16 rows of two fakeram7_256x256 and one fakeram_256x64
   * - tags, 16 per set in even and odd halves
     - 2 x 128 sets of 576 bits
     - ``iny_sram_1p``, three fakeram7_256x256 per half (fakeram7_64x256 in the layout build)
   * - state and pseudo-LRU
     - 256 x 63 bits
     - ``iny_rf_1r1w``, four fakeregfile_64x64 (one in the layout build)
   * - fill buffer
     - 64 x 512
     - ``iny_sram_1p``
   * - read tracker install fields, and a copy of the line for the D2H request
     - 64 entries each
     - ``iny_rf_1r1w``
   * - snoop fields (opcode, line, UQID), one copy per bank
     - 64 x 61
     - ``iny_rf_1r1w``

Each AXI port has three ``iny_rf_1r1w`` arrays of its own: the reorder buffer (128 x 512, 16 fakeregfile_64x64), the
beat walks of read bursts (128 x 23, two) and the write buffer with its strobes (32 x 576, nine). The widest address
fan-out from one register is the reorder-buffer write slot, which drives the 16 reorder macros.

Data array ECC
--------------

Each 64-bit word is stored with an (72,64) Hsiao check byte. A poisoned line is stored with the check byte of every
word inverted in seven bits (syndrome 0x7F), which no single or double error produces, so the mark survives a partial
write and reads back as poison rather than as an error. The decoder has its own stage, and a line read counts once in
ECC_CORRECTED or ECC_UNCORRECTABLE. A line that carries the poison mark counts in neither, even when one of its words
also shows an error.

Every bank has its own error lane into the error log, driven from a register one cycle after the decoder reports a
double-bit error. No event waits for a shared lane, so a storm in all four banks at once is counted in full. When
several lanes report in one cycle, the first-error record takes the lowest lane. Corrected errors are counted from a
per-bank vector in the same way.

ECC injection is applied at the array write. ``iny_data`` registers the ``ECC_INJECT`` fields and the decoded
576-bit flip mask, compares the location with the write each bank holds in its merge stage, and grants the arming to
the lowest matching bank. The bank flips the mask bits behind its write register, so the encoder path is unchanged.
An applied arming is ignored until ARM is seen low, which keeps it one-shot whatever the latency of the clear in the
register block.

Budgets
-------

- Clock: 2.35 ns. The fakeram read is 0.22 ns clock to output. The 16-way compare, the 64-entry CAMs and SECDED
  decode each have a register stage of their own.
- Streaming reads: 256 trackers over 255 cycles of host latency plus about 12 cycles of internal overhead give 0.96
  lines per cycle with balanced banks. The 92% target leaves at most 23 cycles of overhead.
- Write trackers: 64 trackers over a write round trip of 200 to 900 ns give at most 0.67 lines per cycle of D2H write
  data, and about 0.27 at the 550 ns mean. The D2H half of the mixed target cannot be met at those latencies, and
  neither can the H2D half, because 40% dirty victims at 0.8 installs per cycle need about 0.32 write trackers per
  cycle. Both are known issues. The banks hold 4 to 16 of the 80 entries (the victim registers, and under writes
  also the write registers and up to two claims each), so under a full write load the spare entries that let an
  evict wait for a CQID are used up, and the 64 CQIDs and the 64 usable entries bound the same figure.
- Snoops: two cycles of H2D Rsp ordering, the bank queue, S0 to S3 and the response stage make 7 cycles. A fast
  snoop then waits one cycle per snoop ahead of it in its bank, one per four of those for installs, one for the
  install of its own line, at most three for the tag-half hold, and one per woken snoop's turn (at most one per 8
  new snoops taken). S3 never stalls, because data-queue credits are taken in S0.
- Snoop responses: take the last counted cycle before a fast snoop's response goes out in which D2H Rsp sent nothing
  older of its class. From then on it sends an older fast response or a waiting turn in every counted cycle. The
  older fast responses are those of other banks unanswered at the accept, at most ``k - n``, and those of the same
  bank that left S3 after that cycle, which the bank term already covers once. The turns add at most one per
  ``RspTurnSends`` fast sends. Adding both to the bank term gives the fast bound of the interface specification. A
  woken snoop gets a turn in S0 within 22 cycles (8 new snoops, up to 8 installs of their lines, two starved installs
  and the tag-half hold), and a waiting response one at D2H Rsp within ``RspTurnSends + 1`` counted cycles.

Model checking
--------------

The protocol and the bank pipeline were model-checked with rumur before the snoop and evict logic was written.
``make rumur`` (also ``make model``) builds and runs both models and fails on any violation, deadlock, build failure
or time-out. It also builds one copy per fix with that fix turned off and fails unless each copy finds its
counterexample, so a model that can no longer fail is caught. It stays outside CI.

.. list-table::
   :header-rows: 1

   * - model
     - what it holds
     - states, time (``make rumur``, two threads)
   * - ``model/iny_dcoh.m``
     - the agent and the host home, two lines, two engines, the six channels with the reordering the protocol
       allows and the port rule for H2D Req behind H2D Rsp
     - 1,302,399 states, 93 s
   * - ``model/iny_tag_pipe.m``
     - one bank cycle by cycle: S0 arbitration with snoop priority, S1 to S3 with the array read on the S0 edge and
       same-set forwarding, read and write trackers, the victim register, the replay buffer with its line chain,
       the tracker flags read in S2 and corrected in S3, and the H2D Rsp apply bound
     - 1,539,223 states, 139 s (three lines), and 54,553 states, 11 s with the liveness pass (two lines), both
       measured while a synthesis ran beside them, where the model before the S2 read took 123 s

Both models also prove that from every state a state with no work in flight can be reached. The pipeline model
does so on two lines only, because the liveness pass does not finish in the time limit on three. With one fix
removed each finds its counterexample: the port rule (two writers after a GO-E overtaken by a snoop), R1 (replay
overflow), R2 (an operation parked on a free tracker), R3 (a snoop passing a GO sent before it), R4 (an evict issued
for a line already given up), the rule that a snoop decision and the issue of its tracker never share a cycle, R14
(a snoop or read parked on a tracker or replay entry released by the operation ahead of it), R15 (an operation
deciding on a row it read on the edge of an S3 write), the issue correction (a snoop that read its flags in the
cycle its evict was issued cancels that evict, and the host then holds a DirtyEvict whose tracker has retired), the
data-left forward (two snoops of one line one cycle apart both send the dirty data) and the GO correction.

The pipeline model reads the flags of the matched trackers in S2 by the match registered at the start of S2: issued
and data-left of the write tracker, busy and GO received of the read tracker. A change made on the edge between S2
and S3 reaches S3 in one of three ways:

- The evict issue and the GO apply come as registered change indexes, which S3 compares with its own match.
- Allocations, cancels, install retirements and the data a snoop takes come from the bank's own S3 as forwards into
  the stored flags of the operation in S2.
- Retirements, the pull commit among them, drop the match as before.

S3 asserts that every corrected flag equals the flag of the tracker whenever it holds a match, which is the check
the bound checker makes in simulation. Because the clean run passes it, every decision is the one that a live read
in S3 gives. The copies with a fix removed run without the check and must each show a fault of the design, except
the GO copy, which keeps the check and is found only by it. The data-left copy runs with two snoop trackers, because
a second snoop of the line must be in S2 while the first takes the data. A clean run with two snoop trackers did not
finish in 10 minutes (5.6 million states and still growing) and is not part of ``make rumur``.

What the models leave out:

- The message model has no CLFlush, CacheFlushed or whole-cache flush, no ordered-ID fence, poison, timeouts,
  recovery or credits. Data is one "latest" bit per line, so partial merges are not covered. Victims are chosen
  freely.
- The pipeline model has one bank with three lines in one set of two ways and a one-bit pseudo-LRU, one read and one
  write tracker (DirtyEvict only), two replay entries, one snoop tracker and one H2D Rsp in flight. Reads and
  ownership writes are its only operations, and an ownership write that misses or hits S is handled as a read. The
  read request is issued at allocation, H2D Data arrives with the GO, every GO is GO-E, and snoops are SnpInv only. It
  has no data array, bank queue, return network, tag-half rule, CLFlush tracker or maintenance operation, and the
  write tracker cancelled by a snoop reaches younger operations through the R2 drop flag. The evict takes the
  write tracker only from a victim register that is refilled in the cycle after the tracker is free. The write
  register, the claims of uncached writes and their returns, weak slots, the link abort that drops held entries
  and the refill choice between banks are not modelled.
- Of the S2 read the pipeline model holds only the flags listed above. The pull commit retires its write tracker on
  the same edge, so there is no pull-committed flag or index, and the retire pick is the same-cycle retirement. The
  evict is issued on one D2H Req lane. With no timeouts, CLFlush trackers or link-down, the timeout index, the
  orphaning of read trackers on a tick, the CLFlush flags and the abort bit are covered only by simulation. Its
  host never has a GO or a GO_WritePull outstanding together with a snoop of the same line, so the GO correction
  changes no snoop decision in the model.

What the models settled:

- A tracker that retires in the same cycle as the S3 decision must count as retired in flight, so the operation
  replays at once. Covering only the S1 and S2 cycles still fails.
- The R1 admission rule applies to new AXI operations only. Replays hold their entries and are never held back,
  because gating them deadlocks a full buffer. Counting replayed operations in S1 to S3 over-counts, which is safe.
- At most one tracker per line is busy at a time, and newer operations to the line park behind it. So a late H2D
  message can never reach a newer tracker of the same line.
- The R3 gate covers every H2D Rsp. Only GO-S, GO-E and GO-M can cause a wrong answer, because RspIHitI is correct
  after GO-I or GO-Err.
- An M victim that finds the victim register empty replays and wakes when it is refilled.
- Without the set-hazard stall every S3 change must reach younger operations of the set: the written row, read and
  write trackers allocated or retired, replay entries taken or freed. Forwarding allocations alone leaves a snoop
  parked on a tracker that its line's install has just retired (R14).
- An evict issued in the S2 cycle of a snoop must reach the snoop's S3. Without the registered issue index the snoop
  cancels an evict that the host already holds. The hold on issue while the snoop is in S3 stays as it was.
- The data a snoop takes in S3 must be forwarded to a younger snoop of the line in S2, or the dirty data goes out
  twice.
- The operation in S0 reads the array on the edge of the S3 write. Forwarding only to S1 and S2 leaves it with the
  old row, and an ownership write's M state and LRU update are lost to its victim choice (R15).
