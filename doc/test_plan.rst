=========
Test plan
=========

Every test below is written from the interface specification and checks the
block at its ports. The harness (``dv/sim``) drives the four AXI ports, plays
the host on the six link channels and reads the registers over APB. The
reference model and scoreboard (``dv/model``) check every AXI answer, the
legality of every link message for the state of its line, and the host
memory image at the end of the run. Bound checkers (``rtl/chk``) add the
assertions of each unit and are built into every top-level test.

``make test`` runs three suites:

- the scoreboard self-test (``make model-selftest``), which feeds the model
  legal and illegal message sequences and checks its verdicts,
- the tag pipeline unit testbench (``dv/unit/tag``), for the cycle windows
  that the top level reaches only by chance,
- the top-level tests of ``dv/tests/list.txt``, each with a fixed seed and
  random initial state (``+verilator+rand+reset+2``).

A test listed in ``dv/tests/known_failures.txt`` runs in every ``make test``
and is reported with its reason. It does not fail the suite, and the README
lists it with the known issues.

Top-level tests
===============

The directed tests under each heading below are in the harness file of that
feature (``dv/sim/iny_dir_*.cpp``), and the steps they share are in
``dv/sim/iny_dir_common.cpp``.

Snoop latency is reported for all snoops and for snoops with no fill
pending. The ports do not show an install, so the harness gives each fill
the latest install the specification allows (interface, Snoop latency): the
fills of a bank are taken in the order of their last GO or H2D Data, and a
fill counts as ahead of another only when its last message came in an
earlier cycle and its own latest install is not yet past. A snoop has a
fill pending when the GO of a fill of its line came before its D2H Rsp was
first valid and that fill's latest install is not before its H2D Req. The
same windows decide the class of each snoop for its bound
(``dv/model/iny_snoop_bound``).

Six of them (``link_down_fence_1``, ``ecc_count_once_1``,
``illegal_storm_1``, ``weak_cap_wake_1``, ``snoop_rsp_count_1`` and
``read_tracker_after_hold_1``) put an event on the edge of a resource
change: a link-down while a fence or a full port holds work, an ECC error
on a read that waits for its return slot, illegal messages under load, a
weak write that waits at its cap, and snoops that wait while their
trackers are reused. Where the edge falls depends on the pipeline, so each
test sweeps the timing over several cycles and prints the offsets it
reached.

AXI ports and bursts
--------------------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``rd_hit_miss_1``, ``_2``
     - Hot and fresh lines with every burst type, read data against the
       model.
     - Bursts and line operations
   * - ``rw_one_line_1``, ``_2``, ``rw_one_set_1``, ``_2``
     - Every port and write class on one line or one set, evictions under
       backpressure.
     - Where requests meet, Victims
   * - ``rw_many_sets_1`` to ``_3``, ``_7``
     - Random mix over many sets with throttled credits and snoops.
     - Channel rules
   * - ``own_write_1``, ``_2``, ``strong_write_1``, ``_2``
     - Ownership writes that hit, miss and upgrade, strong writes full and
       partial.
     - D2H requests per line operation
   * - ``long_incr_write_1``
     - Write bursts crossing two or three 1 KiB boundaries in every beat size
       and write class, read back.
     - Bursts and line operations
   * - ``write_lane_range_1``
     - Writes with every strobe set over a line of known data: one byte at
       offset 22, FIXED line beats from byte 1, unaligned 8-byte INCR,
       16-byte WRAP and 4-byte FIXED beats, in the ownership, weak and strong
       classes. Only the bytes inside each beat change, read back from the
       cache or from host memory.
     - Bursts and line operations
   * - ``write_stray_strobes_1`` to ``_3``
     - Narrow and unaligned INCR, WRAP and FIXED writes of the three classes
       that take data, with random strobes on lanes outside each beat, among
       reads of the same lines. Reads and host memory against the model.
     - Bursts and line operations

Tag pipeline and replay
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``replay_admission_1``, ``_2``
     - One bank with every read tracker busy and a full replay buffer
       (design review R1).
     - Resource rules
   * - ``set_stream_1``, ``_2``
     - Four ports at full rate with every class on 24 lines of one set,
       with snoops of the same lines.
     - Where requests meet
   * - ``snoop_burst_set_1``
     - Fills of one set snooped at their GO, beside snoops of cached lines
       of the set (design review R16).
     - Snoop latency
   * - ``park_chain_read_1``, ``_2``
     - A read of a line 0 to 4 cycles behind a write parked on the
       DirtyEvict of that line, and a read from 2 cycles before to 14
       cycles after the GO_WritePull that lets the parked chain replay
       (design review R14).
     - Where requests meet
   * - ``victim_beside_pending_1``
     - A miss finds its victim beside a way whose fill is held.
     - Victims

Read trackers and fills
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``read_tracker_after_hold_1``
     - A bank 1 read waits for its answer while five kinds of illegal H2D
       Rsp name its CQID, and bank 0 misses reach the port in every cycle
       from 3 before to 6 after each message. Every miss completes, each
       message is logged against the waiting read, and that read completes.
     - Illegal and late messages
   * - ``go_snoop_order_1``
     - In each bank six fills complete together to keep the installs busy.
       Right behind them fill A gets its H2D Data last and fill B its GO
       last, alone on H2D Rsp lane 0, from two cycles before to three after
       A's data. The install window of each fill is computed from the
       transfers alone, in the order of the last transfer and then the lane,
       and every line is snooped just after its window. The snoop must meet
       the fast-class bound, and every read returns OKAY after both its
       messages.
     - Snoop latency
   * - ``fill_same_cycle_1``
     - A tracker gets its GO and H2D Data in one cycle, on GO lane 0 or lane
       1, and three trackers of one bank complete in one cycle on the two GO
       lanes and H2D Data. Each line is snooped after its window as in
       ``go_snoop_order_1``. After each round 24 more reads take the bank's
       trackers again, and no read may return before its own messages.
     - Snoop latency

Write trackers and evictions
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``retire_window_1``
     - A write tracker retiring while a read or snoop of its line is in S1
       to S3 (design review R2).
     - Where requests meet
   * - ``rsp_lane_pairs_1``
     - The host holds the answer of a WrInv, ItoMWr, DirtyEvict,
       CleanEvict, CleanEvictNoData, WOWrInv or WOWrInvF and sends two
       H2D Rsp messages for its CQID on lanes 0 and 1 in one cycle. The
       pairs are legal ones (WritePull with GO-I or GO-Err, Fast_GO_WritePull
       and ExtCmp in both orders, ExtCmp with GO_ERR_WritePull) and ones
       whose second message is illegal after the first, such as a second
       GO, pull or ExtCmp, a GO ahead of the WritePull, ExtCmp after
       GO_ERR_WritePull and a drop beside GO_WritePull. The B, the pull data
       (sent once with the UQID of the pull taken and the byte mask), the
       error log and the messages the model drops must all follow the two
       messages taken in lane order. A write left unfinished must stay
       unanswered until its next legal answer completes it. The test fails
       when a pair did not transfer in one cycle.
     - Two-lane channels, Legal answers, Illegal and late messages
   * - ``rsp_lane_late_pull_1``
     - 33 rounds, one write request at a time on a new line. Each sends
       the last answer of its CQID on H2D Rsp lane 0 and, in the same
       cycle, a pull on lane 1 with a UQID that names no pull. Lane 0 is
       GO_WritePull or GO_ERR_WritePull on ItoMWr, DirtyEvict and WrInv,
       GO_WritePull or GO_WritePull_Drop on CleanEvict, GO-I or GO-Err on
       WrInv after a WritePull whose data has left, and GO_ERR_WritePull or
       Fast_GO_WritePull on WOWrInv and WOWrInvF, some after an earlier
       ExtCmp. Lane 1 is WritePull, GO_WritePull, GO_ERR_WritePull or
       Fast_GO_WritePull. The B and its response, the pull data of the
       pull taken (once, with its UQID, byte mask, data and Bogus 0), the
       error log and the messages the model drops follow the rules in lane
       order, as in ``rsp_lane_pairs_1``, and no D2H Data carries the UQID
       of a dropped pull. Where lane 0 retires a tracker that owes no data,
       the lane 1 pull may be logged with the line or with address 0. The
       test fails when a pair did not transfer in one cycle, a tracker did
       not finish, or fewer than nine pairs met.
     - Two-lane channels, Legal answers, Pulls and D2H Data, Illegal and
       late messages
   * - ``strong_write_3``
     - Partial strong writes whose split WrInv answers have the GO-I or
       GO-Err queued right behind the WritePull (``--host-go-with-pull``),
       so that the GO often transfers beside the WritePull on lane 1 and
       otherwise ahead of the pull data. The run fails when fewer than 500
       such pairs met in one cycle.
     - Two-lane channels, Pulls and D2H Data

