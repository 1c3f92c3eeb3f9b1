=============
Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
Each finding below comes with the case that broke the plan, and the plan was
then changed. The first set (R) came from the review of the whole plan. The
second set (S) came from a later pass over the fixed plan and settles rules
that the interface specification states. Rows R14 to R17 came from the review
of a later revision, which binds write CQIDs to write trackers only at request
issue and removes the set-hazard stall in favour of same-set forwarding.
Rows R18 to R26 came from the review of five smaller changes: the
oldest-first D2H Rsp pick, the wakes of weak writes and of operations
waiting for a free read tracker, and three mechanisms built without review
before (the allocation hold for the line lookup of illegal messages, stale
counts at link-down and per-bank ECC error lanes).

Severity is high where data is lost, ownership is duplicated or the block
can hang, and medium where a message goes out that should not.

The last column names harness scenarios and test-list entries run by
``make test``, tag pipeline unit tests, bound-checker assertions and the
model-checking runs of ``make rumur``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - item
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - R1
     - One replay entry is free. S0 issues three AXI operations in three
       cycles, all three miss with no read tracker free, and all three need
       a replay entry in S3. One is lost or S3 stalls.
     - high
     - S0 issues an AXI operation only while free replay entries outnumber
       the AXI operations in S1 to S3. A replayed operation keeps its entry
       until it leaves S3.
     - Top-level ``replay_admission`` (seeds 1 and 2). Tag unit test
       ``r1_replay_full``. The bound checker asserts that the replay buffer
       never overflows. ``make rumur``: the pipeline model overflows with
       the rule removed and runs clean with it.
   * - R2
     - A write tracker for line X retires while a read of X is between S1
       and S3. The read parks on a free tracker and never wakes. If the
       tracker is reused for another line, a snoop of X forwards that line's
       data and marks its real data Bogus.
     - high
     - CAM hits carried in S2 and S3 drop trackers that retire in flight, S3
       reads the live tracker flags, and an operation whose tracker retired
       in the window replays at once.
     - Top-level ``tracker_retire_window``, and ``tracker_window_reuse_1``
       with the retiring tracker taken again for another line. Tag unit
       tests ``r2_retire_window_read_s1`` to ``_s3`` and
       ``r2_retire_window_snoop_s1`` to ``_s3``. The bound checker asserts
       that no operation parks on a free tracker. ``make rumur`` shows the
       fault with the fix removed.
   * - R3
     - GO-E for a RdAny of X, then SnpInv X before the data. The GO waits
       behind other responses, the snoop sees no GO and answers RspIHitI,
       and the install then writes E. Two agents can now write X.
     - high
     - H2D Rsp is applied within a fixed number of cycles and never waits
       behind other work. A snoop enters S1 only after every H2D Rsp
       accepted in its cycle or earlier has been applied.
     - ``go_snoop_r3`` (seeds 1 and 2) and ``go_snoop_rsp_stalled`` (seeds
       1 and 2), every GO state. ``make rumur`` shows the fault with the
       fix removed.
   * - R4
     - A DirtyEvict waits for a D2H Req credit. A snoop takes its data with
       RspIFwdM, and the DirtyEvict then goes out for a line the device no
       longer holds.
     - medium
     - A snoop that finds an evict not yet issued cancels it, and the
       tracker retires without a message. Issue and the snoop decision for
       one tracker never fall in one cycle.
     - ``cancel_unissued_evict`` holds the D2H Req credits at zero and
       reaches the cancel (RspIFwdM with the dirty data and no DirtyEvict),
       dirty and clean. ``evict_issue_vs_snoop_cycle`` checks that exactly
       one real copy of the dirty data reaches the host.
       ``tracker_window_issue_evict_1`` and ``_2`` land the snoop in every
       cycle from 12 before to 8 after the issue and reach both the cancel
       and the issued evict. ``make rumur`` shows both faults (no cancel,
       and cancel in the issue cycle) with the fixes removed.
   * - R5
     - A partial write misses and its RdOwn is outstanding. The whole-cache
       flush sweeps past the set, finds no busy write tracker and sends
       CacheFlushed. GO-M then installs M after the host cleared its snoop
       filter. Replays also allocated during the flush.
     - high
     - The flush stops all allocation, replays included, waits for every
       read, write and CLFlush tracker, then sweeps, waits for its evicts
       and only then sends CacheFlushed.
     - Every scenario ends with a whole-cache flush, and the scoreboard
       checks that nothing is outstanding or held M when CacheFlushed is
       sent and that no request falls between CacheFlushed and its GO-I. No
       directed test starts a flush with misses and parked replays
       outstanding yet.
   * - R6
     - A read times out, its SLVERR leaves and its reorder slot is reused.
       The late fill lands in the reused slot and the new read returns the
       wrong line with OKAY. Operations parked on the tracker hang. A
       timed-out weak write releases the ordered-ID fence and its late data
       goes out after the descriptor.
     - high
     - A timed-out tracker is orphaned. Its late install forwards nothing,
       parked operations complete with SLVERR, its CQID stays reserved, and
       a timed-out weak write keeps the fence until its CQID is freed.
     - ``timeout_rd_any_1``, ``late_go_e_1``, ``late_go_i_1``,
       ``late_duplicate_1``, ``orphan_count_1``, ``late_extcmp_1``,
       ``fence_orphan_1``; assertions ``a_timeout_install_once`` and the
       orphan checks in the read-tracker, write-tracker and tag checkers
   * - R7
     - link_up falls and the sweep starts. link_up rises mid-sweep, credits
       return and an ownership write installs M in a set not yet swept,
       which the sweep then clears. Queued D2H requests leave after link-up
       with freed CQIDs. A reset of the block alone with link_up high
       returns credits twice.
     - high
     - Reset and link-down share one recovery: empty the D2H queues, abort
       every tracker, sweep, and return credits and open the ports only with
       link_up high after a rising edge seen after the sweep began.
     - ``link_down_slverr_1``, ``_2``, ``reset_mid_traffic_1``,
       ``link_down_mid_traffic_1``, ``reset_first_access_1``,
       ``reset_traffic_1``, ``_2``, each checked cycle by cycle against the
       recovery timing of the interface specification
   * - R8
     - The mixed load needs about 1.5 D2H requests and 1.9 H2D responses per
       cycle. One message per cycle caps both data directions near 0.55
       lines per cycle.
     - high
     - D2H Req and H2D Rsp have two lanes, with up to two credits returned
       per cycle.
     - ``mixed_bw`` measures both data directions. The bound checker
       asserts that lane 1 is valid only with lane 0 and that no lane goes
       out without a credit.
   * - R9
     - 64 write trackers at 200 to 900 ns host latency carry at most 0.67
       lines per cycle of write data (0.26 at the mean) against the 0.8
       target. The plan met it only with a shorter host write latency than
       the requirements give.
     - high
     - None in the design. The harness keeps the required latencies, the
       D2H half of the mixed target is a known issue with this bound, and a
       sweep of the host write latency shows where the block itself limits.
     - ``mixed_bw`` at 200 to 900 ns and ``mixed_wr_200`` at a 200 ns write
       latency. Both report the miss, which is a known issue.
   * - R10
     - One single-port tag array per bank sees about 0.6 to 0.75 reads and
       0.2 allocation writes per cycle, near its limit once stalls and
       replays are added.
     - high
     - Each bank's tag array is split into even and odd halves. An
       allocation write blocks reads of its own half only, and installs read
       no tags.
     - ``mixed_bw`` exercises both tag halves. The harness does not yet
       count S0 cycles lost to tag-port conflicts.
   * - R11
     - A hit burst delivers from four banks to one reorder buffer in one
       cycle, four banks evict into the write-tracker buffer at once, and
       H2D Data and ownership data both write one fill buffer. Each buffer
       has one write port.
     - high
     - Bank outputs wait on a return network that gives each port one line
       per cycle. Write trackers are allocated at most one per cycle.
       Ownership data stays in the port write buffer until the install.
     - ``hit_burst`` (one line per cycle into one port) and
       ``stream_rd_bw``.
   * - R12
     - The 256 KiB layout build keeps full-size trackers and comes to about
       130,000 cells, past what routes in the memory of one machine.
     - high
     - Synthesis measures the cell count. Past the limit, layout runs unit
       by unit at full tracker size from one config and SDC, and tracker
       fields that no CAM searches live in register files.
     - ``make synth`` measures 834,931 cells for the full build, so
       ``make pnr`` must run unit by unit or at reduced size. ``make pnr``
       is not built yet.
   * - R13
     - With installs at fixed top priority, a snoop with no fill pending can
       wait behind a run of installs, so the 16-cycle snoop bound cannot
       hold.
     - medium
     - Snoops and installs take turns ahead of all other work, so a snoop
       waits at most one cycle for an install.
     - The snoop latency report of every scenario with snoops.
       ``mixed_bw`` (12 cycles), ``snoop_cached_1`` and ``rmw_snoop_lat_1``
       stay within 16 cycles. Snoops that wait for a just-completed fill
       (``snoop_fill_1``, ``go_snoop_r3``) reach 23 cycles and more, which
       is a known issue. No formal proof of the bound yet.
   * - R14
     - Read tracker T of line X has GO-E and its data. The install of X
       enters S0 in cycle c and a SnpInv of X in c+1, with no set stall.
       The snoop hits T (busy, GO received) in S1. In c+3 the install
       retires T in S3, but releases are not forwarded, so in c+4 the snoop
       parks on the free T, is never woken and never answered. A read that
       hits a replay entry freed by the operation ahead of it in S3 is lost
       the same way.
     - high
     - Releases are forwarded like allocations: a retired read tracker and
       a freed replay entry are cleared from the CAM hits of younger
       operations of the line in S1 and S2. Nothing parks on a free tracker
       or replay entry.
     - ``make rumur``: ``iny_tag_pipe`` with FIX_R14 off finds the
       parked-on-a-free-tracker counterexample. Tag unit tests
       ``r14_snoop_behind_install`` and ``r14_read_behind_install`` put a
       SnpInv or a read of the line from two cycles before to five after
       its install. Assertions ``a_park_rt_live`` and
       ``a_park_entry_valid``. Tag unit test ``r14_read_behind_replay``
       sends a second read of the line in each of ten cycles around the
       replay of the read parked ahead of it, and requires reads one, two
       and three cycles behind that replay, so the freed entry meets the
       second read in S2, S1 and S0.
   * - R15
     - An ownership write W to X (way 7, E, next pseudo-LRU victim) is in
       S3 in cycle c and writes M and the LRU bits with a masked state
       write and no tag write, so the tag-half rule does not hold S0. A
       read R of Y in the same set is in S0 in cycle c and reads the old
       row on the same edge. W has left by c+1. R evicts way 7 as a clean E
       line without a message, and the data of W is lost.
     - high
     - S3 keeps its writes for one more cycle and forwards them to the
       operation that was in S0 on the edge of the write.
     - ``make rumur``: ``iny_tag_pipe`` with FIX_R15 off finds an
       operation deciding on the stale row. Tag unit test
       ``r15_own_write_victim`` puts a same-set read miss from two cycles
       before to three after an ownership-write hit on the next victim.
       Tag unit test ``r15_snoop_own_write`` puts a SnpInv of the written
       line from two cycles before to three after the ownership-write hit.
       ``r15_read_around_snoop`` and ``r15_snoop_around_snoop`` put a
       same-set read miss or a same-set SnpData from two cycles before to
       three after a SnpInv that takes an E line to I.
   * - R16
     - Fills of ten lines of one set in bank 0 arrive one per cycle and the
       host snoops each line at once. S0 alternates installs and snoops, so
       it serves snoops at half rate, and the set stall lets one snoop of
       the set through every four cycles.
     - medium
     - Snoops go ahead of installs, except the install of a waiting snoop's
       own line, and an install goes after at most four snoops. The
       interface specification states the snoop bound as a function of the
       snoops ahead in the bank.
     - ``snoop_burst_set_1``: ten fills of one set of bank 0 snooped at
       their GO, with snoops of six cached lines of the set one per cycle.
       The snoop latency report of every scenario with snoops counts the
       snoops over the bound and those outside its arrival condition.
   * - R17
     - The host stops answering write-class requests but still answers
       reads. All 64 bound write CQIDs time out and stay reserved. A read
       miss to Y takes a spare write tracker as DirtyEvict for victim X,
       which can never get a CQID and, aging only while bound, never times
       out. Every later read of X parks on it and gets neither data nor
       SLVERR.
     - medium
     - Every write tracker ages from allocation, bound or not. An unbound
       tracker that times out answers its AXI write and the operations
       parked on it with SLVERR, keeps its data and still sends its request
       once it gets a CQID, so a dirty victim reaches the host once.
     - ``write_stall_reads_1``: 64 strong writes time out, 16 misses take
       the spare trackers, reads of their victims answer SLVERR within the
       bound, and each dirty line reaches the host once after the host
       answers again. ``wr_cqids_held_1`` does the same with every write
       CQID held by an orphan.
   * - R18
     - An age matrix that writes only the row of a new snoop tracker keeps a
       bit from the tracker's previous use. Tracker 9 waits for an install
       while tracker 5 is answered and reused. Each row then calls the
       other older, and when both become ready neither is picked. D2H Rsp
       stops and every later snoop waits behind them.
     - high
     - The matrix keeps one bit per pair of trackers, written whenever
       either is allocated, so the order cannot contradict itself.
     - Assertion ``a_age_order`` (the matrix against the accept cycles of
       every pair of busy trackers) and ``a_rsp_oldest`` in every
       simulation. ``snoop_rsp_count_1`` part (c) reuses trackers around a
       snoop that waits for its install.
   * - R19
     - With oldest-first responses, a snoop of another bank that waited for
       an install becomes ready in the same cycle as snoop A, which has
       four snoops ahead in its bank, and goes first. A takes 17 cycles,
       although the old arrival rule (at most five outstanding per bank)
       promised 16. A pick that added a register stage would do the same.
     - medium
     - The bound counts every older unanswered snoop of any bank, and the
       arrival rule is at most five snoops outstanding in the whole block.
       The pick is made in the cycle the result arrives, with no new stage.
     - The snoop latency report of every scenario checks each snoop
       against the new bound and its arrival rule.
   * - R20
     - The oldest ready response is on offer and transfers. In that cycle
       it is still the oldest pending one, so it is picked again and sent
       twice. Separately, an offer held across a link-down goes out after
       recovery with a UQID from before it.
     - high
     - The pending bit clears on the transfer and the pick uses the
       registered pending vector, so a transferred response is never
       offered again. D2H valids are low from the link-down on, and
       recovery clears the pending responses.
     - ``snoop_rsp_count_1`` parts (a), (b) and (d) count the responses
       per UQID, back to back and across two link-downs.
   * - R21
     - A weak write over the weak cap that wakes only on the retire of a
       weak write tracker misses that retire when it falls in the cycle
       the write parks, and never wakes when the cap is raised while
       orphans hold every weak slot.
     - high
     - A parked weak write wakes while the live weak count is below the
       live cap and a write tracker is free or retiring, or when a weak
       tracker retired in the cycle before. Parked weak writes of a bank
       leave one at a time in round robin, so a freed slot is not taken by
       a burst of replays.
     - ``weak_cap_wake_1`` (cap 1, ExtCmp from four cycles before to four
       after the second write, and a cap raise with orphaned holders).
   * - R22
     - An operation that needs a read tracker reaches S3 while allocation
       is held for a line lookup, and parks until a read tracker of its
       bank retires. In a bank with no busy read tracker none ever does.
       A wake on the rising edge of the free flag has the same fault when
       the edge comes in the cycle the operation parks.
     - high
     - A separate wait kind for a free read tracker wakes on a retire of
       the bank or while the bank's free flag is high, checked every
       cycle. The wait for a fill's install keeps its own kind.
     - ``illegal_busy_read_1`` to ``_3``, ``read_tracker_after_hold_1``,
       tag unit tests ``alloc_hold_read`` and ``alloc_hold_upgrade``,
       assertion ``a_rt_alloc_wakes``.
   * - R23
     - A host sends a message that is illegal for a busy read tracker every
       other cycle. The allocation holds overlap, so no bank allocates a
       read tracker for as long as the host does so.
     - medium
     - A bank is held only while it has at most 16 free trackers. The free
       list is a FIFO with one push per cycle, and the line is read at most
       15 cycles after the check, so a tracker freed meanwhile cannot be
       taken again before the read. The hold was later removed in favour of
       a generation per read tracker (row F18).
     - ``illegal_storm_1``: 5,000 illegal messages over 10,000 cycles under
       streamed reads, which must keep completing.
   * - R24
     - After a link-down, a W beat walker that was stale at the pulse
       pushes a line into a queue after the pulse, where the stale count
       does not include it. A descriptor on an ordered ID then goes to the
       host with OKAY while its packet fails.
     - high
     - No change. The case was run and the walker's pushes after the
       pulse already fail, so both writes end with SLVERR.
     - ``link_down_fence_1``: packet and descriptor across a link-down with
       the link up again during the sweep and W beats after the ports
       open, and a 16-line read burst with full lane queues.
   * - R25
     - A read of a line with an ECC error waits at the head of its bank's
       queue and is read from the array again every cycle. If each read
       reports its error, one AXI read counts two to four times.
     - low
     - No change. The error is counted once per line read that issues.
     - ``ecc_count_once_1``: single and double-bit errors read among 0 to
       31 hits of other banks on one port.
   * - R26
     - Every weak slot is held by an orphaned weak write whose host never
       answers. A weak write waiting for a slot waits until a link-down,
       and the specification promises no timeout for an operation that
       holds no tracker.
     - medium
     - None in the design. With the wake of R21 a raise of
       ``WEAK_WRITE_CAP`` frees the wait. Without one the write waits, and
       this is listed as a known issue.
     - ``weak_cap_wake_1`` checks the cap raise.
   * - S1
     - The host sends GO-E and then a snoop for the same line, and the link
       layer presents the snoop before the GO. No internal rule can help,
       because the GO has not reached the block.
     - high
     - The link layer must present an H2D Req only after every H2D Rsp sent
       before it has been accepted. The interface specification states this
       as a port rule.
     - ``go_snoop_rsp_stalled`` (seeds 1 and 2) holds the GO back with the
       snoop queued behind it under the port rule.
   * - S2
     - A read times out and is answered SLVERR. The late GO-M is then
       dropped as useless, and the only current copy of the line is lost.
       With RdOwnNoData, the host gives ownership with no data to install.
     - high
     - A late GO and its data are installed in the GO state as usual. Only
       the AXI response is suppressed. The write data of RdOwn and
       RdOwnNoData is kept until the GO and merged in then.
     - ``late_go_m_1`` (partial RdOwn, late GO-M, the merged line reaches
       the host exactly once), ``timeout_rd_own_nodata_1``, ``late_go_s_1``
   * - S3
     - A write waits at the ordered-ID fence behind a weak write that has
       timed out and never gets its ExtCmp, so the port hangs. A whole-cache
       flush that waits for the same orphaned tracker never ends and holds
       every AXI port.
     - high
     - The held write completes with SLVERR without being issued. The flush
       ends with FLUSH_STATUS.ERROR, sends no CacheFlushed and releases AXI
       traffic.
     - ``fence_orphan_1``, ``flush_orphan_1``, ``timeout_cache_flushed_1``;
       assertion that no CacheFlushed leaves with an orphan present
   * - S4
     - After a reset with link_up held high, the ports stay closed until a
       link edge that may never come, so engines hang and tests of the first
       cycle after reset cannot run.
     - medium
     - Recovery ends with the sweep. AXI ports then open and answer SLVERR
       until the link is active. Only H2D credits and coherent traffic wait
       for the link_up rising edge, and APB is open whenever rst_n is high.
     - ``link_down_slverr`` (seeds 1 and 2) and ``reset_traffic``.
   * - S5
     - Weak writes take all 64 write trackers and all 16 replay entries of a
       bank. A read miss then cannot park, and its victim cannot get a write
       tracker for the DirtyEvict, so nothing moves until ExtCmp arrives.
     - high
     - Weak writes hold at most WEAK_WRITE_CAP write trackers, and
       operations waiting for a write tracker use at most 8 of a bank's 16
       replay entries.
     - ``mixed_bw`` runs weak writes against the cap. The H2D half of the
       mixed target stays a known issue.
   * - S6
     - The data-array queue of a bank is full when an operation reaches S3.
       S3 stalls, a snoop behind it misses its latency bound, and an install
       behind it cannot free the fill the queue is waiting on.
     - high
     - A queue entry is reserved when the operation is issued into the
       pipeline, with entries held back for snoops, so S3 never waits.
     - ``rmw_snoop_latency`` sends partial ownership writes that hit M into
       every bank each cycle and measures the snoop latency against 16
       cycles.

