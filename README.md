# Inyoite-DCOH

Inyoite-DCOH is a CXL.cache device coherence agent (DCOH) in SystemVerilog. Four AXI4 512-bit engine ports reach
host memory through a 1 MiB, 16-way device cache, and the block keeps that cache coherent with one host over the
CXL.cache D2H and H2D channels. It is built for 425 MHz on ASAP7 and is instantiated once per CXL port.

```
 AXI s0..s3 --> iny_axi_in x4 --line ops--> iny_tag (4 banks, S0..S3) --data ops--> iny_data (4 banks, SECDED)
     ^  R/B           |                       |   |   |                          |   |   |
     +---- iny_ord <--+-- completions --------+   |   +--> iny_wb <-- victim/write data |   +--> snoop data
     |                                            +------> iny_mshr (fill buffer) <-----+
     +<------------------------ return network (read data, installs) ---------------------+
 H2D Req --> iny_snp    H2D Rsp, Data --> iny_h2d_in --> iny_mshr / iny_wb / iny_maint
 iny_mshr, iny_wb, iny_snp, iny_maint --> iny_d2h_arb --> D2H Req (2 lanes), Rsp, Data
 APB <--> iny_maint (registers, recovery sweep, error log, interrupt)
```

`doc/interface.rst` specifies the ports, channel rules, ordering, errors, recovery and registers, `doc/architecture.rst`
describes the microarchitecture, `doc/design_review.rst` keeps the review findings with the tests that cover them,
and `doc/test_plan.rst` lists the tests. `sw/iny_dcoh_regs.h` has the register offsets and fields.

## Features

- Four AXI4 slave ports (512-bit data, 16 IDs, 52-bit address): INCR, WRAP and FIXED bursts of every length, narrow
  and unaligned beats, a 32-line write buffer and a 128-line read reorder buffer per port. Write class from AWUSER:
  ownership, weakly ordered, strong uncached and flush. Exclusive accesses complete with OKAY. Reads and writes leave
  a port through their own queue per bank. R returns in order per ID, and a burst of 2 to 16 lines starts on R once
  all its lines are in. B returns in order per ID.
- A 1 MiB, 16-way cache in four hashed banks, each a four-stage pipeline with a write stage after it, a split tag
  array, pseudo-LRU victims, hit under miss, a 16-entry replay buffer and same-set forwarding, so operations of one
  set follow each other at one per cycle. S2 works out its compare and victim for every outcome of the way that S3
  may write, and the S3 decision only selects among them.
- 256 read trackers with RdAny or RdShared, RdOwn and RdOwnNoData, every GO state, GO-I and GO-Err, H2D Data and
  GO in either order. Each bank installs its complete fills in the order they became complete.
- 80 write trackers for DirtyEvict, CleanEvict, CleanEvictNoData, WrInv, ItoMWr, WOWrInv and WOWrInvF, with every
  legal answer order, GO_ERR_WritePull, Bogus and the cancel of an evict not yet issued. Each bank holds a write
  entry and a victim entry ahead in its own registers, so no bank decision waits for a grant, and a write that needs
  an entry or a weak-write slot waits at the head of its port lane instead of replaying. A tracker takes one of the 64
  write CQIDs only when its request is issued.
- 64 snoop trackers answering from the cache and tracker state, with data from the array or a write-tracker buffer.
  Snoops answered at once go ahead of snoops woken after a fill, in the bank and at D2H Rsp. A woken snoop gets its
  turn in the bank after at most 8 new snoops, and its response at D2H Rsp after at most 2 fast responses.
- Two-lane D2H Req and H2D Rsp, per-channel credits, snoop data ahead of pull data under a starvation bound.
- Ordered-ID fence per port, weak-write cap, CLFlush, the whole-cache flush with CacheFlushed, allocation disabled.
- SECDED per 64 bits with a stored poison mark, poison in and out, an error log with a count per class that loses
  no event and a stated first-error order, a W1C interrupt, six performance counters and ECC error injection on APB.
  Illegal host messages are logged and dropped and never change a tracker.
- Tracker timeouts from TIMEOUT_TICK. A timed-out tracker is orphaned: its AXI operation fails at once, its CQID
  stays reserved, and the late answer is applied as usual.