Write trackers waiting for a CQID
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests hold write-class answers at the host (``hold_writes``) or D2H
Req credits at zero, so that write trackers wait without a CQID.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``victim_burst_1``
     - Eight sets of M lines and 16 misses into each with every write CQID
       bound to a held request. More than 64 dirty victims, at most 64
       write CQIDs open, each victim sent once with its data.
     - CQID map
   * - ``cancel_unbound_evict_1``
     - SnpInv of a dirty and of a clean victim whose evict cannot issue,
       with credits at zero and with every CQID bound. RspIFwdM with the
       data or RspIHitSE, and no evict afterwards.
     - Snoops
   * - ``rsp_unbound_cqid_1``
     - An H2D Rsp for every write CQID and an H2D Data while no write
       request holds a CQID. ILLEGAL_MESSAGE with address 0 for each, no
       D2H Data, and the waiting writes complete.
     - Illegal and late messages
   * - ``cqid_rebind_dup_1``
     - Duplicates of a retired WOWrInvF answer, while its CQID is free and
       after it is bound to an ItoMWr. Logged with address 0, then with the
       new line, and the ItoMWr is not disturbed.
     - Illegal and late messages
   * - ``write_stall_reads_1``
     - The host answers reads but no write-class requests. 64 strong writes
       time out, 16 misses take the spare trackers, and reads of the M lines
       answer within the bound, SLVERR exactly for the victims. Each dirty
       line reaches the host once when the host answers again.
     - Timeouts
   * - ``wr_cqids_held_1``
     - Every write CQID held by an orphan. Strong writes and a DirtyEvict
       in spare trackers time out from allocation with ID 4095, and each is
       sent once after the late answers.
     - Timeouts
   * - ``wr_timeout_bulk_1``
     - 80 strong writes with every GO_WritePull dropped. The 76 that take
       write trackers (each bank keeps one for its victims) time out on
       one tick, each answer within the widened bound, and the other 4
       wait for a tracker until link recovery fails them.
     - Timeouts

Write-tracker entries held by the banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests drive from the ports the cases of design review rows R27 to R31
and check every address and data word at the host.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``four_bank_writes_1``
     - Twelve rounds in which the four banks each take a write tracker: a
       read miss in a set of 16 M lines (DirtyEvict victim), a full weak
       write (WOWrInvF), a full strong write (ItoMWr) and a flush write of
       an M line (DirtyEvict, then CLFlush), the kinds rotating over banks
       and ports and the read swept from 8 cycles before to 3 after the
       writes. One request each, pull data and host memory equal to the
       data written, one victim with its M data (R27).
     - D2H requests per line operation, Victims
   * - ``idle_tick_writes_1``
     - TIMEOUT_TICK 64, idles of 20,000, 1,361 and 50,000 cycles, then weak
       and strong writes, full and partial, and a read miss with an M
       victim in every bank. No error is logged, ORPHAN_COUNT stays 0, irq
       stays low in every cycle and every operation completes with OKAY
       (R30).
     - Timeouts
   * - ``held_entry_cases_1``
     - Weak writes to M and E lines at WEAK_WRITE_CAP 1 and 32 under each
       clean victim policy, then 100 weak writes. A weak write behind a
       held strong write of its line, then an ordered descriptor. Weak
       bursts over the four banks from one port at caps 1 to 4. 400 weak
       writes into one bank, then weak writes at cap 1. Ownership writes
       that miss or hit S while ALLOC_EN changes every 5 cycles. 20
       whole-cache flushes under a strong-write stream. 64 held strong
       writes beside 12 read misses with M victims, and 17 held strong
       writes of one bank beside 4 such misses in that bank, which must
       complete while the writes stay held. Everything completes with OKAY
       and the weak and strong data reach host memory.
     - Resource rules, CQID map, Allocation disabled

Windows around tracker events
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tag bank decides a snoop or an AXI operation on the flags of the tracker its
line matched, and those flags change as the tracker issues its request, takes
an answer, commits a pull, retires, times out or is aborted. These tests put a
snoop of line X, an AXI operation of X, or both, in every cycle around one
such event of the tracker that holds X, all four banks in turn.

The event is placed from the ports. The host holds D2H Req credits at zero
and hands back one or two in a planned cycle, holds an answer and releases it
for a planned cycle on H2D Rsp, alone or beside the GO of another read on the
other lane, or keeps a second answer (the GO-I after a WritePull, the ExtCmp
or Fast_GO_WritePull that follows the first) until its cycle. A snoop is
queued at the host ahead of every H2D Rsp of the round and shown in its
cycle, so it may come before or after the answer under the port ordering
rule. A calibration round without stimulus measures each delay from a
planned cycle to the event.

Offsets are counted at the ports, from the transfer of the event's message to
the H2D Req of the snoop or the address handshake of the AXI operation, and
run from 12 cycles before to 8 after. A snoop is looked up about six cycles
after its H2D Req, so the early offsets put its decision ahead of the event.
For a timeout the event is the SLVERR of the operation that waited, which
comes about ten cycles after the timeout itself, so those offsets start at
20 before. Each test prints the rounds that reached every offset and fails
when one is missing after up to six more rounds aimed at it and next to it.
The block keeps a snoop decision and the issue, pull commit or timeout of the
same write tracker out of one cycle, so a snoop decided on that cycle moves
the event one or two cycles later. Such a round is counted as moved, at the
offset it was aimed at. A request that a snoop cancels is counted at its
planned cycle.

