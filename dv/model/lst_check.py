import os

import numpy as np

import lst_core
import lst_gen
import lst_regs
from lst_model import egress_words, modelled


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0
        self.reported = 0

    def check(self, ok, message):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if self.reported < 40:
                print("FAIL " + message)
            self.reported += 1
        return ok


def read_counters(path, tally=None):
    """Counter values by name. A line that does not parse fails the check."""
    counters = {}
    if not os.path.exists(path):
        return None
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            try:
                if len(fields) != 2:
                    raise ValueError("two fields expected")
                name, value = fields[0], int(fields[1], 16)
                if name.upper() not in lst_regs.COUNTER_ADDR:
                    name = lst_regs.COUNTERS[int(name, 16)]
            except (ValueError, KeyError) as error:
                if tally is not None:
                    tally.check(False, f"{path}: unparsed line '{line.strip()}' ({error})")
                continue
            counters[name.upper()] = value
    return counters


def read_observed(path):
    """Observed words and the stream cycle each left in, None for a line
    without one."""
    words = []
    cycles = []
    with open(path) as f:
        for line in f:
            text, _, note = line.partition("#")
            text = text.strip()
            if not text:
                continue
            words.append(int(text.split()[-1], 16))
            note = note.strip()
            cycles.append(int(note) if note.isdigit() else None)
    return words, cycles


def split_events(words, cycles=None):
    events = []
    current = []
    for word in words:
        current.append(word)
        if word >> 61 == 7:
            events.append(current)
            current = []
    if cycles is None:
        return events, current
    spans = []
    start = 0
    for event in events:
        spans.append(cycles[start:start + len(event)])
        start += len(event)
    return events, current, spans


def row_release_cycles(words, cycles):
    """Cycles in which an observed event's output-buffer rows were freed: a
    header or trailer row with its word, a track row with its third word."""
    last = len(words) - 1
    return [cycles[n] for n in range(len(words)) if n in (0, last) or n % 3 == 0]


def drop_allowed(result, released):
    """An event may be dropped whole only if the buffer can have held more
    than OUTPUT_ROWS - 2 rows when its header arrived. The header arrives
    after the event is ready, and only rows of earlier events freed from
    then on can still be in use. A row with no known cycle counts as in
    use."""
    since = result.ready - lst_core.SLACK
    in_use = sum(1 for cycle in released if cycle is None or cycle >= since)
    return in_use >= lst_core.OUTPUT_ROWS - 1, in_use


def out_full_allowed(result, released, tracks_written):
    """A track is dropped only when no row is free besides the one reserved
    for its event's trailer. At most the rows of earlier events freed from
    the event's ready cycle on, its header and its written tracks can be in
    use then, so these and the reserved row must reach OUTPUT_ROWS."""
    since = result.ready - lst_core.SLACK
    in_use = sum(1 for cycle in released if cycle is None or cycle >= since)
    return in_use + 2 + tracks_written >= lst_core.OUTPUT_ROWS, in_use


def describe(word):
    kind = word >> 61
    if kind == 1:
        return (f"header tag {(word >> 53) & 0xFF} version {(word >> 45) & 0xFF} "
                f"malformed {(word >> 44) & 1} cut {(word >> 43) & 1} "
                f"truncated {(word >> 37) & 0x3F:02x} malformed layers {(word >> 31) & 0x3F:02x}")
    if kind == 7:
        t = lst_core.decode_trailer(word)
        return "trailer " + " ".join(f"{k} {v}" for k, v in t.items())
    if kind == 2:
        return (f"track0 engine {(word >> 60) & 1} seed {(word >> 52) & 0xFF} "
                f"road {(word >> 45) & 0x7F} KA {(word >> 36) & 0x1FF} KB {(word >> 27) & 0x1FF} "
                f"KC {(word >> 18) & 0x1FF} curv {lst_core.signed(word, 18)}")
    if kind == 3:
        return (f"track1 phi0 {lst_core.signed(word >> 43, 18)} z0 {lst_core.signed(word >> 25, 18)} "
                f"tanl {lst_core.signed(word >> 7, 18)} mask {(word >> 1) & 0x3F:02x}")
    if kind == 4:
        ids = [(word >> (7 * layer)) & 0x7F for layer in range(6)]
        return f"track2 chi2 {(word >> 45) & 0xFFFF} ids {ids}"
    return f"word type {kind}"


def expected_words(result, trailer, tally, backpressure):
    """Expected words of one event for what its trailer reports, after
    checking that the trailer is one the model allows."""
    t = lst_core.decode_trailer(trailer)
    tag = result.event.tag
    full = result.full_prefixes if result.processed else (0, 0)
    if result.egress is not None:
        return egress_words(result)
    if not backpressure:
        tally.check(not t["out_full"], f"event {tag}: output full without backpressure")
    if result.certain:
        if t["out_full"]:
            return result.words(out_full=True, tracks_written=t["tracks"])
        return result.words()

    cut = bool(t["cut"]) if result.cut_uncertain else result.cut
    cand_full = result.cand_full
    prefixes = tuple(t["prefixes"])
    if not result.processed:
        prefixes = (0, 0)
    if not cut and not cand_full:
        tally.check(prefixes == full, f"event {tag}: prefixes {prefixes} without a cut, "
                    f"expected {full}")
        tally.check(t["entered"] == result.entered,
                    f"event {tag}: {t['entered']} entered, expected {result.entered}")
        prefixes = full
    ok = all(p <= f for p, f in zip(prefixes, full))
    tally.check(ok, f"event {tag}: prefixes {prefixes} beyond the seed counts {full}")
    if result.prefix_limit is not None:
        limit = result.prefix_limit
        tally.check(all(p <= m for p, m in zip(prefixes, limit)),
                    f"event {tag}: prefixes {prefixes} above the in-order prefixes {limit} "
                    f"of a full candidate buffer")
    within = sum(1 for engine in (0, 1) for c in result.candidates[engine]
                 if c["seed"] < prefixes[engine])
    entered = t["entered"]
    if cand_full:
        tally.check(entered == lst_core.CANDIDATES_MAX,
                    f"event {tag}: candidate buffer full with {entered} entered")
    tally.check(within <= entered <= lst_core.CANDIDATES_MAX,
                f"event {tag}: {entered} entered, {within} inside the prefixes")

    # A cut can come before the lane reaches the item limit
    item_trunc = bool(t["item_trunc"]) if cut and result.item_trunc else result.item_trunc
    return result.words(prefixes=prefixes, cut=cut, cand_full=cand_full, entered=entered,
                        out_full=bool(t["out_full"]),
                        tracks_written=t["tracks"] if t["out_full"] else None,
                        item_trunc=item_trunc)


