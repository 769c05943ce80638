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

The specification of the ports, words, arithmetic and registers is
`doc/interface.rst`. The design review, `doc/design_review.rst`, gives each
fault found in the plan with its fix, the tests that cover it, their status
and the known issues that bear on it. Among them, the loop-rate fix (R12)
holds only in part, because the rate is still counted in front of the seed
hits that a lane buffers (perf/loop-rate). `doc/performance.rst` breaks the
slowest events of the spread samples into engine cycle classes. Software sees the block through
`sw/lst_regs.h`, which is written by hand and checked by `make test` against
the register tables of the specification.

## Release

### Shipped builds

Two builds ship. The `CFG` parameter of `lst_top` selects one of the
configuration structs in `rtl/pkg/lst_pkg.sv`, and `IP_VERSION` reads 1.0 in
both.

| | Default build (`CFG_DEFAULT`) | Minimal build (`CFG_MINIMAL`) |
|---|---|---|
| Fitter, R-z filter, duplicate removal | all three | none |
| Projection ways per engine (P) | 1 | 6 |
| Store read copies, layers 1 to 6 (C) | 2, 2, 1, 1, 1, 1 | 3 on every layer |
| Encoder lanes per engine (N) | 4 | 4 |
| Bins per layer, aligned window | 512, 128 bins | 512, 128 bins |
| Roads per engine | 128 (64 map entries, both charges) | 128 |
| Hits per layer and event, candidates per event | 128, 128 | 128, 128 |
| Eta bins, coefficient width | 4, 18 bits | 4, 18 bits |
| Road, seed and candidate FIFO depths | 2, 8, 4 | 2, 8, 4 |
| Egress buffer | 384 track rows | 384 track rows |
| `CONFIG`, `CONFIG_COPIES` | 0x02000147, 0x00111122 | 0x02000640, 0x00333333 |

Three further builds each leave out one stage: `CFG_NO_FIT`, `CFG_NO_RZ`
(with P = 6 and three copies on every layer) and `CFG_NO_DEDUP`. They are
linted, elaborated and tested with the shipped ones but do not ship.

### Build and test

The test command, which `.ci/run` calls, is:

```
make -k -j "$(nproc)" lint elab
make -k -j "$(nproc)" MUTANT_JOBS=4 mutants formal-first test coverage formal
make -s summary
```

make starts the jobs of the second line in the order of its goals, so the
longest start first: the mutant runner, the real-lane way proofs
(`formal-first`, which `make formal` then counts with the others), the
top-level test builds and runs, and then the unit tests and the other proofs
in the free slots. Every Verilator build compiles through ccache, with the
cache in `build/ccache`. The tests start in the order top_minimal, top,
engine, store, project_way and then the rest, and a testbench's cases are
generated while its model compiles. The model's generated C++ is compiled
at `-Og` rather than Verilator's `-Os`, one file per `.cpp`, and `CXX_OPT`
sets the level. The engine bench's mutant baseline then took 682 CPU seconds
to build instead of 1,221, as `make mutants` prints it on the `base` line.
The top-level coverage build took 165 CPU seconds instead of 674, and
top/sample_2000 ran in 88 CPU seconds instead of 81 with the same log and
coverage data. No make target prints these last two figures, and the
repository does not record how they were timed.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on each of the five builds, with the waivers and their reasons in `rtl/lint.vlt` |
| `make elab` | Yosys with `read_slang` on the whole design of each build, failing on a latch, a combinational loop, or an undriven or multiply driven net (about 80 s and 1.4 GB a build, which the target does not print) |
| `make test` | the top-level testbench of each build (`dv/tb`, `dv/tb/<build>`) and the unit testbenches under `dv/unit`, against the reference model in `dv/model` |
| `make coverage` | line and branch coverage from the builds and runs of `make test`, with the cover points of `dv/cover` |
| `make formal` | the SymbiYosys proofs under `dv/formal`, each task a make job of its own with a 30-minute limit |
| `make mutants` | the one-line faults of `dv/mutants/table.tsv` (drawn) and `dv/mutants/placed.tsv` (placed by hand), each against its test on a copy of `rtl/` and `dv/` |
| `make summary` | the verdict of each of these targets |

Outside CI:

| Target | What it runs |
|---|---|
| `make pnr`, `make pnr-unit-<unit>` | the OpenROAD flow on ASAP7, unit by unit at `CFG_LAYOUT` (256 bins, 64 roads), to routing and the sign-off checks of `syn/pnr_check.tcl` |
| `make synth-unit-<unit>` | synthesis and pre-placement timing of one unit at `CFG_LAYOUT` |
| `make synth`, `make synth-unit-top_minimal` | synthesis of the full-size `lst_top` in the default and the minimal build, with cells, area and worst setup slack per unit |
| `make netlist-test` | the gate-level test of `lst_top` at `CFG_NETLIST` |
| `make regress` | random events and tables on the default and the minimal bench against the model, `RAND_SEEDS` seeds from `RAND_FIRST`, and with `REDUCE=1` a failing seed cut down to its smallest event |
| `make bench-<name>` | the build of one testbench alone into `BENCH_OUT/<name>` (`build/bench` by default), with the command and flags of `make test`, as `make regress` builds its benches |
| `make floorplan-unit-<unit>` | the OpenROAD flow of one unit up to its floorplan |
| `make lint-layout` | lint of the layout tops with the files the flow reads for them |

`make pnr` runs lst_align, lst_coinc, lst_pse, lst_expand, lst_expand_par,
one layer search (lst_project_search), one projection way
(lst_project_way), lst_project at the default P and lst_store at the
largest reader count of a shipped build. It goes unit by unit at reduced
sizes because a whole engine is well past 40,000 cells. Each
layout top (`syn/lst_*_layout.sv`) holds the unit's wide, slowly changing
inputs (engine table, map, coefficients, bitmaps) in flops written 32 bits or
one entry at a time, as the engine's table register and the store's bitmap
flops hold them in the design, so the unit is placed with its real fan-in.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy,
Verible, Python 3 with NumPy, ccache, the OpenROAD flow scripts for `syn/`,
and Icarus Verilog 13 for `make netlist-test`.

### Results against the requirements

The coverage, proof and mutant figures below come from the last complete
timed `.ci/run`, made on a clean clone of commit 0fc5ac5 with `CI=true` and
an empty HOME. Every target passed there: lint, elab, test (235 runs passed,
none failed or listed as known), coverage, formal (36 tasks) and mutants.
make took 2,787 s on 8 cores. The minimal build's full-size synthesis, whose
Yosys run peaked at 6.8 GB, shared the machine for its first 33 minutes.

