#!/usr/bin/env python3

import argparse
import hashlib
import json
import os
import pickle
import sys

import numpy as np

# keep the source folder free of byte code
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lst_core  # noqa: E402
import lst_regs  # noqa: E402
from lst_core import BUILDS  # noqa: E402

# Cycles around a mid-stream commit in which no first header may fall, so
# that an APB access that starts late cannot move the commit across a
# header. A case with exact commits has the testbench fail every late access
# instead, and binds each commit by the rule for a header in its own cycle.
COMMIT_GUARD = 4

# Model passes over a stream with mid-stream ops
PASSES_MAX = 4


class Uncertain(Exception):
    pass


# REGISTER OPERATIONS

NEVER = float("inf")


def in_flight_bounds(index, results):
    """(lo, hi) for event `index`: it is in flight in every cycle below lo
    and in none above hi. An event that never starts stays in flight."""
    if index < 0:
        return -NEVER, -NEVER
    if index >= len(results) or results[index].stalled:
        return NEVER, NEVER
    result = results[index]
    return result.emit_lo, result.emit_hi + lst_core.SLACK


def tag_ahead(opening):
    """True when every event opened in the cycle is newer than both buffer
    owners at the start of the cycle, False when one is not, and None when
    that depends on an owner that every layer has taken and that may
    therefore have been freed."""
    verdict = True
    for event in opening["events"]:
        for owner in opening["owners"]:
            if owner is None or lst_core.newer(event.tag, owner.tag):
                continue
            taken = owner.all_headers_cycle
            if taken is not None and taken < opening["cycle"]:
                verdict = None
            else:
                return False
    return verdict


def layers_switched(first, stream):
    """Cycle from which the last event of every layer is one opened in
    cycle `first` or later, NEVER if some layer's never is. A layer's last
    event is the owner of its last accepted header's buffer at the end of
    that header's cycle."""
    switched = [None] * lst_core.LAYERS
    for cycle, layer, event in stream["accepts"]:
        if switched[layer] is None and event.first_header >= first:
            switched[layer] = cycle
    return NEVER if None in switched else max(switched)


def commit_binding(cycle, events, results, stream):
    """Outcome of a commit written in `cycle` while the shadow is free.

    Returns (first, bound, protect): events whose first header falls in
    cycle `first` or later get the new version (None: no event does), bound
    is the index of the event it binds to, if any, and protect = (lo, hi)
    bounds the end of the shadow protection: protected before lo, free after
    hi. A pending commit binds in the first cycle after the write in which
    headers open events that are all newer than both buffer owners, or applies
    in the first cycle in which nothing is in flight, whichever comes first.
    A header word of the write's own cycle, even a rejected one, keeps it
    pending for that cycle. A bound commit protects the shadow until the
    last event of every layer also has the new version."""
    index = {id(event): n for n, event in enumerate(events)}
    start = cycle + 1 if cycle in stream["header_cycles"] else cycle
    last = max([n for n, event in enumerate(events) if event.first_header <= cycle],
               default=-1)
    idle_from = None        # earliest cycle in which it may have applied as idle
    for opening in stream["openings"]:
        t = opening["cycle"]
        if t <= cycle:
            continue
        lo, hi = in_flight_bounds(last, results)
        if max(start, hi + 1) <= t - 1:
            # applied while idle before this opening
            low = max(start, lo) if idle_from is None else idle_from
            return t, None, (low, max(start, hi + 1))
        if idle_from is None and max(start, lo) <= t - 1:
            idle_from = max(start, lo)
        ahead = tag_ahead(opening)
        if ahead is None:
            raise Uncertain(f"commit at cycle {cycle}: the opening in cycle {t} is behind "
                            f"an owner that may have been freed")
        opened = [index[id(event)] for event in opening["events"]]
        if ahead:
            bound = opened[0]
            low = getattr(results[bound], "ready", NEVER) if bound < len(results) else NEVER
            high = max(in_flight_bounds(n, results)[1] for n in opened)
            switched = layers_switched(t, stream)
            low = max(low, switched)
            high = max(high, switched + lst_core.SLACK)
            if idle_from is not None:
                return t, None, (idle_from, high)
            return t, bound, (low, high)
        if idle_from is not None:
            raise Uncertain(f"commit at cycle {cycle}: the event opened in cycle {t} is "
                            f"behind an owner, and the commit may have applied before it")
        last = max(last, max(opened))
        start = t + 1

    # no header binds it: it applies once nothing is in flight
    lo, hi = in_flight_bounds(last, results)
    low = max(start, lo) if idle_from is None else idle_from
    return None, None, (low, max(start, hi + 1))


