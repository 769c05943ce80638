Lestes-TF interface specification
=================================

Lestes-TF finds and fits tracks in one phi sector of a six-layer barrel
tracker. Hits arrive on six AXI4-Stream links, one per layer, framed into
events by header and trailer words. Two seeding engines work on each event.
Engine A seeds on layer 3 with layers 1 and 2 as bitmap layers and projects
into layers 4, 5 and 6. Engine B seeds on layer 6 with layers 4 and 5 and
projects into layers 1, 2 and 3. Their candidates are fitted, duplicates are
removed, and the tracks of each event leave on one AXI4-Stream output framed
by an event header and trailer.

This document gives everything that can be seen at the ports and registers.
A test or a reference model is written from it alone. Sizes are those of the
default build (512 bins, 128 roads per engine, 128 hits per layer, 128
candidates per event). All arithmetic is two's complement on integers.

Clock and reset
---------------

There is one clock, ``clk``, at 360 MHz, and one active-low asynchronous
reset, ``rst_n``. The reset takes effect as soon as ``rst_n`` falls and is
released inside the block through a two-flop synchronizer, so the block
leaves reset on the second rising edge of ``clk`` at which ``rst_n`` is high.
``s_hit_tready`` and ``pready`` rise after that edge, and the first transfer
on any port is taken at the next one.

While the block is in reset, ``s_hit_tready`` and ``pready`` are low and no
transfer is accepted, ``m_trk_tvalid`` is low, and every register, counter,
table and buffer returns to its reset value, except the fit coefficient
banks (see Fit coefficient rows). Both buffers are free, no commit is
pending and no row command is busy. There is no other clock domain and no
partial reset.

* A hit word offered while ``s_hit_tready`` is low is not taken and not
  counted. The first word taken on a link is the one offered in the first
  cycle out of reset, which may be a word held since reset. The link then
  starts as if it had never seen a header, so its first header passes the
  tag check and the hits, trailers and invalid words before it are framing
  drops.
* An APB access whose access phase falls in reset is held by ``pready`` low
  and completes in the first cycle out of reset, against the reset values.
* An event in flight when reset is asserted is lost without output, and so
  are the words waiting in the output buffer. Reset can end an event's
  output after any word, so the sink can see a header with no trailer.
  ``m_trk_tvalid`` then falls without a transfer, as the AXI4-Stream rules
  allow at reset, and the sink must discard the unfinished event. The first
  output word after reset is a header.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_hit_tvalid``
     - in
     - 6
     - hit links, bit j for layer j+1
   * - ``s_hit_tready``
     - out
     - 6
     - high whenever the block is out of reset
   * - ``s_hit_tdata``
     - in
     - 6 x 64
     - hit words, element j for layer j+1
   * - ``m_trk_tvalid``
     - out
     - 1
     - track output
   * - ``m_trk_tready``
     - in
     - 1
     - may be held low for any time
   * - ``m_trk_tdata``
     - out
     - 64
     - output words
   * - ``m_trk_tlast``
     - out
     - 1
     - high on each event trailer
   * - ``paddr``
     - in
     - 16
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - write strobes; a write needs all four
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``pready``
     - out
     - 1
     - high in every access phase out of reset (no wait states)
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``pslverr``
     - out
     - 1
     - refused access, see Registers

The hit inputs never stall. A word is taken in every cycle in which
``s_hit_tvalid`` is high and the block is out of reset. The track output
follows the AXI4-Stream rules. ``m_trk_tdata`` and ``m_trk_tlast`` are held
while ``m_trk_tvalid`` is high and ``m_trk_tready`` is low.

Input words
-----------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 63:62
     - type
     - 0 hit, 1 header, 2 trailer, 3 invalid
   * - 61:36
     - reserved
     - ignored
   * - 35:28
     - tag
     - event tag, every word of an event carries its header's tag
   * - 27:16
     - z
     - signed z coordinate, hit words only
   * - 15:0
     - phi
     - unsigned phi strip, hit words only

Header and trailer words use only the type and tag fields.

Reference geometry
------------------

The sample configuration and its tests use six barrel layers in a 1 T
field. Layers 1 to 3 lie at radii of 40, 60 and 100 cm with 2 mm bins, as in
the curved-track paper ("Curved Track Segment Finding Using Tiny Triplet
Finder", section II). Layers 4 to 6 lie at 110, 125 and 140 cm with 4 mm bins,
so that layer 3 sets the sector width of about 1 rad. A phi strip is 0.5 mm
on every layer, so ``shift`` is 2 on layers 1 to 3 and 3 on layers 4 to 6 when
the window starts at the sector edge. The z LSB is 1 mm.

Hit acceptance and binning
--------------------------

Each layer has a binning table: ``phi_low``, ``phi_high`` and ``shift``. A hit
inside an open event is in the layer's window when

* ``phi_low <= phi <= phi_high``, and
* ``(phi - phi_low) >> shift`` is below 512.

Its bin is ``(phi - phi_low) >> shift``. Hits outside the window are dropped
and counted. The first 128 hits in the window get the ids 0 to 127 in
arrival order. A further hit is dropped and flags the layer as truncated for
this event. The id of a hit names it in the track words and in duplicate
removal.

Framing and tags
----------------

Each layer accepts or rejects each header it receives.

* The first header that a layer receives after reset passes the tag check.
* Otherwise, with ``d = (tag - last) mod 256`` where ``last`` is the tag of
  the layer's last accepted header, the header passes when ``1 <= d <= 4``.
* A header also passes when the layer's latest header was rejected and the
  new tag is exactly one more (mod 256) than that header's tag. The latest
  header may have been rejected by the tag check or by any rule below, and
  hits, trailers and invalid words between the two do not matter. An
  accepted header or a reset ends the rule. Two consecutive tags pass the
  tag check after a corrupted tag or an outage. Event sequencing gives the
  outages after which the buffer rule still rejects them.
* A header that passes the tag check takes its buffer (``tag mod 2``),
  joins the event that owns it, or is rejected, by the buffer rule of Event
  sequencing. Words of one cycle on several layers act in layer order 1 to
  6.

A layer that has accepted no header since reset has no ``last``. Once its
first header has been rejected, each later header passes the tag check only
by resynchronization (one more than the tag of the layer's latest rejected
header), until the layer accepts a header.

A header is also rejected

* when it would open a fifth event waiting to start,
* when it would open a fourth one while the oldest waiting event owns its
  buffer and is not filled, unless it takes that buffer,
* when it carries the owning tag of a buffer for which its layer has already
  taken a header (after a resynchronization, or when the tag comes round
  again while its layer accepted only tags of the other buffer),
* when the event it would join was opened in an earlier cycle than its
  layer's last event and has another table version (see Tables and
  commit).

The fourth place is kept for a header that can cut the oldest event, which
may wait for a layer that lost its header. A full queue would refuse that
header, and no event would start again. The oldest waiting event is the one
left after this cycle's start, or else the first one opened in the cycle by
a header earlier in layer order. Its fill state is the one at the start of
the cycle. Once a header has taken its buffer, the event is cut and the
fourth place is open to any header for the rest of the cycle.

A rejected header and every word after it, up to the next accepted header,
are discarded and counted as framing drops. A rejected header does not
change ``last``. The word that makes an event malformed is not
counted as a framing drop, but the words dropped after it are. Words of an
event whose buffer another header has taken are handled as usual on their
layer, and that layer's close of the event does not count.

Inside an open event, a hit or trailer whose tag differs from the header's
closes the event on that layer as malformed, and the words after it up to the
next accepted header are dropped and counted. An invalid word inside an open
event does the same. A header that arrives inside an open event first closes
that event as malformed and is then judged as above. A trailer with the
right tag closes the event on its layer. Hits, trailers and invalid words
outside an open event are dropped and counted.

Event sequencing
----------------

