Sign-off notes
==============

We sign off the block with the proofs, mutants and coverage that CI runs,
and outside CI with unit layouts at reduced sizes, full-size synthesis and a
gate-level test of two reduced tops. Each figure below names the make target
that prints it. The README gives the summary.

Proofs
------

The proofs run at the ``CFG_FORMAL`` sizes (16 bins, 8 roads, 8 hits, 8
candidates, two lanes), each task a make job of its own with a 30-minute
limit (``make formal``).

.. list-table:: Proofs named by the requirements
   :header-rows: 1
   :widths: 46 24 30

   * - Property
     - Task
     - Result
   * - lst_pse reports each set road exactly once, in ascending order,
       across halts and stalls
     - pse/pse
     - proved, unbounded (abc pdr)
   * - A 16-bin, 8-hit store returns every hit of a bin exactly once (3
       readers on 2 copies, one a projection reader with two-hit responses),
       and a reader that keeps asking gets a lookup port and each bank within
       R - 1 cycles for R readers on its copy
     - store/store:read_shape, read_turn, read_r0 to read_r2b1 (11 tasks)
     - proved, unbounded (k-induction, smtbmc bitwuzla); read_turn rests on
       a checker bound into lst_rr_arb with two steps of induction
   * - The fill buffer and the processing buffer are never the same, nor
       is the buffer of the store's write stage a cycle after a fill, with
       free inputs on six links
     - evseq/evseq
     - proved, unbounded (abc pdr)
   * - A running engine that is cut sends its end marker within 7 cycles
     - complete/complete:engine_a_cut, engine_b_cut and both with
       _two_ways
     - proved, unbounded (abc pdr)
   * - An uncut running engine never goes more than 8 cycles without a move
     - complete/complete:engine_a_gap, engine_b_gap and both with _two_ways
     - bounded, depth 36 (abc bmc3)
   * - A filled or cut head of the queue starts within H = max(B_E, E)
       cycles, and a filled event within Q(H + 1) - 1
     - complete/complete:evseq_head, evseq_wait
     - proved, unbounded (abc pdr), at B_E = 6, E = 3 and at B_E = 3, E = 2
   * - The shifter equals a behavioral shift
     - shifter/shifter
     - proved, unbounded (abc pdr), at 16 bins

From the progress bound, an uncut event ends within
(G + 1)(3 + 2S + 8R + 2Y + 33I + X + P) cycles of its start, with G = 8, S
seed hits, R roads, Y replay steps, I items into projection and X and P the
hits returned to the lanes and to projection. The emission bound E of the
top-level checker is the dedup trailer time at the candidate cap plus the
fitter's latency, 16 + 4 + 2 x 128 + 5 = 281 cycles (134 in the minimal
build). The same bounds run as concurrent assertions in every top-level run
(``dv/formal/complete/lst_complete_bind.sv``,
``dv/formal/dedup/lst_dedup_emit_check.sv``).

.. list-table:: Further proofs
   :header-rows: 1
   :widths: 20 56 24

   * - Task
     - Property
     - Result
   * - store/store:fill
     - buffers, chains, head and count tables and seed list of every read
       copy match a shadow copy (5 readers on 2 copies)
     - proved, unbounded (k-induction, smtbmc bitwuzla)
   * - dedup/dedup:emit, emit_keep_all
     - the header leaves 4 cycles after the later end marker, or 2 after the
       previous trailer, and the trailer 2n + 5 cycles after the header (n +
       3 without removal), for every n
     - proved, unbounded (k-induction, smtbmc yices), both builds
   * - dedup/dedup:emit_cover
     - the emission checker's cases are reachable in the default build: the
       trailer of an event with two candidates, of an empty event, and a
       header held back until 2 cycles after the previous trailer
     - every cover reached (smtbmc yices, cover mode, depth 24)
   * - dedup/dedup:order
     - each entry's output position equals the number of stored entries
       ahead of it by (engine, seed index, item number), and the emitting
       event's entries leave in that order
     - proved, unbounded (k-induction, smtbmc yices), at 4 candidates a
       buffer
   * - ways/ways:one, two, four
     - every item taken from a lane enters exactly one way, each way takes
       at most one item a cycle and exactly the item its lane offered, and
       every item reaches the projection input of its way once and
       unchanged, for lanes that keep the lane contract
     - proved, unbounded (k-induction, smtbmc bitwuzla), engine A, every
       cover reached at two ways (two_cover)
   * - ways/lanes:a_one, a_two, b_two
     - the lane contract, the properties of the previous row and completion
       on the real lanes
     - bounded, depth 32 (abc bmc3)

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
the limit, and its prefix then stops at or below that seed hit. The
item-limit properties are reached only in the engine unit test.

The engine completion proofs and the way proofs on the real lanes give the
other engine's readers free requests and cut two kinds of logic to values
that are free in every cycle:

- every multiplier (the aligned bases, the R-z products, the seed parameters
  and the projection's partial products), because a free product stands for
  any hit, table or seed and the multipliers would otherwise fill the
  solver;
- the projection's carry-save sums (``phi_part`` and ``z_part`` of every
  layer and way), because with free products they are free anyway.

A cut value can take its real value in every cycle, so every trace of the
design is also a trace of the cut model. A cut can add a failure but cannot
hide one. The arithmetic behind the cuts is checked in simulation, by the
prediction assertion of lst_project_way against the plain sum of products and
by the model's expected tracks in the top-level tests. The way proof with
free lanes also cuts the lane outputs, the flush and the projection's input
ready, and assumes the lane contract in place of the harness assumptions. Its
covers show that the contract does not rule out the cases they name, but not
that the real lanes reach them.

Top-level checks
----------------