Held write-tracker entries, snoop classes and error decisions
-------------------------------------------------------------

The first full-build timing showed one chain of decisions across five units in a cycle: the write-tracker retire
stage, the free pick with the weak-write cap, the round robin over the banks and every bank's S3 victim choice. We
replaced the grant by entries that each bank holds ahead in registers, kept writes that need an entry at the head of
their port lane, split snoops into a fast and a waiting class, and settled three open points of the specification
(illegal drops, drops to free CQIDs and first-error ties). One reviewer read the plan of the change (rows R27 to
R31), and a second one the concrete mechanism with the new decisions (rows F1 to F23).

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - item
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - R27
     - Every bank holds an entry and four banks allocate in one cycle for four write kinds. The allocation fields
       sit in one-write-port register files, so one entry keeps its previous line and an ItoMWr goes out to the
       wrong address.
     - high
     - The fields written at allocation are flops with one write port per bank, selected by an owner register per
       entry that is set when the entry is refilled. An assertion checks one write per entry and cycle.
     - ``four_bank_writes_1``, tag unit test ``alloc_four_banks``, the write-port assertion in ``iny_wb_chk``
   * - R28
     - WEAK_WRITE_CAP is 1 and the one weak slot goes to a bank with no weak write. A weak write to another bank
       waits for ever, and so does the ordered descriptor behind it.
     - high
     - A slot is granted only to a bank that asks for one for an offered weak lane head or a woken weak write, and
       goes back when none waits or when the cap is written.
     - ``weak_cap_fence_1`` (caps 1 to 3, lines in every bank, cap lowered), tag unit test ``weak_caps``
   * - R29
     - The whole-cache flush waits for every write tracker to retire, and an entry held by a bank retires only
       after S3 takes it, which the flush forbids. The flush never ends.
     - high
     - The flush and idle checks count only entries that hold a line. Held entries stay with their banks.
     - ``flush_idle_dirty_1``, tag unit test ``r29_flush_held``
   * - R30
     - A bank holds an entry for a long idle time with a small TIMEOUT_TICK. The entry times out holding no line
       and the write that takes it later fails at once.
     - high
     - Taking the entry in S3 is its allocation, and its age starts then.
     - ``idle_tick_writes_1``, tag unit test ``r30_idle_timeout``
   * - R31
     - S0 issues two weak writes into a bank that holds one entry, and the second replays. Four ports streaming
       weak writes into one bank fill its replay buffer and stop every AXI operation of the bank.
     - medium
     - S0 claims the entry and the slot for the write it issues and issues no other such write until the register
       is refilled. A victim takes only the victim register. Writes that need an entry wait at their lane heads.
     - ``weak_stream_reads_1``, tag unit test ``r31_weak_stream``, the assertion that a write reaches S3 only with
       its claim
   * - F1
     - A claimed index is neither used nor returned when its write parks behind a flush hold, behind an older
       parked operation or replays at once, so each flush loses entries until writes hang.
     - high
     - S3 returns the claim on every outcome that does not allocate it.
     - ``held_entry_cases_1``, the assertion that a claim is resolved within 32 cycles
   * - F2
     - A weak write that evicts its line first uses its entry for the evict and keeps its slot, so at cap 1 every
       later weak write hangs.
     - high
     - The weak write returns its slot in that S3 and asks again when woken.
     - ``held_entry_cases_1``, the per-bank slot count assertion
   * - F3
     - A woken weak write never gets a slot, because only lane heads raise the slot request.
     - high
     - Woken weak writes raise the request as well.
     - ``held_entry_cases_1``
   * - F4
     - A bank holds the only slot for a weak head that lacks its port's weak token, and the bank with the token
       has no slot.
     - high
     - None needed: a port offers only the weak head that holds its token, and the slot request follows the offered
       head.
     - ``weak_cap_fence_1``
   * - F5
     - A registered slot request is granted twice, or a slot is returned in the cycle it is claimed, and the slot
       count drifts.
     - high
     - The grant is made from the registered request and the bank's slot register, never to a bank that holds a
       slot, and the bank drops its request in a grant cycle. No return in a claim cycle.
     - the per-bank slot count assertion in ``iny_wb_chk``
   * - F6
     - A link abort meets a refill or a slot grant in one cycle, so one entry can sit in two banks.
     - high
     - No refill or grant is driven in the abort cycle or while the abort lasts, and the drop wins over every
       claim, take and return of its cycle.
     - ``link_down_mid_traffic_1``, the one-bank-per-entry assertion
   * - F7
     - With allocation disabled an ownership write goes out as ItoMWr or WrInv but claims no entry, and replays for
       ever.
     - high
     - Such a write claims like a strong write, with the ALLOC_EN value it saw in S0 carried through the pipeline.
     - ``held_entry_cases_1``
   * - F8
     - Entries partitioned by bank let weak writes take all of one bank's entries.
     - high
     - Entries are shared by all banks (the partition also dropped ``stream_rd`` below 92% on one seed and failed
       ``write_stall_reads_1``).
     - ``write_stall_reads_1``, ``held_entry_cases_1``
   * - F9
     - With registered arbiter inputs a DirtyEvict is issued in the cycle a snoop cancels it.
     - high
     - The same-cycle snoop still masks the request offer and the pull commit after the arbiter.
     - ``evict_snoop_race_11``, the Bogus property of ``make formal``
   * - F10
     - A retire picked from a registered abort answers OKAY in the first recovery cycle.
     - medium
     - The retire takes its SLVERR from the live link state.
     - ``link_down_mid_traffic_1``
   * - F11
     - A cap lowered with slots out lets up to four more weak writes allocate after the write.
     - medium
     - The specification states from which cycle a cap write applies, and a slot is not claimed once a recall is
       seen.
     - ``weak_cap_fence_1``
   * - F12
     - With few free entries the write register takes every refill and victims of its bank starve.
     - medium
     - The victim register is refilled first, the write register only while a write waits for it, and an idle
       write entry goes back.
     - ``write_stall_reads_1``, ``mixed_bw``
   * - F13
     - The 8-cycle turns of the waiting class run through D2H Rsp stalls and are missing from the fast bound.
     - medium
     - The turns are counted in fast sends and new snoops taken, and the fast bound carries a turn term.
     - the turn assertions in ``iny_snp_chk``, the harness bound checks
   * - F14
     - A snoop that replays at once after its write tracker retires drops into the waiting class.
     - medium
     - None needed: a snoop parks only on a read tracker whose GO has arrived, which retires only at its own
       install, so no snoop replays at once.
     - tag unit tests ``r2_retire_window_snoop_s1`` to ``_s3``
   * - F15
     - A tracker left as it was after an illegal Drop never completes with timeouts off.
     - high
     - None in the design: the decision stands, and the specification states that such a tracker waits for a legal
       answer, a timeout, a link-down or a reset.
     - ``drop_then_answer_1`` and ``_2``
   * - F16
     - Three places of the specification still described the old Drop rule.
     - low
     - Rewritten, with every request kind named.
     - ``illegal_drop_kinds_1`` and ``_3``
   * - F17
     - "Lowest source" for ERR_FIRST ties could not be checked, because sources were not numbered.
     - medium
     - The specification numbers the sources and orders the H2D input's events by acceptance. Of trackers of one
       source that time out on one tick, the lowest CQID is recorded (rows H1 to H9).
     - ``err_first_tie_1`` and ``_2``
   * - F18
     - The line logged for an illegal message to a busy read tracker reallocated in the window was not
       predictable.
     - low
     - A two-bit generation per read tracker, advanced on the edge that sets it busy. The specification gives the
       window in which the line or LINE_UNKNOWN may be logged.
     - ``illegal_storm_1``, ``illegal_busy_read_1`` to ``_3``
   * - F19
     - A read registered in the setup phase returned values from before a write's effect.
     - medium
     - The read data is taken from the registers' next values.
     - ``apb_registers_1``
   * - F20
     - A read whose setup phase fell in reset completed with reset data.
     - medium
     - Such a transfer gets one wait state.
     - ``reset_first_access_1``
   * - F21
     - Entries held by banks come out of the tracker budget.
     - low
     - The budget in the architecture notes counts them.
     - ``mixed_bw`` prints write-tracker occupancy
   * - F22
     - The CLFlush grant is still a cross-bank decision in S3.
     - medium
     - None: the grant is made from the banks' registered S2 requests and registered tracker flags, so a bank's S3
       depends only on the previous cycle's state of other banks.
     - ``make synth`` path report
   * - F23
     - A victim taken in the cycle after its refill has no owner select known a cycle ahead.
     - medium
     - The owner register is set on the refill edge.
     - ``write_stall_reads_1``, the R27 write assertion