The scoreboard checks every message, every Bogus bit, every AXI answer and
the host memory image. Each round also checks that every operation is
answered, with SLVERR exactly where the specification fails it. A timeout
round also passes the recorded TIMEOUT to the scoreboard, as described under
`Requests held back at their timeout`_.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``tracker_window_issue_evict_1``, ``_2``
     - The D2H Req of a DirtyEvict, CleanEvict and CleanEvictNoData ahead of
       a strong, weak or flush write of X, on lane 0 alone or beside a
       younger request, and on lane 1 behind an older read or CLFlush.
       Snoops before the issue cancel the evict.
     - Snoops, Bogus, Two-lane channels
   * - ``tracker_window_issue_write_1``
     - The same for the WrInv, ItoMWr, WOWrInv and WOWrInvF of a strong or
       weak write of X.
     - Snoops, Where requests meet
   * - ``tracker_window_answer_evict_1``, ``_2``
     - GO_WritePull and GO_ERR_WritePull of a DirtyEvict, GO_WritePull and
       GO_WritePull_Drop of a CleanEvict, the GO-I of a CleanEvictNoData and
       of a CLFlush, on either H2D Rsp lane, and for each the later of the
       message and the pull data.
     - Bogus, Pulls and D2H Data
   * - ``tracker_window_answer_strong_1``
     - Every answer of an ItoMWr and a WrInv: GO_WritePull,
       GO_ERR_WritePull, and WritePull followed by GO-I or GO-Err. The write
       of X fails exactly on an error answer.
     - Legal answers, Completion points
   * - ``tracker_window_answer_weak_1``
     - Fast_GO_WritePull and ExtCmp in both orders and GO_ERR_WritePull
       before or after ExtCmp, for WOWrInv and WOWrInvF.
     - Legal answers, Completion points
   * - ``tracker_window_reuse_1``
     - The last answer of a DirtyEvict, CleanEvictNoData, ItoMWr or WOWrInvF
       while 75 strong writes hold the other write trackers and a strong
       write of another line, in the bank of X or in another, waits for a
       tracker, so the one X frees is taken again a few cycles after it
       retires. Which tracker is taken cannot be seen at the ports.
     - CQID map, Where requests meet
   * - ``tracker_window_timeout_evict_1``
     - At TIMEOUT_TICK 16, the timeout of an issued DirtyEvict, of a
       DirtyEvict held back by credits with a strong, weak or flush write
       parked on it, and of a CleanEvictNoData. Each operation of X fails
       and one TIMEOUT is logged, or, when the snoop cancels the evict
       first, neither. Pushes on three phases of the tick keep the timeout
       on one tick.
     - Timeouts
   * - ``tracker_window_timeout_mark_1``
     - A strong write of X parks on a DirtyEvict held back by credits, and
       nine strong, flush and weak writes of X park behind it. The evict
       times out and a SnpInv of X cancels it 1 to 4 cycles after the first
       SLVERR. A read, a partial ownership write or a partial weak write of
       X is accepted from 4 cycles before to 20 after the snoop. Every
       parked write fails, the dirty line leaves once with the snoop data,
       ORPHAN_COUNT drops to 0 with the cancel, and a fresh operation
       accepted after the snoop's D2H Rsp completes with OKAY, also while
       parked writes are still unanswered.
     - Timeouts
   * - ``tracker_window_timeout_1``
     - The same for an ItoMWr, a WOWrInvF, a CLFlush, a RdAny and a RdOwn.
     - Timeouts
   * - ``tracker_window_link_1``
     - link_up falling while a DirtyEvict, an ItoMWr or a RdAny waits for
       its answer, or 0 to 4 cycles after the GO_WritePull of a DirtyEvict
       or the Fast_GO_WritePull of a WOWrInvF. Snoops reach the cycle before
       the fall and AXI operations the cycle itself. Operations of X that
       waited on an unanswered tracker fail.
     - Reset and link recovery
   * - ``tracker_window_read_1``
     - A RdAny (every GO state) and a RdShared (GO-S, GO-I, GO-Err): the GO
       on either lane, the H2D Data from 6 cycles before to 8 after it, and
       the install, seen as the R of the read. The read fails exactly on
       GO-Err.
     - GO on a read, Snoops
   * - ``tracker_window_own_1``
     - The same for the RdOwn and RdOwnNoData of partial and full ownership
       writes (GO-E, GO-M, GO-Err), the install seen as the B.
     - GO on a read, Snoops

Snoops
------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``snoop_cached_1``, ``snoop_fill_1``
     - Snoops of recently given lines and of lines with a fill pending.
     - Snoops
   * - ``go_snoop_r3_1``, ``_2``, ``go_snoop_stalled_1``, ``_2``
     - A GO followed at once by a snoop of its line, with H2D Rsp stalled
       (design review R3).
     - Port ordering rule
   * - ``evict_snoop_race_11``, ``_12``
     - Snoops meeting evicts of the same line, Bogus data.
     - Bogus
   * - ``bogus_tracker_reuse_1``
     - Eight issued DirtyEvicts lose their data to a SnpInv, get
       GO_WritePull with ``d2h_data_ready`` low, and 40 to 64 weak writes
       take write trackers while the Bogus data waits 50 to 600 cycles.
       Each evict sends Bogus 1, its ItoMWr and every weak write Bogus 0.
     - Bogus
   * - ``bogus_reuse_traffic_1``, ``_2``
     - Random evicts, snoops aimed at them and weak writes with
       ``d2h_data_ready`` held low for 50 to 600 cycles at a time, checked
       by the scoreboard.
     - Bogus
   * - ``cancel_evict_1``, ``evict_vs_snoop_1``
     - A snoop of an evict whose request is held by credits, and credits
       returned around the snoop (design review R4).
     - Snoops
   * - ``snoop_wake_burst_1``
     - 32 snoops, eight per bank, parked on fills whose H2D Data the host
       holds, woken within about 40 cycles while new snoops of cached lines
       arrive one per cycle. Each parked snoop is answered after its data
       and is judged in the waiting class.
     - Snoop latency
   * - ``snoop_wait_turn_1``
     - A new snoop of bank 0 in every cycle while three rounds of eight
       snoops of the bank wake from their fills. Each woken snoop is
       answered within its waiting bound and before the new snoops stop.
     - Snoop latency
   * - ``snoop_rsp_credits_1``
     - D2H Rsp credits withheld for 300 cycles with fast and parked snoops
       queued, then ``d2h_rsp_ready`` held low, then random ready with late
       credit returns. Once credits return, fast-class responses leave
       oldest first.
     - Snoop latency
   * - ``rsp_wait_turn_1``
     - Twelve snoops parked on fills whose H2D Data the host holds wake
       while D2H Rsp credits are withheld and snoops of cached lines fill
       the trackers. Once the credits return, fast-class responses are
       ready at every pick, and each waiting-class response must leave
       after exactly R fast sends (``kRspTurn``), oldest first by H2D Req
       order. Three rounds run with ``d2h_rsp_ready`` high, then random at
       0.6 and 0.4, and after a waiting offer held by ready low the count
       must start again from 0. A last round follows a link-down taken
       while a waiting offer is held on its turn, and its first waiting
       response must again wait for R fast sends.
     - Snoop latency
   * - ``snoop_own_hit_1`` to ``_3``
     - In every cycle from 4 before to 10 after an ownership-write hit on X
       in E: a snoop of X, a snoop of Y in the same set, or a read miss of
       the set whose next victim is X. Also a snoop of X around a snoop
       that changes the state of Y. X and Y are written and read again
       afterwards (design review R15).
     - Where requests meet, Snoops
   * - ``snoop_rsp_count_1``
     - One D2H Rsp per snoop for a lone snoop, for 32 back-to-back snoops
       over the four banks, and for a snoop that waits for an install while
       other snoops reuse the trackers, with a new snoop landing from 16
       cycles before to 4 after the install. After a link-down with a D2H
       Rsp held on offer, no answer carries an old UQID.
     - Snoops, Snoop latency
   * - ``snoop_pair_data_left_1``
     - An M line whose DirtyEvict has gone out ahead of a strong write,
       with the host holding the answers, gets SnpData then SnpInv, or
       SnpInv then SnpInv, accepted 1, 2 and 3 cycles apart. The host
       model sends these in a directed mode, because the specification
       says a host never does and answers the second from the state the
       first left. The first snoop answers RspIFwdM with the M data, the
       second RspIHitI without data, the DirtyEvict pull carries Bogus 1,
       the M data reaches the host once with Bogus 0 and nothing is
       logged.
     - Snoops, Bogus, Where requests meet

Ordering and fences
-------------------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``hit_under_miss_id_1``
     - Hits on other IDs of a port return while a miss on one ID is held.
       Prints the hit latency with and without the miss.
     - Order of responses
   * - ``wo_fence_3``, ``_4``
     - Weak packet writes, then a descriptor on an ordered ID.
     - Ordered IDs
   * - ``weak_cap_wake_1``
     - WEAK_WRITE_CAP at 1, the first ExtCmp from 4 cycles before to 4
       after the second weak write's last W beat. Both B return with OKAY
       and the second request follows the first ExtCmp. Then one and two
       weak writes time out while holding the cap, and a weak write waiting
       behind them must issue and complete once the cap is raised, or once
       the late answers of the orphans arrive.
     - Resource rules, Timeouts
   * - ``weak_cap_fence_1``
     - Eight weak writes over the four banks and a strong descriptor on an
       ordered ID, at WEAK_WRITE_CAP 1, 2 and 3 and with the cap written
       from 3 to 1, 3 to 2 and 2 to 1 while the packets are held at the
       host. Every write completes with OKAY, the descriptor's request
       follows the last packet answer, and no weak request goes out with
       more weak requests certainly open than the cap in force (R28).
     - Ordered IDs, Resource rules
   * - ``weak_stream_reads_1``
     - Four ports read 64 cached lines of one bank, first alone and then
       beside full weak writes of fresh lines of that bank at
       WEAK_WRITE_CAP 4. A bank looks up one operation per cycle and each
       weak write takes one lookup, so the reads must keep at least their
       rate alone less the weak requests per cycle less 0.02, and reach
       0.90 lines per cycle alone. Every write completes and the cap holds
       (R31).
     - Snoop latency, Resource rules
   * - ``weak_cap_lowered_1``, ``_2``, ``_3``
     - WEAK_WRITE_CAP of 2 to 80 is written with 0 or 1 while 4 to 40 weak
       writes from every port are outstanding, with host answers after 20
       to 200 cycles. Every write completes with OKAY and reaches the host,
       and no weak request goes out above the old cap, or above the new
       one from 64 cycles after the write.
     - Register map, Resource rules

