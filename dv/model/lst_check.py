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


def read_counters(path):
    counters = {}
    if not os.path.exists(path):
        return None
    with open(path) as f:
        for line in f:
            fields = line.split()
            if len(fields) < 2:
                continue
            name, value = fields[0], int(fields[1], 16)
            if name.upper() not in lst_regs.COUNTER_ADDR:
                try:
                    name = lst_regs.COUNTERS[int(name, 16)]
                except (ValueError, KeyError):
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
    engine's end marker as (prefix, cut, item truncation). An engine's n-th
    start belongs to the n-th event."""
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
    if not tally.check(os.path.exists(path), f"no {path}"):
        return
    try:
        events = read_arrivals(path)
    except (ValueError, IndexError) as error:
        tally.check(False, f"arrival record unreadable: {error}")
        return
    paired = pair_arrivals(results, events)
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


def decode_track(words):
    w0, w1, w2 = words
    par = [lst_core.signed(w0, 18), lst_core.signed(w1 >> 43, 18),
           lst_core.signed(w1 >> 25, 18), lst_core.signed(w1 >> 7, 18)]
    mask = (w1 >> 1) & 0x3F
    ids = [(w2 >> (7 * layer)) & 0x7F for layer in range(6)]
    return par, mask, ids


def check(case_path, outdir, build, sink=None):
    case, stimulus, model = modelled(case_path, outdir, build)
    results = [r for r in model["results"] if not r.stalled]
    tally = Tally()
    targets = stimulus.get("targets", {})
    tb = {"ready_pct": 100, "stall_at_first": 0}
    tb.update(case.get("tb", {}))
    tb.update(sink or {})
    # The sink's cycle patterns and its holds at headers and trailers are
    # used only where the output buffer cannot fill, so they allow no loss
    backpressure = int(tb["ready_pct"]) < 100 or int(tb["stall_at_first"]) > 0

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
    dropped = len(dropped_results)
    if backpressure:
        print(f"events dropped whole: {dropped}")
    if unpredicted:
        print(f"events cut or with a full candidate buffer that the model did not predict: "
              f"{unpredicted}, {unpredicted_match} of them as the model gives them "
              f"for their trailers")

    # COUNTERS
    counters = read_counters(os.path.join(outdir, "counters.txt"))
    expected = expected_counters_observed(model, compared, dropped)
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
    metrics(stimulus, model, compared, counters, targets, tally, build)
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 else 1


def expected_counters_observed(model, compared, dropped):
    from lst_model import expected_counters
    counters = expected_counters(model)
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
    if "TOT_TRUNCATED" in counters and (out_full or dropped):
        del counters["TOT_TRUNCATED"]
    if compared and (compared[-1][1][-1] >> 26) & 1 or dropped:
        for name in ("EV_TRACKS", "EV_INFO"):
            counters.pop(name, None)
    return counters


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


def metrics(stimulus, model, compared, counters, targets, tally, build):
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
    if fitted:
        print(f"fits within one LSB of the double-precision fit: {within}/{fitted} "
              f"= {within / fitted:.5f}")
    rates = []
    if counters:
        for suffix in "AB":
            seeds = counters.get(f"TOT_SEEDS_{suffix}")
            loop = counters.get(f"TOT_LOOP_{suffix}")
            if seeds is not None and loop:
                rates.append(seeds / loop)
                print(f"engine {suffix}: {seeds} seed hits in {loop} loop cycles, "
                      f"{seeds / loop:.4f} per cycle")

    if "efficiency" in targets:
        tally.check(in_map > 0 and found / in_map >= targets["efficiency"],
                    f"efficiency below {targets['efficiency']}")
    if "fit_within_lsb" in targets and build["fit"]:
        tally.check(fitted > 0 and within / fitted >= targets["fit_within_lsb"],
                    f"fit accuracy below {targets['fit_within_lsb']}")
    if "loop_rate" in targets:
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