Since then the RTL changed in lst_csr (a COMMIT write is refused while
FIT_CMD is busy), lst_deal (ways open on the deal's own backlog count),
lst_store (split into three units) and in assertions, and the top-level
checks, the model and the performance probe were extended. On that tree
`make test` (without coverage, `-j4`) ran 235 runs: 224 passed and 11
failed, two of them listed (commit_protect on both builds) and nine on the
new checks themselves. The checks and one case were corrected, and the nine runs
and the new commit_busy case were run again: every run passed except
commit_protect and commit_busy on both builds, which are listed
(spec/fit-busy). A `.ci/run` on a clean clone of that tree reached the
mutant rows, the real-lane proofs and most tests with no failure except the
minimal build's two 2,000-event samples, which ran past the runner's 600 s
wall-clock limit with coverage on 8 busy cores; that limit is now 1,200 s
(`TIMEOUT`), and the run was stopped and started again. Its result is not
given here.

The sample runs are sample_2000 (2,000 events at 48 hits per layer and 20
tracks, each link delivering an event within about 130 cycles of its header)
and sample_2000_spread (the same events, with every link spreading each event
over the whole 216-cycle period and skew between layers). The window of an
event runs from its fill to the first header of event k+2 on any layer.
`make test` runs both on each shipped build and prints, for each of the four
runs, the model's `events cut`, `tracks`, `efficiency` and `fits within`
lines and the probe's `PERF` lines, prefixed with the run name. A figure
given once for a build below was the same in both of its runs. The four runs
were repeated later on the same RTL with the build and run commands of
`make test`, and their figures in the table below and in Sample runs came
out the same.

| Requirement | Target | Default build | Minimal build | Measured by |
|---|---|---|---|---|
| 2,000-event sample at the 216-cycle period | no truncation | 0 events cut or truncated in either run | 0 events cut or truncated in either run | `make test`: top/sample_2000, top/sample_2000_spread, top_minimal/sample_2000, top_minimal/sample_2000_spread |
| Seeding loop rate, seed hits per cycle, engine A / B | at least 0.95 | 0.995 / 1.000, counted where the lanes take seed hits and so in front of their buffering (perf/loop-rate) | 0.994 / 1.000, the same caveat | `make test`: the `PERF engine A` and `PERF engine B` loop rate lines of the same runs |
| Generated tracks inside the map and crossing all six layers that are reported | at least 97% | 99.997% (36,860 of 36,861) | 100% (36,861 of 36,861) | `make test`: the `efficiency` line of the same runs |
| Fake rate | printed | 0.0001 (2 of 36,863 tracks) | 0.0028 (215 of 77,149 tracks) | `make test`: the `tracks` line of the same runs |
| Fitted parameters within one LSB of the model's double-precision fit | 99.9% of tracks | 100% (36,863 of 36,863) | no fitter in this build | `make test`: the `fits within` line of top/sample_2000 and top/sample_2000_spread |
| Lint and elaboration | clean | clean | clean | `make lint`, `make elab` |
| Line and branch coverage, cover points | 90%, every point hit | 99.4% of lines (2,612 of 2,629) and 98.0% of branches (1,054 of 1,075) over the runs of all five builds and the unit tests, every cover point hit | included in the same figure | `make coverage` |
| Drawn one-line mutants | 30, at most two waived | 30 live rows, 28 killed, m26 proved equivalent by eqy, m04 waived | one table for the design | `make mutants` |
| Proofs at small sizes | proved, a bounded proof with its depth | see the proof table below | the same proofs (`CFG_FORMAL`) | `make formal` |
| Layout at reduced sizes | every net routed, no router DRC violation, no negative setup or hold slack at WC and BC | not met: 5 of 9 units pass, lst_store misses hold at BC by 5.8 ps, lst_project_way and lst_project stopped in hold repair at clock tree synthesis, lst_expand has not finished (see Layout) | the store at this build's 10 readers on 3 copies has not been laid out | `make pnr-unit-<unit>` |
| Gate-level test | one top-level test on the netlist, and every control output known after reset from X | not run on this build's stages (syn/netlist-default) | passed at `CFG_NETLIST` (this build's stages at reduced sizes, one way and one read copy) on the landed RTL | `make netlist-test` |
| Full-size synthesis and timing at 2.78 ns | no failing endpoint | 1,603,466 cells, worst setup slack +381.8 ps at WC, no failing endpoint, on the RTL before the evseq and seed-table fixes (see Synthesis) | 2,250,453 cells, +727.4 ps, no failing endpoint, the same RTL | `make synth`, `make synth-unit-top_minimal` |
| `.ci/run` wall time on 8 cores | aimed at half an hour | not met: make took 2,787 s (46 min) | one run for both builds | `.ci/run` |

The proofs that the requirements name run at the `CFG_FORMAL` sizes (16
bins, 8 roads, 8 hits, 8 candidates, two lanes):

| Property | Task | Result |
|---|---|---|
| lst_pse reports each set road exactly once, in ascending order, across halts and stalls | pse/pse | proved, unbounded (abc pdr), 41 s |
| A 16-bin, 8-hit store returns every hit of a bin exactly once (3 readers on 2 copies, one a projection reader with two-hit responses), and a reader that keeps asking gets a lookup port and each bank within R - 1 cycles for R readers on its copy (read_turn with a checker bound into lst_rr_arb, at depth 2) | store/store:read_shape, read_turn, read_r0 to read_r2b1 (11 tasks) | proved, unbounded (k-induction, smtbmc bitwuzla), 31 to 513 s a task on a loaded machine |
| The fill buffer and the processing buffer are never the same, with free inputs on six links | evseq/evseq | proved, unbounded (abc pdr), 53 s |
| A running engine that is cut sends its end marker within 7 cycles | complete/complete:engine_a_cut, engine_b_cut and both with _two_ways | proved, unbounded (abc pdr), 177 to 247 s |
| An uncut running engine never goes more than 8 cycles without a move | complete/complete:engine_a_gap, engine_b_gap and both with _two_ways | bounded, depth 36 (abc bmc3), 329 to 383 s |
| A filled or cut head of the queue starts within H = max(B_E, E) cycles, and a filled event within Q(H + 1) - 1 | complete/complete:evseq_head, evseq_wait | proved, unbounded (abc pdr), at B_E = 6, E = 3 and at B_E = 3, E = 2, 13 and 161 s |
| The shifter equals a behavioral shift | shifter/shifter | proved, unbounded (abc pdr), 3 s, at 16 bins only |

From the progress bound, an uncut event ends within
(G + 1)(3 + 2S + 8R + 2Y + 33I + X + P) cycles of its start, with G = 8, S
seed hits, R roads, Y replay steps, I items into projection and X and P the
hits returned to the lanes and to projection. The emission bound E of the
top-level checker is the dedup trailer time at the candidate cap plus the
fitter's latency, 16 + 4 + 2 x 128 + 5 = 281 cycles (134 in the minimal
build), and a run that exceeds it fails. The same bounds run as concurrent
assertions in every top-level run (`dv/formal/complete/lst_complete_bind.sv`,
`dv/formal/dedup/lst_dedup_emit_check.sv`).

### Sample runs

These figures have no target in the requirements. They show how much of the
window each build uses. Each is printed by `make test` on a `PERF` line of
the run named in its column, from the timed `.ci/run`.