Errors, timeouts and illegal messages
-------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``go_i_err_1``, ``_2``
     - GO-I and GO-Err on reads, GO_ERR_WritePull on writes.
     - GO on a read, Error handling summary
   * - ``poison_h2d_1``
     - Poisoned H2D Data: SLVERR, POISON_RECEIVED with its CQID, poisoned
       snoop data.
     - Data array ECC, Error classes
   * - ``ecc_single_1``, ``ecc_double_hit_1``, ``ecc_double_victim_1``,
       ``ecc_double_snoop_1``
     - Errors injected over APB: single-bit correction and count, double-bit
       poisoning on AXI reads, DirtyEvict data and snoop data.
     - Data array ECC, Register map
   * - ``ecc_four_banks_1``
     - One double-bit and one single-bit line in each bank, read by all four
       ports at once in every bank each round. Every read counts once in its
       class, and the log registers match the error log model.
     - Data array ECC, Error classes
   * - ``ecc_count_once_1``
     - A single-bit and a double-bit error in bank 0, each read on port 0
       among 0 to 31 hits of banks 1 to 3, with and without R
       backpressure. ERR_COUNT0 or ERR_COUNT1 goes up by exactly one per
       read.
     - Data array ECC
   * - ``timeout_rd_any_1``, ``timeout_rd_shared_1``, ``timeout_rd_own_1``,
       ``timeout_rd_own_nodata_1``, ``timeout_strong_write_1``,
       ``timeout_weak_write_1``, ``timeout_clflush_1``,
       ``timeout_cache_flushed_1``
     - Timeout of each tracker class: SLVERR inside the window, TIMEOUT
       logged with CQID and line, ORPHAN_COUNT, later operations on the line
       (design review R6).
     - Timeouts
   * - ``late_go_m_1``, ``late_go_e_1``, ``late_go_s_1``, ``late_go_i_1``,
       ``late_go_err_1``, ``late_go_writepull_1``,
       ``late_go_writepull_drop_1``, ``late_extcmp_1``
     - Every late answer to an orphan. A late GO-M line reaches the host
       exactly once (design review S2).
     - Timeouts, Illegal and late messages
   * - ``late_duplicate_1``, ``orphan_count_1``
     - A second late message is dropped and logged. ORPHAN_COUNT follows
       three orphans down to zero.
       An orphaned DirtyEvict and an orphaned CleanEvict that a SnpInv
       cancels each leave the count.
     - Illegal and late messages
   * - ``fence_orphan_1``, ``flush_orphan_1``
     - An ordered write behind an orphaned weak write, and a whole-cache
       flush with an orphan present, both end in bounded cycles (design
       review S3).
     - Timeouts, Whole-cache flush
   * - ``write_host_dead_1``
     - The host answers no write-class request, 64 strong writes hold every
       write CQID and WEAK_WRITE_CAP is 1. A strong write of an M line makes
       a DirtyEvict that waits for a CQID and parks on it, and a weak write
       (with an ordered descriptor behind it on its port), a flush write and
       two reads of the line park behind. A weak write of another port then
       holds the only weak slot and 40 strong writes of every bank take
       every free write tracker. Every operation of the line fails within
       the timeout bound of the evict, and the evict goes out once after
       the late answers.
     - Timeouts
   * - ``rd_timeout_snoop_parked_1``
     - A read of X has its GO-E and no data, and a SnpInv of X parks on it.
       A read, an ownership write and a strong write of X are accepted
       before the tick, and a read, an ownership write and a weak write
       after the first SLVERR. Each fails with SLVERR within 200 cycles of
       the orphaning, while the snoop waits for the data that comes 500 or
       3000 cycles late and then answers. TIMEOUT is logged once and
       ORPHAN_COUNT goes 1, then 0.
     - Timeouts, Snoops
   * - ``rd_hit_miss_tick_3``, ``rw_many_sets_tick_4``
     - Normal traffic with a timeout tick far above the host latency. No
       tracker may time out.
     - Timeouts
   * - ``write_timeout_bulk_1``
     - 64 strong and weak writes time out on one tick with the host holding
       every write-class answer. SLVERR inside the widened bound, 64 TIMEOUT
       events, ORPHAN_COUNT, then the late answers reach host memory once.
     - Timeouts
   * - ``rd_timeout_bank_1``, ``rd_timeout_banks_1``
     - The host holds the answers of all 64 read trackers of one bank, then
       of all 256. The ticks start once every request is out, so each bank's
       trackers time out on one tick. Every SLVERR falls inside the window of
       the bound model (``dv/model/iny_timeout_bound``), 14 cycles wider for
       each other tracker of the bank, with R order within an ID allowed for.
       TIMEOUT is logged for each with the lowest CQID recorded, and the late
       answers free every orphan (design review H6).
       In ``rd_timeout_bank_1`` a read of the line of the highest CQID is
       accepted just after the tick that orphans it, long before its TIMEOUT
       is logged, and must fail before the late answers.
     - Timeouts, Error classes
   * - ``rd_timeout_fills_1``, ``_2``
     - 48 read trackers of banks 0 and 1 time out on one tick while 16 fills
       of other lines in each of the four banks complete among the timeout
       installs. Each fill line is snooped just after the install window of
       the snoop-bound model, ``15 + 10 r`` in banks 0 and 1 and
       ``10 + 5 r`` in banks 2 and 3, and the snoop must meet the fast-class
       bound (design review H5).
     - Timeouts, Snoop latency
   * - ``rd_timeout_late_fill_1``
     - Ten read trackers of bank 0 time out on one tick. The highest gets a
       late GO-E and H2D Data 2 to 200 cycles after the tick, and eight
       fills of the bank complete behind it. Each fill line is snooped after
       its window, and the late-filled line after ``15 + 10 r`` cycles from
       the later of its last message and its SLVERR. Every snoop meets the
       fast-class bound, the ten reads fail and the eight return OKAY.
     - Timeouts, Snoop latency
   * - ``err_first_go_err_1``
     - A GO-Err or poisoned fill F0 completes behind eight fills of its
       bank, with or without timeout installs due, and in half the rounds a
       fill F1 of the next bank gets the same error 35 cycles later. An
       illegal GO is accepted 33 cycles after the latest install of F0, and
       ERR_FIRST must record F0, F1 or the first TIMEOUT, never the illegal
       message. The counts match.
     - Error classes, Snoop latency
   * - ``illegal_rsp_busy_1``
     - H2D Rsp opcodes and GO states outside the enums or not allowed by the
       request, and H2D Data for a write tracker, sent to busy trackers. Each
       is logged with the tracker's CQID and line, and both requests then
       complete.
     - Illegal and late messages, Error classes
   * - ``illegal_busy_read_1`` to ``_3``,
       ``illegal_busy_clflush_1`` to ``_3``
     - An H2D Rsp that a held RdAny, or a held CLFlush, does not allow,
       with one operation into each bank from 8 cycles before to 8 cycles
       after it: read misses, ownership writes that miss or hit E, strong
       and weak write misses. Every operation completes while the tracker
       waits, and the message is logged once with the tracker's CQID and
       line.
     - Illegal and late messages, Error classes
   * - ``illegal_storm_1``
     - WritePull for an unanswered read's CQID every other cycle for 10,000
       cycles while four ports stream reads. Reads keep completing (no gap
       of 2,000 cycles), the rate is reported against the same stream
       without the storm, ILLEGAL_MESSAGE counts every message and every
       sampled first-error record names the read.
     - Illegal and late messages

