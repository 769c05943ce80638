import copy
import re

import numpy as np

import lst_cases
import lst_core
import lst_gen
import lst_model
import lst_regs
from lst_core import LAYERS, hit_word, header_word, trailer_word, invalid_word

# FAULTS
# Each faulty event has one fault on one link. The losing kinds leave the
# event unfilled on that link, or fill it only at the link's next header.
FAULTS = ("wrong_tag", "invalid", "lost_trailer", "lost_event", "lost_header",
          "corrupt_tag", "repeat", "old_header", "truncate")
UNFILLED = ("lost_event", "lost_header", "corrupt_tag")
BITMAP_LAYERS = (0, 1, 3, 4)

# APB SPACING
OP_STEP = 4             # cycles between accesses, two more than one transfer takes
FIT_CMD_GAP = 8         # FIT_CMD busy lasts up to 4 cycles
HEADER_GUARD = 12       # cycles kept free of first headers around a commit
SWITCH_MARGIN = 120     # cycles added to the model's end of a table switch
IDLE_CYCLES = (1500, 2500)  # a pause of every link between two events
IDLE_MARGIN = 60        # cycles between the idle stretch and the events around it


def inclusive(rng, bounds):
    low, high = bounds
    return int(rng.integers(low, high + 1))


# EVENT PLAN

def draw_faults(case, rng, count):
    weights = case.get("faults", {})
    kinds = [kind for kind in FAULTS if weights.get(kind, 0) > 0]
    rate = case.get("fault_rate", 0.0)
    plan = [(None, None)] * count
    if not kinds or rate <= 0:
        return plan
    p = np.array([weights[kind] for kind in kinds], dtype=float)
    p /= p.sum()

    # the first and last events stay clean, so the run starts and drains
    # on filled events
    for n in range(3, count - 4):
        if rng.random() >= rate:
            continue
        kind = str(rng.choice(kinds, p=p))
        if kind == "truncate":
            layer = int(rng.choice(BITMAP_LAYERS))
        elif "fault_layers" in case:
            layer = int(rng.choice(case["fault_layers"])) - 1
        else:
            layer = int(rng.integers(0, LAYERS))
        plan[n] = (kind, layer)
    return plan


def out_of_window(rng, geo, layer):
    """A strip just outside the layer's window."""
    if geo.phi_low[layer] > 64 and rng.random() < 0.5:
        return geo.phi_low[layer] - int(rng.integers(1, 64))
    return geo.phi_high[layer] + int(rng.integers(1, 64))


def event_hits(case, rng, geo, fault):
    tracks = inclusive(rng, case.get("tracks", (5, 20)))
    count = inclusive(rng, case.get("hits_per_layer", (16, 48)))
    layers, truth = lst_gen.curved_event(rng, geo, tracks, count)
    kind, bad = fault
    if kind == "truncate":
        extra = inclusive(rng, (129, 136)) - len(layers[bad])
        phis = rng.integers(geo.phi_low[bad], geo.phi_high[bad] + 1, extra)
        zs = rng.integers(-1500, 1501, extra)
        layers[bad] = layers[bad] + [(int(p), int(z), -1) for p, z in zip(phis, zs)]
    for layer in range(LAYERS):
        if kind != "truncate" and case.get("empty_rate") and rng.random() < case["empty_rate"]:
            layers[layer] = []

        # a cluster of hits within a few strips, so that one bin holds many
        if case.get("cluster_rate") and rng.random() < case["cluster_rate"]:
            centre = int(rng.integers(geo.phi_low[layer], geo.phi_high[layer] + 1))
            for _ in range(inclusive(rng, (5, 15))):
                phi = min(max(centre + int(rng.integers(-6, 7)), geo.phi_low[layer]),
                          geo.phi_high[layer])
                at = int(rng.integers(0, len(layers[layer]) + 1))
                layers[layer].insert(at, (phi, int(rng.integers(-300, 301)), -1))
        if rng.random() < case.get("window_rate", 0.0):
            for _ in range(inclusive(rng, (1, 2))):
                at = int(rng.integers(0, len(layers[layer]) + 1))
                hit = (out_of_window(rng, geo, layer), int(rng.integers(-500, 501)), -1)
                layers[layer].insert(at, hit)
    return layers, truth