- Recovery after reset and link-down: abort of every tracker, state sweep, every M line and every DirtyEvict or
  completed write whose data was not yet sent counted in DIRTY_LOST, ports open after the sweep, SLVERR for
  operations accepted before the link is active.

## Build and test

The test command is `make lint test elab`. It needs Verilator 5, slang, Yosys with `read_slang`, GNU make, g++ and
Python 3. `make formal` also needs SymbiYosys with yices and bitwuzla. `.ci/run` installs the Debian build basics if
they are missing, checks the tools, and runs the test command, `make coverage`, `make formal` and `make mutants`.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the 256 KiB builds, design and checkers |
| `make test` | the scoreboard self-test, the tag pipeline unit testbench and the harness scenarios of `dv/tests/list.txt`, from random initial state with assertions on |
| `make elab` | Yosys reads both builds with the ASAP7 macro views and fails on any latch, loop, undriven or multiply driven net |
| `make coverage` | line, branch and cover-point figures of the instrumented test runs (`make test TEST_COVERAGE=1`, as CI runs it); fails below 90% or on a cover point not hit, and prints the per-file table |
| `make formal` | the SymbiYosys proofs of `formal/` on the `INY_FORMAL` build; an undecided or failed proof fails |
| `make mutants` | the deliberate test bugs of `dv/mutants/table.tsv`, compiled together behind a run-time selector in one copy of `rtl/`, each run against its own test (`dv/mutants/run.sh --compare ID...` also builds rows alone and compares the verdicts) |
| `make rumur` | the two Murphi models (outside CI) |
| `make synth` | the full 1 MiB build through the OpenROAD flow's synthesis for ASAP7, then OpenSTA at the slow corner at 425 MHz: cells, area, slack, the 20 worst paths, named paths, run time and peak memory (outside CI) |
| `make pnr` | Two units pass on this release (`iny_d2h_arb`, `iny_wb_alloc`), one fails, two were still routing when it was made, and 12 were not laid out for time (a unit of 20,000 to 50,000 cells takes one to several hours, at most two at once). The release changes the unit constraints in four steps, each tried on the smallest units. With port delays counted from a reference register and a 20 ps minimum on every port, `iny_wb_alloc` failed setup by 36 ps on a through path, because the link points left no room for the port buffers that the flow adds, and `iny_d2h_arb` routed with -12 ps of hold at BC, because the detailed-route parasitics took that much from paths the repair after global routing had left just met. A hold margin of 25 ps, and then of 15 ps, sent `iny_d2h_arb`, `iny_axi_in_wr` and `iny_axi_in_lanes` into the resizer's buffer limit (20% of the cells) in clock tree synthesis, with 1,200 to 3,000 hold buffers on inputs that change 20 ps after the clock. Link inputs that change 50 ps after the reference clock then let `iny_d2h_arb` and `iny_wb_alloc` pass. `iny_axi_in_lanes` still reaches the buffer limit, because 1,871 of its endpoints meet hold by less than the 15 ps margin, and the margin, which the flow applies to every hold repair, needs to be limited to the repair after global routing. `iny_axi_in_wr` was not run on the final constraints, and on the earlier ones it reached the buffer limit on the AXI write data from the block ports (20 ps) into the write-buffer macros, whose clock pins arrive late in its own clock tree. `iny_tag_bank` cannot meet its link budgets (see below). `syn/pnr_report.py` takes each unit's verdict from an attempt whose own inputs (its RTL hierarchy, file-list lines, flow files, floorplan files and link rows) equal those of the current commit, so a layout stays valid across changes to other units. The hold-buffer column counts every hold buffer of a unit, because the flow's reports do not tie hold buffers to their endpoints. |
| `make gls` | the 256 KiB netlist in the harness with every ASAP7 cell replaced by its Liberty function and the `dv/gls` macro models, running `rw_one_line_1` and `rw_many_sets_1`, after each used cell's function is compared with the PDK's own model in Icarus (outside CI) |
| `make xreset` | the same netlist in Icarus from X, checking that every watched control output is known after reset (outside CI) |

A single scenario runs as `obj/iny_sim --scenario evict_snoop_race --seed 11 --host-lat-ns 600 --snoop-rate 0.1
--cycles 200000` after `make obj/iny_sim`. A test that fails on a known issue is listed with its reason in
`dv/tests/known_failures.txt` and does not fail the run. The build is selected by a define: none for the 1 MiB
build, `INY_CACHE_256K` for the 256 KiB layout build with full tracker counts, `INY_FORMAL` for the proof build.

