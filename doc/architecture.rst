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
       reorder buffer and returns R and B in order per ID.
   * - ``iny_tag``
     - Four bank pipelines: arbitration, tag and state arrays, victim choice, replay buffer, and every coherence
       decision.
   * - ``iny_data``
     - Four banks of data array with SECDED per 64 bits, an in-order operation queue per bank, and the return network
       to the ports, the write-tracker buffer and the snoop data buffer.
   * - ``iny_mshr``
     - 64 read trackers per bank, CQID allocation, same-line CAM, fill buffer and install requests.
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
     - H2D Rsp (two lanes) and H2D Data buffers and credits, CQID demultiplexing with the write CQID table, and
       legality checks.
   * - ``iny_maint``
     - APB registers, the recovery sweep and link status, error log, interrupt and counters.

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

Each bank takes one operation per cycle through four stages.

S0, arbitration
  Snoops go first, a snoop woken in the replay buffer ahead of a new one, so a bank looks up one snoop per cycle. A
  snoop lets a waiting install of its own line go first, because taken ahead of it the snoop would only park on that
  install. An install that has waited while four snoops were taken goes next, which bounds the install wait. Then
  come installs, replays of AXI operations, recovery sweep sets that still hold M lines, maintenance operations, and
  the port lanes round robin (a read and a write lane per port). An operation is not held because its set is in S1
  to S3. Only maintenance operations and sweep sets keep the set-hazard stall. The tag array is two one-port halves
  by set parity, and S0 issues no tag read to the half that S3 writes in that cycle. Installs do not read tags.

S0 credits
  An operation is issued only with a data-queue credit in hand. Each bank queue has eight entries, and two are held
  back for snoops. Credits return when the data bank pops an entry, so S3 never waits on the data array, and a
  read-modify-write that takes two array cycles slows the issue of new operations instead of stalling S3. An AXI
  operation is issued only while the free replay entries outnumber the AXI operations already in S1 to S3.

S1, array read
  The tag row and the state word of the set come out of the arrays, read on the clock edge that ends S0. The line
  address is looked up in the bank's read trackers, in every write tracker, in the CLFlush trackers and in the
  replay buffer.

S2, compare
  The 16-way tag compare, the state of the hit way and the victim (first invalid way, else pseudo-LRU among ways not
  in P). The tracker lookups return their registered match here. A bank that may need a write tracker asks for one
  in this stage.

S3, decision
  One decision and all writes: the state word with a bit mask (state and LRU bits), the tag row only when a way is
  allocated, tracker allocation, one data operation, a snoop result or a completion. S3 reads the live flags of the
  tracker it matched. A write or CLFlush tracker that retired while the operation was in S1, S2 or S3 is dropped
  from the match, and the operation replays at once.

S3, orphaned trackers
  An AXI operation whose lookup matches an orphaned read, write or CLFlush tracker completes at once with SLVERR
  (a read returns zero data, a write frees its port buffer line) and never parks on that tracker. If an older
  operation of the line is parked, the new one parks behind it first, so answers keep their order. An install
  with the timeout flag answers its AXI operation the same way (an ownership write keeps its data in the port
  buffer) and leaves the tag, the state and the tracker unchanged. The late GO then arrives as a normal install
  with the orphan flag, which writes the GO state and the data but forwards and completes nothing.

Same-set forwarding
  Operations of one set follow each other one cycle apart, so an operation can read a row that an older one is
  still to write. S3 keeps what it wrote (tag row, state word and pseudo-LRU bits) in a holding register for one
  cycle. An operation in S1 or S2 whose set matches an older one in S2 or S3, or the one in the holding register,
  takes that row in place of the array read. The youngest older writer wins. The holding register exists because the
  operation in S0 reads the array on the same edge as the S3 write and gets the old row.

  S3 also forwards every tracker and replay change to younger operations of the same line in S1 and S2: a write
  tracker allocated, a read tracker retired by its install, a replay entry taken by a parking operation and a
  replay entry freed. The S2 and S3 CAM hits are corrected with them, as they already are for write trackers that
  retire on their own, cancelled by a snoop included. A read or CLFlush tracker allocated in the window has no index
  at S2, so an AXI operation of its line replays and finds it in the CAM, and a snoop answers from the forwarded
  state, RspIHitI for a fill without a GO. The data a snoop
  takes from a write tracker is read from the tracker's live flags in S3. An operation in S0 looks its trackers up
  one cycle later and needs none of this. No operation parks on a free tracker or replay entry, and operations of
  one line keep the order in which they entered S1.