def read_arrivals(path):
    """Events in the order they reached duplicate removal, each with its
    tag, its candidates as (engine, seed index) in arrival order and each
    engine's end marker as (prefix, cut, item truncation, started as cut).
    An engine's n-th start belongs to the n-th event."""
    events = []
    started = [0, 0]
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            kind, engine, values = fields[0], int(fields[1]), [int(v) for v in fields[2:]]
            if kind != "S" and started[engine] == 0:
                raise ValueError(f"{path}: '{line.strip()}' before the engine's first start")
            if kind == "S":
                if started[engine] == len(events):
                    events.append({"tag": values[0], "tags": [None, None], "cands": [],
                                   "end": [None, None]})
                events[started[engine]]["tags"][engine] = values[0]
                started[engine] += 1
            elif kind == "C":
                events[started[engine] - 1]["cands"].append((engine, values[0]))
            else:
                if len(values) != 4:
                    raise ValueError(f"{path}: '{line.strip()}' is not an end marker of four "
                                     f"fields")
                events[started[engine] - 1]["end"][engine] = tuple(values)
    return events


def pair_arrivals(results, events):
    """Arrival record of each result, by tag in output order, None where
    none lines up."""
    paired = {}
    index = 0
    for result in results:
        if index < len(events) and events[index]["tag"] == result.event.tag:
            paired[id(result)] = events[index]
            index += 1
    return paired


def load_arrivals(results, path, tally):
    """Arrival records paired with their results, None where the file is
    missing or does not parse, which fails the check."""
    if not tally.check(os.path.exists(path), f"no {path}"):
        return None
    try:
        events = read_arrivals(path)
    except (ValueError, IndexError) as error:
        tally.check(False, f"arrival record unreadable: {error}")
        return None
    return pair_arrivals(results, events)


def forced_prefixes(record):
    """Each engine's prefix as the buffer leaves it: the end marker's
    prefix, lowered to the seed index of every candidate that arrived after
    the buffer held CANDIDATES_MAX."""
    forced = [record["end"][engine][0] for engine in (0, 1)]
    for engine, seed in record["cands"][lst_core.CANDIDATES_MAX:]:
        forced[engine] = min(forced[engine], seed)
    return forced


def check_full_buffers(results, compared, path, tally):
    """A full candidate buffer lowers an engine's prefix to the seed index
    of a candidate that found it full, and to nothing lower. Both engines
    share the buffer, so the room left for the kept seed hits and for the
    first removed one is what the other entries left. The kept seed hits'
    candidates and those of the first removed seed hit must not fit in it,
    and the trailer's prefix must be the one that the arrivals force."""
    full = [(result, words) for result, words in compared
            if result.cand_full or lst_core.decode_trailer(words[-1])["cand_full"]]
    if not full:
        return
    paired = load_arrivals(results, path, tally)
    if paired is None:
        return
    cap = lst_core.CANDIDATES_MAX
    checked = 0
    lowered = 0
    for result, words in full:
        tag = result.event.tag
        t = lst_core.decode_trailer(words[-1])
        record = paired.get(id(result))
        if not tally.check(record is not None and None not in record["end"]
                           and record["tags"] == [tag, tag],
                           f"event {tag}: no complete arrival record at duplicate removal"):
            continue
        arrived = record["cands"]
        tally.check(len(arrived) > cap and t["cand_full"] and t["entered"] == cap,
                    f"event {tag}: {len(arrived)} candidates arrived, trailer flag "
                    f"{t['cand_full']} with {t['entered']} entered")

        # Without a cut or an item truncation every candidate of the model
        # arrives, and each engine ends with its whole seed count
        ends = record["end"]
        if not t["cut"] and not any(end[2] for end in ends):
            model = sorted((engine, c["seed"]) for engine in (0, 1)
                           for c in result.candidates[engine])
            tally.check(sorted(arrived) == model,
                        f"event {tag}: arrivals at duplicate removal differ from the "
                        f"model's {len(model)} candidates")
            tally.check([end[0] for end in ends] == list(result.full_prefixes),
                        f"event {tag}: end markers give prefixes {[end[0] for end in ends]}, "
                        f"expected {list(result.full_prefixes)}")

        prefixes = t["prefixes"]
        forced = forced_prefixes(record)
        for engine in (0, 1):
            tally.check(prefixes[engine] == forced[engine],
                        f"event {tag}: engine {'AB'[engine]} prefix {prefixes[engine]}, "
                        f"the arrivals force {forced[engine]}")
            if prefixes[engine] >= ends[engine][0]:
                continue
            lowered += 1

            # Room rule: entries outside the kept and first removed seed
            # hits take room from both ends of the buffer
            first = (engine, prefixes[engine])
            kept = sum(1 for e, seed in arrived if seed < prefixes[e])
            first_count = sum(1 for c in arrived if c == first)
            other = sum(1 for e, seed in arrived[:cap]
                        if seed >= prefixes[e] and (e, seed) != first)
            tally.check(kept + first_count > cap - other,
                        f"event {tag}: engine {'AB'[engine]} prefix {prefixes[engine]}, but "
                        f"{kept} kept and {first_count} first removed candidates fit in the "
                        f"{cap - other} entries left")
        checked += 1
    print(f"candidate buffer full: {checked} of {len(full)} events checked against their "
          f"arrivals at duplicate removal, {lowered} prefixes lowered by it")


