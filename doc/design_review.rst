Design review
=============

The plan of the block was reviewed before design work by readers who had no
part in it and got only the requirements and the plan. They worked concrete
cases through it and reported faults they could show. A second review of the
plan found six more cases (S1 to S6). When the engines got encoder lanes, the
revised plan was reviewed again in the same way and its five cases are R10 to
R14. The plan for store read copies, one seed-parameter stage per engine and
projection ways got the same review, and its five cases are R15 to R19.
When projection items came to be dealt to ways one by one, that plan was
reviewed again, and its five cases are R20 to R24. The minimal build still
cut events after that, because a way paid about 2.9 cycles per item for
reading 1.3 to 1.9 hits per layer. The plan to decouple a way's layer
searches, clip each span to the bins its phi window reaches and take one
hit of each parity bank per cycle was reviewed in the same way, and its
four cases are R25 to R28. That review also worked through two hits for
one reader in a cycle while another reader waits, a full result queue on
one layer beside an empty one, a cut during a two-hit response, two hits
of one cycle that tie, and completion counted across ways, and found no
fault in them.

Two faults of the port-level specification were found by reading it against
itself, R29 (the version rule after many commits) and R30 (the busy window
of a fit row command). Their fixes, a version refusal by the open order of
events, busy on exact cycles and a completion bound at the ports, were
reviewed in the same way before the RTL changed, and its four cases are R31
to R34. That review also worked through 400 commits with nothing in flight,
a join onto an earlier event of the same version, resynchronization behind
the last tag, headers of several layers in one cycle with a binding take,
reset, malformed events ahead of a cut and a heavy event ahead of k, and
found no fault in them.

Faults found at the ports showed that an owner with a far-off tag (a
corrupted first tag, or stale owners after a long outage) refused every
header of its parity, and that a close in the cycle of a header reached the
sequencer a cycle late. The new buffer rule (old, ahead and far tags), the
tag check of a layer that has accepted no header, and closes in layer order
in the cycle of their word were reviewed in the same way before the RTL
changed. The first round gave R35 to R40, and the amended rules were
reviewed again, giving R41 to R44. The second round also worked through
skew between links at reset, a corrupted first tag on layers 1, 2 and 6, a
mid-traffic reset, a lagging link at reset, the queue rules and commit
binding with an unconfirmed owner, and repeated tags, and found no fault in
them.

The table keeps each fault that held, with its fix, the tests and runs that
cover it and their status. Runs are named as ``make test`` prints them (a
unit test by its folder under ``dv/unit``, a top-level run as
``<test>/<run>``), and proofs as ``make formal`` prints them
(``<folder>/<file>:<task>``). The status is one of these:

- passing in ``make test`` or ``make formal``,
- proved to a bound only, with its depth,
- failing and listed in ``dv/known_issues.txt``, with the name of its line,
- not yet run, with the reason.

A known issue that does not fail a run, such as a proof that is bounded
only, is named too. The status of ``make test`` and ``make formal`` is that
of the last timed CI run, whose RTL is the landed one, and in which every
run and every proof task passed.