def appended_words(kind, tag, rng):
    """Words a link sends after its trailer: a repeated event, an event with
    an old tag, or one stray word outside any event."""
    if kind == "repeat":
        return [header_word(tag), hit_word(tag, 100, 0), hit_word(tag, 200, 1),
                trailer_word(tag)]
    if kind == "old_header":
        old = (tag - inclusive(rng, (2, 5))) & 0xFF
        return [header_word(old), hit_word(old, 300, 2), trailer_word(old)]
    stray = (tag + int(rng.integers(0, 256))) & 0xFF
    return [(hit_word(stray, int(rng.integers(0, 4096)), 0), trailer_word(stray),
             invalid_word(stray))[int(rng.integers(0, 3))]]


def link_words(case, rng, tag, layer, hits, head, room_end, fault):
    """Time-stamped words of one event on one link, from its header at head
    to at most room_end, with the event's fault applied when it is on this
    link."""
    kind, bad = fault
    own = kind if bad == layer else None
    after = []
    if own in ("repeat", "old_header"):
        after = appended_words(own, tag, rng)
    elif own is None and rng.random() < case.get("stray_rate", 0.0):
        after = appended_words("stray", tag, rng)

    # hits spread over the whole room or packed near the header, with the
    # trailer 0 to 2 cycles behind the last hit
    # A link that has no room before its next header sends only the hits
    # that fit
    widest = max(room_end - head - 8 - len(after), 0)
    hits = hits[:widest]
    if rng.random() < case.get("full_spread", 0.3):
        span = widest
    else:
        span = min(widest, max(len(hits), inclusive(rng, case.get("spread", (40, 130)))))
    cycles = np.sort(rng.choice(span, len(hits), replace=False)) + head + 1
    words = [[head, header_word(tag), None]]
    words += [[int(c), hit_word(tag, phi, z), label] for c, (phi, z, label) in zip(cycles, hits)]
    last = words[-1][0]
    words.append([last + 1 + int(rng.integers(0, 3)), trailer_word(tag), None])
    t = words[-1][0] + 1 + int(rng.integers(0, 3))
    for n, word in enumerate(after):
        words.append([t + n, word, -1 if word >> 62 == lst_core.WORD_HIT else None])

    # the fault on this link
    hit_rows = [n for n in range(1, len(words) - 1 - len(after))]
    if own == "wrong_tag":
        n = int(rng.choice(hit_rows)) if hit_rows else len(words) - 1 - len(after)
        wrong = (tag + int(rng.integers(1, 256))) & 0xFF
        word = words[n][1]
        words[n][1] = word & ~(0xFF << 28) | wrong << 28
    elif own == "invalid":
        n = int(rng.choice(hit_rows)) if hit_rows else len(words) - 1 - len(after)
        words[n][1] = invalid_word(tag)
    elif own == "lost_trailer":
        del words[len(words) - 1 - len(after)]
    elif own == "lost_event":
        words = []
    elif own == "lost_header":
        del words[0]
    elif own == "corrupt_tag":
        words[0][1] = header_word(tag ^ 0x40)
    return [(c, layer, word, label) for c, word, label in words]


def event_stream(case, rng, draw):
    count = case["events"]
    period = case.get("period", 216)
    skew = case.get("skew", 16)
    first_tag = case.get("first_tag", 1)
    faults = draw_faults(case, rng, count)

    # An event with a truncated layer gets a free period behind it. An event
    # that never fills holds the next one back until its cut, so a free
    # period two events later lets the starts catch up with the headers.
    gaps = [0] * count
    for n, (kind, _) in enumerate(faults):
        if kind == "truncate":
            gaps[n] += 1
        elif kind in UNFILLED and n + 2 < count:
            gaps[n + 2] += 1

    # A spacing range draws the time from each event's headers to the next
    # one's, which may be shorter than the period
    starts = []
    t = 0
    for n in range(count):
        starts.append(t)
        step = inclusive(rng, case["spacing"]) if "spacing" in case else period
        t += step + gaps[n] * period
        if case.get("idle_rate") and n < count - 4 and rng.random() < case["idle_rate"]:
            t += inclusive(rng, IDLE_CYCLES)

    # a lagging link sends every event a fixed time late
    lag = case.get("link_lag", [0] * LAYERS)
    heads = [[s + lag[layer] + int(rng.integers(0, skew + 1)) for layer in range(LAYERS)]
             for s in starts]

    # Every link may skip one to three tags between two events, which the
    # tag check allows, so that two events in a row can share a buffer
    tags = [first_tag]
    for n in range(1, count):
        step = 1
        if case.get("tag_skip_rate") and rng.random() < case["tag_skip_rate"]:
            step = inclusive(rng, (2, 4))
        tags.append((tags[-1] + step) & 0xFF)

    words = []
    truth = []
    for n in range(count):
        layers, event_truth = draw(n, faults[n])
        truth.append(event_truth)
        tag = tags[n]
        for layer in range(LAYERS):
            head = heads[n][layer]
            room_end = heads[n + 1][layer] - 2 if n + 1 < count else head + period
            words += link_words(case, rng, tag, layer, layers[layer], head, room_end, faults[n])
    words.sort(key=lambda w: (w[0], w[1]))
    return words, truth, faults