def check_arrivals(results, compared, path, tally):
    """Every event's arrivals at duplicate removal bound its trailer. Each
    candidate that arrives enters the buffer unless it is full, so the count
    entered is the arrivals capped at CANDIDATES_MAX. An engine whose end
    marker arrived without the cut flag finished before the cut, so a cut
    leaves its prefix whole, unless a full buffer or the item limit ends it.
    An event that both engines started as cut never ran, so it goes out cut
    with prefixes of 0."""
    if not compared:
        return
    paired = load_arrivals(results, path, tally)
    if paired is None:
        return
    checked = 0
    bounded = 0
    unstarted = 0
    for result, words in compared:
        if not result.processed:
            continue
        tag = result.event.tag
        t = lst_core.decode_trailer(words[-1])
        record = paired.get(id(result))
        if not tally.check(record is not None and None not in record["end"],
                           f"event {tag}: no complete arrival record at duplicate removal"):
            continue
        checked += 1
        arrived = min(len(record["cands"]), lst_core.CANDIDATES_MAX)
        tally.check(t["entered"] == arrived,
                    f"event {tag}: {t['entered']} entered, {len(record['cands'])} candidates "
                    f"arrived at duplicate removal")
        ends = record["end"]
        if any(end[3] for end in ends):
            unstarted += 1
            tally.check(all(end[3] and end[0] == 0 for end in ends) and t["cut"]
                        and tuple(t["prefixes"]) == (0, 0),
                        f"event {tag}: end markers {ends} started as cut, trailer cut "
                        f"{t['cut']} with prefixes {tuple(t['prefixes'])}, expected a cut "
                        f"with prefixes of 0")
            continue
        if not t["cut"] or t["cand_full"]:
            continue
        for engine in (0, 1):
            prefix, cut, _, _ = ends[engine]
            if cut:
                continue
            bounded += 1
            tally.check(t["prefixes"][engine] == result.full_prefixes[engine],
                        f"event {tag}: engine {'AB'[engine]} ended before the cut with prefix "
                        f"{prefix}, trailer prefix {t['prefixes'][engine]}, expected "
                        f"{result.full_prefixes[engine]}")
    print(f"arrivals: {checked} events checked, {bounded} engine prefixes of cut events "
          f"held whole by an end marker before the cut, {unstarted} events started as cut")


def decode_track(words):
    w0, w1, w2 = words
    par = [lst_core.signed(w0, 18), lst_core.signed(w1 >> 43, 18),
           lst_core.signed(w1 >> 25, 18), lst_core.signed(w1 >> 7, 18)]
    mask = (w1 >> 1) & 0x3F
    ids = [(w2 >> (7 * layer)) & 0x7F for layer in range(6)]
    return par, mask, ids