Each top-level case is generated at test time by the reference model in
``dv/model`` from a description in ``dv/tests/cases``, and the model checks
the observed words and counters after the run. Under backpressure an event
may be missing from the output only where the rows that earlier events still
held once it was ready allow a drop, and every such event must be counted in
``TOT_DROPPED``. A track dropped by a full output buffer is held to the same
rows. The model check also has these rules:

- Every case names in ``shows`` the faults it exists for (a cut, a full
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
so (``no_output`` in its ``tb`` settings), and it watches the output for
2,000 cycles after the last expected event, so any later word fails the run.
Each sink or source setting of a run must have acted on it, and the hold
around a mid-run reset must have lasted the cycles asked and met an offered
word. Every number in a case file or run argument must parse whole. The loop
rate comes from a seed loop trace (``dv/tb/tb_loop_trace.sv``), which times
each event's loop from the hand-off between coincidence and the lanes. Each
uncut event's end marker, ``EV_LOOP`` and ``TOT_LOOP`` must agree with it.

The unit test ``regs`` compares the register tables of ``doc/interface.rst``
with ``sw/lst_regs.h`` (addresses, fields, reset values and array sizes) and
then checks every APB address of the register block against those tables.
The engine unit test runs on ten seeds, with engines A and B at one
projection way and at the minimal build's six, and with the way checks of
``dv/formal/ways/lst_way_check.sv`` bound in. The unit test ``project_way``
runs one way alone and checks the clipped read set of every item and layer
against its own reference.

.. list-table:: Unit figures, each printed in ``build/test/<unit>/<run>.log`` by ``make test``
   :header-rows: 1
   :widths: 50 14 24 12

   * - Unit figure
     - Target
     - Measured
     - Run
   * - Encoder rate, single roads back to back
     -
     - 1.000 vectors per cycle
     - pse
   * - Expand against two lst_store units, back-to-back roads with one hit
       per bin, steady state
     - one road per cycle
     - 1.000 roads per cycle (0.959 over the whole phase)
     - expand
   * - Expand, triplets formed per cycle otherwise
     - up to two
     - 2.000
     - expand
   * - Seed-parameter stage, items per cycle and way
     - one
     - 1.000, with one way stalled for 200 cycles while the others run
     - expand_par
   * - Projection with every triplet dropped under the minimum hit count,
       six ways
     -
     - 240 triplets in 40 cycles
     - project
   * - Projection, one way, 240 items with one layer's reads long
     -
     - 240 results in 398 cycles
     - project
   * - Store hits per cycle, one reader alone on alternating banks
     -
     - 1.000
     - store
   * - Store hits per cycle, one projection reader alone on K/K-1 pairs
     - two
     - 2.000
     - store
   * - Hits a layer search takes per busy cycle from two-hit responses
     - two
     - 2.00
     - project_way
   * - Egress idle output cycles, 12 back-to-back 20-track events
     -
     - 0
     - egress
   * - Fit, worst parameter error against double precision
     - one LSB
     - 0.50 LSB
     - fit
   * - Dedup emission of 128 candidates, header to trailer
     -
     - 261 cycles (131 without removal)
     - dedup
   * - Dedup starts delayed, 300 sample-like events at the period
     - none
     - 0
     - dedup

Mutants
-------

Only the rows of ``dv/mutants/table.tsv`` count toward the 30 of the
requirements. They were drawn with ``dv/mutants/draw.py`` (shuf on a byte
stream fixed by the seed, half of the live rows in control logic) and
committed before their first run. The rows of ``dv/mutants/placed.tsv``
were placed by hand on logic written after the draws.

``dv/mutants/lines.tsv`` keeps each row's line and the line before it, and
the runner finds a row again only from these two lines, in any file of the
row's unit. A drawn row whose line is gone, or whose fault does not build,
leaves the table, and a full run fails with fewer than 30 live drawn rows.
A placed row that can no longer be placed fails the run. Every survivor is
given to eqy before a waiver counts. A row runs only after its test has
passed unchanged. A failing run (an assertion, a mismatch or the
testbench's watchdog) kills the row, and a run that reaches the time limit
or is ended by SIGKILL fails the row instead. As ``make test`` does, the
runner leaves out the runs that ``dv/known_issues.txt`` names.

The table has 37 drawn rows (m01 to m37). The runner finds no line for m02,
m10, m16, m19, m20, m22 and m23, which are gone after the dedup, expand,
engine and projection way rewrites, so 30 drawn rows are live, the least that
a full run accepts. In the timed CI run 28 of them were killed, m26 was
proved equivalent by eqy and m04 stays waived, with its reason in the table.

The placed rows p21 to p36 are deliberate test bugs, not faults of the
design. Rows p21 to p29 are applied to a copy of the bench, a case file,
the output monitor or the model check, and each shows that one check of the
testbench itself fails: a run that sees no event, the closed output window, the strict parse of a
case, the hold around a reset, the sink and source settings, and the
completion bound. p28 halves the default build's bound term A, which fails
events 25 and 34 of top/bound_skip, and p29 counts the bound of
top/bound_refused from the refused header of the cutting tag instead of the
last one.

Rows p30 to p36 show that the checks of a store copy with one reader, the
table lookup rule of every copy and the read checks of the layer search's
checker can fail. The first four change a copy of lst_store_copy and run
against the store bench, the last three change the store model of the
projection way bench. Each is killed by the check below.

Row p37 drops the layer term of the unconfirmed-owner rule in lst_evseq, so
that a header from the owner's opening layer also takes the buffer at any
distance. Of the 40 evseq runs, only evseq/opener_resync failed on a copy
with this fault.
Rows p01 to p37 were all killed in the timed CI run.

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Row
     - Test bug
     - First failing check
   * - p30
     - a lone reader's bank grant withheld every other cycle, which leaves
       the data right
     - a_turn_bound
   * - p31
     - a lone reader's lookup takes the port of a bank it does not need
     - a_alone_lookup
   * - p32
     - copies other than copy 0 look up the table of the buffer being filled
     - a_table_lookup_written, on copy 1
   * - p33
     - a bank reads at the address of the reader's other bank
     - a_alone_bank
   * - p34
     - a pair read returns bin K twice in place of bins K and K-1
     - a_rsp_hit_once
   * - p35
     - a read ends when either bank is done, so its other hits go to the
       next read
     - a_rsp_hit_of_bin
   * - p36
     - a pair read that arrives while another is queued leaves out bin K-1
     - a_rsp_bin_whole

Coverage
--------

Coverage is collected from the builds and runs of ``make test``, with the
cover points of ``dv/cover/lst_cover*.sv`` bound into every top-level build.
The exclusions, each printed with its reason by ``make coverage``, are the
macro simulation models, the package files, the assertion blocks and the
elaboration-time functions of lst_store. Among the cover points hit are a
projection response with a hit of each bank, each encoder lane's own, both
read copies of a bank serving at once, ways of both engines reading at once,
two items dealt in one cycle, a seed hit's items in two ways and a way
stalled while another moves.

The timed CI run gave 99.9% of lines (2,688 of 2,692) and 98.6% of branches
(1,070 of 1,085) over the runs of all five builds and the unit tests, with
every cover point hit.

Layout
------

``make pnr-unit-<unit>`` runs the OpenROAD flow at ``CFG_LAYOUT`` (256 bins,
64 roads), ASAP7, 360 MHz (2.7778 ns period in ``syn/lst.sdc``), corners WC
and BC, to routing and the checks of ``syn/pnr_check.tcl``. ``make pnr``
runs every unit one after another; it has not been run as a whole. A whole
engine is well past 40,000 cells, so the block is laid out unit by unit.
Each layout top (``syn/lst_*_layout.sv``) holds the unit's wide, slowly
changing inputs (engine table, map, coefficients, bitmaps) in flops written
32 bits or one entry at a time, as the engine's table register and the
store's bitmap flops hold them in the design, so that the unit is placed
with its real fan-in.
Routing takes ``PNR_ROUTE_CORES`` threads (2), because the detailed router
builds a routing graph for every thread.

The rows run at 2.78 ns (359.7 MHz) were made before the SDC was set to
360 MHz exactly. They have not yet been run at 2.7778 ns and count as a miss
of the 360 MHz clock until they are (pnr/period in the known issues). The
layer search, lst_pse, lst_align and lst_coinc were laid out again at
2.7778 ns, with the two routing threads and beside other work, and the peak
memory of each is that of detailed routing.

.. list-table:: Unit layouts (``make pnr-unit-<unit>``)
   :header-rows: 1
   :widths: 20 12 8 14 14 6 8 18

   * - Unit
     - Period
     - Cells
     - Setup slack WC / BC
     - Hold slack WC / BC
     - Router DRC
     - Peak memory
     - Result
   * - lst_pse
     - 2.7778 ns (360 MHz)
     - 1,416
     - +1021.9 / +1231.0 ps
     - +57.7 / +41.5 ps
     - 0
     - 1.6 GB
     - pass, tables in flops, port delays on the unit's own tree,
       5 minutes
   * - lst_align
     - 2.7778 ns (360 MHz)
     - 10,478
     - +949.5 / +1302.6 ps
     - +40.2 / +34.3 ps
     - 0
     - 3.6 GB
     - pass, tables in flops, port delays on the unit's own tree,
       22 minutes
   * - lst_coinc
     - 2.7778 ns (360 MHz)
     - 22,482
     - +1250.7 / +1335.7 ps
     - +46.3 / +40.6 ps
     - 0
     - 7.7 GB
     - pass, map in flops, port delays on the unit's own tree, 65 minutes
   * - lst_expand_par
     - 2.78 ns, not yet run at 2.7778 ns
     - 28,256
     - +877.1 / +1150.3 ps
     - +72.7 / +28.1 ps
     - 0
     - 8.2 GB
     - pass
   * - lst_store, 8 readers on 2 copies
     - 2.78 ns, not yet run at 2.7778 ns
     - 36,662
     - +344.6 / +855.0 ps
     - +81.7 / **-5.8** ps
     - 0
     - 14.5 GB
     - fail, hold at BC, on the store before the two-hit reads
   * - lst_store, 10 readers on 3 copies
     - 2.78 ns, not yet run at 2.7778 ns
     - 38,365
     - +217.1 ps after global routing (WC)
     - no violation at the 20 ps margin after global routing
     - 7,551 part way
     - 16.4 GB
     - not finished, stopped in detailed routing, with the port delays
       from the ideal clock edge
   * - lst_expand
     - 2.78 ns, not yet run at 2.7778 ns
     -
     -
     -
     -
     -
     - not finished, stopped in detailed routing by the out-of-memory killer
   * - lst_project_search, one layer search, functional pins only
     - 2.7778 ns (360 MHz)
     - 6,869
     - +603.3 / +1420.4 ps
     - +30.7 / +28.1 ps
     - 0
     - 2.9 GB
     - pass, port delays on the unit's own tree, 49 minutes
   * - lst_project_way, three searches as macros
     - 2.78 ns, not yet run at 2.7778 ns
     - 47,910
     -
     - **-216.8** ps after hold repair at CTS
     -
     - 1.1 GB
     - fail, hold repair at CTS reached its buffer limit
   * - lst_project, P = 1, three searches as macros
     - 2.78 ns, not yet run at 2.7778 ns
     - 50,750
     -
     - **-519.5** ps before and **-239.2** ps after hold repair at CTS
     -
     - 1.3 GB
     - fail, hold repair at CTS reached its buffer limit
   * - lst_project, P = 1, port delays on the unit's own tree
     - 2.78 ns, not yet run at 2.7778 ns
     - 50,750
     - +675.5 ps after CTS
     - +0.4 ps after CTS (BC), no hold buffer
     -
     - 1.0 GB
     - up to CTS only, on views of the search after its CTS

The projection way with its three layer searches is 58,647 cells flat
(``make synth-unit-project_way`` with the searches inline), so
``make pnr-unit-project_search`` lays out one search
(``syn/lst_project_search_layout.sv``, power grid and routing up to M5) and
writes its abstract (LEF, a Liberty view per corner and GDS).
``make pnr-unit-project_way`` and ``make pnr-unit-project`` depend on it and
place three searches per way as macros. The flow cannot black-box the
search, because yosys-slang refuses a black box with a type parameter, so
``syn/search_macro.tcl`` retypes each elaborated search to the macro's
Liberty cell and fails on any port width that differs.
``syn/pdn_search.tcl`` ties the macro's M5 power pins to the M6 stripes.
``LST_ABSTRACT_SOURCE=2_floorplan`` or ``3_place`` gives early views for a
quick check, and ``make floorplan-unit-<unit>`` stops after the floorplan.

The pse and align runs hold their tables in flops, the coinc run its map
and the expand_par run its seed coefficients.

The store run at 10 readers on 3 copies was made with the port delays
timed from the ideal edge. Before clock tree synthesis 3,295 endpoints
missed hold, worst -308.0 ps, on paths from input ports such as the pair
readers' hold flops, and the repair fixed them with 5,864 buffers. It was
stopped in detailed routing with 10,193 violations after the first pass, so
it has no sign-off figures.

The store run at 8 readers on 2 copies missed hold at BC by 5.8 ps on five
paths from the write address and data flops into the register-file macros of
the read copies, whose clock pins sit about 70 ps later in the clock tree and
whose one Liberty view asks 50 ps of hold at both corners. The flow repaired
hold to 0 ps before routing and the route added the rest, so
``syn/config.mk`` aims the store's hold repair 20 ps past zero
(``HOLD_SLACK_MARGIN``).

In the projection way and lst_project every failing hold endpoint is a flop
or macro pin fed from an input port: the flops that stand in for the engine
tables and bitmaps, the read response and seed queues of the layout tops,
and the asynchronous reset pins. The clock network latency across the
220 um outline of lst_project is 279 to 624 ps at WC, while an input's
minimum delay (40 ps) is timed from the ideal clock edge. The layout tops
queue the read responses and the seeds in flops (``lst_fifo``), as the
store readers and the engine's seed queue hold them in the design. The
unit layouts now refer their port delays to the clock pin of one of their
own flops, place ``clk`` at the middle of the bottom edge and build the
tree across the macros (Clock tree and port delays, below). Of the runs in
the table, only those marked as on the unit's own tree were made so, and the
others timed their port delays from the ideal clock edge.

Clock tree and port delays
--------------------------

A unit layout has one clock, ``clk``, which TritonCTS buffers from the clock
pin to every flop and macro clock pin. In the chip a unit's neighbours are
leaves of the same tree. Where a neighbour's launching flop is clocked at the
same time as the flop to which the unit refers its port delays (see
Setting), the figure that matters at a unit boundary is the skew between the
unit's own sinks, not their insertion delay.

We studied the tree on ``lst_project`` (three layer searches and four
register files as macros, 5,533 flops, a 234 um square die). The searches
were read as views of a search layout taken after its own CTS, whose clock
pin carries an insertion delay of 123 to 154 ps at WC in the Liberty view.
Every figure of this section was taken at 2.78 ns and has not yet been run
at 2.7778 ns.

Cause
~~~~~

The earlier figure of 279 to 624 ps was read from ``report_clock_latency``
without ``-scenes``. That command gives the least latency over both corners
and the greatest, so it set a BC minimum against a WC maximum. Per corner,
the same kind of tree gives the following.

.. list-table:: Latency at the sinks before the change (rising edge)
   :header-rows: 1

   * - Sinks
     - WC
     - BC
   * - All, ``report_clock_latency``
     - 420.2 to 570.8 ps
     - 278.1 to 413.4 ps
   * - 5,533 flops
     - 445.5 to 570.8 ps
     - 278.1 to 380.6 ps
   * - Layer-search clock pins
     - 382.1 to 431.4 ps
     - 258.0 to 296.4 ps
   * - Register-file clock pins
     - 437.6 to 479.5 ps
     - 302.2 to 331.5 ps

The layer-search pins should sit early by the search's own insertion delay,
and TritonCTS places them so by default. The spread that remains has three
sources:

- The input ports were timed from the ideal edge, so every input path had to
  cover the full insertion delay of 420 to 570 ps before hold was met. This
  is the -519.5 ps hold miss of the first ``lst_project`` run, and the reason
  that hold repair ran into the buffer limit.
- The IO placer put ``clk`` on the left edge. The trunk from there to the
  root of the tree costs about 110 ps at WC before the first branch.
- The tree is routed around the macros. The sinks in the channels between
  them, such as the bitmap flops next to the searches and the output
  register below them, came 30 ps later than the rest.

Most of the delay is wire, because the clock nets are estimated with the
clock wire RC of the platform (51 ohm/um). Smaller sink clusters (20 um, 10
sinks), a buffer every 60 um and ``-balance_levels`` did not help.

.. list-table:: CTS trials on the same placement (flops at WC, after detailed placement)
   :header-rows: 1

   * - Setting
     - Flops
     - Search pins
     - Register-file pins
   * - Flow default, ``clk`` on the left edge
     - 446.5 to 569.0 ps
     - 372.4 to 433.0 ps
     - 415.7 to 476.7 ps
   * - ``-no_obstruction_aware``
     - 442.7 to 540.3 ps
     - 396.7 to 457.9 ps
     - 416.9 to 440.7 ps
   * - ``-no_obstruction_aware``, ``clk`` at the middle of the bottom edge
     - 336.6 to 434.3 ps
     - 271.2 to 332.3 ps
     - 291.3 to 315.2 ps

Setting
~~~~~~~

Every unit layout now takes the following from ``syn/config.mk``:

- ``CTS_ARGS`` adds ``-no_obstruction_aware`` to the flow's own arguments.
  Detailed placement moves the few clock buffers that land on a macro.
- ``PRE_IO_PLACEMENT_TCL`` runs ``syn/clock_pin.tcl``, which places ``clk``
  at the middle of the bottom edge before the IO placer places the other
  pins.
- ``syn/lst.sdc`` refers the port delays of a unit layout to the clock pin
  of one of its own flops (``-reference_pin``). The flop is the end of the
  shortest path from a data input other than ``rst_n``, so it is placed next
  to the ports. Macros are skipped, because a search pin is early by the
  search's insertion delay. The delay values stay as they were: a quarter of
  the period as maximum, 40 ps minimum on inputs and -20 ps minimum on
  outputs. Before CTS the clock is ideal, so the reference pin is too and
  synthesis, floorplan and placement see the same constraints as before.
  ``lst_top`` and its minimal and netlist builds keep the ideal edge.

With the reference, an input path misses hold only by the skew between the
reference flop and the capturing sink, which hold repair can cover, as long
as the neighbour's launching flop is clocked at the same time as the
reference flop. The unit layouts refer their port delays to one of their own
flops and have no clock uncertainty, so their hold slacks include no margin
for jitter or for skew between units.

Result on lst_project
~~~~~~~~~~~~~~~~~~~~~

We ran the flow's stages from synthesis to CTS, with hold repair, on
``lst_project`` with the setting above (50,750 cells, the same views of the
search). The SDC picked the clock pin of a bitmap table flop
(``u_tables.u_bitmap.q[544]``), whose latency is 377.3 ps at WC and 257.9 ps
at BC. The CTS stage took 133 s with a 1.0 GB peak.

.. list-table:: lst_project after CTS, at 2.78 ns, not yet run at 2.7778 ns
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Latency at WC, all sinks (rising edge)
     - 420.2 to 570.8 ps
     - 277.8 to 421.8 ps
   * - Latency at WC, flops
     - 445.5 to 570.8 ps
     - 336.9 to 421.8 ps
   * - Latency at BC, all sinks
     - 278.1 to 413.4 ps
     - 188.1 to 293.6 ps
   * - Clock buffers (registers, macros, delay)
     - 340, 7, 1
     - 341, 7, 2
   * - Hold before repair
     - -519.5 ps, 5,125 endpoints
     - no violation
   * - Hold buffers
     - 11,373, stopped at the buffer limit at -239.2 ps
     - 0
   * - Worst setup slack, both corners
     - not reached
     - +675.5 ps
   * - Worst hold slack, both corners
     - not reached
     - +0.4 ps

The "before" hold figures are those of the first ``lst_project`` run, which
read the search views of its finished layout. The search pins now sit at
271.1 to 332.3 ps at WC, so the searches' flops come at about 394 to 486 ps,
and the register-file pins at 291.3 to 315.1 ps.

The least hold slack (+0.4 ps at BC) is on the output register
(``out[142]``), whose leaf is 47 ps earlier than the reference flop. The
repair after global routing has to keep it, and no stage past CTS has been
run on this setting for lst_project. The layer search has since been laid
out to the end with it (table above), and its views now come from that
layout. No other unit has been routed with the setting.

Figures and how to obtain them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The latency must be taken with the clock propagated before the parasitics
are estimated. A database loaded afresh and estimated first leaves the
clock nets without wire, which gave 256 to 268 ps for the same flops. We
used these OpenSTA commands in the flow's ``run`` target
(``RUN_SCRIPT``):

.. code-block:: tcl

   source $::env(SCRIPTS_DIR)/load.tcl
   load_design 4_cts.odb 4_cts.sdc
   set_propagated_clock [all_clocks]
   estimate_parasitics -placement
   report_clock_latency -scenes WC
   report_clock_latency -scenes BC
   report_clock_skew -setup -scenes WC
   report_clock_skew -hold -scenes BC

The views of the search came from
``make floorplan-unit-project LST_ABSTRACT_SOURCE=4_cts``. The trials above
ran ``clock_tree_synthesis`` with the listed arguments on the
``3_place.odb`` of that build, outside the make targets. The run after the
change used the flow's ``place`` and ``cts`` targets in the same folder
(``build/syn/project_4_cts``), as ``make pnr-unit-project`` calls them,
and stopped after CTS.

Synthesis
---------

``make synth`` synthesizes the full-size ``lst_top`` of the default build
and ``make synth-unit-top_minimal`` that of the minimal build (ASAP7, WC
corner, before placement, data pins only, reset arcs cut). Each unit keeps
one level of hierarchy so that the report can name it.

Both runs were made at 360 MHz (2.7778 ns) on the current RTL, ``make
synth`` with ``make netlist-test`` beside it and ``make
synth-unit-top_minimal`` alone. Every ``make synth-unit-<unit>`` figure was
taken at 2.78 ns (359.7 MHz), before the SDC was set to 360 MHz exactly, and
counts as a miss of the 360 MHz clock until it is repeated (pnr/period).

.. list-table:: Full-size synthesis
   :header-rows: 1

   * - Build
     - Run
     - Period
     - Cells
     - Macros
     - Area
     - Worst setup slack WC
     - Wall time
     - Peak memory
   * - Default
     - ``make synth``
     - 2.7778 ns, current RTL
     - 1,609,727
     - 126
     - 257,987.3 um2
     - +363.8 ps, no failing endpoint
     - 1 h 5 min
     - 7.4 GB
   * - Minimal
     - ``make synth-unit-top_minimal``
     - 2.7778 ns, current RTL
     - 2,245,562
     - 238
     - 363,428.3 um2
     - +670.4 ps, no failing endpoint
     - 1 h 36 min
     - 10.1 GB


The default build per unit, with the instances of each unit summed (area
includes the macros):

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Macros
     - Area
     - Worst setup slack WC
   * - lst_ingest
     - 6
     - 7,256
     - 0
     - 979.3 um2
     - +638.0 ps
   * - lst_store
     - 6
     - 120,307
     - 68
     - 38,377.2 um2
     - +1166.7 ps
   * - lst_evseq
     - 1
     - 7,562
     - 0
     - 933.7 um2
     - +1006.7 ps
   * - lst_engine, own logic
     - 2
     - 84,342
     - 0
     - 11,853.3 um2
     - +1535.1 ps
   * - lst_align
     - 2
     - 26,058
     - 0
     - 2,913.7 um2
     - +1441.0 ps
   * - lst_coinc
     - 2
     - 142,187
     - 0
     - 13,660.7 um2
     - +1858.5 ps
   * - lst_pse
     - 8
     - 16,280
     - 0
     - 2,461.7 um2
     - +1921.4 ps
   * - lst_expand
     - 8
     - 489,904
     - 24
     - 71,636.3 um2
     - +1278.0 ps
   * - lst_expand_par
     - 2
     - 51,198
     - 0
     - 6,420.4 um2
     - +1281.8 ps
   * - lst_project
     - 2
     - 115,167
     - 8
     - 16,911.1 um2
     - +1601.1 ps
   * - lst_fit
     - 1
     - 300,521
     - 8
     - 51,696.3 um2
     - +674.9 ps
   * - lst_dedup
     - 1
     - 201,660
     - 9
     - 31,292.5 um2
     - +1730.4 ps
   * - lst_egress
     - 1
     - 5,163
     - 9
     - 3,271.6 um2
     - +1724.7 ps
   * - lst_csr
     - 1
     - 42,097
     - 0
     - 5,576.5 um2
     - +767.2 ps
   * - lst_top, own logic
     - 1
     - 25
     - 0
     - 3.3 um2
     - +363.8 ps


The minimal build per unit. Its fit and dedup units keep only what the
build needs without the fitter and duplicate removal (the candidate order
and emission stay):

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Cells
     - Macros
     - Area
     - Worst setup slack WC
   * - lst_ingest
     - 6
     - 7,000
     - 0
     - 941.9 um2
     - +670.4 ps
   * - lst_store
     - 6
     - 222,639
     - 148
     - 78,003.4 um2
     - +1104.8 ps
   * - lst_evseq
     - 1
     - 7,697
     - 0
     - 939.3 um2
     - +1068.7 ps
   * - lst_engine, own logic
     - 2
     - 239,956
     - 0
     - 32,363.2 um2
     - +1146.5 ps
   * - lst_align
     - 2
     - 27,594
     - 0
     - 3,021.5 um2
     - +1498.2 ps
   * - lst_coinc
     - 2
     - 142,593
     - 0
     - 13,696.8 um2
     - +1925.7 ps
   * - lst_pse
     - 8
     - 12,408
     - 0
     - 2,027.6 um2
     - +1924.7 ps
   * - lst_expand
     - 8
     - 445,231
     - 24
     - 66,544.8 um2
     - +1252.2 ps
   * - lst_expand_par
     - 2
     - 300,846
     - 0
     - 37,813.8 um2
     - +1114.7 ps
   * - lst_project
     - 2
     - 667,031
     - 48
     - 98,214.3 um2
     - +1458.3 ps
   * - lst_fit
     - 1
     - 3,910
     - 0
     - 692.8 um2
     - +2025.4 ps
   * - lst_dedup
     - 1
     - 122,639
     - 9
     - 20,385.4 um2
     - +1669.4 ps
   * - lst_egress
     - 1
     - 5,163
     - 9
     - 3,271.6 um2
     - +1724.7 ps
   * - lst_csr
     - 1
     - 40,830
     - 0
     - 5,508.7 um2
     - +896.8 ps
   * - lst_top_minimal, own logic
     - 1
     - 25
     - 0
     - 3.3 um2
     - +765.9 ps

The minimal build's worst path runs from layer 2's header tag through the
sequencer's header resolution to the same layer's table version
(+670.4 ps), and its worst projection path from a layer search's issue
pointer to a store copy's lookup buffer (+1104.8 ps).

In the default build the worst path of the whole design runs from the
fitter's bank select through the register read mux to ``pslverr``, which is
timed against an output delay of a quarter period. The worst engine path
runs from a lane's triplet queue pointer through the deal to the seed
table's truncation flags (+1535.1 ps).

``make synth-unit-<unit>`` gives synthesis and pre-placement timing of one
unit at ``CFG_LAYOUT`` (WC corner). No run has a failing endpoint at
2.78 ns. The rows
with the searches as macros were made before the layout tops put the seed
queue in front of the unit, which the layout runs include. The last column
names the RTL each run was made on where it is not the current one.

.. list-table:: Units at ``CFG_LAYOUT``
   :header-rows: 1

   * - Unit
     - Run
     - Cells
     - Area
     - Worst setup slack at 2.78 ns
     - RTL of the run
   * - lst_project_way, three layer searches
     - ``make synth-unit-project_way``
     - 58,647
     - 8,772.6 um2
     - +1042.0 ps
     - search with its check-only pins
   * - lst_project_search, one layer search, functional pins only
     - ``make synth-unit-project_search``
     - 6,983
     - 973.3 um2
     - +1107.1 ps
     - current
   * - lst_project_way, three searches as macros (7 macros)
     - ``make synth-unit-project_way``
     - 37,056
     - 14,186.0 um2
     - +1141.6 ps
     - search with its check-only pins
   * - lst_project, P = 1, three searches as macros (7 macros)
     - ``make synth-unit-project``
     - 39,033
     - 14,467.0 um2
     - +1141.6 ps
     - search with its check-only pins
   * - lst_store, 10 readers on 3 copies, seed list (26 macros)
     - ``make synth-unit-store``
     - 38,396
     - 13,606.0 um2
     - +1143.6 ps
     - current
   * - lst_expand
     - ``make synth-unit-expand``
     - 49,198
     - 7,611.3 um2
     - +1390.5 ps
     - before item numbers
   * - lst_expand_par, one way
     - ``make synth-unit-expand_par``
     - 27,585
     - 3,429.2 um2
     - +1138.6 ps
     - before item numbers


In the projection way each layer search holds its jobs and then their
results in 12 shared slots, and the worst path runs from a search's issue
pointer to its ``rd_req`` port. Each prediction's two products, offset and
rounding are summed in one carry-save tree, and every triplet field that only
the candidate needs is kept in four fakeregfile_128x64 macros written at
entry. Those macros must hold their read data while a candidate waits on the
output, which their simulation model does and the Liberty view cannot show.

Gate-level test
---------------

The full-size netlist is far too large to simulate here, so
``make netlist-test`` synthesizes reduced tops flat with the flow of
``syn/`` and runs one top-level case on the RTL and on the netlist against
the model. Icarus then starts each netlist with every flop at X and checks
that every control output is known in each of the first four cycles after
the reset ends. The target fails when any step fails or cannot run.

Verilator does not finish its front end on a netlist of half a million cell
instances with the platform's cell models, so the target has Yosys replace
every cell by its function before Verilator reads the netlist. The
combinational cells take theirs from the platform's Liberty files, and the
two flop types from our models in ``dv/netlist/cells``, because the platform
models them as UDPs, which Verilator cannot read. Icarus runs the netlist
with the platform's own cell models, whose UDP flops start at X. The
control outputs are the six ``s_hit_tready``, ``m_trk_tvalid``,
``m_trk_tlast``, ``pready`` and ``pslverr``.

Memory sets the size of the tops that can run here. We keep the peak of each
step down as follows:

- One Yosys run reads the netlist and writes it as RTLIL, and a second run
  flattens it. Reading the Verilog netlist costs about 9 kB a cell, and in
  one run that memory stayed beside the flattened design.
- The flattening writes no scope cells, which would only name the flattened
  instances. With the split read, this took the peak of the step at
  ``CFG_NETLIST`` from 6.3 GB to 4.5 GB.
- Verilator runs without DFG optimization, and the C++ compile starts only
  after Verilator has exited. Under ``--binary`` Verilator keeps its memory
  while the compiler runs. The model is compiled at -O0.

The cells are not left to Verilator as modules. On a generated netlist of
100,000 cells that took 2.4 GB and 310 s in Verilator, against 0.9 GB and
118 s on the same netlist flattened by Yosys. Icarus reads the netlist with
the platform's cell models as they are. Its compile takes about 10 kB a
cell, and on the generated netlist that did not change with the cells'
timing blocks left out.

Each step also runs alone as ``make netlist-<step> NETLIST_TOP=<top>``
(steps ``synth``, ``rtl``, ``flat``, ``gate`` and ``xcheck``, tops
``netlist`` and ``netlist_full``). The figures below come from one run of
``make netlist-test`` on the current RTL, which passed all 11 steps in
1 h 42 min, beside a full-size synthesis and a unit layout.

.. list-table:: ``make netlist-test`` steps at ``CFG_NETLIST``
   :header-rows: 1
   :widths: 34 40 13 13

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - Synthesis, flow of ``syn/``, flat
     - 541,889 cells, 8 fakeregfile_128x64 macros
     - 19 min 42 s
     - 2.3 GB
   * - Case on the RTL, Verilator
     - 4,429 testbench checks and 48 model checks passed
     - Verilator 13 s, compile 89 s, run 1.4 s
     - 0.7 GB (compile)
   * - Cells replaced by their functions, Yosys
     - one module with the eight macro models
     - read 72 s, flatten 120 s
     - 4.7 GB (read)
   * - Case on the netlist, Verilator
     - 4,429 testbench checks and 48 model checks passed
     - Verilator 318 s, compile 222 s, run 82 s
     - 5.5 GB (Verilator)
   * - Reset from X, Icarus 13
     - every control output known in cycles 1 to 4
     - build 46 s, run 42 s
     - 5.6 GB (build)

.. list-table:: ``make netlist-test`` steps at ``CFG_NETLIST_FULL``
   :header-rows: 1
   :widths: 34 40 13 13

   * - Step
     - Result
     - Wall time
     - Peak memory
   * - Synthesis, flow of ``syn/``, flat
     - 835,082 cells, 8 fakeram7_64x256 and 8 fakeregfile_128x64 macros
     - 40 min 36 s
     - 3.5 GB
   * - Case on the RTL, Verilator
     - 4,261 testbench checks and 48 model checks passed
     - Verilator 10 s, compile 90 s, run 1.6 s
     - 0.7 GB (compile)
   * - Cells replaced by their functions, Yosys
     - one module with the sixteen macro models
     - read 82 s, flatten 154 s
     - 7.0 GB (read)
   * - Case on the netlist, Verilator
     - 4,261 testbench checks and 48 model checks passed
     - Verilator 529 s, compile 402 s, run 121 s
     - 10.1 GB (Verilator)
   * - Reset from X, Icarus 13
     - every control output known in cycles 1 to 4
     - build 68 s, run 58 s
     - 8.7 GB (build)

``CFG_NETLIST`` keeps the stages of the minimal build at 64 bins, 8 roads, a
32-bin window, 8 hits and 16 candidates, with two lanes, one projection way
and one read copy per layer, the smallest sizes that hold the case
``netlist_seed_duplicates``. The netlist still has 541,889 cells, because the
seed-parameter and projection multipliers, the tables and the item buffers
keep their widths at any size. With the reset left out, on a scratch copy of
the bench, ``m_trk_tvalid`` and ``m_trk_tlast`` stay X and the check fails.

``CFG_NETLIST_FULL`` keeps the default build's fitter, R-z filter and
duplicate removal at the sizes of ``CFG_NETLIST`` with 8 candidates. Its
case ``netlist_fit_duplicates`` loads coefficients into every fit set, so the
fitted parameters of all 10 tracks move off the seed parameters, the R-z
filter drops 18 triplets and duplicate removal removes 10 candidates.
``dv/netlist/netlist_case.py`` fails the case when a stage changes nothing.
The netlist has 835,082 cells, because the fitter's multipliers and the R-z
products keep their widths at any size, so its steps need about 10 GB of
free memory. Its flattening in a single Yosys run, with scope cells, was
killed by the out-of-memory killer at 8.0 GB beside a layout.

CI costs
--------

We timed ``.ci/run`` on a clean clone with ``CI=true`` and an empty HOME,
with nothing else running on the 8 cores.

.. list-table:: Timed ``.ci/run`` (``make summary``)
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Finished after
     - Contents
   * - ``make lint``
     - 29 s
     - five builds
   * - ``make elab``
     - 84 s
     - five builds
   * - ``make coverage``
     - 1,559 s
     - the runs of ``make test``
   * - ``make test``
     - 1,849 s
     - 336 runs
   * - ``make formal``
     - 2,173 s
     - 37 tasks
   * - ``make mutants``
     - 2,441 s
     - 74 rows

make took 2,441 s (41 minutes), within the hour that a run may take but
over the half hour that the requirements aim at (ci/time). The run used
15,885 CPU seconds of user time and 1,162 of system time. ``make test``
prints the CPU time of each testbench, and the mutant rows print their own:

.. list-table:: CPU seconds of the timed run (user and system)
   :header-rows: 1
   :widths: 50 25 25

   * - Part
     - CPU
     - Largest share
   * - Testbench builds, 20 benches
     - 3,801
     - top and top_minimal, 528 and 527
   * - Case generation of the top-level benches
     - 562
     - top, 261
   * - Simulations, 336 runs
     - 3,354
     - top_minimal, 1,542 in 89 runs
   * - Mutant rows, 74
     - 5,873
     - builds, 5,458 (p08 alone 926)

The remaining 3,457 CPU seconds went to the proofs, lint, elab and the
coverage report. The split between these was not measured. The 37 proof
tasks took 3,668 s of wall time together, with more processes than cores. The
evseq bench builds in 28 CPU seconds, because its tests are static methods
of one class and its per-cycle scoreboard is one process. Verilator copies a
module-level task into every place that calls it, and the earlier bench,
with the scoreboard in a task called from 241 places, took 551 and 602 CPU
seconds in two builds measured alone, and CI built it once for make test
and once for each of its three mutant rows.

make gets one job per core, and the compiles under each Verilator build
take their slots from make's jobserver, so ``VJOBS`` does not bound them. Every
simulation of ``make test`` holds one of ``SIM_SLOTS`` lock files in the
build folder (``dv/tests/sim_slot``) while it runs, so the simulations of
all testbenches together never outnumber the cores, and CI lets one
testbench run as many simulations as there are cores (``RUNJOBS``). The
wall-clock limit of a run (``TIMEOUT``, 1,200 s) counts from the start of
its simulation. Without that bound, eight jobs of four simulations shared
the eight cores, and the 2,000-event samples ran past the limit. We first
bounded the simulations by job tokens of make's jobserver, but other clients
of the jobserver (the compiles under Verilator's own make and the proofs)
could hold the tokens, and the test recipes then waited with idle cores.

Each mutant row builds by the bench rule in a copy of the tree, with the
flags of ``make test``, and takes the unchanged files from the test build's
compiler cache. Its baseline is the result of ``make test``. The rows run at
nice 10 (``MUTANT_NICE``). A row whose line is read by most of the
generated files of its bench (p02, p06, p07, p18, p19, p24 and p27)
rebuilds nearly all of it.

The default build's top-level bench is compiled at ``-O1``
(``CXX_OPT_RUNS``, ``RUN_BOUND``), because its runs take several times the
CPU of its build. The other benches keep ``-Og``. We measured each piece on
its own, beside other work, so the figures below are CPU seconds.

.. list-table:: Compiler level of the fast-path C++, CPU seconds with coverage
   :header-rows: 1
   :widths: 40 20 20 20

   * - Piece
     - ``-Og``
     - ``-O1``
     - Kept
   * - ``top`` build (Verilator and compiler)
     - 221
     - 251
     - ``-O1``
   * - ``top/sample_2000`` run
     - 110
     - 90
     - ``-O1``
   * - ``top/stress_mix`` run
     - 20.2
     - 14.0
     - ``-O1``
   * - ``engine`` build
     - 856
     - 1,141
     - ``-Og``
   * - ``engine`` runs (10)
     - 300
     - 226
     - ``-Og``
   * - ``top_minimal`` build, cases and three runs
     - 579
     - 786
     - ``-Og``

The logs and coverage data of the runs compared at both levels were the
same. ``-O2`` took the ``top`` build to 644 CPU seconds and ran
``stress_mix`` no faster than ``-O1``.
