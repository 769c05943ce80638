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

- Six 64-bit AXI4-Stream hit inputs that never stall, with framing, tag
  checks, a tag window with resynchronization, binning and sector windows.
- Double-buffered binned hit stores in ASAP7 SRAM and register-file macros,
  banked by bin parity. Each bank has C read copies written together by the
  fill stage, and each copy starts one chain and returns one hit per cycle
  to its own readers, round-robin. A projection reader takes one hit of
  each parity bank in a cycle, and an expand lane one hit a cycle in bin
  order.
- Two seeding engines (A on layers 1 to 3, B on layers 4 to 6) with
  logarithmic-shifter alignment, a programmable OR-AND road map of 64 entries
  for both charges, and four encoder lanes, each a halting priority sequence
  encoder with its own triplet forming (bin reads shared by the roads of a
  seed hit) and R-z filter. A lane numbers the items of its seed hit and
  closes the seed hit with its count. The items are dealt to P projection
  ways, up to P a cycle and the least loaded way first, each way with its
  own seed-parameter stage (lst_expand_par) and its own reader per layer.
  The three layer searches of a way (lst_project_search) run on their own
  and meet in item order, each reads only the occupied bins that its phi
  window reaches, and each takes up to two hits a cycle.
  A seed hit is complete once all its items have left projection, and a
  seed hit past 1,023 items ends its engine's prefix. Assertions hold a
  lane to 40 roads behind its encoder and a way to 40 items.
- A pipelined linearized fit with 64 coefficient sets in two banks, a
  chi-square cut, duplicate removal over three event buffers that restores
  seed and item order, and an output buffer of 384 rows.
- Shadow tables that switch per event with an in-band table version.
- Builds, each chosen by one configuration struct: the default (fitter,
  R-z filter and duplicate removal, P = 1, read copies on layers 1 and 2),
  the minimal (none of the three, P = 6, three copies on every layer), and
  three that leave out one stage each (no fitter, no R-z filter with P = 6
  and three copies, no duplicate removal). The CONFIG and CONFIG_COPIES registers give the
  build's enables, lanes, ways and copies, and IP_VERSION gives 1.0.

The specification of the ports, words, arithmetic and registers is
`doc/interface.rst`. The design review, `doc/design_review.rst`, gives
each fault found in the plan with its fix, the tests that cover it and
their status. The C register header is `sw/lst_regs.h`. It is not
generated, and `make test` checks it against the specification's register
tables.

## Build and test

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
cache in `build/ccache`.

The last timed run of `.ci/run` was made on a clean clone of commit
d5081f3 with `CI=true` and an empty HOME. Another build of sizing runs
shared the machine for its first ten minutes. `make` took 3,490 s on 8
cores, and `make mutants` was the last to finish, at 3,397 s.
lint, elab, test (186 passed, none listed as known), coverage and mutants
passed. `make formal` passed 34 tasks and failed ways/lanes:a_two and
ways/lanes:b_two, which stopped in their first second with a sqlite I/O
error, because the three lanes tasks started together on one sby status
database. Each task now has its own sby folder, and the two tasks then
passed when run alone on the tree that followed, in 170 and 210 s
(`make formal` targets of the two tasks). The whole `.ci/run` was not repeated after that change,
after the probe that merged after d5081f3, or after the last documentation
edits.

- `make lint`: Verilator `-Wall` and slang on each of the five builds
  (default, minimal, no_fit, no_rz, no_dedup), with the waivers in
  `rtl/lint.vlt`.
- `make elab`: Yosys with `read_slang` checks the whole design of each build
  for latches, combinational loops, undriven and multiply driven nets. One
  build takes about 80 s and 1.4 GB.
- `make test`: the top-level runs under `dv/tb` on the default build and
  under `dv/tb/<build>` on the others (tests top_minimal, top_no_fit,
  top_no_rz and top_no_dedup), whose builds start first, and the unit
  testbenches under `dv/unit` (the engine on ten seeds, and one projection
  way alone in `project_way`, which checks the clipped read set of every
  item and layer against its own reference). Each top-level case is generated at test
  time by the reference model in `dv/model` from a description in
  `dv/tests/cases`, and the model checks the observed words and counters
  after the run. Under backpressure an event may be missing from the output
  only where the rows that earlier events still held once it was ready
  allow a drop, and every such event must be counted in `TOT_DROPPED`.
  The unit test `regs` compares the register tables of
  `doc/interface.rst` with `sw/lst_regs.h` (addresses, fields, reset
  values and array sizes), fails where they differ, and then checks every
  APB address of the register block against those tables: mapped or not,
  reset value, access type and the bits each register holds. The summary
  prints the budget and target figures of the four sample runs. Runs
  listed in `dv/known_issues.txt` still run and print their result but do
  not fail the target. The runs of a testbench start largest case folder
  first, up to four at a time.
- `make coverage`: line and branch coverage over every test, collected from
  the same builds and runs as `make test`, with the cover points of
  `dv/cover/lst_cover*.sv`. It fails under 90% or on a missed cover point.