def check(case_path, outdir, build, sink=None, reset_at=None, probes=False, slowed=False,
          ready_high=False):
    case, stimulus, model = modelled(case_path, outdir, build)
    results = [r for r in model["results"] if not r.stalled]
    tally = Tally()
    tally.check(bool(results) or case.get("tb", {}).get("no_output"),
                "the model expects no event and the case does not say so")
    targets = stimulus.get("targets", {})
    tb = {"ready_pct": 100, "stall_at_first": 0}
    tb.update(case.get("tb", {}))
    tb.update(sink or {})
    # The sink's cycle patterns and its holds at headers and trailers are
    # used only where the output buffer cannot fill, so they allow no loss
    backpressure = int(tb["ready_pct"]) < 100 or int(tb["stall_at_first"]) > 0

    if reset_at is not None:
        check_before_reset(results, outdir, reset_at, backpressure, slowed, tally)

    path = os.path.join(outdir, "observed.txt")
    if not tally.check(os.path.exists(path), f"no {path}"):
        print(f"{tally.passed} passed, {tally.failed} failed")
        return 1
    observed, partial, spans = split_events(*read_observed(path))
    tally.check(not partial, f"{len(partial)} words after the last trailer")

    # EVENTS
    # A loose event missing from the output is taken as dropped whole only
    # where the rows already in use allow it, and every drop must be counted
    compared = []
    index = 0
    dropped_results = []
    released = []

    def drop(result):
        ok, in_use = drop_allowed(result, released)
        tally.check(ok, f"event {result.event.tag}: missing from the output, but at most "
                    f"{in_use} of {lst_core.OUTPUT_ROWS} output rows were in use once it "
                    f"was ready")
        dropped_results.append(result)

    unpredicted = 0
    unpredicted_match = 0
    for result in results:
        tag = result.event.tag

        # Where the model knows the output buffer's rows, a drop is exact
        loose = backpressure and result.egress is None and not result.room
        if result.egress is not None and result.egress[0] == "dropped":
            dropped_results.append(result)
            continue
        if index >= len(observed):
            if loose:
                drop(result)
                continue
            tally.check(False, f"event {tag}: missing from the output")
            continue
        words = observed[index]
        header_tag = (words[0] >> 53) & 0xFF
        if words[0] >> 61 != 1 or header_tag != tag:
            later = [r.event.tag for r in results[results.index(result) + 1:]]
            if loose and header_tag in later:
                drop(result)
                continue
            tally.check(False, f"event {tag}: observed {describe(words[0])}")
            released += row_release_cycles(words, spans[index])
            index += 1
            continue
        t = lst_core.decode_trailer(words[-1])
        if t["out_full"] and result.egress is None:
            ok, in_use = out_full_allowed(result, released, t["tracks"])
            tally.check(ok, f"event {tag}: output full after {t['tracks']} tracks, but at most "
                        f"{in_use} rows of earlier events were in use once it was ready")
        released += row_release_cycles(words, spans[index])
        index += 1
        expected = expected_words(result, words[-1], tally, loose)
        same = words == expected
        if not same:
            print(f"FAIL event {tag}: {len(words)} words observed, {len(expected)} expected")
            for n in range(max(len(words), len(expected))):
                o = words[n] if n < len(words) else None
                e = expected[n] if n < len(expected) else None
                if o != e:
                    print(f"  word {n}: observed {describe(o) if o is not None else '-'}")
                    print(f"  word {n}: expected {describe(e) if e is not None else '-'}")
                    break
        tally.check(same, f"event {tag}: output words differ")
        compared.append((result, words))

        # A cut the model did not predict still fails, but the output is
        # also held against the model under the trailer's own prefixes
        t = lst_core.decode_trailer(words[-1])
        if not same and result.certain and (t["cut"] or t["cand_full"]):
            unpredicted += 1
            shown = result.words(prefixes=t["prefixes"] if result.processed else (0, 0),
                                 cut=bool(t["cut"]), cand_full=bool(t["cand_full"]),
                                 entered=t["entered"], out_full=bool(t["out_full"]),
                                 tracks_written=t["tracks"] if t["out_full"] else None,
                                 item_trunc=bool(t["item_trunc"]))
            unpredicted_match += shown == words
    tally.check(index == len(observed), f"{len(observed) - index} unexpected events at the end")
    check_full_buffers(results, compared, os.path.join(outdir, "arrivals.txt"), tally)
    bounds = check_completion(stimulus["hits"], observed, [span[-1] for span in spans], build,
                              ready_high, tally)
    check_bound_events(case, bounds, tally)
    if probes:
        check_arrivals(results, compared, os.path.join(outdir, "arrivals.txt"), tally)
    else:
        print("arrivals: not checked, the run has no probe at duplicate removal")
    dropped = len(dropped_results)
    if backpressure:
        print(f"events dropped whole: {dropped}")
    if unpredicted:
        print(f"events cut or with a full candidate buffer that the model did not predict: "
              f"{unpredicted}, {unpredicted_match} of them as the model gives them "
              f"for their trailers")

    # COUNTERS
    counters = read_counters(os.path.join(outdir, "counters.txt"), tally)
    notes = {}
    expected = expected_counters_observed(model, compared, dropped, notes)
    loops = None
    if probes:
        loops = check_loops(results, compared, counters, model,
                            os.path.join(outdir, "loops.txt"), tally, expected, notes)
    else:
        for name in ("EV_LOOP_A", "EV_LOOP_B", "TOT_LOOP_A", "TOT_LOOP_B"):
            notes.setdefault(name, "this run has no seed loop trace to time the loop against")
    note_counters(expected, notes, tally)
    if counters is None:
        tally.check(False, "no counters.txt")
    else:
        if model.get("clears") and "TOT_DROPPED" not in expected:
            low, high = drops_after_clear(max(model["clears"]), dropped_results)
            value = counters.get("TOT_DROPPED")
            tally.check(value is not None and low <= value <= high,
                        f"counter TOT_DROPPED: observed {value}, expected {low} to {high} "
                        f"drops after the last clear")
        for name, value in sorted(expected.items()):
            if name in counters:
                tally.check(counters[name] == value,
                            f"counter {name}: observed {counters[name]}, expected {value}")
            else:
                tally.check(False, f"counter {name} missing")

    # METRICS
    metrics(stimulus, model, compared, counters, targets, tally, build, loops)
    check_shows(case, model, compared, dropped, counters, outdir, tally)
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 else 1