Replay buffer
-------------

Each bank has 16 replay entries. An AXI operation that cannot finish in S3 (same-line tracker, no tracker free, no
write tracker granted, every way of the set in P) takes an entry and records what it waits for. An AXI operation
also wakes when its tracker is orphaned, and its replay then completes with SLVERR. A newer operation to a line with
parked operations parks behind them, found by the replay CAM, and they wake in order. Operations that wait only for a
write tracker may hold at most eight entries, so reads that need none keep moving. A replayed operation keeps its
entry until it leaves S3.

.. list-table::
   :header-rows: 1

   * - Wait
     - Parks when
     - Wakes when
   * - read, write or CLFlush tracker
     - a tracker of the line is busy
     - that tracker retires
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
     - no write-tracker grant, not a weak write
     - any write tracker retires, or one was free in the last cycle
   * - weak slot
     - no write-tracker grant for a weak write
     - a weak write's tracker retired in the last cycle, or weak writes hold fewer trackers than
       ``WEAK_WRITE_CAP`` and a write tracker retires or was free
   * - free CLFlush tracker
     - no CLFlush grant
     - any CLFlush tracker retires, or one is free

Every wait for a free tracker also wakes on a level, because the grant can be withheld while no tracker of the kind
is busy, and then no retire comes. The H2D error lane holds read-tracker allocation in every bank while it reads the
line of a busy tracker named by an illegal message, so a bank with no busy tracker sees only its free flag drop. The
next-install wait needs no level, because a way in P always has a busy read tracker of the bank.

A weak write waits for a weak slot, not for any write tracker. Woken by every retire, weak writes at the cap would
replay only to be refused again and would take S0 slots from reads. The tag unit keeps its own record of which write
trackers hold weak writes, set at allocation and cleared at retire, and a count of them. The count drops one cycle
after the write-tracker unit's own count, and the retire itself wakes the waiters. A freed slot takes one weak
write, so each bank lets its parked weak writes leave one at a time, and only while no weak write of the bank is
ready or replaying. Woken together, all but one would park again.

Snoops that wait for an install park in the same buffer, so two entries are kept for them. AXI operations are
admitted only while the free entries outnumber the new AXI operations in S1 to S3 plus those two, so AXI operations
hold at most 14 entries. A snoop is admitted while the free entries outnumber the new operations in flight.

Woken snoops are picked ahead of woken AXI operations and enter S0 in the snoop turn, so a snoop that waited for an
install never queues behind the AXI operations that the same retire woke. A snoop keeps waiting on an orphaned read
tracker whose GO has arrived, because the late install still comes.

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
reused tracker. Read trackers retire at the S3 of their install. Write trackers retire on their last answer. At most
one write tracker is allocated per cycle across the four banks, granted in S2 and used in S3. Weak writes hold at
most ``WEAK_WRITE_CAP`` write trackers so that evictions keep most of them. Write trackers outnumber write CQIDs, and
a write tracker is bound to a CQID only when its request is issued (see `Write trackers`_).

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

Write trackers
--------------

A write tracker is allocated in S3 and takes its line from the data array or the port write buffer, as before the
CQID is known. ``iny_wb`` keeps a free vector of the 64 write CQIDs. The issue stage loads a request with the lowest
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
exports its allocations, and ``iny_h2d_in`` writes the line into a register file per bank. The copy is read after the
three error queues (two Rsp lanes and Data) are merged, so one read per cycle is enough, and the event reaches the
log two cycles later than the merge. A tracker seen busy in the check stage may retire in that cycle and be allocated
again before the read. To avoid logging the new line, ``iny_h2d_in`` raises ``alloc_hold`` from the cycle after such
a drop until the cycle of the read, and a bank then allocates only while it has more than ``RtLineLookupWindow`` (16)
free trackers. The free list is a FIFO with one push per cycle and the read comes at most 15 cycles after the check,
so a tracker freed in that time sits behind at least 16 others and cannot be taken again before the read. A host that
keeps sending illegal messages therefore slows allocation in nearly full banks and never stops it. A port operation
that finds no free read tracker parks until one frees or the hold ends. A busy CLFlush tracker's line is taken from ``iny_clflush`` in the check stage. CacheFlushed has no line and
logs address 0.