- `make formal`: the SymbiYosys proofs under `dv/formal`. Each task of a
  `.sby` file runs as its own make job and is stopped and failed after 30
  minutes of its own run. The real-lane way tasks start first.
- `make mutants`: the one-line faults of `dv/mutants/table.tsv` (drawn)
  and `dv/mutants/placed.tsv` (placed by hand), each run against its test
  on a copy of `rtl/` and `dv/`. `dv/mutants/place.py` finds a row's line
  and writes its fault into the copy, `dv/mutants/row.sh` runs one row or
  one test's baseline, and `dv/mutants/rows.sh` orders the rows and sums up
  their verdicts. The rows run in a make of their own, `MUTANT_JOBS` at a
  time. A row starts once its test's baseline has passed: the test built
  and run unchanged, with its runs side by side. A row's runs then go one
  at a time in the order of the runs file and stop at the first that does
  not pass. A failing run (an assertion, a mismatch or the testbench's
  watchdog) kills the row, a run that reaches the time limit fails it, and
  a run ended by SIGKILL gives no verdict and fails it. The build of a row
  recompiles only the generated C++ files that its fault changes and takes
  the others from the baseline's entries in the compiler cache. Rows with a
  waiver, which wait for eqy, start first, then the rows of the tests with
  the most source. Each row prints the CPU seconds of its build, runs and
  eqy. After a cold evseq baseline of 500 s of build CPU, rows m05, m07 and
  p12 took 29, 31 and 28 s (`make mutants MUTANTS='m05 m07 p12 csr'`).
  `python3 dv/mutants/draw.py --add N` appends N rows drawn with shuf from
  a byte stream fixed by the seed, keeping half of the live drawn rows in
  control logic, and takes only lines that the runner finds again.
- `make summary` prints the verdict of each of these targets.

Outside CI:

- `make pnr`: lst_align, lst_coinc, lst_pse, lst_expand, lst_expand_par,
  one projection way (lst_project_way), lst_project at the default P and
  lst_store at the largest reader count of a shipped build, one unit at a
  time through the OpenROAD flow on ASAP7 at 256 bins and 64 roads
  (`CFG_LAYOUT`), because a whole engine is well past 40,000 cells. Each
  layout top (`syn/lst_*_layout.sv`) holds the unit's wide, slowly changing
  inputs (engine table, map, coefficients, bitmaps) in flops written 32 bits
  or one entry at a time, as the engine's table register and the store's
  bitmap flops hold them in the design, so the unit is placed with its real
  fan-in. `make pnr-unit-<unit>` runs one unit and `make synth-unit-<unit>`
  only its synthesis and pre-placement timing. `make lint-layout` lints
  the layout tops with the files that the flow reads for them. `make pnr`
  as a whole has not been run. The units that were laid out one by one
  are in the layout table under Results.
- `make synth` synthesizes the full-size `lst_top` and reports cells, area
  and worst setup slack per unit. Both use `syn/`.
