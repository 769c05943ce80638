Performance
===========

Engine cycle classes
--------------------

The top-level performance probe (``dv/tb/tb_perf.sv``) gives every cycle of
an engine, from its start to its release, exactly one class. The class is
the state of the most upstream stage that still holds work of the event:

- the seed loop (seed read, align, coinc, dispatch) until its last seed hit
  has been dispatched, or while it waits for a free lane;
- the encoder lanes while one of them holds a seed hit that has not closed;
- the seed-parameter stages, seed FIFOs and projection ways while one of
  them holds an item;
- the output (candidate queue, end marker).

Inside the lanes or the ways, a cycle counts as working where one member
moves (a lane walks or hands out an item, an encoder sends a road, a search
takes hits). Otherwise it is a wait on the shared resource that most members
wait on, and otherwise latency. The probe also sums the same classes over
every lane and every way. A run fails where an event's classes do not add up
to its start-to-release time, where a lane closes more seed hits or a way
passes on more items than it took, or where the seed hits counted out of the
lanes differ from the seed count of the end marker. The lane and way counts
are held at 0 while the engine is in reset, so the classes do not depend on
the simulator's initial values.

.. list-table:: Classes
   :header-rows: 1

   * - Class
     - Kind
     - Meaning
   * - loop
     - working
     - seed read, align, coinc or dispatch moves, and the start marker
   * - pse
     - working
     - an encoder sends a road or halts, and no lane walks
   * - expand
     - working
     - a lane walks its bins or hands an item to the deal, or has it in its
       plan, lookup or R-z stages
   * - par
     - working
     - the item is in the seed-parameter stage or the seed FIFO
   * - way
     - working
     - a way's searches are in flight, compare, join or skip a layer
   * - store
     - working
     - a projection search takes hits from a store response
   * - output
     - working
     - candidates, completions and the end marker leave
   * - read port, lane read, bank
     - waiting
     - a lookup port of the store copy, a lane's bin read response, a bank
       grant of a projection read
   * - seed slot, seed FIFO, deal
     - waiting
     - a lane item waits for a seed hit table slot, for any way's
       seed-parameter stage (their seed FIFOs are full), or for a way that
       other lanes were dealt
   * - cand FIFO, back
     - waiting
     - a way's candidate waits for the project output stage, the engine
       output waits on fit, dedup or egress
   * - idle
     - idle
     - no stage holds work of the event

Slowest events of the spread sample
-----------------------------------

We built the top-level testbench of each build and ran the one case
``sample_2000_spread`` with the same Verilator command and plusargs as
``make test`` (``top_minimal/sample_2000_spread`` and
``top/sample_2000_spread``, the latter with ``+perf_split=1``). Both runs
passed with no event cut. The figures are the ``CYCLES`` and ``SPLIT`` lines
of those logs.

.. list-table:: Engine cycles from start to release
   :header-rows: 1

   * - Build, event
     - Total
     - loop
     - pse
     - expand
     - par
     - way
     - store
     - output
     - back
     - idle
   * - minimal, A tag 123
     - 210
     - 54
     - 0
     - 73
     - 2
     - 3
     - 73
     - 2
     - 1
     - 2
   * - minimal, A tag 20
     - 209
     - 54
     - 0
     - 53
     - 3
     - 3
     - 90
     - 4
     - 1
     - 1
   * - minimal, A tag 143
     - 195
     - 54
     - 1
     - 68
     - 2
     - 3
     - 62
     - 2
     - 1
     - 2
   * - minimal, B tag 213
     - 192
     - 54
     - 0
     - 50
     - 2
     - 3
     - 78
     - 3
     - 1
     - 1
   * - default, A tag 80
     - 142
     - 55
     - 0
     - 68
     - 2
     - 10
     - 3
     - 3
     - 0
     - 1
   * - default, B tag 58
     - 154
     - 54
     - 0
     - 74
     - 11
     - 8
     - 2
     - 3
     - 1
     - 1

No cycle of these events falls in a wait class other than ``back`` (and 6
``seed slot`` cycles of default A tag 239). In the minimal build the lanes
never wait on the seed FIFOs, because the ways take items as fast as the
lanes send them. The lanes of minimal A tag 123 are idle in 448 of their 840
lane cycles, and the ways are busy in 999 of their 1,260 way cycles, of
which 740 take hits and 117 wait for a bank.