.. list-table::
   :header-rows: 1
   :widths: 27 7 25 25 16

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - R1. With the documents' 0.7 GeV/c map (about 53 roads) at 48 hits per
       layer, about 4 fake roads fire per seed hit. That is about 210 roads
       per engine and event against one road per cycle, and expand asking for
       every mask bin overloads layer 1's store.
     - high
     - The sample's map starts at 2 GeV/c (about one fake road per seed hit).
       Layers 4 to 6 use 4 mm bins so that layer 3 sets the sector. Expand
       reads only occupied bins and pairs adjacent ones into one read. The
       map still fires about 2.4 roads per seed hit on engine A, so the
       engines got encoder lanes (R10).
     - ``make test``: top/sample_2000 (no cut or truncation at the 216-cycle
       period and a loop rate of at least 0.95, checked, and the bank busy
       fractions printed).
     - Passing in ``make test``, no event cut.
   * - R2. Dedup emits one track per cycle, but a 64-bit buffer takes one of
       the three track words per cycle, so a 20-track event loses about 13
       tracks.
     - high
     - One track per buffer row, three 64-bit banks written together. The
       read side serializes.
     - ``make test``: egress (twelve back-to-back 20-track events with no
       idle output cycle and every word checked, and a 128-track event
       followed by a 20-track event), top/all_roads (an event at the
       candidate cap, against the model).
     - Passing in ``make test``.
   * - R3. A full event k, an empty k+1 and a light k+2 at the event period
       overrun the two dedup buffers and mix k+2's candidates into k+1.
     - high
     - Dedup holds three event buffers, and processing of k starts only
       after dedup has finished emitting k-3.
     - ``make test``: top/full_empty_light (a full, an empty and a light
       event at the period, three times, against the model), dedup (300
       sample-like events and 60 full, empty and light events at the period,
       with no start waiting for a buffer), evseq (every start
       compared cycle by cycle with a model that holds it until an event
       buffer is free).
     - Passing in ``make test``.
   * - R4. A repeated or old header selects the buffer that the engines are
       reading, clears its bitmap and writes its SRAMs during reads.
     - high
     - A header is accepted only inside the tag window and only when its
       buffer is free, held by the same tag or held by an older one. Other
       headers and their words are discarded and counted.
     - ``make test``: evseq, which runs lst_ingest with lst_evseq (a
       repeated event and an old tag while the buffer is read, checked for
       clears and framing drops), top/framing (a repeated event against the
       model), evseq/queue_reserve (a full queue keeps its last place for
       the head's buffer, so a later header cuts the head),
       evseq/resync_version (a header that would join an event of an older
       table version than its layer's last one is rejected),
       top/commit_version and top_minimal/commit_version (a link that lost
       an event resynchronizes onto it after a commit bound to the next one,
       with STATUS read while the commit is pending and while it protects
       the shadow, against the model), evseq/reorder
       (lost, early and rejected headers with commits, at random),
       top/stale_owner and top/stale_repeat (a link resynchronizes onto an
       old tag, or repeats an event, after its buffer's event has left; a
       buffer stays owned by its last tag, so both headers are refused), and
       the stale-owner check of the evseq bench.
       ``make formal``: evseq/evseq (fill and processing buffers never the
       same, and a full queue's head is cut or filled).
     - Passing in ``make test`` and ``make formal``. The first RTL freed a
       buffer when its event left, which the two stale runs found at
       sign-off. A buffer now stays owned by its last tag, and the
       outcomes of far-off owning tags are R35 to R44. The version rule of
       a join is R29.
   * - R5. A commit applied at the processing start of k reached k-1's
       candidates still in the fitter and dedup. Ingest binning had no
       shadow, and a coefficient row written in several APB writes could be
       read half written.
     - medium
     - A commit binds to the first events opened after it whose tags are
       all ahead of the tag owning each buffer, so every layer stays on a
       rising version after a lost event. Each stage switches when that
       event reaches it, through an in-band marker downstream. The shadow
       is protected while the commit is in flight. The fit coefficients
       have a shadow bank.
     - ``make test``: csr (writes refused while a commit is in flight),
       evseq (binding, versions of the events around a commit),
       top/map_swap (a map and threshold committed mid-event, against the
       model), top/commit_reorder and top/commit_resync (a commit between
       the headers of a lost event and the next one, against the model),
       top/commit_exact (commits in the cycles around an event's first
       header), top/table_tail_commits (commits in each cycle around a fill
       where processing can start, while earlier events are in the engines,
       the fitter and duplicate removal, changing the minimum hit count, the
       chi-square cut and the duplicate threshold, against the model).
     - Passing in ``make test``.
   * - R6. With one reader owning a store until its chain ends, A's expand
       can hold layer 1 while B's expand holds layer 4, each waiting on the
       other's projection. Nothing moves until a later header cuts the event.
     - high
     - Each bank serves one hit per cycle, round-robin between the readers
       that can take a hit. A reader that cannot take one loses its turn.
       The bank's one head and count lookup is shared round-robin in the
       same way, so a bank starts at most one chain per cycle.
     - ``make test``: store (a reader beside stalled readers on its bank
       keeps one hit per cycle, up to six readers on two copies),
       top/dense_cross and top_minimal/dense_cross (dense bins read by one
       engine's expand and the other's projection at once, against the
       model), top/dense_lanes and top_minimal/dense_lanes (the four lanes
       of one engine and the projection of the other reading the banks of
       layers 1, 2, 4 and 5 at once, against the model). ``make formal``:
       the completion tasks of R13.
     - Passing in ``make test`` and ``make formal``. The gap tasks are
       bounded at depth 36 only (formal/complete:engine_gap).
   * - R7. A 7-bit count wraps at 128 hits in one bin, which then reads back
       empty.
     - medium
     - The count field holds the count minus one.
     - ``make test``: store (128 hits in one bin read back once each),
       top/dense_bin and top/layer_129 (against the model).
     - Passing in ``make test``.
   * - R8. With a full dedup buffer, which candidates were dropped depended
       on the fitter's arbitration, and with a full egress buffer a later
       track could fit after an earlier one was dropped. A model could not
       reproduce either.
     - medium
     - A candidate that finds no room ends its engine's prefix at its seed
       hit. Once egress drops a track it drops the rest of the event's
       tracks, and the trailer gives the count.
     - ``make test``: dedup (overflow, prefix at the lowest dropped seed
       hit), egress (overflow into a stalled sink, header and trailer
       reservation), top/all_roads (candidate buffer full) and
       top/egress_full (output buffer full and an event dropped whole), both
       against the model using the trailers, and top/stress_overfull and
       top_minimal/stress_overfull (both engines fill the buffer), whose
       trailer prefixes are checked against the candidates' arrivals at
       duplicate removal.
     - Passing in ``make test``. The checks are weaker than they read in
       places (dv/weak-checks). A truncated output is not checked against
       the egress rows in use, a cut event that the model cannot settle has
       no lower bound on its prefixes or candidate count, and the drops of
       output before a mid-run reset are not tested. The specification
       leaves open TOT_TRUNCATED for an event dropped whole, output row
       reuse and the backpressure guarantee at the port (spec/port-gaps).
   * - R9. A whole engine at 256 bins and 64 roads is 65,000 to 110,000 cells,
       too large for one layout run. Four independent muxes per road make the
       coincidence about 65,000 cells alone.
     - medium
     - Layout runs unit by unit. Coincidence uses one 4-bit slice select per
       road and layer.
     - ``make pnr`` (outside CI): pnr-unit-pse, pnr-unit-align and
       pnr-unit-coinc, routed with no DRC violation and positive setup and
       hold slack at both corners.
     - pnr-unit-pse, pnr-unit-align and pnr-unit-coinc pass at 2.7778 ns,
       with their tables or map in flops. pnr-unit-expand was stopped twice
       in detailed routing by the out-of-memory killer, at 2.78 ns, and the
       other units are under R19 (pnr/units, pnr/store, pnr/period).
   * - S1. A commit that changes only the road map also swapped the fit
       banks, moving the fitter to an unwritten or stale bank with no flag.
     - high
     - The commit register has a fit-bank bit. The banks swap only when it
       is set. Software writes the whole inactive bank before setting it.
     - ``make test``: csr (the bank follows only commits with the fit-bank
       bit, at their bind), fit (each event fitted from the bank its tables
       name).
     - Passing in ``make test``.
   * - S2. A commit bound to an event that is then malformed or cut before it
       starts was never seen by the engines, so the next event ran with new
       binning and old alignment. The commit could also stay pending and keep
       the shadow protected.
     - high
     - Each event carries its table version. Each stage switches at the
       first event it handles whose version differs from its own, whether or
       not the bound event reached it.
     - ``make test``: evseq (commit bound to a malformed event),
       evseq/reorder (a link loses an event and a commit falls between the
       headers, at random), csr (protection held until the last stage
       switches, engines last), top/commit_lost_event (commits bound to a
       malformed event and to one cut before it starts, against the model).
     - Passing in ``make test``.
   * - S3. One corrupted header tag 65 ahead was accepted and made the layer
       reject the next 64 good events. A link back after a long outage was
       rejected in the same way.
     - high
     - A header passes only 1 to 4 tags ahead. A header outside that window
       is discarded without changing the last tag, and two consecutive tags
       resynchronize the link.
     - ``make test``: evseq, which runs lst_ingest with lst_evseq
       (corrupted tag, long outage, four tags ahead taken and five not),
       top/framing (corrupted header tag and resynchronization, against the
       model).
     - Passing in ``make test``.
   * - S4. Dedup switched its threshold at the next event's start marker,
       which can arrive while it still emits the previous event, so the rest
       of that event used the new threshold.
     - medium
     - The threshold and version are latched with each dedup event buffer at
       its start marker.
     - ``make test``: dedup (threshold latched per buffer), top/dedup_switch
       (a threshold change bound to the event behind a 128-candidate event,
       against the model).
     - Passing in ``make test``.
   * - S5. With "discarded if another kept one ranks before it", a discarded
       candidate M could discard a real track Q that shares no hit with any
       reported track. The rule could also be read as survivors only, so the
       model and the design could differ.
     - medium
     - Only kept candidates discard others. Survival is decided in rank
       order, then the kept candidates are output in output order.
     - ``make test``: dedup (the P, M, Q case).
     - Passing in ``make test``.
   * - S6. An egress buffer of 130 rows with a sink stalled for one event
       period from the header of a 128-track event has no room for the next
       event, which is dropped or truncated.
     - high
     - The buffer holds 384 tracks, more than two events at the candidate cap
       with their headers and trailers.
     - ``make test``: egress (216-cycle stall after a 128-track event, then
       a 20-track event with every word checked), top/all_roads_stall.
     - Passing in ``make test``.
   * - R10. A road with two X hits in one parity bank and one Y hit needs
       two bank cycles, and every bank cycle given to the other engine's
       projection is lost. With expand no faster than the encoder, a road
       FIFO never wins these stalls back, so about 20 of them cut the
       242-road event.
     - high
     - Each engine has four encoder lanes, each with its own expand, so the
       engine's road rate is well above one per cycle. The roads of a seed
       hit share their bin reads.
     - ``make test``: top/sample_2000 and top/sample_2000_spread (no cut,
       bank busy fractions printed), expand (road and triplet rates, each
       bin read once per seed hit).
     - Passing in ``make test``, no event cut in either sample run.
   * - R11. Releasing an engine's buffer at its last read would let event
       k+1 start and switch the engine's tables under k's tail. A commit
       bound to k+1 that raises the minimum hit count would drop k's last
       candidate.
     - high
     - An engine starts k+1 only after it has sent k's end marker, so it
       never holds two events or two table versions.
     - ``make test``: top/table_tail and top/table_tail_commits (commits
       bound to the event after a heavy one, checked against the model),
       top/lane_tail_switch and top_minimal/lane_tail_switch (every table
       committed while a lane still holds the old event's last seed hit).
     - Passing in ``make test``.
   * - R12. Measuring the loop rate in front of a deep FIFO made the 0.95
       target impossible to miss. The encoder halts the loop once per extra
       road, so at 2.4 roads per seed hit one encoder runs at 0.41 whatever
       the FIFO holds. This would have eased a requirement.
     - high
     - The loop rate counts seed hits taken by the encoder lanes, halts and
       stalls included. There is no FIFO in front of the lanes, but each
       lane holds the roads of several seed hits behind its encoder (up to
       40 roads).
     - ``make test``: top/sample_2000 and top/sample_2000_spread (loop rate
       of at least 0.95 on each engine), engine/seed_1 to engine/seed_14
       (ten runs, loop time checked against the dispatch handshake).
     - The check passes in ``make test``, but the fault is fixed only in
       part (perf/loop-rate). The rate is still counted in front of
       buffering, because behind its input register a lane takes in further
       seed hits while earlier ones are still in expand or wait on
       projection (a lane held up to 16 of an event's 48 in
       top_minimal/sample_200). It stays high while expand and projection
       fall behind, and engine A reads 0.991 in top_minimal/sample_200,
       whose projection is slow enough to cut events. The loop rate therefore does not show that the engines keep
       up, and the no-cut checks of the sample runs (R1, R10, R14) do. The
       top-level check also takes the rate from the design's own TOT_LOOP
       counter (dv/weak-checks).
   * - R13. A budget of "roads plus 40 cycles" fails on correct hardware.
       All 128 roads on the 48th seed hit need about 211 cycles, and a
       light engine needs more than its roads plus 40.
     - medium
     - The budget is the event window itself, checked on the sample in
       both arrival cases. The completion proof states its bound from the
       seed count, the road count and the lane count.
     - ``make test``: top/all_roads. ``make formal``: the eight engine
       tasks complete/complete:engine_a_cut, engine_b_cut, engine_a_gap and
       engine_b_gap, each also with the suffix _two_ways.
     - Passing in ``make test`` and ``make formal``. The gap tasks are
       bounded at depth 36 only (formal/complete:engine_gap).
   * - R14. A condition on how links deliver an event, set beside the
       period target, would have eased it. A link may spread an event over
       the whole period, and the deadline is the earliest header of k+2 on
       any layer.
     - medium
     - The sample runs both as generated and with every link spreading its
       events over the whole period, with skew between layers. Neither may
       cut an event.
     - ``make test``: top/sample_2000_spread (no cut or truncation, every
       link spreading each event over the period with up to 8 cycles of
       skew between layers).
     - Passing in ``make test``, no event cut.
   * - R15. With two projection ways, two items of one seed hit that share
       all their hits could enter both ways together. The way that waits on
       a busy bank copy would let the second item reach duplicate removal
       first and win a chi-square tie. Without the fitter every chi-square
       is 0, so every tie would depend on the other engine's traffic.
     - high
     - Each item carries its item number, and duplicate removal orders
       items and breaks ties by it (R21), so the way an item takes never
       changes which duplicate survives. The first fix, all items of a seed
       hit through one way, was replaced by dealing items one by one (R22).
     - ``make test``: seed_duplicates on all five builds (top, top_minimal,
       top_no_fit, top_no_rz, top_no_dedup), with ties inside one seed hit
       against the model, project at one way and at the minimal build's
       six, top_minimal/sample_2000 and top_minimal/sample_2000_spread.
       ``make formal``: ways/ways:one, ways/ways:two and ways/ways:four
       (every item enters exactly one way and reaches it once and
       unchanged, with the lanes free), ways/lanes:a_one, ways/lanes:a_two
       and ways/lanes:b_two (the same with the real lanes).
     - Passing in ``make test`` and ``make formal``. The ways/lanes tasks
       are bounded at depth 32 only (formal/ways:lanes). The order proof
       that the fix rests on runs at 4 candidates a buffer
       (formal/dedup).
   * - R16. Hits on consecutive cycles into one bin, or into two bins that
       share a row of the head and count-1 macro, read a row in the cycle
       the previous hit writes it.
     - checked, no change
     - The store writes the table one cycle after its read through the fill
       stage, and every read copy takes the same write in the same cycle.
     - ``make formal``: store/store:fill (5 readers on 2 copies) and the
       eleven read tasks (3 readers on 2 copies), store/store:read_shape,
       store/store:read_turn and store/store:read_r0 to read_r2b1.
       ``make test``: store, top/dense_bin, top/layer_129.
     - Passing in ``make test`` and ``make formal``.
   * - R17. Dispatch gives a seed hit to the lowest free lane. With lanes 0
       and 1 on copy 0, a light stretch of the loop would load copy 0 and
       leave copy 1 idle.
     - medium
     - Lanes alternate over the copies from copy 0 and projection ways take
       the copies from the last one down. The copy count is sized per layer
       and build on the heaviest events.
     - ``make test``: store (busy per copy and bank with four lanes and one
       or two ways on two copies, and both copies of a bank reading in the
       same cycle), top/sample_2000_spread and
       top_minimal/sample_2000_spread (the busy fraction of each copy
       printed).
     - Passing in ``make test``. The minimal build's ten readers on three
       copies are run at top level only.
   * - R18. The minimal build projects up to 280 triplets of engine A in one
       event. At about 0.7 to 1.25 reads per triplet and layer, one copy of
       layer 6 needs 100 to 175 cycles of reads whatever the number of ways.
     - high
     - Copies are sized per layer for each build's ways, and the sample runs
       print the reads per projected triplet and layer.
     - ``make test``: top_minimal/sample_2000 and
       top_minimal/sample_2000_spread.
     - Passing in ``make test``. With the layer searches of R25 to R28 no
       event is cut at six ways and three copies. The least margin in the
       spread run is 3 cycles against 16 aimed at, listed as
       perf/minimal-margin.
   * - R19. The seed-parameter stage does not shrink at the layout size, and
       a projection with several ways or a store with more readers grows
       past what a 24 GB machine can place.
     - medium
     - make pnr places lst_expand_par, one projection way, the whole
       lst_project at the default P and lst_store at the largest reader
       count of a shipped build. The layout tops hold wide tables and
       bitmaps in flops written through a narrow port, so each unit is
       placed with its real fan-in.
     - ``make pnr`` (outside CI): pnr-unit-expand_par, pnr-unit-project_way,
       pnr-unit-project and pnr-unit-store. Their sizes come from
       synth-unit-expand_par, synth-unit-project_way, synth-unit-project and
       synth-unit-store (the README's per-unit synthesis table).
     - pnr-unit-expand_par passes on the landed stage (28,256 cells, no
       negative slack, 0 DRC). pnr-unit-store routed with 0 DRC and 36,662
       cells at 8 readers on 2 copies, before the two-hit reads, and missed
       hold at BC by 5.8 ps. At the minimal build's 10 readers on 3
       copies it was stopped in detailed routing (pnr/store).
       synth-unit-project_way gives 58,647 cells on the landed way (R28).
       The 10-reader store synthesizes to 38,396 cells.
       pnr-unit-project_search passes (7,674 cells, 0 DRC, no negative
       slack). pnr-unit-project_way stopped twice in hold repair at
       clock tree synthesis (-140.4 ps, then -216.8 ps with the seed queue in
       its layout top), and pnr-unit-project stopped once there (-239.2 ps
       after repair, on inputs timed from the ideal edge against 279 to
       624 ps of clock network latency) (pnr/units). These runs and
       syntheses were made at 2.78 ns and not yet at 2.7778 ns
       (pnr/period). pnr-unit-project_search has since passed at 2.7778 ns
       on the final RTL (6,869 cells, 0 DRC, no negative slack).
   * - R20. Default build, seed hit 0 has three triplets and all fail the
       R-z filter. If no item carries a count, zero items cannot be told
       from items not yet made, and the prefix either waits until the cut
       or counts the seed hit too early.
     - high
     - Every seed hit that reaches a lane closes with its last item or a
       bare end marker, either carrying the count of items that passed the
       filter (0 allowed). A seed hit with no road completes at the loop. An
       item leaves projection at its handshake toward the fitter's arbiter
       or at its minimum-hit drop, and a seed hit is complete once it is
       closed and nothing of it is left inside.
     - ``make test``: top/curved_10, the sample runs, engine (an assertion
       that no completion is reported while an item of its seed hit is
       inside projection, with one and six ways), expand (closing counts).
       ``make formal``: complete/complete:engine_a_cut_two_ways,
       engine_b_cut_two_ways, engine_a_gap_two_ways, engine_b_gap_two_ways,
       and ways/lanes (completion reported only for a closed seed hit with
       nothing inside).
     - Passing in ``make test`` and ``make formal``. The gap tasks are
       bounded at depth 36 (formal/complete:engine_gap) and the lanes tasks
       at depth 32 only (formal/ways:lanes). In runs that cut events on
       purpose, a prefix that stops short is not caught where the model
       cannot settle the cut, because such an event has no lower bound on
       its prefixes (dv/weak-checks).
   * - R21. Minimal build, four ways: items 0 and 1 of seed hit 5 go to ways
       0 and 1, item 1 reads fewer hits and arrives first, and a buffer
       that keeps arrival order emits 1 before 0.
     - medium
     - Dedup's output position and its chi-square tie-break compare the key
       (engine, seed index, item number), counted across the buffer as the
       position was before, so no list is searched or kept sorted.
     - ``make test``: dedup (one seed hit's items arriving in order,
       reversed and shuffled, with ties in chi-square), seed_duplicates on
       all five builds (ties inside one seed hit whose items read different
       numbers of hits). ``make formal``: dedup/dedup:order.
     - Passing in ``make test`` and ``make formal``. The order task runs at
       4 candidates a buffer and reads dedup's internal state encodings, and
       128 candidates are checked in simulation only (formal/dedup).
   * - R22. The minimal build was sized against the 300-cycle window of the
       130-cycle arrival. The spread run's window is about 209 cycles, and
       280 items at 2.9 way-cycles each need 203 cycles at P = 4 even with
       perfect dealing.
     - high
     - The merge deals up to P items a cycle to different ways. P and the
       copies are sized together on the spread run, and every copy's busy
       fraction is printed.
     - ``make test``: top_minimal/sample_2000 and
       top_minimal/sample_2000_spread with the longest start to release
       beside the window.
     - Passing in ``make test`` since the layer searches of R25 to R28
       (3 and 14 of 2,000 events cut with the dealt items alone, 31 and
       260 before the deal). The margin is listed as perf/minimal-margin.
   * - R23. Without the fitter and the R-z filter only the minimum-hit check
       removes items, so at a low minimum an event could pass the
       128-candidate buffer and one candidate a cycle into the back end.
     - medium
     - The minimal build's runs print candidates per event after the
       minimum-hit check, mean and maximum.
     - ``make test``: top_minimal/sample_2000 and
       top_minimal/sample_2000_spread.
     - Passing as a figure: mean 38.6 and at most 56 candidates an event
       against 128 places, and both runs pass.
   * - R24. All 128 roads firing on a crowded bin give far more than 255
       items. An 8-bit count would wrap and complete the seed hit early, and
       the last event of a burst is never cut, so time does not bound it.
     - low
     - A 10-bit item number. A seed hit that would pass more than 1,023
       items ends its engine's prefix there, with the item truncation flag
       in the trailer, EV_INFO and TOT_TRUNCATED.
     - ``make test``: top_no_rz/item_limit (exactly 1,023 items, then
       1,129) against the model, expand (runs at and past the limit),
       engine (the item limit event), egress and csr (the flag and count).
     - Passing in ``make test``.
   * - R25. A commit bound to event k+1 changes layer 4's shift from 3 to
       2, and k+1's header reaches ingest while engine A still projects k.
       A clip taken from ingest's live binning reads bins 22 to 28 in place
       of 11 to 14 and finds no hit, so the candidate is dropped or leaves
       with the wrong mask.
     - high
     - The clip uses the binning of the event's own table version, which
       the engine holds from its processing start, as the predicted bin
       already does.
     - ``make test``: top_minimal/commit_shift (a commit that changes layer
       4's shift from 3 to 2 binds to the event behind a heavy one, whose
       header arrives 40 cycles after the heavy event is filled, while its
       layer 4 reads need at least 448 cycles, against the model).
     - Passing in ``make test``, on the way before this change and on
       the decoupled way.
   * - R26. With ``phi_low`` 1000, shift 3, ``phi_pred`` 1010, ``win_phi``
       20 and range 2, a 9-bit unsigned low bound (990 - 1000) wraps to
       bin 510. The span 510 to 3 is empty, and the hit at strip 1004 (bin
       0, residual 6) that the specification keeps is never read. The top
       edge at bin 511 fails the same way.
     - high
     - Both bounds are signed, as wide as the prediction, floor-shifted and
       cut to 0 to 511 at the end. The span is empty only when its high
       bound is below 0, its low bound above 511, or the clip misses the
       range.
     - ``make test``: project_way (windows across bin 0 and bin 511 and a
       prediction outside 16 bits, against the model), top/edge_roads.
       The model's own tests (``dv/model/test_lst_model.py``, outside
       make) check the span at both edges and out of reach.
     - Passing in ``make test``.
   * - R27. Without the fitter, the R-z filter and duplicate removal every
       candidate is a track. Egress sends 3n + 2 words for n tracks, so
       above about 71 tracks an event on average its buffer fills and
       events are truncated, and above about 105 candidates the emission
       of duplicate removal outlasts the period.
     - medium
     - The minimal build's runs print the candidates per event and the
       egress buffer's peak fill. The sample's mean of 38.6 and maximum of
       56 are inside both limits.
     - ``make test``: top_minimal/sample_2000 and
       top_minimal/sample_2000_spread (no truncation, with both figures
       printed).
     - Passing in ``make test``: no cut or truncation in either run, a
       mean of 38.6 and a maximum of 56 candidates, and at most 39 egress
       rows filled.
   * - R28. Job and result queues per layer and a second hit path per layer
       add an estimated 15,000 to 20,000 cells to a way of 45,000, near the
       about 60,000 cells that one layout run fits in 24 GB.
     - medium
     - The layer search is a module of its own (lst_project_search). The
       way's synthesized cells are given before and after the change, and
       past about 55,000 cells make pnr places the search on its own.
     - ``make synth-unit-project_way`` and the projection layout runs
       (``make pnr-unit-project_search``, ``make pnr-unit-project_way``,
       ``make pnr-unit-project``), outside CI.
     - The search layout passes (7,674 cells). The way layout stopped twice
       in hold repair at clock tree synthesis, and the lst_project layout
       stopped once at the same step (pnr/units). synth-unit-project_way gave 45,034 cells before
       the change and 58,647 after it, with 12 shared job and result slots
       per search (separate queues gave 63,790). The way is past 55,000
       cells, so the flow now lays out one search (7,447 cells) and places
       three as macros in the way (37,056 cells) and in lst_project (39,033
       cells), both before the seed queue was added to the layout tops.
       These runs were made at 2.78 ns and not yet at 2.7778 ns
       (pnr/period). The search has since passed at 2.7778 ns (R19).
   * - R29. 400 commits apply with nothing in flight, taking the table
       version from 1 to 145, and the next event is opened by layer 1. The
       headers of layers 3 to 6 join it one to six cycles later and were
       refused as joining an older version (by 112, mod 256), so the event
       was cut. The specification also said that a join onto the newest
       event is never refused.
     - high
     - A header is refused for its version only when the event it would
       join was opened in an earlier cycle than its layer's last event (the
       owner of the buffer of the layer's last accepted header at the end of
       that cycle) and the two versions differ. No modular distance is used.
     - ``make test``: top/commit_many and top_minimal/commit_many (against
       the model), evseq/many_commits, evseq/late_join, top/commit_late_join
       and top_minimal/commit_late_join, top/commit_version (a refusal that
       still acts). ``make formal``: evseq/version (the new refusal equals
       the old compare wherever fewer than 128 commits lie between the two
       events).
     - Passing in ``make test`` and ``make formal``.
   * - R30. The specification said that a fit row command's busy clears
       "within 4 cycles", and the next APB access comes 2 cycles after the
       command at the earliest. A FIT_STAGE, FIT_CMD or COMMIT write 2 to 4
       cycles after the command, and a busy read up to 5 cycles after it,
       had no certain outcome, so the refusal of a COMMIT while busy could
       not be tested at the ports.
     - medium
     - Busy lasts exactly cycles 1 to 4 after the command's access phase, in
       every build and for a write as for a read, counted in lst_csr. A row
       read loads the staging words at the end of cycle 4. The specification
       gives the cycle table, and assertions hold the busy length, the
       coefficient response inside it and the refusals.
     - ``make test``: csr (an access in each of cycles 2 to 6 after row
       writes and row reads, in the builds with and without the fitter),
       top/fit_busy, top/commit_busy, top/commit_protect and the same runs
       of top_minimal, against the model.
     - Passing in ``make test``.
   * - R31. Layer 1 joins event 40 in the cycle in which layer 2 takes 40's
       buffer with 42 and binds a pending commit, then sends nothing more.
       The specification kept the shadow protected until every layer had
       accepted a header of the new version, while the design, whose layer 1
       took 42's tables at its header of 40, releases it once 42 has left.
     - medium
     - The shadow is protected from the commit write until the bound event
       has reached duplicate removal and every layer's last event has the
       new version or a later one. The design already behaved so.
     - ``make test``: evseq/silent_link (the layer versions against the
       rule), top/commit_late_join, top/stopped_link,
       top/stopped_link_silent, top/stopped_link_reset,
       top/stopped_link_silent_reset and the same runs of top_minimal
       (STATUS bit 1 and the refused writes while a stopped layer alone
       holds the protection, then the link's header or a reset).
     - Passing in ``make test`` (spec/stopped-link).
   * - R32. Tags 19, 20, 21, 23, 25 and 26 in order, with 20 running long
       and uncut. Event 23 waits behind 20 although its cut point has
       passed, and in the minimal build its trailer leaves one cycle after
       the completion bound.
     - medium
     - The bound applies to event k only when k, k+1 and k+2 have
       consecutive tags on every link that sent them and a header of k+1 was
       delivered before the cut point, so every earlier event has lost its
       buffer by then.
     - ``make test``: the model's unit tests
       test_completion_bound_skips_a_tag_gap and CompletionCases,
       top/bound_skip and top_minimal/bound_skip (this stream with 20
       heavy, where 20, 21 and 23 must stay unchecked and 25 and 26 must be
       checked), and the completion-bound check of every top-level run with
       the output ready throughout (stress_lag skips tags on both builds).
     - Passing in ``make test``.
   * - R33. The first header of the event that cuts k is refused by the
       queue rules and the same tag is accepted on another link 30 cycles
       later. The ports cannot tell which header cut k, so a bound counted
       from the first one is 30 cycles too tight.
     - medium
     - The bound is counted from one cycle after the last delivery of a
       header of the cutting tag before k's trailer, which is never earlier
       than the true cut point.
     - ``make test``: top/bound_refused and top_minimal/bound_refused, where
       the header that cuts 64 is refused on layer 1 by the last-place rule
       and accepted on layer 2 400 cycles later, and the completion-bound
       check of every qualifying top-level run.
     - Passing in ``make test``. No top-level case places a skewed link behind a duplicate
       removal backlog.
   * - R34. A reset pulse falls in cycle 1 of a fit row read, and a COMMIT
       comes in the first cycle out of reset. The busy cycles said it is
       refused, the reset rule that it is taken.
     - low
     - A reset ends a row command, and the busy cycles hold only where no
       reset falls in cycles 0 to 4.
     - ``make test``: csr (test_reset_in_row_read, shown failing on a copy
       whose busy is not reset).
     - Passing in ``make test``.
   * - R35. All links aligned, event y-1 filled and processing. Layer 3
       delivers headers y-20 and y-19 in place of y. y-19 passes by
       resynchronization and, being more than 16 tags behind the owner,
       would take the buffer and cut y-1 before y+1 begins.
     - medium
     - A far tag (18 to 128 behind, as tags of one buffer differ by an
       even number) does not take an owner that its layer
       joined, that is filled and whose event still uses the buffer, read
       at the start of the cycle. y-19 is refused and only y is lost.
     - ``make test``: top/far_refused and top_minimal/far_refused (the
       header one cycle after the fill, the earliest at which the
       registered state shows it), evseq/far_in_use.
     - Passing in ``make test``.
   * - R36. With the close a cycle earlier, the trailer right after the
       128th or 129th hit fills the event a cycle earlier, and the engines
       could read a buffer whose last store write is still in flight.
     - medium
     - The store writes its hit RAM a cycle after a fill, in port cycle
       P+3 of the last hit, and processing starts in P+4 at the earliest,
       so they never overlap. An assertion holds the write stage off the
       processing buffer in the evseq bench and in the sequencer proof.
     - ``make test``: evseq/trailer_128, evseq/trailer_129,
       top/layer_128_start and top_minimal/layer_128_start (tracks that
       need the last stored hit, and the truncated bit after 129 hits).
       ``make formal``: evseq/evseq.
     - Passing in ``make test`` and ``make formal``. The margin is zero
       cycles.
   * - R37. Out of reset, layer 2 sends 108 (a corrupted 100) after layer
       1's 100. 108 is ahead, takes the buffer, and the true even tags 100
       to 106 are old behind it, refused on every link and lost with no
       output.
     - medium
     - An owner opened by a layer's first header since reset and joined
       by no other layer is unconfirmed, and a header of another tag from
       any other layer takes it. Out of reset, 100, 108 and 100 again go
       out cut and 102 on is whole.
     - ``make test``: top/corrupt_first_near and
       top_minimal/corrupt_first_near (116 for 100), evseq/first_tag_near,
       evseq/first_tag_layer1 (the corrupted tag on layer 1),
       evseq/opener_resync, top/opener_resync and top_minimal/opener_resync
       (a resynchronized header from the opener's own layer, held to the
       ordinary rule).
     - Passing in ``make test``.
   * - R38. The plan said that returning tags are refused after an outage
       of 240 to 255 events for at most 16 events. Worked through, it is
       236 to 254 events (mod 256) and at most 19 events, because the
       owners' own tags are refused too, and after 236 every other one of
       the 19 (ten).
     - low
     - The specification states 236 to 254 and 19 events (spec/tag-recovery).
     - ``make test``: top/outage_edges and top_minimal/outage_edges
       (outages of 237, 254 and 255 events, with 19, 2 and 1 returning
       tags refused), top/outage_236 and top_minimal/outage_236 (ten of
       the first 19 refused).
     - Passing in ``make test`` (spec/tag-recovery).
   * - R39. The plan put the limit of a lagging link at 16 events. It is
       17, or 18 by the place of the header in the period, and from 19 the
       link takes buffers with its stale tags.
     - low
     - The specification states the limits and the extra cut events
       (spec/tag-recovery).
     - ``make test``: top/lag_refused, top/lag_taken, top/lag_places
       (lags of 1, 2 and 18), top/lag_even (lags of 20 and 140),
       top/lead_steps (leads of 2, 3, 17 and 18) and the same runs of
       top_minimal.
     - Passing in ``make test`` (spec/tag-recovery).
   * - R40. Far tags take from one another in turn, so one cycle can hold
       two owner records of the same tag. A close matched by tag could
       count for a record its layer never joined.
     - low
     - A close counts only for the owner that its layer joined, and only
       if no lower layer's header took the buffer earlier in the cycle.
     - ``make test``: top/corrupt_first_near and
       top_minimal/corrupt_first_near (two records of 100 in one cycle),
       evseq/first_tag_near, evseq/malformed_take, evseq/close_other_tag.
     - Passing in ``make test``.
   * - R41. Layer 6 silent, layers 1 to 5 send 0 to 5, stop for 130
       periods and resume at 136. The owners 4 and 5 are unfilled and in
       use, every live layer joined them, and the first amendment refused
       every far header from a layer that joined its owner, for about 126
       events.
     - medium
     - The far exception holds only while the owner is filled. 137 and
       138 take and cut 5 and 4 at once.
     - ``make test``: top/silent_layer_outage and
       top_minimal/silent_layer_outage, evseq/long_outage_silent.
     - Passing in ``make test``.
   * - R42. The R35 burst after y-1 has left (light events) takes the
       buffer: an extra cut event of y-19 goes out, and y and y+1 are
       lost.
     - low
     - None. An 8-bit tag cannot tell the burst from a link back after an
       outage. The specification states the outcome (spec/tag-recovery).
     - ``make test``: top/far_taken and top_minimal/far_taken,
       evseq/far_left, top/resync_behind and top_minimal/resync_behind
       (16 behind the owner refused, 18 behind it taken).
     - Passing in ``make test`` (spec/tag-recovery).
   * - R43. The amendment did not say at which point of the cycle the
       joined, filled and in-use state of the far exception is read.
     - low
     - It is the registered state at the start of the cycle, as for the
       fourth-place rule.
     - ``make test``: top/far_refused and top_minimal/far_refused,
       evseq/far_in_use.
     - Passing in ``make test``.
   * - R44. A flipped bit turns layer j's header k into k+1, which passes
       the tag check and takes the buffer of k-1, cutting it if it still
       uses the buffer, even while it is processed. k misses layer j and
       the k+1 event is malformed.
     - low
     - None. The rule is unchanged and the specification states the
       outcome for k+1, k+2 and k+3 and for a lost header
       (spec/tag-recovery).
     - ``make test``: top/corrupt_steps and top_minimal/corrupt_steps
       (k+1 after k-1 has left, k+2, k+3 while k-1 waits for a layer, and
       a lost header).
     - Passing in ``make test`` (spec/tag-recovery). No case cuts k-1
       while it is processed.
