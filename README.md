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
- `sw/iny_dcoh_regs.h`: register offsets and fields for software.

## Layout

| folder | contents |
| --- | --- |
| `rtl/` | package, unit interfaces (`if/`), RAM wrappers (`mem/`), shared FIFO and arbiter (`lib/`), units (`core/`), bound checkers (`chk/`), file lists (`*.f`) |
| `dv/` | C++ Verilator harness (`sim/`), reference model and scoreboard (`model/`), test list (`tests/`), tag pipeline unit testbench (`unit/tag/`), mutant table and scripts (`mutants/`) |
| `model/` | Murphi models of the protocol and the tag pipeline |
| `syn/` | ASAP7 macro views for elaboration and synthesis |
| `scripts/` | lint, elaboration and test scripts |

## Build and test

The test command is `make lint test elab`. It needs Verilator 5, slang, Yosys with `read_slang`, GNU make and g++.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the 256 KiB builds, design and checkers |
| `make test` | the scoreboard self-test, the tag pipeline unit testbench and the harness scenarios in `dv/tests/list.txt`; prints `N passed, N failed` |
| `make elab` | Yosys reads both builds with the ASAP7 macro views and fails on any latch, loop, undriven or multiply driven net |
| `make mutants` | each row of `dv/mutants/table.tsv` on its own copy of `rtl/`, against the row's test; `.ci/run` runs it after the test command |
| `make rumur` | the two Murphi models (installs the Debian package `rumur` if missing; outside CI) |

A single scenario runs as `obj/iny_sim --scenario evict_snoop_race --seed 11 --host-lat-ns 600 --snoop-rate 0.1
--cycles 200000`, after `make obj/iny_sim`. A test that fails on a known issue is listed with its reason in
`dv/tests/known_failures.txt` and does not fail the run.

The build is selected by a define: none for the 1 MiB build, `INY_CACHE_256K` for the 256 KiB layout build with full
tracker counts, `INY_FORMAL` for the small proof build.

## Features

- Four AXI4 slave ports (512-bit data, 16 IDs, 52-bit address): INCR, WRAP and FIXED bursts of every length, narrow
  and unaligned beats, a 32-line write buffer and a 128-line read reorder buffer per port. Write class from AWUSER:
  ownership, weakly ordered, strong uncached and flush. Exclusive accesses complete with OKAY. R returns in AR order,
  B in order per ID.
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
- Recovery after reset and link-down: state sweep, abort of read trackers, ports open after the sweep with SLVERR
  answers until the link is active.

## Measured results

All figures come from `make test` (the test names are the entries of `dv/tests/list.txt`), on the full build with
random initial state. A MISS is a measured figure and does not fail the run.

| measure | test | result | target |
| --- | --- | --- | --- |
| Streaming reads, four ports, 600 ns, no snoops, H2D data | `stream_rd_bw` | 24.69 GB/s, 90.8% | 92%, MISS |
| Mixed load, H2D data | `mixed_bw` | 9.6% | 80%, MISS |
| Mixed load, D2H data | `mixed_bw` | 12.8% | 80%, MISS |
| Mixed load with 200 ns write answers, H2D / D2H | `mixed_wr_200` | 23.7% / 30.3% | 80%, MISS |
| Snoop latency, no fill pending, maximum | `mixed_bw` | 12 cycles | 16, PASS |
| Snoop latency, 99.9th percentile under the mixed load | `mixed_bw` | 11 cycles | 64, PASS |
| Snoop latency, no fill pending, maximum, partial writes hitting M in every bank | `rmw_snoop_lat_1` | 10 cycles | 16, PASS |
| Snoop latency, no fill pending, maximum, mixed load with 200 ns write answers | `mixed_wr_200` | 17 cycles | 16, MISS |
| Snoop latency, maximum, snoops aimed at pending fills | `snoop_fill_1` | 23 cycles | 16, MISS |
| Hit burst into one port | `hit_burst_1` | 1.000 lines per cycle | one line per cycle |

The harness counts a snoop as having no fill pending once the host has sent both the GO and the data of the line's
read, so `snoop_fill_1` and `go_snoop_r3` also count snoops that legitimately wait for the install.

`make test` also runs the scoreboard self-test (87 cases) and the tag pipeline unit testbench (10 tests). On a clean
clone `.ci/run` takes about 9 minutes on 2 cores and reports 141 passed, 0 failed, with the two known failures below.
`make rumur` (outside CI) runs the protocol model (1,302,399 states, 93 s) and the pipeline model (522,799 states,
71 s) clean.

### Mutants