R return on a complete burst
----------------------------

A trace of the mixed load showed each port's R return as the limit of the H2D half: a burst started on its first
line and then held R while its later lines came from other banks. We now start a burst of 2 to 16 lines only when
all its lines are in. One reviewer read that plan (rows G1 to G7).

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - item
     - failing case
     - severity
     - fix, or reason for none
     - covered by
   * - G1
     - A 64-line burst frees its first slot, a two-line burst of another ID takes it, and the long burst's later
       lines raise the short burst's arrival count, so it is marked complete with none of its own lines in.
     - high
     - Only bursts of 2 to 16 lines count, through a per-slot counted bit, and the beat walker still checks the
       filled bit of every line.
     - assertions ``a_complete_filled`` and ``a_counted_filled``; no directed test of this case yet (listed)
   * - G2
     - An ID's head moves in the cycle its next burst's last line arrives, and the completion is lost, so the ID
       is never ready again.
     - high
     - The per-ID bit is loaded from the count the new head burst holds after that edge, increment in flight
       included.
     - assertion ``a_complete_tracks`` (a build without the bypass failed it in ``mixed_wr_200``, ``mixed_bw`` and
       ``rd_hit_miss_2``)
   * - G3
     - The line count is not in the beat-walk register file, and a FIXED burst or a narrow WRAP counted from its
       byte span waits for lines that never come.
     - high
     - The count is the walker's own number of line operations, kept in flops.
     - assertion ``a_count_ops``, ``rd_hit_miss_1`` and ``_2``
   * - G4
     - A read that fails with zero data reaches its slot by another path and is never counted.
     - high
     - None needed: every slot is filled only by the return network, one write per port per cycle, and the count
       comes from that write.
     - assertion ``a_rdret_once``, ``link_down_mid_traffic_1``
   * - G5
     - The change cannot lift ``mixed_bw`` to 80% if the write CQIDs then limit it.
     - medium
     - None: measured 82.4% in ``mixed_bw`` and 89.8% in ``mixed_wr_200``.
     - ``mixed_bw``, ``mixed_wr_200``
   * - G6
     - In the cycle after a head move the walk register still holds the previous burst, so a short burst after a
       long one is judged by the old length.
     - low
     - The counted bit is copied at the head move with the same bypass.
     - assertion ``a_counted_filled``
   * - G7
     - A threshold above 128 lines deadlocks.
     - low
     - Elaboration fails for a threshold above the buffer size.
     - ``make lint``