def check_completion(hits, observed, trailers, build, ready_high, tally):
    """The trailer of every observed event that a header of its tag + 2 may
    have cut against the completion bound of the build, from what the ports
    show: the headers the links delivered (hits) and the events on the
    output in order with the cycle of each trailer. The cut point is counted
    from the last header of tag + 2 before the trailer, and an event is
    checked only where the next two events on the output carry tag + 1 and
    tag + 2, every link sent the tags from its own to tag + 2 in order with
    none between, and a header of tag + 1 came before that cut point.
    Returns the outcome of every observed event by tag: "checked"
    with its figures, "uncut" or "apart", or None where nothing is
    checked."""
    bound = lst_core.COMPLETION_BOUND.get(build["name"])
    if not ready_high:
        print("completion bound: not checked, m_trk_tready was low out of reset or the run "
              "has a mid-run reset")
        return None
    if bound is None:
        print(f"completion bound: not checked, the {build['name']} build has none")
        return None
    delivered = {}
    links = [[] for _ in range(lst_core.LAYERS)]
    for cycle, layer, word, _ in hits:
        if word >> 62 == lst_core.WORD_HEADER:
            tag = (word >> 28) & 0xFF
            delivered.setdefault(tag, []).append(cycle)
            links[layer].append((cycle, tag))

    def in_order(link, tag, since, cut_point):
        steps = [(t - tag) % 256 for c, t in sorted(link) if since < c < cut_point]
        ours = [n for n, step in enumerate(steps) if step <= 2]
        tail = steps[ours[0]:] if ours else []
        return all(step <= 2 for step in tail) and tail == sorted(tail)

    checked = after = uncut = apart = 0
    least = None
    outcomes = {}
    earlier = {}
    for n, words in enumerate(observed):
        tag = (words[0] >> 53) & 0xFF
        trailer = trailers[n]
        if not tally.check(trailer is not None and None not in trailers[max(n - 3, 0):n],
                           f"event {tag}: a trailer left in no known cycle"):
            continue
        # Tags wrap, so only headers after the last one of a tag 3 to 128
        # behind count
        since = max([c for t in range(tag - 128, tag - 2) for c in delivered.get(t % 256, [])
                     if c < trailer], default=-1)

        # A tag already out in this stretch is a stale one, which the output
        # does not follow with t + 1 and t + 2, so it has no bound
        repeated = earlier.get(tag, -1) > since
        earlier[tag] = trailer
        if repeated:
            apart += 1
            outcomes[tag] = {"outcome": "apart"}
            continue
        taken = [c for c in delivered.get((tag + 2) % 256, []) if since < c < trailer]
        if not taken:
            uncut += 1
            outcomes[tag] = {"outcome": "uncut"}
            continue
        cut_point = max(taken) + 1

        # Headers of tag + 1 and + 2 that the queue rules refused can arrive
        # in order, so the output order is checked as well
        following = [(later[0] >> 53) & 0xFF for later in observed[n + 1:n + 3]]
        if not (following == [(tag + 1) % 256, (tag + 2) % 256]
                and any(since < c < cut_point for c in delivered.get((tag + 1) % 256, []))
                and all(in_order(link, tag, since, cut_point) for link in links)):
            apart += 1
            outcomes[tag] = {"outcome": "apart"}
            continue
        t = lst_core.decode_trailer(words[-1])
        start = cut_point + bound["A"]
        if n >= 1:
            start = max(start, trailers[n - 1] + 2)
        if n >= 3:
            start = max(start, trailers[n - 3] + bound["B"])
        limit = start + bound["per_candidate"] * t["entered"] + bound["end"] + 2 * t["tracks"]
        tally.check(trailer <= limit,
                    f"event {tag}: trailer in stream cycle {trailer}, "
                    f"{trailer - cut_point} cycles after its cut point in cycle {cut_point}, "
                    f"bound cycle {limit} ({t['entered']} candidates, {t['tracks']} tracks)")
        checked += 1
        outcomes[tag] = {"outcome": "checked", "trailer": trailer, "cut_point": cut_point,
                         "limit": limit, "headers": sorted(set(taken))}
        if least is None or limit - trailer < least[0]:
            least = (limit - trailer, tag)
    margin = f", least margin {least[0]} cycles (event {least[1]})" if least else ""
    print(f"completion bound: events checked {checked}{margin}; not checked {uncut} out "
          f"before a header of tag + 2 and {apart} with tags out of order around their cut")
    return outcomes


def check_bound_events(case, outcomes, tally):
    """The events that a case is built to hold to the completion bound must
    be checked, and those for which the specification gives no bound must
    not be."""
    named = case.get("bound")
    if not named:
        return
    if not tally.check(outcomes is not None,
                       f"case {case.get('name')} names events for the completion bound, "
                       f"which this run does not check"):
        return
    for tag in named.get("checked", []):
        seen = outcomes.get(tag, {"outcome": "missing from the output"})
        if not tally.check(seen["outcome"] == "checked",
                           f"event {tag}: completion bound not checked ({seen['outcome']}), "
                           f"though the case is built to check it"):
            continue
        headers = ", ".join(str(c) for c in seen["headers"])
        print(f"completion bound: event {tag} checked, trailer in stream cycle "
              f"{seen['trailer']}, bound cycle {seen['limit']} (margin "
              f"{seen['limit'] - seen['trailer']}), cut point {seen['cut_point']} after the "
              f"headers of tag {(tag + 2) % 256} in cycles {headers}")
    for tag in named.get("unchecked", []):
        seen = outcomes.get(tag, {"outcome": "missing from the output"})
        tally.check(seen["outcome"] in ("uncut", "apart"),
                    f"event {tag}: completion bound {seen['outcome']}, though the "
                    f"specification gives it none")


def check_before_reset(results, outdir, reset_at, backpressure, slowed, tally):
    """Output that left before a mid-run reset, held to the model as a
    prefix of the run: every closed event in order and whole as its trailer
    gives it, every event passed over a drop the rows allowed, and without
    backpressure every event whose emission ended well before the reset
    present. The event cut short by the reset is left to the scoreboard,
    which compares its head."""
    path = os.path.join(outdir, "observed_before_reset.txt")
    if not tally.check(os.path.exists(path), f"no {path}"):
        return
    observed, partial, spans = split_events(*read_observed(path))
    released = []
    index = 0
    dropped = 0
    for result in results:
        if index >= len(observed):
            break
        words = observed[index]
        tag = result.event.tag
        header_tag = (words[0] >> 53) & 0xFF
        loose = backpressure and result.egress is None and not result.room
        if result.egress is not None and result.egress[0] == "dropped":
            continue
        if words[0] >> 61 != 1 or header_tag != tag:
            later = [r.event.tag for r in results[results.index(result) + 1:]]
            if loose and header_tag in later:
                ok, in_use = drop_allowed(result, released)
                tally.check(ok, f"before the reset, event {tag}: missing, but at most {in_use} "
                            f"of {lst_core.OUTPUT_ROWS} output rows were in use once it was ready")
                dropped += 1
                continue
            tally.check(False, f"before the reset, event {tag}: observed {describe(words[0])}")
            return
        t = lst_core.decode_trailer(words[-1])
        if t["out_full"] and result.egress is None:
            ok, in_use = out_full_allowed(result, released, t["tracks"])
            tally.check(ok, f"before the reset, event {tag}: output full after {t['tracks']} "
                        f"tracks with at most {in_use} rows of earlier events in use")
        released += row_release_cycles(words, spans[index])
        index += 1
        tally.check(words == expected_words(result, words[-1], tally, loose),
                    f"before the reset, event {tag}: output words differ")
    tally.check(index == len(observed),
                f"before the reset, {len(observed) - index} events not in the model's order")

    # With a sink that holds no word back an event is out a few cycles after
    # its emission bound, so every event well before the reset must be seen
    if not backpressure and not slowed:
        due = [r for r in results if r.emit_hi + lst_core.SLACK + 3 * len(r.tracks) + 8
               < reset_at]
        tally.check(index + dropped >= len(due),
                    f"before the reset, {index} events observed, {len(due)} due before "
                    f"stream cycle {reset_at}")
    print(f"before the reset: {index} events compared, {dropped} dropped whole, "
          f"{len(partial)} words of the event the reset cut short")