| Figure | top/sample_2000 | top/sample_2000_spread | top_minimal/sample_2000 | top_minimal/sample_2000_spread |
|---|---|---|---|---|
| Start to release, mean / max, engine A | 114.9 / 142 cycles | 114.9 / 142 cycles | 122.7 / 210 cycles | 122.7 / 210 cycles |
| Start to release, mean / max, engine B | 115.4 / 154 cycles | 115.4 / 154 cycles | 115.5 / 192 cycles | 115.5 / 192 cycles |
| Narrowest window, least margin to the k+2 header, A / B | 300, 160 / 146 cycles | 209, 70 / 57 cycles | 300, 91 / 108 cycles | 209, 3 / 17 cycles |
| Slowest event of A: loop, lanes after the loop, projection and drain | 63, 52, 27 cycles | 63, 52, 27 cycles | 64, 63, 83 cycles | 64, 63, 83 cycles |
| Slowest event of B: loop, lanes after the loop, projection and drain | 55, 72, 27 cycles | 55, 72, 27 cycles | 55, 49, 88 cycles | 55, 49, 88 cycles |
| Fill to start, mean / max | 2.0 / 2 cycles | 2.0 / 2 cycles | 2.0 / 2 cycles | 2.0 / 2 cycles |
| Reads per projected triplet, engine A (layers 4, 5, 6) | 1.525, 1.519, 1.488 | same | 1.074, 0.948, 0.865 | same |
| Reads per projected triplet, engine B (layers 1, 2, 3) | 1.738, 1.714, 1.636 | same | 1.239, 1.260, 1.432 | same |
| Candidates per event after the minimum-hit check, mean / max (128 places) | 37.6 / 49 | 37.6 / 49 | 38.6 / 56 | 38.6 / 56 |
| Egress buffer peak fill (384 rows) | 14 rows | 14 rows | 39 rows | 39 rows |

The model computes the same reads per projected triplet from the
specification's read set, and the runs print both (`PERF model engine` and
`PERF engine` lines). The margin is counted at the ports, from the release
to the first header of event k+2 on any link.
The sizing aims at 16 cycles of margin on every event. The run
top_minimal/sample_2000_spread falls short of that on engine A (3 cycles,
event tag 123), and event tag
20 of engine A is released 1 cycle after the k+2 header at the ports. It is
not cut because ingest takes a header a few cycles after the port. In the
sizing runs a release up to 2 cycles after the port header was never cut and
one 6 cycles after it always was.

In top/sample_2000 and top/sample_2000_spread, which print the same
figures, the busy fraction of each store bank copy over the processing
cycles (even / odd bins, the `PERF store layer` lines) is:

| Layer | Copy 0 | Copy 1 |
|---|---|---|
| 1 | 0.266 / 0.269 | 0.331 / 0.335 |
| 2 | 0.240 / 0.239 | 0.311 / 0.311 |
| 3 | 0.140 / 0.140 | |
| 4 | 0.373 / 0.366 | |
| 5 | 0.323 / 0.327 | |
| 6 | 0.110 / 0.110 | |

In top_minimal/sample_2000_spread the busiest copy is copy 0 of layer 4, at
0.335 / 0.330 over the processing cycles and 0.416 / 0.410 over the cycles
of engine A's projection.

The builds that do not ship pass their runs. The build without the R-z
filter has the minimal build's ways and copies. Its spread sample, run once
outside the make targets, cut no event, took at most 210 / 192 cycles from
start to release (A / B) with a least margin of 3 / 17 cycles and the same
release of tag 20 one cycle after the header, reported 36,859 of 36,861
tracks with every fit within one LSB, and filled at most 14 egress rows.
top_no_rz/item_limit checks a seed hit of exactly 1,023 items and one of
1,129 against the model.

### Layout

`make pnr-unit-<unit>` at `CFG_LAYOUT`, ASAP7, 2.78 ns, corners WC and BC.
`make pnr` as a whole has not been run.

| Unit | Cells | Setup slack WC / BC | Hold slack WC / BC | Router DRC | Peak memory | Result |
|---|---|---|---|---|---|---|
| lst_pse | 1,704 | +981.7 / +1213.2 ps | +3.6 / +15.4 ps | 0 | | pass, tables on pins |
| lst_align | 7,724 | +962.5 / +1275.6 ps | +17.9 / +20.2 ps | 0 | | pass, tables on pins |
| lst_coinc | 23,085 | +1117.7 / +1266.8 ps | +67.0 / +28.1 ps | 0 | 8.5 GB | pass |
| lst_expand_par | 28,256 | +877.1 / +1150.3 ps | +72.7 / +28.1 ps | 0 | 8.2 GB | pass |
| lst_store, 8 readers on 2 copies | 36,662 | +344.6 / +855.0 ps | +81.7 / **-5.8** ps | 0 | 14.5 GB | fail, hold at BC, store before the two-hit reads |
| lst_expand | | | | | | not finished, stopped twice in detailed routing |
| lst_project_search, one layer search | 7,674 | +669.4 / +1430.3 ps | +5.0 / +13.9 ps | 0 | 3.0 GB | pass, 1,270 s |
| lst_project_way, three searches as macros | 37,056 / 47,910 | | **-216.8** ps after hold repair (CTS) on the current layout top, -140.4 ps before the seed queue | | 1.1 GB | fail, stopped twice in hold repair at clock tree synthesis |
| lst_project, P = 1, three searches as macros | 50,750 | | **-519.5** ps before hold repair (CTS), **-239.2** ps when the repair stopped | | 1.3 GB | fail, stopped once in hold repair at clock tree synthesis |

The pse and align runs were made with their tables on pins, before the
layout tops held them in flops. Their RTL has not changed since. The coinc
run holds its map in flops. Its first detailed routing ran out of memory
beside other builds. Detailed routing was then started again from the saved
global route and reached 0 violations in four passes. The expand_par run
holds the seed coefficients in flops and took 83 minutes beside other
builds.

The store run was made at the reader count of the minimal build of the time
(four lanes and four ways, two copies), before projection readers took two
hits a response. It routed clean in 127 minutes, with 8,121 violations after
the first pass of detailed routing and 0 after the last, but missed hold at
BC by 5.8 ps. The five failing paths run from the write address and data
flops into the register-file macros of the read copies, whose clock pins sit
about 70 ps later in the clock tree and whose one Liberty view gives a 50 ps
hold time at both corners. The flow repaired hold to 0 ps before routing and
the route then added the rest. `syn/config.mk` now has the store's hold
repair aim 20 ps past zero (`HOLD_SLACK_MARGIN`), and no store layout has
been run with it, nor at the shipped minimal build's 10 readers on 3
copies.

`make pnr-unit-expand` was started twice on the current lst_expand, beside
the builds of other work. Both runs reached detailed routing (10% of the
first pass with 0 violations) and were stopped there by the kernel's
out-of-memory killer, at router peaks of 5.1 and 9.3 GB. The detailed router
builds a routing graph per thread, and those runs used four. Every layout
now routes on `PNR_ROUTE_CORES` threads (2), whatever `SYN_CORES` the other
stages take.

The projection way with its three layer searches is 58,647 cells flat,
above the 55,000 past which the searches are placed on their own. So
`make pnr-unit-project_search` lays out one search
(`syn/lst_project_search_layout.sv`, the way's parameters at `CFG_LAYOUT`,
power grid and routing up to M5) and writes its abstract (LEF, a Liberty
view per corner and GDS). `make pnr-unit-project_way` and
`make pnr-unit-project` depend on it and place three searches per way as
macros. The flow cannot black-box the search, because yosys-slang refuses a
black box with a type parameter, so `syn/search_macro.tcl` retypes each
elaborated search to the macro's Liberty cell and fails on any port width
that differs. `syn/pdn_search.tcl` ties the macro's M5 power pins to the M6
stripes. `LST_ABSTRACT_SOURCE=2_floorplan` or `3_place` gives early views
for a quick check, and `make floorplan-unit-<unit>` stops after the
floorplan. On views from the search's placement, the way and lst_project
floorplans (219.5 and 221.6 um square) placed their seven macros and built
the power grid, each step below 0.5 GB.

