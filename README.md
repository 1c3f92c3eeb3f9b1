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

## Documents

- `doc/interface.rst`: ports, channel rules, requests and answers, snoops, ordering, errors, recovery and registers.
  Everything a user or a verifier needs.
- `doc/architecture.rst`: the microarchitecture.
- `doc/design_review.rst`: the review findings, their fixes and the tests that cover them.
- `doc/test_plan.rst`: what each test checks and the section of the specification behind it.
- `sw/iny_dcoh_regs.h`: register offsets and fields for software.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | package, unit interfaces (`if/`), RAM wrappers (`mem/`), shared FIFO and arbiter (`lib/`), units (`core/`), bound checkers (`chk/`), file lists (`*.f`) |
| `dv/` | C++ Verilator harness (`sim/`), reference model and scoreboard (`model/`), test list (`tests/`), tag pipeline unit testbench (`unit/tag/`), mutant table and scripts (`mutants/`), coverage report and exclusions (`coverage/`), macro models and X-start testbench of the netlist checks (`gls/`) |
| `model/` | Murphi models of the protocol and the tag pipeline |
| `syn/` | ASAP7 macro views, the OpenROAD flow configs and SDCs (full build and unit layout), the OpenSTA scripts and the report summaries |
| `formal/` | SymbiYosys tasks and the unit harnesses with their assumptions |
| `scripts/` | lint, elaboration, test, coverage, formal, mutant, synthesis, layout and netlist-check scripts |

## Build and test

The test command is `make lint test elab`. It needs Verilator 5, slang, Yosys with `read_slang`, GNU make, g++ and
Python 3. `make formal` also needs SymbiYosys with yices and bitwuzla.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the 256 KiB builds, design and checkers |
| `make test` | the scoreboard self-test, the tag pipeline unit testbench and the harness scenarios in `dv/tests/list.txt`; prints `N passed, N failed` |
| `make elab` | Yosys reads both builds with the ASAP7 macro views and fails on any latch, loop, undriven or multiply driven net |
| `make coverage` | a coverage-instrumented build of the harness and the tag unit testbench, the same tests again, then line, branch and cover-point figures; fails below 90% of lines or branches or on a cover point not hit. After `make test TEST_COVERAGE=1`, which runs the tests on the instrumented builds, it only merges and reports their counts |
| `make formal` | the SymbiYosys proofs of `formal/` on the `INY_FORMAL` build (sby with yices, bitwuzla and abc); an undecided or failed proof fails |
| `make mutants` | the rows of `dv/mutants/table.tsv` in one shared build of a copy of `rtl/`, each selected in turn and run against the row's test |
| `make rumur` | the two Murphi models (installs the Debian package `rumur` if missing; outside CI) |
| `make synth` | the full 1 MiB build through the OpenROAD flow's synthesis step for ASAP7, then OpenSTA at the slow corner at 425 MHz; prints cells, area, macros, worst slack and the 20 worst paths (outside CI, about 45 minutes) |
| `make pnr` | the OpenROAD flow from synthesis to routing for each unit of the 256 KiB build alone (`syn/unit.mk`, `syn/unit.sdc`), OpenSTA at both corners, then one table row per unit (outside CI) |
| `make gls` | the flow's synthesis of the 256 KiB build (`syn/config_256k.mk`), the harness built on that netlist with the ASAP7 cell models and the macro models of `dv/gls`, then `rw_one_line_1` of `dv/tests/list.txt` on it (outside CI) |
| `make xreset` | the same netlist in Icarus with the ASAP7 cell models, every flop and macro starting at X and `rst_n` low for one edge; fails on a watched output that is not 0 at the end of reset or not known in the 1,200 cycles after it, or on H2D credits other than 64, 8 and 8 (outside CI) |

`.ci/run` installs the Debian build basics if a machine lacks them, checks the tools and runs the test command with
`TEST_COVERAGE=1`, so that `make test` runs the tag unit testbench and the harness scenarios on the
coverage-instrumented builds (assertions on), and `make coverage` then only merges and reports the counts of those
runs. `make mutants` runs beside the test command from the start. The test command gets one job per core and the
mutant rows one per two cores, each side within half the free memory, and the rows take more jobs once the test
command ends. Both sides are CPU-bound and end at different times, and the extra jobs keep every core busy until the
later one ends. The top-level tests that run for minutes start first. Mutant kills count only if every earlier
target passed. Each step prints its wall time and CPU-seconds, and `make test` prints them for the harness build and
for each suite. The tag testbench compiles its coroutine file at `-O0`.

`make mutants` puts the line of every row in one copy of `rtl/` under `obj/mutants/shared` behind a selector, as
`(selected ? new : old)` in the assignment, condition or port connection that the row changes. The selector is a
package variable of that copy only, set once at time zero from `+mutant=<id>`. The copy is built once, the test of
every row runs on it with no row selected and must pass, and then each row's test runs with its row selected. A row
whose line has no guarded form, or whose guarded line does not verilate, is built alone on its own copy as before.
The shared build compiles the design at `-O1` and a row built alone at `-O0`, both with harness objects compiled
once. A row whose old text is not at its line fails. `dv/mutants/run.sh --compare m05 m15 m31 m34` also builds the
chosen rows alone and fails unless both builds give each row the same verdict. On this release the four rows (an
assertion, a harness check, a bench time-out and the cycle watchdog) were killed at the same cycle with the same
first error line on both builds.