A tracker without a CQID is simply one whose request has not been issued. It matches lookups, a snoop cancels it
and takes its data, and operations to its line park on it. Every tracker ages from allocation. An
unbound tracker that times out is orphaned, answers its AXI write with SLVERR, wakes what is parked on it, keeps its
data, and still issues its request once a CQID is free. This covers the case of a host that answers reads but no
writes: all 64 CQIDs are held by orphans, the spare trackers still take dirty victims, and reads of those lines fail
after one timeout instead of parking for ever.

``iny_wb`` only connects four modules, each laid out as a unit of its own:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``iny_wb_entry``
     - tracker state flags, allocation grant, host answer decode, snoop actions, ages and the weak-write count
   * - ``iny_wb_cam``
     - the line of every tracker and the lookup CAM of the four banks
   * - ``iny_wb_issue``
     - request offer, CQID free vector and binding, data buffer, pull and snoop data to D2H Data
   * - ``iny_wb_retire``
     - the two retire lanes, timeout answers, completions, CQID return and the error queue

The modules exchange their signals unregistered, so the cycle behaviour is that of a single unit. Paths that cross
modules (ready vectors into the issue and retire arbiters and their takes back into the tracker state) are timed
whole only by the block synthesis.

The line stays in flops because the CAM compares it every cycle, and so do the opcode and the state flags that the
answer decode reads. Fields read at one index per lane are kept in ``iny_rf_1r1w`` copies, one per reader, written
at allocation or binding and read one cycle ahead of use: the opcode and line of the offered request, the completion
port and burst, the bound CQID and the line logged by each retire lane, and the line logged by each answer lane.
Lane 0 serves the even trackers and lane 1 the odd ones, so each lane reads a register file half as deep.

Each cycle a retire lane either retires a tracker or answers a timeout. TIMEOUT events
enter the unit's error queue, which drains one event a cycle, and a lane offers a timeout only while the queue has
room. When many trackers time out on one tick the answers therefore leave at about one a cycle (80 in 69 cycles in
``wr_timeout_bulk``), within the two cycles per tracker that the interface specification allows.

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

Results from the four banks set the trackers' pending flags, and the single D2H Rsp output takes one response per cycle,
the oldest first by H2D Req accept. The order is kept in an age matrix (``iny_age_matrix``) with one bit per pair of
trackers, 2,016 flops for 64 trackers, written when the younger of the pair is allocated. A response is picked when no
older tracker has one pending: each tracker ANDs the pending vector with its matrix row and reduces 64 bits, and the
one-hot grant selects the opcode and UQID into the output stage of ``iny_d2h_arb``. In a generic Yosys synthesis the
pick is seven levels of two-input gates and the select about seven more, with no carry chain. ``make synth`` has not
measured it yet. We chose the matrix over sequence numbers, because a snoop can wait on a fill for any length of time,
so a number of any width can wrap past it, and because a 64-way compare tree is deeper. A pick that is not taken is
held, so the offer stays stable, and an older response that arrives meanwhile goes out next. Only a missing D2H Rsp
credit or ready holds an offer.

A snoop decision in S3 and the issue of an evict request, or its pull commit, never fall in one cycle for the same
write tracker: the bank names the tracker on ``wt.snoop_valid`` and the write-tracker unit holds both for that cycle.
Bogus on pull data is the tracker's data-left flag.

A write-tracker request counts as issued only when the D2H scheduler takes it, which it does only with a credit in
hand. Until then a snoop can still cancel it. To keep the take out of the snoop's cycle, the write-tracker unit drops
its request valid in a cycle when a bank names the offered tracker. This is the one internal source whose valid may
fall before it is taken, and the scheduler decides on each cycle's valid alone. A pull is committed when its data is
read into the write-tracker unit's own output queue, which always sends it.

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
bank per cycle like the write trackers, which sends CLFlush and completes the AXI write at its GO-I.