## Measured results

Simulation figures come from `make test` on the full build, by test name in `dv/tests/list.txt`. A MISS is a
measured figure and does not fail the run. Snoop latencies are given as the maximum over snoops with no fill pending
and the 99.9th percentile of all snoops; every snoop is also checked against the bound of its class in the
specification, and a snoop over it fails the test. A snoop has a fill pending when a GO of its line came before its
D2H Rsp and that fill's install window was still open at its H2D Req (test plan, Top-level tests).

| measure | make target, test | result | target |
| --- | --- | --- | --- |
| Streaming reads, four ports, 600 ns, no snoops, H2D data | `make test`, `stream_rd_bw` | 25.37 GB/s, 93.3% | 92%, PASS |
| Mixed load as the specification's Targets define it, H2D / D2H data | `make test`, `mixed_bw` | 66.5% / 26.5% (100.0% misses, 60.1% reads, 39.9% of the allocations evicting an M line) | 80%, MISS / MISS |
| Same mix with 200 ns write answers, H2D / D2H | `make test`, `mixed_wr_200` | 98.4% / 38.7% | 80%, PASS / MISS |
| Snoop latency under the mixed load | `make test`, `mixed_bw` | 10 / 18 cycles | 16 / 64, PASS |
| Same, 200 ns write answers | `make test`, `mixed_wr_200` | 8 / 23 cycles | 16 / 64, PASS |
| Same, partial writes hitting M in every bank | `make test`, `rmw_snoop_lat_1` | 7 / 7 cycles | 16 / 64, PASS |
| Same, snoops aimed at pending fills | `make test`, `snoop_fill_1` | 9 / 57 cycles | 16 / 64, PASS |
| Same, fills of one set snooped at their GO beside snoops of cached lines | `make test`, `snoop_burst_set_1` | 12 / 31 cycles | 16 / 64, PASS |
| Same, four ports at full rate on the lines of one set | `make test`, `set_stream_1` | 9 / 17 cycles | 16 / 64, PASS |
| Same, a GO and then a snoop of its line with H2D Rsp stalled | `make test`, `go_snoop_r3_2` | 13 (1 snoop with no fill pending) / 64 cycles | 16 / 64, PASS |
| Hit burst into one port | `make test`, `hit_burst_1` | 1.000 lines per cycle | one line per cycle |
| Hits to one set from four ports | `make test`, `set_hit_stream_1` | 1.000 lines per cycle | one line per cycle |
| Hit latency on other IDs while a miss is held | `make test`, `hit_under_miss_id_1` | 15 cycles, as without the miss | |
| Reads of one bank beside weak writes streamed into it at the cap | `make test`, `weak_stream_reads_1` | 0.944 lines per cycle | 0.922 from the specification's rates, PASS |
| Synthesis of the full build at 425 MHz, slow corner, ideal clock, `rst_n` timed as a data input: worst setup slack, total | `make synth` (commit 34197a9, whose RTL and synthesis files are those of this release) | +211.5 ps, 0 ns; 1,098,076 cells, 653,437 um2, 402 macros, 46 minutes, 15.5 GB peak | 0 ps, PASS |
| Same, worst hold slack before clock tree synthesis | `make synth` | -65 ps | |
| Named paths of `make synth`: reset release / snoop response pick / link state to a tag bank's S3 / S2 compare with S3 forwarding / S3 decision to the S2 victim registers / tag write stage to the state macros / `slot_next` read / retire lanes / reorder slot to macro address / write data to macro rows | `make synth` (same run) | +304 / +1,065 / +366 / +680 / +1,122 / +1,802 / +1,106 / +575 / +2,014 / +1,654 ps | 0 ps |
| Unit layout on the design and flow files of this release, WC setup / hold, BC setup / hold | `make pnr`, `iny_d2h_arb` (commit e755e4a) | 6,882 cells, +50 / +32, +122 / +10 ps, 0 DRC, 0 unrouted, 814 hold buffers, 28 minutes, 3.5 GB | PASS |
| Same | `make pnr`, `iny_wb_alloc` (commit e755e4a) | 5,451 cells, +6 / +36, +119 / +11 ps, 0 DRC, 0 unrouted, 126 hold buffers, 17 minutes, 3.1 GB | PASS |
| Same | `make pnr`, `iny_axi_in_lanes` (commit e755e4a) | 11,042 cells, stopped in clock tree synthesis at the resizer's buffer limit (RSZ-0060) after 2,255 hold buffers, WC estimate +1 / +1 ps | FAIL |
| Same | `make pnr`, `iny_maint` (commit e755e4a) | 14,875 cells, in detailed routing when this release was made, WC estimate after global routing -14 / +15 ps (setup on `csr.ctrl`) | not finished |
| Same | `make pnr`, `iny_wb_cam` (commit e755e4a) | 28,203 cells, in detailed routing when this release was made, WC estimate after global routing +48 / +27 ps | not finished |
| Same, the other 12 units | `make pnr` | not laid out on this release | |
| 256 KiB netlist in the harness, every cell replaced by its Liberty function: `rw_one_line_1` / `rw_many_sets_1` | `make gls` (netlist of commit 6401910, 1,019,160 cells and 246 macros) | PASS / PASS, every summary figure equal to the RTL run of the 256 KiB build; 49 cell models checked against the PDK, 0 differ; synthesis 32.5 minutes, 15.8 GB in ABC; harness build 1,786 s, 6.9 GB in Verilator and about 12.6 GB in all; runs 151 s and 88 s | PASS |
| 256 KiB netlist started from X: every control output known after reset (34 watched) | `make xreset` (same netlist) | PASS, Icarus compile 143 s and 10.0 GB, run 399 s and 3.6 GB | PASS |
| Line and branch coverage, cover points | `make coverage` (in the two-core CI run) | 99.5% (1,893 of 1,902), 99.2% (1,441 of 1,452), 63 cover points | 90%, all hit |
| Proofs | `make formal` | 11 tasks pass (two unbounded, four bounded at 16 to 24 cycles, covers) | |
| Deliberate test bugs | `make mutants` | 36 of 36 killed, none waived | |
| Murphi models | `make rumur` (on the tag write stage before the other changes of this release were merged) | clean: 1,302,399 states (protocol), 2,686,490 (pipeline), 95,774 (liveness), every fix-off copy fails | |
| CI run on a clean clone, 2 cores | `HOME=$(mktemp -d) CI=true taskset -c 0,1 bash .ci/run` | 44.0 minutes, 5,202 CPU-seconds (lint, test and elab 3,375, proofs beside them 496, mutant rows beside them 1,324), 443 passed, 0 failed, on commit 7d4731c, whose RTL and tests are those of this release (the release differs in how the cover checker orders the H2D messages of one cycle), with harness builds and tests of other work on the other six cores | 60 minutes, PASS |
| CI run on a clean clone, 8 cores | `HOME=$(mktemp -d) CI=true bash .ci/run` | 13.7 minutes, 5,001 CPU-seconds (lint, test and elab 3,171, coverage 4, proofs beside them 502, mutant rows beside them 1,322), 443 passed, 0 failed, on commit 6be4a5e, with a harness build and tests of other work beside it | 30 minutes, PASS |

