# Isotherm LLC

Isotherm LLC is an 8 MiB, 16-way inclusive last-level cache for an eight-core SoC. It is
built as four 2 MiB slices behind a core crossbar. Each slice has its own tag pipeline,
snoop filter, MSHRs and AXI4 memory master. A 512-bit AXI4 stash port writes packet data
straight into pinned ways, and an APB block holds the run-time configuration and the error
logs. The RTL is Verilog-2005 and runs on one 575 MHz clock.

```
 core port 0..7 --> isl_xbar <------> isl_slice 0..3 --> AXI4 256-bit master 0..3
 AXI4 512-bit stash --> isl_stash -->-'       ^
 APB --> isl_cfg ---- committed configuration-'
```

## Features

- Eight coherent core ports (request, read data, snoop, snoop response, write data) with
  credits, to a private MESI L2 each, and a snoop filter with a presence vector and an
  exclusive owner per line.
- Four slices chosen by an XOR hash of the line address, each with 2,048 sets of 16 ways,
  32 MSHRs with secondary merge, 16 writeback entries and a 40-entry write-address table.
- A six-stage tag pipeline (one lookup per cycle) with parity on tag, state and
  replacement arrays, a set-conflict hazard check and a 16-entry wait buffer.
- Data arrays in four banks with SECDED per 64 bits, inline correction, poison and scrub.
- Critical-word-first fills with WRAP bursts and early restart of the requester.
- Eight allocation partitions with 16-bit way masks, pinned stash ways replaced oldest
  first, 2-bit SRRIP elsewhere, and generation-numbered configuration commits.
- An AXI4 stash slave (INCR, WRAP and FIXED bursts, narrow sizes, sparse strobes) that
  merges beats into line writes and answers B in order per ID.

Read-only windows and the maintenance engine are specified but not built yet. The
known-issues list in `doc/known_issues.rst` says what else is missing.

## Using it

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full, layout and proof builds |
| `make elab` | synthesis reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level simulation tests, with the measurements below |
| `make mutants` | planted one-line faults, each run against its catching test |
| `make model` | the protocol models (outside CI) |
| `make formal` | bounded proofs of the seven properties at the proof size (outside CI) |
| `make synth` | full-size synthesis at the slow corner (outside CI) |
| `make pnr` | one slice at the layout size through place and route, both corners (outside CI) |

The test command that CI runs is `make lint elab test mutants`. `.ci/run` installs what it
needs and calls it. The tools behind each step are listed in `tools/README.rst`.

The top level is `isl_llc` (`rtl/isl_llc.f`). The layout build is one slice alone
(`isl_slice`, `rtl/isl_slice.f`, `P_SLICES=1 P_SETS=256`). The proof build is `isl_llc` with
2 cores, 1 slice, 4 sets, 4 ways and 4 MSHRs. The ports, registers and rules are specified
in `doc/interface.rst`, and the register header for software is `sw/isl_llc_regs.h`.

## Measured results

These figures were measured by `make test` at full size (8 cores, 4 slices, 2,048 sets),
each by the top-level test named beside it. Targets are the requirements'.

| measurement | test | result | target |
| --- | --- | --- | --- |
| read hit, first beat, unloaded | `top_perf_hit` | 13 cycles | 14 cycles |
| read hit, first beat, 99th percentile, eight cores at 60% of slice bandwidth | `top_perf_load` | 21 cycles | 32 cycles |
| full-line stash, last W beat to B, no private copies | `top_perf_stash` | 10 cycles | 20 cycles |
| the same with every stash evicting a dirty pinned line | `top_stash_rate` | 11 cycles | 20 cycles |
| read issued after that B | `top_perf_stash` | hit, 13 cycles | hit |
| stash throughput, with and without dirty pinned victims | `top_perf_stash`, `top_stash_rate` | 1 beat per cycle (36.8 GB/s) | 36.8 GB/s |
| critical beat, R handshake to core port, two slices colliding | `top_crit_collide` | 3 cycles | 3 cycles |
| fill bandwidth of one slice, 60-cycle memory | `top_fill_bw` | 0.88 beats per cycle | 1 beat per cycle (missed) |

Full-size synthesis (`make synth`) of the whole block at the slow corner gives 1.25 million
cells and 277,902 register bits. Timing is not closed yet: the figures of the synthesis and of
the layout of one slice (`make pnr`) are in `doc/known_issues.rst`.