Each buffer is free or owned by one tag, and both are free after reset. A
header that takes a buffer opens an event, which owns the buffer from then
on. The owner keeps the buffer after its event has left, until another
header takes it, so a buffer is never free again before the next reset. An
event uses its buffer from its first accepted header until both engines
have finished it, or until its start if it is malformed. A header that
takes a buffer whose event still uses it cuts that event. A take after the
event has left cuts nothing. An event is filled when all six layers have
closed it, each with a trailer or as malformed.

A layer's close counts only for the owner that the layer joined, and only if
no header of a lower layer took that buffer earlier in the cycle. A header
that arrives inside its layer's open event closes that event before it is
judged, so that close counts even when the header then takes the buffer.

Against the owning tag T of a buffer, a tag x is old when
``(T - x) mod 256`` is 1 to 16, ahead when ``(x - T) mod 256`` is 1 to 127,
and far when it is neither of these nor T. Ahead and far tags are newer
than T. A header that passes the tag check is compared with the owner of
its buffer at the start of the cycle, or with the last header that took
that buffer earlier in the cycle, and

* takes a free buffer,
* joins the owner when its tag is T, unless Framing and tags rejects it,
* takes the buffer when its tag is ahead,
* is rejected when its tag is old,
* takes the buffer when its tag is far, unless its layer joined the owner,
  the owner is filled and its event still uses the buffer. Then it is
  rejected. These three conditions are read at the start of the cycle, and
  an owner opened in the cycle is never filled.

An owner is unconfirmed while only the layer whose first header since reset
opened it has joined it. A header of another tag from any other layer takes
the buffer of an unconfirmed owner, whatever the distance of the tags. An
owner opened in a cycle stays unconfirmed until another layer joins it in
that cycle.

Old tags keep a repeated or late header from reopening an event that has
left. Two tags of one buffer differ by an even number, so a late header of
tag x is old from the time a header of x + 2 takes its buffer until a
header of x + 18 takes it. It is rejected in the periods of x + 3 to
x + 17, in the period of x + 2 only when it is judged after that tag's
header, and in the period of x + 18 only when it is judged before it. Far
tags replace an owner with a corrupted or stale tag. The exception for far
tags keeps a link that resynchronizes onto a stale tag from cutting an
event it has already filled.

The outcomes below arise when links drop, delay or corrupt headers, and in
some of them events are lost after every link is back in step. They are
kept because an 8-bit tag cannot tell these inputs from the late, repeated
or corrupted headers that the rules recover. An event is lost when it is
never output, and cut when it goes out with the cut flag. Outages, lags and
leads count events mod 256, so a lag of 256 - M events is a lead of M.

* After an outage of N events on every link, by N mod 256:

  - 0 to 3: the first returning header passes the tag check and nothing is
    lost.
  - 4 to 235 and 255: the first returning header fails the tag check and
    the next one resynchronizes the link, so that one event is lost.
  - 236: every other one of the first 19 returning events is lost, ten in
    all.
  - 237 to 254: the first 256 - N returning events are lost, at most 19,
    because after the first each is old against the stale owner of its
    buffer or carries the tag of an owner that every layer joined.

* If one layer lost the header of the last event before an outage of
  N mod 256 = 237 to 255 events, that layer's returning header of the same
  tag joins the event. The event goes out with no flag, but it combines the
  other layers' words from before the outage with that layer's words from
  256 events later.
* A link that lags one event behind the others, or leads them by one,
  loses nothing while every event leaves its buffer within one period of
  its fill.
* From a lag of two events no event of the other links is whole, because
  each misses that layer. For a lag of 2 to 17 the lagging headers are
  rejected as old, or at a lag of 2 join their event just before it is cut
  when they are judged before the others' header of that period. At a lag
  of 18 they are rejected when judged before the others' header of that
  period and take the buffer when judged after it. For a lag of 19 to 237
  they take the buffers of owners that the layer never joined and cut them,
  and their own events go out cut as extra events. For an even lag the
  rule against a fifth waiting event then rejects headers in every other
  period, on the lagging layer, on the later layers or on both, depending
  on layer order, and an event rejected on every layer is lost.
* A link that leads the others by two events cuts every event. For a lead
  of 3 to 17 the leading headers take every buffer and the other links'
  headers are old, so only the leading layer's events go out, cut. A lead
  of 18 gives a mix of cut and lost events that depends on layer order.
  Leads of 19 or more are lags of 237 or less.
* A single corrupted tag that turns a layer's header k into k + 1 passes
  the tag check (2 after k - 1) and takes the buffer of k - 1, which it
  cuts if that event still uses the buffer, even while it is processed.
  Event k misses that layer and is cut, and the k + 1 event is malformed.
  When the corrupted header is judged before every other header of k
  (layer 1 in the same cycle), k + 1 opens first and goes out ahead of k.
* A corrupted tag that turns header k into k + 2 takes the buffer of k.
  The headers of k on later layers are old and rejected, so k goes out cut
  with the earlier layers only, and is lost when the corrupted header is
  judged first. k + 1 fails the tag check on that layer and is cut, and
  the k + 2 event is malformed and goes out ahead of k + 1.
* A corrupted tag that turns header k into k + 3 cuts k - 1 if that event
  still uses its buffer. k misses that layer and is cut, the headers of
  k + 1 are old on every link, so k + 1 is lost, k + 2 is whole and the
  k + 3 event is malformed.
* A lost header k costs event k only, which misses that layer and is cut.
  The layer's next header passes the tag check two on from k - 1 and is
  judged like the other layers' headers of k + 1.
* A link that resynchronizes onto a tag far behind the owner of its buffer
  (18 to 128 behind), once that owner's event has left, opens an extra
  event of that tag, which goes out cut. The layer's next event is also
  cut, because its header fails the tag check. A tag 16 behind the owner is
  old and rejected, even when it is 17 behind the layer's last event.
* A link that resynchronizes onto a tag a few events ahead of its layer's
  last event opens that event ahead of the ones before it. For example,
  after 99 has left, layer 3 sends 106 and 107. Then 107 opens ahead of 100
  and later goes out with no flag, carrying layer 3's words of the
  resynchronization, because layer 3's own header of 107 is rejected as
  already taken. 101, 103 and 105 are old and lost, 104 and 106 are lost
  because they would open a fourth waiting event while 107, the oldest, is
  not filled, 100 is cut and 102 is whole.

Events are processed and output in the order in which their first headers
were accepted. Event k starts when all of these hold:

* it is the oldest event not yet started,
* it is filled,
* both engines have finished event k-1,
* duplicate removal has passed on the end of event k-3, in this cycle or
  earlier (see Duplicate removal).

An event that any layer closed as malformed is not processed. It starts in
its turn, produces no tracks, and goes out as a header and a trailer with the
malformed flag. A malformed event that is cut before it starts goes out with
both the malformed and the cut flag, prefixes of 0, and the per-layer
malformed bits of the layers that closed it before the cut, and it counts in
``TOT_MALFORMED`` and ``TOT_CUT``. Once it has started it can no longer be
cut, because it left its buffer at its start.
The hit counts and truncated bits of an event cut before it was filled come
from the layers that closed it before the cut, as its malformed bits do.

An event is cut when a header takes its buffer:

* If the event had not started, it keeps its place in the order and goes out
  in its turn as a header and a trailer with the cut flag and prefixes of 0.
* If it was being processed, processing stops in the cycle of the header.
  Both engines report their prefixes (see below), the work in flight is
  discarded, and the event goes out with the cut flag and the tracks of its
  prefixes.

The buffer of an event is never filled and read at the same time.

The cut point is the cycle after the one in which a link accepted the
header that takes the buffer. The block is deterministic. The same words
on the same cycles after reset, with the same APB accesses and the same
``m_trk_tready``, give the same output, prefixes and counters included.
Which seed hits are complete at the cut point depends on the arbitration
and timing inside the block, so a check that does not time the block holds
a cut event's prefixes and tracks to the rules of Truncation and prefixes,
not to fixed values.

