# Isotherm LLC 1.3

Isotherm LLC is an 8 MiB, 16-way inclusive last-level cache for an eight-core SoC. It is
built as four 2 MiB slices behind a core crossbar. Each slice has its own tag pipeline,
snoop filter, MSHRs and AXI4 memory master. A 512-bit AXI4 stash port writes packet data
straight into pinned ways, and an APB block holds the run-time configuration and the error
logs. The RTL is Verilog-2005 and runs on one 575 MHz clock.

```
 core port 0..7 --> isl_xbar <------> isl_slice 0..3 --> AXI4 256-bit master 0..3
 AXI4 512-bit stash --> isl_stash -->-'      ^   ^
 APB --> isl_cfg <----> isl_maint -----------'   |
            '------ committed configuration -----'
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
  merges beats into line writes and answers B in order per ID. A full-line stash over lines
  that cores hold is written in one pass and acknowledged when the last holder has answered,
  so a packet ring that the cores read and keep is stashed at the full port rate.
- Two read-only windows set by base and limit, opened and closed under live traffic: the
  range is recalled from every core behind a barrier between slices, then served with
  untracked RO grants, and writes and stashes to it get an error response.
- Stashing into a named core's L2: a stash whose AWUSER names a core has each of its lines
  offered to that core's L2 with `SNP_STASH` once the line is written. The L2 accepts with
  a transaction ID it has reserved or declines, and an accepted offer becomes a ReadShared
  that the slice issues on the core's behalf, so the core's first touch hits in its own L2.
  Each slice has 8 offer entries, and registers count the offers made, accepted and skipped
  for want of an entry.
- Per-partition memory bandwidth limits: each partition can be given a RATE (beats per
  1,024 cycles per slice) and a BURST. Each slice charges the AR and AW beats of its memory
  port to the partition of the read, fill or writeback behind them, and holds that
  partition's core reads in the crossbar while its budget is spent, so a partition that
  streams misses takes no MSHR, wait-buffer slot or pipeline slot from the others. Stashes,
  pulls, WriteBacks, Evicts and CleanUniques are never held. Monitors count the beats of
  every partition and of none.
- A stream prefetcher for the packet ring: two regions set by base and limit pages, in which
  each core's reads train two streams per core that fetch up to DISTANCE (1 to 32) lines ahead
  of the reader and follow the ring around its wrap. Each slice takes prefetches into a
  four-entry queue at the lowest priority, with at most 8 prefetch MSHRs open, drops a
  prefetch that hits, meets a busy line, a window or a held partition, or lacks an MSHR or a
  victim without holders, and never parks one. A core read that reaches a prefetch fill
  before its first R beat merges into it, and a full-line stash takes an untargeted prefetch
  fill over in one pass, so a reader just behind the packet engine costs the stash nothing.
  Prefetch fills and their victims' writebacks are charged to the stream's partition, and
  four counters report prefetches issued, dropped, memory reads started and late reads.
- A maintenance engine for set-way and address-range CLEAN, RECALL and INVALIDATE, which
  also releases and sweeps read-only window transitions in every slice.
- Error logs for ECC, memory, parity and protocol errors and for dropped scrubs, an
  interrupt, and per-partition occupancy counters.

The known-issues list in `doc/known_issues.rst` gives the missed targets and the gaps in
verification.

## Using it

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full, layout and proof builds |
| `make elab` | synthesis reads each build and refuses latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level simulation tests, with the measurements below (`TESTS="NAME .."` runs only those) |
| `make test-uncovered` | only the tests that `make coverage` does not run, in the simulator (CI runs this in place of `make test`) |
| `make mutants` | planted one-line faults, each run against its catching test or proof (`MUTANTS="ID .."` runs only those) |
| `make model` | the protocol models (outside CI) |
| `make coverage` | runs and judges the unit and top-level tests under Verilator, and measures line and branch coverage of the RTL against 90% |
| `make formal` | bounded block-level checks of properties 1 to 6 at the proof size, with covers that must be reached, and unbounded unit proofs |
| `make formal-ci` | the five block-level jobs, two at a time, which CI runs |
| `make formal-walk` | simulates the formal preload through both window transitions and reports the cycle of each step |
| `make formal-unit` | the unbounded unit proofs alone |
| `make regress` | every random top-level test on 20 seeds (outside CI) |
| `make synth` | full-size synthesis at the slow corner (outside CI) |
| `make pnr` | one slice at the layout size through place and route, both corners (outside CI) |
| `make gls` | the slice testbench on the slice netlist of `make pnr`, and a top-level test on the netlist of `make synth`, from unknown state (outside CI) |

The test command that CI runs is
`make lint elab test-uncovered mutants coverage formal-unit formal-ci`. `.ci/run` installs
what it needs and runs these targets in two lanes side by side: the top-level build of
`make coverage` and then `make coverage` in one, and the other targets in that order in the
other. Each test runs once in CI, in the coverage build if it can and in the simulator
otherwise. The tools behind each step are listed in `tools/README.rst`.

The top level is `isl_llc` (`rtl/isl_llc.f`). The layout build is one slice alone
(`isl_slice`, `rtl/isl_slice.f`, `P_SLICES=1 P_SETS=256`). The proof build is `isl_llc` with
2 cores, 1 slice, 4 sets, 4 ways, 4 MSHRs, 2 offer entries, one prefetch stream per core, a
two-entry prefetch queue and at most 2 prefetch MSHRs. The ports, registers and rules are specified
in `doc/interface.rst`, and the register header for software is `sw/isl_llc_regs.h`.

## Measured results

These figures were measured on the current RTL by `make test` at full size (8 cores, 4
slices, 2,048 sets), or at 256 sets per slice where the row says so, each by the top-level
test named beside it. The row of `top_pf_load_small` comes from the simulator at 256 sets per
slice, the size of the coverage build that runs it in CI. Targets are the requirements'. The bandwidth limit
rows enable a limit where they say so, and only the last six rows enable a prefetch region.
Every other row ran with neither. Several figures differ by one to three cycles from those
of release 1.3.

| measurement | test | result | target |
| --- | --- | --- | --- |
| read hit, first beat, unloaded | `top_perf_hit` | 13 cycles | 14 cycles |
| read hit, first beat, 99th percentile, eight cores at 60% of slice bandwidth (read hits returning 0.6 `RSP_DATA` beats per cycle per slice), L2s that keep every line | `top_perf_load` | 23 cycles | 32 cycles |
| the same with L2s of 64 copies, each sending an Evict for every line it reads, random lines of a 2,400-line table per core | `top_perf_load_evict` | 30 cycles | 32 cycles |
| full-line stash, last W beat to B, no private copies | `top_perf_stash` | 9 cycles | 20 cycles |
| the same with every stash evicting a dirty pinned line, 256 sets per slice | `top_stash_rate` | 11 cycles at most | 20 cycles |
| read issued after that B | `top_perf_stash` | hit, 13 cycles | hit |
| stash throughput, with and without dirty pinned victims, the dirty victims at 256 sets per slice | `top_perf_stash`, `top_stash_rate` | 1 beat per cycle (36.8 GB/s) | 36.8 GB/s |
| stash throughput, packet ring twice the pinned ways, every victim held by a core, 256 sets per slice | `top_stash_ring_large` | 1 beat per cycle (36.8 GB/s), B 15 cycles at most | 36.8 GB/s, B 20 cycles |
| stash throughput, packet ring that fits the pinned ways, every line held by a core, 256 sets per slice | `top_stash_ring_fits` | 1 beat per cycle (36.8 GB/s), B 27 cycles at most | 36.8 GB/s |
| critical beat, R handshake to core port, two slices colliding | `top_crit_collide` | 3 cycles | 3 cycles |
| fill bandwidth of one slice, eight cores each keeping 16 ReadShared misses open to it, 60-cycle memory with the two beats of a burst back to back, streams in staggered sets (in neighbouring sets beside it) | `top_fill_bw` | 0.948 beats per cycle (0.917) | 1 beat per cycle (missed) |
| opening a four-way window on every slice at 60% read load, COMMIT to OPEN in every slice | `top_perf_window` | 9,372 cycles | 10,000 cycles |
| read throughput during that opening against the steady figure | `top_perf_window` | 81% | 70% |
| L2 stash, last W beat to the last beat of the pull at the named core, unloaded | `top_l2s_delivery` | 28 cycles | 40 cycles |
| hinted stash stream, packet ring twice the pinned ways, every line pulled by the next core, L2s answering within 4 cycles with the SNP credit, 256 sets per slice | `top_l2s_ring_large` | 1 beat per cycle (36.8 GB/s), no offer skipped, B 13 cycles at most | 36.8 GB/s, no offer skipped, B 20 cycles |
| hinted stash stream, packet ring that fits the pinned ways, every line pulled by the next core, L2s answering within 4 cycles with the SNP credit, 256 sets per slice | `top_l2s_ring_fits` | 1 beat per cycle (36.8 GB/s), no offer skipped, B 28 cycles at most | 36.8 GB/s, no offer skipped, B 30 cycles |
| bandwidth limit accuracy, four cores of one partition missing on every read, clean victims, 20 to 40-cycle memory, 256 sets per slice, every slice | `top_bw_rate_128_clean`, `top_bw_rate_256_clean`, `top_bw_rate_384_clean`, `top_bw_no_limit_clean` | 128.00, 255.91 to 256.08, 383.95 to 384.08 beats per 1,024 cycles (no limit: 559.8) | within 2% of RATE 128, 256, 384 (no limit above 1.25 times RATE) |
| the same with dirty victims, 256 sets per slice | `top_bw_rate_128_dirty`, `top_bw_rate_256_dirty`, `top_bw_rate_384_dirty`, `top_bw_no_limit_dirty` | 127.79 to 128.20, 255.73 to 256.16, 383.83 to 384.28 beats per 1,024 cycles (no limit: 870.2) | within 2% of RATE (no limit above 1.25 times RATE) |
| isolation, partition A's (each of its two cores reading a table of its own) first beat at the 99th percentile with B limited to RATE 128, against A alone (B unlimited beside it) | `top_bw_isolation` | 90 cycles against 90 (96 with B unlimited) | within 15% |
| partition A's hits at the 99th percentile in the same run (B unlimited beside it) | `top_bw_isolation` | 20 cycles (33 with B unlimited) | 32 cycles |
| the same isolation with the four memory ports sharing 2 beats per cycle behind one queue, A's first beat at the 99th percentile against A alone (B unlimited beside it) | `top_bw_isolation_shared` | 63 cycles against 55 (100 with B unlimited) | within 15% |
| partition A's hits at the 99th percentile in that run (B unlimited beside it) | `top_bw_isolation_shared` | 21 cycles (25 with B unlimited) | 32 cycles |
| one core reading a 4,096-line ring from memory, one line every 16 cycles, DISTANCE 16, half its reads after the wrap: reads after the first eight with the first beat within 14 cycles (no region enabled beside it) | `top_pf_ring`, `top_pf_ring_off` | 98.5% (0%) | 95% |
| the same run, first beat at the 99th percentile (no region enabled beside it) | `top_pf_ring`, `top_pf_ring_off` | 15 cycles (91) | 20 cycles |
| six cores at the loaded-hit rate beside two cores reading rings with the prefetcher: hits at the 99th percentile, and prefetch reads open at a slice's memory port | `top_pf_load` | 24 cycles, at most 8 | 32 cycles, at most 8 |
| the same with the six cores' tables and both rings sized to fit the cache, 256 sets per slice | `top_pf_load_small` | 23 cycles, at most 8 | 32 cycles, at most 8 |
| RATE 256 for a partition whose four cores read rings with the prefetcher, dirty victims, 256 sets per slice, every slice | `top_pf_rate_256_dirty` | 255.79 to 256.28 beats per 1,024 cycles | within 2% of RATE |
| stash throughput, packet ring twice the pinned ways, prefetcher on, each reader just behind the packet engine, 256 sets per slice | `top_pf_ring_stash` | 1 beat per cycle (36.8 GB/s), B 14 cycles at most | 36.8 GB/s, B 20 cycles |

`make pnr` lays out one slice at the layout size (1 slice, 256 sets) at 575 MHz (1739 ps),
times it at the slow (WC) and fast (BC) corners, proves the routed netlist equal to its RTL,
and fails unless every check below is met. Every port has a maximum and a minimum delay. The
slice's reset input is timed like a data input, with recovery and removal at every
asynchronous clear, and port hold is counted from the clock tree as built at each corner. The
figures below are from the current RTL, and every check is met. The inputs with the least
setup slack are memory R (`m_rid`, +90.6 ps, the worst setup path of the layout), then the
fill-lane accept (`xb_rf_acc`, +190.8 ps, into the response room count). The Verification document (`doc/verification.rst`, section Layout)
gives the constraints and the checks.

| check | WC | BC |
| --- | --- | --- |
| setup slack | +90.6 ps | +440.9 ps |
| hold slack | +27.9 ps | +13.3 ps |
| input hold slack | +27.9 ps | +25.4 ps |
| output hold slack | +153.8 ps | +81.8 ps |
| reset recovery slack | +186.5 ps | +478.9 ps |
| reset removal slack | +201.9 ps | +100.6 ps |
| signal nets routed | 417,328 of 417,328 | |
| router DRC violations | 0 | |
| routed netlist equal to its RTL | proved | |

Full-size synthesis (`make synth`) of the whole block at the slow corner gave 1,582,563
cells and 352,203 register bits. Its estimate of the layout meets the clock by 19 ps, on a
path into a slice's bandwidth hold.

`make gls` runs from unknown state in the simulator, with the cell models of the PDK and no
timing. The slice netlist of `make pnr` passes the slice testbench (`tb_isl_slice`, its L2
stash offers and pulls and its prefetches included, all but the case that writes into an RTL
data array), and the full-size netlist of `make synth` passes `top_req_types`. In both, every
valid, ready, credit, target, state and interrupt output is known from the first cycle after
reset. `make regress` passed all 140 runs of the seven random tests on 20 seeds each on the
release 1.3 RTL, before the slices took the maintenance busy bit, and was not run again.

`make coverage` builds the testbenches under Verilator at 256 sets and runs, judges and counts
147 of the 172 unit and top-level tests. `make test-uncovered` runs the other 25, which need
other parameters, in the simulator, together with the 31 self-tests, 56 runs in all. A
self-test runs a top-level test against a behavioural model of the block in place of the RTL,
to check the testbench and its models. The figures below are from the CI run given in the
Verification document.

| measure | result | target |
| --- | --- | --- |
| lines of the RTL | 99.7% (4,121 of 4,132) | 90% |
| branches of the RTL | 99.6% (1,693 of 1,699) | 90% |
| cover points | 161 of 161 | all |

`make mutants` runs 158 deliberate planted faults, three of them drawn from the lines of the
maintenance busy bit. 133 are caught by their tests, 23 are proved to change no behaviour, and
2 are waived with their reasons (measured in the same CI run). `top_fill_bw` misses its
targets at full size and is listed as a known failure for those figures only.
`make formal` proves properties 4, 5 and 6, the exclusive-owner half of 1 and parts of 3
without a bound on the units that own their state, under input contracts that the top-level
tests assert. It also checks properties 1 to 6 on the whole block at the proof size, to a
depth of 16 to 18 cycles, in five jobs. Four of them start inside the window transitions of one
preload script, so that a window reaches CLOSED and OPEN within the search. The job of
properties 1, 2 and 4 starts with one core's pull under way and an offer on its way to the
other, and must reach a declined offer, a snoop meeting a pull and a granted pull. Every cover
of every job is reached. CI runs the unit proofs and all five block-level jobs
(`make formal-ci`). No window job reaches
a pull, so property 3 is checked with pulls in simulation only. In every job the crossbar's bandwidth hold and each slice's prefetch input (under its queue's handshake)
are free inputs, so properties 1 to 6 hold under every pattern of holds and prefetches. Those
jobs must also reach a prefetch fill, a dropped prefetch and a late read, or, in the three
that start inside a window transition, a prefetch dropped from the queue. Property 7 (a
reply to every request within a stated depth) is not met, because the block gives no reply
bound under load, and the known issues give the figures measured at the proof size. The
regulator's level bounds (the lower one under an assumption on the charges that the known
issues give), the crossbar's hold rule and the prefetcher's pointer, count and issue rules
(at reduced address widths) are proved without a bound on the units. Every property also has
a concurrent twin that every top-level test binds. The details are in the Verification document (`doc/verification.rst`).