Registered retire pick and the first-error order of one tick
------------------------------------------------------------

The second full-build timing left one failing chain: the two write-tracker retire picks drove the retiring vector
live into every bank's S2 and S3. We registered the picks, so a tracker retires in the cycle after its pick. The
same change settled which TIMEOUT the error log records first when trackers of one source time out on one tick: the
lowest CQID. One reviewer read the requirements, the specification and the plan of both changes and worked cases
through them (rows H1 to H9).

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - H1
     - With retirements always first in a lane, a fast host keeps the lane busy with retirements of reused trackers
       and a due timeout waits without bound.
     - medium
     - The lane takes the timeout first unless it took one in the cycle before while a retirement waits, so the two
       alternate and the specified two cycles per other tracker of the tick hold.
     - ``wr_timeout_bulk_1``, ``write_timeout_bulk_1``, ``wr_timeout_tie_1`` and ``_2``
   * - H2
     - With a ``TIMEOUT_TICK`` of a few cycles, lower CQIDs of a later tick are answered ahead of the rest of an
       earlier tick, and the bound of an earlier tracker grows with them.
     - medium
     - None for write trackers (listed). The read trackers load a tick's timeouts into a batch per bank only when
       the batch is empty.
     - listed; read side by assertion in ``iny_mshr_chk``
   * - H3
     - A tracker unbound at its tick is bound before its timeout is answered. It either logs a CQID after higher
       ones of the tick or logs 4095 while it holds a CQID.
     - medium
     - The specification takes the CQID held at the tick. Such a tracker timed out before its request went out and
       logs 4095 after the bound ones.
     - ``wr_timeout_tie_1`` and ``_2``
   * - H4
     - A due bit kept by CQID outlives its tracker. The CQID is bound again and the new write is orphaned a few
       cycles after allocation.
     - high
     - The candidate carries its tracker index and is dropped unless that tracker's timeout flag is still set. The
       due vectors are rebuilt every cycle from the flags.
     - assertions in ``iny_wb_chk``, ``wr_timeout_tie_1`` and ``_2``
   * - H5
     - Timeout installs picked ahead of fills delay a fill's install past the specified 10 + 5r cycles, and a snoop
       parked on that line waits with it.
     - medium
     - The bank alternates timeout installs with fill installs when both wait, and takes its timeouts lowest index
       first among themselves. The specification's window grows to 15 + 10r cycles while timeout installs are due in
       the bank, and the harness allows that window only while the ports show a timeout install may be due there.
     - assertions ``a_timeout_after_normal`` and ``a_normal_after_timeout`` in ``iny_mshr_chk``,
       ``rd_timeout_fills_1`` and ``_2``
   * - H6
     - Many read trackers of one bank timing out on one tick break the specified timeout bound, which had no growth
       term for read trackers.
     - medium
     - The specification adds 14 cycles for every other read tracker of the bank that times out on the tick, up
       to 8 x TIMEOUT_TICK + 898 cycles, from one fill install and four snoops ahead of each timeout install.
     - ``timeout_rd_any_1`` and the other read timeout tests for one tracker, ``rd_timeout_bank_1``,
       ``rd_timeout_banks_1`` and ``rd_timeout_fills_1`` and ``_2`` for the growth
   * - H7
     - A merge of the bank error slots that takes waited events first, lowest bank among them, lets two busy banks
       alternate and starve a third.
     - medium
     - The merge takes events oldest first by arrival and the lowest bank among equals, so no bank waits more than
       three cycles.
     - assertions in ``iny_mshr_tick_chk``, ``err_first_tie_1`` and ``_2``
   * - H8
     - "Ordered by CQID" cannot hold past the first event, because the banks run in parallel.
     - low
     - The specification orders only the first TIMEOUT logged of a tick and leaves the others open.
     - ``err_first_tie_1`` and ``_2``
   * - H9
     - A retirement picked just before a link-down executes in the first cycle of recovery with OKAY, or is answered
       twice, once by the lane and once by the abort.
     - high
     - A completion takes its error from the abort and link state of the retirement cycle. Aborted trackers retire
       only through the lanes, so a staged pick answers its tracker once.
     - ``link_down_mid_traffic_1``, ``link_down_twice_1`` and the write-tracker assertions