`make pnr-unit-project_way` then laid out the search and passed (the row
above, 1,270 s), and stopped twice in the way's clock tree synthesis. The
resizer's hold repair reached its buffer limit and the flow failed there, so
neither way run was placed past CTS or routed:

- First run (37,056 cells): 8,568 hold buffers, worst hold -140.4 ps on the
  write data of the way's candidate register files, which the layout top
  drove straight from its input ports. The register file asks 50 ps of hold
  and its clock pin sits late in the propagated tree, while the input's
  minimum delay is timed from the ideal edge. The layout tops of the way
  and of lst_project now put the engine's seed queue (`lst_fifo`, depth
  `seed_fifo_depth`) in front of the unit, as the engine has it.
- Second run (47,910 cells with the queue): 10,763 hold buffers, worst hold
  -216.8 ps, now on the read responses (`rd_rsp`) that enter a search macro
  straight from the input ports. The search's Liberty view asks 5 to 15 ps
  of hold there, so almost all of the miss is the clock latency of the
  macro's pin against an input timed from the ideal edge. In the engine
  these responses leave the store readers' flops.

Both misses are listed, the current layout top's last. The layout tops of
the way and of lst_project now also put a two-entry queue (`lst_fifo`) on
each read response port, so that the responses enter the searches from
flops, as they leave the store readers' flops in the engine. The way has
not been laid out since.

`make pnr-unit-project` (50,750 cells after synthesis, with the seed and
response queues) then stopped once at the same place, 2,155 s into the run
with a 1.3 GB peak. Before hold repair 5,125 endpoints missed hold, worst
-519.5 ps at WC and -387.5 ps at BC. The repair added 11,373 buffers, reached
the resizer's buffer limit at -239.2 ps and failed. Every failing endpoint is
a flop or macro pin fed from an input port: the flops that stand in for the
engine tables and bitmaps, the response and seed queues, and the
asynchronous reset pins. The clock tree of the unit's 5,805 flop sinks is
five to six buffers deep, and a report of the CTS result (outside the make
targets) gives a network latency of 279 to 624 ps at WC, while an input's
minimum delay (40 ps) is timed from the ideal clock edge. A flop in front of
the unit does not help, because it sits at the same latency. A CTS run
outside the make targets with `CTS_BUF_DISTANCE=150` cut the tree to two or
three buffers but left the latency at 312 to 629 ps, so the miss is the
distance from the clock pin across a 220 um outline, not the tree depth.
In the chip the neighbours' flops are on the same tree; a unit layout that
passes needs a clock entry and floorplan that keep the input-facing flops
near the root, or the port delays would have to be referred to the
propagated clock, which the layout targets do not allow. The store at 10
readers on 3 copies has not been run.

### Synthesis

Full-size synthesis of `lst_top` (ASAP7, WC corner at 2.78 ns, before
placement, data pins only, reset arcs cut). Each unit keeps one level of
hierarchy so that the report can name it.

Both runs were made on the RTL before later changes, and neither build
has been synthesized at full size since:

- Commit 616fcd0 makes lst_evseq keep a buffer's owning tag after its event
  has left, with a separate in-use bit per buffer.
- Commit fd20d3d makes lst_seed_table (inside lst_engine) reset its slot
  counts, close and limit flags, seed indices and lane slot numbers.
- lst_deal (inside lst_engine) opens a way from its own backlog count
  instead of the ready of lst_expand_par.
- lst_store is split into fill, read-copy and seed-list units, with the
  same function.

The first three are small beside their units. Commit 462b754 rewrites an
assertion of lst_evseq, which synthesis does not read, and reformats two
lines.

| Build | Run | Cells | Macros | Area | Worst setup slack WC | Wall time |
|---|---|---|---|---|---|---|
| Default | `make synth` | 1,603,466 | 126 | 257,420.1 um2 | +381.8 ps, no failing endpoint | 2 h 31 min |
| Minimal | `make synth-unit-top_minimal` | 2,250,453 | 238 | 363,863.5 um2 | +727.4 ps, no failing endpoint | 3 h 6 min |

The default build per unit, with the instances of each unit summed (area
includes the macros):

| Unit | Instances | Cells | Macros | Area | Worst setup slack WC |
|---|---|---|---|---|---|
| lst_ingest | 6 | 7,234 | 0 | 998.4 um2 | +829.5 ps |
| lst_store | 6 | 120,198 | 68 | 38,368.5 um2 | +1062.2 ps |
| lst_evseq | 1 | 6,995 | 0 | 884.4 um2 | +1170.9 ps |
| lst_engine, own logic | 2 | 83,196 | 0 | 11,796.6 um2 | +1410.2 ps |
| lst_align | 2 | 26,058 | 0 | 2,913.7 um2 | +1443.2 ps |
| lst_coinc | 2 | 142,234 | 0 | 13,696.1 um2 | +1936.4 ps |
| lst_pse | 8 | 12,904 | 0 | 2,142.8 um2 | +1929.1 ps |
| lst_expand | 8 | 488,475 | 24 | 71,508.8 um2 | +1255.9 ps |
| lst_expand_par | 2 | 51,724 | 0 | 6,461.7 um2 | +1268.9 ps |
| lst_project | 2 | 113,193 | 8 | 16,739.9 um2 | +1532.7 ps |
| lst_fit | 1 | 300,396 | 8 | 51,648.1 um2 | +677.4 ps |
| lst_dedup | 1 | 204,039 | 9 | 31,471.1 um2 | +1711.7 ps |
| lst_egress | 1 | 5,163 | 9 | 3,271.8 um2 | +1726.4 ps |
| lst_csr | 1 | 41,632 | 0 | 5,515.0 um2 | +717.5 ps |
| lst_top, own logic | 1 | 25 | 0 | 3.3 um2 | +381.8 ps |

The minimal build per unit. Its fit and dedup units keep only what the
build needs without the fitter and duplicate removal (the candidate order
and emission stay):

| Unit | Instances | Cells | Macros | Area | Worst setup slack WC |
|---|---|---|---|---|---|
| lst_ingest | 6 | 7,514 | 0 | 1,026.6 um2 | +727.4 ps |
| lst_store | 6 | 222,636 | 148 | 77,991.9 um2 | +1157.3 ps |
| lst_evseq | 1 | 6,814 | 0 | 856.1 um2 | +1058.1 ps |
| lst_engine, own logic | 2 | 241,693 | 0 | 32,578.0 um2 | +1089.9 ps |
| lst_align | 2 | 26,938 | 0 | 2,981.5 um2 | +1546.5 ps |
| lst_coinc | 2 | 141,873 | 0 | 13,652.9 um2 | +1958.8 ps |
| lst_pse | 8 | 12,800 | 0 | 2,067.8 um2 | +1900.2 ps |
| lst_expand | 8 | 442,608 | 24 | 66,179.0 um2 | +1405.0 ps |
| lst_expand_par | 2 | 301,484 | 0 | 37,850.0 um2 | +1057.3 ps |
| lst_project | 2 | 671,992 | 48 | 98,753.3 um2 | +1493.7 ps |
| lst_fit | 1 | 3,910 | 0 | 692.8 um2 | +2036.9 ps |
| lst_dedup | 1 | 123,366 | 9 | 20,424.5 um2 | +1710.9 ps |
| lst_egress | 1 | 5,163 | 9 | 3,271.8 um2 | +1726.4 ps |
| lst_csr | 1 | 41,637 | 0 | 5,534.0 um2 | +1009.8 ps |
| lst_top, own logic | 1 | 25 | 0 | 3.3 um2 | +752.6 ps |