Illegal drops and first-error ties
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An illegal message leaves its tracker as it was. These tests check that a
GO_WritePull_Drop changes nothing until the legal answer arrives, and which
error ERR_FIRST keeps when several reach the log together.

For a tie of timeouts we allocate the trackers while ``TIMEOUT_TICK`` is 0,
so their ages stay 0, and then write the tick. Part of the first batch,
the lowest CQID among them first, is answered before a second batch is
issued, so a young tracker can hold the lowest CQID of the tick. The host
holds every other answer and no other operation runs in the banks. The
expected record comes from the error-log model, which orders the trackers
of one tick by CQID and puts unbound write trackers last. Each round prints
how many trackers timed out within half a tick of the first timeout, and
fails when that is not all of them or fewer than two.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``drop_then_answer_1``, ``_2``
     - GO_WritePull_Drop for a DirtyEvict (ahead of a strong write of its M
       line), a WrInv, an ItoMWr and a RdOwn, twice each. For 400 cycles
       after the drop there is no data, no new request for the line and no
       AXI answer, and one ILLEGAL_DROP names the CQID and line. The held
       legal answer then completes the write with OKAY. The pull data and
       host memory hold the data written, and the RdOwn line, read back
       and flushed, holds the fill merged with the write.
     - Illegal and late messages, Pulls and D2H Data
   * - ``drop_free_cqid_1``
     - GO_WritePull_Drop and one other opcode for a free read CQID, an
       unbound write CQID, a CLFlush CQID, CacheFlushed, a CQID above 324,
       and the CQIDs of a read, a strong write, a weak write and a CLFlush
       that have just retired. Each is one ILLEGAL_MESSAGE with its CQID
       and address 0, and nothing is answered.
     - Illegal and late messages, Error classes
   * - ``err_first_tie_1``, ``_2``
     - Two illegal messages accepted together: free CQIDs on both H2D Rsp
       lanes (the lower CQID on either lane), an illegal drop for a held
       RdAny and a free-CQID message on the other lane, both orders, and an
       H2D Rsp with H2D Data. ERR_FIRST holds the message accepted first
       (lane 0, then lane 1, then H2D Data), whatever the classes. Three
       rounds of read misses in two to four banks, one to three in each,
       and two rounds of three or four CLFlush writes of I lines, time out on
       one tick. ERR_FIRST holds the lowest CQID of the tick.
     - Error classes, Timeouts
   * - ``wr_timeout_tie_1``, ``_2``
     - Two rounds of two to eight strong and weak writes, full and
       partial, time out on one tick, and ERR_FIRST holds the lowest CQID.
       Then 64 bound and 4 to 8 unbound strong writes time out on one tick,
       and the lowest bound CQID is recorded. Last, 64 bound trackers aged
       ahead time out three or four ticks before 2 to 6 unbound ones, and
       the second tick records ID 4095 with the line of one of them. Every
       unbound write sends its request once after the late answers.
     - Error classes, Timeouts

Trackers in their last cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests put an operation on a line in the cycles where the line's tracker
is orphaned, retires or is aborted, and two snoops of one line against an
issued DirtyEvict. The block gives no port event at the tick, so the orphan
sweeps find it from the answers. Reads that park on the tracker are woken by
its orphaning and all answer in one cycle, and the first read answered in
another cycle is the first one failed by its own lookup. Each sweep prints the
offsets it reached around that read and fails when one from 4 before to 4
after is missing.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``rt_tick_orphan_window_1``
     - Two or three read trackers of one bank, or two in each of two banks,
       allocated at TIMEOUT_TICK 0 with their answers held, time out on one
       tick of 16 cycles. A read of the line of the highest CQID of each
       bank is accepted at every cycle from 10 before to 5 after the first
       read failed by its own lookup, with a read hit behind it on its ID.
       The read fails with SLVERR and zero data and sends no D2H request,
       within 200 cycles or with its tracker's timeout (8 ticks, 16 cycles
       and 14 for each other tracker of the bank), long before the late
       answers. The hit follows it with OKAY. TIMEOUT and ORPHAN_COUNT
       match the error-log model before and after the late answers.
     - Where requests meet, Timeouts
   * - ``clflush_orphan_window_1``
     - The same sweep with two to four CLFlush trackers (flush writes of
       uncached lines whose GO-I the host holds). Then a read of a flushed
       line is accepted at every cycle from 8 before to 24 after the GO-I.
       The flush completes with OKAY at its GO-I, and the read returns OKAY
       within 600 cycles after one RdAny that follows the GO-I.
     - Where requests meet, Timeouts

Requests held back at their timeout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A write tracker that has not issued its request still times out, and once
its TIMEOUT is logged every write parked on it fails, whatever a snoop does
to the tracker afterwards. These tests run the timeout sweep of
``tracker_window_timeout_evict_1`` (see `Windows around tracker events`_)
with the request held back by D2H Req credits.

Before each round the first-error record is re-armed and ``irq`` is enabled
for TIMEOUT alone, so the rise of ``irq`` dates the event (two cycles after
it reaches the log) and the record names its line and ID. The round passes
both to the scoreboard. From them the scoreboard requires an SLVERR for the
operation whose request the tracker holds and, for an evict or an unissued
write tracker that no miss of another line of the set and no whole-cache
flush can have made, for at least one weak, strong or flush write of the
line that was open when the TIMEOUT was logged. The first snoop of the line
after the TIMEOUT must get a tracker answer (RspIFwdM, RspIHitSE or
RspIHitI) unless an earlier snoop or the tracker's last answer may have
ended the tracker. A TIMEOUT counted but not recorded for the line fails the
round.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``tracker_window_timeout_clean_evict_1``
     - With ``CTRL.CLEAN_VICTIM`` at CleanEvict, the CleanEvict of a line in
       E held back with a strong, weak or flush write of it parked. The
       write fails and one TIMEOUT is logged, or, when the snoop cancels
       the evict first (RspIHitSE), neither.
     - Timeouts, Snoops
   * - ``tracker_window_timeout_clean_nodata_1``
     - The same with CleanEvictNoData.
     - Timeouts, Snoops
   * - ``tracker_window_timeout_wrinv_1``, ``tracker_window_timeout_itomwr_1``
     - The WrInv of a partial and the ItoMWr of a full strong write of a
       line in I held back, with a second strong write of the line parked
       behind it. Both writes fail, one TIMEOUT is logged and the snoop is
       answered RspIHitI.
     - Timeouts, Where requests meet
   * - ``tracker_window_timeout_weak_1``
     - The same for the WOWrInv and WOWrInvF of weak writes.
     - Timeouts, Where requests meet