def check_loops(results, compared, counters, model, path, tally, expected, notes):
    """The seed loop as the testbench times it from the hand-off between
    coincidence and the lanes. For each event that neither engine's cut
    touched, the seed hits taken must be the model's and the end marker's,
    and the loop time from the first take to the last must be the end
    marker's (65,535 at most). The totals and the last event's snapshot then
    come from the trace. Returns the per-engine (seed hits, loop cycles)
    that the trace measured over its events."""
    if not tally.check(os.path.exists(path), f"no {path}"):
        return None
    records = ([], [])
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            if not tally.check(len(fields) == 10 and fields[0] == "L"
                               and all(v.isdigit() for v in fields[1:]),
                               f"{path}: unparsed line '{line.strip()}'"):
                continue
            values = [int(v) for v in fields[1:]]
            engine, tag, takes, first, last, stalls, loop, seeds, cut = values
            own = min(last - first + 1, LOOP_TOP) if takes else 0
            records[engine].append({"tag": tag, "takes": takes, "loop": own, "stalls": stalls,
                                    "design_loop": loop, "design_seeds": seeds, "cut": cut})

    # Pair records with events in order by tag, past events that never started
    checked = 0
    totals = []
    for engine in (0, 1):
        suffix = "AB"[engine]
        own = records[engine]
        for record in own:
            tally.check(record["takes"] == record["design_seeds"] or record["cut"],
                        f"engine {suffix} tag {record['tag']}: {record['takes']} seed hits taken, "
                        f"the end marker counts {record['design_seeds']}")
            tally.check(record["loop"] == record["design_loop"] or record["cut"],
                        f"engine {suffix} tag {record['tag']}: loop of {record['loop']} cycles "
                        f"from the first take to the last, the end marker gives "
                        f"{record['design_loop']}")
        position = 0
        for result, words in compared:
            if not result.processed:
                continue
            tag = result.event.tag
            while position < len(own) and own[position]["tag"] != tag:
                position += 1
            if not tally.check(position < len(own),
                               f"engine {suffix} event {tag}: no seed loop record"):
                break
            record = own[position]
            position += 1
            t = lst_core.decode_trailer(words[-1])
            if t["cut"] or record["cut"]:
                continue
            checked += 1
            seeds = result.engine_stats[engine]["seeds"]
            tally.check(record["takes"] == seeds,
                        f"engine {suffix} event {tag}: {record['takes']} seed hits taken, "
                        f"the model has {seeds}")
        totals.append((sum(r["takes"] for r in own), sum(r["loop"] for r in own),
                       sum(r["stalls"] for r in own)))

        # The counters follow from the trace unless a clear or a cut event
        # leaves the design's own share open
        if model.get("clears"):
            notes[f"TOT_LOOP_{suffix}"] = "a counter clear in the stream splits the loop total"
        elif any(r["cut"] for r in own):
            notes[f"TOT_LOOP_{suffix}"] = ("a cut event's loop time stops when the cut reaches "
                                           "the engine, which the trace does not see")
        else:
            expected[f"TOT_LOOP_{suffix}"] = sum(r["loop"] for r in own)
        last = results[-1] if results else None
        if (own and last is not None and last.processed and not last.cut_uncertain
                and not model.get("clears") and own[-1]["tag"] == last.event.tag
                and not own[-1]["cut"]):
            expected[f"EV_LOOP_{suffix}"] = own[-1]["loop"]
        elif not model.get("clears"):
            notes[f"EV_LOOP_{suffix}"] = ("the last event may be cut or has no loop record, so "
                                          "its loop time is not timed by the trace")
    print(f"seed loop trace: {checked} engine events timed, "
          + ", ".join(f"engine {'AB'[e]} {totals[e][0]} seed hits in {totals[e][1]} loop cycles "
                      f"with {totals[e][2]} cycles waiting for a lane" for e in (0, 1)))
    return totals


def expected_counters_observed(model, compared, dropped, notes=None):
    from lst_model import expected_counters
    notes = {} if notes is None else notes
    counters = expected_counters(model, notes)
    if model.get("clears"):
        return counters

    # After a full candidate buffer the snapshot holds the trailer's prefixes
    results = [r for r in model["results"] if not r.stalled]
    last = results[-1] if results else None
    if (last is not None and last.processed and not last.cut_uncertain
            and last.prefix_limit is not None and compared and compared[-1][0] is last):
        t = lst_core.decode_trailer(compared[-1][1][-1])
        counters["EV_PREFIX"] = t["prefixes"][0] | t["prefixes"][1] << 8
        if "EV_INFO" in counters:
            counters["EV_TRACKS"] = t["tracks"]
    if "TOT_DROPPED" in counters:
        return counters

    # The output buffer's rows depend on timing, so the observed output
    # decides what is dropped
    out_full = sum(1 for _, words in compared if (words[-1] >> 26) & 1)
    counters["TOT_DROPPED"] = dropped
    notes.pop("TOT_DROPPED", None)
    if "TOT_TRUNCATED" in counters and (out_full or dropped):
        del counters["TOT_TRUNCATED"]
        notes["TOT_TRUNCATED"] = ("the output buffer filled or dropped an event, and the model "
                                  "does not know which counted events it hit")
    if compared and (compared[-1][1][-1] >> 26) & 1 or dropped:
        for name in ("EV_TRACKS", "EV_INFO"):
            if counters.pop(name, None) is not None:
                notes[name] = ("the snapshot may be that of a dropped event or of the last "
                               "event with a full output buffer")
    return counters