For minimal A tag 123 the three copies of layer 4 serve odd bins in 0.898,
0.835 and 0.790 of the 176-cycle projection window, about 444 hits. For tag
20 the even bins of layer 4 are busy 0.811, 0.886 and 0.817 of 175 cycles,
about 440 hits. A copy returns one hit of a bank per cycle, so these hits
alone need 148 and 147 cycles. With the first item reaching a way 35 cycles
after the start, neither event can be released before about 183 cycles
while one parity bank of layer 4 carries its hits.

What sets the minimal build's time
----------------------------------

The release of the slowest events is set by one parity bank of layer 4,
read on all three copies at once. The lanes have handed out their last item
after 127 cycles (tag 123) and 107 cycles (tag 20), and the remaining 73 and
90 cycles are projection taking hits, with no other stage holding work.

The 16-cycle margin needs tag 123 down by at least 12 cycles and tag 20 by
at least 16. A structural change that removes the parity bank as the limit,
rather than another copy of it, is to store a bin's chain two hits to a
word, so that one bank access returns two hits of the same bin. The
searches already take two hits a cycle. From the figures above, the bank
bound of tag 123 falls from 148 to about 74 cycles, and the release is then
bounded by the lanes (last item at 127 cycles) plus the projection of the
last items (about 10 to 20 cycles at the way latencies seen), about 140 to
150 cycles, which would leave more than 16 cycles on both events. This
estimate was not checked by a run with such a store.

The lanes come next. With one parity bank no longer the limit, the 73
cycles in which lanes of tag 123 still expand after the loop set the time.
Dispatch gives a seed hit to the lowest lane whose input register is free,
and a lane buffers many seed hits behind that register, so the work is not
spread evenly. Dispatch by the lowest count of seed hits held per lane would
address this. We did not measure how much it gains.

Loop rate behind the lane buffering
-----------------------------------

The loop rate of the end marker counts seed hits as they leave coinc. The
probe also counts them as they leave the lanes (a lane's closing item taken
by the deal, or a seed hit with no road dropped at dispatch), from the first
seed hit out of coinc to the last out of the lanes, on every event that was
not cut.

.. list-table:: Seed hits per cycle, spread sample, engine A / B
   :header-rows: 1

   * - Build
     - At coinc (loop rate)
     - Out of the lanes
   * - minimal
     - 0.994 / 1.000
     - 0.541 / 0.594
   * - default
     - 0.995 / 1.000
     - 0.562 / 0.573

Measured behind the lanes' buffering, neither build reaches the 0.95 of the
requirements on this sample.

Sample runs
-----------

The sample runs are sample_2000 (2,000 events at 48 hits per layer and 20
tracks, each link delivering an event within about 130 cycles of its header)
and sample_2000_spread (the same events, with every link spreading each event
over the whole 216-cycle period and skew between layers). These figures have
no target in the requirements. They show how much of the window each build
uses. Each is printed by ``make test`` on a ``PERF`` line of the run named in its
column.

.. list-table::
   :header-rows: 1

   * - Figure
     - top/sample_2000
     - top/sample_2000_spread
     - top_minimal/sample_2000
     - top_minimal/sample_2000_spread
   * - Start to release, mean / max, engine A
     - 114.9 / 142 cycles
     - 114.9 / 142 cycles
     - 122.7 / 210 cycles
     - 122.7 / 210 cycles
   * - Start to release, mean / max, engine B
     - 115.4 / 154 cycles
     - 115.4 / 154 cycles
     - 115.5 / 192 cycles
     - 115.5 / 192 cycles
   * - Narrowest window, least margin to the k+2 header, A / B
     - 301, 161 / 147 cycles
     - 210, 71 / 58 cycles
     - 301, 92 / 109 cycles
     - 210, 4 / 18 cycles
   * - Slowest event of A: loop, lanes after the loop, projection and drain
     - 63, 52, 27 cycles
     - 63, 52, 27 cycles
     - 64, 63, 83 cycles
     - 64, 63, 83 cycles
   * - Slowest event of B: loop, lanes after the loop, projection and drain
     - 55, 72, 27 cycles
     - 55, 72, 27 cycles
     - 55, 49, 88 cycles
     - 55, 49, 88 cycles
   * - Fill to start, mean / max
     - 2.0 / 2 cycles
     - 2.0 / 2 cycles
     - 2.0 / 2 cycles
     - 2.0 / 2 cycles
   * - Reads per projected triplet, engine A (layers 4, 5, 6)
     - 1.525, 1.519, 1.488
     - same
     - 1.074, 0.948, 0.865
     - same
   * - Reads per projected triplet, engine B (layers 1, 2, 3)
     - 1.738, 1.714, 1.636
     - same
     - 1.239, 1.260, 1.432
     - same
   * - Candidates per event after the minimum-hit check, mean / max (128 places)
     - 37.6 / 49
     - 37.6 / 49
     - 38.6 / 56
     - 38.6 / 56
   * - Egress buffer peak fill (384 rows)
     - 14 rows
     - 14 rows
     - 39 rows
     - 39 rows