Maintenance and recovery
------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``flush_traffic_1``
     - Whole-cache flush under traffic and snoops. CacheFlushed exactly
       once, after every dirty line reached the host (design review R5).
     - Whole-cache flush
   * - ``clflush_states_1``
     - CLFlush of M, E, S and I lines and of lines with a fill or an evict
       pending.
     - D2H requests per line operation
   * - ``flush_idle_dirty_1``
     - A whole-cache flush after ownership writes, read misses and weak
       writes in every bank and 5,000 idle cycles, and a flush of 256 M
       lines (16 ways of four sets in every bank). DONE without ERROR, one
       CacheFlushed with CQID 324 and address 0 after the GO_WritePull of
       every DirtyEvict, every M line evicted once with its data, no
       message for clean lines, and every line a miss afterwards (R29).
     - Whole-cache flush
   * - ``apb_registers_1``, ``irq_event_wins_1``
     - Every register through the header's offsets, access types, reset
       values, strobes and unmapped addresses. The W1C of IRQ_STATUS and the
       event-wins rule.
     - Registers
   * - ``ctrl_read_sweep_1``
     - CTRL moves between 0x3 and 0x0, in both directions, with the write's
       access phase ending 6 cycles before to 29 cycles after the AR
       handshake of a read miss. The request and whether a second read
       hits must both follow the old setting or both the new one, and the
       new one when the write ends first.
     - Registers, Allocation disabled
   * - ``ctrl_victim_sweep_1``
     - The same sweep for misses into a set of 16 clean lines, with CTRL
       moving between 0x3 and 0x9, 0x7 and 0x1, and 0x5 and 0x0. The read request
       and the clean victim's evict (none, CleanEvictNoData or CleanEvict)
       must come from one setting.
     - Registers, Victims
   * - ``link_down_slverr_1``, ``_2``
     - AXI accesses with the link down after the sweep, then link-up.
     - Reset and link recovery
   * - ``reset_traffic_1``, ``_2``, ``reset_mid_traffic_1``,
       ``link_down_mid_traffic_1``
     - Block reset and link-down in mid-traffic, checked cycle by cycle
       against the recovery timing (design review R7).
     - Recovery timing
   * - ``reset_first_access_1``
     - An access on every AXI port and link channel in the first cycle after
       reset, after the sweep and after activation.
     - Recovery timing
   * - ``link_pulse_sweep_1``, ``_2``
     - link_up rises 5 to 30 cycles into recovery, after a reset (seed 1)
       and after a link-down (seed 2), stays high for 1 to 15 cycles and
       falls before the sweep ends, every start and length. The H2D readies, H2D credit returns
       and STATUS.LINK_ACTIVE stay low after the sweep, and the next rise
       activates the link in the following cycle.
     - Link-down, Recovery timing
   * - ``dirty_lost_sweep_1``
     - M lines and an unsent DirtyEvict lost by link-down recovery, counted
       in DIRTY_LOST.
     - Reset and link recovery
   * - ``link_down_twice_1``
     - Reads and writes of every class wait with D2H Req credits at zero
       through two link-downs, and one port holds back its W data until
       after the second activation. Every operation accepted before the
       second activation fails and none of its lines is requested again.
     - Reset and link recovery
   * - ``link_down_unbound_1``
     - Link-down with every CQID bound and dirty victims and strong writes
       waiting for one. SLVERR for all, DIRTY_LOST once per dirty line, and
       64 CQIDs free afterwards.
     - Reset and link recovery
   * - ``link_down_fence_1``
     - A held WOWrInvF and a descriptor on an ordered ID with its W data
       held back. link_up drops and rises during the sweep, and the W data
       goes in from before the rise to 8 cycles after the ports open. Both
       writes fail, the descriptor is never requested and host memory keeps
       the old one. A 16-line read burst that waits in a full port at a
       link-down returns SLVERR and zero data on all 16 beats.
     - Reset and link recovery, Ordered IDs
   * - ``link_down_tracker_window_1``
     - A read without its GO, a strong write, a CLFlush and a read whose GO
       has arrived hold their lines. Reads of the four lines are accepted
       0 to 12 cycles before link_up falls, and in other rounds snoops of
       them 1 to 15 cycles before. Every AXI operation fails with SLVERR
       within 200 cycles after the ports open, a snoop answers RspIHitI
       before the fall or not at all, and the snoop of the read with its GO
       never answers. After recovery the log is empty and each line is
       read again with one RdAny.
     - Reset and link recovery, Snoops
   * - ``link_down_fill_order_1``
     - Eight reads of each bank get their GOs and H2D Data up to the cycle
       link_up falls, half with the data last and half with the GO last.
       After activation 64 reads of each bank take every read tracker
       again, and each must return the host's line with OKAY only after its
       own GO and H2D Data.
     - Reset and link recovery
   * - ``dirty_lost_evict_pull_1``
     - One to six M lines are evicted by strong writes with
       ``d2h_data_ready`` low. Each DirtyEvict gets GO_WritePull, and
       link_up falls 300 cycles later with no evict data sent. DIRTY_LOST
       must grow by the number of lines.
     - Reset and link recovery, Error classes
   * - ``dirty_lost_write_pull_1``, ``_2``
     - Strong and weak writes to uncached lines, full and partial, return
       OKAY with ``d2h_data_ready`` low, and in mixed rounds some pull data
       is let out before link_up falls. DIRTY_LOST must grow by one for
       every write whose data had not transferred.
     - Reset and link recovery, Error classes
   * - ``perf_pulls_transfer_1``
     - PERF_PULLS reads 0 while one to four pulled ItoMWr wait with
       ``d2h_data_ready`` low, and still 0 after recovery discards their
       data. With Bogus evict data, strong and weak writes and a random
       ``d2h_data_ready``, it equals the pull data messages transferred.
     - Register map
   * - ``status_edges_1``
     - STATUS read with its access phase in cycle N and in N + 1, where
       link_up shows a fall of the active link or a rise after the sweep in
       N. The fall reads the link up and active in N and recovery alone in
       N + 1. The rise reads 0 in N and the link up and active in N + 1.
     - Registers, Recovery timing
   * - ``sweep_end_counts_1``
     - Six M lines, then link_up falls in N and rises in N + 6, so the link
       becomes active in the cycle E the ports open. STATUS and ERR_COUNT8
       are read back to back with one access phase on E. From E, STATUS
       reads the link active with no recovery and DIRTY_LOST reads 6.
     - Registers, Reset and link recovery
   * - ``perf_port_edge_1``, ``_2``
     - PERF_SNOOPS and PERF_PULLS read back to back under snoops, strong
       and weak writes and a random ``d2h_data_ready``. Each read equals the
       transfers up to its setup cycle. At least 20 reads of each have a
       transfer in their setup cycle.
     - Registers, Register map
   * - ``irq_edge_1``
     - A write of IRQ_ENABLE or a W1C of IRQ_STATUS in access phase W moves
       ``irq`` in W + 2 and not in W + 1. Under illegal H2D Rsp messages,
       every IRQ_STATUS read in cycle C that shows the bit has ``irq`` high
       in C + 1, and one that does not has it low in C and C + 1.
     - Register map

Performance
-----------

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``stream_rd_bw``
     - Sequential reads on four ports at 600 ns host latency. H2D data
       bandwidth against the 92% target.
     - Targets
   * - ``hit_burst_1``
     - 4 KiB read bursts that hit, one line per cycle into one port.
     - Targets
   * - ``mixed_bw``, ``mixed_wr_200``
     - The mixed load of the Targets. Every line operation on the four
       ports takes a fresh line in a two-line burst, 60% reads and 40%
       partial ownership writes, so each allocation is a RdAny or a RdOwn
       with H2D Data. The window opens after 24,576 allocations, once every
       set is full, so the victims carry the same mix and 40% of them are
       M. ``--cycles`` gives the length of the window. Snoops come in 10% of the cycles and go to one of the 1,024
       lines most recently given to reads, because a snoop of an M line
       would take it before its eviction. The host answers in 200 to
       900 ns (write-class requests in 200 ns in ``mixed_wr_200``) and
       sends H2D Data within 8 cycles of its GO. H2D and D2H data are
       measured against the 80% target, and a figure below it is reported
       as a miss. Every snoop is checked against its class bound. The run
       fails when the mix of the window is off the definition: misses
       below 99% of the lookups, reads outside 58% to 62% or allocations
       that evict an M line outside 37% to 43% of the allocations,
       victims below 90% of the allocations (SnpInv frees some ways),
       snoops outside 9% to 11% of the cycles, a full-line ownership write
       or any other D2H request.
     - Targets
   * - ``set_hit_stream_1``
     - Reads that hit 16 lines of one set from four ports return one line
       per cycle.
     - Targets
   * - ``rmw_snoop_lat_1``
     - Snoop latency beside partial ownership writes hitting M lines.
     - Targets

Tag pipeline unit tests
=======================