def run_ops(ops, build, events=None, results=None, exact=False, frame_drops=None,
            stream=None):
    """Expected response of every op and the version list.

    ops: dicts with cycle (None before the stream), op ("W" or "R"), addr,
    data. frame_drops: cycles of the framing drops, for mid-stream reads of
    TOT_FRAME_DROPS. stream: the openings and header cycles from ingest.
    Returns (lines, versions, bind_cycles, clears): bind_cycles[v] is the
    cycle after which first headers get version v, clears the cycles of
    mid-stream counter clears.
    """
    regs = lst_regs.RegisterModel(build)
    bind_cycles = [-1]
    lines = []
    clears = []
    protect = None      # (lo, hi) of the current protection
    pending = None      # (lo, hi) of the cycle in which the commit binds or applies
    swaps = False       # the pending commit swaps the fit bank

    def status_in_commit(cycle):
        lo, hi = pending
        if cycle + lst_core.SLACK < lo:
            still = True
        elif cycle > hi + lst_core.SLACK:
            still = False
        else:
            raise Uncertain(f"STATUS read at cycle {cycle} meets the bind of a pending commit")
        # Control and status: bit 3 keeps the old bank while the commit is pending
        bank = regs.latest_bank ^ 1 if still and swaps else regs.latest_bank
        version = (regs.version - 1) & 0xFF if still else regs.version
        return int(still) | 1 << 1 | bank << 3 | version << 8

    def protected_at(cycle):
        nonlocal protect
        if protect is None:
            return False
        lo, hi = protect
        if cycle < lo:
            return True
        if cycle > hi:
            protect = None
            regs.pending = regs.protected = False
            return False
        raise Uncertain(f"op at cycle {cycle} meets the end of the shadow protection")

    setup_at = None     # access phase of the last op before the stream
    stream_at = None    # stream cycle of the last access phase in the stream
    for op in ops:
        cycle = op.get("cycle")
        addr = op["addr"]
        prefix = "" if cycle is None else f"@{cycle} "
        options = op_options(op)
        if cycle is not None:
            if events is None:
                raise Uncertain("mid-stream op without an event timeline")
            if op.get("idle"):
                raise ValueError(f"op at cycle {cycle}: idle cycles apply before the stream only")
            regs.counters_zero = False
            protected_at(cycle)
            stream_at = max(cycle, STREAM_FIRST_ACCESS if stream_at is None else stream_at + 2)
            at = stream_origin(setup_at) + stream_at
            if busy_differs_in_probe(regs, op, at, setup_at):
                raise Uncertain(f"op at cycle {cycle} meets the fit command busy in the "
                                f"main run and not in the reset probe's")
        else:
            at = op.get("idle", 0) if setup_at is None else setup_at + 2 + op.get("idle", 0)
            setup_at = at
        if op["op"] == "R":
            err, data = regs.read(addr, at)
            if addr == lst_regs.STATUS and protect is not None:
                data = status_in_commit(cycle) | regs.busy_seen(at) << 2
            if cycle is not None and addr == lst_regs.COUNTER_ADDR["TOT_FRAME_DROPS"]:
                data = frame_drop_total(frame_drops, clears, cycle)
            data = documented_value(op, build, data)
            if err:
                lines.append(f"{prefix}RE {addr:04X}{options}")
            elif data is None:
                raise ValueError(f"read of 0x{addr:04X} has no modelled value")
            else:
                lines.append(f"{prefix}R {addr:04X} {data:08X}{options}")
            continue

        data = op["data"] & 0xFFFFFFFF
        strobe = op.get("strb", 0xF)
        err = regs.write(addr, data, strobe, at)
        commit = addr == lst_regs.COMMIT and data & 1 and not err
        lines.append(f"{prefix}{'WE' if err else 'W'} {addr:04X} {data:08X}{options}")
        if addr == lst_regs.CTRL and data & 1 and not err and cycle is not None:
            clears.append(cycle)
        if not commit:
            continue
        if cycle is None:
            bind_cycles.append(-1)
            continue

        # An access that starts late moves the commit by a few cycles, so
        # without exact commits no first header may fall near it
        if not exact:
            for event in events:
                if abs(event.first_header - (cycle + 1)) <= COMMIT_GUARD:
                    raise Uncertain(f"commit at cycle {cycle} meets a first header")
        first, bound, window = commit_binding(cycle, events, results, stream)
        bind_cycles.append(NEVER if first is None else first - 1)
        if window[1] > cycle:
            protect = window
            pending = window if bound is None else (first, first)
            swaps = bool(data & 2)
            regs.pending = regs.protected = True
    return lines, regs.versions, bind_cycles, clears


