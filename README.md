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
- Double-buffered binned hit stores in ASAP7 SRAM macros, banked by bin
  parity and shared by both engines one hit at a time.
- Two seeding engines (A on layers 1 to 3, B on layers 4 to 6) with
  logarithmic-shifter alignment, a programmable OR-AND road map of 64 entries
  for both charges, and four encoder lanes, each a halting priority sequence
  encoder with its own triplet forming (bin reads shared by the roads of a
  seed hit), R-z filter and seed parameters, ahead of one projection stage.
- A pipelined linearized fit with 64 coefficient sets in two banks, a
  chi-square cut, duplicate removal over three event buffers that restores
  seed order, and an output buffer of 384 tracks.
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

`make elab` runs alone because it needs about 11 GB of memory.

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
  `dv/cover/lst_cover.sv`. It fails under 90% or on a missed cover point.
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
| Start to release, mean / max, engine A | | 134.9 / 221 cycles | 134.9 / 217 cycles | `make test` |
| Start to release, mean / max, engine B | | 136.3 / 217 cycles | 136.3 / 218 cycles | `make test` |
| Fill to start, mean / max | | 2.0 / 4 cycles | 2.0 / 5 cycles | `make test` |
| Bank busy fraction, layers 1 to 6 (even / odd bins) | | 0.56/0.57, 0.49/0.49, 0.13/0.13, 0.35/0.35, 0.30/0.31, 0.12/0.12 | same | `make test` |

The minimal build (no fitter, R-z filter or duplicate removal) on the first
200 events of the sample (top_minimal/sample_200) reaches a loop rate of
0.989 / 1.000, but without the R-z filter every triplet goes through
projection at one per cycle. Start to release is 216.6 / 213.8 cycles on
average (448 / 394 at most), 198 of 200 events are cut, 71.4% of the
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

Post-synthesis, before placement and without wire load (`make
synth-unit-<unit>`), the worst setup slack at WC was +1163.9 ps (pse),
+1177.8 ps (align), +1214.6 ps (coinc), +704.4 ps (project) and +785.0 ps
(store), each measured before the encoder lanes. lst_expand with shared bin
reads gives +502.5 ps at 76,172 cells. `make synth` of the full-size top did
not finish in this landing.

Proofs (`make formal`), each at the `CFG_FORMAL` sizes (two lanes). The
completion proofs cut every multiplier to a free value and give the other
engine's readers free requests. From the progress bound, an uncut event ends
within (G + 1)(3 + 2S + 8R + 2Y + 31I + X + P) cycles of its start, with G =
8, S seed hits, R roads, Y replay steps, I items into projection and X and P
the hits returned to the lanes and to projection. The same bounds run as
concurrent assertions in every top-level run
(`dv/formal/complete/lst_complete_bind.sv`).

| Proof | Property | Result |
|---|---|---|
| pse | each set road reported exactly once, in ascending order, across halts and stalls | proved, unbounded (abc pdr) |
| shifter | the shifter equals a behavioral shift | proved, unbounded (abc pdr) |
| store, fill | buffers, chains and seed list match a shadow copy | proved, unbounded (k-induction) |
| store, read | every hit of a bin returned exactly once (16 bins, 8 hits, 3 readers) | bounded, depth 8 (abc bmc3); its strengthening invariants, one task per reader and bank, proved unbounded (k-induction) |
| complete, engine cut | a running engine that is cut sends its end marker within 7 cycles | proved, unbounded (abc pdr), engines A and B |
| complete, engine progress | an uncut running engine never goes more than 8 cycles without a move (a read, a dispatch, a lane step, a store handshake or an output) | bounded, depth 36 (abc bmc3), engines A and B |
| complete, sequencer | a filled or cut head of the queue starts within H = max(B_E, E) cycles, and a filled event within Q(H + 1) - 1, for engines that end within B_E and an emission within E | proved, unbounded (abc pdr), at B_E = 6, E = 3 and at B_E = 3, E = 2 |
| evseq | the fill buffer and the processing buffer are never the same, with free inputs on six links | proved, unbounded (abc pdr) |