Seeding
-------

Each engine loops over the hits of its seed layer in id order, at most one
seed hit per cycle. The index of a seed hit in this loop (its id) is its
seed index.

Each engine has N encoder lanes (``lanes`` in the configuration, 4 in both
shipped builds). After coincidence, a seed hit with no road is counted and
goes no further, and it is complete as soon as the loop passes it. Any
other seed hit goes with its road vector to the lowest-numbered lane whose
input register is empty, and the loop stalls while every input register is
full. A lane handles all roads of its seed hit and numbers its items (see
Items).

Projection has P ways (``proj_ways`` in the configuration, 1 in the default
build and 6 in the minimal one). The merge deals up to P items per cycle
from the lanes, each to a different way, the ways with the fewest items
between the merge and projection first. An item goes to a way on its own,
whatever its seed hit, so the items of one heavy seed hit spread over all
ways instead of queueing in one. Candidates of one seed hit, and of
different seed hits, can therefore leave an engine in any order.

The loop time of an event (``EV_LOOP_A``, ``EV_LOOP_B``) counts the cycles
from the one in which the first seed hit is taken by a lane or dropped for
having no road to the one in which the last seed hit is, both included. The
first seed hit never waits, so this is the time from the first seed-list
read less the loop's fixed latency of 5 cycles. Encoder halts and stalls for
a free lane lengthen it. Halts lengthen it only through stalls for a free
lane, whose length depends on the lanes' timing. The loop rate is the number
of seed hits divided by the loop time. The loop time saturates at 65,535
cycles, and for an event cut during its loop it stops when the cut reaches
the engine.

Alignment
~~~~~~~~~

For the seed hit in bin ``bs`` and each bitmap layer L (X is the lower layer
of the engine, Y the higher), with the engine's ``ratio_L`` (unsigned, 14
fractional bits), ``offset_L`` (signed) and ``reverse_L``:

``base_L = ((bs * ratio_L + 8192) >> 14) + offset_L``

Window position ``p`` (0 to 127) of layer L holds the bitmap bit of bin
``base_L + p``, or of bin ``base_L - p`` when ``reverse_L`` is set. A bin
outside 0 to 511 reads as empty.

Coincidence map
~~~~~~~~~~~~~~~

Each engine has 64 map entries. Entry e has ``pos_en``, ``neg_en``, and per
bitmap layer a first position ``first`` (0 to 127) and a 4-bit ``mask``.

* Road e (0 to 63) uses, for each layer, the positions ``first + i`` for the
  set bits i of ``mask``. It fires when ``pos_en`` is set and at least one
  used position is set in each layer's window.
* Road 64+e uses the positions ``127 - (first + i)`` instead. It fires when
  ``neg_en`` is set and the same condition holds. This is the other charge.
* A used position ``first + i`` past 127 reads as empty for both roads, so
  road 64+e never reads a window position below 0.

A seed hit with no road fired is counted and produces nothing.

Triplets
~~~~~~~~

For each fired road, in ascending road order, the engine reads the hits of
the road's bins. The X bins are the bins of the road's used X positions that
lie inside 0 to 511 and are occupied, in ascending bin order. The Y bins are
found in the same way. Every X hit (by ascending bin, newest first within a
bin) is combined with every Y hit (in the same order) and the seed hit to
form a triplet. The X loop is the outer loop. Nothing is capped.

A lane keeps the hits it has read for its current seed hit. For each road
it reads only the occupied bins that no earlier road of the same seed hit
has read, and pairs adjacent ones into one K/K-1 read, so every occupied bin
named by a seed hit's roads is read once per seed hit. This does not change
the triplets or their order. With no store stall, a lane takes one road per
cycle when each road has one X hit and one Y hit, and forms up to two
triplets per cycle (one X hit with two consecutive Y hits). Its input
register takes a seed hit at most every other cycle, so seed hits of a
single road reach half that road rate in one lane. It holds its store
responses back while its 128-hit buffer is full. Its input register and
encoder hold at most three seed hits. Behind the encoder it holds at most
40 roads, each from the cycle in which the encoder sends it until its bins
have been walked and its last triplet has left the lane. The design
asserts this limit.

Each triplet carries

* ``KA``, the bin of the road's first used X position, that is the one with
  the lowest set mask bit, as a 9-bit value (bins outside 0 to 511 are
  truncated to 9 bits),
* ``KB``, the bin of the seed hit,
* ``KC``, the bin of the road's first used Y position, in the same way.

R-z filter
~~~~~~~~~~

With seed, X and Y hit z values ``zs``, ``zx`` and ``zy`` and the engine's
``drx``, ``dry`` (signed) and ``tol`` (unsigned), a triplet passes when

``|(zy - zs) * drx - (zx - zs) * dry| <= tol``

computed without overflow. In a build without the R-z filter every triplet
passes.

Items
~~~~~

A triplet that passes the R-z filter is an item of its seed hit. The lane
numbers the items of its seed hit from 0 in the order in which it forms
them, which is the order given under Triplets, and a triplet that fails the
filter takes no number. The 10-bit item number stays with the item up to
duplicate removal, where it orders the candidates of one seed hit.

Every seed hit that reaches a lane closes with exactly one closing item.
This is either its last item, marked as the last, or a bare end marker
that carries the number of items passed (0 allowed) and no triplet. A bare
end marker does not enter a projection way.

A seed hit may pass at most 1,023 items, numbered 0 to 1,022. When a
1,024th would pass, the lane drops it and every later triplet of the seed
hit, reads its bins as it otherwise would, and closes the seed hit with a
bare end marker that flags the overflow. The seed hit never completes and
ends its engine's prefix (see Truncation and prefixes). Items 0 to 1,022
are projected, fitted and counted as usual.

Seed parameters
~~~~~~~~~~~~~~~

Every coefficient is a signed 18-bit value with 12 fractional bits. The four
seed parameters j (0 curvature, 1 phi0, 2 z0, 3 tan-lambda) are

``par_j = sat18((c_j0 * v_s + c_j1 * v_x + c_j2 * v_y + 2048) >>> 12)``

where ``v`` is the hit's phi (as a non-negative value) for j = 0 and 1 and
its z for j = 2 and 3. ``>>>`` is an arithmetic shift (floor) and ``sat18``
clamps to -131072 to 131071. The sum is exact.

The lanes send triplets without parameters. Each engine computes them after
the merge, in its seed-parameter stage (lst_expand_par), one pipeline per
projection way at one triplet per cycle each, so the multipliers are not
repeated in every lane.

Projection
~~~~~~~~~~

For each projection layer L (in ascending layer order, projection table 0 to
2), the predicted phi and z are

``phi_pred = ((c_curv * curv + c_phi0 * phi0 + 2048) >>> 12) + off_phi``

``z_pred = ((c_z0 * z0 + c_tanl * tanl + 2048) >>> 12) + off_z``

with the engine's projection coefficients of layer L. With layer L's
binning, ``bin(x) = (x - phi_low_L) >>> shift_L``, the predicted bin is
``pb = bin(phi_pred)``, and the phi window reaches the bins from
``bin(phi_pred - win_phi)`` to ``bin(phi_pred + win_phi)`` (the clip).
These three values are computed signed, as wide as the prediction, with a
floor shift. The engine reads the hits of the occupied bins of the span

``max(pb - range, bin(phi_pred - win_phi), 0)`` to
``min(pb + range, bin(phi_pred + win_phi), 511)``

that is the part of the range around ``pb`` inside the clip, cut to 0 to
511 only at the end. A window across a layer edge therefore keeps bin 0 or
bin 511 and never wraps, and the span is empty when its first bin is above
its last, for example when the high bound is below 0 or the low bound above
511.

A hit is inside the windows when ``|phi - phi_pred| <= win_phi`` and
``|z - z_pred| <= win_z``. Of the hits inside, the one with the smallest
``|phi - phi_pred|`` is kept, the lower id on a tie. A layer with no hit
inside has no hit. The clip removes only bins whose hits all lie outside
the phi window, and such a hit is never kept, so the kept hit, and every
track, is the same as when the whole range is read. Only the number of
reads depends on the clip.

