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
| `dv/` | C++ Verilator harness (`sim/`), reference model and scoreboard (`model/`), test list (`tests/`), tag pipeline unit testbench (`unit/tag/`), mutant table and scripts (`mutants/`) |
| `model/` | Murphi models of the protocol and the tag pipeline |
| `syn/` | ASAP7 macro views, the OpenROAD flow config and SDC, the OpenSTA script and the report summary |
| `scripts/` | lint, elaboration, test, mutant and synthesis scripts |

## Build and test

The test command is `make lint test elab`. It needs Verilator 5, slang, Yosys with `read_slang`, GNU make and g++.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the 256 KiB builds, design and checkers |
| `make test` | the scoreboard self-test, the tag pipeline unit testbench and the harness scenarios in `dv/tests/list.txt`; prints `N passed, N failed` |
| `make elab` | Yosys reads both builds with the ASAP7 macro views and fails on any latch, loop, undriven or multiply driven net |
| `make mutants` | each row of `dv/mutants/table.tsv` on its own copy of `rtl/`, against the row's test; `.ci/run` runs it after the test command |
| `make rumur` | the two Murphi models (installs the Debian package `rumur` if missing; outside CI) |
| `make synth` | the full 1 MiB build through the OpenROAD flow's synthesis step for ASAP7, then OpenSTA at the slow corner at 425 MHz; prints cells, area, macros, worst slack and the 20 worst paths (outside CI, about 45 minutes) |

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
- A 1 MiB, 16-way cache in four hashed banks, each a four-stage pipeline with a set-hazard stall, a split tag array,
  pseudo-LRU victims, hit under miss and a 16-entry replay buffer.
- 256 read trackers with RdAny or RdShared, RdOwn and RdOwnNoData, every GO state, GO-I and GO-Err, H2D Data and
  GO in either order.
- 64 write trackers for DirtyEvict, CleanEvict, CleanEvictNoData, WrInv, ItoMWr, WOWrInv and WOWrInvF, with every
  legal answer order, GO_ERR_WritePull, illegal Drop, Bogus and the cancel of an evict not yet issued.
- 64 snoop trackers answering from the cache and tracker state, with data from the array or a write-tracker buffer.
- Two-lane D2H Req and H2D Rsp, per-channel credits, snoop data ahead of pull data under a starvation bound.
- Ordered-ID fence per port, weak-write cap, CLFlush, the whole-cache flush with CacheFlushed, allocation disabled.
- SECDED per 64 bits with a stored poison mark, poison in and out, an error log with a count per class, a W1C
  interrupt and six performance counters on APB.
- Tracker timeouts from TIMEOUT_TICK for read, write and CLFlush trackers and the CacheFlushed request. A timed-out
  tracker is orphaned: its AXI operation fails at once, its CQID stays reserved, and the late answer is applied as
  usual (a late GO-M installs its line). ORPHAN_COUNT on APB, SLVERR for ordered writes held behind an orphan, and a
  flush that finds an orphan ends with an error.
- ECC error injection over APB (one or two chosen bits of the next data-array write, anywhere or at a chosen set
  and way).
- Recovery after reset and link-down: state sweep with every M line counted in DIRTY_LOST, abort of every tracker,
  ports open after the sweep. Operations accepted before the link is active fail with SLVERR, as the recovery
  timing of the specification states.

## Measured results

All simulation figures come from `make test` (the test names are the entries of `dv/tests/list.txt`), on the full
build with random initial state. A MISS is a measured figure and does not fail the run.

| measure | test | result | target |
| --- | --- | --- | --- |
| Streaming reads, four ports, 600 ns, no snoops, H2D data | `stream_rd_bw` | 24.83 GB/s, 91.3% | 92%, MISS |
| Mixed load, H2D / D2H data | `mixed_bw` | 40.7% / 21.4% | 80%, MISS |
| Mixed load with 200 ns write answers, H2D / D2H | `mixed_wr_200` | 39.2% / 30.8% | 80%, MISS |
| Snoop latency, no fill pending, maximum / 99.9th percentile of all snoops | `mixed_bw` | 11 / 11 cycles | 16 / 64, PASS |
| Same, mixed load with 200 ns write answers | `mixed_wr_200` | 10 / 9 cycles | 16 / 64, PASS |
| Same, partial writes hitting M in every bank | `rmw_snoop_lat_1` | 7 / 7 cycles | 16 / 64, PASS |
| Same, snoops aimed at pending fills | `snoop_fill_1` | 10 / 57 cycles | 16 / 64, PASS |
| Same, a GO and then a snoop of its line with H2D Rsp stalled | `go_snoop_r3_2` | 38 / 66 cycles | 16 / 64, MISS |
| Same, fills of one set snooped at their GO beside snoops of cached lines of the set | `snoop_burst_set_1` | 13 / 42 cycles | 16 / 64, PASS |
| Hit burst into one port | `hit_burst_1` | 1.000 lines per cycle | one line per cycle |
| Hits to one set from four ports | `set_hit_stream_1` | 1.000 lines per cycle | one line per cycle |
| Hit latency on other IDs while a miss is held | `hit_under_miss_id_1` | 15 cycles, as without the miss | |