Tracker flags read in S2
------------------------

The full-build timing after the registered retire pick still failed on the S3 write-tracker index, which selected the
matched tracker's flags 80-to-1 ahead of the S3 decision. We now read the flags of the matched read and write trackers
in S2 from the registered match, and S3 applies the changes of the edge in between from registered change indexes.
One reviewer read the requirements, the specification and the plan of the change and worked cases through it (rows
J1 to J7). An assertion bound at ``iny_dcoh`` (``iny_tag_flags_chk``) checks in every test that each flag S3 decides
on equals the tracker's own. In copies with one correction removed, a test fails on it for each: the issue, pull
commit, data-left and GO corrections in the older tests, the write-tracker orphan index in ``tracker_window_timeout_1``
and the read-tracker tick in ``rt_tick_orphan_window_1``.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - J1
     - Two read trackers of a bank are orphaned on one tick. One registered orphan index per cycle names only one of
       them, so a read matched to the other parks on an orphaned tracker and waits for its late install.
     - high
     - S2 also reads whether the tracker is at its age limit and whether its data is in. S3 applies the tick with the
       function ``rt_times_out`` of ``iny_pkg``, which ``iny_mshr_bank`` uses for its own timeout.
     - ``rt_tick_orphan_window_1``, which fails on ``a_rt_flags_exact`` in a copy without the tick correction
   * - J2
     - No unit reports CLFlush changes, so a read parks on a CLFlush tracker that timed out or retired in its window.
     - high
     - The CLFlush flags stay a live read of four trackers in S3.
     - ``clflush_orphan_window_1``
   * - J3
     - The plan let an uncorrected change replay the operation, which moves an answer at the ports and contradicts the
       exact-flag assertion.
     - low
     - No replay. Read trackers retire at a link-down through their abort installs in the bank's own S3, which drops
       the match, and the registered abort enters ``rt_times_out``. Write trackers retire through the lanes, whose
       registered indexes drop the match.
     - ``link_down_tracker_window_1``, ``tracker_window_link_1``, ``link_down_mid_traffic_1``
   * - J4
     - A checker bound at ``iny_tag`` cannot see the trackers' own flags once they no longer reach the bank's S3.
     - low
     - The checker is bound at ``iny_dcoh`` and reads the flags inside ``iny_wb``, ``iny_mshr`` and ``iny_clflush``.
       The tag unit testbench runs it against its stand-in trackers.
     - every top-level test, the tag unit tests
   * - J5
     - A snoop in S3 takes the data of an issued DirtyEvict while a second snoop of the line is in S2. The second one
       reads data-left as 0 and sends the data again.
     - low
     - The data taken in S3 is forwarded to the operation in S2 by the tracker index.
     - ``snoop_pair_data_left_1``, ``evict_snoop_race_11``, ``make rumur`` (``iny_tag_pipe_no_FIX_S2_LEFT``)
   * - J6
     - The pipeline model still read the flags in S3, so a missing issue correction would pass ``make rumur``.
     - low
     - The model reads issued, data-left, busy and GO received in S2 and corrects them. Copies without the issue
       correction, the data-left forward or the GO correction each find a counterexample.
     - ``make rumur``
   * - J7
     - A unit synthesis of the tag bank cannot time the new S2 read if the select sits in ``iny_wb``.
     - low
     - The select is in the bank, whose ports carry the flag vectors, so the unit synthesis times it. The full build
       is timed by ``make synth``.
     - unit synthesis of ``iny_tag_bank``; ``make synth`` not rerun after the change