``dv/unit/tag/run.sh`` drives the four banks directly, with models of the
trackers around them.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - what it checks
   * - ``r1_replay_full``
     - Replay admission with every read tracker busy (design review R1).
   * - ``r2_retire_window_read_s1`` to ``_s3``, ``r2_retire_window_snoop_s1``
       to ``_s3``
     - A write tracker retiring in each cycle of the S1 to S3 window, for a
       read and a snoop (design review R2).
   * - ``set_hazard_one_set``, ``snoop_rows``, ``hit_under_miss``
     - Set hazards, snoop decisions per state, hits behind a miss.
   * - ``parked_chain_order``
     - Three operations parked on one line leave in arrival order.
   * - ``r14_snoop_behind_install``, ``r14_read_behind_install``
     - A SnpInv or a read of a line from two cycles before to five after
       its install (design review R14).
   * - ``r15_own_write_victim``
     - A same-set read miss from two cycles before to three after an
       ownership-write hit on the next victim (design review R15).
   * - ``r14_read_behind_replay``
     - A read of a line from three cycles before to five after the replay
       ahead of it, which frees its replay entry; the read decides after
       the replay and the line ends in E (design review R14).
   * - ``r15_snoop_own_write``
     - A SnpInv from two cycles before to three after an E-to-M
       ownership-write hit of its line, answered RspIHitSE before the write
       and RspIFwdM after it (design review R15).
   * - ``r15_read_around_snoop``, ``r15_snoop_around_snoop``
     - A same-set read miss or SnpData from two cycles before to three
       after a SnpInv that takes an E line to I; the read takes the freed
       way and the SnpData answers as the order of the two requires
       (design review R15).
   * - ``alloc_hold_read``, ``alloc_hold_upgrade``
     - A read miss or an S-to-M upgrade reaches S3 while the bank's read
       trackers are all taken; it parks and decides within ten cycles of a
       tracker coming free (design review R22).
   * - ``alloc_four_banks``
     - Four banks take their held write entries in one cycle for four write
       kinds, and each allocation carries its own index and fields (design
       review R27).
   * - ``weak_caps``
     - Weak writes at WEAK_WRITE_CAP 1, 2 and 3 with lines in every bank,
       and the cap lowered below the slots held; every weak write completes
       (design review R28).
   * - ``r31_weak_stream``
     - Four ports stream weak writes into one bank while reads of the bank
       run; no write replays for an entry and reads keep their rate (design
       review R31).
   * - ``r29_flush_held``
     - A whole-cache flush with every bank holding entries ends (design
       review R29).
   * - ``r30_idle_timeout``
     - A long idle with a small TIMEOUT_TICK, then writes and dirty victims
       in every bank, with no timeout (design review R30).
   * - ``sweep_lost_lines``
     - The recovery sweep reports every M line it clears.

Cover points
============

The cover properties of ``rtl/chk/iny_cover_chk.sv`` watch the link, AXI and
error-log ports of the top level, plus the fill level of the trackers and
replay buffers. They are built into every top-level test. ``make coverage``
counts them over the top-level list and fails on any point below that was
never reached, and on any cover property in a checker that this table does
not list.

The same runs and the tag pipeline unit tests give Verilator line and branch
coverage of ``rtl/`` without the checkers, merged over every instance of a
unit. A branch is an if or else arm, either side of a ``?:`` or a case
item. Lines and branches must each reach 90%.
Exclusions are listed with their reasons in ``dv/coverage/exclusions.txt``.

Reads and their answers:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cover point
     - reached when
   * - ``cp_read_go_i``, ``cp_read_go_s``, ``cp_read_go_e``,
       ``cp_read_go_m``, ``cp_read_go_err``
     - A GO with each GO state is taken for a read tracker.
   * - ``cp_read_data_before_go``
     - The H2D Data of a read is taken while its GO is still due.
   * - ``cp_read_go_before_data``
     - The GO of a read is taken while its H2D Data is still due.
   * - ``cp_d2h_rd_shared``, ``cp_d2h_rd_any``, ``cp_d2h_rd_own``,
       ``cp_d2h_rd_own_no_data``
     - Each read request is sent.

Writes, evictions and maintenance:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cover point
     - reached when
   * - ``cp_d2h_dirty_evict``, ``cp_d2h_clean_evict``,
       ``cp_d2h_clean_evict_no_data``, ``cp_d2h_wr_inv``,
       ``cp_d2h_itom_wr``, ``cp_d2h_wo_wr_inv``, ``cp_d2h_wo_wr_inv_f``,
       ``cp_d2h_cl_flush``, ``cp_d2h_cache_flushed``
     - Each write, evict and flush request is sent.
   * - ``cp_write_go_write_pull``, ``cp_write_go_write_pull_drop``,
       ``cp_write_go_err_write_pull``
     - Each single-message answer to a write tracker is taken.
   * - ``cp_write_pull_then_go``
     - A WrInv gets its WritePull and then its GO.
   * - ``cp_weak_fast_go_then_ext_cmp``, ``cp_weak_ext_cmp_then_fast_go``
     - A weakly ordered write gets Fast_GO_WritePull and ExtCmp in each
       order.
   * - ``cp_weak_ext_cmp_then_go_err_write_pull``
     - A weakly ordered write gets GO_ERR_WritePull after its ExtCmp.

Snoops, races and full queues:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cover point
     - reached when
   * - ``cp_snoop_rsp_i_hit_i``, ``cp_snoop_rsp_v_hit_v``,
       ``cp_snoop_rsp_i_hit_se``, ``cp_snoop_rsp_s_hit_se``,
       ``cp_snoop_rsp_s_fwd_m``, ``cp_snoop_rsp_i_fwd_m``
     - Each snoop answer is sent.
   * - ``cp_snoop_meets_read``
     - A snoop is taken for a line whose read still waits for its GO or
       data.
   * - ``cp_snoop_meets_evict``
     - A snoop is taken for a line whose evict has not been answered.
   * - ``cp_wait_turn`` (``rtl/chk/iny_snp_chk.sv``)
     - D2H Rsp sends a waiting-class response on its turn while a fast
       response is ready.
   * - ``cp_bogus_data``
     - D2H Data goes out with Bogus set.
   * - ``cp_d2h_req_two_lanes``, ``cp_h2d_rsp_two_lanes``
     - Both lanes of D2H Req or of H2D Rsp transfer in one cycle.
   * - ``cp_h2d_rsp_one_tracker_two_lanes``
     - Both H2D Rsp lanes carry messages for one tracker in one cycle.
   * - ``cp_d2h_req_held``, ``cp_d2h_data_held``
     - D2H Req or D2H Data waits for the host's ready.
   * - ``cp_replay_full``
     - A bank's replay buffer has no free entry.
   * - ``cp_read_trackers_full``, ``cp_write_trackers_full``,
       ``cp_snoop_trackers_full``
     - Every read tracker of a bank, every write tracker or every snoop
       tracker is busy.

Errors and recovery:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - cover point
     - reached when
   * - ``cp_err_ecc_corrected``, ``cp_err_ecc_uncorrectable``,
       ``cp_err_poison_received``, ``cp_err_go_err``,
       ``cp_err_go_err_write_pull``, ``cp_err_illegal_drop``,
       ``cp_err_protocol``, ``cp_err_timeout``, ``cp_err_dirty_lost``,
       ``cp_err_flush``
     - An error of each class reaches the error log.
   * - ``cp_poison_in``, ``cp_poison_out``
     - Poisoned H2D Data is taken, or poisoned D2H Data is sent.
   * - ``cp_axi_read_slverr``, ``cp_axi_write_slverr``
     - An R beat or a B response carries SLVERR.
   * - ``cp_irq``
     - ``irq`` is asserted.
   * - ``cp_reset_in_flight``, ``cp_link_down_in_flight``
     - Block reset or link-down arrives while a read waits for its GO or
       data.

Three directed tests reach cover points that no other test reaches. Their
expected answers come from the scoreboard and the error classes of the
specification.