# The testbench runs the ops before the stream back to back, each 2 cycles
# plus its idle cycles after the last, and starts stream cycle 0 3 cycles
# after the last of them. A stream op that the one before holds up starts
# late, 2 cycles after it, and none has its access phase before cycle 1.
STREAM_START = 3
STREAM_FIRST_ACCESS = 1

# The reset probe writes SCRATCH after the setup ops, so there the stream
# starts 2 cycles later than in the main run.
PROBE_SHIFT = 2


def stream_origin(setup_at):
    return (0 if setup_at is None else setup_at) + STREAM_START


def busy_differs_in_probe(regs, op, at, setup_at):
    """True when an op in the stream sees a row command of the setup ops
    differently in the main run and in the reset probe."""
    if regs.command_at is None or setup_at is None or regs.command_at > setup_at:
        return False
    addr = op["addr"]
    staging = lst_regs.FIT_STAGE <= addr < lst_regs.FIT_STAGE + 4 * lst_regs.FIT_RESIDUALS
    if op["op"] == "W":
        seen = regs.busy_refuses if staging or addr in (lst_regs.FIT_CMD, lst_regs.COMMIT) else None
    elif staging:
        seen = regs.row_loaded
    else:
        seen = regs.busy_seen if addr in (lst_regs.FIT_CMD, lst_regs.STATUS) else None
    return seen is not None and seen(at) != seen(at + PROBE_SHIFT)


def op_options(op):
    """Option tokens of a register line: write strobes, protection bits and
    idle cycles before the setup phase."""
    text = ""
    if op["op"] == "W" and op.get("strb", 0xF) != 0xF:
        text += f" strb={op['strb']:X}"
    if op.get("prot", 0):
        text += f" prot={op['prot']:X}"
    if op.get("idle", 0):
        text += f" idle={op['idle']:X}"
    return text


def documented_value(op, build, data):
    """A read that names the documented value of the build it runs on
    expects that value. Where the model disagrees, the block is still held
    to the specification and the difference is printed."""
    documented = op.get("documented", {}).get(build.get("name"))
    if documented is None:
        return data
    if data != documented:
        print(f"WARNING read of 0x{op['addr']:04X} on the {build.get('name')} build: the "
              f"model gives {data:08X}, the specification {documented:08X}")
    return documented


def frame_drop_total(drops, clears, cycle):
    """TOT_FRAME_DROPS as a read with its access phase in the given cycle
    returns it. The total takes a drop in the third cycle after the cycle in
    which its link accepted the word, a clear wins over an update in its own
    cycle, and a read returns the value of the cycle before its access
    phase. So a read in cycle a sees the drops of cycles up to a - 5 that
    are not older than two cycles before the last clear up to a - 2."""
    if drops is None:
        raise Uncertain(f"read of TOT_FRAME_DROPS at cycle {cycle} without a drop timeline")
    seen = [k for k in clears if k <= cycle - 2]
    since = max(seen) if seen else -1
    return sum(1 for d in drops if since - 2 <= d <= cycle - 5)