The whole-cache flush raises ``flush_hold``. The ports stop issuing line operations and the banks stop allocating,
replays included. Operations that need a tracker park until the hold drops, while hits that need none still
complete. When every read, write and CLFlush tracker is idle, each bank sweeps its sets with maintenance operations
that evict at most one valid line each, and repeats whole passes until a pass finds nothing left. A full set takes 17
passes. When the evicts have retired, CacheFlushed goes out on the maintenance request lane, and its GO-I ends the
flush.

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
  neither can the H2D half, because 40% dirty victims at 0.8 installs per cycle need about 0.28 write trackers per
  cycle. Both are known issues.
- Snoops: two cycles of H2D Rsp ordering, the bank queue, S0 to S3 and the response stage make 7 cycles. A snoop then
  waits one cycle per snoop ahead of it in its bank, one per four of those for installs, one for the install of its
  own line and at most three for the tag-half hold. S3 never stalls, because data-queue credits are taken in S0.
- Snoop responses: take the last cycle before a snoop's response goes out in which D2H Rsp sent nothing older. From
  then on it sends an older response every cycle. Those are snoops of other banks unanswered at the accept, at most
  ``k - n`` of them, and snoops of the same bank that left S3 after that cycle. A same-bank snoop that left S3 before
  this one held it up a cycle in the bank and one that left later did not, so the bank term covers each of them once.
  Adding ``k - n`` to the bank term gives the bound in the interface specification.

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
       same-set forwarding, read and write trackers, the replay buffer with its line chain, the tracker flags and
       the H2D Rsp apply bound
     - 1,115,305 states, 182 s (three lines), and 53,831 states, 10 s with the liveness pass (two lines)

Both models also prove that from every state a state with no work in flight can be reached. The pipeline model
does so on two lines only, because the liveness pass does not finish in the time limit on three. With one fix
removed each finds its counterexample: the port rule (two writers after a GO-E overtaken by a snoop), R1 (replay
overflow), R2 (an operation parked on a free tracker), R3 (a snoop passing a GO sent before it), R4 (an evict issued
for a line already given up), the rule that a snoop decision and the issue of its tracker never share a cycle, R14
(a snoop or read parked on a tracker or replay entry released by the operation ahead of it) and R15 (an operation
deciding on a row it read on the edge of an S3 write).

What the models leave out:

- The message model has no CLFlush, CacheFlushed or whole-cache flush, no ordered-ID fence, poison, timeouts,
  recovery or credits. Data is one "latest" bit per line, so partial merges are not covered. Victims are chosen
  freely.
- The pipeline model has one bank with three lines in one set of two ways and a one-bit pseudo-LRU, one read and one
  write tracker (DirtyEvict only), two replay entries, one snoop tracker and one H2D Rsp in flight. Reads and
  ownership writes are its only operations, and an ownership write that misses or hits S is handled as a read. The
  read request is issued at allocation, H2D Data arrives with the GO, every GO is GO-E, and snoops are SnpInv only. It
  has no data array, bank queue, return network, tag-half rule, CLFlush tracker or maintenance operation, and the
  write tracker cancelled by a snoop reaches younger operations through the R2 drop flag.

What the models settled:

- A tracker that retires in the same cycle as the S3 decision must count as retired in flight, so the operation
  replays at once. Covering only the S1 and S2 cycles still fails.
- The R1 admission rule applies to new AXI operations only. Replays hold their entries and are never held back,
  because gating them deadlocks a full buffer. Counting replayed operations in S1 to S3 over-counts, which is safe.
- At most one tracker per line is busy at a time, and newer operations to the line park behind it. So a late H2D
  message can never reach a newer tracker of the same line.
- The R3 gate covers every H2D Rsp. Only GO-S, GO-E and GO-M can cause a wrong answer, because RspIHitI is correct
  after GO-I or GO-Err.
- An M victim with no write tracker free replays.
- Without the set-hazard stall every S3 change must reach younger operations of the set: the written row, read and
  write trackers allocated or retired, replay entries taken or freed. Forwarding allocations alone leaves a snoop
  parked on a tracker that its line's install has just retired (R14).
- The operation in S0 reads the array on the edge of the S3 write. Forwarding only to S1 and S2 leaves it with the
  old row, and an ownership write's M state and LRU update are lost to its victim choice (R15).