def note_counters(expected, notes, tally):
    """Names every counter left out of the comparison with its reason. A
    counter left out without a reason fails."""
    for name in lst_regs.COUNTERS.values():
        if name in expected:
            continue
        reason = notes.get(name)
        if tally.check(reason is not None, f"counter {name} not compared and no reason given"):
            print(f"counter {name} not compared: {reason}")


def drops_after_clear(clear, dropped_results):
    """Range of drops counted after a clear: a header that arrives after the
    clear's cycle counts, and one that can arrive on either side may."""
    low = sum(1 for r in dropped_results if r.ready >= clear + lst_core.SLACK)
    high = sum(1 for r in dropped_results if r.emit_hi + lst_core.SLACK >= clear)
    return low, high


def inside_map(result, label):
    """A track crosses all six layers with kept hits and its own triplet
    satisfies a road of engine A or engine B."""
    hits = []
    for layer in range(6):
        own = [hit for hit in result.event.hits[layer] if hit[3] == label]
        if not own:
            return False
        hits.append(own[0])
    for engine, layers in enumerate(lst_core.ENGINE_LAYERS):
        if lst_core.covering_roads(result.tables, engine, hits[layers["seed"]][2],
                                   hits[layers["x"]][2], hits[layers["y"]][2]):
            return True
    return False


def metrics(stimulus, model, compared, counters, targets, tally, build, loops=None):
    truth = stimulus.get("truth")
    events = model["events"]
    tracks_total = 0
    fakes = 0
    found = 0
    in_map = 0
    above = 0
    found_above = 0
    within = 0
    fitted = 0
    unsolvable = 0
    truncated = 0
    cut = 0
    for result, words in compared:
        t = lst_core.decode_trailer(words[-1])
        cut += t["cut"]
        if t["cand_full"] or t["out_full"] or t["truncated"] or t["item_trunc"]:
            truncated += 1
        tracks = result.tracks_for(t["prefixes"] if result.processed else (0, 0))
        tracks = tracks[:t["tracks"]]
        tracks_total += len(tracks)
        matched = set()
        for track in tracks:
            labels = [label for label in track["labels"] if label is not None and label >= 0]
            if labels:
                best = max(set(labels), key=labels.count)
                if labels.count(best) >= 4:
                    matched.add(best)
                    continue
            fakes += 1
        if truth is not None and result.processed:
            n = events.index(result.event)
            for label, info in enumerate(truth[n]):
                if info["crossing"] and inside_map(result, label):
                    in_map += 1
                    found += label in matched
                if info["crossing"] and info["pt"] >= lst_gen.PT_MAP:
                    above += 1
                    found_above += label in matched
        if build["fit"]:
            fit_tables = result.tables["fit"]
            for k in range(len(tracks)):
                par, mask, ids = decode_track(words[1 + 3 * k:4 + 3 * k])
                phi = {}
                z = {}
                for layer in range(6):
                    if (mask >> layer) & 1:
                        hit = result.event.hits[layer][ids[layer]]
                        phi[layer], z[layer] = hit[0], hit[1]
                try:
                    ideal = lst_gen.double_fit(fit_tables, mask, phi, z)
                except np.linalg.LinAlgError:
                    unsolvable += 1
                    continue
                fitted += 1
                within += all(abs(p - d) <= 1.0 for p, d in zip(par, ideal))

    print(f"tracks {tracks_total}, fakes {fakes}"
          + (f", fake rate {fakes / tracks_total:.4f}" if tracks_total else ""))
    print(f"events cut: {cut} of {len(compared)}, truncated: {truncated}")
    if in_map:
        print(f"efficiency {found}/{in_map} = {found / in_map:.4f}")
    if above:
        print(f"tracks above {lst_gen.PT_MAP} GeV/c crossing all six layers: "
              f"{found_above}/{above} = {found_above / above:.4f} reported")
    # A track whose double-precision fit has no solution counts against the
    # fit target, because its parameters cannot be shown to be within one LSB
    if fitted or unsolvable:
        print(f"fits within one LSB of the double-precision fit: {within}/{fitted + unsolvable} "
              f"= {within / (fitted + unsolvable):.5f}, {unsolvable} tracks with no "
              f"double-precision solution")
    rates = []
    if loops is not None:
        for engine, suffix in enumerate("AB"):
            seeds, loop, _ = loops[engine]
            if loop:
                rates.append(seeds / loop)
                print(f"engine {suffix}: {seeds} seed hits in {loop} loop cycles, "
                      f"{seeds / loop:.4f} per cycle (seed loop trace)")

    if "efficiency" in targets:
        tally.check(in_map > 0 and found / in_map >= targets["efficiency"],
                    f"efficiency below {targets['efficiency']}")
    if "fit_within_lsb" in targets and build["fit"]:
        tally.check(fitted > 0 and within / (fitted + unsolvable) >= targets["fit_within_lsb"],
                    f"fit accuracy below {targets['fit_within_lsb']}")
    if "loop_rate" in targets:
        tally.check(loops is not None, "the loop rate target needs the seed loop trace")
        tally.check(len(rates) == 2 and min(rates) >= targets["loop_rate"],
                    f"seed loop rate below {targets['loop_rate']}")
    if "loop_saturated" in targets:
        check_loop_saturated(targets["loop_saturated"], model, counters, tally, build)
    if targets.get("no_truncation"):
        tally.check(cut == 0, f"{cut} events cut")
        tally.check(truncated == 0, f"{truncated} events truncated")


LOOP_TOP = 0xFFFF

# Holding limits of the specification (Triplets and Projection)
LANE_FRONT_SEEDS = 3  # seed hits in a lane's input register and encoder
LANE_ROADS = 40       # roads behind a lane's encoder
WAY_ITEMS = 40        # items of a projection way from the merge to its result


