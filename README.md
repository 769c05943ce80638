# Lestes-TF

Lestes-TF is a six-layer track finder and fitter for one phi sector of a
barrel silicon tracker, written in SystemVerilog for a track-trigger ASIC. It
takes hits on six AXI4-Stream links, finds triplet seeds with two Tiny
Triplet Finder engines over 512-bin layer bitmaps and 128 roads per seed hit,
projects each seed into the other three layers, fits it with a linearized
fixed-point fit and removes duplicates. Tracks leave on one AXI4-Stream output
framed per event. An APB4 port holds the tables and counters. The target is
one 360 MHz clock on ASAP7 with a new event every 216 cycles.

```
 layer 1..6 AXIS --> lst_ingest x6 --> lst_store x6 (buffer k mod 2 fills, C read copies per bank)
                                         |  bitmaps, bin reads, seed lists
                        lst_evseq -------+  (buffer ownership, start, cut, commit)
                                         v
 engine A / B:  seed list -> lst_align -> lst_coinc -> dispatch to 4 lanes:
                4 x (lst_pse -> [road FIFO] -> lst_expand) -> deal to P ways
                -> P x (lst_expand_par -> [seed FIFO]) -> lst_project (P ways)
                                         |
                round-robin --> lst_fit --> lst_dedup --> lst_egress --> track AXIS
 APB4 --> lst_csr (registers, shadow tables, counters) --> every unit
```

## Features

- Six 64-bit AXI4-Stream hit inputs that never stall, with framing, event
  tag checks, resynchronization, binning and sector windows.
- Double-buffered binned hit stores in ASAP7 SRAM and register-file macros,
  banked by bin parity, with C read copies per bank served round-robin. A
  projection reader takes one hit of each bank a cycle.
- Two seeding engines (A on layers 1 to 3, B on layers 4 to 6) with
  logarithmic-shifter alignment, a programmable OR-AND road map of 64
  entries for both charges, and four halting priority-encoder lanes, each
  with its own triplet forming and R-z filter.
- Items dealt to P projection ways, least loaded first, each with a
  seed-parameter stage and three layer searches that read only the occupied
  bins of their phi window.
- A pipelined linearized fit with 64 coefficient sets in two banks and a
  chi-square cut, duplicate removal over three event buffers in seed and
  item order, and an output buffer of 384 rows.
- Shadow tables that switch per event with an in-band table version, and
  per-event and total counters.
- An event unfinished when event k+2 begins is cut at a deterministic point,
  flagged and counted. Inputs never stall and nothing hangs.

`doc/interface.rst` specifies the ports, words, arithmetic, registers and
timing bounds. Software sees the block through `sw/lst_regs.h`, which
`make test` checks against the register tables of the specification.

## Builds

The `CFG` parameter of `lst_top` selects a configuration struct in
`rtl/pkg/lst_pkg.sv`. Two builds ship, and `IP_VERSION` reads 1.0 in both.

| | Default build (`CFG_DEFAULT`) | Minimal build (`CFG_MINIMAL`) |
|---|---|---|
| Fitter, R-z filter, duplicate removal | all three | none |
| Projection ways per engine (P) | 1 | 6 |
| Store read copies, layers 1 to 6 (C) | 2, 2, 1, 1, 1, 1 | 3 on every layer |
| Encoder lanes per engine | 4 | 4 |
| Bins per layer, aligned window, roads | 512, 128, 128 | 512, 128, 128 |
| Hits per layer, candidates per event | 128, 128 | 128, 128 |
| Road, seed and candidate FIFO depths | 2, 8, 4 | 2, 8, 4 |
| Egress buffer | 384 rows | 384 rows |
| `CONFIG`, `CONFIG_COPIES` | 0x02000147, 0x00111122 | 0x02000640, 0x00333333 |

`CFG_NO_FIT`, `CFG_NO_RZ` and `CFG_NO_DEDUP` each leave out one stage. They
are linted, elaborated and tested with the shipped builds but do not ship.

## Build and test

The test command, which `.ci/run` calls after installing what it needs, is:

```
make -k -j "$(nproc)" lint elab
make -k -j "$(nproc)" RUNJOBS="$(nproc)" formal-first test mutants coverage formal
make -s summary
```

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each of the five builds, with the waivers and their reasons in `rtl/lint.vlt` |
| `make elab` | Yosys with `read_slang` on each build, failing on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | the top-level testbench of each build (`dv/tb`, `dv/tb/<build>`) and the unit testbenches under `dv/unit`, against the reference model in `dv/model` |
| `make coverage` | line and branch coverage from the builds and runs of `make test`, with the cover points of `dv/cover` |
| `make formal` | the SymbiYosys proofs under `dv/formal`, each task a make job with a 30-minute limit |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv` (drawn) and `dv/mutants/placed.tsv` (placed), each built with the flags of `make test` in a copy of the tree and run against its test once `make test` has passed that test unchanged |
| `make summary` | the verdict of each of these targets |

Outside CI:

| Target | What it runs |
|---|---|
| `make pnr-unit-<unit>`, `make pnr` | the OpenROAD flow on ASAP7 for one unit or every unit at `CFG_LAYOUT` (256 bins, 64 roads), to routing and the checks of `syn/pnr_check.tcl` |
| `make synth-unit-<unit>` | synthesis and pre-placement timing of one unit at `CFG_LAYOUT` |
| `make synth`, `make synth-unit-top_minimal` | synthesis of the full-size `lst_top` of the default and the minimal build, with cells, area and worst setup slack per unit |
| `make netlist-test` | the gate-level test of `lst_top` at `CFG_NETLIST` (the minimal build's stages) and `CFG_NETLIST_FULL` (the default build's), on the RTL, on the netlist and from X |
| `make regress` | random events and tables on both shipped benches against the model, `RAND_SEEDS` seeds from `RAND_FIRST`, with `REDUCE=1` cutting a failing seed down |
| `make bench-<name>` | the build of one testbench alone, with the flags of `make test` |

The block is laid out unit by unit at reduced sizes because a whole engine
is well past 40,000 cells. `make pnr` runs lst_align, lst_coinc, lst_pse,
lst_expand, lst_expand_par, one layer search, one projection way,
lst_project at the default P and lst_store at the largest reader count of a
shipped build, from one configuration (`syn/config.mk`) and one SDC
(`syn/lst.sdc`).

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy,
Verible, Python 3 with NumPy, ccache, the OpenROAD flow scripts, and Icarus
Verilog 13 for `make netlist-test`.

## Results

| Requirement | Target | Default build | Minimal build | Measured by |
|---|---|---|---|---|
| 2,000-event sample at the 216-cycle period | no truncation | 0 events cut or truncated in either sample run | 0 events cut or truncated in either sample run | `make test`: `events cut` of `*/sample_2000` and `*/sample_2000_spread` |
| Seeding loop rate, seed hits per cycle, engine A / B | at least 0.95 | 0.995 / 1.000 where the lanes take seed hits; 0.562 / 0.573 where they leave the lanes (perf/loop-rate) | 0.994 / 1.000; 0.541 / 0.594 (perf/loop-rate) | `make test`: `PERF engine` lines of the sample runs |
| Generated tracks inside the map and crossing all six layers that are reported | at least 97% | 99.997% (36,860 of 36,861) | 100% (36,861 of 36,861) | `make test`: `efficiency` line of the sample runs |
| Fake rate | printed | 0.0001 (2 of 36,863 tracks) | 0.0028 (215 of 77,149 tracks) | `make test`: `tracks` line of the sample runs |
| Fitted parameters within one LSB of the double-precision fit | 99.9% of tracks | 100% (36,863 of 36,863) | no fitter | `make test`: `fits within` line of top/sample_2000 and top/sample_2000_spread |
| Straight-line example of the reference documents (KA=27, KB=30, KC=3 and KA=5, KB=8, KC=3 traced to bin 4) | reproduced | passes | | `make test`: top/straight_example |
| Lint and elaboration | clean | clean | clean | `make lint`, `make elab` |
| Line and branch coverage, cover points | 90%, every point hit | 99.9% of lines (2,688 of 2,692), 98.6% of branches (1,070 of 1,085), every cover point hit, over all five builds and the unit tests | same figure | `make coverage` |
| Drawn one-line mutants | 30, at most two waived | 30 live rows: 28 killed, m26 proved equivalent by eqy, m04 waived; all 37 placed rows killed, p21 to p36 being deliberate test bugs of the testbench's and checkers' own checks | one table | `make mutants` |
| Proofs at small sizes | proved, a bounded proof with its depth | every task passes; two are bounded (engine gap at depth 36, real-lane ways at depth 32), see `doc/signoff.rst` | the same proofs | `make formal` |
| Completion bound at the ports, events with the output ready throughout | as specified in `doc/interface.rst` (Completion bound) | no checked event over it (87 events in top/stress_lag_plain, least margin 29 cycles; least margin 5 cycles in top/bound_skip and 25 in top/bound_refused) | no checked event over it (least margin 4 cycles in top_minimal/bound_skip and 25 in top_minimal/bound_refused) | `make test`: the `completion bound` line of each run |
| Unit layouts at `CFG_LAYOUT` | every net routed, 0 router DRC, no negative slack at WC and BC | not met, see the lines below | | `make pnr-unit-<unit>` |
| Gate-level test | one top-level test on the netlist, every control output known after reset from X | passes at `CFG_NETLIST_FULL` (the default build's stages at reduced sizes, 835,082 cells, syn/netlist-full-memory) | passes at `CFG_NETLIST` (this build's stages at reduced sizes, 541,889 cells) | `make netlist-test`, all 11 steps in one run |
| Full-size synthesis at 360 MHz | no failing endpoint | met: 1,609,727 cells, +363.8 ps worst setup slack at WC | met: 2,245,562 cells, +670.4 ps | `make synth`, `make synth-unit-top_minimal` |
| CI wall time on 8 cores | aimed at half an hour, at most an hour | within the hour, over the aim: make took 2,441 s (41 min) in the timed run on a clean clone (ci/time) | one run for both builds | `.ci/run` |

The sample runs are sample_2000 (2,000 events at 48 hits per layer and 20
tracks) and sample_2000_spread (the same events with every link spreading
each event over the whole period, with skew between layers). `make test`
prints each figure above on a line of the named run's log, prefixed with
the run name. `doc/performance.rst` gives the engine cycle classes, the
sample figures and the sizing of the minimal build, and `doc/signoff.rst`
the proofs, mutants, coverage, layouts, syntheses and gate-level steps.

Unit layouts (`make pnr-unit-<unit>`, ASAP7, WC and BC), one line each,
with the figures in `doc/signoff.rst`. The runs of lst_pse, lst_align,
lst_coinc and lst_project_search were made at 360 MHz (2.7778 ns) with the
port delays on the unit's own clock tree. The others were made at 2.78 ns
and not yet at 2.7778 ns, so none of them meets the 360 MHz clock until it
is run again:

- lst_pse, lst_align, lst_coinc: pass at 360 MHz, with their tables or map
  in flops (setup +949.5 ps at WC and hold +34.3 ps at BC at worst, 0 DRC).
- lst_project_search: pass at 360 MHz (setup +603.3 ps at WC, hold
  +28.1 ps at BC, 0 DRC).
- lst_expand_par: pass at 2.78 ns.
- lst_store at 10 readers on 3 copies: not finished. It passed clock tree
  synthesis and global routing (setup +217.1 ps at WC, no hold violation)
  and was stopped in detailed routing.
- lst_expand: not finished, stopped in detailed routing by the
  out-of-memory killer.
- lst_project_way: fail, hold repair at clock tree synthesis, with the port
  delays timed from the ideal edge.
- lst_project: fail in the same way. With the port delays referred to its
  own clock tree, it passes clock tree synthesis (hold +0.4 ps, setup
  +675.5 ps) but has not been routed.

No unit layout has a clock uncertainty, so no hold slack above includes a
margin for jitter. The lst_pse, lst_align, lst_coinc, lst_project_search
and lst_project runs on their own clock tree refer the port delays to one
of the unit's own flops, so their hold slacks include no margin for skew
between units either. The other runs time the port delays from the ideal
clock edge.

## Known issues

`dv/known_issues.txt` holds one line per issue with its reason. A run named
there still runs under `make test` but does not fail the target.

- pnr/units, pnr/store, pnr/macro-corners: the layouts above that have not
  passed, and macro Liberty views with one typical corner.
- pnr/period: the layouts of lst_expand_par, lst_store, lst_expand,
  lst_project_way and lst_project, and the unit syntheses
  (`make synth-unit-<unit>`), were run at 2.78 ns (359.7 MHz) and not yet
  at 2.7778 ns.
- syn/netlist-default, syn/netlist-full-memory: both gate-level tops run at
  reduced sizes, and the steps of the default build's stages need about
  10 GB of free memory.
- formal/complete:engine_gap, formal/ways:lanes: proved to depths 36 and 32
  only. formal/complete:evseq, formal/dedup, formal/shifter: proved at small
  bounds or sizes only.
- mutants/m04: one drawn row waived by reasoning, with the reason in the
  table.
- perf/loop-rate: counted where the seed hits leave the lanes, the loop rate
  is 0.54 to 0.59 against 0.95.
- perf/minimal-margin: the minimal build's least margin to the k+2 header is
  4 cycles against the 16 aimed at.
- spec/tag-recovery: the buffer rule cuts or loses events in stated cases,
  such as an outage of 236 to 254 events (mod 256) on every link or a link
  lagging by two or more events, and in two stated cases an event goes out
  with no flag while one layer's words belong to another event.
- spec/stopped-link: while a link is stopped behind a commit, the shadow
  stays protected and table writes are refused.
- spec/completion-bound: the completion bound was composed by reading the
  RTL and proofs, and runs without cuts check few events against it.
- dv/weak-checks, rtl/hier-asserts: checks that stay weaker than they read.
- rtl/long-files: every RTL file is under the split rule, but the prediction
  formula and the saturation helpers are still written once per unit.
- ci/time: the timed `.ci/run` took 2,441 s of make on 8 cores, within
  the hour but over the half hour aimed at.

No line is a hang. In two stated cases of spec/tag-recovery an event goes
out with no flag while one layer's words belong to another event, which an
8-bit tag cannot tell from good input.

## Documents

- `doc/interface.rst`: ports, words, arithmetic, registers, timing bounds.
- `doc/design_review.rst`: the faults found in the plan, their fixes and the
  tests that cover them.
- `doc/performance.rst`: engine cycle classes, sample figures and sizing.
- `doc/signoff.rst`: proofs, checks, mutants, coverage, layout, synthesis,
  gate-level test and CI costs.