The binning tables used here, for ``pb`` and for the clip, are those of the
event's own table version, which the engine holds from the event's
processing start. Ingest switches to a new version at the next event's
header (see Tables and commit), which can arrive while the engine still
projects this event.

The candidate has 3 hits plus one per projection layer with a hit. A
candidate with fewer hits than ``min_hits`` (values below 3 count as 3) is
dropped and counted. Its mask has a bit per layer with a hit.

Each projection way has a search per projection layer, each with its own
reader. The three searches take the way's items in the order the way took
them but run independently, so one search can be several items ahead of
another, and a search whose span holds no occupied bin costs no read. The
way joins the three results of each item and passes its candidates on in
the order it took the items. From the deal to its result, that is in its
seed FIFO, its seed-parameter stage and the way, a way holds at most 40
items, and the design asserts this limit. Candidates leave projection
one per cycle, round-robin over the ways that have one. A candidate dropped
under ``min_hits`` leaves its way in the cycle it is ready, in every way at
once, and is counted there, so the drop total can grow by up to P in
one cycle.

An item leaves projection when its candidate is passed on toward the
fitter's arbiter, or when it is dropped under ``min_hits``. A seed hit is
complete when its closing item or end marker has been seen and every one of
its items has left projection. Completion is never reported while an item
of the seed hit is still inside projection, that is in a seed FIFO, the
seed-parameter stage, a way or the output stage.

A triplet whose spans hold no occupied bin on any projection layer reads
no store, so its result can leave ahead of items that other ways took
earlier. Projection keeps no fixed latency between ways, and the items of
one seed hit can leave it in any order. Duplicate removal puts them back in
item order, so neither P nor the time each way takes changes the tracks.

Store reads
~~~~~~~~~~~

Expand and projection read a layer's hits through bin reads. A read names
bin K, bin K-1 or both. Each layer's processing buffer is split into two
banks by bin parity, so the two bins of a read are in different banks. A
reader takes a read's hits as responses:

.. list-table::
   :header-rows: 1

   * - Field
     - Description
   * - ``valid[1:0]``
     - ``valid[p]`` is set when ``hit[p]`` holds a hit of bank p (bins of parity p)
   * - ``hit[1:0]``
     - the hits, each with its id, phi and z
   * - ``last``
     - set on the read's last response

A response carries at least one hit and is taken whole in the cycle in
which the reader accepts it.

* An expand lane gets one hit per response, in ``hit[0]`` with ``valid``
  equal to 1, bin K-1 first and newest first within a bin.
* A projection way gets up to one hit of each bank per response, so up to
  two hits a cycle. Which hits of the read share a response, and the order
  in which they come, are free. The kept hit does not depend on that order,
  because the smallest residual with the lower id on a tie picks one hit of
  any set.

The readers of a layer are the N expand lanes of the engine that uses it as
a bitmap layer (readers 0 to N-1) and the P projection ways of the other
engine (readers N to N+P-1). Layers 1, 2, 4 and 5 therefore have N + P
readers, and layers 3 and 6 have the other engine's P ways only.

Each bank of a layer has C read copies, with C per layer given in
``CONFIG_COPIES``. The fill writes every hit, its next pointer and its head
and count-1 row into all copies of its bank in the same cycle, so the copies
always hold the same buffer. Each reader uses one copy: lane i uses copy
i mod C, and projection way w uses copy C - 1 - (w mod C). What a reader
sees does not depend on C: its hits, and a lane's order, are as above, and
only the cycles in which they arrive change. A copy holds, per buffer and
parity bank, one 128 x 64 one-port SRAM for hits and next pointers and one
128 x 64 register file for head and count-1. That is eight macros per copy, so a
layer's store has 8C macros besides the seed list of layers 3 and 6.

* Each bank copy has one lookup port for the head and count of its bins, so
  it starts at most one chain per cycle. A read starts in a cycle in which
  it gets the port of every bank it names on its copy. The first port user
  is picked round-robin among the copy's readers with a read ready to start,
  and then the lowest-numbered other reader of the copy whose read needs
  only the port left takes that port.
* Each bank copy returns one hit per cycle, round-robin between the copy's
  readers that have a chain in progress and room for the hit. A reader that
  cannot take a hit loses its turn and never holds the bank. A projection
  way's two hits of one cycle come from the two banks of its copy, each
  served under this rule, so each bank copy still returns one hit a cycle.
* A reader that keeps asking waits at most R - 1 cycles for a lookup port
  and at most R - 1 cycles for each bank, with R the number of readers on
  its copy.
* A cut discards every read in flight on the buffer.

Which reader is served first never changes the tracks of an event that is
neither cut nor truncated. It changes only when work completes, and so the
loop time, the prefixes of a cut event and which candidate finds a full
candidate buffer. The trailer gives the prefixes in each of these cases.

Fit
---

Every candidate is fitted unless the build has no fitter. Each layer L has
fit prediction coefficients of the same form as the projection, giving
``phi_pred_L(p)`` and ``z_pred_L(p)`` for a parameter set p. For each layer
with a hit, the residuals at the seed parameters are

``r_2L = sat18(phi_L - phi_pred_L(p))`` and ``r_2L+1 = sat18(z_L - z_pred_L(p))``

and both are 0 for a layer without a hit (layer index L is 0 to 5).

The coefficient set is ``s = 32 * engine + 8 * eta + proj_mask``. ``engine``
is 0 for A and 1 for B. ``proj_mask`` has bit k set when projection layer k
(ascending) has a hit. ``eta`` is the number of the three thresholds
``eta_thr`` that ``|tanl|`` of the seed parameters reaches or exceeds.

``dp_j = (sum over i of C[s][j][i] * r_i + 2048) >>> 12``

``p'_j = sat18(p_j + dp_j)``

The sums are exact and rounded once. The residuals at the fitted parameters
are ``r'`` as above with ``p'`` in place of ``p``, and

``chi2 = sat16((sum over layers with a hit of w_phi_L * r'_2L^2 + w_z_L * r'_2L+1^2) >> chi_shift)``

with ``sat16`` clamping to 65535. A candidate with ``chi2 > chi_cut`` is
dropped and counted. The track reports ``p'`` and ``chi2``. Without the
fitter the track reports the seed parameters and a chi-square of 0, and no
candidate is dropped here.

Duplicate removal
-----------------

The candidates of an event are kept in a buffer of 128 entries, and three
events can be held at once. Every started event holds a buffer, malformed
and cut events included, from its start until its end leaves duplicate
removal. This is why an event waits for event k-3 before it starts (see
Event sequencing). When a candidate finds the buffer full, it is dropped,
the event is flagged, and the prefix of its engine ends at its seed index if
that is lower (see Truncation).

Output order is engine A then engine B, each by seed index, and within a
seed hit by item number. Candidates of one seed hit can reach the buffer in
any order, and the buffer orders them by this key (engine, seed index, item
number), which is unique within an event. Candidates beyond their engine's
prefix are removed first. Two candidates share a hit when they have a hit
on the same layer with the same id. With the duplicate threshold ``DUP_N``
(1 to 6), survival is decided in rank order. A candidate ranks before
another when its chi-square is lower, or equal and it comes earlier in
output order. Taking candidates in rank order, a candidate is discarded
when an already kept candidate shares at least ``DUP_N`` hits with it, and
kept otherwise. Only kept candidates discard others. The kept candidates
are output in output order. A threshold of 0 or 7 removes nothing. In a
build without duplicate removal nothing is removed and the output order is
the same.

The header of an event leaves 4 cycles after the later of its two end
markers, or 2 cycles after the previous trailer if that is later. The
trailer leaves 2n + 5 cycles after the header with n candidates stored (n + 3
without duplicate removal), so an event at the candidate cap takes 261
cycles.