The minimal build's worst path runs from layer 1's header tag through the
sequencer's header resolution to layer 3's table version (+727.4 ps), and
its worst projection path from a layer search's issue pointer to a store
register file's read address (+1493.7 ps). Yosys took 2 h 53 min, 77 min of
it in ABC, and peaked at 6.8 GB.

In the default build the worst path of the whole design runs from the
fitter's bank select through the register read mux to `pslverr`, which is
timed against an output delay of a quarter period. The worst engine path
runs from a lane's triplet queue pointer through the deal to the seed
table's truncation flags (+1410.2 ps). Yosys took 2 h 27 min, 66 min
of it in ABC, which maps the kept units one after another, and peaked at
5.3 GB. The two runs shared the machine with each other and with other
builds throughout.

Synthesis and pre-placement timing of single units at `CFG_LAYOUT` (WC
corner). No run has a failing endpoint. The first five rows were made on the
landed RTL of these units. The two rows with the searches as macros were made
before the layout tops put the seed queue in front of the unit (the way's
layout run gives 47,910 cells with it).

| Unit | Run | Cells | Area | Worst setup slack | RTL |
|---|---|---|---|---|---|
| lst_project_way, three layer searches | `make synth-unit-project_way` | 58,647 | 8,772.6 um2 | +1042.0 ps | landed |
| lst_project_search, one layer search | `make synth-unit-project_search` | 7,447 | 1,028.0 um2 | +1141.6 ps | landed |
| lst_project_way, three searches as macros (7 macros) | `make synth-unit-project_way` | 37,056 | 14,186.0 um2 | +1141.6 ps | landed |
| lst_project, P = 1, three searches as macros (7 macros) | `make synth-unit-project` | 39,033 | 14,467.0 um2 | +1141.6 ps | landed |
| lst_store, 10 readers on 3 copies, seed list (26 macros) | `make synth-unit-store` | 38,396 | 13,606.0 um2 | +1143.6 ps | landed |
| lst_expand | `make synth-unit-expand` | 49,198 | 7,611.3 um2 | +1390.5 ps | before item numbers |
| lst_expand_par, one way | `make synth-unit-expand_par` | 27,585 | 3,429.2 um2 | +1138.6 ps | before item numbers |
| lst_project, P = 1 | `make synth-unit-project` | 47,480 | 7,448.0 um2 | +1080.8 ps | way before the layer searches |
| lst_store, 8 readers on 2 copies, seed list | `make synth-unit-store` | 31,332 | 10,088.4 um2 | +1125.3 ps | before the two-hit reads |

In the projection way each layer search holds its jobs and then their
results in 12 shared slots (separate 12-deep job and result queues gave
63,790 cells), and the worst path runs from a search's issue pointer to its
`rd_req` port. Each prediction's two products, offset and rounding are
summed in one carry-save tree, and every triplet field that only the
candidate needs is kept in four fakeregfile_128x64 macros written at entry.
Those macros must hold their read data while a candidate waits on the
output, which their simulation model does and the Liberty view cannot show.
The way is above the 55,000 cells past which its searches are to be placed
on their own. The roughly 60,000 cells that one layout run can place in
24 GB is an estimate that no make target has measured. The largest layout
run so far, the store's at 36,662 cells, peaked at 14.5 GB.

The store row is layer 1 of the minimal build of the time. Its cells include
18 macros, ten fakeram7_128x64 and eight fakeregfile_128x64, and its worst
path runs from `proc_buf` to the bitmap outputs. The store run took 51 s and
the lst_expand_par run 293 s.

### Gate-level test

The full-size netlist is far too large to simulate here, so
`make netlist-test` synthesizes the whole `lst_top` flat at `CFG_NETLIST`
(`syn/lst_top_netlist.sv`) with the flow of `syn/`. Verilator runs the case
`netlist_seed_duplicates` on the RTL and on the netlist at that size, and the
model checks both runs (`dv/netlist/netlist_case.py` gives it the build's
sizes). Icarus then starts the netlist with every flop at X and checks that
every control output is known in each of the first four cycles after the
reset ends. The target fails when any step fails or cannot run.

`CFG_NETLIST` keeps the stages of the minimal build at 64 bins, 8 roads, a
32-bin window, 8 hits and 16 candidates, with two lanes, one projection way
and one read copy per layer. These are the smallest sizes that hold the case.
Its projected hits lie in bin 50, its map positions reach 24 and its largest
event has ten candidates. As in the minimal build, the fitter, the R-z
filter and duplicate removal are left out, and lst_dedup keeps only the
candidate order and emission. The fitter's multipliers and coefficient sets
do not shrink with the struct's sizes. The default build's fitter, R-z
filter and duplicate removal therefore have no gate-level run, and neither
shipped build runs at gate level with its own sizes, ways and copies
(syn/netlist-default). The netlist still has 539,255 cells, because the
seed-parameter and projection multipliers, the tables and the item buffers
keep their widths at any size.

The whole target took 35 minutes on the landed RTL, and every step passed.

| Step | Result | Wall time | Peak memory |
|---|---|---|---|
| Synthesis, flow of `syn/`, flat | 539,255 cells, 8 fakeregfile_128x64 macros, 77,222.7 um2 | 18 min 28 s | 2.3 GB |
| Case on the RTL at `CFG_NETLIST`, Verilator | 4,424 testbench checks and 42 model checks passed | build 63 s, run 0.9 s | 0.6 GB (build) |
| Cells replaced by their functions, Yosys | one module with the eight macro models | 145 s | 6.3 GB |
| Case on the netlist, Verilator | 4,424 testbench checks and 42 model checks passed | build 602 s, run 88 s | 6.2 GB (build) |
| Reset from X, Icarus 13 | every control output known in cycles 1 to 4 | build 50 s, run 40 s | 5.6 GB (build) |

Verilator did not finish its front end on the netlist with the platform's
cell models after 25 minutes, all of it spent weighing the inlining of half
a million cell instances. The target therefore has Yosys replace every cell
by its function before Verilator reads the netlist. The combinational cells
take theirs from the platform's Liberty files, and the two flop types from
our models in `dv/netlist/cells`, because the platform models them as UDPs,
which Verilator cannot read. The generated model is compiled at -O0,
because at the default -Os gcc had not finished its first compilation unit
after three minutes.