def version_lookup(bind_cycles):
    def version_at(cycle):
        index = 0
        for v, bind in enumerate(bind_cycles):
            if bind < cycle:
                index = v
        return index
    return version_at


# MODEL RUN

def run_model(stimulus, build):
    """Runs every step of the model over one stimulus."""
    ops = stimulus["ops"]
    words = sorted(stimulus["hits"], key=lambda w: (w[0], w[1]))
    proc_bound = stimulus.get("proc_bound")
    pre = [op for op in ops if op.get("cycle") is None]
    mid = sorted([op for op in ops if op.get("cycle") is not None],
                 key=lambda op: op["cycle"])

    # A first pass under the pre-stream tables gives the event times that
    # the mid-stream ops need. The framing depends on the versions only where
    # a header would join an event older than its layer's last, so after
    # such a rejection the passes are repeated until the commits bind as in
    # the pass before.
    lines, versions, bind_cycles, clears = run_ops(pre, build)
    events, ingest_stats, results = framed(words, versions, version_lookup(bind_cycles),
                                           build, proc_bound)
    for _ in range(PASSES_MAX if mid else 0):
        drops = None if ingest_stats["uncertain_counters"] else ingest_stats["frame_drop_cycles"]
        lines, versions, binds, clears = run_ops(
            pre + mid, build, events, results, stimulus.get("commit_exact", False), drops,
            ingest_stats)
        events, ingest_stats, results = framed(words, versions, version_lookup(binds),
                                               build, proc_bound)
        if binds == bind_cycles or not ingest_stats["version_rejects"]:
            break
        bind_cycles = binds
    else:
        if mid:
            raise Uncertain(f"the commits bind differently after each of {PASSES_MAX} passes")
    waiting = lst_core.waiting_unknown(events, ingest_stats, results)
    if waiting is not None:
        raise Uncertain(f"header at cycle {waiting} may open a fifth event waiting to start")
    for result in results:
        result.build = build
    tb = stimulus.get("tb", {})
    if int(tb.get("stall_at_first", 0)) > 0:
        lst_core.egress_under_stall(results, int(tb["stall_at_first"]),
                                    int(tb.get("ready_pct", 100)) >= 100,
                                    int(tb.get("stall_first_type", 1)) == 7)
    return {"reg_lines": lines, "versions": versions, "events": events,
            "results": results, "ingest": ingest_stats, "clears": clears}


def framed(words, versions, version_at, build, proc_bound):
    """Ingest and the event timing. A header far behind a filled owner that
    its layer joined is refused while that owner still uses its buffer,
    which the timing of the pass decides, so ingest is repeated with the
    timing of the pass before until every such header is judged as the
    timing of its own pass gives."""
    in_use = None
    for _ in range(PASSES_MAX):
        events, stats = lst_core.ingest(words, versions, version_at, build["bins"], in_use)
        results = lst_core.process_events(events, versions, build, proc_bound)
        in_use = buffer_use(events, results)
        if all(in_use(event, cycle) == used for cycle, event, used in stats["use_checks"]):
            return events, stats, results
    raise Uncertain(f"far headers are judged differently after each of {PASSES_MAX} passes")


def buffer_use(events, results):
    """Whether an event still uses its buffer at the start of a cycle, from
    the timing bounds of one pass. It does up to the cycle after its fill
    and until it starts when it never does, and it has surely left once its
    engines (or its start, if it is not processed) are past their bound.
    Events of another pass are matched by tag and first header, and one
    that this pass does not have is taken as having left."""
    timing = {}
    for n, event in enumerate(events):
        timing[(event.tag, event.first_header)] = results[n] if n < len(results) else None

    def in_use(event, cycle):
        key = (event.tag, event.first_header)
        if key not in timing:
            return False
        result = timing[key]
        if result is None or result.stalled or cycle <= result.ready + 1:
            return True
        end = result.finish_hi if result.processed else result.start_hi
        if cycle > end + lst_core.SLACK:
            return False
        raise Uncertain(f"header at cycle {cycle} far behind event {event.tag}, which may "
                        f"still use its buffer")
    return in_use


