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
 layer 1..6 AXIS --> lst_ingest x6 --> lst_store x6 (buffer k mod 2 fills)
                                         |  bitmaps, bin reads, seed lists
                        lst_evseq -------+  (buffer ownership, start, cut, commit)
                                         v
 engine A / B:  seed list -> lst_align -> lst_coinc -> dispatch to 4 lanes:
                4 x (lst_pse -> [road FIFO] -> lst_expand) -> merge -> [seed FIFO] -> lst_project
                                         |
                round-robin --> lst_fit --> lst_dedup --> lst_egress --> track AXIS
 APB4 --> lst_csr (registers, shadow tables, counters) --> every unit
```

## Features

- Six 64-bit AXI4-Stream hit inputs that never stall, with framing, tag
  checks, a tag window with resynchronization, binning and sector windows.
- Double-buffered binned hit stores in ASAP7 SRAM and register-file macros,
  banked by bin parity. Each bank starts one chain and returns one hit per
  cycle to its readers, the lanes of one engine and the other engine's
  projection.
- Two seeding engines (A on layers 1 to 3, B on layers 4 to 6) with
  logarithmic-shifter alignment, a programmable OR-AND road map of 64 entries
  for both charges, and four encoder lanes, each a halting priority sequence
  encoder with its own triplet forming (bin reads shared by the roads of a
  seed hit), R-z filter and seed parameters, ahead of one projection stage.
- A pipelined linearized fit with 64 coefficient sets in two banks, a
  chi-square cut, duplicate removal over three event buffers that restores
  seed order, and an output buffer of 384 rows.
- Shadow tables that switch per event with an in-band table version.
- Builds: the default (fitter, R-z filter and duplicate removal) and the
  minimal (none of the three), chosen by one configuration struct.

The specification of the ports, words, arithmetic and registers is
`doc/interface.rst`. The design review is `doc/design_review.rst`. The C
register header is `sw/lst_regs.h`.

## Build and test

The test command, which `.ci/run` calls, is:

```
make -k lint elab
make -k -j "$(nproc)" MUTANT_JOBS=4 test coverage formal mutants
make -s summary
```

`make elab` runs alone because it needs about 11 GB of memory. On a clean
clone, `.ci/run` took 27 minutes (1,617 s) on this 8-core machine, with a
full-size synthesis running beside it, and `make mutants` finished last.

- `make lint`: Verilator `-Wall` and slang on the default and minimal builds,
  with the waivers in `rtl/lint.vlt`.
- `make elab`: Yosys with `read_slang` checks the whole design for latches,
  combinational loops, undriven and multiply driven nets.
- `make test`: the unit testbenches under `dv/unit` (the engine on ten
  seeds), then the top-level runs under `dv/tb` on the default build and
  under `dv/tb/minimal` on the minimal build. Each top-level case is
  generated at test time by the reference model in `dv/model` from a
  description in `dv/tests/cases`, and the model checks the observed words
  and counters after the run. The summary prints the budget and target
  figures of the sample runs. Tests listed in `dv/known_issues.txt` still run
  and print their result but do not fail the target.
- `make coverage`: line and branch coverage over every test, collected from
  the same builds and runs as `make test`, with the cover points of
  `dv/cover/lst_cover*.sv`. It fails under 90% or on a missed cover point.
- `make formal`: the SymbiYosys proofs under `dv/formal`, each stopped and
  failed after 30 minutes.
- `make mutants`: the one-line faults of `dv/mutants/table.tsv`, each run
  against its test on a copy of the tree.
- `make summary` prints the verdict of each of these targets.

Outside CI:

- `make pnr`: lst_align, lst_coinc, lst_pse, lst_expand, lst_project and
  lst_store, one unit at a time through the OpenROAD flow on ASAP7 at 256
  bins and 64 roads (`CFG_LAYOUT`), because a whole engine is well past
  40,000 cells.
- `make synth` synthesizes the full-size `lst_top` and reports cells, area
  and worst setup slack per unit. Both use `syn/`.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, eqy, Verible,
Python 3 with NumPy, ccache, and the OpenROAD flow scripts for `syn/`.

## Results

Each figure names the target that measured it. Targets are those of the
requirements. The sample runs are top/sample_2000 (2,000 events at 48 hits
per layer and 20 tracks, links delivering each event within about 130
cycles of its header) and top/sample_2000_spread (the same events, every
link spreading each event over the whole 216-cycle period, with skew
between layers).

| Figure | Target | sample_2000 | sample_2000_spread | Where |
|---|---|---|---|---|
| Generated tracks inside the map, crossing all six layers, reported | at least 97% | 99.997% (36,860 of 36,861) | 99.997% | `make test` |
| Fake rate | printed | 0.0001 | 0.0001 | `make test` |
| Fitted parameters within one LSB of the double-precision fit | 99.9% of tracks | 100% | 100% | `make test` |
| Events cut | none | 0 | 1 | `make test` |
| Loop rate, seed hits per loop cycle, engine A / B | at least 0.95 | 0.994 / 1.000 | 0.994 / 1.000 | `make test` |
| Start to release, mean / max, engine A | | 135.0 / 221 cycles | 135.0 / 217 cycles | `make test` |
| Start to release, mean / max, engine B | | 137.4 / 217 cycles | 137.4 / 218 cycles | `make test` |
| Fill to start, mean / max | | 2.0 / 4 cycles | 2.0 / 5 cycles | `make test` |
| Bank busy fraction, layers 1 to 6 (even / odd bins) | | 0.56/0.56, 0.49/0.48, 0.13/0.13, 0.35/0.35, 0.30/0.30, 0.12/0.12 | same | `make test` |

The minimal build (no fitter, R-z filter or duplicate removal) on the first
200 events of the sample (top_minimal/sample_200) reaches a loop rate of
0.987 / 1.000, but without the R-z filter every triplet goes through
projection at one per cycle. Start to release is 216.6 / 213.9 cycles on
average (450 / 394 at most), 198 of 200 events are cut, 71.2% of the
generated tracks are reported and the fake rate is 0.0026 (`make test`).
On top_minimal/curved_10, 8 of 10 events are cut.

| Unit figure | Target | Measured | Where |
|---|---|---|---|
| Encoder rate, single roads back to back | | 1.000 vectors per cycle | `make test`, pse |
| Expand, back-to-back roads with one hit per bin | one road per cycle | 1.000 roads per cycle | `make test`, expand |
| Expand, triplets formed per cycle otherwise | up to two | 2.000 | `make test`, expand |
| Expand, bins read per seed hit | each occupied bin once | 225 reads for 400 named by 8 roads per seed hit | `make test`, expand |
| Store hits per cycle, one reader alone on alternating banks | | 1.000 | `make test`, store |
| Egress idle output cycles, back-to-back 20-track events | | 0 | `make test`, egress |
| Fit, worst parameter error against double precision | one LSB | 0.50 LSB | `make test`, fit |
| Dedup emission of 128 candidates, header to trailer | | 261 cycles (131 without removal) | `make test`, dedup |
| Dedup starts delayed, 300 sample-like events at the period | none | 0 | `make test`, dedup |

Layout and timing at `CFG_LAYOUT`, ASAP7, 2.78 ns, corners WC and BC:

| Unit | Run | Cells | Setup slack WC / BC | Hold slack WC / BC | Router DRC |
|---|---|---|---|---|---|
| lst_pse | `make pnr-unit-pse` | 1,704 | +981.7 / +1213.2 ps | +3.6 / +15.4 ps | 0 |
| lst_align | `make pnr-unit-align` | 7,724 | +962.5 / +1275.6 ps | +17.9 / +20.2 ps | 0 |

Full-size synthesis of `lst_top` (`make synth`, default build, ASAP7, WC
corner at 2.78 ns, before placement, data pins only, reset arcs cut) gives
these figures per unit. Each unit keeps one level of hierarchy so that the
report can name it. The run took 2 hours 3 minutes, nearly all of it in ABC
mapping one unit after another. It was made on the landed tree except for
one later edit, which selects a store table slot with a mux instead of a
multiplied index and computes the same function.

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

Before the encoder lanes, the shared store lookup, the store's register-file
tables and the third dedup buffer, the same run gave 1,960,683 cells and
+433.2 ps. The six stores then held their tables in flops (890,907 cells),
and the single-lane expand of both engines came to 117,397 cells.

Per-unit synthesis at the layout sizes (`make synth-unit-<unit>`), before
the encoder lanes, gave +1163.9 ps (pse), +1177.8 ps (align), +1214.6 ps
(coinc), +704.4 ps (project) and +785.0 ps (store). lst_expand with shared
bin reads gives +502.5 ps at 76,172 cells.

Proofs (`make formal`), each at the `CFG_FORMAL` sizes (two lanes, 8
candidates). The completion proofs cut every multiplier to a free value and
give the other engine's readers free requests. From the progress bound, an
uncut event ends within (G + 1)(3 + 2S + 8R + 2Y + 31I + X + P) cycles of its
start, with G = 8, S seed hits, R roads, Y replay steps, I items into
projection and X and P the hits returned to the lanes and to projection. The
emission bound E of the top-level checker is the dedup trailer time at the
candidate cap plus the fitter's latency, 16 + 4 + 2 x 128 + 5 = 281 cycles
(134 in the minimal build), and a run that exceeds it fails. The same bounds
run as concurrent assertions in every top-level run
(`dv/formal/complete/lst_complete_bind.sv`, `dv/formal/dedup/lst_dedup_emit_check.sv`).

| Proof | Property | Result |
|---|---|---|
| pse | each set road reported exactly once, in ascending order, across halts and stalls | proved, unbounded (abc pdr) |
| shifter | the shifter equals a behavioral shift | proved, unbounded (abc pdr) |
| store, fill | buffers, chains, head and count tables and seed list match a shadow copy | proved, unbounded (k-induction, smtbmc bitwuzla) |
| store, read | every hit of a bin returned exactly once (16 bins, 8 hits, 3 readers) | proved, unbounded (k-induction, smtbmc bitwuzla), in 10 tasks by reader and bank |
| dedup, emission | the header leaves 4 cycles after the later end marker, or 2 after the previous trailer, and the trailer 2n + 5 cycles after the header (n + 3 without removal), for every n | proved, unbounded (k-induction, smtbmc yices), both builds |
| complete, engine cut | a running engine that is cut sends its end marker within 7 cycles | proved, unbounded (abc pdr), engines A and B |
| complete, engine progress | an uncut running engine never goes more than 8 cycles without a move (a read, a dispatch, a lane step, a store handshake or an output) | bounded, depth 36 (abc bmc3), engines A and B |
| complete, sequencer | a filled or cut head of the queue starts within H = max(B_E, E) cycles, and a filled event within Q(H + 1) - 1, for engines that end within B_E and an emission within E | proved, unbounded (abc pdr), at B_E = 6, E = 3 and at B_E = 3, E = 2 |
| evseq | the fill buffer and the processing buffer are never the same, with free inputs on six links | proved, unbounded (abc pdr) |

Mutants (`make mutants`, the rows of `dv/mutants/table.tsv`, drawn with
`dv/mutants/draw.py` and committed before their first run) run in CI.
`dv/mutants/lines.tsv` keeps each drawn line and the line before it, and
the runner finds a row again only from these two lines, in any file of the
row's unit. A row whose drawn line is gone, or whose fault does not build,
leaves the table, and a full run fails with fewer than 30 live rows. Every
survivor is given to eqy before a waiver counts. After the expand, engine
and dedup rewrites five rows left and a second draw added five, so 30 of 35
rows are live. In the last full run 28 of them were killed, eqy proved m26
equivalent, and m04 stays waived with its reason because eqy leaves it
undecided.

Coverage (`make coverage`) is collected in CI from the builds and runs of
`make test`, with the cover points of `dv/cover/lst_cover*.sv` bound into
both top-level builds, and must reach 90% of lines and branches and hit
every cover point. The exclusions, each printed with its reason, are the
macro simulation models, the package files and the assertion blocks.
Over every test it reaches 99.8% of lines (2,204 of 2,208) and 98.8% of
branches (883 of 894), and every cover point is hit, each encoder lane's
own. The lines and branches not reached are four `default:` arms of case
statements, the saturation branches of the expand and fit arithmetic, and
a dedup loop bound that is constant in both builds.

## Known issues

The known issues are the lines of `dv/known_issues.txt`, one per issue with
its reason. `make test` reads the lines that name a test run, and such a run
still runs and prints its result but does not fail the target.