Output words
------------

Each event produces a header, three words per track, and a trailer, in this
order. Bits 63:61 give the word type. Fields not listed are 0.

Header:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:61
     - 1
   * - 60:53
     - tag
   * - 52:45
     - table version
   * - 44
     - malformed
   * - 43
     - cut
   * - 42:37
     - truncated per layer (bit 37 is layer 1)
   * - 36:31
     - malformed per layer (bit 31 is layer 1)

Track word 0:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:61
     - 2
   * - 60
     - engine (0 A, 1 B)
   * - 59:52
     - seed index
   * - 51:45
     - road
   * - 44:36
     - KA
   * - 35:27
     - KB
   * - 26:18
     - KC
   * - 17:0
     - curvature

Track word 1:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:61
     - 3
   * - 60:43
     - phi0
   * - 42:25
     - z0
   * - 24:7
     - tan-lambda
   * - 6:1
     - hit mask (bit 1 is layer 1)

Track word 2:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:61
     - 4
   * - 60:45
     - chi-square
   * - 41:0
     - hit ids, 7 bits per layer, layer 1 in bits 6:0; 0 where the mask bit is clear

Trailer (with ``m_trk_tlast``):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 63:61
     - 7
   * - 60:53
     - tag
   * - 52:45
     - tracks in this event's output
   * - 44:37
     - prefix of engine A
   * - 36:29
     - prefix of engine B
   * - 28
     - cut
   * - 27
     - candidate buffer full
   * - 26
     - output buffer full
   * - 25
     - malformed
   * - 24
     - some layer truncated at 128 hits
   * - 23:16
     - candidates that entered the candidate buffer
   * - 15
     - item truncation (a seed hit passed the item limit)

Truncation and prefixes
-----------------------

Every loss inside the block leaves an output that the trailer describes.

* The prefix of an engine is the number of its leading seed hits, in seed
  order, that are complete (see Projection). The event's tracks are exactly
  those that the rules above give for the seed hits below the prefixes.
  Without truncation each prefix equals the hit count of the engine's seed
  layer.
* A cut during processing sets each prefix to the number of leading seed
  hits, in seed order, that were complete in the cycle of the cut. Seed
  hits past the first incomplete one do not count, even when their work
  has left, and their candidates are removed.
* A candidate that finds the candidate buffer full lowers its engine's
  prefix to its seed index if that is lower, so the rest of its seed hit is
  removed too.
  Because candidates reach the buffer out of seed order, which candidate
  finds it full depends on timing. The flag and the count of 128 entered
  are exact, and each engine's prefix is at most the one that arrival in
  seed order would give. The trailer gives the prefixes, and the tracks are
  exactly those of the seed hits below them.
* A seed hit over the item limit (see Items) ends its engine's prefix at
  its seed index if that is lower. The engine goes on with the later seed
  hits, and the event ends as usual once they are complete and every item
  of the overflowed seed hit has left projection. The trailer and
  ``EV_INFO`` flag the item truncation, and the event counts in
  ``TOT_TRUNCATED``. In a cut event the flag is set only where a lane had
  reached the limit before the cut.
* The output buffer has 384 rows. A header, a trailer and each track take
  one row, from the cycle it enters the buffer until its last word has been
  transferred. When a header arrives, a row for it and one for its trailer
  must be free, or the event is dropped whole. A track needs a free row
  besides the row reserved for its event's trailer. Once a track of an event
  finds no such row, that track and the rest of the event's tracks are
  dropped. The trailer then
  gives the number of tracks written and sets the output-full flag. A
  dropped event is counted.
* A malformed event and an event cut before it started have prefixes of 0.

A row is in use from the cycle after it enters the output buffer until the
transfer of its last word, and it is free again in the next cycle. At most one
row enters the buffer per cycle, and a track or a header is refused only when
at least 383 rows are in use. So a stall of ``m_trk_tready`` for L cycles that
starts with u rows in use loses nothing when u + L <= 382. An empty buffer
rides out a stall of 382 cycles. A stall of one event period (216 cycles)
loses nothing when no row of an earlier event waits at its start, because an
event takes at most 130 rows.

Completion bound
----------------

A cut event reaches the output within a bound counted from the header that
cuts it. For event k with tag t, T_k is the cycle in which its trailer is
transferred on ``m_trk_tdata``. We look at the cycles after the first
header of k and before T_k in which a link delivered (``s_hit_tvalid`` and
``s_hit_tready`` high) a header of tag t + 2, and write c'_k for one plus
the last of them. The ports do not show which of these headers was
accepted, because a header can be refused by the queue rules and the same
tag accepted later on another link. The header that takes the buffer of k
is one of them, so the cut point of k (see Event sequencing) is never later
than c'_k. T_{k-1} and T_{k-3} are the transfers of the trailers of the
first and the third event before k in the output order. With n_k candidates
entered (trailer bits 23:16) and m_k tracks written (trailer bits 52:45),