def expected_lines(results):
    """Every word of an event whose trailer decides its outcome carries a ?
    mark, from its header to its trailer. Its track count can differ from
    the lines shown, so a scoreboard skips such an event up to the observed
    tlast and leaves it to check mode. The header of an event that the
    output buffer may drop whole under backpressure carries a ~ mark, and a
    scoreboard passes over such an event when the next observed header has
    another tag."""
    lines = []
    for result in results:
        if result.stalled:
            break
        words = egress_words(result)
        if words is None:
            continue
        mark = "" if result.certain else "? "
        lines += [f"{mark}{word:016X}" for word in words]
        if result.egress is None and not result.room:
            lines[-len(words)] = "~ " + lines[-len(words)]
    return lines


def egress_words(result):
    """Words of an event as the output buffer lets them out where the model
    knows its rows, None for an event dropped whole."""
    if result.egress is None:
        return result.words(build=result.build)
    if result.egress[0] == "dropped":
        return None
    written = result.egress[1]
    if written < len(result.tracks):
        return result.words(out_full=True, tracks_written=written, build=result.build)
    return result.words(build=result.build)


def expected_counters(model, notes=None):
    """Counter values the run must end with. A counter that the model cannot
    tell is left out, with its reason in notes where notes is given."""
    results = [r for r in model["results"] if not r.stalled]
    stats = model["ingest"]
    notes = {} if notes is None else notes
    for name in ("EV_LOOP_A", "EV_LOOP_B", "TOT_LOOP_A", "TOT_LOOP_B"):
        notes[name] = "the loop time depends on the design's timing, which the model does not keep"
    if model.get("clears"):
        return counters_after_clear(model, results, notes)
    cuts_known = not any(r.cut_uncertain for r in results)
    counters = {
        "TOT_EVENTS": len(results),
        "TOT_MALFORMED": sum(1 for r in results if r.event.malformed),
        "TOT_WINDOW_DROPS": stats["window_drops"],
        "TOT_FRAME_DROPS": stats["frame_drops"],
    }

    # Output buffer losses, where the model knows every event's rows. An
    # event dropped whole counts as dropped only.
    lost = [False] * len(results)
    out_full = [False] * len(results)
    if results and all(r.egress is not None or r.room for r in results):
        lost = [r.egress is not None and (r.egress[0] == "dropped"
                                          or r.egress[1] < len(r.tracks)) for r in results]
        out_full = [r.egress is not None and r.egress[0] == "written"
                    and r.egress[1] < len(r.tracks) for r in results]
        counters["TOT_DROPPED"] = sum(1 for r in results
                                      if r.egress is not None and r.egress[0] == "dropped")
    else:
        notes["TOT_DROPPED"] = "the output buffer's rows depend on the sink's timing"
    if not cuts_known:
        notes["TOT_CUT"] = "whether an event is cut depends on how far it got before the header"
    if cuts_known:
        counters["TOT_CUT"] = sum(1 for r in results if r.cut)
    no_cut = cuts_known and not any(r.cut for r in results)
    if no_cut:
        counters["TOT_TRUNCATED"] = sum(
            1 for r, full in zip(results, out_full)
            if r.cand_full or r.item_trunc or any(r.event.truncated) or full)
    if not no_cut:
        notes["TOT_TRUNCATED"] = "the run has cut events, whose flags depend on where the cut fell"
    if not (no_cut and not any(r.cand_full for r in results)):
        for name in ("TOT_CHI_DROPS", "TOT_MINHIT_DROPS", "TOT_SEEDS_A", "TOT_SEEDS_B"):
            notes[name] = ("the run has cut events or a full candidate buffer, so the work done "
                           "depends on timing")
    if no_cut and not any(r.cand_full for r in results):
        for name, key in (("TOT_CHI_DROPS", "chi_drops"),
                          ("TOT_MINHIT_DROPS", "minhit_drops")):
            counters[name] = sum(r.engine_stats[e][key] for r in results
                                 if r.processed for e in (0, 1))
        for e, name in enumerate(("TOT_SEEDS_A", "TOT_SEEDS_B")):
            counters[name] = sum(r.engine_stats[e]["seeds"] for r in results
                                 if r.processed)
    if stats["uncertain_counters"]:
        for name in ("TOT_WINDOW_DROPS", "TOT_FRAME_DROPS"):
            counters.pop(name, None)
            notes[name] = "the framing of some words depends on timing that the model cannot settle"

    last = results[-1] if results else None
    snapshot = [f"EV_HITS{layer + 1}" for layer in range(6)] + [
        "EV_SEEDS_A", "EV_SEEDS_B", "EV_HALTS_A", "EV_HALTS_B", "EV_NOROAD_A", "EV_NOROAD_B",
        "EV_CANDS", "EV_PREFIX", "EV_TRACKS", "EV_INFO"]
    if last is None:
        reason = "no event ends the run"
    elif not last.processed:
        reason = "the last event was not processed (malformed or cut before it started)"
    elif last.cut_uncertain:
        reason = "the last event may be cut, so its snapshot depends on timing"
    elif not last.certain:
        reason = "the last event's prefixes depend on the order candidates reach the buffer"
    else:
        reason = "the last event lost tracks in the output buffer"
    for name in snapshot:
        notes[name] = reason
    if last is not None and not last.cut_uncertain and last.processed:
        event = last.event
        for layer in range(6):
            counters[f"EV_HITS{layer + 1}"] = len(event.hits[layer])
        for e, suffix in enumerate("AB"):
            st = last.engine_stats[e]
            counters[f"EV_SEEDS_{suffix}"] = st["seeds"]
            counters[f"EV_HALTS_{suffix}"] = st["halts"]
            counters[f"EV_NOROAD_{suffix}"] = st["noroad"]
        counters["EV_CANDS"] = last.entered
        if last.certain:
            counters["EV_PREFIX"] = last.prefixes[0] | last.prefixes[1] << 8
        if not lost[-1]:
            if last.certain:
                counters["EV_TRACKS"] = len(last.tracks)
            counters["EV_INFO"] = (event.tag | last.version << 8 | int(event.malformed) << 16
                                   | int(last.cut) << 17 | int(last.cand_full) << 18
                                   | int(any(event.truncated)) << 20
                                   | int(last.item_trunc) << 22)
    return counters