# TABLE VERSIONS

CHANGES = ("dup_n", "chi_cut", "min_hits", "map", "rz_tol", "win_phi")


def changed_tables(rng, base, current, choices=CHANGES):
    """A few fields of the current tables redrawn around their base values."""
    new = copy.deepcopy(current)
    count = min(inclusive(rng, (2, 4)), len(choices))
    for choice in rng.choice(choices, count, replace=False):
        engine = int(rng.integers(0, 2))
        eng = new["eng"][engine]
        if choice == "dup_n":
            new["dup_n"] = inclusive(rng, (1, 4))
        elif choice == "chi_cut":
            new["chi_cut"] = min(int(base["chi_cut"] * rng.uniform(0.4, 1.6)), 0xFFFF)
        elif choice == "min_hits":
            eng["min_hits"] = inclusive(rng, (4, 6))
        elif choice == "map":
            used = [e for e, entry in enumerate(eng["map"]) if entry["mask_x"] and entry["mask_y"]]
            for e in rng.choice(used, min(8, len(used)), replace=False):
                entry = eng["map"][int(e)]
                entry["neg" if rng.random() < 0.5 else "pos"] ^= 1
        elif choice == "rz_tol":
            eng["rz_tol"] = int(base["eng"][engine]["rz_tol"] * rng.uniform(0.3, 1.5))
        else:
            k = int(rng.integers(0, 3))
            proj = base["eng"][engine]["proj"][k]
            eng["proj"][k]["win_phi"] = max(int(proj["win_phi"] * rng.uniform(0.5, 1.3)), 1)
    return new


def extreme_tables(rng, base, current):
    """Tables that drive the datapath into saturation: one seed parameter of
    an engine takes its three coefficients at a full-scale value of one
    sign, so that the parameter, the fit residuals and update and the
    chi-square clamp. The minimum hit count of 3 and the largest chi-square
    cut let these candidates out as tracks."""
    new = copy.deepcopy(current)
    engine = int(rng.integers(0, 2))
    eng = new["eng"][engine]
    value = (1 << 17) - 1 if rng.random() < 0.5 else -(1 << 17)
    eng["seed_coef"][int(rng.integers(0, 4))] = [value] * 3
    eng["min_hits"] = 3
    new["chi_cut"] = 0xFFFF
    return new


def restored_tables(base, current):
    """The fields that extreme_tables changes, back at their base values."""
    new = copy.deepcopy(current)
    for engine in range(2):
        new["eng"][engine]["seed_coef"] = copy.deepcopy(base["eng"][engine]["seed_coef"])
        new["eng"][engine]["min_hits"] = base["eng"][engine]["min_hits"]
    new["chi_cut"] = base["chi_cut"]
    return new


def table_writes(old, new):
    before = dict(lst_regs.encode_tables(old))
    return [(addr, data) for addr, data in lst_regs.encode_tables(new)
            if before.get(addr) != data]


def scaled_rows(rng, coef):
    """Every fit coefficient row scaled by its own factor of 0.9 to 1.1."""
    rows = np.array(coef, dtype=np.int64)
    for fit_set in range(lst_regs.FIT_SETS):
        for param in range(lst_regs.FIT_PARAMS):
            factor = rng.uniform(0.9, 1.1)
            row = np.rint(rows[fit_set, param] * factor).astype(np.int64)
            rows[fit_set, param] = np.clip(row, -(1 << 17), (1 << 17) - 1)
    return rows


# APB TRAFFIC