The last run on a clean clone of the previous release, with an empty HOME, on the 8-core machine with one layout job
beside it, took 46 minutes and 13,202 CPU-seconds by `/usr/bin/time`, of which the 33 mutant rows took 9,548 on their
own builds (about 290 a row). A run of this release in the same way, on the machine shared with a synthesis run and
other builds (load 20 to 43), took 44 minutes and 3,033 CPU-seconds. It passed 249 checks and failed 4, because a
coverage exclusion and the rows p04 and m32 still name lines that had moved. The harness build took 1,068 CPU-seconds
but 31 minutes of wall time, the top-level scenarios 762, the tag unit build and runs 244, formal 51, and the mutant
step about 760 (it ended after 28 minutes, beside the test command). That run counted the mutant rows in the test
command's CPU-seconds, which each step now measures on its own. With two jobs and less load the mutant step took 724
CPU-seconds and 11 minutes. The run is CPU-bound, so a 2-core machine should need about 30 minutes. No 2-core run was
made.

A single scenario runs as `obj/iny_sim --scenario evict_snoop_race --seed 11 --host-lat-ns 600 --snoop-rate 0.1
--cycles 200000`, after `make obj/iny_sim`. A test that fails on a known issue is listed with its reason in
`dv/tests/known_failures.txt` and does not fail the run.

The build is selected by a define: none for the 1 MiB build, `INY_CACHE_256K` for the 256 KiB layout build with full
tracker counts, `INY_FORMAL` for the small proof build.

## Features

- Four AXI4 slave ports (512-bit data, 16 IDs, 52-bit address): INCR, WRAP and FIXED bursts of every length, narrow
  and unaligned beats, a 32-line write buffer and a 128-line read reorder buffer per port. Write class from AWUSER:
  ownership, weakly ordered, strong uncached and flush. Exclusive accesses complete with OKAY. Each port issues its
  reads and writes through its own queue per bank and direction, so a held write or a busy bank stops nothing else.
  R returns in order per ID, and bursts of different IDs pass each other. B returns in order per ID.
- A 1 MiB, 16-way cache in four hashed banks, each a four-stage pipeline with a split tag array, pseudo-LRU victims,
  hit under miss and a 16-entry replay buffer. Operations of one set follow each other at one per cycle: S3's row
  writes and tracker changes are forwarded to the younger operations in S1 and S2. Snoops go ahead of installs in
  S0, except the install of a waiting snoop's own line, and an install waits for at most four snoops.
- 256 read trackers with RdAny or RdShared, RdOwn and RdOwnNoData, every GO state, GO-I and GO-Err, H2D Data and
  GO in either order.
- 80 write trackers for DirtyEvict, CleanEvict, CleanEvictNoData, WrInv, ItoMWr, WOWrInv and WOWrInvF, with every
  legal answer order, GO_ERR_WritePull, illegal Drop, Bogus and the cancel of an evict not yet issued. A tracker
  takes one of the 64 write CQIDs only when its request is issued, and every tracker ages from allocation.
- 64 snoop trackers answering from the cache and tracker state, with data from the array or a write-tracker buffer.
  D2H Rsp sends the oldest ready response first, by H2D Req order.
- Two-lane D2H Req and H2D Rsp, per-channel credits, snoop data ahead of pull data under a starvation bound.
- Ordered-ID fence per port, weak-write cap, CLFlush, the whole-cache flush with CacheFlushed, allocation disabled.
- SECDED per 64 bits with a stored poison mark, poison in and out, an error log with a count per class that loses
  no event, a W1C interrupt and six performance counters on APB.
- Tracker timeouts from TIMEOUT_TICK for read, write and CLFlush trackers and the CacheFlushed request. A timed-out
  tracker is orphaned: its AXI operation fails at once, its CQID stays reserved, and the late answer is applied as
  usual (a late GO-M installs its line). ORPHAN_COUNT on APB, SLVERR for ordered writes held behind an orphan, and a
  flush that finds an orphan ends with an error.
- ECC error injection over APB (one or two chosen bits of the next data-array write, anywhere or at a chosen set
  and way).
- Recovery after reset and link-down: state sweep with every M line counted in DIRTY_LOST, abort of every tracker,
  ports open after the sweep. Operations accepted before the link is active fail with SLVERR, as the recovery
  timing of the specification states, and so does every operation waiting in a port at a link-down, whatever the
  number of link-downs.

## Measured results

All simulation figures come from `make test` (the test names are the entries of `dv/tests/list.txt`), on the full
build with random initial state. A MISS is a measured figure and does not fail the run.