``T_k <= max(c'_k + A, T_{k-1} + 2, T_{k-3} + B) + D_k + 2 m_k``

.. list-table::
   :header-rows: 1

   * - Build
     - A
     - B
     - D_k
     - n_k = m_k = 128
     - n_k = m_k = 20
   * - default
     - 56
     - 27
     - 2 n_k + 5
     - c'_k + 573
     - c'_k + 141
   * - minimal
     - 39
     - 13
     - n_k + 3
     - c'_k + 426
     - c'_k + 102

The last two columns hold when the earlier trailers leave early enough that
the c'_k term is the largest. A term whose event does not exist, at the
start of a run or after reset, is left out. The bound holds when all of
these hold:

* ``m_trk_tready`` is high in every cycle from the first of those headers
  of tag t + 2 to T_k,
* there is no reset from the first header of event k-3 to T_k,
* the events k+1 and k+2 in the output order have the tags t + 1 and t + 2
  (mod 256), and every link that sent headers of these three tags sent them
  in tag order with no header of another tag between them,
* a header of tag t + 1 was delivered before c'_k,
* none of the events k-3 to k is dropped whole by the output buffer.

The third and fourth conditions make sure that every event opened before k
has lost its buffer by c'_k. When tags are skipped, for example 19, 20,
21, 23, 25 and 26, no header takes the buffer of 20 before 26, so 21 and 23
can wait for the whole of its work. Events 20, 21 and 23 are then not
checked.

The terms add up as follows.

* The cut reaches the engines in the cycle after the cut point. An engine
  that is processing the event sends its end within 7 more cycles.
* An event that waits at its cut point starts as cut once the event before
  it has left both engines and event k-3 has left duplicate removal, and
  its engines end it within 6 cycles of its start. Up to four waiting
  events, each started in its turn, end by 32 cycles after the cut point
  or 6 cycles after event k-3 has left duplicate removal (9 in the minimal
  build), whichever is later.
* The fitter delays the end of an event by 17 cycles (none in the minimal
  build).
* Duplicate removal sends the header 4 cycles after the later end, or 2
  cycles after the previous trailer, and the trailer D_k cycles after the
  header (see Duplicate removal).
* A word that leaves duplicate removal is on ``m_trk_tdata`` 3 cycles later
  at the earliest, and the output buffer sends one word per cycle while
  ``m_trk_tready`` is high. A track takes three words, so tracks that leave
  duplicate removal one per cycle delay the trailer by up to 2 m_k cycles.

An event that is never cut, such as the last two of a run, has no useful
bound. Its time to the trailer is its own engine work, which grows with the
number of roads, triplets, items and hits read. At the limits of a build
(every hit of the bitmap layers in the bins of every road of every seed hit)
it runs to millions of cycles. A source that needs a bound for its last
events follows them with two more events, which can be empty (a header and
a trailer on every link), and so gives them cut points.

Error cases
-----------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - hit outside the window
     - dropped, window-drop counter
   * - 129th hit of a layer
     - dropped, layer truncated flag in header and trailer
   * - header rejected (Framing and tags, Event sequencing)
     - it and its words discarded, framing-drop counter
   * - word with another tag inside an event
     - event malformed on that layer, header and trailer only
   * - invalid word type inside an event
     - event malformed on that layer
   * - header inside an open event
     - open event malformed, new header judged as usual
   * - hit, trailer or invalid word outside an event
     - dropped, framing-drop counter
   * - header takes a buffer still in use
     - older event cut, cut counter
   * - candidate buffer full
     - prefix lowered, flag
   * - 1,024th item of a seed hit
     - rest of the seed hit dropped, prefix ended at it, flag
   * - output buffer full
     - rest of the event's tracks dropped, flag
   * - malformed event cut before its start
     - header and trailer with both flags, malformed and cut counters
   * - no space for an event's header and trailer
     - event dropped whole, dropped counter
   * - candidate over the chi-square cut
     - dropped, counter
   * - candidate under the minimum hit count
     - dropped, counter

Registers
---------

The APB4 port is 32 bits wide with no wait states. A write that is not
refused acts at the rising edge of ``clk`` that ends its access phase. A
read returns the register's value in the cycle before its access phase, so
a read right behind a write returns the written value. A read of an
unmapped address returns 0 with ``pslverr``. An address that is not a
multiple of 4 is unmapped. A write is refused with ``pslverr`` and has no
effect when

* the address is unmapped or read-only, or ``pstrb`` is not all ones,
* it writes a table register, ``FIT_STAGE``, ``FIT_CMD`` or ``COMMIT`` while
  the shadow is protected,
* it writes ``FIT_STAGE``, ``FIT_CMD`` or ``COMMIT`` while a row command is
  busy (see Fit coefficient rows), or
* it writes ``FIT_CMD`` with both bit 16 and bit 17 set.

The tables below give every mapped address. Access is RO (a write is
refused), RW, or W (a write acts, and a read returns 0). A field marked RO
or W in an RW register is read-only or write-only in the same way. Bits
outside the fields read 0 and are ignored on write. A signed field is two's
complement in the bits shown. Register arrays are named with their indices,
which run over these values:

- e = 0 to 1 for engine A and B, whose tables start at E = 0x1000 + 0x1000 e,
- l = 0 to 5 for layer l+1,
- k = 0 to 2 for a projection layer, in ascending layer order, or an eta
  threshold,
- j = 0 to 3 for a track parameter (0 curvature, 1 phi0, 2 z0, 3 tan-lambda),
- i = 0 to 2 for a seed-parameter input (0 seed hit, 1 X hit, 2 Y hit),
- n = 0 to 11 for a coefficient of a staged fit row, in the residual order
  of the Fit section,
- m = 0 to 63 for a map entry.

``sw/lst_regs.h`` gives the same map to software, with the same names
behind the prefix ``LST_``.

Tables and commit
~~~~~~~~~~~~~~~~~

Every table register is a shadow. Software writes the shadow and then writes
``COMMIT``. The commit is pending until it binds. It binds in the first
cycle after the commit write in which headers open one or more events (take
a buffer) and the tag of every event opened in that cycle is newer (see
Event sequencing) than the tag owning each buffer at the start of the
cycle. A free buffer sets no condition. The events opened in that cycle
and every later one run entirely under the new tables, and their headers
report the new table version, which is one more than the previous version
(mod 256). Events opened earlier keep the old version, even when they were
opened after the commit write.

The rule keeps every layer on a rising version. For example, when every
layer has taken tag 40 and layer 1 loses event 41 and takes the header of
42, a commit written next does not bind to 41 when layers 2 to 6 open it,
because 42 owns the other buffer. Events 41 and 42 keep the old version on
every layer, and the commit binds to 43.

A link that resynchronizes behind its last tag can still meet an event of
the old version after its layer has taken one of the new version. For
example, layer 3 loses the header of 61 and takes 62, to which a commit
binds, and then sends 60 and 61. Its header of 61 is rejected, because 61
was opened before 62 and has another version, so the layer keeps the new
tables, and 61 is cut when 63 takes its buffer.

A layer's last event is the event that owns the buffer of the layer's last
accepted header at the end of that header's cycle. This is the event that
the header opened or joined, unless a header later in layer order took the
same buffer in that cycle, and then it is the event that header opened. The
layer holds the tables of its last event. For example, layer 1 joins 40 in
the cycle in which layer 2 takes its buffer with 42, to which a commit
binds. Layer 1 then holds the new tables, and its next header, of 41, is
rejected when 41 was opened before 42 under the old version.

The version rule compares the order in which events were opened, and never
the distance between two versions, because any number of commits can apply
while nothing is in flight. For example, every layer takes 70, and 400
commits are then written and apply at once, which moves the version by 144
(mod 256). Layer 1 opens 71, layer 2 joins it in the same cycle, and layers
3 to 6 join it in the next. None of these headers is rejected, because 71
was opened after every layer's last event. A header that joins an event
opened in the current cycle, or after its layer's last event, is never
rejected for its version.

An event is in flight from the acceptance of its first header until its end
leaves duplicate removal. A commit written while no event is in flight
applies at once. Every stage takes the new tables at the write, STATUS shows
the new version from the next cycle with bits 0 and 1 clear, and the shadow
is never protected, so a table write in the next access is taken. A pending
commit that no header has bound applies in the first cycle in which nothing
is in flight, in the same way. A commit that binds to an event protects the
shadow from the commit write until the bound event has reached duplicate
removal and the last event of every layer has the new version or a later
one. A layer that lost the bound event gets there with a later event. A
layer that joined an older event in the cycle in which the bound event took
that buffer gets there at once, because the bound event is then its last
event, although every header it accepted belongs to the old version.

A layer's last event changes only at a header it accepts, and a layer that
has accepted no header since reset has none. While a layer has no last
event or one of an older version, for example because its link has
stopped, the shadow therefore stays protected and table and ``COMMIT``
writes are refused. Its events meanwhile wait or are cut as usual. Reset
ends the protection.

A ``COMMIT`` write with bit 0 set requests a commit. One with bit 0 clear
has no effect, whatever bit 1 holds. Both are refused while the shadow is
protected or a row command is busy, so a commit cannot swap in a bank that
a row write has not finished. Software waits for STATUS bit 2 to clear
before it commits.

A commit written in the same cycle as an event's first header binds to a
later event. A header word accepted on any link in the cycle of the commit
write keeps the commit pending even when the header is rejected, and the
commit then applies in the next cycle in which nothing is in flight. A
header binds a pending commit, or ends the protection, at the clock edge
that ends the cycle after the one in which its link delivered it.

The fit coefficients are in two banks. Software writes rows of the inactive
bank through the staging registers and ``FIT_CMD``. A commit with the
fit-bank bit set makes the inactive bank active for the bound event and
later ones. A commit without it leaves the fitter on its current bank.
Software must write every row of the inactive bank that will be used before
setting the bit.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 7 14 53

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4C535446
     - bits 31:0 identifier
   * - 0x0004
     - IP_VERSION
     - RO
     - 0x00010000
     - bits 31:16 major, bits 15:0 minor (release 1.0)
   * - 0x0008
     - CTRL
     - W
     - 0
     - bit 0 clear (writing 1 clears the counters)
   * - 0x000C
     - STATUS
     - RO
     - 0
     - bit 0 commit pending, bit 1 shadow protected, bit 2 fit command busy,
       bit 3 fit bank of the latest bound commit (the old bank while a commit
       is pending), bits 15:8 table version of the latest bound commit (the
       old version while a commit is pending)
   * - 0x0010
     - COMMIT
     - W
     - 0
     - bit 0 commit, bit 1 swap fit bank
   * - 0x0014
     - SCRATCH
     - RW
     - 0
     - bits 31:0
   * - 0x0018
     - FIT_CMD
     - RW
     - 0
     - bits 5:0 set, bits 9:8 parameter, bit 16 write row (W), bit 17 read row
       (W), bit 31 busy (RO)
   * - 0x001C
     - CONFIG
     - RO
     - 0x02000147 in the default build, 0x02000640 in the minimal build
     - bit 0 fitter, bit 1 R-z filter, bit 2 duplicate removal, bits 7:4
       encoder lanes N, bits 11:8 projection ways P, bits 31:16 bins per layer
   * - 0x0020
     - CONFIG_COPIES
     - RO
     - 0x00111122 in the default build, 0x00333333 in the minimal build
     - bits 3:0 layer 1, bits 7:4 layer 2, bits 11:8 layer 3, bits 15:12 layer
       4, bits 19:16 layer 5, bits 23:20 layer 6

``CONFIG`` and ``CONFIG_COPIES`` give the build (``fit_en``, ``rz_en``,
``dedup_en``, ``lanes``, ``proj_ways``, ``bin_count`` and ``read_copies`` of
the configuration). Each field of ``CONFIG_COPIES`` holds the store read
copies of its layer.

Fit coefficient rows
~~~~~~~~~~~~~~~~~~~~

``FIT_CMD`` with bit 16 writes the twelve staging words to row (set,
parameter) of the inactive bank, the bank other than STATUS bit 3. With bit
17 it reads that row into the staging words. A write with neither bit only
sets the set and parameter fields. A build without the fitter has no
coefficient RAM, so a row write is accepted with no effect and a row read
loads zeros into the staging words. Row n of a fit coefficient set holds
coefficient n in bits ``18 n + 17`` to ``18 n``.

A row command is busy for exactly 4 cycles, in every build and for a row
write as for a row read. We count from cycle 0, the access phase of the
``FIT_CMD`` write that starts the command (bit 16 or bit 17 set, and not
refused). The command is busy in cycles 1 to 4:

* A ``FIT_STAGE``, ``FIT_CMD`` or ``COMMIT`` write whose access phase falls
  in cycles 1 to 4 is refused. From cycle 5 on, busy refuses nothing, so a
  new row command can start in cycle 5.
* Busy is shown in ``FIT_CMD`` bit 31 and STATUS bit 2. A read returns the
  value of the cycle before its access phase (see Registers), so these bits
  read 1 for an access phase in cycles 2 to 5 and 0 from cycle 6 on, until
  the next row command.
* A row read loads the staging words at the edge that ends cycle 4. A
  ``FIT_STAGE`` read returns the row from access phase 6 on, and the old
  words before that. A row write leaves the staging words as they are.

The next APB access after the command has its access phase in cycle 2 at
the earliest. A reset ends a row command, so these cycles hold only where no
reset falls in cycles 0 to 4. Out of reset busy is clear and the staging
words are 0 (see Clock and reset).

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Access phase
     - ``FIT_STAGE``, ``FIT_CMD`` or ``COMMIT`` write
     - ``FIT_CMD`` bit 31 and STATUS bit 2 read
     - ``FIT_STAGE`` read after a row read
   * - cycle 2, 3 or 4
     - refused
     - 1
     - old words
   * - cycle 5
     - follows the other rules
     - 1
     - old words
   * - cycle 6 or later
     - follows the other rules
     - 0
     - the row

The staging words are no shadow, and no commit uses them. They are written
only by APB and by a row read, and a write to them follows the refusal rules
under Registers.

Reset does not clear the coefficient banks. A row keeps what was written
before the reset, unless the reset ended its row write, and a row never
written holds unknown values. After a reset, software writes the rows it
uses into the inactive bank and commits with the fit-bank bit before the
first event.

.. list-table::
   :header-rows: 1
   :widths: 22 18 7 7 46

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0400 + 4 n
     - FIT_STAGE(n)
     - RW
     - 0
     - bits 17:0 coefficient n of the staged row (signed)

Counters
~~~~~~~~

Each event loads the snapshot registers (``EV_*``) and adds to the event
totals (``TOT_EVENTS`` to ``TOT_DROPPED``, ``TOT_SEEDS_*`` and ``TOT_LOOP_*``)
at one clock edge, the one after its trailer enters the output buffer or after
it is dropped whole. This is no later than the cycle before its trailer is
first valid on ``m_trk_tdata``, so a read whose access phase follows the
transfer of the trailer returns the event's values. A dropped event is loaded
in its place in the event order. Totals saturate at 0xFFFFFFFF.

A hit outside the window and a framing drop are added to their totals at
the rising edge that ends the third cycle after the cycle in which the link
accepted the word. The chi-square and minimum-hit drops of an event are in
their totals when its snapshot is loaded.

A ``CTRL`` write with bit 0 set clears every snapshot register and total
when it acts. The clear wins over an update at the same edge, so an event
loaded at that edge counts nowhere, and the drops of words accepted up to
the third cycle before the access phase are cleared while those of later
words are counted after the clear. A ``CTRL`` write with bit 0 clear has no
effect.

An event dropped whole has ``EV_TRACKS`` of 0, ``EV_INFO`` bit 21 set and bit
19 clear. It counts in ``TOT_DROPPED``, and in ``TOT_MALFORMED``, ``TOT_CUT``
and ``TOT_TRUNCATED`` only through its own flags, so the drop itself never
counts as a truncation.

.. list-table::
   :header-rows: 1
   :widths: 12 18 7 7 56

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0100 + 4 l
     - EV_HITS(l)
     - RO
     - 0
     - bits 31:0 hits kept on layer l+1 up to its close of the event, a
       malformed close included
   * - 0x0118
     - EV_SEEDS_A
     - RO
     - 0
     - bits 31:0 seed hits looped
   * - 0x011C
     - EV_SEEDS_B
     - RO
     - 0
     - bits 31:0 seed hits looped
   * - 0x0120
     - EV_HALTS_A
     - RO
     - 0
     - bits 31:0 halts, one for each road after the first of a seed hit,
       summed over the lanes
   * - 0x0124
     - EV_HALTS_B
     - RO
     - 0
     - bits 31:0 halts, one for each road after the first of a seed hit,
       summed over the lanes
   * - 0x0128
     - EV_NOROAD_A
     - RO
     - 0
     - bits 31:0 seed hits with no road
   * - 0x012C
     - EV_NOROAD_B
     - RO
     - 0
     - bits 31:0 seed hits with no road
   * - 0x0130
     - EV_CANDS
     - RO
     - 0
     - bits 31:0 candidates that entered the candidate buffer
   * - 0x0134
     - EV_TRACKS
     - RO
     - 0
     - bits 31:0 tracks written
   * - 0x0138
     - EV_INFO
     - RO
     - 0
     - bits 7:0 tag, bits 15:8 version, bit 16 malformed, bit 17 cut, bit 18
       candidate buffer full, bit 19 output buffer full, bit 20 some layer
       truncated, bit 21 dropped, bit 22 item truncation
   * - 0x013C
     - EV_PREFIX
     - RO
     - 0
     - bits 7:0 engine A, bits 15:8 engine B
   * - 0x0140
     - EV_LOOP_A
     - RO
     - 0
     - bits 31:0 loop time (see Seeding)
   * - 0x0144
     - EV_LOOP_B
     - RO
     - 0
     - bits 31:0 loop time (see Seeding)
   * - 0x0180
     - TOT_EVENTS
     - RO
     - 0
     - bits 31:0 events output or dropped
   * - 0x0184
     - TOT_MALFORMED
     - RO
     - 0
     - bits 31:0 malformed events
   * - 0x0188
     - TOT_CUT
     - RO
     - 0
     - bits 31:0 cut events
   * - 0x018C
     - TOT_TRUNCATED
     - RO
     - 0
     - bits 31:0 events with a truncated layer, a full candidate buffer, a
       full output buffer or an item truncation (a cut alone counts in
       TOT_CUT only)
   * - 0x0190
     - TOT_DROPPED
     - RO
     - 0
     - bits 31:0 events dropped whole
   * - 0x0194
     - TOT_WINDOW_DROPS
     - RO
     - 0
     - bits 31:0 hits outside a window, all layers
   * - 0x0198
     - TOT_FRAME_DROPS
     - RO
     - 0
     - bits 31:0 framing drops, all layers
   * - 0x019C
     - TOT_CHI_DROPS
     - RO
     - 0
     - bits 31:0 candidates over the chi-square cut
   * - 0x01A0
     - TOT_MINHIT_DROPS
     - RO
     - 0
     - bits 31:0 candidates under the minimum hit count
   * - 0x01A4
     - TOT_SEEDS_A
     - RO
     - 0
     - bits 31:0 seed hits looped
   * - 0x01A8
     - TOT_SEEDS_B
     - RO
     - 0
     - bits 31:0 seed hits looped
   * - 0x01AC
     - TOT_LOOP_A
     - RO
     - 0
     - bits 31:0 loop cycles, as EV_LOOP_A
   * - 0x01B0
     - TOT_LOOP_B
     - RO
     - 0
     - bits 31:0 loop cycles, as EV_LOOP_B

Tables
~~~~~~

Every table register is a shadow (see Tables and commit).

.. list-table::
   :header-rows: 1
   :widths: 22 18 7 7 46

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0200 + 16 l
     - ING_PHI_LOW(l)
     - RW
     - 0
     - bits 15:0
   * - 0x0204 + 16 l
     - ING_PHI_HIGH(l)
     - RW
     - 0
     - bits 15:0
   * - 0x0208 + 16 l
     - ING_SHIFT(l)
     - RW
     - 0
     - bits 2:0
   * - 0x0300 + 32 l
     - FIT_C_CURV(l)
     - RW
     - 0
     - bits 17:0 (signed)
   * - 0x0304 + 32 l
     - FIT_C_PHI0(l)
     - RW
     - 0
     - bits 17:0 (signed)
   * - 0x0308 + 32 l
     - FIT_OFF_PHI(l)
     - RW
     - 0
     - bits 19:0 (signed)
   * - 0x030C + 32 l
     - FIT_C_Z0(l)
     - RW
     - 0
     - bits 17:0 (signed)
   * - 0x0310 + 32 l
     - FIT_C_TANL(l)
     - RW
     - 0
     - bits 17:0 (signed)
   * - 0x0314 + 32 l
     - FIT_OFF_Z(l)
     - RW
     - 0
     - bits 15:0 (signed)
   * - 0x0318 + 32 l
     - FIT_W_PHI(l)
     - RW
     - 0
     - bits 15:0
   * - 0x031C + 32 l
     - FIT_W_Z(l)
     - RW
     - 0
     - bits 15:0
   * - 0x03C0
     - FIT_CHI_SHIFT
     - RW
     - 0
     - bits 4:0
   * - 0x03C4
     - FIT_CHI_CUT
     - RW
     - 0
     - bits 15:0
   * - 0x03C8 + 4 k
     - FIT_ETA_THR(k)
     - RW
     - 0
     - bits 16:0
   * - 0x03D4
     - DUP_N
     - RW
     - 0
     - bits 2:0
   * - E + 0x000
     - ALIGN_X(e)
     - RW
     - 0
     - bits 15:0 ratio, bits 26:16 offset (signed), bit 31 reverse
   * - E + 0x004
     - ALIGN_Y(e)
     - RW
     - 0
     - bits 15:0 ratio, bits 26:16 offset (signed), bit 31 reverse
   * - E + 0x008
     - MIN_HITS(e)
     - RW
     - 0
     - bits 2:0
   * - E + 0x010
     - RZ_DRX(e)
     - RW
     - 0
     - bits 15:0 (signed)
   * - E + 0x014
     - RZ_DRY(e)
     - RW
     - 0
     - bits 15:0 (signed)
   * - E + 0x018
     - RZ_TOL(e)
     - RW
     - 0
     - bits 31:0
   * - E + 0x040 + 4 (3 j + i)
     - SEED_COEF(e, j, i)
     - RW
     - 0
     - bits 17:0 (signed)
   * - E + 0x100 + 32 k
     - PROJ_C_CURV(e, k)
     - RW
     - 0
     - bits 17:0 (signed)
   * - E + 0x104 + 32 k
     - PROJ_C_PHI0(e, k)
     - RW
     - 0
     - bits 17:0 (signed)
   * - E + 0x108 + 32 k
     - PROJ_OFF_PHI(e, k)
     - RW
     - 0
     - bits 19:0 (signed)
   * - E + 0x10C + 32 k
     - PROJ_C_Z0(e, k)
     - RW
     - 0
     - bits 17:0 (signed)
   * - E + 0x110 + 32 k
     - PROJ_C_TANL(e, k)
     - RW
     - 0
     - bits 17:0 (signed)
   * - E + 0x114 + 32 k
     - PROJ_OFF_Z(e, k)
     - RW
     - 0
     - bits 15:0 (signed)
   * - E + 0x118 + 32 k
     - PROJ_WIN(e, k)
     - RW
     - 0
     - bits 15:0 win_phi, bits 27:16 win_z
   * - E + 0x11C + 32 k
     - PROJ_RANGE(e, k)
     - RW
     - 0
     - bits 2:0 bins read each side of ``pb``, within the clip
   * - E + 0x800 + 4 m
     - MAP(e, m)
     - RW
     - 0
     - bits 6:0 first X, bits 11:8 mask X, bits 22:16 first Y, bits 27:24 mask
       Y, bit 30 neg_en, bit 31 pos_en

Meeting requests
----------------

* Several readers of one bank copy (lanes of one engine and ways of the
  other engine's projection) ask for it in one cycle. The bank copy starts
  one chain and returns one hit per cycle. A lane gets its hits in the order
  given under Store reads, and a way gets up to one hit of each bank a
  cycle in any order. Which reader is served first is free and does not
  change the tracks of a complete event.
* The three layer searches of a way finish an item in different cycles:
  the way waits for all three and passes its items on in the order it took
  them.
* The next event's header switches ingest to a new table version while an
  engine still projects the previous event: that projection keeps the
  binning of its own event's version for the predicted bin and the clip.
* A seed hit with roads finds several lanes free: it goes to the
  lowest-numbered one.
* Several lanes offer an item in one cycle: the merge deals up to P of
  them, each to a different way, the least loaded ways first. Which lanes
  are served first, and which of two equally loaded ways takes an item, is
  free.
* Several projection ways have a candidate in one cycle: they leave
  round-robin, one per cycle. Drops under ``min_hits`` leave every way at
  once.
* In both cases the order in which items leave is free, within a seed hit
  and between seed hits, because duplicate removal restores the output
  order from the seed index and the item number.
* Both engines offer a candidate to the fitter in one cycle: they are taken
  alternately. The interleaving is free because duplicate removal restores
  the output order.
* A commit write and an event's first header in one cycle: the event keeps
  the old version.
* A header takes an event's buffer in the cycle in which that event starts:
  the event starts as cut, is not processed, and goes out with prefixes of
  0.
* A cut and the completion of a seed hit in one cycle: the seed hit counts
  as complete if its closing item had been seen and its last item left
  projection in that cycle or before.
* A cut and a full candidate buffer in one event: each engine's prefix in
  the trailer is the lower of the two.
* The end of event k-3 leaves duplicate removal in the cycle in which
  event k is otherwise ready to start: k starts in that cycle.
* A ``COMMIT`` write and the end of a row command: a commit whose access
  phase falls in cycle 4 of the command is refused and must be written
  again, and one in cycle 5 is taken if nothing else refuses it.
* A ``CTRL`` clear and a counter update at the same edge: the clear wins.
* An APB write to a table register and a stage switching to the shadow
  cannot meet, because the shadow is protected from the commit until every
  stage has switched.
* The fitter reads only the active coefficient bank and APB accesses only the
  inactive one.