class Timeline:
    """First headers and the model's latest emission of every event, over
    the builds that a case is checked on."""

    def __init__(self, stimulus, builds):
        self.first = None
        self.emit = None
        self.counters_known = True
        for name in builds:
            model = lst_model.run_model(stimulus, dict(lst_core.BUILDS[name]))
            first = [event.first_header for event in model["events"]]
            self.fill = [event.fill_cycle if event.fill_cycle is not None else event.cut_cycle
                         for event in model["events"]]
            emit = [result.emit_hi for result in model["results"]]
            if len(emit) < len(first):
                raise ValueError(f"build {name}: an event never fills")
            self.first = first
            self.emit = emit if self.emit is None else [max(a, b) for a, b in zip(self.emit, emit)]
            self.counters_known &= not model["ingest"]["uncertain_counters"]

    def next_event(self, cycle):
        later = [n for n, first in enumerate(self.first) if first > cycle]
        return later[0] if later else None

    def header_near(self, cycle, guard):
        return any(abs(first - cycle) <= guard for first in self.first)

    def idle(self, cycle):
        """Every earlier event has surely left duplicate removal and the next
        first header is far enough away."""
        done = all(emit + lst_core.SLACK + IDLE_MARGIN < cycle
                   for first, emit in zip(self.first, self.emit) if first <= cycle)
        return done and not any(cycle <= first <= cycle + 3 * IDLE_MARGIN for first in self.first)

    def surely_in_flight(self, cycle):
        """An event has its first header at or before the cycle and is not
        filled until after it, so a commit there cannot apply at once."""
        return any(first <= cycle and fill > cycle + 2
                   for first, fill in zip(self.first, self.fill))