- `make netlist-test` is the gate-level test. The full-size netlist is far
  too large to simulate here, so the flow of `syn/` synthesizes the whole
  `lst_top` flat at `CFG_NETLIST` (`syn/lst_top_netlist.sv`). Verilator
  runs the case `netlist_seed_duplicates` on the RTL and on the netlist at
  that size, and the model checks both runs (`dv/netlist/netlist_case.py`
  gives it the build's sizes). Icarus then starts the netlist with every
  flop at X and checks that every control output is known in each of the
  first four cycles after the reset ends. The target fails when any step
  fails or cannot run. See Gate-level test under Results.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, Verible,
Python 3 with NumPy, ccache, the OpenROAD flow scripts for `syn/`, and
Icarus Verilog 13 for `make netlist-test`.

## Results

Each figure names the make target that measured it, and the Target column
gives the figure that the requirements set. The sample runs are sample_2000
(2,000 events at 48 hits per layer and 20 tracks, links delivering each
event within about 130 cycles of its header) and sample_2000_spread (the
same events, every link spreading each event over the whole 216-cycle
period, with skew between layers). The window of an event runs from its fill
to the first header of event k+2 on any layer. The figures of both builds,
of coverage and of the mutants come from the last `.ci/run` (see Build and
test).

Default build (top/sample_2000 and top/sample_2000_spread, `make test`):

| Figure | Target | sample_2000 | sample_2000_spread |
|---|---|---|---|
| Generated tracks inside the map, crossing all six layers, reported | at least 97% | 99.997% (36,860 of 36,861) | 99.997% |
| Fake rate | printed | 0.0001 | 0.0001 |
| Fitted parameters within one LSB of the double-precision fit | 99.9% of tracks | 100% | 100% |
| Events cut | none | 0 | 0 |
| Loop rate, seed hits per loop cycle, engine A / B | at least 0.95 | 0.995 / 1.000 | 0.995 / 1.000 |
| Start to release, mean / max, engine A | | 114.9 / 142 cycles | 114.9 / 142 cycles |
| Start to release, mean / max, engine B | | 115.4 / 154 cycles | 115.4 / 154 cycles |
| Narrowest window, least margin to the k+2 header, A / B | | 300, 160 / 146 cycles | 209, 70 / 57 cycles |
| Slowest event, A: loop, lanes after the loop, projection and drain | | 63, 52, 27 cycles | same |
| Slowest event, B: loop, lanes after the loop, projection and drain | | 55, 72, 27 cycles | same |
| Fill to start, mean / max | | 2.0 / 2 cycles | 2.0 / 2 cycles |
| Reads per projected triplet, engine A (layers 4, 5, 6) | | 1.525, 1.519, 1.488 (2.14, 1.98, 1.87 before the clip) | same |
| Reads per projected triplet, engine B (layers 1, 2, 3) | | 1.738, 1.714, 1.636 (2.48, 2.00, 1.81 before the clip) | same |

Busy fraction of each store bank copy over the processing cycles (even /
odd bins, same in both runs): layer 1 copy 0 0.266 / 0.269 and copy 1
0.331 / 0.335, layer 2 copy 0 0.240 / 0.239 and copy 1 0.311 / 0.311,
layer 3 0.140 / 0.140, layer 4 0.373 / 0.366, layer 5 0.323 / 0.327,
layer 6 0.110 / 0.110. The default build keeps one way and its copies. A sizing run outside the make targets, with one
copy on every layer, cut an event of the spread sample before the deal, so
layers 1 and 2 have two. The seed hit table has eight slots a way. With
four, lanes waited for a slot on heavy events and the slowest event took
186 cycles from start to release.

Minimal build (no fitter, R-z filter or duplicate removal). Without the
R-z filter every triplet is projected, up to 280 an event on engine A. Each
lane numbers its items, and the merge deals them to the six ways one by
one. In a way the three layer searches run on their own, read only the
occupied bins that the phi window reaches and take a hit of each parity
bank in a cycle, so a projected triplet now reads about 1.07, 0.95 and 0.87
hits on layers 4, 5 and 6 (1.92, 1.54 and 1.33 before the clip) and no
layer waits on its slowest sibling for every item.

| Figure (`make test`) | Target | top_minimal/sample_2000 | top_minimal/sample_2000_spread |
|---|---|---|---|
| Events cut | none | 0 of 2,000 | 0 of 2,000 |
| Generated tracks inside the map, crossing all six layers, reported | at least 97% | 100% (36,861 of 36,861) | 100% |
| Fake rate | printed | 0.0028 | 0.0028 |
| Loop rate, engine A / B | at least 0.95 | 0.994 / 1.000 | 0.994 / 1.000 |
| Start to release, mean / max, engine A | | 122.7 / 210 cycles | 122.7 / 210 cycles |
| Start to release, mean / max, engine B | | 115.5 / 192 cycles | 115.5 / 192 cycles |
| Narrowest window, least margin to the k+2 header, A / B | 16 cycles aimed at | 300, 91 / 108 cycles | 209, 3 / 17 cycles, and one event of A released 1 cycle after the header |
| Candidates per event after the minimum-hit check, mean / max | at most 128 | 38.6 / 56 | 38.6 / 56 |
| Egress buffer peak fill | at most 384 rows | 39 rows | 39 rows |
| Reads per projected triplet, engine A (layers 4, 5, 6) | | 1.074, 0.948, 0.865 | same |
| Reads per projected triplet, engine B (layers 1, 2, 3) | | 1.239, 1.260, 1.432 | same |

The model computes the same reads per projected triplet from the
specification's read set, and the runs print both. The margin is counted
at the ports, from the release to the first header of event k+2 on any
link. Ingest takes a header a few cycles after the port, so a release up
to 2 cycles after the port header was never cut in the sizing runs and
one 6 cycles after it always was. Event tag 20 of engine A in the spread
run is released 1 cycle after it and is not cut.

The top-level probe (`dv/tb/tb_perf.sv`) puts every cycle of every layer
search of every way, from the first item that enters a way to the
release, in one class: a hit taken, a wait for a lookup port, for a bank,
for fixed latency (flight), for a sibling layer, at the join or output,
an item with no bin on the layer, or no item. It fails the run where the
classes do not add up or the hits taken differ from the hits the store
returned. For the slowest events of the spread run (cycles summed over
six ways):

| Event | Design | Start to release (loop, lanes after the loop, projection and drain) | Layer 4 (B: 1) hit / bank / flight / sibling | Layer 5 (B: 2) | Layer 6 (B: 3) |
|---|---|---|---|---|---|
| A tag 123 | before, cut | 219 (64, 123, 32) | 612 / 344 / 66 / 0 | 537 / 51 / 55 / 306 | 382 / 1 / 65 / 475 |
| A tag 123 | now | 210 (64, 63, 83) | 513 / 285 / 97 / 0 | 455 / 106 / 187 / 51 | 297 / 0 / 370 / 73 |
| A tag 20 | now | 209 (56, 51, 102) | 454 / 326 / 103 / 0 | 284 / 0 / 251 / 89 | 238 / 0 / 362 / 84 |
| B tag 213 | before, cut | 215 | 429 / 139 / 130 / 79 | 295 / 0 / 230 / 194 | 518 / 335 / 68 / 1 |
| B tag 213 | now | 192 (55, 49, 88) | 234 / 100 / 203 / 0 | 180 / 0 / 326 / 48 | 412 / 265 / 93 / 0 |

Before the change layers 5 and 6 waited on layer 4 in 28% to 43% of their
cycles, and the lanes held their items for up to 123 cycles after the
loop. Now the slowest events are set by one parity bank of one projected
layer, busy on every copy at once during projection (layer 4 odd bins at
0.90, 0.84 and 0.79 for tag 123, layer 3 even bins at 0.71, 0.78 and 0.83
for B tag 213), and layer 6 searches wait about a third of their cycles on
fixed read latency. Over all processing cycles of the spread run the busiest
copy is copy 0 of layer 4 at 0.416 / 0.410 (even / odd bins).

The two figures of the earlier run that looked out of line came from cut
events. Tag 123 spent 121 cycles in projection and drain in sample_2000
and 32 in the spread run because it was cut at its k+2 header in both,
303 and 214 cycles after its start. The wait of 95 cycles from fill to
start was event tag 144, whose start waited 94 cycles for engine A to
release the cut event tag 143.

The six ways and three copies on every layer were chosen by sizing runs
outside the make targets, with the build's P and C changed in `lst_pkg`
and both sample runs checked against the model. The runs of every
candidate other than the shipped one also fail their CONFIG read, because
the model's build table holds the shipped values.

| Ways and copies (layers 1 to 6) | Cut, sample_2000 / spread | Slowest start to release A / B, spread | Least margin A / B, spread |
|---|---|---|---|
| Before this change: items dealt, P = 6, C = 3 | 3 / 14 | 219 / 215 | 1 / 3 |
| P = 6, C = 3 (shipped) | 0 / 0 | 210 / 192 | 3 / 17, one release 1 cycle after the header |
| P = 6, C = 3, 3, 4, 4, 3, 3 | 0 / 0 | 214 / 180 | 22 / 29, two releases 1 and 2 cycles after the header |
| P = 5, C = 3 | 0 / 2 | 219 / 211 | 6 / 18 |
| P = 6, C = 2, 2, 3, 3, 2, 2 | 0 / 3 | 219 / 205 | 11 / 7 |
| P = 4, C = 3 | 0 / 5 | 219 / 216 | 8 / 6 |
| P = 4, C = 2 | 0 / 5 | 219 / 215 | 1 / 3 |
| P = 3, C = 2 | 1 / 14 | | 1 / 5 |
| P = 2, C = 2 | 1 / 22 | | 1 / 2 |

In the spread run a cut caps start to release near 219 cycles. No pair
reaches the 16 cycles of margin aimed at on every event, and the known
issues list this. The shipped pair is the smallest with no cut.

The build without the R-z filter has the same ways and copies. Its spread
sample, run once outside the make targets on the shipped pair, cut no
event, took 210 / 192 cycles at most from start to release (A / B) with a
least margin of 3 / 17 cycles and the same release of tag 20 one cycle
after the header, reported 36,859 of 36,861 tracks with every fit within
one LSB, and filled at most 14 egress rows. It passes
its runs, curved_10 and sample_200 among them, and top_no_rz/item_limit
checks a seed hit of exactly 1,023 items and one of 1,129 against the
model. The builds without the fitter and without duplicate removal pass
their runs (curved_10, registers and seed_duplicates, which checks ties
between candidates of one seed hit).

The unit figures below were measured by the unit tests of `make test` named
in the last column, the first eight again on the tree of commit 4d7251c
and the three rows of two-hit reads on the current tree.

| Unit figure | Target | Measured | Where |
|---|---|---|---|
| Encoder rate, single roads back to back | | 1.000 vectors per cycle | `make test`, pse |
| Expand against two lst_store units, back-to-back roads with one hit per bin | one road per cycle | 1.000 roads per cycle | `make test`, expand |
| Expand, triplets formed per cycle otherwise | up to two | 2.000 | `make test`, expand |
| Seed-parameter stage, items per cycle and way | one | 1.000, with one way stalled for 200 cycles while the others run | `make test`, expand_par |
| Projection with every triplet dropped under the minimum hit count, four ways | | 240 triplets in 60 cycles | `make test`, project |
| Store hits per cycle, one reader alone on alternating banks | | 1.000 | `make test`, store |
| Store hits per cycle, one projection reader alone on K/K-1 pairs | two | 2.000 | `make test`, store |
| Projection way, hits a layer search takes per busy cycle from two-hit responses with no stall | two | 2.00 | `make test`, project_way |
| Projection, one way, 240 items with one layer's reads long | | 240 results in 398 cycles | `make test`, project |
| Egress idle output cycles, back-to-back 20-track events | | 0 | `make test`, egress |
| Fit, worst parameter error against double precision | one LSB | 0.50 LSB | `make test`, fit |
| Dedup emission of 128 candidates, header to trailer | | 261 cycles (131 without removal) | `make test`, dedup |
| Dedup starts delayed, 300 sample-like events at the period | none | 0 | `make test`, dedup |

The road queue of each lane holds two roads. Measured against the real
store, expand keeps one road per cycle from a queue depth of two, because
its own plan queue of 12 covers the round trip of 7 roads to an idle store.

Layout and timing at `CFG_LAYOUT`, ASAP7, 2.78 ns, corners WC and BC:

| Unit | Run | Cells | Setup slack WC / BC | Hold slack WC / BC | Router DRC | Peak memory |
|---|---|---|---|---|---|---|
| lst_pse | `make pnr-unit-pse` | 1,704 | +981.7 / +1213.2 ps | +3.6 / +15.4 ps | 0 | |
| lst_align | `make pnr-unit-align` | 7,724 | +962.5 / +1275.6 ps | +17.9 / +20.2 ps | 0 | |
| lst_coinc | `make pnr-unit-coinc` | 23,085 | +1117.7 / +1266.8 ps | +67.0 / +28.1 ps | 0 | 8.5 GB |
| lst_expand_par | `make pnr-unit-expand_par` | 28,256 | +877.1 / +1150.3 ps | +72.7 / +28.1 ps | 0 | 8.2 GB |
| lst_store, 8 readers on 2 copies | `make pnr-unit-store` | 36,662 | +344.6 / +855.0 ps | +81.7 / **-5.8** ps | 0 | 14.5 GB |

The pse and align runs were made with their tables on pins, before the
layout tops held them in flops. The coinc run holds its map in flops. Its
first detailed routing ran out of memory beside other builds, so detailed
routing was started again from the saved global route and reached 0
violations in four passes. The expand_par row is the run on the stage that
carries the item number and holds its input ready low in reset. It holds
the seed coefficients in flops and took 83 minutes beside other builds
(the run before these changes gave 29,390 cells and took 54 minutes).

The store run routed clean in 127 minutes, with 8,121 violations after
the first pass of detailed routing and 0 after the last, but it misses
hold at the BC corner by 5.8 ps. The five failing paths run from the
write address and data flops into the register-file macros of the read
copies, whose clock pins sit about 70 ps later in the clock tree and
whose one Liberty view gives a 50 ps hold time at both corners. The flow
repaired hold to 0 ps before routing and the route then added the rest.
`syn/config.mk` now has the store's hold repair aim 20 ps past zero
(`HOLD_SLACK_MARGIN`), and the second store layout with it has not been
run yet.

`make pnr-unit-expand` was started twice on the current lst_expand, beside
the builds of other work. Both runs reached detailed routing (10% of the
first pass with 0 violations) and were stopped there by the kernel's
out-of-memory killer, at router peaks of 5.1 and 9.3 GB, so lst_expand has
no layout figures yet.

Synthesis and pre-placement timing of single units at `CFG_LAYOUT` (WC
corner, no failing endpoint). The first table holds the latest run of each unit; two rows predate the two-hit reads, as marked.

| Unit | Run | Cells | Area | Worst setup slack |
|---|---|---|---|---|
| lst_expand | `make synth-unit-expand` | 49,198 | 7,611.3 um2 | +1390.5 ps |
| lst_expand_par, one way | `make synth-unit-expand_par` | 27,585 | 3,429.2 um2 | +1138.6 ps |
| lst_project_way, three layer searches | `make synth-unit-project_way` | 58,647 | 8,772.6 um2 | +1042.0 ps |
| lst_project, P = 1, with the way before the layer searches | `make synth-unit-project` | 47,480 | 7,448.0 um2 | +1080.8 ps |
| lst_store, 8 readers on 2 copies, seed list, before the two-hit reads | `make synth-unit-store` | 31,332 | 10,088.4 um2 | +1125.3 ps |

The same targets gave these figures on earlier versions of the units:

| Unit | Run | Cells | Area | Worst setup slack |
|---|---|---|---|---|
| lst_expand with the seed parameters in the lane | `make synth-unit-expand` | 82,124 | 11,633.4 um2 | +1008.2 ps |
| lst_project_way, products in separate multipliers | `make synth-unit-project_way` | 78,371 | 10,426.1 um2 | +794.5 ps |
| lst_project_way, one search for three layers, one hit a cycle, no clip | `make synth-unit-project_way` | 45,034 | 7,122.5 um2 | +1091.9 ps |
| lst_project, P = 1, same | `make synth-unit-project` | 80,350 | 10,688.2 um2 | +938.3 ps |

The store row is layer 1 of the minimal build (four lanes and four
projection ways), the largest reader count of a shipped build. Its cells
include 18 macros, ten fakeram7_128x64 and eight fakeregfile_128x64, and
its worst path runs from `proc_buf` to the bitmap outputs. The store run
took 51 s and the lst_expand_par run 293 s. In the first projection way
the twelve prediction multiplies took about 25,700 cells and the 12-entry
triplet queue about 13,000, which put the way above the roughly 60,000
cells that one layout run fits in 24 GB. The way now adds each prediction's two products, offset
and rounding in one carry-save tree and keeps every triplet field that
only the candidate needs in four fakeregfile_128x64 macros written at
entry, so that only the seed index and the last and none bits pass through
its stages and queue. With the three layer searches of the current way,
each holding its jobs and then their results in 12 shared slots (separate
12-deep job and result queues gave 63,790 cells), the worst path runs from
a search's issue pointer to its `rd_req` port. The way is above the
55,000 cells past which its searches are to be placed on their own. The macros
must hold their read data while a candidate waits on the output, which
their simulation model does and the Liberty view cannot show.

Full-size synthesis of `lst_top` (`make synth`, default build, ASAP7, WC
corner at 2.78 ns, before placement, data pins only, reset arcs cut) was
last run on the design before the read copies, the seed-parameter stage,
the projection ways and the dedup hit tables in RAM, and gave these figures
per unit. It has not been run to the end on the current design, nor on
the minimal build (`make synth-unit-top_minimal`). Both were started and
stopped after 95 minutes, still in ABC, to free the machine for the CI
run. Each unit keeps one
level of hierarchy so that the report can name it. The run took 2 hours 3
minutes, nearly all of it in ABC mapping one unit after another. It was
made on the landed tree except for one later edit, which selects a store
table slot with a mux instead of a multiplied index and computes the same
function.

| Unit | Instances | Cells | Macros | Area | Worst setup slack WC |
|---|---|---|---|---|---|
| lst_ingest | 6 | 7,498 | 0 | 1,026.3 um2 | +1017.6 ps |
| lst_store | 6 | 118,300 | 52 | 33,079.7 um2 | +1129.7 ps |
| lst_evseq | 1 | 6,005 | 0 | 755.5 um2 | +1294.5 ps |
| lst_engine (own logic) | 2 | 98,015 | 0 | 13,805.3 um2 | +1754.0 ps |
| lst_align | 2 | 26,449 | 0 | 2,974.3 um2 | +1533.3 ps |
| lst_coinc | 2 | 142,407 | 0 | 13,680.4 um2 | +2001.0 ps |
| lst_pse | 8 | 20,472 | 0 | 2,836.3 um2 | +2121.2 ps |
| lst_expand | 8 | 739,172 | 24 | 102,097.5 um2 | +999.2 ps |
| lst_project | 2 | 164,739 | 0 | 20,948.0 um2 | +1166.3 ps |
| lst_fit | 1 | 300,400 | 8 | 51,628.5 um2 | +740.5 ps |
| lst_dedup | 1 | 251,747 | 6 | 37,190.1 um2 | +1741.8 ps |
| lst_egress | 1 | 5,158 | 9 | 3,270.2 um2 | +1693.8 ps |
| lst_csr | 1 | 41,207 | 0 | 5,495.1 um2 | +740.4 ps |
| lst_top | 1 | 1,921,606 | 99 | 288,791.4 um2 | +390.6 ps |

No endpoint fails, so no path needed an RTL fix. The worst path of the
whole design runs from the fitter's bank select through the register read
mux to `pslverr`, which is timed against an output delay of a quarter
period. The worst fitter path runs from a coefficient RAM through the bank
mux into an 18 x 18 multiply, and the worst expand path from the engine
tables into the seed-parameter multiply of a lane. The paths checked by
name all lie inside units with at least 740 ps of slack: the three-quad sum
and rounding of the fit update, the dedup compare against 128 kept entries
and its seed-order emission, the coinc slice selects, the engine's
completion prefix and lane dispatcher, the expand and projection
multiplies, and the store's lookup port and read arbitration. The store's
worst path runs from a projection job queue through the lookup port to a
table macro's read address.

Gate-level test (`make netlist-test`, outside CI). `CFG_NETLIST` keeps
the stages of the minimal build (no fitter, R-z filter or duplicate
removal) at 64 bins, 8 roads, a 32-bin window, 8 hits and 16 candidates,
with two lanes, one projection way and one read copy per layer. These are
the smallest sizes that hold the case: its projected hits lie in bin 50,
its map positions reach 24 and its largest event has ten candidates. The
fitter is left out because it took 300,400 cells in the full-size
synthesis above, and its multipliers and coefficient sets do not shrink
with the struct's sizes. The netlist still has 522,911 cells (84,146
flops), because the seed-parameter and projection multipliers, the tables
and the item buffers keep their widths at any size.

