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
| `dv/` | C++ Verilator harness (`sim/`), reference model and scoreboard (`model/`), test list (`tests/`) |
| `model/` | Murphi models of the protocol and the tag pipeline |
| `syn/` | ASAP7 macro views for elaboration and synthesis |
| `scripts/` | lint and elaboration scripts |

## Build and test

The test command is `make lint test elab`. It needs Verilator 5, slang, Yosys with `read_slang`, GNU make and g++.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and the 256 KiB builds, design and checkers |
| `make test` | the harness scenarios in `dv/tests/list.txt` and the scoreboard self-test; prints `N passed, N failed` |
| `make elab` | Yosys reads both builds with the ASAP7 macro views and fails on any latch, loop, undriven or multiply driven net |
| `make rumur` | the two Murphi models (installs the Debian package `rumur` if missing; outside CI) |

The build is selected by a define: none for the 1 MiB build, `INY_CACHE_256K` for the 256 KiB layout build with full
tracker counts, `INY_FORMAL` for the small proof build.

## Features

Working today: see the known issues below for what is not built yet.

## Measured results

No figure has been measured yet.

## Known issues

| item | reason |
| --- | --- |
| Mixed load, D2H half (target 80% of line rate) | Not reachable: 64 write trackers at the required 200 to 900 ns write latency bound D2H write data to about 0.67 lines per cycle at best and 0.27 at the 550 ns mean (Little's law). The target stands and the bound is listed here. |
| Mixed load, H2D half (target 80% of line rate) | Not reachable either: 40% dirty victims at 0.8 installs per cycle need about 0.28 write-tracker starts per cycle against the same bound of 0.27. |
| `make coverage`, `make formal`, `make mutants`, `make synth`, `make pnr` | Not built yet. Each target fails with a plain message. |