class Traffic:
    def __init__(self, case, rng, tables, timeline, faults):
        self.case = case
        self.rng = rng
        self.base = tables
        self.current = tables
        self.timeline = timeline
        self.faults = faults
        self.groups = []
        self.pending_from = None   # first header of the event a commit binds to
        self.pending_until = -1    # cycle after which the switch has surely ended
        self.swap_ready = False
        self.cleared = False
        self.extreme = False        # the current tables saturate the datapath

    def add(self, ops):
        self.groups.append(ops)

    def quiet(self, index):
        """No framing fault near the event, so that the commit binds to it
        by the simple rule."""
        low = max(index - 3, 0)
        return all(kind is None or kind == "truncate" for kind, _ in self.faults[low:index + 3])

    def group_reads(self, t):
        rng = self.rng
        kind = str(rng.choice(("scratch", "ids", "readback", "refused")))
        ops = []
        if kind == "scratch":
            data = int(rng.integers(0, 1 << 32))
            ops = [("W", lst_regs.SCRATCH, data), ("R", lst_regs.SCRATCH, None)]
        elif kind == "ids":
            ops = [("R", addr, None) for addr in (lst_regs.ID, lst_regs.IP_VERSION,
                                                   lst_regs.CONFIG, lst_regs.CONFIG_COPIES)]
        elif kind == "readback":
            addrs = [addr for addr, _ in lst_regs.encode_tables(self.current)]
            ops = [("R", int(addr), None) for addr in rng.choice(addrs, 3, replace=False)]
        else:
            ops = [("R", 0x0024, None), ("W", lst_regs.ID, 0x12345678),
                   ("W", 0x01B4, 0xFFFFFFFF)]
        return [{"op": op, "addr": addr, "data": data, "cycle": t + OP_STEP * n}
                for n, (op, addr, data) in enumerate(ops)]

    def group_commit(self, t):
        """Shadow writes, a read back and a commit that binds to the next
        event, then a table write and a commit that the protection refuses."""
        extreme = False
        if self.extreme:
            new = restored_tables(self.base, self.current)
        elif self.case.get("extreme_rate") and self.rng.random() < self.case["extreme_rate"]:
            new = extreme_tables(self.rng, self.base, self.current)
            extreme = True
        else:
            new = changed_tables(self.rng, self.base, self.current,
                                 tuple(self.case.get("changes", CHANGES)))
        writes = table_writes(self.current, new)
        if not writes:
            return None
        ops = [{"op": "W", "addr": addr, "data": data, "cycle": t + OP_STEP * n}
               for n, (addr, data) in enumerate(writes)]
        t += OP_STEP * len(writes)
        ops.append({"op": "R", "addr": writes[-1][0], "cycle": t})
        t += OP_STEP

        # With nothing in flight the commit applies at once, so the shadow
        # takes a write right after it
        if self.timeline.idle(t + OP_STEP):
            commit = t + OP_STEP
            ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1 | int(self.swap_ready) << 1,
                        "cycle": commit})
            ops.append({"op": "R", "addr": lst_regs.STATUS, "cycle": commit + 2 * OP_STEP})
            ops.append({"op": "W", "addr": writes[0][0], "data": writes[0][1],
                        "cycle": commit + 3 * OP_STEP})
            self.extreme = extreme
            self.current = new
            self.swap_ready = False
            return ops

        # An exact commit is aimed at a first header, up to three cycles
        # either side, and the testbench fails it if it starts late. Any
        # other commit falls between two first headers, clear of both.
        # The model takes a commit as pending behind the events in flight,
        # so the commit is placed where one of them is surely not filled yet.
        if self.case.get("commit_exact"):
            index = self.timeline.next_event(t + OP_STEP + 3)
            if index is None:
                return None
            commit = self.timeline.first[index] + int(self.rng.integers(-3, 4))
            if not self.timeline.surely_in_flight(commit):
                commit = self.timeline.first[index] + int(self.rng.integers(0, 4))
            index = self.timeline.next_event(commit)
        else:
            index = self.timeline.next_event(t)
            if index is None or index + 1 >= len(self.timeline.first):
                return None
            low = self.timeline.first[index] + HEADER_GUARD
            high = min(self.timeline.fill[index] - 3,
                       self.timeline.first[index + 1] - HEADER_GUARD - 2)
            if high <= low:
                return None
            commit = int(self.rng.integers(low, high))
            if self.timeline.header_near(commit + 1, HEADER_GUARD):
                return None
            index = self.timeline.next_event(commit + 1)
        if index is None or not self.quiet(index) or not self.timeline.surely_in_flight(commit):
            return None
        data = 1 | int(self.swap_ready) << 1
        ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": data, "cycle": commit})
        bound = self.timeline.first[index]
        refused = commit + OP_STEP
        if refused + 2 * OP_STEP + HEADER_GUARD < bound:
            ops.append({"op": "W", "addr": writes[0][0], "data": writes[0][1] ^ 1,
                        "cycle": refused})
            ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1,
                        "cycle": refused + OP_STEP})
        self.pending_from = bound
        self.pending_until = self.timeline.emit[index] + lst_core.SLACK + SWITCH_MARGIN
        self.extreme = extreme
        self.current = new
        self.swap_ready = False
        return ops

    def group_fit_bank(self, t):
        """Every row of the inactive bank, scaled, then one row read back
        through the staging registers."""
        rows = scaled_rows(self.rng, self.base["fit_coef"])
        ops = []
        for fit_set in range(lst_regs.FIT_SETS):
            for param in range(lst_regs.FIT_PARAMS):
                for addr, data in lst_regs.fit_row_writes(rows, fit_set, param):
                    ops.append({"op": "W", "addr": addr, "data": data, "cycle": t})
                    t += FIT_CMD_GAP if addr == lst_regs.FIT_CMD else OP_STEP
        fit_set = int(self.rng.integers(0, lst_regs.FIT_SETS))
        param = int(self.rng.integers(0, lst_regs.FIT_PARAMS))
        ops.append({"op": "W", "addr": lst_regs.FIT_CMD, "data": fit_set | param << 8 | 1 << 17,
                    "cycle": t})
        t += FIT_CMD_GAP
        for i in range(lst_regs.FIT_RESIDUALS):
            ops.append({"op": "R", "addr": lst_regs.FIT_STAGE + 4 * i, "cycle": t})
            t += OP_STEP
        self.swap_ready = True
        return ops

    def place(self, start, end):
        rng = self.rng
        weights = self.case.get("ops", {})
        kinds = [k for k in ("reads", "commit", "fit_bank", "status", "frame_read", "clear")
                 if weights.get(k, 0) > 0]
        p = np.array([weights[k] for k in kinds], dtype=float)
        p /= p.sum()
        t = start
        while t < end:
            kind = str(rng.choice(kinds, p=p))
            free = t > self.pending_until
            if self.case.get("idle_rate") and free and self.timeline.idle(t + 64) \
                    and rng.random() < 0.7:
                kind = "commit"
            if kind == "fit_bank" and (not free or self.swap_ready):
                kind = "reads"
            if kind in ("status", "commit") and not free:
                kind = "reads"
            if kind == "frame_read" and not self.timeline.counters_known:
                kind = "reads"
            if kind == "clear" and self.cleared:
                kind = "reads"

            # nothing may meet the switch of a bound event
            if self.pending_from is not None and t + 64 >= self.pending_from - HEADER_GUARD \
                    and t <= self.pending_until:
                t = self.pending_until + 1
                continue

            if kind == "reads":
                ops = self.group_reads(t)
            elif kind == "commit":
                ops = self.group_commit(t)
            elif kind == "fit_bank":
                ops = self.group_fit_bank(t)
            elif kind == "status":
                ops = [{"op": "R", "addr": lst_regs.STATUS, "cycle": t}]
            elif kind == "frame_read":
                ops = [{"op": "R", "addr": lst_regs.COUNTER_ADDR["TOT_FRAME_DROPS"], "cycle": t}]
            else:
                ops = [{"op": "W", "addr": lst_regs.CTRL, "data": 1, "cycle": t}]
                self.cleared = True
            if ops is None:
                t += inclusive(rng, (50, 200))
                continue
            self.add(ops)
            t = ops[-1]["cycle"] + inclusive(rng, tuple(self.case.get("op_gap", (30, 400))))