The whole target took 34 minutes, and every step passed.

| Step | Result | Wall time | Peak memory |
|---|---|---|---|
| Synthesis, flow of `syn/`, flat | 522,911 cells, 8 fakeregfile_128x64 macros, 74,739 um2 | 19 min 22 s | 2.1 GB |
| Case on the RTL at `CFG_NETLIST`, Verilator | 4,424 testbench checks and 42 model checks passed | build 56 s (from the compiler cache), run 0.5 s | 0.5 GB (build) |
| Cells replaced by their functions, Yosys | 1.01 million gates, 84,146 flops and the eight macro models in one module | 155 s | 6.1 GB |
| Case on the netlist, Verilator | 4,424 testbench checks and 42 model checks passed | build 531 s, run 56 s | 5.9 GB (build) |
| Reset from X, Icarus 13 | every control output known in cycles 1 to 4 | build 38 s, run 37 s | 5.4 GB (build) |

We first gave Verilator the netlist with the platform's cell models. It
had not finished its front end after 25 minutes and was stopped, with all
of that time spent in the loop that weighs the inlining of the half a
million cell instances. The target therefore has Yosys replace every
cell by its function before Verilator reads the netlist. The combinational
cells take theirs from the platform's Liberty files, and the two flop
types from our models in `dv/netlist/cells`, because the platform models
them as UDPs, which Verilator cannot read. The generated model (244 MB
of C++) is compiled at -O0, because at the default -Os gcc had not
finished its first compilation unit after three minutes, and at -O0 the
whole compile took 135 s.