The control outputs are the six `s_hit_tready`, `m_trk_tvalid`,
`m_trk_tlast`, `pready` and `pslverr`, and the top has no interrupt. Icarus
runs the netlist with the platform's own cell models, whose UDP flops start
at X. Before the first clock edge 9 of the 10 control bits read X. With the
reset left out, on a scratch copy of the bench, `m_trk_tvalid` and
`m_trk_tlast` stay X and the check fails.

### Known issues

`dv/known_issues.txt` holds one line per issue with its reason. A test run
listed there still runs under `make test` but does not fail the target.
Four runs are listed: commit_protect and commit_busy on both shipped
builds, whose COMMIT writes fall inside the window in which the
specification leaves FIT_CMD busy open, so the model cannot generate them
(spec/fit-busy). A COMMIT write while FIT_CMD is busy is refused, so it can
no longer make a fit bank active while a row is still being written. No
line is a data corruption or a hang. The two
stale-header runs found at sign-off (a buffer freed when its event left)
are fixed and pass. In short:

- pnr/units. The layer search passes. lst_expand was stopped twice by the
  out-of-memory killer. lst_project_way stopped twice in hold repair at
  clock tree synthesis (-140.4 ps, then -216.8 ps on the current layout
  top, input ports straight into macros). lst_project stopped once there
  (-239.2 ps after repair, -519.5 ps before it): the clock network latency
  of 279 to 624 ps against inputs timed from the ideal edge.
- pnr/store. The store has not been laid out at the minimal build's 10
  readers on 3 copies (38,396 cells). The last store layout missed hold at
  BC by 5.8 ps.
- dv/weak-checks. A few top-level checks stay weaker than they read (the lower bound on a cut engine's prefix, the stimulus-side case faults, the seed loop trace's internal nets), listed in `dv/known_issues.txt`.
- spec/port-gaps. The interface specification gives no completion bound at
  the ports, from an event's cut point or start to its trailer on the output.
- spec/fit-busy. The specification says only that FIT_CMD busy clears
  within 4 cycles of the command, so a register write 2 to 4 cycles after it
  cannot be predicted at the ports.
- spec/stopped-link. While one link sends no header of a new table version,
  the shadow stays protected and table and COMMIT writes are refused.
- pnr/macro-corners. The macro Liberty files have one typical view, and the
  macros are timed alike at both corners.
- formal/complete:engine_gap. The engine progress bound is proved to depth
  36 only, because abc pdr did not converge in 30 minutes and k-induction
  needs a seed-hit conservation invariant over every stage of the engine.
- formal/complete:evseq. The sequencer's start bounds are proved at small
  engine and emission bounds only.
- formal/dedup. The emission proof runs at 8 candidates and the key-order
  proof at 4, and both read dedup's internal state encodings. 128 candidates
  are checked in simulation only.
- formal/shifter. The shifter proof holds at the formal size only, and full
  size is covered by simulation.
- formal/ways:lanes. The lane contract, the way properties and the
  completion rule on the real lanes are proved to depth 32 only, and the
  unbounded free-lane proof rests on that contract.
- mutants/m04. This drawn row is waived by reasoning, because eqy leaves
  lst_pse.vector_groups undecided. The reason is in the table.
- ci/time. make in `.ci/run` took 2,787 s on 8 cores, against the half
  hour that the requirements aim at.
- perf/loop-rate. The loop rate counts seed hits as the lanes take them, so
  it stays high while expand and projection fall behind.
- perf/minimal-margin. The minimal build cuts no sample event, but its least
  margin to the k+2 header is 3 cycles against the 16 aimed at, and one
  event is released 1 cycle after that header at the ports.
- spec/version-jump. After 129 or more commits with no event in flight
  between two headers of a layer, the specification's version rule for a
  join contradicts its rule that a join in the cycle of the take is never
  refused. The design accepts such a join and the model refuses it, and no
  run covers the case.
- spec/long-outage. A buffer stays owned by its last tag, so after an outage
  of more than 127 events a resynchronized link is refused until the tags
  come back within 127 of the owning tags, up to about 128 event periods.
- syn/netlist-default. The gate-level test runs a reduced top with the
  minimal build's stages, so the default build's fitter, R-z filter and
  duplicate removal have no gate-level run.
- rtl/check-logic, rtl/hier-asserts, rtl/long-files.
  Weaknesses found by reading the RTL. The layer search keeps sequence
  numbers and probes for assertions and the performance probe on its pins.
  Two road-hold checks of lst_lane read lst_expand by name, the store's
  harnesses and bench read its internal flops by name, and a few checks
  cannot fail on some configurations.
  lst_project_way.sv and lst_engine.sv are past the split rule of about 600
  lines of logic when their assertions are counted, and the prediction
  formula and a few helpers are written twice.

## Design

- Six 64-bit AXI4-Stream hit inputs that never stall, with framing, tag
  checks, a tag window with resynchronization, binning and sector windows.
- Double-buffered binned hit stores in ASAP7 SRAM and register-file macros,
  banked by bin parity. Each bank has C read copies written together by the
  fill stage, and each copy starts one chain and returns one hit per cycle
  to its own readers, round-robin. A projection reader takes one hit of
  each parity bank in a cycle, and an expand lane one hit a cycle in bin
  order.
- Two seeding engines (A on layers 1 to 3, B on layers 4 to 6) with
  logarithmic-shifter alignment, a programmable OR-AND road map of 64
  entries for both charges, and four encoder lanes. Each lane is a halting
  priority sequence encoder with its own triplet forming (bin reads shared
  by the roads of a seed hit) and R-z filter. A lane numbers the items of
  its seed hit and closes the seed hit with its count.
- Items are dealt to P projection ways, up to P a cycle and the least loaded
  way first, each way with its own seed-parameter stage (lst_expand_par) and
  its own reader per layer. The three layer searches of a way
  (lst_project_search) run on their own and meet in item order. Each reads
  only the occupied bins that its phi window reaches and takes up to two
  hits a cycle.
- A seed hit is complete once all its items have left projection, and a
  seed hit past 1,023 items ends its engine's prefix. Assertions hold a lane
  to 40 roads behind its encoder and a way to 40 items.
- A pipelined linearized fit with 64 coefficient sets in two banks, a
  chi-square cut, duplicate removal over three event buffers that restores
  seed and item order, and an output buffer of 384 rows.
- Shadow tables that switch per event with an in-band table version.

The road queue of each lane holds two roads. Measured against the real
store, expand keeps one road per cycle from a queue depth of two, because
its own plan queue of 12 covers the round trip of 7 roads to an idle store.
The seed hit table has eight slots a way. With four, lanes waited for a slot
on heavy events and the slowest event took 186 cycles from start to release.
A sizing run with one read copy on every layer of the default build cut an
event of the spread sample before the deal, so layers 1 and 2 have two.

## Verification

Each top-level case is generated at test time by the reference model in
`dv/model` from a description in `dv/tests/cases`, and the model checks the
observed words and counters after the run. Under backpressure an event may
be missing from the output only where the rows that earlier events still
held once it was ready allow a drop, and every such event must be counted in
`TOT_DROPPED`. A track dropped by a full output buffer is held to the same
rows. The model check also has these rules:

- Every case names in `shows` the faults it exists for (a cut, a full
  candidate or output buffer, a dropped event, framing or window drops, a
  version change, a lane stall and others), and each must have happened in
  the run. A case of plain operation gives an empty list.