def flatten(groups):
    return [op for group in groups for op in group]


def validated(stimulus, traffic, builds, pre):
    """Drops every group of operations that the model cannot time against
    the events, until the model runs on every build."""
    for _ in range(20):
        stimulus["ops"] = pre + flatten(traffic.groups)
        try:
            for name in builds:
                lst_model.run_model(stimulus, dict(lst_core.BUILDS[name]))
            return stimulus
        except lst_model.Uncertain as reason:
            found = re.search(r"cycle (\d+)", str(reason))
            if found is None:
                raise
            cycle = int(found.group(1))
            traffic.groups = [group for group in traffic.groups
                              if not any(op["cycle"] == cycle for op in group)]
    raise ValueError("the operations still meet the events after 20 passes")


# CASE KIND

def case_stress(case, rng):
    """Seeded random traffic: curved events at the period with skew and gaps
    between the links, framing faults mixed in, and APB traffic during the
    run. The case's builds are those the operations are timed against."""
    tables, info = lst_cases.curved_tables(case)
    geo = info["geometry"]
    words, truth, faults = event_stream(
        case, rng, lambda n, fault: event_hits(case, rng, geo, fault))
    stimulus = lst_cases.stimulus(tables, [], words, truth=truth, info=info)
    return with_traffic(case, rng, tables, stimulus, faults)


def grid_hits(case, rng, n, fault):
    """A full event (128 candidates of engine A from one seed hit), an
    overfull one (both engines, several seed hits), a light one (four roads
    on each engine) or an empty one, as the case's mix draws them."""
    mix = case["mix"]
    kinds = sorted(mix)
    p = np.array([mix[kind] for kind in kinds], dtype=float)
    kind = str(rng.choice(kinds, p=p / p.sum()))
    if kind == "full":
        layers = lst_cases.full_event(200 + n % 100, n % 50)
    elif kind == "light":
        layers = lst_cases.light_event(20 + 8 * (n % 10), n % 50)
    elif kind == "overfull":
        # 128 candidates per seed hit of A and 32 per seed hit of B, whose
        # sparse grid fires one road in four
        sparse = [(16 * i, i) for i in range(8)]
        seeds_a = [(200 + 3 * s, s) for s in range(inclusive(rng, (0, 2)))]
        seeds_b = [(300 + 5 * s, s) for s in range(inclusive(rng, (2, 5)))]
        layers = [lst_cases.GRID, lst_cases.GRID, seeds_a, sparse, sparse, seeds_b]
    else:
        layers = [[] for _ in range(LAYERS)]
    return [[(phi, z, -1) for phi, z in hits] for hits in layers], None


def case_stress_grid(case, rng):
    """Full, light and empty events of the all-roads map on both engines in
    a random mix and spacing, so that duplicate removal and the output
    buffer hold back the starts, with framing faults and APB traffic."""
    tables = lst_cases.both_roads_tables()
    words, _, faults = event_stream(case, rng, lambda n, fault: grid_hits(case, rng, n, fault))
    stimulus = lst_cases.stimulus(tables, [], words)
    return with_traffic(case, rng, tables, stimulus, faults)


def with_traffic(case, rng, tables, stimulus, faults):
    """The table load before the stream and the APB traffic during it."""
    words = stimulus["hits"]
    pre = lst_gen.program_ops(tables, None)
    builds = case.get("builds", ["default"])
    stimulus["ops"] = pre
    stimulus["commit_exact"] = bool(case.get("commit_exact"))
    if "proc_bound" in case:
        stimulus["proc_bound"] = case["proc_bound"]
    if not case.get("ops"):
        return stimulus

    timeline = Timeline(stimulus, builds)
    traffic = Traffic(case, rng, tables, timeline, faults)
    last = max(w[0] for w in words)
    traffic.place(case.get("ops_start", 300), last - case.get("ops_tail", 1000))
    return validated(stimulus, traffic, builds, pre)


KINDS = {
    "stress": case_stress,
    "stress_grid": case_stress_grid,
}