.. list-table::
   :header-rows: 1
   :widths: 28 52 20

   * - test
     - what it checks
     - specification
   * - ``snoop_trackers_full_1``
     - 80 snoops of lines whose GO has arrived and whose data is held, so
       every snoop tracker is busy and H2D Req waits for credits.
     - Snoops, Credits
   * - ``illegal_drop_1``
     - A full-line strong write answered GO_WritePull_Drop ahead of its
       GO_WritePull: one ILLEGAL_DROP, no B until the GO_WritePull, then
       OKAY.
     - Illegal and late messages
   * - ``illegal_opcode_1``
     - H2D Rsp opcode 7 for a busy write tracker: dropped, one
       ILLEGAL_MESSAGE, and the write completes on its real answer.
     - Illegal and late messages
   * - ``illegal_drop_kinds_1``, ``_3``
     - GO_WritePull_Drop ahead of the answer to a WOWrInvF, a DirtyEvict,
       a RdAny and a CLFlush: one ILLEGAL_DROP each with the CQID and line,
       no message and no AXI answer for 200 cycles, then OKAY on the held
       legal answer.
     - Illegal and late messages, Error classes

Formal proofs
=============

``make formal`` runs SymbiYosys on the ``INY_FORMAL`` build (4 sets per
bank, one read tracker per bank, 6 write trackers sharing 4 write CQIDs, 4
snoop trackers). Each unit sits in a harness under ``formal/`` that drives
its interfaces from free inputs, constrains them with named assumptions and
keeps the history registers the property reads. The RAM wrappers are replaced by proof models
(``formal/iny_rf_1r1w.sv``, ``formal/iny_sram_1p.sv``) that return a free
value where the behavioral model returns random data. The target prints one
line per task and fails on a failed, undecided or timed-out task or a
missing tool. A bounded result holds for every trace of that many cycles
from reset and says nothing beyond it.

.. list-table::
   :header-rows: 1
   :widths: 18 14 20 48

   * - property
     - unit
     - engine, depth
     - what is proved
   * - ``bogus_exact``
     - ``iny_wb``
     - smtbmc bitwuzla, 12 cycles
     - Pull data carries Bogus 1 exactly when a snoop answer with data left
       for the tracker's line after its evict was issued. Snoop data and
       every other pull carry Bogus 0, and no pull data leaves without a
       pull.
   * - ``wr_cqid_once``
     - ``iny_wb``
     - smtbmc bitwuzla, 12 cycles
     - A write CQID goes out on D2H Req only in 256 to 259, and never while
       an earlier request with it still waits for its last H2D Rsp.
   * - ``rd_cqid_once``
     - ``iny_mshr_bank``
     - abc pdr, unbounded
     - A read CQID carries the bank in bits [7:6] and goes out again only
       after its GO and, unless RdOwnNoData, its H2D Data.
   * - ``clf_cqid_once``
     - ``iny_clflush``
     - abc pdr, unbounded
     - CLFlush CQIDs (320 to 323) and CacheFlushed (324) go out again only
       after their GO-I.
   * - ``snoop_rsp_bound``
     - ``iny_snp``
     - smtbmc bitwuzla, 24 cycles
     - A snoop accepted with no other snoop in flight has its D2H Rsp taken
       by the D2H Rsp stage within 15 cycles of the H2D Req transfer. With
       the output register this meets the 16-cycle snoop latency target.
   * - ``replay_once``
     - ``iny_tag_replay``
     - smtbmc bitwuzla, 20 cycles
     - The free count always equals 16 minus the ops parked and not yet
       released, an entry is never picked while its op is still in S1 to
       S3, and only a picked op comes back from S3. Depth 20 reaches a full
       buffer.

Each unit also has a cover task (``*_reachable``) that must reach the
interesting cases: Bogus pull data and the reuse of a WrInv CQID, the reuse
of a read and a CLFlush CQID and a CacheFlushed request, an answered snoop
with every snoop tracker busy, and a full replay buffer with a parked op
parked again.

We use these assumptions. Each is named in its harness with the section it
comes from.

.. list-table::
   :header-rows: 1
   :widths: 30 36 34

   * - assumption
     - harness
     - source
   * - ``reset_first``, ``link_stays_up``
     - all
     - interface, Reset and link recovery
   * - ``rsp_open``, ``rsp_legal``, ``go_open``, ``data_open``,
       ``rsp_one_go``
     - wb, mshr, clflush
     - interface, Legal answers
   * - ``rsp_lane_order``, ``rsp_lane1_open``
     - wb, mshr, clflush
     - interface, Two-lane channels
   * - ``rsp_uqid_range``, ``rsp_uqid_free``, ``rsp_uqid_distinct``,
       ``snoop_uqid_range``, ``req_uqid_unique``
     - wb, snp
     - interface, H2D channels (a UQID names one open host transaction)
   * - ``snoop_names_busy``, ``snoop_one_bank``
     - wb
     - architecture, Bank pipeline (S3) and interface, Snoops
   * - ``alloc_on_grant``, ``alloc_weak_is_request``, ``alloc_when_free``,
       ``alloc_write_opcode``, ``alloc_has_data``, ``alloc_weak_class``,
       ``alloc_read_opcode``
     - wb, mshr, clflush
     - architecture, Trackers and CQIDs and Flows
   * - ``alloc_line_unique``, ``alloc_line_range``
     - wb
     - interface, Where requests meet
   * - ``buf_write_owed``
     - wb
     - interface, Resource rules
   * - ``retire_after_install``
     - mshr
     - architecture, Bank pipeline
   * - ``index_range``
     - mshr, wb
     - interface, CQID map
   * - ``flush_start_idle``
     - clflush
     - interface, Whole-cache flush
   * - ``csr_stable``
     - wb
     - interface, Registers
   * - ``bank_takes_snoop`` (a waiting snoop is taken within 4 cycles),
       ``req_opcode_known``, ``result_source_known``
     - snp
     - architecture, Bank pipeline (S0) and Budgets
   * - ``take_offered``, ``one_issue``, ``park_room``, ``new_src_parks``,
       ``new_line_range``
     - replay
     - architecture, Bank pipeline and Replay buffer

In the snoop harness the banks are modeled as S0 to S3, so the result of a
snoop comes three cycles after it is taken, and the D2H Rsp stage is always
ready. This is the case the latency target states (no fill pending). A
snoop that parks on an install, and D2H Rsp credits, are outside the proof.

The write tracker harness plays the H2D demultiplexer: it keeps the CQID to
tracker table from the binding that ``iny_wb`` reports at request issue and
names the tracker of each answer from it. The CQID property reads only the
CQIDs of D2H Req and of the H2D Rsp lanes, so it does not depend on which
tracker holds a CQID. Bogus history is kept per tracker, because the bank
names trackers in its snoop decisions. The bank side of the snoop rule is
written into the harness as the snoop table of the specification, so the
tracker flags decide cancel and data.

Each property is also a concurrent assertion in a bound checker
(``rtl/chk/iny_prop_*.sv``) that runs in every top-level test. In
simulation the snoop bound is checked as the unit's own share: a lone snoop
reaches its bank queue two cycles after the transfer, and its S3 result is
offered on D2H Rsp the next cycle.

What is not proved:

- The bounded proofs (``bogus_exact``, ``wr_cqid_once``,
  ``snoop_rsp_bound``, ``replay_once``) hold only to their depth. abc pdr
  did not converge on them in runs of five to ten minutes. At 12 cycles
  the write tracker proof covers one evict with a snoop and its pull, not a
  sequence of reuses with a full output queue.
- Link recovery is held off in every harness. The same-line CAMs are not
  driven, and the replay harness does not chain parked ops
  (``leave_chain``). The write tracker harness uses four line addresses and
  sixteen UQIDs.
- A CQID that is never freed (a leak) is a liveness property and is not
  checked. The properties only show that a CQID is never reused early.
- The snoop bound is proved for a snoop with no other snoop in flight. A
  snoop queued behind others in its bank waits for them, and no bound is
  proved for that case.
- One writer per line (the device's M or E state against a snoop answer
  that gave the line away) is not proved. It needs the tag bank, the
  trackers and the snoop path together, which does not fit a unit
  harness. ``make rumur`` checks it on the protocol model.

Other checks
============

- ``make rumur`` model-checks the protocol and the tag pipeline (outside CI).
- ``make formal`` runs the proofs above (a few minutes).
- ``make mutants`` runs the deliberate faults of ``dv/mutants/table.tsv``,
  each against the test named in its row.
