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
        engine A / B:  seed list -> lst_align -> lst_coinc -> [vector FIFO] -> lst_pse
                       -> [road FIFO] -> lst_expand -> [seed FIFO] -> lst_project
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
  for both charges, a halting priority sequence encoder, triplet forming with
  an R-z filter, seed parameters and projection.
- A pipelined linearized fit with 64 coefficient sets in two banks, a
  chi-square cut, duplicate removal and an output buffer of 384 tracks.
- Shadow tables that switch per event with an in-band table version.
- Builds: the default (fitter, R-z filter and duplicate removal) and the
  minimal (none of the three), chosen by one configuration struct.

The specification of the ports, words, arithmetic and registers is
`doc/interface.rst`. The design review is `doc/design_review.rst`. The C
register header is `sw/lst_regs.h`.

## Build and test

The test command, which `.ci/run` calls, is:

```
make lint elab test
```

- `make lint`: Verilator `-Wall` and slang on the default and minimal builds,
  with the waivers in `rtl/lint.vlt`.
- `make elab`: Yosys with `read_slang` checks the whole design for latches,
  combinational loops, undriven and multiply driven nets.
- `make test`: the unit testbenches under `dv/unit`, then the top-level runs
  under `dv/tb`. Each top-level case is generated at test time by the
  reference model in `dv/model` from a description in `dv/tests/cases`, and
  the model checks the observed words and counters after the run. Tests
  listed in `dv/known_issues.txt` still run and print their result but do not
  fail the target.

Outside CI:

- `make formal`: the SymbiYosys proofs under `dv/formal`.
- `make coverage`: line and branch coverage over every test, with the cover
  points of `dv/cover/lst_cover.sv`.
- `make mutants`: the one-line faults of `dv/mutants/table.tsv`, each run
  against its test on a copy of the tree.
- `make pnr`: lst_align, lst_coinc, lst_pse, lst_expand, lst_project and
  lst_store, one unit at a time through the OpenROAD flow on ASAP7 at 256
  bins and 64 roads (`CFG_LAYOUT`), because a whole engine is well past
  40,000 cells. `make synth` synthesizes the full-size `lst_top`. Both use
  `syn/`.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, Verible,
Python 3 with NumPy, and the OpenROAD flow scripts for `syn/`.

## Results

Each figure names the target that measured it. Targets are those of the
requirements.

| Figure | Target | Measured | Where |
|---|---|---|---|
| Generated tracks inside the map, crossing all six layers, reported | at least 97% | 99.99% (36,857 of 36,861) | `make test`, top/sample_2000 |
| Tracks above 2 GeV/c crossing all six layers, reported | | 99.76% | `make test`, top/sample_2000 |
| Fake rate | printed | 0.0001 | `make test`, top/sample_2000 |
| Fitted parameters within one LSB of the double-precision fit | 99.9% of tracks | 100% | `make test`, top/sample_2000 |
| Events of the 2,000-event sample cut | none | 45 | `make test`, top/sample_2000 |
| Seed hits per loop cycle, engine A / B | at least 0.95 | 0.41 / 0.78 | `make test`, top/sample_2000 |
| Encoder rate, single roads back to back | | 1.000 vectors per cycle | `make test`, pse |
| Store hits per cycle per reader, one reader or separate banks | | 1.000 | `make test`, store |
| Expand roads per cycle with one hit per bin, triplets per cycle otherwise | one road, one triplet | 0.966, 0.977 | `make test`, expand |
| Egress idle output cycles, back-to-back 20-track events | | 0 | `make test`, egress |
| Fit, worst parameter error against double precision | one LSB | 0.50 LSB | `make test`, fit |
| Dedup emission of 128 candidates | | 262 cycles | `make test`, dedup |

Layout and timing at `CFG_LAYOUT`, ASAP7, 2.78 ns, corners WC and BC:

| Unit | Run | Cells | Setup slack WC / BC | Hold slack WC / BC | Router DRC |
|---|---|---|---|---|---|
| lst_pse | `make pnr-unit-pse` | 1,704 | +981.7 / +1213.2 ps | +3.6 / +15.4 ps | 0 |
| lst_align | `make pnr-unit-align` | 7,724 | +962.5 / +1275.6 ps | +17.9 / +20.2 ps | 0 |

Post-synthesis, before placement and without wire load (`make
synth-unit-<unit>`), the worst setup slack at WC was +1163.9 ps (pse), +1177.8
ps (align), +1214.6 ps (coinc), +642.7 ps (expand, measured before its replay was widened to two Y hits
per cycle),
+704.4 ps (project) and +785.0 ps (store).

Proofs (`make formal`), each at the `CFG_FORMAL` sizes:

| Proof | Property | Result |
|---|---|---|
| pse | each set road reported exactly once, in ascending order, across halts and stalls | proved, unbounded (abc pdr) |
| shifter | the shifter equals a behavioral shift | proved, unbounded (abc pdr) |
| store, fill | buffers, chains and seed list match a shadow copy | proved, unbounded (k-induction) |
| store, read | every hit of a bin returned exactly once (16 bins, 8 hits) | bounded, depth 11 |
| evseq | the fill buffer and the processing buffer are never the same, with free inputs on six links | proved, unbounded (abc pdr) |

Mutants (`make mutants`, the 30 rows of `dv/mutants/table.tsv`, drawn with
`dv/mutants/draw.py` and committed before the run): 28 killed by their unit
tests, 2 survived and are waived as equivalent by reasoning, each with its
reason in the table. Neither waiver was proved with eqy.

Coverage (`make coverage`, run once during development on an earlier tree):
99.6% of lines and 98.1% of branches, with assertion-only code excluded; 11
of 13 cover points hit.

## Known issues

- Heavy events take longer than the 216-cycle period in the engines, so 45
  of the 2,000 sample events and one of the ten events of top/curved_10 are
  cut. The cut events match the model under their trailers' prefixes. The
  causes measured at the top level are the one-hit-per-cycle store reads in
  expand, one road per cycle out of the encoder, the pipeline tail of about
  40 cycles, and the start rule, under which the engines drain between
  events. The six top-level runs concerned are listed in
  `dv/known_issues.txt`.
- The loop rate is 0.41 (engine A) and 0.78 (engine B) seed hits per loop
  cycle against the target of 0.95, because expand backpressure fills the
  vector FIFO. The loop counter also includes about five cycles of pipeline
  latency, which alone limits a 48-hit loop to 0.92.
- The sample's map fires more fake roads than the architecture estimated:
  the model counts about 116 roads and 149 triplets per event for engine A
  (1.5 fake roads per seed hit) and 67 roads and 88 triplets for engine B.
- Dedup emission takes about 2n + 6 cycles for n candidates, 262 cycles at
  the candidate cap, so an event at the cap delays the next start.
- The engine unit test fails on some seeds other than the one CI runs
  (assertion `a_start_when_idle`, seeds 9, 11 and 14); the cause is not yet
  found.
- `make pnr` has routed lst_pse and lst_align only. The lst_coinc run was
  stopped during detailed routing, and lst_expand, lst_project and lst_store
  were not run. `make synth` of the full-size top was not run. The macro
  Liberty files have one typical view, so macros are timed alike at both
  corners.
- The shifter proof holds at the formal size only; at 512 bins it did not
  converge and full size is covered by simulation. The store read proof is
  bounded at depth 11. The proof that every event completes within its
  budget plus a stated bound is not written.
- Coverage and mutants are not yet part of CI. Coverage misses the cover
  points for an output-full drop and an event dropped whole, because no test
  fills the 384-row output buffer.
- The minimal build is linted and elaborated, and the fit, dedup and egress
  tests run it, but no top-level run uses it.
- `.ci/run` took about 8 to 10 minutes on eight cores; on two cores the test
  target will take well over the aim of ten minutes.
- The directed sequence of a full, an empty and a light event at the event
  period (design review R3) is not yet a test.