The control outputs are the six `s_hit_tready`, `m_trk_tvalid`,
`m_trk_tlast`, `pready` and `pslverr`, and the top has no interrupt.
Icarus runs the netlist with the platform's own cell models, whose UDP
flops start at X. Before the first clock edge 9 of the 10 control bits
read X. With the reset left out, on a scratch copy of the bench,
`m_trk_tvalid` and `m_trk_tlast` stay X and the check fails.

Proofs (`make formal`), each at the `CFG_FORMAL` sizes (two lanes, 8
candidates). The engine completion proofs and the way proofs on the real
lanes give the other engine's readers free requests and cut two kinds of
logic to values that are free in every cycle:

- every multiplier (the aligned bases, the R-z products, the seed
  parameters and the projection's partial products), because a free product
  stands for any hit, table or seed and the multipliers would otherwise fill
  the solver;
- the projection's carry-save sums (`phi_part` and `z_part` of every layer
  and way), because with free products they are free anyway and their adder
  trees would be most of the model.

A cut value can take its real value in every cycle, and the cut model then
runs as the design does, assumptions included, so every trace of the design
is also a trace of the cut model. A cut can therefore add a failure but
cannot hide one. The proved properties are about control and the flow of
items. The arithmetic behind the cuts is not part of them and is checked in
simulation, by the prediction assertion of lst_project_way against the plain
sum of products and by the model's expected tracks in the top-level tests.

