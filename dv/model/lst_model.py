#!/usr/bin/env python3

import argparse
import hashlib
import json
import os
import pickle
import sys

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


class Uncertain(Exception):
    pass


# REGISTER OPERATIONS

def run_ops(ops, build, events=None, results=None, exact=False, frame_drops=None):
    """Expected response of every op and the version list.

    ops: dicts with cycle (None before the stream), op ("W" or "R"), addr,
    data. frame_drops: cycles of the framing drops, for mid-stream reads of
    TOT_FRAME_DROPS. Returns (lines, versions, bind_cycles, clears):
    bind_cycles[v] is the cycle after which first headers get version v,
    clears the cycles of mid-stream counter clears.
    """
    regs = lst_regs.RegisterModel(build)
    bind_cycles = [-1]
    lines = []
    clears = []
    pending = None      # (bound event index or None, commit cycle)

    def protected_at(cycle):
        nonlocal pending
        if pending is None:
            return False
        bound, _ = pending
        if bound is None or cycle < events[bound].first_header:
            return True
        if cycle > results[bound].emit_hi + lst_core.SLACK:
            pending = None
            regs.pending = regs.protected = False
            return False
        raise Uncertain(f"op at cycle {cycle} meets the switch of the bound event")

    for op in ops:
        cycle = op.get("cycle")
        addr = op["addr"]
        prefix = "" if cycle is None else f"@{cycle} "
        if cycle is not None:
            if events is None:
                raise Uncertain("mid-stream op without an event timeline")
            regs.counters_zero = False
            protected_at(cycle)
        if op["op"] == "R":
            if addr == lst_regs.STATUS and pending is not None:
                raise Uncertain("STATUS read while a commit is pending")
            err, data = regs.read(addr)
            if cycle is not None and addr == lst_regs.COUNTER_ADDR["TOT_FRAME_DROPS"]:
                data = frame_drop_total(frame_drops, clears, cycle)
            if err:
                lines.append(f"{prefix}RE {addr:04X}")
            elif data is None:
                raise ValueError(f"read of 0x{addr:04X} has no modelled value")
            else:
                lines.append(f"{prefix}R {addr:04X} {data:08X}")
            continue

        data = op["data"] & 0xFFFFFFFF
        commit = addr == lst_regs.COMMIT and data & 1 and not regs.protected
        err = regs.write(addr, data)
        lines.append(f"{prefix}{'WE' if err else 'W'} {addr:04X} {data:08X}")
        if addr == lst_regs.CTRL and data & 1 and not err and cycle is not None:
            clears.append(cycle)
        if not commit:
            continue
        if cycle is None:
            bind_cycles.append(-1)
            continue
        if exact:
            # a first header in the commit's own cycle keeps the old version
            bind = cycle
        else:
            bind = cycle + 1
            for event in events:
                if abs(event.first_header - bind) <= COMMIT_GUARD:
                    raise Uncertain(f"commit at cycle {cycle} meets a first header")
        bind_cycles.append(bind)
        in_flight = [i for i, event in enumerate(events)
                     if event.first_header < bind or exact and event.first_header == bind]
        if in_flight and results[in_flight[-1]].emit_hi + lst_core.SLACK >= cycle:
            later = [i for i, event in enumerate(events) if event.first_header > bind]
            pending = (later[0] if later else None, cycle)
            regs.pending = regs.protected = True
        elif in_flight and events[in_flight[-1]].first_header >= cycle - 2 * lst_core.SLACK:
            raise Uncertain(f"commit at cycle {cycle} may meet an event in flight")
    return lines, regs.versions, bind_cycles, clears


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

    # The framing does not depend on the tables, so a first pass under the
    # pre-stream tables gives the event times that the mid-stream ops need.
    lines, versions, bind_cycles, clears = run_ops(pre, build)
    if mid:
        events, stats = lst_core.ingest(words, versions, version_lookup(bind_cycles),
                                        build["bins"])
        results = lst_core.process_events(events, versions, build, proc_bound)
        drops = None if stats["uncertain_counters"] else stats["frame_drop_cycles"]
        lines, versions, bind_cycles, clears = run_ops(
            pre + mid, build, events, results, stimulus.get("commit_exact", False), drops)

    events, ingest_stats = lst_core.ingest(words, versions, version_lookup(bind_cycles),
                                           build["bins"])
    results = lst_core.process_events(events, versions, build, proc_bound)
    for result in results:
        result.build = build
    tb = stimulus.get("tb", {})
    if int(tb.get("stall_at_first", 0)) > 0:
        lst_core.egress_under_stall(results, int(tb["stall_at_first"]),
                                    int(tb.get("ready_pct", 100)) >= 100)
    return {"reg_lines": lines, "versions": versions, "events": events,
            "results": results, "ingest": ingest_stats, "clears": clears}


def expected_lines(results):
    """Every word of an event whose trailer decides its outcome carries a ?
    mark, from its header to its trailer. Its track count can differ from
    the lines shown, so a scoreboard skips such an event up to the observed
    tlast and leaves it to check mode."""
    lines = []
    for result in results:
        if result.stalled:
            break
        words = egress_words(result)
        if words is None:
            continue
        mark = "" if result.certain else "? "
        lines += [f"{mark}{word:016X}" for word in words]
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


def expected_counters(model):
    """Counter values the run must end with; None where the model cannot
    tell them."""
    results = [r for r in model["results"] if not r.stalled]
    stats = model["ingest"]
    if model.get("clears"):
        return counters_after_clear(model, results)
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
    if cuts_known:
        counters["TOT_CUT"] = sum(1 for r in results if r.cut)
    no_cut = cuts_known and not any(r.cut for r in results)
    if no_cut:
        counters["TOT_TRUNCATED"] = sum(
            1 for r, full in zip(results, out_full)
            if r.cand_full or any(r.event.truncated) or full)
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

    last = results[-1] if results else None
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
                                   | int(any(event.truncated)) << 20)
    return counters


def counters_after_clear(model, results):
    """Counters after a mid-stream clear: the drop totals count the drops
    from the clear's cycle on, since a clear wins over an update in its own
    cycle. Every other counter is known only when every event was out before
    the clear, and is then 0."""
    stats = model["ingest"]
    last = max(model["clears"])
    counters = {}
    if not stats["uncertain_counters"]:
        for name, key in (("TOT_FRAME_DROPS", "frame_drop_cycles"),
                          ("TOT_WINDOW_DROPS", "window_drop_cycles")):
            counters[name] = sum(1 for d in stats[key] if d >= last)
    if all(r.emit_hi + lst_core.SLACK < last for r in results):
        for name in lst_regs.COUNTERS.values():
            counters.setdefault(name, 0)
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


def parse_build(name):
    return dict(BUILDS[name])


def main(argv=None):
    parser = argparse.ArgumentParser()
    parser.add_argument("mode", choices=("gen", "check"))
    parser.add_argument("case")
    parser.add_argument("outdir")
    parser.add_argument("--build", default="default", choices=sorted(BUILDS))
    args = parser.parse_args(argv)
    build = parse_build(args.build)
    if args.mode == "gen":
        gen(args.case, args.outdir, build)
        return 0
    import lst_check
    return lst_check.check(args.case, args.outdir, build)


if __name__ == "__main__":
    sys.exit(main())