## Known issues

| item | reason |
| --- | --- |
| Mixed load, H2D half (target 80%) | 66.5% in `mixed_bw`. The 64 write CQIDs limit it. With 40% of the allocations evicting an M line, 0.8 installs per cycle need 0.32 DirtyEvicts per cycle, while 64 CQIDs over the measured 238-cycle write round trip carry about 0.27, which allows at most 0.67 installs per cycle. In the run the CQIDs are bound 62.6 of 64 on average and the write trackers busy 78.1 of 80, while the read trackers are 164 of 256 busy, and a read miss waits 43.6 cycles on average for a write tracker. With 200 ns write answers (`mixed_wr_200`) the figure is 98.4%. |
| Mixed load, D2H half (target 80%) | Not reachable with 64 write-class transactions at the requirements' latencies (Little's law, design review R9): 26.5% in `mixed_bw`. In this mix D2H data comes only from the M victims, which are 40% of the allocations, and the snoops forward no data, so D2H cannot exceed 40% of the install rate whatever the trackers: 38.7% in `mixed_wr_200`. |
| Snoop latency in `go_snoop_r3_2` | 64 cycles at the 99.9th percentile of all snoops, exactly the target, with no margin (seeds 3 to 5 of the same command line give 63, 62 and 64). The test snoops lines at their GO with H2D Rsp stalled, so fast responses of snoops that overtook their GO are ready at D2H Rsp in nearly every cycle. The first attempt at this target, installs in the order the fills became complete, left it at 80. The second gives the waiting class its turn at D2H Rsp after 2 fast responses instead of 8 (design review M1 to M8): 68 cycles with 4, 64 with 2. With 2 the specification's fast bound holds 16 cycles for a host with three snoops outstanding, parked ones not counted, or four with parked ones, where 8 allowed five. Tests that keep more snoops queued than that (`snoop_wake_burst_1`, `snoop_wait_turn_1`, `snoop_rsp_credits_1`, `rsp_wait_turn_1`) exceed 16 cycles with no fill pending while staying within their class bounds. Only `rsp_wait_turn_1` tells the turn values apart at the ports; the class bounds of the other tests also pass with a turn of 8. |
| Snoop class at the ports | The harness decides a snoop's class from what the ports show. In `go_snoop_r3_2` nearly every snoop follows a GO of its line and may have parked, so it is held to the looser of the two bounds, and the check is weak there. |
| Timing (`make synth`) | The full build meets 425 MHz at the slow corner with +211.5 ps before placement, with an ideal clock and no wires. The worst paths run from the recovery state of `iny_maint` to the H2D readies, from a tag bank's state-array write address to the weak-slot registers of `iny_wb_alloc`, and from `s<p>_axi_wvalid` to the upper address register of the write path (`w_upper_next`). The hold figure (-64.9 ps) is before clock tree synthesis. The full build has not been placed, and the unit layouts (below) carry its timing after placement only as far as the link budgets of `syn/unit_links.txt` hold. |
| `make pnr` | Two units pass on this release (`iny_d2h_arb`, `iny_wb_alloc`), one fails, two were still routing when it was made, and 12 were not laid out for time (a unit of 20,000 to 50,000 cells takes one to several hours, at most two at once). The release changes the unit constraints in four steps, each tried on the smallest units. With port delays counted from a reference register and a 20 ps minimum on every port, `iny_wb_alloc` failed setup by 36 ps on a through path, because the link points left no room for the port buffers that the flow adds, and `iny_d2h_arb` routed with -12 ps of hold at BC, because the detailed-route parasitics took that much from paths the repair after global routing had left just met. A hold margin of 25 ps, and then of 15 ps, sent `iny_d2h_arb`, `iny_axi_in_wr` and `iny_axi_in_lanes` into the resizer's buffer limit (20% of the cells) in clock tree synthesis, with 1,200 to 3,000 hold buffers on inputs that change 20 ps after the clock. Link inputs that change 50 ps after the reference clock then let `iny_d2h_arb` and `iny_wb_alloc` pass. `iny_axi_in_lanes` still reaches the buffer limit, because 1,871 of its endpoints meet hold by less than the 15 ps margin, and the margin, which the flow applies to every hold repair, needs to be limited to the repair after global routing. `iny_axi_in_wr` was not run on the final constraints, and on the earlier ones it reached the buffer limit on the AXI write data from the block ports (20 ps) into the write-buffer macros, whose clock pins arrive late in its own clock tree. `iny_tag_bank` cannot meet its link budgets (see below). `syn/pnr_report.py` takes each unit's verdict from an attempt whose own inputs (its RTL hierarchy, file-list lines, flow files, floorplan files and link rows) equal those of the current commit, so a layout stays valid across changes to other units. The hold-buffer column counts every hold buffer of a unit, because the flow's reports do not tie hold buffers to their endpoints. |
| Unit link budgets | Every link between two units has one time point in the cycle: the sender's maximum output delay is the period less that point and the receiver's maximum input delay is the point, so a path across any chain of units, through a unit from input to output included, adds up to one cycle. `scripts/unit_links.py` writes the points from the unit synthesis into `syn/unit_links.txt` and checks them against the RTL connections (outside CI), allowing 30 ps for the buffer that the layout flow puts on each port. Port delays count from the clock at a reference register of each unit (the middle register by name). A link input may change 50 ps after that clock, about a register's clock-to-output time at BC with its output buffer, and each sender's own run checks that its link outputs hold until then. Block ports keep the minimum delays of `syn/iny_dcoh.sdc`. This holds in the assembled block only if the block's clock tree brings the reference registers of all units to one arrival within the 50 ps uncertainty. The block is not assembled, so no run checks that. `iny_tag_bank` passes its snoop, install, port, control and link inputs to `port_ready`, and `link_active` and `wt_change` to `wt_snoop_valid`, combinationally (248 to 1,035 ps in its synthesis), which does not fit between the points of those links with the neighbours' sides, so `scripts/unit_links.py` leaves 13 of its paths out and the unit's own layout will fail on them. The fix is a registered port acceptance in S0, a change of the architecture that has not been made. The clock uncertainty is charged again in each unit of a chain, and the glue between units in `iny_data` and `iny_mshr` is given an assumed 60 to 200 ps that only `make synth` times. |
| Reset timing | `rst_n` is timed as a data input in both SDCs, because the synchronous reset reaches every flop through logic on its D pin and every flop must leave reset in the same cycle. `make synth` reports it as the named path `reset_release`. The reset enters the block through no register of its own, so its fanout of about 55,000 flops is left to the buffering of synthesis and layout. |
| `make gls`, `make xreset` | Both ran on the netlist of commit 6401910 and have not run on the RTL of this release or the two before. The 256 KiB netlist synthesis needs about 19 GB (ABC and Yosys together) and the gate-level harness build about 12.6 GB, so each needs the machine nearly alone; `scripts/gls.sh` refuses the build below 13 KiB a cell plus 4 GB free, also when only the tests would run. The gate-level run keeps the scoreboard, the reference model, the host model's checks, the snoop and timeout bounds and the cycle watchdog, and loses the assertions of `rtl/chk`, the cover points and the performance monitors. It has no cell delays, and Verilator is two-state, so unknown values are checked only by `make xreset`, which holds every input idle and watches 34 outputs. The netlist uses one flop type, so the sequential cell check covers one cell. The comparison with the RTL run of the same tests was made by hand. |
| First-error order of one tick | Only the first TIMEOUT logged of a tick is ordered (lowest CQID), as the specification states, and for read trackers only while nothing else waits in their banks. With a `TIMEOUT_TICK` shorter than the time one tick's write-tracker timeouts take to answer, lower CQIDs of the next tick can be answered before the rest of the earlier tick, so those trackers' bound grows with them (design review H2). A write tracker bound to a reused CQID in the cycle its timeout is picked can log that CQID instead of 4095. A CLFlush tracker whose GO-I arrives while retirements hold back its timeout completes OKAY without TIMEOUT. Write trackers that time out on one tick pass their TIMEOUT events to the log one per cycle, so the last of a large tick reaches it 60 to 90 cycles after the tick, and an event of another source whose cause came more than 32 cycles after the tick can be recorded ahead of it (design review N3). No test shows it. |
| Read-tracker timeouts in bulk | The specification adds 14 cycles to a read tracker's timeout bound for every other read tracker of its bank timing out on the same tick, and lets a fill's install window grow to `15 + 10r` cycles while timeout installs are due in the bank (design review H5, H6). `rd_timeout_bank_1`, `rd_timeout_banks_1` and `rd_timeout_fills_1` and `_2` check both. The block answers one timeout every 3 to 4 cycles in each bank, so the last SLVERR of a full bank comes about 630 cycles inside its bound. The ports do not show when a timeout install is due, so the harness allows the wider window from 7 tick periods after the address handshake of a read or ownership write that ends with SLVERR until that SLVERR, and while such an operation is open. A snoop placed just after the window catches an install only when it is more than a few cycles late and not the one S0 offers as the snoop arrives. |
| Two answers of one write tracker in one cycle | The specification does not say whether a message on H2D Rsp lane 1 still finds a write tracker bound when the message on lane 0 of the same cycle was its last answer and it owes no data (GO-I on CleanEvictNoData, GO_WritePull_Drop on CleanEvict), and so whether that message is logged with its line by the write trackers or with address 0 by the H2D input. Nor does it say which of two write-tracker events of one cycle `ERR_FIRST` records. `rsp_lane_pairs_1` and `rsp_lane_late_pull_1` accept either address in the first case (the block logs the line) and expect lane order in the second. No test of the suite sends a pull on lane 1 behind the late last answer of an orphaned write tracker; a probe outside the suite did (ItoMWr, DirtyEvict, CleanEvict) and passes. |
| Two answers of one read or CLFlush tracker in one cycle | No test of the suite sends two H2D Rsp messages for the CQID of a read or CLFlush tracker on lanes 0 and 1 in one cycle, such as a second GO behind the GO. Probes outside the suite sent such pairs for read, CLFlush, CacheFlushed and orphaned trackers (12 to 120 pairs a pattern, seeds 1 and 2, assertions on) and passed on the block before the checker mends of this release, but were not added to it. Their checkers take the messages after the H2D input has dropped the illegal ones, so `a_go_lanes_differ` and `a_go_to_busy` of the read trackers would fail on a second GO that reached a bank. |
| Late GO-I of an orphaned CacheFlushed in the reference model | A probe outside the suite found that the reference model frees the CacheFlushed request at its timeout and counts its late GO-I as a dropped message, while the specification keeps an orphan until its late message arrives (`ORPHAN_COUNT`) and the block logs nothing for that GO-I. No test of the suite sends it. |
| Illegal H2D messages beyond the error queue | The H2D input keeps 8 error events in its queue. Beyond that, illegal messages are dropped without being logged or counted, as the specification states. |
| Illegal Drop with timeouts off | A tracker given an illegal GO_WritePull_Drop is left as it was. With TIMEOUT_TICK 0 it then waits for a legal answer, a link-down or a reset, and so do operations of its line and an ordered write behind it (design review F15). |
| Held write entries | Each bank keeps one write tracker for its victims, so at most 76 trackers serve writes while the victim registers are full, and every parked victim wakes on a refill while only one takes it. `weak_recall` follows a change of WEAK_WRITE_CAP, so rewriting the same value recalls nothing. |
| R return on a complete burst | A burst of 2 to 16 lines waits for its last line before R starts, so its first beat comes later than before when its lines arrive spread out. No directed test drives the reuse of a long burst's slot by a short one (design review G1); assertions cover it. |
| Read and CLFlush tracker allocations in the forwarding | They are forwarded by line, not by index, because the tag bank has no index for them, so a younger AXI operation of the line replays once and finds the tracker in the CAM. |
| Pipeline model | `model/iny_tag_pipe.m` proves liveness on two lines only, where nothing is evicted, and has only GO-E, SnpInv, one read and one write tracker, no CLFlush tracker and no maintenance operation. The R15 counterexample it finds is an operation deciding on a stale row in general, not the lost M line itself. Of the flags read in S2 and corrected in S3 it holds issued, data-left, busy and GO received. The timeout, tick-orphan, CLFlush and abort corrections are checked only in simulation, and the data-left forward is shown necessary only with two snoop trackers, a configuration too large for a clean run. |
| Recovery sweep after a link-down | Each M line the sweep clears is reported on its own, so a bank full of M lines takes up to 1024 + 4096 cycles to sweep. The specification states this bound. |
| Writes behind held pull data | A strong write completes when its tracker retires, after its pull data has entered the write trackers' output queue (four messages and the D2H Data stage). With `d2h_data_ready` held low that queue fills, and the B of every later strong write waits for D2H Data (`dirty_lost_write_pull_1` shows one of six). The specification gives no bound for it. |
| Snoop data discarded by recovery | Data that a snoop forwards, including the data of a dirty line taken from a write tracker's buffer, is not counted in DIRTY_LOST when recovery discards it before it transfers. The specification counts only DirtyEvict data and the pull data of completed writes. |
| Tag-half wait of a snoop | A snoop waits at most three cycles for its tag half because S0 holds port and replayed AXI operations of the half while every operation in S1 to S3 may write it (design review K1). Replays are not held while a snoop waits for a free replay entry, because the replays free it, so one replayed allocation can add a fourth cycle there. No run has shown it. |
| Tracker changes into the tag banks' S3 | The CLFlush retiring pick and `link_active` still reach S3 as shallow decodes of registers in `iny_clflush` and `iny_maint`, not from registers of their own, and the three CTRL fields reach the S3 decision straight from the CTRL register. `link_state_to_tag_s3` has +369 ps. |
| Fill-pending window of the harness | The harness counts every fill of a bank that completed in the same cycle as ahead, because its records keep no lane, which widens the window by up to 5 cycles a fill (10 while timeout installs are due). The end-of-run snoop model still times the window of a late fill on an orphaned tracker from its last message, where the specification starts it when S0 takes the timeout install, so it could report a snoop there as over its bound. |
| Operations failed on an orphaned tracker | The scoreboard checks the rule only in the tests that read the TIMEOUT record back, and for an evict it requires at least one parked write of the line to fail, not each of them. An operation waiting for a free read tracker, the victim register or a CLFlush grant when its line's tracker is orphaned is not marked and decides at its own replay. |
| Write-tracker timeouts in bulk | The answers share the write trackers' two retire lanes and one error queue, so the specified bound grows by two cycles for every other write tracker timing out on the same tick, up to 8 x TIMEOUT_TICK + 174 cycles, and holds only while the host sends no illegal write-class H2D Rsp. `write_timeout_bulk_1` and `wr_timeout_bulk_1` check it. The timeout answers of one tick go lowest bound CQID first, one at a time, alternating with retirements. |
| Weak writes behind orphaned weak-write trackers | When every weak slot is held by an orphaned tracker whose host never answers, a weak write waits until a link-down or a raise of WEAK_WRITE_CAP (design review R26). The specification promises no timeout for an operation that holds no tracker. |
| Scoreboard and link-downs | The scoreboard does not flag OKAY for an operation accepted before a link-down. `link_down_twice_1` checks it, and `tracker_window_link_1` for the operations that wait on an unanswered tracker. |
| Fill reuse | A reused read tracker's request waits until the data bank has read the old fill entry. This relies on every normal install with data reading its fill entry, which an assertion checks. |
| Data-array reads | The head of a data bank's queue is read from the array a cycle ahead, and read again every cycle it waits, which costs read power that has not been measured. |
| `iny_ord` hit count | The per-slot decode and sum was proved equivalent to the old accumulation only in part (eqy and Yosys `equiv_simple` stopped at their time limits after every rewritten bit was shown equal), and otherwise by the test suite. |
| Remaining wide reads and fanout | `slot_next` in `iny_axi_in_rd` is still a 128-to-1 flop read, `iny_wb_lines` reads the tracker lines 80-to-1 five times, the replay buffer reads about 120 bits 16-to-1, and the reorder-buffer slot registers drive 16 macro address pins. `make synth` reports each by name. |
| Plain harness in CI | CI runs the top-level tests only on the coverage-instrumented harness (`TEST_COVERAGE=1`, 900-second limit per test). The plain `-Os` harness that `make test` builds alone is not run in CI. A test killed by the scoreboard runs to its end, so mutant rows killed that way take their whole run. |
| CI time on two cores | The two-core run took 44.0 minutes with harness builds and tests on the other cores of the machine, 16 minutes inside the limit. A slower two-core machine can exceed 60 minutes. The instrumented harness build and the top-level tests are its largest parts. |
| Coverage figures | Verilator counts every `always_comb` block at each evaluation, so the line figure overstates, and the branch figure is the one to watch. The bound checkers are instrumented too, which slows the coverage runs. The cover checker reaches into units by hierarchical name. |
| Formal proofs | Four of the six proofs are bounded (16 to 24 cycles), and the waiting-class turn of D2H Rsp is covered but not proved (its proof ran past 10 minutes). One writer per line is not proved, because it needs the tag bank, the trackers and the snoop path together. A CQID that is never freed is not checked, only that none is reused early. Link recovery, a snoop that parks on an install, D2H credits and snoops queued behind others are outside the harnesses. The write-tracker harness sends only legal answers to open CQIDs, so illegal messages, including one on lane 1 behind the last answer on lane 0, are checked in simulation only. |
| Performance monitors | `iny_perf_mon`, `iny_perf_s0` and `iny_perf_replay` reach into the tag banks, the replay buffers and the AXI ports by hierarchical name and assume four banks. Each port's read stall is charged to one bank, not to its oldest operation. |
| Synthesis front end | The flow's `--keep-hierarchy` read of this yosys-slang drops real drivers of interface-array modport outputs, so `syn/canonicalize.tcl` reads the design again, flat, through the flow's own canonicalize hook. |