Mutants (`make mutants`, the rows of `dv/mutants/table.tsv`, drawn with
`dv/mutants/draw.py` and committed before their first run) run in CI. A row
whose line has moved is found again by its drawn text, and a row whose text
is gone leaves the table. On the tree before the encoder lanes, 28 of 30
were killed and 2 were waived as equivalent by reasoning, each with its
reason in the table. The two waived rows are now given to eqy.

Coverage (`make coverage`) is collected in CI from the builds and runs of
`make test` and must reach 90% of lines and branches, with every exclusion
and its reason printed, and hit every cover point of `dv/cover/lst_cover.sv`.

## Known issues

- top/sample_2000_spread cuts one of its 2,000 events. When every link
  spreads its event over the period, the event fills late, and a heavy
  event's expand reads wait on the banks of layers 1 and 2 past the window
  (engine A's lanes read 315 hits of those layers for the cut event). The
  lanes took the sample from 45 cut events to none and the spread run to
  one. Further work would deepen the expand read queue or give the layer 1
  and 2 stores more read bandwidth.
- The minimal build misses the period on the sample. Without the R-z filter
  every triplet reaches projection at one per cycle (up to about 280 per
  event on engine A), so 198 of 200 events of top_minimal/sample_200 and 8 of
  10 of top_minimal/curved_10 are cut. The cut events match the model under
  their trailers' prefixes. The fix would be a projection stage with more
  than one triplet per cycle in the minimal build.
- With encoder lanes, which candidate finds a full candidate buffer depends
  on timing, so the prefix of such an event is at most the seed-order one
  and is taken from the trailer. Nothing checks that it is not lower than
  it needs to be.
- The expand lanes are large. Each lane holds per-seed-hit bin tables and a
  12-deep road queue, about 22,600 more cells than the single-lane expand,
  and dedup's third event buffer adds about 73,000 cells. The store and
  dedup changes also raise `make elab` to about 11 GB of memory.
- The one-road-per-cycle rate of expand is measured with a store latency of
  3 cycles and no stalls. Under store contention its 12-deep road queue
  covers a round trip of about 11 cycles.
- `make pnr` has routed lst_pse and lst_align only. The lst_coinc layout
  (`make pnr-unit-coinc`) ended detailed routing with 10,095 violations,
  and a second run after a change to the slice select was killed during
  detailed routing at 7.5 GB, on a machine shared with other builds.
  lst_expand, lst_project and lst_store were not run. The macro Liberty files have one typical view,
  so macros are timed alike at both corners.
- The shifter proof holds at the formal size only; at 512 bins it did not
  converge and full size is covered by simulation.
- The completion bound is proved only in parts. The cut bound and the
  sequencer's start bounds are unbounded proofs, but the engine's progress
  bound is bounded at depth 36, which does not reach the bound of a whole
  event, and the sequencer bounds are proved at small engine and emission
  bounds only. The emission bound E of the top-level checker (300 cycles)
  is taken from dedup's stated 2n + 5 cycles at the candidate cap, not
  proved.
- The store read proof is bounded at depth 8, down from depth 11 with two
  readers. With three readers neither k-induction on the whole property nor
  a depth of 11 finished within the 20-minute limit then set for `make formal` (depth
  7 took about 7 minutes with smtbmc). Its per-reader and per-bank
  invariants are proved unbounded.
- `make synth` of the full-size top was started but had not finished
  mapping after three and a half hours on the shared machine, so no
  full-size synthesis figure is given.
- Several mutant rows point at lines of expand, engine and dedup that the
  lane change rewrote. They leave the table by its rule (`make mutants`
  prints which), and no new draw on the new files has been made yet, so
  fewer than 30 rows run.
- Coverage misses the cover points of the minimal build, because they are
  bound only into the default top-level build.