def counters_after_clear(model, results, notes):
    """Counters after a mid-stream clear: the drop totals count the drops
    from two cycles before the clear's cycle on, because a drop reaches its
    total in the third cycle after it and a clear wins over an update in its
    own cycle (as in frame_drop_total). Every other counter is known only
    when every event was out before the clear, and is then 0."""
    stats = model["ingest"]
    last = max(model["clears"])
    counters = {}
    if not stats["uncertain_counters"]:
        for name, key in (("TOT_FRAME_DROPS", "frame_drop_cycles"),
                          ("TOT_WINDOW_DROPS", "window_drop_cycles")):
            counters[name] = sum(1 for d in stats[key] if d >= last - 2)
    else:
        for name in ("TOT_FRAME_DROPS", "TOT_WINDOW_DROPS"):
            notes[name] = "the framing of some words depends on timing that the model cannot settle"
    if all(r.emit_hi + lst_core.SLACK < last for r in results):
        for name in lst_regs.COUNTERS.values():
            counters.setdefault(name, 0)
    else:
        for name in lst_regs.COUNTERS.values():
            if name not in counters:
                notes[name] = (f"a counter clear at stream cycle {last} meets events still in "
                               f"flight, so the share counted after it depends on timing")
    return counters


# RESET PROBE
# Right after a reset every link sends an event from the first cycle, under
# the reset tables. Its tag is one before the case's first tag, so the case
# that follows passes the tag check as after a clean reset.