Oldest-first installs and operations failed on an orphaned tracker
------------------------------------------------------------------

Two changes were reviewed together. Each read-tracker bank now installs its complete fills in the order in which
they became complete, where it used to pick one round robin, so snoops parked on an early fill no longer wait behind
later ones. And once a tracker is orphaned, every AXI operation waiting on it ends with SLVERR, whatever a later
snoop or a late answer does to the tracker. Before, a snoop could cancel an orphaned evict between the wake of a
parked write and its replay, and the write then completed with OKAY although TIMEOUT was logged
(``tracker_window_timeout_evict_1``). One reviewer read the requirements, the specification and the plan of both
changes and worked cases through them (rows L1 to L10). The tests of the rows were written from the specification
by a verifier who did not read the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - L1
     - The plan ordered fills by the cycle their last message was applied, while the specification and the harness see
       transfers. A GO applied two cycles after its transfer and H2D Data applied later than that can swap two fills,
       so a snoop scored as having no fill pending parks on the fill that was passed.
     - medium
     - Both messages reach a read tracker a fixed two cycles after they transfer, so the order of completion is the
       order of transfer. Fills completed in the same cycle go by the completing message: H2D Rsp lane 0, lane 1,
       then H2D Data. The specification states both.
     - ``go_snoop_order_1``, assertions ``a_apply_latency``, ``a_data_applied`` and ``a_fill_pick_oldest``
   * - L2
     - An orphaned tracker whose late GO and data arrive while its timeout install is still in the bank's batch
       would take the head of the order and hold every later fill behind the batch, or install before the timeout
       install that answers its operation.
     - medium
     - Such a fill joins the order in the cycle S0 takes its timeout install, and its window runs from that cycle.
     - ``rd_timeout_late_fill_1``, assertions ``a_fill_order_head`` and ``a_orphan_install_after_timeout``
   * - L3
     - GO and H2D Data of one tracker applied in the same cycle: an insert per lane sees neither as the last message
       and never inserts the tracker, or inserts it twice.
     - high
     - A GO inserts its tracker when the data is in or arrives in the same cycle, and H2D Data only after an earlier
       GO, so each tracker is inserted exactly once.
     - ``fill_same_cycle_1``, assertion ``a_fill_order_count`` and the checker of the order FIFO
   * - L4
     - A message applied after the link-down abort has cleared the order inserts a stale entry, which installs the
       tracker's next use before its own GO and data.
     - high
     - Both H2D inputs discard messages once the link is down, and the order is held clear and takes nothing for every
       cycle of the abort.
     - ``link_down_fill_order_1``, assertion ``a_fill_order_empty_in_abort``
   * - L5
     - A mark inherited from the operation ahead fails a fresh operation of the line that arrived after the snoop had
       cancelled the orphaned evict, which saw no orphaned tracker.
     - medium
     - Every AXI operation waiting on the tracker, and every one of the line behind them, is marked in the cycle of
       the orphaning. An operation that parks later is marked only if its own S3 saw the tracker orphaned.
     - ``tracker_window_timeout_mark_1``, ``tracker_window_timeout_evict_1``, assertion ``a_line_marked``
   * - L6
     - A marked write still needed a write entry or weak slot in S0 before its S3 could fail it. With every tracker
       busy it waited until a link-down, and the reads and the ordered descriptor behind it with it.
     - high
     - A marked operation claims nothing and asks for no entry or slot.
     - ``write_host_dead_1``, assertion ``a_marked_wants_nothing``
   * - L7
     - If a parked snoop counted as an operation ahead in the line chain, a read behind it would never see the
       orphaning of the read tracker the snoop waits on.
     - high
     - Already so in the design: the replay-buffer line lookup matches AXI entries only. An assertion now checks that
       no AXI entry waits on a snoop entry.
     - ``rd_timeout_snoop_parked_1``, assertion ``a_chain_on_axi_op``
   * - L8
     - With installs in order, the GO_ERR or POISON_RECEIVED of a fill is logged as late as its install window, so
       errors of different banks more than 32 cycles apart can be recorded out of order.
     - medium
     - The specification states that these events are logged with the install and names them as exceptions to the
       32-cycle rule, and the install window grows by the error-slot wait.
     - ``err_first_go_err_1``
   * - L9
     - The plan keyed the rule on the TIMEOUT log, which for a read tracker comes up to several hundred cycles after
       the tick that orphans it.
     - low
     - The specification keys the rule on the orphaning: the eighth tick for read and CLFlush trackers, the timeout
       answer for write trackers.
     - ``rd_timeout_bank_1``
   * - L10
     - A snoop-cancelled orphan retires, but ORPHAN_COUNT was specified to drop only on the late message or at
       recovery.
     - low
     - The specification adds the cancel, which the design already did.
     - ``orphan_count_1``