def check_loop_saturated(target, model, counters, tally, build):
    """The loop time of an event whose last seed hit cannot be taken within
    65,535 cycles reads 65,535. When that seed hit is taken, each lane holds
    the seed hits in its input register and encoder and, behind the encoder,
    roads of at most 2 + (LANE_ROADS - 2) // R others, because roads leave a
    lane in order and only the oldest and newest of its seed hits can have
    some roads elsewhere. Every other seed hit has left the lanes, and of its
    items all but those held by the ways have been projected. Each projected
    item reads hits_read hits of every projection layer, and a layer whose
    banks have C copies returns at most 2C hits a cycle."""
    engine = target["engine"]
    suffix = "AB"[engine]
    layers = lst_core.ENGINE_LAYERS[engine]["proj"]
    copies = max(build["copies"][layer] for layer in layers)
    results = [r for r in model["results"] if r.processed]
    stats = [r.engine_stats[engine] for r in results]
    seeds = sum(st["seeds"] - st["noroad"] for st in stats)
    roads = sum(st["roads"] for st in stats)
    items = sum(st["triplets"] - st["rz_drops"] for st in stats)
    per_seed = target["roads"] * target["triplets_per_road"]
    tally.check(len(results) == 1 and roads == seeds * target["roads"]
                and items == seeds * per_seed,
                f"engine {suffix}: {seeds} seed hits with {roads} roads and {items} items, "
                f"not {target['roads']} roads and {per_seed} items each")
    reads = [sum(st["proj_reads"][k] for st in stats) for k in range(len(layers))]
    projected_items = sum(st["projected"] for st in stats)
    tally.check(projected_items == items
                and all(r == items * target["hits_read"] for r in reads),
                f"engine {suffix}: {projected_items} items projected with {reads} hits read "
                f"per layer, not {target['hits_read']} hits of every layer per item")
    held = LANE_FRONT_SEEDS + 2 + (LANE_ROADS - 2) // target["roads"]
    left = max(seeds - build["lanes"] * held, 0)
    projected = left * per_seed - build["ways"] * WAY_ITEMS
    floor = max(projected, 0) * target["hits_read"] // (2 * copies)
    print(f"engine {suffix}: {items} items, at least {left} seed hits out of the lanes "
          f"and {projected} items projected at the last seed hit, "
          f"loop time at least {floor} cycles")
    tally.check(floor > LOOP_TOP, f"engine {suffix}: the case cannot fill the loop time")
    if counters is None:
        return
    loop = counters.get(f"EV_LOOP_{suffix}")
    total = counters.get(f"TOT_LOOP_{suffix}")
    tally.check(loop == LOOP_TOP, f"EV_LOOP_{suffix} {loop}, expected {LOOP_TOP}")
    tally.check(total == LOOP_TOP, f"TOT_LOOP_{suffix} {total}, expected {LOOP_TOP}")



# WHAT A CASE SHOWS
# Every case names the faults it exists for in "shows", and each must have
# happened in the run, as the output, the counters and the testbench's
# records see it. A case for plain operation gives an empty list.

def shown_facts(model, compared, dropped, counters, outdir):
    trailers = [lst_core.decode_trailer(words[-1]) for _, words in compared]
    headers = [words[0] for _, words in compared]
    processed = [r for r, _ in compared if r.processed]
    counter = (counters or {}).get

    def loop_stalls():
        path = os.path.join(outdir, "loops.txt")
        if not os.path.exists(path):
            return 0
        with open(path) as f:
            return sum(int(line.split()[6]) for line in f if line.startswith("L "))

    def refusals():
        path = os.path.join(outdir, "regs.txt")
        if not os.path.exists(path):
            return 0
        with open(path) as f:
            return sum(1 for line in f if line.split()[:2] and
                       any(word in ("WE", "RE") for word in line.split()[:2]))

    return {
        "cut": lambda: sum(t["cut"] for t in trailers),
        "cand_full": lambda: sum(t["cand_full"] for t in trailers),
        "out_full": lambda: sum(t["out_full"] for t in trailers),
        "dropped": lambda: dropped,
        "malformed": lambda: sum(t["malformed"] for t in trailers),
        "layer_truncated": lambda: sum(t["truncated"] for t in trailers),
        "item_trunc": lambda: sum(t["item_trunc"] for t in trailers),
        "frame_drops": lambda: counter("TOT_FRAME_DROPS") or model["ingest"]["frame_drops"],
        "window_drops": lambda: counter("TOT_WINDOW_DROPS") or model["ingest"]["window_drops"],
        "version_change": lambda: len({(h >> 45) & 0xFF for h in headers}) - 1,
        "empty_layer": lambda: sum(1 for r in processed
                                   if any(not hits for hits in r.event.hits)),
        "all_roads": lambda: sum(1 for r in processed for st in r.engine_stats
                                 if st["max_roads"] == 128),
        # eight hits in one bin, the least that a dense case builds
        "dense_bin": lambda: sum(1 for r in processed for hits in r.event.hits
                                 if hits and max(np.bincount([h[2] for h in hits])) >= 8),
        "lane_stall": loop_stalls,
        "refusals": refusals,
        "halts": lambda: sum(st["halts"] for r in processed for st in r.engine_stats),
    }


def check_shows(case, model, compared, dropped, counters, outdir, tally):
    shows = case.get("shows")
    if not tally.check(isinstance(shows, list),
                       f"case {case.get('name')} does not name the faults it shows"):
        return
    facts = shown_facts(model, compared, dropped, counters, outdir)
    if not shows:
        print("CASE shows plain operation, no fault")
    for name in shows:
        if not tally.check(name in facts, f"case fault '{name}' has no check"):
            continue
        count = facts[name]()
        if tally.check(count > 0, f"case fault '{name}' did not happen in this run"):
            print(f"CASE shows {name}: {count}")