def reset_probe(stimulus, build):
    headers = [w for w in sorted(stimulus["hits"], key=lambda w: (w[0], w[1]))
               if w[2] >> 62 == lst_core.WORD_HEADER]
    tag = ((headers[0][2] >> 28) - 1) & 0xFF if headers else 0
    words = []
    for layer in range(lst_core.LAYERS):
        words.append((0, layer, lst_core.header_word(tag), None))
        words.append((1, layer, lst_core.hit_word(tag, 0, layer), None))
        words.append((2, layer, lst_core.trailer_word(tag), None))
    words.sort(key=lambda w: (w[0], w[1]))
    model = run_model({"ops": [], "hits": words}, build)
    return words, expected_lines(model["results"])


# FILES

def write_lines(path, lines):
    with open(path, "w") as f:
        for line in lines:
            f.write(line + "\n")


def load_case(path):
    import lst_cases
    with open(path) as f:
        case = json.load(f)
    return case, lst_cases.build_case(case, os.path.dirname(os.path.abspath(path)))


def cache_key(case_path, build):
    """Hash of the case, the build and the model sources."""
    digest = hashlib.sha256()
    with open(case_path, "rb") as f:
        digest.update(f.read())
    digest.update(json.dumps(build, sort_keys=True).encode())
    here = os.path.dirname(os.path.abspath(__file__))
    for name in sorted(os.listdir(here)):
        if name.endswith(".py") and not name.startswith("test_"):
            with open(os.path.join(here, name), "rb") as f:
                digest.update(f.read())
    return digest.hexdigest()


def modelled(case_path, outdir, build):
    """The model run of a case, from the cache that gen left in outdir when
    it is still valid."""
    key = cache_key(case_path, build)
    path = os.path.join(outdir, "model.pkl")
    if os.path.exists(path):
        with open(path, "rb") as f:
            cached = pickle.load(f)
        if cached.get("key") == key:
            return cached["case"], cached["stimulus"], cached["model"]
    case, stimulus = load_case(case_path)
    return case, stimulus, run_model(stimulus, build)


def gen(case_path, outdir, build):
    case, stimulus = load_case(case_path)
    model = run_model(stimulus, build)
    os.makedirs(outdir, exist_ok=True)
    write_lines(os.path.join(outdir, "regs.txt"), model["reg_lines"])
    write_lines(os.path.join(outdir, "hits.txt"),
                [f"{cycle} {layer + 1} {word:016X}"
                 for cycle, layer, word, _ in sorted(stimulus["hits"],
                                                     key=lambda w: (w[0], w[1]))])
    write_lines(os.path.join(outdir, "expect.txt"), expected_lines(model["results"]))
    probe_words, probe_lines = reset_probe(stimulus, build)
    write_lines(os.path.join(outdir, "reset_hits.txt"),
                [f"{cycle} {layer + 1} {word:016X}" for cycle, layer, word, _ in probe_words])
    write_lines(os.path.join(outdir, "reset_expect.txt"), probe_lines)
    last_cycle = max([w[0] for w in stimulus["hits"]] + [0])
    mid_cycles = [op["cycle"] for op in stimulus["ops"] if op.get("cycle") is not None]
    last_cycle = max([last_cycle] + mid_cycles)
    tb = {"ready_pct": 100, "seed": 1, "drain_cycles": 20000}
    tb.update(case.get("tb", {}))
    tb.setdefault("max_cycles", last_cycle + len(model["reg_lines"]) * 4
                  + tb["drain_cycles"] + 10000)
    write_lines(os.path.join(outdir, "tb.txt"), [f"+{k}={v}" for k, v in tb.items()])
    with open(os.path.join(outdir, "model.pkl"), "wb") as f:
        pickle.dump({"key": cache_key(case_path, build), "case": case,
                     "stimulus": stimulus, "model": model}, f)
    uncertain = sum(1 for r in model["results"] if not r.certain)
    print(f"{case.get('name', case_path)}: {len(model['results'])} events, "
          f"{sum(len(r.tracks) for r in model['results'])} tracks, "
          f"{uncertain} events decided by their trailer")
    return model, stimulus