- The count entered in each trailer must equal the candidates that reached
  duplicate removal, capped at 128, and an engine whose end marker arrived
  without the cut flag keeps its whole prefix in a cut event.
- Output that left before a mid-run reset is checked as a prefix of the run,
  drops included.
- Every counter left out of the comparison is named in the run log with its
  reason, and a counter left out without one fails.
- A track whose double-precision fit has no solution is counted, printed and
  counted against the fit target.

The testbench fails a run whose model expects no event unless its case says
so (`no_output` in its `tb` settings), and it watches the output for 2,000
cycles after the last expected event, so any later word fails the run. Each
sink or source setting of a run must have acted on it, and the hold around a
mid-run reset must have lasted the cycles asked and met an offered word.
Every number in a case file or run argument must parse whole. The loop rate
comes from a seed loop trace (`dv/tb/tb_loop_trace.sv`), which times each
event's loop from the hand-off between coincidence and the lanes. Each
uncut event's end marker, `EV_LOOP` and `TOT_LOOP` must agree with it. The unit test `regs` compares the register tables of
`doc/interface.rst` with `sw/lst_regs.h` (addresses, fields, reset values
and array sizes), fails where they differ, and then checks every APB address
of the register block against those tables: mapped or not, reset value,
access type and the bits each register holds. The runs of a testbench start
largest case folder first, up to four at a time. The engine unit test runs
on ten seeds, with engines A and B at one projection way and at the minimal
build's six, and with the way checks of `dv/formal/ways/lst_way_check.sv`
bound in. The unit test `project_way` runs one way alone and checks the
clipped read set of every item and layer against its own reference.

### Unit figures

From the unit test logs of the timed `.ci/run`. Each figure is printed in
the log of the named run of `make test` (`build/test/<unit>/<run>.log`).

| Unit figure | Target | Measured | `make test` run |
|---|---|---|---|
| Encoder rate, single roads back to back | | 1.000 vectors per cycle | pse |
| Expand against two lst_store units, back-to-back roads with one hit per bin, steady state | one road per cycle | 1.000 roads per cycle (0.959 over the whole phase) | expand |
| Expand, triplets formed per cycle otherwise | up to two | 2.000 | expand |
| Seed-parameter stage, items per cycle and way | one | 1.000, with one way stalled for 200 cycles while the others run | expand_par |
| Projection with every triplet dropped under the minimum hit count, six ways | | 240 triplets in 40 cycles | project |
| Projection, one way, 240 items with one layer's reads long | | 240 results in 398 cycles | project |
| Store hits per cycle, one reader alone on alternating banks | | 1.000 | store |
| Store hits per cycle, one projection reader alone on K/K-1 pairs | two | 2.000 | store |
| Hits a layer search takes per busy cycle from two-hit responses with no stall | two | 2.00 | project_way |
| Egress idle output cycles, 12 back-to-back 20-track events | | 0 | egress |
| Fit, worst parameter error against double precision | one LSB | 0.50 LSB | fit |
| Dedup emission of 128 candidates, header to trailer | | 261 cycles (131 without removal) | dedup |
| Dedup starts delayed, 300 sample-like events at the period | none | 0 | dedup |

### Further proofs

These run in `make formal` beside the proofs of the targets table, at the
same sizes.

| Proof | Property | Result |
|---|---|---|
| store/store:fill | buffers, chains, head and count tables and seed list of every read copy match a shadow copy (5 readers on 2 copies) | proved, unbounded (k-induction, smtbmc bitwuzla), 143 s |
| dedup/dedup:emit, emit_keep_all | the header leaves 4 cycles after the later end marker, or 2 after the previous trailer, and the trailer 2n + 5 cycles after the header (n + 3 without removal), for every n | proved, unbounded (k-induction, smtbmc yices), both builds, 5 and 4 s |
| dedup/dedup:emit_cover | the emission checker's cases are reachable in the default build: the trailer of an event with two candidates, the trailer of an empty event, and a header held back until 2 cycles after the previous trailer although the later end marker came more than 4 cycles before | every cover reached (smtbmc yices, cover mode, depth 24), 56 s in a run of this task alone on the landed RTL |
| dedup/dedup:order | each entry's output position equals the number of stored entries ahead of it by (engine, seed index, item number), and the emitting event's entries leave in that order | proved, unbounded (k-induction, smtbmc yices), at 4 candidates a buffer, 188 s |
| ways/ways:one, two, four | every item taken from a lane enters exactly one way, each way takes at most one item a cycle and exactly the item its lane offered, and every item reaches the projection input of its way once and unchanged, for lanes that keep the lane contract | proved, unbounded (k-induction, smtbmc bitwuzla), engine A, 60 to 113 s, every cover reached at two ways (two_cover, 265 s) |
| ways/lanes:a_one, a_two, b_two | the lane contract, the properties of the previous row and completion on the real lanes, listed below | bounded, depth 32 (abc bmc3), 429 to 746 s a task |

The lane contract: a lane holds an offered item until it is taken, keeps one
seed hit until its closing item, numbers that seed hit's items from 0 and
closes it once, with its last item or with a bare end marker that carries the
item count (or ITEM_LIMIT past the item limit), and one lane carries a seed
hit in an event. Completion: an item leaves projection once, after it
arrived, as a drop or as a candidate that keeps its number, road, bins and
seed hits. No completion is reported for a seed hit that is open, has an item
inside projection or passed the item limit, and a closed seed hit with
nothing inside is reported within L + 4P + Q + 2 cycles in which the
engine's output does not stall (L lanes, P ways, Q candidate queue entries).
The end marker's item truncation flag is set exactly when a seed hit passed
the limit, and its prefix then stops at or below that seed hit. At depth 36
every lanes task ran past the 30-minute limit, and the item-limit
properties are reached only in the engine unit test.

The engine completion proofs and the way proofs on the real lanes give the
other engine's readers free requests and cut two kinds of logic to values
that are free in every cycle:

- every multiplier (the aligned bases, the R-z products, the seed parameters
  and the projection's partial products), because a free product stands for
  any hit, table or seed and the multipliers would otherwise fill the
  solver;
- the projection's carry-save sums (`phi_part` and `z_part` of every layer
  and way), because with free products they are free anyway and their adder
  trees would be most of the model.

A cut value can take its real value in every cycle, and every trace of the
design is then also a trace of the cut model. A cut can therefore add a failure
but cannot hide one. The arithmetic behind the cuts is checked in
simulation, by the prediction assertion of lst_project_way against the plain
sum of products and by the model's expected tracks in the top-level tests.
The way proof with free lanes also cuts the lane outputs, the flush and the
projection's input ready, drops the harness assumptions and assumes the lane
contract in their place. Its covers show that the contract does not rule out
the cases they name, but not that the real lanes reach them.

### Mutants

Only the rows of `dv/mutants/table.tsv` count toward the 30 of the
requirements. They were drawn with `dv/mutants/draw.py` (shuf on a byte
stream fixed by the seed, half of the live rows in control logic) and
committed before their first run. The rows of `dv/mutants/placed.tsv` were
placed by hand on logic written after the draws (read copies, projection
ways and their drop stage, way choice, commit binding, header acceptance,
dedup payload reads, CONFIG registers, the layer search's pair choice, the
way's span clip and the pair reader's last response).