| measure | test | result | target |
| --- | --- | --- | --- |
| Streaming reads, four ports, 600 ns, no snoops, H2D data | `stream_rd_bw` | 25.39 GB/s, 93.4% | 92%, PASS |
| Mixed load, H2D / D2H data | `mixed_bw` | 60.7% / 26.1% | 80%, MISS |
| Mixed load with 200 ns write answers, H2D / D2H | `mixed_wr_200` | 72.7% / 46.7% | 80%, MISS |
| Snoop latency, no fill pending, maximum / 99.9th percentile of all snoops | `mixed_bw` | 10 / 10 cycles | 16 / 64, PASS |
| Same, mixed load with 200 ns write answers | `mixed_wr_200` | 10 / 10 cycles | 16 / 64, PASS |
| Same, partial writes hitting M in every bank | `rmw_snoop_lat_1` | 7 / 7 cycles | 16 / 64, PASS |
| Same, snoops aimed at pending fills | `snoop_fill_1` | 10 / 57 cycles | 16 / 64, PASS |
| Same, a GO and then a snoop of its line with H2D Rsp stalled | `go_snoop_r3_2` | 36 / 59 cycles | 16 / 64, MISS (16) |
| Same, fills of one set snooped at their GO beside snoops of cached lines of the set | `snoop_burst_set_1` | 13 / 42 cycles | 16 / 64, PASS |
| Same, four ports at full rate on the lines of one set, with snoops | `set_stream_1` | 10 / 11 cycles | 16 / 64, PASS |
| Hit burst into one port | `hit_burst_1` | 1.000 lines per cycle | one line per cycle |
| Hits to one set from four ports | `set_hit_stream_1` | 1.000 lines per cycle | one line per cycle |
| Hit latency on other IDs while a miss is held | `hit_under_miss_id_1` | 15 cycles, as without the miss | |

The mixed scenario prints each data direction beside its Little's-law bound, computed from the run: 256 read
trackers over the measured read round trip for H2D, and 64 write CQIDs over the measured write answer time plus the
snoop data for D2H. The bounds are 106.5% / 28.0% in `mixed_bw` and 106.3% / 67.9% in `mixed_wr_200`.

`stream_rd_bw` with seeds 2 and 3 (`obj/iny_sim --scenario stream_rd --seed N --ports 4 --measure bw`, not in the
list) gave 92.7% and 93.3% on the write-tracker change alone, before the tag pipeline change was merged.

Every scenario with snoops also reports the minimum latency (7 cycles, the pipeline figure of the specification),
the snoops over the specified bound and those outside its arrival condition, and `iny_snp_perf` prints where the time
of snoops over 16 cycles goes (bank queue, bank, wait for D2H Rsp). The bound counts every older snoop still
unanswered, in any bank, because all banks share the one D2H Rsp output and it sends the oldest ready response
first. The snoop figures count a line as
having a fill pending from its read request until 16 cycles after the last of its GO and data, the bound within
which the block applies an H2D message. Figures printed with "D2H credits throttled" come from runs in which the
host held D2H Rsp credits back, and the 16-cycle limit does not apply to them (`rw_one_line_1` reaches 29 cycles
that way).

Earlier figures of the same tests:

| test | two releases ago | snoop priority only, set stall kept | previous release | weak writes wake on a free slot only |
| --- | --- | --- | --- | --- |
| `stream_rd_bw` | 91.1% | 91.1% | 93.4% | 93.4% |
| `mixed_bw` | 39.9% / 21.5%, snoops 11 / 15 | 40.1% / 21.5%, snoops 12 / 15 | 40.7% / 21.6%, snoops 10 / 10 | 50.0% / 23.8% |
| `mixed_wr_200` | 40.0% / 30.9%, snoops 12 / 12 | 39.8% / 31.0%, snoops 12 / 11 | 41.3% / 31.0%, snoops 10 / 10 | 40.2% / 30.6% |
| `snoop_fill_1` | 15 / 52 | 9 / 58 | 10 / 57 | |
| `rmw_snoop_lat_1` | 10 / 10 | 10 / 10 | 7 / 7 | |
| `go_snoop_r3_2` | 42 / 58 | 51 / 63 | 38 / 66 | |
| `snoop_burst_set_1` | not in the list | 47 / 113 | 13 / 42 | |
| `set_hit_stream_1` | not in the list | 0.25 lines per cycle | 1.0 lines per cycle | |

`stream_rd` prints where a read tracker's time goes (`perf read-tracker lifetime`, from the bound monitor
`iny_perf_mon`) and the write-tracker and CQID occupancy. In `stream_rd_bw` the mean lifetime is 317 cycles: 14
waiting in S0, 31 from issue to allocation, 2.6 to the D2H Req, 263 for the host, 3 to the install and 3 to retire.
Of 56,768 misses, 2,472 waited for a write tracker (72 cycles each on average), so the write-tracker wait explains
only about 3 of the 31 cycles to allocation. The write trackers average 52 busy of 80 and reach 80, and the write
CQIDs average 46 of 64 and reach 64.