def candidate_figures(model):
    """Candidates per processed event after the minimum-hit check, that is
    before the chi-square cut, per engine and in all, and the hits read per
    projected triplet on each projection layer."""
    results = [r for r in model["results"] if not r.stalled and r.processed]
    if not results:
        return []
    counts = [[st["candidates"] + st["chi_drops"] for st in r.engine_stats] for r in results]
    parts = []
    for name, values in (("A", [c[0] for c in counts]), ("B", [c[1] for c in counts])):
        parts.append(f"engine {name} mean {np.mean(values):.1f}, max {max(values)}")
    totals = [sum(c) for c in counts]
    lines = [f"PERF candidates per event after the minimum-hit check: mean "
             f"{np.mean(totals):.1f}, max {max(totals)} over {len(totals)} events "
             f"({'; '.join(parts)}), against {lst_core.CANDIDATES_MAX} places"]

    # hits in the clipped spans, the figure that the testbench measures
    for engine, name in enumerate("AB"):
        projected = sum(r.engine_stats[engine]["projected"] for r in results)
        if not projected:
            continue
        reads = [sum(r.engine_stats[engine]["proj_reads"][k] for r in results)
                 for k in range(3)]
        layers = lst_core.ENGINE_LAYERS[engine]["proj"]
        text = ", ".join(f"{reads[k] / projected:.3f} (layer {layers[k] + 1})" for k in range(3))
        lines.append(f"PERF model engine {name}: reads per projected triplet {text} "
                     f"over {projected} triplets")
    return lines


def observed_trailers(outdir):
    """Decoded trailers of the observed output by tag, None without one."""
    import lst_check
    path = os.path.join(outdir, "observed.txt")
    if not os.path.exists(path):
        return None
    words, _ = lst_check.read_observed(path)
    events, _ = lst_check.split_events(words)
    return {lst_core.decode_trailer(event[-1])["tag"]: lst_core.decode_trailer(event[-1])
            for event in events}


def case_report(case_path, outdir, build):
    """Prints the candidate figures and what the case is built to show, and
    returns the number of claims that do not hold."""
    import lst_cases
    case, _, model = modelled(case_path, outdir, build)
    for line in candidate_figures(model):
        print(line)
    failed = 0
    for holds, text in lst_cases.case_facts(case, model, build, observed_trailers(outdir)):
        print(("CASE " if holds else "FAIL case: ") + text)
        failed += not holds
    return failed


def parse_build(name):
    return dict(BUILDS[name])


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("gen", "check"))
    parser.add_argument("case")
    parser.add_argument("outdir")
    parser.add_argument("--build", default="default", choices=sorted(BUILDS))
    parser.add_argument("--ready-pct", type=int, help="sink of the run, if not the case's")
    parser.add_argument("--stall-at-first", type=int)
    parser.add_argument("--reset-at", type=int, help="stream cycle of a mid-run reset")
    parser.add_argument("--sink-slowed", action="store_true",
                        help="the sink held words back by any of its patterns or holds")
    parser.add_argument("--probes", action="store_true",
                        help="the run left the records of the testbench's probes (arrivals.txt "
                             "and loops.txt)")
    parser.add_argument("--ready-high", action="store_true",
                        help="m_trk_tready was high in every cycle out of reset, with no "
                             "mid-run reset")
    args = parser.parse_args(argv)
    build = parse_build(args.build)
    if args.mode == "gen":
        gen(args.case, args.outdir, build)
        return 0
    import lst_check
    sink = {name: value for name, value in (("ready_pct", args.ready_pct),
                                            ("stall_at_first", args.stall_at_first))
            if value is not None}
    failed = case_report(args.case, args.outdir, build)
    status = lst_check.check(args.case, args.outdir, build, sink, args.reset_at, args.probes,
                             args.sink_slowed, args.ready_high)
    return 1 if failed else status


if __name__ == "__main__":
    sys.exit(main())