`make mutants` applies each row of `dv/mutants/table.tsv` to its own copy of `rtl/`, builds it and runs the row's
test. The rows are deliberate test bugs: 30 one-line faults drawn with `dv/mutants/draw.sh`, half of them in control
logic, and four planted ones. Only the harness's own verdict kills a mutant (a scoreboard or assertion error, or the
cycle watchdog). A survivor without a waiver in the table fails the target, and so do a build error, a wall-clock
time-out and a row whose old text is gone. No row is waived.

The mutant builds compile the design at `-O0` and reuse one `-O1` compile of the harness, model and Verilator
runtime. A row took 104 to 216 s to build and up to 74 s to run, and the last full run of 34 rows used 69 CPU
minutes (51 minutes with 2 jobs on a shared machine under a load of about 15), which comes to about 36 minutes on 2
free cores.

That run killed 29 rows, m22 among them with the new `long_incr_write_1`. m04, m17, m24 and m27 survived, and m16
had lost its line when the banks got a read and a write lane per port, so it was removed and m31 drawn in its place.
m27 (a poisoned fill that loses its poison in the merge) was drawn with `rw_many_sets_1`, which sends no poison, and
is killed by `go_i_err_1`. m31 (the pseudo-LRU tree sees only the left half of each subtree) survives
`rw_many_sets_2` and is killed by the new `victim_beside_pending_1`. m04, m17 and m24 still survive, because no test
compares ERR_FIRST with the first error caused, none chains three parked operations on one line or checks that the
replay CAM is one-hot, and none sends poisoned lines to snoops.

## Known issues

| item | reason |
| --- | --- |
| Streaming reads at 90.8% against 92% (`stream_rd_bw`) | After the cache fills, the host's GO-M answers make a quarter of the victims dirty. Their DirtyEvicts hold write trackers for a full host round trip, all 64 are busy for part of the time, and misses then wait. Two rounds of latency cuts on the read-tracker path took the figure from 91.2% to 92.3% on the early window and left 90.8% in steady state. |
| Mixed load, D2H half (target 80%) | Not reachable: 64 write trackers at the required 200 to 900 ns write latency bound D2H write data to about 0.67 lines per cycle at best and 0.27 at the 550 ns mean (Little's law, design review R9). |
| Mixed load, H2D half (target 80%) | Not reachable either: 40% dirty victims at 0.8 installs per cycle need about 0.28 write-tracker starts per cycle against the same bound of 0.27. Measured far lower (9.6%), because each port issues its line operations in order, so a weak write waiting for a write tracker holds the reads behind it. |
| Snoop latency above 16 cycles when a fill has just completed (`snoop_fill_1`, `go_snoop_r3`) | A snoop that parks on a read tracker whose GO arrived waits for the install, which the specification allows. Its replay then competes with other woken operations of the line instead of at snoop priority, which adds 5 to 9 cycles. |
| Snoop latency of 17 cycles in `mixed_wr_200` | One snoop with no fill pending took 17 cycles against 16. It has not been traced; set-hazard waits behind S1 to S3 are the likely cause. |
| `reset_traffic_1`, `reset_traffic_2` fail (listed in `dv/tests/known_failures.txt`) | Reset and link-down in mid-traffic: the host model flags H2D ready and credit returns around the link_up edges, and the scoreboard flags operations accepted around recovery. Whether the block or the harness's timing of link activation is wrong is not settled yet. |
| Tracker timeouts and orphaned trackers | Not built. TIMEOUT_TICK is stored and has no effect, so the late-answer rules (design review R6, S2, S3) are untested. |
| DIRTY_LOST for M lines found by the recovery sweep | Not counted. DirtyEvict data lost by an abort is counted. |
| R in AR order across IDs | R returns in AR order on each port, which AXI allows but which lets a miss delay hits of other IDs. |
| Fill buffer entry reuse | A read tracker retires at its install's S3 and the data bank reads its fill entry a few cycles later. A reused tracker could have new data written first. This needs a new host answer within the data-queue delay, far below the 200 ns minimum round trip, and no test reaches it. |
| Timing and layout | `make synth` and `make pnr` are not built, so no figure exists for 425 MHz. Several paths added late (the install output register removed, the write-tracker offer withdrawn by a snoop in the same cycle) are untimed. |
| `make coverage`, `make formal`, `make mutants` | Not built as make targets. Each fails with a plain message. |
| Mutant survivors | `dv/mutants/table.tsv` holds four planted and 30 drawn one-line faults (deliberate test bugs, applied to copies by `dv/mutants/run.sh`). Of the 28 run, 24 are killed. m04 survives because no test compares ERR_FIRST with the first error caused, m17 because no test chains three parked operations on one line and no assertion checks the replay CAM is one-hot, m22 because no write burst crosses two 1 KiB boundaries, and m24 because no test sends poisoned lines to snoops. m25 to m30 have not been run. |
| Unit files past 600 lines | `iny_tag_bank.sv` and `iny_tag_decide.sv` are past the split guideline. |