The way proof with free lanes also cuts the lane outputs, the flush and the
projection's input ready, and drops the harness assumptions, which only adds
behaviour. It assumes the lane contract in their place. That contract is
checked on the real lanes by the real-lane proof, to its depth only. Its
covers are reached on the free lanes, which shows that the contract does not
rule out the cases they name, but not that the real lanes reach them. Each
real-lane task took 339 s or less in the last timed run and when run alone
after it (`make formal`), against the 30-minute limit of a task.

From the progress bound, an uncut event ends within
(G + 1)(3 + 2S + 8R + 2Y + 33I + X + P) cycles of its start, with G = 8, S
seed hits, R roads, Y replay steps, I items into projection and X and P the
hits returned to the lanes and to projection. The emission bound E of the
top-level checker is the dedup trailer time at the candidate cap plus the
fitter's latency, 16 + 4 + 2 x 128 + 5 = 281 cycles (134 in the minimal
build), and a run that exceeds it fails. The same bounds run as concurrent
assertions in every top-level run (`dv/formal/complete/lst_complete_bind.sv`,
`dv/formal/dedup/lst_dedup_emit_check.sv`), and the way checks of
`dv/formal/ways/lst_way_check.sv` run in the engine unit test (engines A and
B with one and four ways).

| Proof | Property | Result |
|---|---|---|
| pse | each set road reported exactly once, in ascending order, across halts and stalls | proved, unbounded (abc pdr) |
| shifter | the shifter equals a behavioral shift | proved, unbounded (abc pdr) |
| store, fill | buffers, chains, head and count tables and seed list of every read copy match a shadow copy (5 readers on 2 copies) | proved, unbounded (k-induction, smtbmc bitwuzla) |
| store, read | every hit of a bin returned exactly once (16 bins, 8 hits, 3 readers on 2 copies, reader 2 a projection reader with two-hit responses), and a reader that keeps asking gets a lookup port and each bank within R - 1 cycles for R readers on its copy | proved, unbounded (k-induction, smtbmc bitwuzla), in 11 tasks by reader and bank |
| dedup, emission | the header leaves 4 cycles after the later end marker, or 2 after the previous trailer, and the trailer 2n + 5 cycles after the header (n + 3 without removal), for every n | proved, unbounded (k-induction, smtbmc yices), both builds |
| dedup, order | each entry's output position equals the number of stored entries ahead of it by (engine, seed index, item number), and the emitting event's entries leave in that order | proved, k-induction (smtbmc), at 4 candidates a buffer |
| complete, engine cut | a running engine that is cut sends its end marker within 7 cycles | proved, unbounded (abc pdr), engines A and B, with one and with two projection ways |
| complete, engine progress | an uncut running engine never goes more than 8 cycles without a move (a read, a dispatch, a lane step, a store handshake or an output) | bounded, depth 36 (abc bmc3), engines A and B, with one and with two projection ways |
| complete, sequencer | a filled or cut head of the queue starts within H = max(B_E, E) cycles, and a filled event within Q(H + 1) - 1, for engines that end within B_E and an emission within E | proved, unbounded (abc pdr), at B_E = 6, E = 3 and at B_E = 3, E = 2 |
| ways, free lanes | every item taken from a lane enters exactly one way, each way takes at most one item a cycle and exactly the item its lane offered, and every item reaches the projection input of the way it entered, once and unchanged, with nothing lost or added in any way, for lanes that keep the lane contract of the next row | proved, unbounded (k-induction, smtbmc bitwuzla), engine A with one, two and four projection ways, and every cover reached at two ways |
| ways, real lanes | the lane contract (a lane holds an offered item until it is taken, keeps one seed hit until its closing item, numbers that seed hit's items from 0 and closes it once, with its last item or with a bare end marker that carries the item count, or ITEM_LIMIT past the item limit, and one lane carries a seed hit in an event), the properties of the previous row, and completion: an item leaves projection once, after it arrived, as a drop or as a candidate that keeps its number, road, bins and seed hits; no completion is reported for a seed hit that is open, has an item inside projection or passed the item limit; a closed seed hit with nothing inside is reported within L + 4P + Q + 2 cycles in which the engine's output does not stall (L lanes, P ways, Q candidate queue entries); the end marker's item truncation flag is set exactly when a seed hit passed the limit, and its prefix then stops at or below that seed hit | bounded, depth 32 (abc bmc3), engine A with one and with two projection ways, engine B with two; at depth 36 every task ran past the 30-minute limit, and the item-limit properties are reached only in the engine unit test |
| evseq | the fill buffer and the processing buffer are never the same, with free inputs on six links | proved, unbounded (abc pdr) |

Mutants (`make mutants`) run in CI from two tables. The rows of
`dv/mutants/table.tsv` were drawn with `dv/mutants/draw.py` and committed
before their first run, and only they count toward the 30 rows of the
requirements. The rows of `dv/mutants/placed.tsv` were placed by hand on
logic written after the draws (read copies, projection ways and their drop
stage, way choice, commit binding, header acceptance, dedup payload reads
and CONFIG registers). `dv/mutants/lines.tsv` keeps each row's line and the
line before it, and the runner finds a row again only from these two
lines, in any file of the row's unit. A drawn row whose line is gone, or
whose fault does not build, leaves the table, and a full run fails with
fewer than 30 live drawn rows. A placed row that can no longer be placed
fails the run. Every survivor is given to eqy before a waiver counts. As
`make test` does, the runner leaves out the runs that `dv/known_issues.txt`
names, and a top-level row generates only the cases of its own runs.

The table has 37 drawn rows (m01 to m37) and 20 placed rows (p01 to p20).
The runner finds no line for m02, m10, m16, m19, m20, m22 and m23, which
are gone after the dedup, expand, engine and projection way rewrites, so
30 drawn rows are live, the least that a full run accepts. It finds every
placed row. Rows p18 to p20 sit on the layer search's choice between the
two hits of a response, the way's span clip and the pair reader's last
response, and `make mutants MUTANTS='p18 p19 p20'` killed all three.

In the last timed `.ci/run`, `make mutants` passed in 3,397 s. Of the 30
live drawn rows, 28 were killed, m26 was proved equivalent by eqy and m04
stays waived with its reason, because eqy leaves lst_pse.vector_groups
undecided. All 20 placed rows were killed. The baselines and rows spent
9,150 s of CPU in their builds, 524 s in their runs and 76 s in eqy. The
engine rows p08 and p09 finished last, 718 and 638 s each.

Coverage (`make coverage`) is collected in CI from the builds and runs of
`make test`, with the cover points of `dv/cover/lst_cover*.sv` bound into
every top-level build, and must reach 90% of lines and branches and hit
every cover point. The exclusions, each printed with its reason, are the
macro simulation models, the package files and the assertion blocks.
In the last timed `.ci/run` it reached 99.4% of lines (2,604 of 2,621) and
98.1% of branches (1,056 of 1,077), and every cover point was hit, among
them a projection response with a hit of each bank, each encoder
lane's own, including both read copies of a bank serving at once, ways of
both engines reading at once, two items dealt in one cycle, a seed hit's
items in two ways and a way stalled while
another moves. The store reached 89.3% of its lines, the engine 99.2%,
dedup 99.5% and the table block 98.8%, and every other unit all of them,
the layer search, the deal and the seed hit table included.
The unreached lines were not read one by one after this run. In the run
before it the store's were the two functions that map readers to copies,
which run only at elaboration.

## Known issues

The known issues are the lines of `dv/known_issues.txt`, one per issue with
its reason. `make test` reads the lines that name a test run, and such a run
still runs and prints its result but does not fail the target.