Tag write stage and S2 outcome selects
--------------------------------------

The full-build timing after the S2 flag read still failed by 684 ps on one chain: an input of a tag bank's S3
decision, the decision, its state write mask (which also drove the state macro pins), the forward of the written
row into S2 of the next operation of the set, and that operation's victim choice. S2 now works out its compare and
victim choice from registers, once for each outcome the S3 operation can give the one way it may write, and the
decision drives only the final selects. A write stage after S3 drives the macros from registers, and the holding
register and the tag-half rule follow it. One reviewer read the requirements, the specification and the plan of
the change and worked cases through it (rows K1 to K4). ``iny_tag_outcome_chk`` compares every S2 result with a
plain compare of the row with the S3 write merged in, in every test.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - K1
     - A tag write now blocks its half when its operation is in the write stage, one cycle later than before. A snoop
       that arrives behind four allocations of its half waits four cycles for the half, one more than the snoop bound
       of the specification allows.
     - medium
     - ``iny_snp`` announces each snoop with the tag half of its set one cycle before the bank sees it. When every
       operation in S1 to S3 may write that half, S0 takes no port or replayed AXI operation of the half in that
       cycle, and none of the half of a snoop that waits. A replayed allocation can still add a fourth cycle while a
       snoop waits for a free replay entry, because the replays are what free it. No run has shown it.
     - tag unit test ``snoop_tag_half``, assertion ``a_snoop_tag_wait``, the per-snoop bounds of
       ``snoop_burst_set_1``, ``set_stream_1``, ``mixed_bw`` and ``rmw_snoop_lat_1``
   * - K2
     - The plan excused the recovery sweep, which clears several ways of a set in one S3, by the set-hazard stall.
       That stall holds the sweep behind older operations but no younger one behind it, so an abort install one
       cycle behind the sweep of its set would write back a row that still shows a cleared M line, and the line
       would be counted in DIRTY_LOST twice.
     - medium
     - The sweep's S3 write depends only on registers, so it is applied to the S2 row from registers, ahead of the
       outcome selects of the other operations.
     - ``iny_tag_outcome_chk``, ``dirty_lost_sweep_1``, ``link_down_twice_1``, ``reset_mid_traffic_1``,
       ``link_down_tracker_window_1``; no tag unit case, because the unit testbench drives no aborted install
   * - K3
     - With the write stage the holding register serves the operation four cycles behind the writer, where the
       tests reached only three. A build whose holding register still took S3's write would pass them and lose an
       ownership write's M state to a victim choice (R15).
     - high
     - The tag unit tests follow every S3 outcome at distances 1 to 5 against the testbench model with an exact
       pseudo-LRU model, and the R15 tests reach four cycles after the write. The pipeline model removes the
       holding register at its new place in its R15 copy, which still fails.
     - tag unit tests ``s3_follow_*`` and the R15 tests, ``make rumur``
   * - K4
     - A CLFlush grant computed a cycle earlier would need the S2 request, which now follows the S3 decision through
       the selects, to cross the four-bank arbiter in the same cycle.
     - low
     - The grant is left as it was, computed in S3 from the registered S2 requests.
     - ``make synth`` (no named path); no tag unit case, because the unit testbench drives no flush operation