Before same-set forwarding and snoop priority the snoop figures were 11 / 15 (`mixed_bw`), 12 / 12
(`mixed_wr_200`), 10 / 10 (`rmw_snoop_lat_1`), 15 / 52 (`snoop_fill_1`) and 42 / 58 cycles (`go_snoop_r3_2`), the
bandwidth figures were 91.1% (`stream_rd_bw`), 39.9% / 21.5% (`mixed_bw`) and 40.0% / 30.9% (`mixed_wr_200`), and
hits to one set returned 0.25 lines per cycle. Snoop priority alone, with the set stall kept, gave 51 / 63 cycles in
`go_snoop_r3_2` and 47 / 113 in `snoop_burst_set_1`. Every scenario with snoops also reports the minimum latency (7
cycles, the pipeline figure of the specification), the snoops over the specified bound and those outside its
arrival condition.

Before this release the same tests gave 90.8% for `stream_rd_bw`, 9.6% / 12.8% for `mixed_bw`, 23.7% / 30.3% for
`mixed_wr_200`, 23 cycles for `snoop_fill_1` and up to 85 cycles for `go_snoop_r3_2`, and hits waited for the held
miss. The snoop figures count a line as having a fill pending from its read request until 16 cycles after the last
of its GO and data, the bound within which the block applies an H2D message.

The write trackers bound the mixed load by Little's law: 64 trackers over the mean write answer time give 0.27 lines
per cycle at the 550 ns mean of `mixed_bw` and 0.75 at the 200 ns of `mixed_wr_200`. Every D2H write line and every
dirty victim behind an H2D fill takes one, so `mixed_bw` sits near its bound in both directions (about 0.21 tracker
lines per cycle with the snoop data removed). `mixed_wr_200` is well below its bound and has not been traced.

`stream_rd` prints where a read tracker's time goes (`perf read-tracker lifetime`, from the bound monitor
`iny_perf_mon`). In `stream_rd_bw` the mean is 314 cycles: 14 waiting in S0, 28 from issue to allocation, 2.5 to the
D2H Req, 263 for the host, 3 to the install and 3 to retire. The time to allocation is the misses that wait for a
write tracker to take their dirty victim.

`make synth` (ASAP7, slow corner, 2,353 ps clock, data pins only, ideal clock) on the full 1 MiB build:

| measure | result |
| --- | --- |
| cells | 834,931 (past 40,000, so `make pnr` must run at reduced size or unit by unit) |
| area | 613,823 um2, RAM macros included |
| RAM macros | 369 |
| worst setup slack | -43 ps (total -7.9 ns) |
| worst hold slack | -65 ps, before clock tree synthesis |

The 20 worst paths run from the data-array write-enable register of a data bank, through the address select, to the
address pins of the bank's 48 data-array macros. They are four gates deep and slow only because one unbuffered gate
drives 48 macro pins. The flow's area script, needed because the speed script did not finish in an hour on this
design, does not buffer high-fanout nets before placement.

`make test` also runs the scoreboard self-test (93 cases) and the tag pipeline unit testbench (15 tests). `make rumur`
(outside CI) runs the protocol model (1,302,399 states, 186 s on a loaded machine) and the pipeline model (1,115,305
states, 182 s, and 53,831 states, 10 s for its liveness pass on two lines) clean.

### Mutants

`make mutants` applies each row of `dv/mutants/table.tsv` to its own copy of `rtl/`, builds it and runs the row's
test. The rows are deliberate test bugs: one-line faults drawn with `dv/mutants/draw.sh`, half of them in control
logic, and three planted ones. Only the harness's own verdict kills a mutant (a scoreboard or assertion error, or the
cycle watchdog). A survivor without a waiver in the table fails the target, and so do a build error, a wall-clock
time-out and a row whose old text is gone. No row is waived. `.ci/run` runs `make mutants` after the test command.