`make synth` (ASAP7, slow corner, 2,353 ps clock, data pins only, ideal clock) last completed on the full 1 MiB build
of the previous release, before the changes below:

| measure | result |
| --- | --- |
| cells | 834,931 (past 40,000, so `make pnr` runs unit by unit) |
| area | 613,823 um2, RAM macros included |
| RAM macros | 369 |
| worst setup slack | -43 ps (total -7.9 ns) |
| worst hold slack | -65 ps, before clock tree synthesis |

Its 20 worst paths ran from the data-array write-enable register of a data bank, through the address select, to the
address pins of the bank's 48 data-array macros. The data array now sits behind `iny_sram_1p_reg`, which takes the
request a cycle ahead and registers enable, write and address once per macro row, so each register drives one row
of three macros. `make synth` has not completed on this release or the one before. Earlier runs were stopped once by
hand and once in the flow's memory check on the write-tracker line array (now a packed array). The run on this
release, with three cores beside other builds, reached the flow's ABC mapping after about 20 minutes and was ended
by the kernel's out-of-memory killer about 45 minutes later, with ABC at 9.9 GB. ABC maps the flat design in one piece, so
`make synth` needs a 24 GB machine with no other large job. The slack is therefore not measured.

ASAP7 cells per layout unit from `scripts/unit_cells.sh --mapped` (Yosys `synth -flatten`, `dfflibmap` and `abc`
against the slow-corner RVT libraries, with the layout build's defines; an estimate, not the flow's own synthesis, and
about 1% apart between runs). RAM macros are not counted as cells. The script fails a unit past 50,000 cells.

| unit | cells | flops | macros |
| --- | --- | --- | --- |
| `iny_d2h_arb` | 3,407 | 772 | 0 |
| `iny_wb_retire` | 9,880 | 1,061 | 8 |
| `iny_maint` | 10,276 | 1,247 | 0 |
| `iny_h2d_in` | 16,602 | 2,833 | 5 |
| `iny_ord` | 17,644 | 2,306 | 0 |
| `iny_wb_issue` | 18,128 | 2,704 | 22 |
| `iny_wb_entry` | 22,768 | 4,213 | 0 |
| `iny_mshr_bank` | 27,965 | 5,525 | 7 |
| `iny_snp` | 28,692 | 5,734 | 7 |
| `iny_tag_bank` | 30,887 | 4,542 | 7 |
| `iny_data_bank` | 30,853 | 4,455 | 12 |
| `iny_wb_cam` | 33,413 | 3,712 | 0 |
| `iny_axi_in` (one port) | 39,192 | 8,185 | 27 |

The write trackers are laid out as four units (`iny_wb_entry`, `iny_wb_cam`, `iny_wb_issue`, `iny_wb_retire`), and
`iny_wb` only wires them together, because the whole was 81,002 cells by the same recipe. The `iny_snp` figure is
from before the oldest-first response pick, which added about 11,000 generic cells (`scripts/unit_cells.sh`, 20,808
to 32,125).

`make pnr` lays out one unit at a time on the 256 KiB build with full-size trackers, because the whole block is far
past what one machine routes (about 60,000 ASAP7 cells take 18 GB). Every unit uses `syn/unit.mk` and
`syn/unit.sdc`, with maximum input and output delays of 30% of the period on every unit port, so a register-to-port
or port-to-register path has 70% of the cycle and a path straight through a unit 40%. The paths between units are
timed whole by `make synth`. The report prints cells, area, macros, setup and hold slack at WC and BC, DRC count,
unrouted nets and run time per unit, and fails a unit whose report is missing or unparsed.

One unit has been routed, by `scripts/pnr.sh` with `INY_PNR_UNITS` naming it (the `iny_ord` RTL is the same in this
release), on the 8-core machine with two cores and other builds beside it. Its timing and unrouted-net step was run
again with this release's `syn/unit_sta.tcl`, and `syn/pnr_report.py` printed the row:

| unit | cells | area um2 | macros | WC setup ps | WC hold ps | BC setup ps | BC hold ps | DRC | unrouted | minutes | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `iny_ord` | 19,184 | 2,583 | 0 | 764 | 47 | 835 | 1 | 0 | 0 | 123 | PASS |

The other units have no row yet. The runs so far, on the stated RTL:

| unit | run | result |
| --- | --- | --- |
| `iny_ord` (previous release) | 50% port budgets | stopped in the repair after clock tree synthesis at -192 ps, on a path from an input through one gate to an output, which half a cycle on each side leaves no time for |
| `iny_ord` (previous release) | 30% port budgets | reached global routing, then stopped after 45 minutes of repair at -46 ps (total -104 ns) on the old hit-count registers, which this release rewrote |
| `iny_d2h_arb` | 30% budgets | pin placement failed: 2,473 pins need a die perimeter of 237 um, and 30% utilization gives 186 um. The core margin is now sized from the pin count (`syn/unit_margin.py`) |
| `iny_d2h_arb` | with the margin | hold repair after clock tree synthesis stopped at its buffer limit (1,292 buffers, -105 ps left), because a 20 ps minimum input delay left every port-to-register path a whole clock tree short. The minimum input delay is now 10% of the period |
| `iny_d2h_arb` | with both fixes | after clock tree synthesis 6,448 cells, setup slack +294 ps and hold slack +2 ps at WC. Detailed routing was stopped when the previous release was cut (246 violations after its first repair pass) |
| `iny_d2h_arb` | the same, this release | detailed routing was ended by the kernel's out-of-memory killer after 26 minutes, at 90% of its first pass with 776 violations, while other builds held most of the memory |
| `iny_ord` | this release's RTL | PASS, the row above |
| `iny_mshr_bank` | this release's RTL | stopped by hand in floorplanning, to leave memory for the test builds |

`make gls` and `make xreset` share one netlist, made by `scripts/gls_netlist.sh` with the flow's synthesis of the 256
KiB build and full-size trackers. Verilator reads the ASAP7 cell models as they are, primitives included (tried on one
unit netlist), and ignores their timing. The bound checkers name RTL modules, so the gate-level harness is built
without them and only the scoreboard and the scenario check the run. `rw_one_line_1` was picked because it moves data
both ways on every AXI port and on the link (fills on H2D Data, write and snoop data on D2H Data), with every burst
type and write class, in 40,000 cycles. `make xreset` holds every input other than `clk`, `rst_n` and `link_up` at an
idle value, raises `link_up` 16 cycles after reset and watches these outputs: `awready`, `wready`, `bvalid`, `arready`
and `rvalid` of each AXI port, `d2h_req0_valid`, `d2h_req1_valid`, `d2h_rsp_valid`, `d2h_data_valid`, `h2d_req_ready`,
`h2d_req_credit_return`, `h2d_rsp_ready`, both bits of `h2d_rsp_credit_return`, `h2d_data_ready`,
`h2d_data_credit_return`, `apb_pready`, `apb_pslverr` and `irq`.

Neither target has completed on this release. A first synthesis was stopped after 51 minutes, before cell mapping,
because the free memory of the shared machine fell under 4 GB. A second reached the flow's ABC mapping after about
30 minutes and was ended by the kernel's out-of-memory killer with ABC at 12.3 GB, like the run of `make synth`. The
`make xreset` testbench was compiled only against a stub of the top with undriven outputs, where it reported all 34
watched outputs and failed, and the gate-level harness was not built on any netlist.

`make test` also runs the scoreboard self-test (97 cases) and the tag pipeline unit testbench (21 tests). With the
114 top-level tests that pass it counts 232, and two more top-level tests, `illegal_drop_kinds_1` and `_3`, are
listed known failures.
`make rumur` (outside CI) runs the protocol model (1,302,399 states, 186 s on a loaded machine) and the pipeline model (1,115,305
states, 182 s, and 53,831 states, 10 s for its liveness pass on two lines) clean.

### Coverage and proofs

`make coverage` on this release (in the clean-clone `.ci/run` below): 99.4% of lines (1,540 of 1,550) and 99.1% of
branches (1,176 of 1,187) of `rtl/core`, `rtl/lib` and `rtl/mem`, with 11 points excluded in
`dv/coverage/exclusions.txt` (if arms whose body is a `return`, which Verilator 5.052 never counts, and default arms
of cases whose every assigned value has its own arm), and all 62 cover points of the test plan hit. `iny_wb.sv` only
wires the write-tracker units together and has no point of its own, and `iny_sram_row.sv` is used only in the ASAP7
build. Per file:

| file | lines | branches | excluded points |
| --- | --- | --- | --- |
| `core/iny_age_matrix.sv` | 100.0% | 100.0% | 0 |
| `core/iny_axi_burst.sv` | 100.0% | 100.0% | 0 |
| `core/iny_axi_burst_lines.sv` | 100.0% | 100.0% | 0 |
| `core/iny_axi_in.sv` | 100.0% | 100.0% | 0 |
| `core/iny_axi_in_rd.sv` | 100.0% | 100.0% | 0 |
| `core/iny_axi_in_wr.sv` | 100.0% | 100.0% | 0 |
| `core/iny_clflush.sv` | 100.0% | 100.0% | 0 |
| `core/iny_d2h_arb.sv` | 100.0% | 98.0% | 0 |
| `core/iny_data.sv` | 100.0% | 100.0% | 0 |
| `core/iny_data_bank.sv` | 100.0% | 100.0% | 0 |
| `core/iny_h2d_in.sv` | 100.0% | 98.7% | 7 |
| `core/iny_maint.sv` | 99.4% | 98.0% | 0 |
| `core/iny_maint_flush.sv` | 83.3% | 93.8% | 0 |
| `core/iny_mshr.sv` | 100.0% | 100.0% | 0 |
| `core/iny_mshr_bank.sv` | 100.0% | 100.0% | 0 |
| `core/iny_ord.sv` | 100.0% | 100.0% | 0 |
| `core/iny_secded_dec.sv` | 100.0% | 100.0% | 0 |
| `core/iny_secded_enc.sv` | 100.0% | 100.0% | 0 |
| `core/iny_snp.sv` | 97.8% | 100.0% | 0 |
| `core/iny_tag.sv` | 100.0% | 100.0% | 0 |
| `core/iny_tag_arb.sv` | 100.0% | 100.0% | 0 |
| `core/iny_tag_bank.sv` | 100.0% | 90.0% | 0 |
| `core/iny_tag_compare.sv` | 100.0% | 100.0% | 0 |
| `core/iny_tag_decide.sv` | 98.5% | 99.1% | 2 |
| `core/iny_tag_lookup.sv` | 100.0% | 96.2% | 0 |
| `core/iny_tag_plru.sv` | 100.0% | 100.0% | 0 |
| `core/iny_tag_replay.sv` | 100.0% | 100.0% | 2 |
| `core/iny_tag_sweep.sv` | 100.0% | 100.0% | 0 |
| `core/iny_wb_cam.sv` | 100.0% | 100.0% | 0 |
| `core/iny_wb_entry.sv` | 100.0% | 100.0% | 0 |
| `core/iny_wb_issue.sv` | 100.0% | 100.0% | 0 |
| `core/iny_wb_retire.sv` | 100.0% | 100.0% | 0 |
| `lib/iny_err_merge.sv` | 100.0% | 100.0% | 0 |
| `lib/iny_fifo.sv` | 100.0% | 100.0% | 0 |
| `lib/iny_rr_arb.sv` | 100.0% | 100.0% | 0 |
| `lib/iny_stale_count.sv` | 100.0% | 100.0% | 0 |
| `mem/iny_rf_1r1w.sv` | 100.0% | 100.0% | 0 |
| `mem/iny_sram_1p.sv` | 100.0% | 100.0% | 0 |
| `mem/iny_sram_1p_reg.sv` | 100.0% | 100.0% | 0 |

The holes (a flush started with the link down, error-count saturation, the default arms of two state machines and
a few branches of the tag pipeline) are listed by `make coverage` in `obj/vcov/holes.txt`.

`make formal` proves, with SymbiYosys on the `INY_FORMAL` build, each property at unit level under the assumptions
named in its harness:

| property | unit | engine | result |
| --- | --- | --- | --- |
| read CQIDs freed once, never reused early | `iny_mshr_bank` | abc pdr | proved |
| CLFlush and CacheFlushed CQIDs freed once | `iny_clflush` | abc pdr | proved |
| Bogus exactly when data for the line left after the evict issued | `iny_wb` | smtbmc bitwuzla | bounded, 12 cycles |
| write CQIDs bound at issue, freed once | `iny_wb` | smtbmc bitwuzla | bounded, 12 cycles |
| a lone snoop answered within 15 cycles of acceptance | `iny_snp` | smtbmc bitwuzla | bounded, 24 cycles |
| every replay entry written is read out once | `iny_tag_replay` | smtbmc bitwuzla | bounded, 20 cycles |

Each unit also has a cover task that reaches the case the property is about. The same properties run as concurrent
assertions in `rtl/chk/iny_prop_*.sv` in every simulation. `doc/test_plan.rst` lists the assumptions.

### Mutants

`make mutants` applies each row of `dv/mutants/table.tsv` to a copy of `rtl/`, builds it and runs the row's test. The rows are deliberate test bugs: one-line faults drawn with `dv/mutants/draw.sh`, half of them in control
logic, and three planted ones. Only the harness's own verdict kills a mutant (a scoreboard or assertion error, or the
cycle watchdog). A survivor without a waiver in the table fails the target, and so do a build error, a wall-clock
time-out and a row whose old text is gone or not at its line. No row is waived. `.ci/run` runs `make mutants` beside
the test command.

The mutant builds compile the design at `-O0` and reuse one `-O1` compile of the harness, model and Verilator
runtime. ccache was tried on two rows in turn and served none of the second row's design objects from the first (only the
harness objects hit), so it is not used.

Rows m01 and m18 left the table in this release because their lines are gone (the snoop fields moved to a register
file and the write trackers were split), and m34 (a pull taken after its GO, `iny_wb`) and m35 (a register-file
write mask of zero, `iny_wb_retire`) were drawn in their place. m34 is killed by the cycle watchdog in
`rw_many_sets_3` and m35 by an assertion of `iny_ord_chk` in `rw_many_sets_2`. A run of all 33 rows on this
release's RTL before its last two changes (the packed write-tracker line array and the logged line of busy read
trackers) killed every row, 4 rows at a time, each row taking 151 to 376 s to build and up to 109 s to run on a
loaded machine. `.ci/run` on the final RTL killed all 33 again.