The model computes the same reads per projected triplet from the
specification's read set, and the runs print both (``PERF model engine`` and
``PERF engine`` lines). The margin is counted at the ports, from the release
to the first header of event k+2 on any link.
The sizing aims at 16 cycles of margin on every event. The run
top_minimal/sample_2000_spread falls short of that on engine A (4 cycles,
event tag 123), and event tag 20 of engine A is released in the cycle of the
k+2 header at the ports. It is not cut because ingest takes a header a few
cycles after the port.

In top/sample_2000 and top/sample_2000_spread, which print the same
figures, the busy fraction of each store bank copy over the processing
cycles (even / odd bins, the ``PERF store layer`` lines) is:

.. list-table::
   :header-rows: 1

   * - Layer
     - Copy 0
     - Copy 1
   * - 1
     - 0.266 / 0.269
     - 0.331 / 0.335
   * - 2
     - 0.240 / 0.239
     - 0.311 / 0.311
   * - 3
     - 0.140 / 0.140
     - 
   * - 4
     - 0.373 / 0.366
     - 
   * - 5
     - 0.323 / 0.327
     - 
   * - 6
     - 0.110 / 0.110
     - 


In top_minimal/sample_2000_spread the busiest copy is copy 0 of layer 4, at
0.335 / 0.330 over the processing cycles and 0.416 / 0.410 over the cycles
of engine A's projection.


Sizing of the minimal build
---------------------------
The six ways and three copies on every layer were chosen by sizing runs
outside the make targets, with the build's P and C changed in ``lst_pkg`` and
both sample runs checked against the model. The runs of every pair other
than the shipped one also fail their CONFIG read, because the model's build
table holds the shipped values.

.. list-table::
   :header-rows: 1

   * - Ways and copies (layers 1 to 6)
     - Cut, sample_2000 / spread
     - Slowest start to release A / B, spread
     - Least margin A / B, spread
   * - P = 6, C = 3 (shipped)
     - 0 / 0
     - 210 / 192
     - 4 / 18, one release in the cycle of the header
   * - P = 6, C = 3, 3, 4, 4, 3, 3
     - 0 / 0
     - 214 / 180
     - 22 / 29, two releases 1 and 2 cycles after the header
   * - P = 5, C = 3
     - 0 / 2
     - 219 / 211
     - 6 / 18
   * - P = 6, C = 2, 2, 3, 3, 2, 2
     - 0 / 3
     - 219 / 205
     - 11 / 7
   * - P = 4, C = 3
     - 0 / 5
     - 219 / 216
     - 8 / 6
   * - P = 4, C = 2
     - 0 / 5
     - 219 / 215
     - 1 / 3
   * - P = 3, C = 2
     - 1 / 14
     - 
     - 1 / 5
   * - P = 2, C = 2
     - 1 / 22
     - 
     - 1 / 2


The shipped row gives the timed CI run. The other rows were measured on
the RTL before ingest presented a close in the cycle of its word, and the
shipped row's margins were one cycle smaller then. In the spread run a cut
caps start to release near 219 cycles. No pair
reaches 16 cycles of margin on every event. The shipped pair is the
smallest with no cut.