The mutant builds compile the design at `-O0` and reuse one `-O1` compile of the harness, model and Verilator
runtime. A row took 104 to 216 s to build and up to 74 s to run on a loaded machine.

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
| Streaming reads at 91.3% against 92% (`stream_rd_bw`) | After the cache fills, the host's GO-M answers make a quarter of the victims dirty. Their DirtyEvicts hold write trackers for a host round trip, and misses wait about 28 cycles on average for a write tracker before allocation (`perf read-tracker lifetime`). Two rounds of latency cuts on the read-tracker path and the per-bank issue queues reached 92.0% at best. A victim buffer or write trackers kept for victims were not built. |
| Mixed load, D2H half (target 80%) | Not reachable: 64 write trackers bound D2H write data to 0.27 lines per cycle at the 550 ns mean write answer and 0.75 at 200 ns (Little's law, design review R9). Measured 21.4% and 30.8%. |
| Mixed load, H2D half (target 80%) | Bounded by the same trackers in `mixed_bw`, because each fill with a dirty victim needs one (measured 40.7%). `mixed_wr_200` reaches 39.2% with its bound far higher, and what limits it has not been traced. |
| Snoop latency in `go_snoop_r3_2`: 38 cycles with no fill pending, 99.9th percentile 66 | The forwarding removed the set stall, but 147 snoops with no fill pending stay over the specified bound although they meet its arrival condition. They have not been traced. One suspect is the single D2H Rsp output, which the bound does not count when several banks answer in one cycle. The 99.9th percentile was 58 cycles with the set stall. |
| Same-set forwarding timing | The op in S2 takes this cycle's S3 write, so the S3 decision feeds the S2 tag compare, victim choice and write-tracker request. `make synth` has not been run on it. |
| Snoop bound check of the harness | The harness counts as ahead of a snoop every snoop of its bank accepted and not answered, parked ones included, so its arrival condition is conservative. It cannot see the data-queue credits the bound assumes, and it only reports the snoops over the bound without failing the test. |
| Pipeline model | `model/iny_tag_pipe.m` proves liveness on two lines only, where nothing is evicted, and has only GO-E, SnpInv, one read and one write tracker, no CLFlush tracker and no maintenance operation. The R15 counterexample it finds is an operation deciding on a stale row in general, not the lost M line itself. |
| Link epoch | Operations accepted before a link-down fail by a one-bit link epoch, so an operation held in its port through two link-downs in a row would be served. |
| Recovery sweep after a link-down | Each M line the sweep clears is reported on its own, so a bank full of M lines takes up to 1024 + 4096 cycles to sweep. The specification states this bound. |
| Write-tracker timeouts in bulk | Timeout answers share the write trackers' two retire lanes, so if 32 trackers of one half time out on one tick, the last answer can come later than 8 x TIMEOUT_TICK + 16 cycles. |
| PROTOCOL errors from the H2D demultiplexer | They log address 0 even when the CQID names a busy tracker. |
| ERR_COUNT1 under an error storm | Uncorrectable ECC events wait in a 4-bit counter per bank, so a sustained double-bit storm in several banks can undercount. |
| Fill reuse | A reused read tracker's request waits until the data bank has read the old fill entry. This relies on every normal install with data reading its fill entry, which an assertion checks. |
| Timing | `make synth` gives -43 ps worst setup slack, on the data-array address nets that fan out to 48 macros without buffers. They were not restructured in the RTL, and the one synthesis run took 45 minutes. Hold is -65 ps with an ideal clock. |
| `make pnr` | Not built. The full build is 834,931 cells, past what routes in one run, so layout must run unit by unit or at reduced size. |
| CI run length | The last `.ci/run` on a clean clone took about 65 minutes on an 8-core machine shared with other builds: 24 minutes for lint, test and elab, then 43 minutes for `make mutants` with 2 jobs. This is over the hour aimed at, and the mutant builds are most of it. |
| `make coverage`, `make formal` | Not built as make targets. Each fails with a plain message. |
| `iny_perf_mon` | It reaches the tag banks' replay ports by hierarchical name and assumes four banks. Its means cover the whole run, not the bandwidth window. |
| Synthesis front end | The flow's `--keep-hierarchy` read of this yosys-slang drops real drivers of interface-array modport outputs, so `syn/canonicalize.tcl` reads the design again, flat, through the flow's own canonicalize hook. |