Waiting-class turn at D2H Rsp after two fast sends
--------------------------------------------------

In ``go_snoop_r3_2`` the host snoops every line at its GO while H2D Rsp is stalled, so fast responses of snoops that
overtook their GO are ready at D2H Rsp in nearly every cycle, and the slowest waiting-class snoops spent about 60
cycles there waiting for a turn that came once in 9 sends. The turn now comes after ``RspTurnSends`` fast sends, a
parameter of ``iny_snp`` of its own, set to 2. The S0 turn of woken snoops stays at 8. One reviewer read the
requirements, the specification and the plan of the change and worked cases through it for 1, 2, 4 and 8 fast sends
(rows M1 to M8). The value 2 was then picked from the measured figures (``go_snoop_r3_2`` gives 80, 68 and 64 cycles
at the 99.9th percentile for 8, 4 and 2). The tests of the rows were written from the specification by a verifier
who did not read the RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - M1
     - With a turn every 2 fast sends, the statement that a fast snoop is answered within 16 cycles when ``k`` is at
       most 3 and ``n`` at most 2 no longer follows: ``u`` can reach 2 when a held fast offer and a partial count
       let two waiting responses through ahead of it, and the bound then gives 17.
     - medium
     - The specification states 16 cycles for ``k`` at most 2, which still covers a host with three snoops
       outstanding, parked ones not counted.
     - the per-snoop fast bound of the harness in every test; no directed test, because the ports cannot set up a
       partial count
   * - M2
     - The statement that a host with five snoops outstanding, parked ones included, sees ``t`` and ``u`` at 0 is
       false: one woken response and two fast ones give a turn ahead of the third fast snoop.
     - medium
     - The specification states it for four snoops outstanding, with ``t`` at 0 and ``u`` at most 2, which gives 16.
     - the per-snoop fast bound of the harness in every test
   * - M3
     - The plan kept 35 in the waiting bound, which already holds one turn of 9 cycles, so an arbiter still waiting 8
       fast sends before a lone waiting response would pass the check.
     - low
     - The waiting bound is ``27 + R + 22 w + (R + 1) v``, so ``29 + 22 w + 3 v`` for 2.
     - ``rsp_wait_turn_1``, the model self-test, planted row p05
   * - M4
     - A checker that took the turn from the design's parameter would move its checks with a wrong value.
     - medium
     - ``iny_snp_chk`` keeps the specified value as its own constant. The design's parameter is passed to the bind only
       to be compared, and a difference stops elaboration in ``make lint``.
     - ``make lint``; planted row p06, killed by ``a_wait_turn`` in simulation
   * - M5
     - The plan named the turn both ``TurnSends`` and ``RspTurnSends``, and the harness had one constant for the S0 and
       D2H Rsp turns. Moving the S0 turn to 2 as well would give 19 cycles in the M1 case.
     - medium
     - ``RspTurnSends`` sets only the D2H Rsp turn. The S0 turn stays ``WokenSnoopWait`` (8) in ``iny_tag_pkg``, and
       the harness has one constant for each.
     - the model self-test (``t`` capped by the S0 turn of 8), ``snoop_wait_turn_1``
   * - M6
     - The specification did not say that the count restarts at recovery, so a model written from it could not tell
       the order after a link-down taken with a turn due.
     - low
     - The specification states that the count restarts when recovery starts.
     - ``rsp_wait_turn_1`` (link-down with a waiting offer held on its turn, then the order after activation)
   * - M7
     - Three sentences of the design notes still gave 8 fast sends and a turn within 9 counted cycles.
     - low
     - The design notes give ``RspTurnSends`` and ``RspTurnSends + 1`` and say where the S0 turn is set.
     - document change
   * - M8
     - A turn after every fast send breaks the three-snoop statement (17 cycles), and 0 would always send the waiting
       class first.
     - low
     - ``iny_snp`` refuses values outside 2 to 8 at elaboration.
     - ``make lint``

Event stage in the maintenance unit
-----------------------------------

Laid out unit by unit, the path from the write trackers' error queue through the error log into the APB read data
and the log registers (about 2,290 ps before placement) and the path from the tag banks' eviction pulses into the
PERF counters did not fit one cycle. ``iny_maint`` now registers the error events, the corrected-error pulses and the
lookup, hit, miss and eviction pulses of the other units for one cycle before its log and counters use them. The
sources inside ``iny_maint`` (flush, CLFlush, sweep) go in directly. One reviewer read the requirements, the
specification and the plan of the change and worked cases through it (rows N1 to N3). A verifier who did not read
the RTL wrote tests that read STATUS, DIRTY_LOST, the PERF counters and ``irq`` at the first cycle the specification
allows.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - item
     - failing case
     - severity
     - fix
     - covered by
   * - N1
     - PERF_SNOOPS reads 0, an APB read of it has its setup phase in cycle S, and a SnpData transfers in S. The read
       must return 1, because a read includes every event up to the setup edge. With the stage it returns 0, and
       PERF_PULLS misses a pull D2H Data transfer of cycle S the same way. The block already counted both one cycle
       late before the change.
     - low
     - PERF_SNOOPS and PERF_PULLS count the transfer in its own cycle, with the increment formed ahead from the
       counter register so that the late pulse only selects it. They take no stage. Lookups, hits, misses and
       evictions, which the ports do not show, share the stage, so HITS plus MISSES still equals LOOKUPS.
     - ``perf_port_edge_1``, ``perf_port_edge_2``
   * - N2
     - ARM is 1. Bank 0 writes a matching line in cycle t and applies the injection, and bank 1 writes a matching
       line in t+1. A delayed ``ecc_injected`` clears ARM one cycle late, so the second line also takes the error.
     - high
     - ``ecc_injected`` is not delayed.
     - ``a_arm_cleared`` and the injection-while-armed assertion of ``iny_maint_chk`` in every test, the ECC
       injection tests
   * - N3
     - Found outside the change. Write trackers that time out on one tick leave their error queue one per cycle, so
       the last TIMEOUT of a large tick reaches the log 60 to 90 cycles after the tick. An illegal H2D Rsp accepted
       more than 32 cycles after the tick can reach the log in the same cycle as one of them, just after VALID was
       cleared, and class 6 is recorded although its cause is the later one.
     - low
     - None. The order of such events is listed as a known issue.
     - not covered