`dv/mutants/lines.tsv` keeps each row's line and the line before it, and the
runner finds a row again only from these two lines, in any file of the row's
unit. A drawn row whose line is gone, or whose fault does not build, leaves
the table, and a full run fails with fewer than 30 live drawn rows. A placed
row that can no longer be placed fails the run. Every survivor is given to
eqy before a waiver counts. A row runs only after its test has passed
unchanged. A failing run (an assertion, a mismatch or the testbench's
watchdog) kills the row, and a run that reaches the time limit or is ended
by SIGKILL fails the row instead. As `make test` does, the runner leaves out
the runs that `dv/known_issues.txt` names.

The table has 37 drawn rows (m01 to m37) and 20 placed rows (p01 to p20).
The runner finds no line for m02, m10, m16, m19, m20, m22 and m23, which are
gone after the dedup, expand, engine and projection way rewrites, so 30
drawn rows are live, the least that a full run accepts. In the timed run
`make mutants` took 2,691 s. Of the 30 live drawn rows 28 were killed, m26
was proved equivalent by eqy and m04 stays waived. All 20 placed rows were
killed. The baselines and rows spent 6,103 s of CPU in their builds, 480 s
in their runs and 103 s in eqy.

### Coverage

Coverage is collected from the builds and runs of `make test`, with the
cover points of `dv/cover/lst_cover*.sv` bound into every top-level build.
The exclusions, each printed with its reason, are the macro simulation
models, the package files and the assertion blocks. Among the cover points
hit are a projection response with a hit of each bank, each encoder lane's
own, both read copies of a bank serving at once, ways of both engines
reading at once, two items dealt in one cycle, a seed hit's items in two
ways and a way stalled while another moves. The store reached 89.3% of its
lines, the engine 99.2%, dedup 99.5% and the table block 98.8%, and every
other unit all of them. The unreached lines were not read one by one after
the timed run.

## Sizing of the minimal build

Without the R-z filter every triplet is projected, up to 280 an event on
engine A, and projection sets the minimal build's time to release. The top-level
probe (`dv/tb/tb_perf.sv`) puts every cycle of every layer search of every
way, from the first item that enters a way to the release, in one class: a
hit taken, a wait for a lookup port, for a bank, for fixed latency
(flight), for a sibling layer, at the join or output, an item with no bin on
the layer, or no item. It fails the run where the classes do not add up or
the hits taken differ from the hits the store returned. The table gives the
slowest events of top_minimal/sample_2000_spread, with cycles summed over
six ways. Start to release comes from the run's `PERF engine A slowest` and
`PERF engine B slowest` lines, which `make test` prints. The layer figures
come from its `SPLIT` lines, which are only in the run's log
(`build/test/top_minimal/sample_2000_spread.log`). Three layer figures were
corrected from the later repeat of the sample runs (see Results against the
requirements): A tag 20 waits 55 cycles for a bank on layer 5, and B tag 213
waits 19 cycles for a sibling on layer 1 and 1 cycle for a bank on layer 2.

| Event | Start to release (loop, lanes after the loop, projection and drain) | Layer 4 (B: 1) hit / bank / flight / sibling | Layer 5 (B: 2) | Layer 6 (B: 3) |
|---|---|---|---|---|
| A tag 123 | 210 (64, 63, 83) | 513 / 285 / 97 / 0 | 455 / 106 / 187 / 51 | 297 / 0 / 370 / 73 |
| A tag 20 | 209 (56, 51, 102) | 454 / 326 / 103 / 0 | 284 / 55 / 251 / 89 | 238 / 0 / 362 / 84 |
| B tag 213 | 192 (55, 49, 88) | 234 / 100 / 203 / 19 | 180 / 1 / 326 / 48 | 412 / 265 / 93 / 0 |

The slowest events are set by one parity bank of one projected layer, busy
on every copy at once during projection (layer 4 odd bins at 0.90, 0.84 and
0.79 for tag 123, layer 3 even bins at 0.71, 0.78 and 0.83 for B tag 213),
and layer 6 searches wait about a third of their cycles on fixed read
latency.

The six ways and three copies on every layer were chosen by sizing runs
outside the make targets, with the build's P and C changed in `lst_pkg` and
both sample runs checked against the model. The runs of every pair other
than the shipped one also fail their CONFIG read, because the model's build
table holds the shipped values.

| Ways and copies (layers 1 to 6) | Cut, sample_2000 / spread | Slowest start to release A / B, spread | Least margin A / B, spread |
|---|---|---|---|
| P = 6, C = 3 (shipped) | 0 / 0 | 210 / 192 | 3 / 17, one release 1 cycle after the header |
| P = 6, C = 3, 3, 4, 4, 3, 3 | 0 / 0 | 214 / 180 | 22 / 29, two releases 1 and 2 cycles after the header |
| P = 5, C = 3 | 0 / 2 | 219 / 211 | 6 / 18 |
| P = 6, C = 2, 2, 3, 3, 2, 2 | 0 / 3 | 219 / 205 | 11 / 7 |
| P = 4, C = 3 | 0 / 5 | 219 / 216 | 8 / 6 |
| P = 4, C = 2 | 0 / 5 | 219 / 215 | 1 / 3 |
| P = 3, C = 2 | 1 / 14 | | 1 / 5 |
| P = 2, C = 2 | 1 / 22 | | 1 / 2 |

In the spread run a cut caps start to release near 219 cycles. No pair
reaches 16 cycles of margin on every event. The shipped pair is the
smallest with no cut.

## Earlier figures

The timed `.ci/run` on commit d5081f3 took 3,490 s on 8 cores, with a build
of sizing runs sharing the machine for its first ten minutes, and
`make mutants` was the last target to finish. The build settings above
(`-Og`, the start order and cases generated beside the build) took it to
2,787 s with 49 more runs. The last complete
`make synth` was made on the default build before the read copies, the
seed-parameter stage, the projection ways and the dedup hit tables in RAM.
It gave 1,921,606 cells with 99 macros, 288,791.4 um2 and a worst setup
slack of +390.6 ps at WC, with no failing endpoint, and the fitter alone
took 300,400 cells. Before the layer searches were decoupled, the minimal
build cut 3 and 14 of 2,000 events (sample_2000 and spread) at P = 6 and
C = 3, with the slowest events at 219 / 215 cycles from start to release
(A / B) in the spread run. Before the searches clipped their spans to the
phi window, a projected triplet read 1.92, 1.54 and 1.33 hits on layers 4,
5 and 6 in the minimal build, and the default build read 2.14, 1.98 and
1.87 on engine A and 2.48, 2.00 and 1.81 on engine B. Earlier versions of
the units synthesized at `CFG_LAYOUT` to 82,124 cells for lst_expand with
the seed parameters in the lane, 78,371 and then 45,034 cells for
lst_project_way (separate multipliers, then one search for three layers at
one hit a cycle) and 80,350 cells for lst_project at P = 1. In the first
of these ways the twelve prediction multiplies took about 25,700 cells and
the 12-entry triplet queue about 13,000. The expand_par layout before the
item number had 29,390 cells.
