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

Traffic and bandwidth
---------------------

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
   * - ``victim_beside_pending_1``
     - A miss finds its victim beside a way whose fill is held.
     - Victims
   * - ``hit_burst_1``
     - 4 KiB read bursts that hit, one line per cycle into one port.
     - Targets
   * - ``hit_under_miss_id_1``
     - Hits on other IDs of a port return while a miss on one ID is held.
       Prints the hit latency with and without the miss.
     - Order of responses
   * - ``mixed_bw``, ``mixed_wr_200``
     - Read misses, dirty evictions, weak writes and snoops. Bandwidth in
       both directions and snoop latency against the targets.
     - Targets
   * - ``wo_fence_3``, ``_4``
     - Weak packet writes, then a descriptor on an ordered ID.
     - Ordered IDs

Snoops and races
----------------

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
   * - ``retire_window_1``
     - A write tracker retiring while a read or snoop of its line is in S1
       to S3 (design review R2).
     - Where requests meet
   * - ``cancel_evict_1``, ``evict_vs_snoop_1``
     - A snoop of an evict whose request is held by credits, and credits
       returned around the snoop (design review R4).
     - Snoops
   * - ``replay_admission_1``, ``_2``
     - One bank with every read tracker busy and a full replay buffer
       (design review R1).
     - Resource rules
   * - ``rmw_snoop_lat_1``
     - Snoop latency beside partial ownership writes hitting M lines.
     - Targets

Errors and timeouts
-------------------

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
     - Illegal and late messages
   * - ``fence_orphan_1``, ``flush_orphan_1``
     - An ordered write behind an orphaned weak write, and a whole-cache
       flush with an orphan present, both end in bounded cycles (design
       review S3).
     - Timeouts, Whole-cache flush
   * - ``rd_hit_miss_tick_3``, ``rw_many_sets_tick_4``
     - Normal traffic with a timeout tick far above the host latency. No
       tracker may time out.
     - Timeouts
   * - ``ecc_four_banks_1``
     - One double-bit and one single-bit line in each bank, read by all four
       ports at once in every bank each round. Every read counts once in its
       class, and the log registers match the error log model.
     - Data array ECC, Error classes
   * - ``write_timeout_bulk_1``
     - 64 strong and weak writes time out on one tick with the host holding
       every write-class answer. SLVERR inside the widened bound, 64 TIMEOUT
       events, ORPHAN_COUNT, then the late answers reach host memory once.
     - Timeouts
   * - ``illegal_rsp_busy_1``
     - H2D Rsp opcodes and GO states outside the enums or not allowed by the
       request, and H2D Data for a write tracker, sent to busy trackers. Each
       is logged with the tracker's CQID and line, and both requests then
       complete.
     - Illegal and late messages, Error classes

Maintenance, registers and recovery
-----------------------------------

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
   * - ``apb_registers_1``, ``irq_event_wins_1``
     - Every register through the header's offsets, access types, reset
       values, strobes and unmapped addresses. The W1C of IRQ_STATUS and the
       event-wins rule.
     - Registers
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

Write trackers and CQIDs
------------------------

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
   * - ``link_down_unbound_1``
     - Link-down with every CQID bound and dirty victims and strong writes
       waiting for one. SLVERR for all, DIRTY_LOST once per dirty line, and
       64 CQIDs free afterwards.
     - Reset and link recovery
   * - ``write_stall_reads_1``
     - The host answers reads but no write-class requests. 64 strong writes
       time out, 16 misses take the spare trackers, and reads of the M lines
       answer within the bound, SLVERR exactly for the victims. Each dirty
       line reaches the host once when the host answers again.
     - Timeouts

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
     - A full-line strong write answered GO_WritePull_Drop: SLVERR and one
       ILLEGAL_DROP.
     - Illegal and late messages
   * - ``illegal_opcode_1``
     - H2D Rsp opcode 7 for a busy write tracker: dropped, one
       ILLEGAL_MESSAGE, and the write completes on its real answer.
     - Illegal and late messages

Other checks
============

- ``make rumur`` model-checks the protocol and the tag pipeline (outside CI).
- ``make mutants`` runs the deliberate faults of ``dv/mutants/table.tsv``,
  each against the test named in its row.