Rows m09, m21 and p01 left the table because their lines changed (the merged eviction path, the read-tracker
timeouts and the per-ID read return), and m32 and m33 were drawn in their place. m32 (an install counted as a weak
write) is killed by `own_write_1` and m33 (the pseudo-LRU touch drops its path) by the new assertion on the touch
path in `rd_hit_miss_1`, the tests first drawn for them reaching neither fault. m04 (ERR_FIRST never recorded) and
m24 (snoop data loses the poison of its line) are killed by `poison_h2d_1`, and m17 (a parked chain loses its tail)
by the one-hot assertion on the replay CAM in `rw_one_line_1`. Their test column was changed to those tests, because
the tests first drawn cannot reach the faults.

## Known issues

| item | reason |
| --- | --- |
| Mixed load, D2H half (target 80%) | Not reachable with 64 write-class transactions at the requirements' latencies (Little's law, design review R9). Measured 26.1% against a bound of 28.0% in `mixed_bw`, and 46.7% against 67.9% in `mixed_wr_200`, where D2H is held by the weak-write cap rather than by the CQID bound. |
| Mixed load, H2D half (target 80%) | Two attempts. Weak writes over WEAK_WRITE_CAP used to wake on every write-tracker retire and replay about 12 times each, taking 0.57 of each bank's S0 slots. They now wake only when a weak slot is free, which alone gave 40.2% in `mixed_wr_200` (every parked weak write still woke at once), and then leave one at a time per bank in round robin: 72.7% in `mixed_wr_200` and 60.7% in `mixed_bw`, against bounds above 100%. In the best run S0 still spent about a fifth of its slots on replays, mostly weak writes, and on about a fifth of the cycles ports with work waiting also held uncached writes at the limit of 8 replay entries that wait for a write tracker. Not traced further. |
| Snoop latency in `go_snoop_r3_2`: 36 cycles with no fill pending (target 16) | Two attempts after same-set forwarding: snoop priority and forwarding (38), then the oldest-first D2H Rsp pick (36). The 99.9th percentile of all snoops now passes (59 against 64, was 66). Over the 401 snoops with no fill pending above 16 cycles, 2.9 cycles go from accept to the bank, 3.7 to the bank, 12.2 to the wait for D2H Rsp and 2 to the output stage, and D2H Rsp sent a response in every one of those waiting cycles. The host keeps far more than five snoops outstanding, so all 440 lie outside the arrival condition of the specification's bound, and one is over the bound itself (it waited 32 cycles for the install of a fill whose GO came 19 cycles before, which the harness counts as no fill pending after 16). The oldest-first pick also raised the mean of these snoops from 17.1 to 20.2 cycles, because older snoops that waited for installs now go first. |
| Same-set forwarding timing | The operation in S2 takes this cycle's S3 write, so the S3 decision feeds the S2 tag compare, victim choice and write-tracker request, and S2 compares the line of every tracker allocated in S3 against its own. `make synth` has not measured it. |
| Read and CLFlush tracker allocations in the forwarding | They are forwarded by line, not by index, because the tag bank has no index for them, so a younger AXI operation of the line replays once and finds the tracker in the CAM. |
| Snoop bound check of the harness | The harness counts as ahead of a snoop every snoop accepted before it and not answered, parked ones included, in its bank and in all banks, so its arrival condition is conservative. It cannot see the data-queue credits or the extra lookup after a write-tracker retire that the bound allows for, and it reports the snoops over the bound without failing the test. The bank term of the bound may not count the install of each snoop ahead's own line (noticed, not analysed). |
| Pipeline model | `model/iny_tag_pipe.m` proves liveness on two lines only, where nothing is evicted, and has only GO-E, SnpInv, one read and one write tracker, no CLFlush tracker and no maintenance operation. The R15 counterexample it finds is an operation deciding on a stale row in general, not the lost M line itself. |
| Recovery sweep after a link-down | Each M line the sweep clears is reported on its own, so a bank full of M lines takes up to 1024 + 4096 cycles to sweep. The specification states this bound. |
| Write-tracker timeouts in bulk | The answers share the write trackers' two retire lanes and one error queue, so the specified bound grows by two cycles for every other write tracker timing out on the same tick, up to 8 x TIMEOUT_TICK + 174 cycles, and holds only while the host sends no illegal write-class H2D Rsp. `write_timeout_bulk_1` and `wr_timeout_bulk_1` check it. The read-tracker case (256 on one tick) was not analysed. |
| Illegal H2D messages to busy read trackers | To log the tracker's line, the H2D demultiplexer reads a copy of the read-tracker lines after the drop, and until the read a bank allocates only while it has more than 16 free trackers. A host that keeps sending illegal messages to busy read trackers therefore slows allocation in nearly full banks (`illegal_storm_1`). The 15-cycle bound from check to read is argued in the RTL, not asserted, and no test reaches the retire-and-reuse race that the hold prevents. `iny_h2d_in.sv` is 616 lines, past the split guideline. |
| First-error record for ties of one class | The specification says that the lower class wins when two errors meet in one cycle, but not which of several errors of one class (TIMEOUT on one tick, DIRTY_LOST at recovery) is recorded. The tests accept any of them. |
| GO_WritePull_Drop for a free CQID | It could be read as ILLEGAL_DROP or as ILLEGAL_MESSAGE, and no test sends it. |
| `illegal_drop_kinds_1` and `_3` (listed known failures) | The specification contradicts itself on GO_WritePull_Drop for a read or CLFlush tracker: its class table and the paragraph on illegal drops say ILLEGAL_DROP with the tracker retired at once, while the list of illegal messages drops an opcode the request does not allow and leaves the tracker as it was. The block does the second and the reference model the first, so a host that then sends nothing more leaves the operation waiting. What "a partial write is never dropped" means for the block is not stated either, and no test sends a Drop for a WrInv or RdOwn. |
| Weak writes behind orphaned weak-write trackers | When every weak slot is held by an orphaned tracker whose host never answers, a weak write waits until a link-down or a raise of WEAK_WRITE_CAP (design review R26). The specification promises no timeout for an operation that holds no tracker. |
| Weak-write count in the tag banks | Each tag bank keeps its own copy of which write trackers hold weak writes, beside the count of the write-tracker unit, and no assertion ties the two together. The tag unit testbench does not model WEAK_WRITE_CAP. |
| Scoreboard and link-downs | The scoreboard does not flag OKAY for an operation accepted before a link-down. Only `link_down_twice_1` checks it. |
| Fill reuse | A reused read tracker's request waits until the data bank has read the old fill entry. This relies on every normal install with data reading its fill entry, which an assertion checks. |
| Data-array reads | The head of a data bank's queue is read from the array a cycle ahead, and read again every cycle it waits, which costs read power that has not been measured. |
| `iny_ord` hit count | The per-slot decode and sum was proved equivalent to the old accumulation only in part (eqy and Yosys `equiv_simple` stopped at their time limits after every rewritten bit was shown equal), and otherwise by the test suite. |
| Remaining wide reads and fanout | `slot_next` in `iny_axi_in_rd` is still a 128-to-1 flop read, `iny_wb` reads UQIDs and tracker fields 80-to-1 per retire lane, the replay buffer reads about 120 bits 16-to-1, and the reorder-buffer slot registers drive 16 macro address pins. |
| Timing | `make synth` has not completed on this release (see above), so the setup and hold slack of the full build are not measured. Unmeasured paths include the oldest-first pick over 64 snoop trackers (seven gate levels for the matrix by a generic Yosys count, plus the select) and the unregistered paths between the four write-tracker units (issue and retire ready to the arbiter, take and tracker state), which each unit layout gives only 40% or 70% of the cycle. |
| `make pnr` | Only `iny_ord` is routed (PASS at both corners). The other 12 layout units have not finished a run: `iny_d2h_arb` had four runs (two failures fixed since, one stopped by hand, one ended by the out-of-memory killer), `iny_mshr_bank` stopped in floorplanning, and the rest not started. `make pnr` takes about two hours per unit of 20,000 cells with two cores, so the whole list needs a day on one machine. |
| Netlist checks | `make gls` and `make xreset` are built but have not run on a netlist (see above). The gate-level harness runs without the bound checkers. |
| CI run length | Two attempts. 46 minutes on 8 cores beside a layout job (53 on the previous release), against the half hour aimed at, and at least 110 minutes on 2 cores by its 13,202 CPU-seconds, close to the 120-minute limit; no 2-core run was made. The 33 mutant rows are 9,548 of those CPU-seconds (each a Verilator build of the whole design at `-O0`), and the test command runs its 114 scenarios on the instrumented build. Next cuts: smaller mutant builds (the tag unit testbench for rows in the tag pipeline), and splitting the design's generated C++ so that a one-line mutant recompiles only its module. |
| Plain harness in CI | CI runs the top-level tests only on the coverage-instrumented harness (`TEST_COVERAGE=1`, 900-second limit per test). The plain `-Os` harness that `make test` builds alone is not run in CI. A test killed by the scoreboard runs to its end, so mutant rows killed that way take their whole run. |
| Coverage figures | Verilator counts every `always_comb` block at each evaluation, so the line figure overstates, and the branch figure is the one to watch. The bound checkers are instrumented too, which slows the coverage runs. The cover checker reaches into units by hierarchical name. |
| Formal proofs | Four of the six proofs are bounded (12 to 24 cycles). One writer per line is not proved, because it needs the tag bank, the trackers and the snoop path together. A CQID that is never freed is not checked, only that none is reused early. Link recovery, a snoop that parks on an install, D2H credits and snoops queued behind others are outside the harnesses. |
| `iny_perf_mon` | It reaches the tag banks' replay ports by hierarchical name and assumes four banks. Its means cover the whole run, not the bandwidth window. |
| Synthesis front end | The flow's `--keep-hierarchy` read of this yosys-slang drops real drivers of interface-array modport outputs, so `syn/canonicalize.tcl` reads the design again, flat, through the flow's own canonicalize hook. |
