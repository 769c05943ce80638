import copy
import functools

import numpy as np

import lst_core
import lst_gen
import lst_model
import lst_regs
from lst_core import hit_word, header_word, trailer_word, invalid_word

LAYERS = lst_core.LAYERS


# SMALL CONFIGURATIONS

def flat_tables():
    """Tables with phi equal to bin on every layer and every other
    parameter 0; the base of the directed configurations."""
    tables = lst_regs.empty_tables()
    for layer in range(LAYERS):
        tables["ing"][layer] = {"phi_low": 0, "phi_high": 511, "shift": 0}
    for eng in tables["eng"]:
        eng["min_hits"] = 3
        for proj in eng["proj"]:
            proj.update({"win_phi": 0, "win_z": 0, "range": 0})
    tables["dup_n"] = 3
    return tables


def straight_tables():
    """Plane B on layer 3 in half units, plane A on layer 1 read reversed
    from KB, plane C on layer 2 from bin 0. Road r uses A positions r and
    r+1 and C position r, so it fires where KA + KC = KB."""
    tables = flat_tables()
    eng = tables["eng"][0]
    eng["align"] = [{"ratio": 16384, "offset": 0, "reverse": 1},
                    {"ratio": 0, "offset": 0, "reverse": 0}]
    for r in range(64):
        eng["map"][r] = {"first_x": r, "mask_x": 0b0011, "first_y": r, "mask_y": 0b0001,
                         "neg": 0, "pos": 1}
    # curvature = A + C - B, phi0 = A, z0 = zB, tan-lambda = zC - zA
    eng["seed_coef"] = [[-4096, 4096, 4096], [0, 4096, 0], [4096, 0, 0], [0, -4096, 4096]]
    return tables


@functools.lru_cache(maxsize=4)
def _curved(seed, pt_map):
    return lst_gen.curved_tables(seed=seed, pt_map=pt_map)


def curved_tables(case):
    tables, info = _curved(case.get("table_seed", 7), case.get("pt_map", lst_gen.PT_MAP))
    tables = copy.deepcopy(tables)
    if not case.get("engine_b", True):
        for entry in tables["eng"][1]["map"]:
            entry["pos"] = entry["neg"] = 0
    return tables, info


# STREAM HELPERS

def layer_event(tag, layers, start, gap=1):
    """Words of one event on a fixed schedule: the header at start, one hit
    every gap cycles, then the trailer. layers: six lists of (phi, z)."""
    words = []
    for layer, hits in enumerate(layers):
        t = start
        words.append((t, layer, header_word(tag), None))
        for phi, z in hits:
            t += gap
            words.append((t, layer, hit_word(tag, phi, z), None))
        words.append((t + 1, layer, trailer_word(tag), None))
    return words


def link_words(tag, layer, hits, start, gap=1):
    """The words of one event on one link alone, scheduled as layer_event
    does."""
    layers = [hits if k == layer else [] for k in range(LAYERS)]
    return [w for w in layer_event(tag, layers, start, gap) if w[1] == layer]


def end_of(words):
    return max(w[0] for w in words) if words else 0


def stimulus(tables, build_ops, words, **extra):
    result = {"ops": build_ops, "hits": words, "tables": tables}
    result.update(extra)
    return result


# CASE KINDS

def case_straight_example(case, rng):
    tables = straight_tables()
    words = []
    # the documents' example: A at 27 and 4, C at 3, B (half units) at 30 and 8
    ev0 = [[(27, 0), (4, 0)], [(3, 0)], [(30, 0), (8, 0)], [], [], []]
    words += layer_event(1, ev0, 0)
    # straight tracks with KA + KC = KB, including bin 0 and the top bins
    tracks = [(12, 40), (33, 17), (50, 60), (0, 0), (63, 63), (20, 21)]
    ev1 = [[], [], [], [], [], []]
    for n, (a, c) in enumerate(tracks):
        ev1[0].append((a, 10 + n))
        ev1[1].append((c, 20 + n))
        ev1[2].append((a + c, 30 + n))
    words += layer_event(2, ev1, 400)
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def case_curved(case, rng):
    tables, info = curved_tables(case)
    geo = info["geometry"]
    period = case.get("period", 216)
    words = []
    truth = []
    first_tag = case.get("first_tag", 1)

    # A spread of "period" draws the arrival as the default spread does, so
    # that the events are those of the default stream, and then stretches it
    spread = case.get("spread", 120)
    stretch = spread == "period"
    if stretch:
        spread = 120
    for n in range(case["events"]):
        layers, event_truth = lst_gen.curved_event(
            rng, geo, case.get("tracks", 20), case.get("hits_per_layer", 48))
        if not case.get("noise", True):
            layers = [[h for h in hits if h[2] >= 0] for hits in layers]
        for layer in case.get("empty_layers", {}).get(str(n), []):
            layers[layer - 1] = []
        tag = (first_tag + n) & 0xFF
        start = n * period
        if "pause" in case and n >= case["pause"][0]:
            start += case["pause"][1]
        words += lst_gen.event_words(tag, layers, start, rng,
                                     spread=spread, skew=case.get("skew", 8))
        truth.append(event_truth)
    if stretch:
        words = lst_gen.stretch_to_period(words, spread, period)
    return stimulus(tables, lst_gen.program_ops(tables, None), words, truth=truth,
                    info=info)


def all_roads_tables():
    tables = flat_tables()
    eng = tables["eng"][0]
    eng["align"] = [{"ratio": 0, "offset": 0, "reverse": 0},
                    {"ratio": 0, "offset": 0, "reverse": 0}]
    for e in range(64):
        eng["map"][e] = {"first_x": e, "mask_x": 0xF, "first_y": e, "mask_y": 0xF,
                         "neg": 1, "pos": 1}
    eng["seed_coef"] = [[0, 4096, 0], [0, 0, 4096], [4096, 0, 0], [0, 0, 0]]
    return tables


def case_all_roads(case, rng):
    """Every road of engine A fires on one seed hit: the windows start at bin
    0, entry e uses positions e to e+3 on both layers, and every fourth bin
    holds a hit."""
    tables = all_roads_tables()
    tables["dup_n"] = 0
    grid = [(4 * i, i) for i in range(32)]
    words = []
    # one seed hit: 128 roads, 128 triplets, a full candidate buffer
    words += layer_event(1, [grid, grid, [(200, 5)], [], [], []], 0)
    # two seed hits: the second seed's first candidate finds the buffer full
    words += layer_event(2, [grid, grid, [(200, 5), (300, 6)], [], [], []], 3000)
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def case_dedup_switch(case, rng):
    """A duplicate threshold committed for the event right behind one with
    128 candidates, so that the second starts while the first is emitted.
    Roads that read the same X and Y hits give identical triplets, which a
    threshold of 3 removes and a threshold of 6 keeps."""
    tables = all_roads_tables()
    tables["dup_n"] = 3
    grid = [(4 * i, i) for i in range(32)]
    ops = lst_gen.program_ops(tables, None)
    ops.append({"op": "W", "addr": lst_regs.DUP_N, "data": 6})
    words = layer_event(1, [grid, grid, [(200, 5)], [], [], []], 0)
    start = end_of(words) + 2
    ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": start - 12})
    words += layer_event(2, [grid, grid, [(210, 7)], [], [], []], start)
    words += layer_event(3, [grid, grid, [(220, 9)], [], [], []], start + 6000)
    return stimulus(tables, ops, words)


def case_commit_lost_event(case, rng):
    """Commits bound to an event that is malformed and to one that is cut
    before it starts; the events behind them run on the new tables."""
    tables = straight_tables()
    ops = lst_gen.program_ops(tables, None)
    basic = [[(27, 0), (4, 0), (40, 0), (10, 0)], [(3, 0), (10, 0), (40, 0)],
             [(30, 0), (8, 0), (50, 0)], [], [], []]
    spacing = 1500
    words = []
    for n, tag in enumerate((1, 2, 3, 4, 5, 6)):
        ev = layer_event(tag, basic, n * spacing)
        if tag == 2:
            ev = [w if not (w[1] == 1 and w[2] >> 62 == 0) else (w[0], 1, hit_word(7, 3, 0), None)
                  for w in ev]
        if tag == 4:
            # layer 6 loses the header, so its trailer falls outside an event
            ev = [w for w in ev if not (w[1] == 5 and w[2] >> 62 == 1)]
        words += ev
    # version 2 turns off roads 0 to 31, bound to the malformed event 2
    for e in range(32):
        entry = dict(tables["eng"][0]["map"][e], pos=0)
        ops.append({"op": "W", "addr": lst_regs.map_addr(0, e),
                    "data": lst_regs.encode_map_entry(entry), "cycle": 300 + 4 * e})
    ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": 700})
    # version 3 turns them on again, bound to event 4, which never fills and
    # is cut when event 6 takes its buffer
    t = 2 * spacing + 300
    for e in range(32):
        ops.append({"op": "W", "addr": lst_regs.map_addr(0, e),
                    "data": lst_regs.encode_map_entry(tables["eng"][0]["map"][e]),
                    "cycle": t + 4 * e})
    ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": t + 400})
    return stimulus(tables, ops, words)


def case_edge_roads(case, rng):
    """Windows reaching past bin 0 and bin 511 on both engines, with a
    random map that also uses positions past 127."""
    tables = flat_tables()
    for engine in range(2):
        eng = tables["eng"][engine]
        eng["align"] = [{"ratio": 16384, "offset": -64, "reverse": 0},
                        {"ratio": 16384, "offset": 63, "reverse": 1}]
        for e in range(64):
            eng["map"][e] = {"first_x": int(rng.integers(0, 128)),
                             "mask_x": int(rng.integers(1, 16)),
                             "first_y": int(rng.integers(0, 128)),
                             "mask_y": int(rng.integers(1, 16)),
                             "neg": int(rng.integers(0, 2)), "pos": int(rng.integers(0, 2))}
        # first used position outside 0..511 on X at bin 0 and on Y at bin 511
        eng["map"][0] = {"first_x": 61, "mask_x": 0b1001, "first_y": 62, "mask_y": 0b0011,
                         "neg": 0, "pos": 1}
        eng["map"][1] = {"first_x": 64, "mask_x": 0b0001, "first_y": 62, "mask_y": 0b0011,
                         "neg": 0, "pos": 1}
        eng["seed_coef"] = [[0, 4096, 0], [4096, 0, 0], [0, 0, 4096], [0, 0, 0]]
        for proj in eng["proj"]:
            proj.update({"c_phi0": 4096, "win_phi": 3, "win_z": 2047, "range": 1})
        eng["rz_drx"], eng["rz_dry"], eng["rz_tol"] = 1, 1, 4
    words = []
    # hits on every third bin from the edge, seeds at and near the edge
    for n in range(2):
        layers = []
        for layer in range(LAYERS):
            if layer in (2, 5):
                bins = [0, 1, 2, 7, 30, 63, 64, 100]
            else:
                bins = list(range(0, 48, 3))
            if n:
                bins = [511 - b for b in bins]
            order = rng.permutation(len(bins))
            layers.append([(bins[i], 0 if bins[i] in (0, 511) else int(rng.integers(-8, 9)))
                           for i in order])
        words += layer_event(1 + n, layers, 3000 * n)
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def case_dense_bin(case, rng):
    tables = straight_tables()
    eng = tables["eng"][0]
    eng["rz_drx"], eng["rz_dry"], eng["rz_tol"] = 1, 1, 6
    words = []
    # many hits in one bin: 10 in A bin 20 and 3 in bin 19, 9 in C bin 5
    a = [(20, int(rng.integers(-10, 11))) for _ in range(10)]
    a += [(19, int(rng.integers(-10, 11))) for _ in range(3)]
    order = rng.permutation(len(a))
    a = [a[i] for i in order]
    c = [(5, int(rng.integers(-10, 11))) for _ in range(9)]
    words += layer_event(1, [a, c, [(25, 0)], [], [], []], 0)
    # 128 hits in one A bin against one C hit and one seed
    a = [(40, 0)] * 128
    words += layer_event(2, [a, [(10, 0)], [(50, 0)], [], [], []], 3000)
    # 128 seed hits in one bin
    words += layer_event(3, [[(50, 0)], [(10, 0)], [(60, 0)] * 128, [], [], []], 6000)
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def case_layer_129(case, rng):
    tables = straight_tables()
    words = []
    # 129 hits in the window on layer 2 and five outside it
    c = [(int(rng.integers(0, 64)), 0) for _ in range(129)]
    for n in (3, 40, 77, 100, 131):
        c.insert(n, (600 + n, 0))
    a = [(int(rng.integers(0, 64)), 0) for _ in range(20)]
    b = [(int(rng.integers(0, 128)), 0) for _ in range(4)]
    words += layer_event(1, [a, c, b, [], [], []], 0)
    # 130 hits on the seed layer
    b = [(int(rng.integers(0, 128)), 0) for _ in range(130)]
    words += layer_event(2, [[(10, 0), (30, 0)], [(5, 0)], b, [], [], []], 3000)
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def case_registers(case, rng):
    R, W = "R", "W"
    ops = [{"op": R, "addr": a} for a in (lst_regs.ID, lst_regs.IP_VERSION,
                                         lst_regs.CONFIG, lst_regs.CONFIG_COPIES,
                                         lst_regs.STATUS, lst_regs.SCRATCH,
                                         lst_regs.CTRL, lst_regs.COMMIT)]
    ops += [{"op": W, "addr": lst_regs.SCRATCH, "data": 0xA5C3_0F96},
            {"op": R, "addr": lst_regs.SCRATCH}]
    # unmapped reads and writes, read-only writes
    for addr in (0x0024, 0x00FC, 0x0148, 0x01B4, 0x020C, 0x03D8, 0x0430,
                 0x100C, 0x101C, 0x1070, 0x1160, 0x1900, 0x3000, 0xFFFC):
        ops.append({"op": R, "addr": addr})
        ops.append({"op": W, "addr": addr, "data": 0xFFFFFFFF})
    for addr in (lst_regs.ID, lst_regs.IP_VERSION, lst_regs.STATUS, lst_regs.CONFIG,
                 lst_regs.CONFIG_COPIES, 0x0100, 0x0138, 0x0180, 0x01B0):
        ops.append({"op": W, "addr": addr, "data": 0x12345678})
        ops.append({"op": R, "addr": addr})
    # field masks of the table registers
    for addr in (lst_regs.ing_addr(2, "shift"), lst_regs.ing_addr(5, "phi_high"),
                 lst_regs.fit_addr(0, "c_curv"), lst_regs.fit_addr(3, "off_phi"),
                 lst_regs.fit_addr(5, "off_z"), lst_regs.fit_addr(1, "w_z"),
                 lst_regs.FIT_CHI_SHIFT, lst_regs.FIT_ETA_THR + 8, lst_regs.DUP_N,
                 lst_regs.FIT_STAGE + 44, lst_regs.eng_addr(0, 0x000),
                 lst_regs.eng_addr(1, 0x004), lst_regs.eng_addr(0, 0x008),
                 lst_regs.eng_addr(1, 0x018), lst_regs.eng_addr(0, 0x06C),
                 lst_regs.proj_addr(1, 2, 0x08), lst_regs.proj_addr(0, 1, 0x18),
                 lst_regs.proj_addr(1, 0, 0x1C), lst_regs.map_addr(0, 0),
                 lst_regs.map_addr(1, 63)):
        for data in (0xFFFFFFFF, 0x5A5A5A5A):
            ops.append({"op": W, "addr": addr, "data": data})
            ops.append({"op": R, "addr": addr})
    # fit row write and read back through the staging registers
    values = [int(v) & 0x3FFFF for v in rng.integers(-(1 << 17), 1 << 17, 12)]
    for i, v in enumerate(values):
        ops.append({"op": W, "addr": lst_regs.FIT_STAGE + 4 * i, "data": v})
    ops.append({"op": W, "addr": lst_regs.FIT_CMD, "data": 5 | 2 << 8 | 1 << 16})
    ops += [{"op": R, "addr": lst_regs.SCRATCH}] * 2
    for i in range(12):
        ops.append({"op": W, "addr": lst_regs.FIT_STAGE + 4 * i, "data": 0})
    ops.append({"op": W, "addr": lst_regs.FIT_CMD, "data": 5 | 2 << 8 | 1 << 17})
    ops += [{"op": R, "addr": lst_regs.SCRATCH}] * 2
    for i in range(12):
        ops.append({"op": R, "addr": lst_regs.FIT_STAGE + 4 * i})
    ops.append({"op": W, "addr": lst_regs.FIT_CMD, "data": 5 | 3 << 16})
    ops.append({"op": W, "addr": lst_regs.CTRL, "data": 1})
    # the straight configuration, committed, then one empty event
    tables = straight_tables()
    ops += lst_gen.program_ops(tables, None)
    ops.append({"op": R, "addr": lst_regs.map_addr(0, 17)})
    words = layer_event(1, [[], [], [], [], [], []], 0)
    words += layer_event(2, [[(27, 0)], [(3, 0)], [(30, 0)], [], [], []], 400)
    return stimulus(tables, ops, words)


def case_framing(case, rng):
    """Tag errors, invalid words, lost trailers and headers, words outside
    an event, a repeated event, a corrupted tag and a resynchronization."""
    tables = straight_tables()
    words = []
    basic = [[(27, 0), (4, 0)], [(3, 0)], [(30, 0), (8, 0)], [], [], []]
    spacing = 400

    def sequence(tag):
        rows = [[header_word(tag)] + [hit_word(tag, p, z) for p, z in hits]
                + [trailer_word(tag)] for hits in basic]
        return rows

    def send(start, rows):
        for layer, row in enumerate(rows):
            for n, word in enumerate(row):
                words.append((start + n, layer, word, None))

    t = 0
    send(t, sequence(1))
    t += spacing
    # a hit with another tag on layer 2
    rows = sequence(2)
    rows[1][1] = hit_word(9, 3, 0)
    send(t, rows)
    t += spacing
    # an invalid word on layer 4
    rows = sequence(3)
    rows[3].insert(1, invalid_word(3))
    send(t, rows)
    t += spacing
    # the trailer of layer 5 is lost, so the next header closes the event
    rows = sequence(4)
    rows[4].pop()
    send(t, rows)
    # hits and a trailer outside an event on layer 1
    send(t + 200, [[hit_word(4, 5, 0), trailer_word(4)]])
    t += spacing
    send(t, sequence(5))
    # a repeated event on layer 3 after its trailer
    send(t + 200, [[], [], [header_word(5), hit_word(5, 30, 0), trailer_word(5)]])
    t += spacing
    # a corrupted tag on layer 2: event 6 never fills and is cut by event 8
    rows = sequence(6)
    rows[1][0] = header_word(6 ^ 0x40)
    send(t, rows)
    t += spacing
    for tag in (7, 8, 100, 101, 102):
        # every link jumps ahead at 100, which is rejected; 101 resynchronizes
        send(t, sequence(tag))
        t += spacing
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def case_cut(case, rng):
    """Events whose buffer is taken by a newer event while they are still
    running, so the trailer gives the prefixes."""
    tables, info = curved_tables(case)
    geo = info["geometry"]
    words = []
    truth = []
    # (start, tracks, hits per layer, spread): a full event, a short one, and
    # the header two tags on that takes the first event's buffer
    schedule = [(0, 20, 48, 60), (70, 4, 10, 12), (100, 20, 48, 60),
                (1500, 20, 48, 60), (1570, 4, 10, 12), (1620, 10, 20, 30),
                (4000, 20, 48, 60)]
    for n, (start, tracks, hits, spread) in enumerate(schedule):
        layers, event_truth = lst_gen.curved_event(rng, geo, tracks, hits)
        words += lst_gen.event_words(1 + n, layers, start, rng, spread=spread, skew=2)
        truth.append(event_truth)
    return stimulus(tables, lst_gen.program_ops(tables, None), words, truth=truth, info=info)


def case_map_swap(case, rng):
    """A new engine A map (negative roads off) and duplicate threshold,
    committed in the middle of an event while earlier events run."""
    tables, info = curved_tables(case)
    geo = info["geometry"]
    period = 800
    words = []
    truth = []
    n_events = 8
    for n in range(n_events):
        layers, event_truth = lst_gen.curved_event(rng, geo, 20, 48)
        words += lst_gen.event_words(1 + n, layers, n * period, rng, spread=120, skew=4)
        truth.append(event_truth)
    ops = lst_gen.program_ops(tables, None)
    new = copy.deepcopy(tables)
    for entry in new["eng"][0]["map"]:
        entry["neg"] = 0
    new["dup_n"] = 6
    # shadow writes during event 2, the commit in the middle of event 3
    t = 2 * period + 100
    for e, entry in enumerate(new["eng"][0]["map"]):
        ops.append({"op": "W", "addr": lst_regs.map_addr(0, e),
                    "data": lst_regs.encode_map_entry(entry), "cycle": t})
        t += 4
    ops.append({"op": "W", "addr": lst_regs.DUP_N, "data": 6, "cycle": t})
    commit = 3 * period + 60
    ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": commit})
    # refused while the commit is pending
    ops.append({"op": "W", "addr": lst_regs.DUP_N, "data": 2, "cycle": commit + 8})
    ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": commit + 12})
    ops.append({"op": "R", "addr": lst_regs.DUP_N, "cycle": commit + 16})
    # after the last event: a commit with nothing in flight applies at once
    end = n_events * period + 6000
    ops.append({"op": "R", "addr": lst_regs.STATUS, "cycle": end})
    ops.append({"op": "W", "addr": lst_regs.DUP_N, "data": 3, "cycle": end + 8})
    ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": end + 12})
    ops.append({"op": "R", "addr": lst_regs.STATUS, "cycle": end + 20})
    return stimulus(tables, ops, words, truth=truth, info=info, proc_bound=216)


# TABLE SWITCH UNDER AN EVENT TAIL

def table_version(tables, version):
    """Tables with the minimum hit count, chi-square cut and duplicate
    threshold of one entry of a case's version list, decoded from their
    register writes as the model decodes a commit."""
    tables = copy.deepcopy(tables)
    for eng in tables["eng"]:
        eng["min_hits"] = version["min_hits"]
    tables["chi_cut"] = version["chi_cut"]
    tables["dup_n"] = version["dup_n"]
    shadow = {addr: data & lst_regs.TABLE_MASK[addr]
              for addr, data in lst_regs.encode_tables(tables)}
    return lst_regs.decode_tables(shadow, np.asarray(tables["fit_coef"]))


def version_writes(version, cycle):
    writes = [(lst_regs.eng_addr(engine, 0x008), version["min_hits"]) for engine in range(2)]
    writes += [(lst_regs.FIT_CHI_CUT, version["chi_cut"]), (lst_regs.DUP_N, version["dup_n"])]
    return [{"op": "W", "addr": addr, "data": data, "cycle": cycle + 4 * n}
            for n, (addr, data) in enumerate(writes)]


def model_event(layers, tables):
    """The event record that ingest keeps from generated layers."""
    event = lst_core.Event(0, 0, 0)
    for layer, hits in enumerate(layers):
        ing = tables["ing"][layer]
        for phi, z, label in hits:
            bin_ = (phi - ing["phi_low"]) >> ing["shift"]
            if ing["phi_low"] <= phi <= ing["phi_high"] and bin_ < 512:
                if len(event.hits[layer]) < lst_core.HITS_MAX:
                    event.hits[layer].append((phi, z, bin_, label))
    return event


def event_tracks(event, tables, candidates=None):
    build = lst_core.BUILD_DEFAULT
    if candidates is None:
        candidates = [lst_core.run_engine(event, tables, engine, build)[0] for engine in (0, 1)]
    tracks = lst_core.select_tracks(candidates, (256, 256), tables["dup_n"], build)
    return [tuple(lst_core.track_words(track)) for track in tracks]


def tail_changes(event, old, new, count=2):
    """True when each of the last `count` seed hits with candidates on each
    engine, run alone under the new tables, changes the event's tracks, and
    the new chi-square cut and duplicate threshold alone change them too."""
    build = lst_core.BUILD_DEFAULT
    runs = [[lst_core.run_engine(event, tables, engine, build)[0] for engine in (0, 1)]
            for tables in (old, new)]
    base = event_tracks(event, old, runs[0])
    for engine in (0, 1):
        seeds = sorted({c["seed"] for run in runs for c in run[engine]})
        if len(seeds) < count:
            return False
        for seed in seeds[-count:]:
            mixed = list(runs[0])
            mixed[engine] = ([c for c in runs[0][engine] if c["seed"] < seed]
                             + [c for c in runs[1][engine] if c["seed"] == seed]
                             + [c for c in runs[0][engine] if c["seed"] > seed])
            if event_tracks(event, old, mixed) == base:
                return False
    downstream = copy.deepcopy(old)
    downstream["chi_cut"] = new["chi_cut"]
    downstream["dup_n"] = new["dup_n"]
    return event_tracks(event, downstream) != base


def tail_event(rng, geo, old, new, case):
    """A heavy event whose last seed hits on each engine are tracks that one
    table version keeps and the other drops. Each engine gets two tracks it
    finds with six hits, loses projection hits until exactly one version's
    minimum hit count passes, and has its seed hit moved to the end of its
    seed layer."""
    build = lst_core.BUILD_DEFAULT
    low = max(min(old["eng"][0]["min_hits"], new["eng"][0]["min_hits"]), 3)
    high = max(old["eng"][0]["min_hits"], new["eng"][0]["min_hits"])
    keep = high - 1 if high > low else 6

    def load(layers):
        event = model_event(layers, old)
        total = 0
        for engine in (0, 1):
            _, stats = lst_core.run_engine(event, old, engine, build)
            total += stats["roads"] + stats["triplets"] + stats["candidates"]
        return total

    for _ in range(case.get("attempts", 40)):
        draws = [lst_gen.curved_event(rng, geo, case.get("tracks", 20),
                                      case.get("hits_per_layer", 48))
                 for _ in range(case.get("draws", 4))]
        layers, truth = max(draws, key=lambda draw: load(draw[0]))
        layers = [list(hits) for hits in layers]
        event = model_event(layers, old)

        # two clean six-hit tracks per engine
        chosen = []
        for engine in (0, 1):
            labels = []
            for c in lst_core.run_engine(event, old, engine, build)[0]:
                own = set(c["labels"])
                if len(own) == 1 and c["mask"] == 0x3F and min(own) >= 0:
                    labels.append(c["labels"][0])
            labels = [label for label in dict.fromkeys(labels) if label not in chosen]
            if len(labels) < 2:
                break
            picks = rng.choice(len(labels), 2, replace=False)
            chosen += [labels[i] for i in picks]
        if len(chosen) < 4:
            continue

        for n, label in enumerate(chosen):
            layout = lst_core.ENGINE_LAYERS[n // 2]
            lost = [int(layer) for layer in rng.permutation(layout["proj"])[:6 - keep]]
            for layer in lost:
                layers[layer] = [hit for hit in layers[layer] if hit[2] != label]
            seed = layers[layout["seed"]]
            layers[layout["seed"]] = ([hit for hit in seed if hit[2] != label]
                                      + [hit for hit in seed if hit[2] == label])
        if tail_changes(model_event(layers, old), old, new):
            return layers, truth
    raise ValueError("no event found whose tail changes with the table version")


def case_table_tail(case, rng):
    """Commits bound to the event behind a heavy one, each requested at its
    own point of the heavy event: while it runs, around its processing
    start and around its headers. The bound event fills early, so that it
    is ready to start while the heavy event's last candidates are still in
    the engines, the fitter and duplicate removal."""
    base, info = curved_tables(case)
    geo = info["geometry"]
    period = case.get("period", 216)
    versions = [table_version(base, version) for version in case["versions"]]
    commits = case["commits"]
    n_events = 4 * len(commits) + 1
    heavy = {4 * i + 2: i for i in range(len(commits))}
    words = []
    truth = []
    timing = []
    for n in range(n_events):
        start = n * period
        if n in heavy:
            i = heavy[n]
            old = versions[i % len(versions)]
            new = versions[(i + 1) % len(versions)]
            layers, event_truth = tail_event(rng, geo, old, new, case)
            event = lst_gen.event_words(1 + n, layers, start, rng,
                                        spread=case["tail_spread"], skew=4)
            late = commits[i].get("late_layer", 0)
            event = [(t + late, layer, word, label) if layer == 5 else (t, layer, word, label)
                     for t, layer, word, label in event]
        elif n - 1 in heavy:
            layers, event_truth = lst_gen.curved_event(rng, geo, case["next_tracks"],
                                                       case["next_hits"])
            event = lst_gen.event_words(1 + n, layers, start, rng,
                                        spread=case["next_spread"], skew=4)
        else:
            layers, event_truth = lst_gen.curved_event(rng, geo, 20, 48)
            event = lst_gen.event_words(1 + n, layers, start, rng,
                                        spread=case.get("spread", 120), skew=8)
        headers = [t for t, _, word, _ in event if word >> 62 == lst_core.WORD_HEADER]
        trailers = [t for t, _, word, _ in event if word >> 62 == lst_core.WORD_TRAILER]
        timing.append({"header": min(headers), "last_header": max(headers),
                       "fill": max(trailers)})
        words += event
        truth.append(event_truth)

    ops = lst_gen.program_ops(versions[0], None)
    for n, i in sorted(heavy.items()):
        new = case["versions"][(i + 1) % len(versions)]
        commit = commits[i]
        writes = version_writes(new, timing[n - 1]["header"] + case.get("write_offset", 100))
        if commit["ref"] == "next_header":
            cycle = timing[n + 1]["header"] + commit["offset"]
        else:
            cycle = timing[n][commit["ref"]] + commit["offset"]

        # binds to event n + 1, clear of the model's guard band
        if not (timing[n]["header"] + lst_model.COMMIT_GUARD <= cycle
                and cycle + lst_model.COMMIT_GUARD + 2 <= timing[n + 1]["header"]
                and writes[-1]["cycle"] + 4 <= cycle):
            raise ValueError(f"commit {i} at cycle {cycle} does not bind to event {n + 1}")
        ops += writes
        ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": cycle})

        # refused while the commit is pending
        if cycle + 4 + 2 <= timing[n + 1]["header"]:
            ops.append({"op": "W", "addr": lst_regs.FIT_CHI_CUT, "data": 1, "cycle": cycle + 4})

    end = n_events * period + 6000
    ops.append({"op": "R", "addr": lst_regs.STATUS, "cycle": end})
    return stimulus(versions[0], ops, words, truth=truth, info=info, proc_bound=216)


def both_roads_tables():
    """The all-roads map on both engines, with nothing removed as a
    duplicate, so that every candidate leaves as a track."""
    tables = all_roads_tables()
    tables["eng"][1] = copy.deepcopy(tables["eng"][0])
    tables["dup_n"] = 0
    return tables


GRID = [(4 * i, i) for i in range(32)]


def full_event(seed_bin, z):
    """128 candidates on engine A from one seed hit, engine B empty."""
    return [GRID, GRID, [(seed_bin, z)], [], [], []]


def light_event(bin_, z):
    """Four roads on each engine from one X hit, one Y hit and one seed hit."""
    return [[(bin_, z)], [(bin_, z + 1)], [(bin_ + 100, z + 2)],
            [(bin_ + 2, z)], [(bin_ + 2, z + 1)], [(bin_ + 150, z + 2)]]


def case_full_empty_light(case, rng):
    """A full event, an empty one and a light one at the event period,
    repeated back to back. The light event's start waits for the output of
    the full one, and its candidates must stay in their own event."""
    tables = both_roads_tables()
    period = case.get("period", 216)
    words = []
    tag = 1
    for n in range(case.get("repeats", 3)):
        start = 3 * n * period
        words += layer_event(tag, full_event(200 + n, n), start)
        words += layer_event(tag + 1, [[], [], [], [], [], []], start + period)
        words += layer_event(tag + 2, light_event(20 + 8 * n, 10 * n), start + 2 * period)
        tag += 3
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def case_held_start(case, rng):
    """A full event followed closely by empty ones, so that the third event
    after the full one is filled while the full one is still being output
    and its start waits for that event's end to leave duplicate removal.
    Each event is listed as a kind (full, empty or light) and the cycle of
    its headers."""
    tables = both_roads_tables()
    words = []
    for n, (kind, start) in enumerate(case["events"]):
        layers = {"full": full_event(200 + n, n), "empty": [[], [], [], [], [], []],
                  "light": light_event(20 + 8 * n, n)}[kind]
        words += layer_event(1 + n, layers, start)
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def case_egress_full(case, rng):
    """Events of 128 tracks while the sink holds tready low. The first two
    fill 260 rows of the output buffer, the third keeps the tracks that fit
    beside its reserved trailer row, and the fourth finds no room for its
    header and trailer. The events after the stall find the buffer drained."""
    tables = both_roads_tables()
    spacing = case.get("spacing", 1000)
    words = []
    for n in range(4):
        words += layer_event(1 + n, full_event(200 + n, n), n * spacing)
    late = case.get("late_start", 8000)
    words += layer_event(5, full_event(300, 7), late)
    words += layer_event(6, light_event(40, 3), late + spacing)
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def case_dense_cross(case, rng):
    """Eight hits in bin 20 of layers 1, 2, 4 and 5, which are the bitmap
    layers of one engine and projection layers of the other. Each engine
    forms 64 triplets from its one seed hit and projects every one of them
    into the other engine's dense bins, so that the expand and projection
    reads of both engines meet on the same store banks. The two engines
    fill the candidate buffer exactly."""
    tables = flat_tables()
    for eng in tables["eng"]:
        eng["align"] = [{"ratio": 0, "offset": 0, "reverse": 0},
                        {"ratio": 0, "offset": 0, "reverse": 0}]
        eng["map"][0] = {"first_x": 20, "mask_x": 1, "first_y": 20, "mask_y": 1,
                         "neg": 0, "pos": 1}
        eng["min_hits"] = 5
        for proj in eng["proj"]:
            proj.update({"off_phi": 20, "win_phi": 2, "win_z": 2047, "range": 1})
    dense = [[(20, int(rng.integers(-10, 11))) for _ in range(8)] for _ in range(4)]
    layers = [dense[0], dense[1], [(100, 0)], dense[2], dense[3], [(300, 0)]]
    return stimulus(tables, lst_gen.program_ops(tables, None), layer_event(1, layers, 0))


# ENCODER LANES

def lane_tables():
    """Both engines with windows based at the seed bin and every map entry
    covering four consecutive positions on both layers. With a hit on every
    fourth bin of the bitmap layers, each road has one X and one Y hit, and
    a seed hit in bin b fires min(64, 125 - b) + max(0, 64 - b) roads.
    Projection table 0 reads the other engine's bitmap layer at the X hit's
    bin and needs z equal to the X hit's z plus the seed hit's, so that
    only a few roads give a candidate."""
    tables = flat_tables()
    for eng in tables["eng"]:
        eng["align"] = [{"ratio": 16384, "offset": 0, "reverse": 0},
                        {"ratio": 16384, "offset": 0, "reverse": 0}]
        for e in range(64):
            eng["map"][e] = {"first_x": e, "mask_x": 0xF, "first_y": e, "mask_y": 0xF,
                             "neg": 1, "pos": 1}
        # curvature = Y - X, phi0 = X, z0 = zX + zS, tan-lambda = zY - zS
        eng["seed_coef"] = [[0, -4096, 4096], [0, 4096, 0], [4096, 4096, 0],
                            [-4096, 0, 4096]]
        eng["min_hits"] = 4
        eng["proj"][0].update({"c_phi0": 4096, "c_z0": 4096, "win_phi": 0, "win_z": 0,
                               "range": 0})
        for proj in eng["proj"][1:]:
            proj.update({"off_phi": 4000})
    return tables


def lane_grid(match_every, odd_z=100):
    """Hits on every fourth bin of bins 0 to 124. Hit i has z = i where i is
    a multiple of match_every and odd_z + i elsewhere, so the projection of
    the other engine finds it only at those hits."""
    return [(4 * i, i if i % match_every == 0 else odd_z + i) for i in range(32)]


def lane_layers(seeds_a, seeds_b, match_every):
    plain = [(4 * i, i) for i in range(32)]
    return [plain, plain, list(seeds_a), lane_grid(match_every), plain, list(seeds_b)]


def case_lane_stall(case, rng):
    """Seed hits of 5 to 128 roads each, so that every encoder lane is busy
    and the dispatcher stalls. Long seed hits come first, so the lanes
    finish later seed hits before earlier ones. Candidates of different seed
    hits share their X, Y and projected hits, so duplicate removal must rank
    them by seed order, not by arrival."""
    tables = lane_tables()
    tables["dup_n"] = case.get("dup_n", 3)
    words = []
    for n, event in enumerate(case["events"]):
        layers = lane_layers([tuple(s) for s in event["a"]], [tuple(s) for s in event["b"]],
                             case.get("match_every", 4))
        words += layer_event(1 + n, layers, n * case.get("spacing", 1500))
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


def table_diff_ops(old, new, cycle, step=4):
    """Register writes that turn the shadow of old into new, one every step
    cycles from cycle."""
    before = dict(lst_regs.encode_tables(old))
    ops = []
    for addr, data in lst_regs.encode_tables(new):
        if before.get(addr) != data:
            ops.append({"op": "W", "addr": addr, "data": data, "cycle": cycle})
            cycle += step
    return ops


def case_lane_tail_switch(case, rng):
    """A commit bound to the event behind one whose last seed hit fires all
    128 roads, so that the next event is filled and waiting while a lane
    still works on the old event's tail. The new tables change the seed
    coefficients, the R-z filter, the map and the duplicate threshold, so a
    tail candidate formed under them, or a next-event candidate formed
    under the old ones, changes the output."""
    old = lane_tables()
    old["dup_n"] = 3
    new = copy.deepcopy(old)
    for eng in new["eng"]:
        eng["seed_coef"][0] = [0, -8192, 4096]
        eng["seed_coef"][3] = [-4096, 4096, 0]
        eng["rz_drx"], eng["rz_dry"], eng["rz_tol"] = 0, 1, 20
        for e in range(0, 64, 2):
            eng["map"][e]["neg"] = 0
    new["dup_n"] = 2
    match = case.get("match_every", 4)
    period = case.get("period", 600)
    words = []
    heads = []
    for n, event in enumerate(case["events"]):
        layers = lane_layers([tuple(s) for s in event["a"]], [tuple(s) for s in event["b"]],
                             match)
        start = event.get("start", n * period)
        heads.append(start)
        words += layer_event(1 + n, layers, start)
    ops = lst_gen.program_ops(old, None)
    heavy = case["heavy"]
    ops += table_diff_ops(old, new, heads[heavy - 1] + case.get("write_offset", 120))
    ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1,
                "cycle": heads[heavy] + case.get("commit_offset", 20)})
    return stimulus(old, ops, words)


def case_dense_lanes(case, rng):
    """Dense bins on layers 1, 2, 4 and 5 under many seed hits of both
    engines, so that the N expand lanes of one engine and the projection of
    the other read the same store banks in the same cycles. Each of the
    first `pairs` map entries reads its own pair of bins K-1 and K on both
    layers, so a lane asks for new bins road after road, and both projection
    tables of each engine read the other engine's dense bins for every
    triplet. Projection table 0 keeps a hit only where its z equals the X
    hit's z plus the seed hit's, so that only a few seed hits give
    candidates. Seed hits without a road ahead of one engine's others hold
    its lanes back until the other engine's projection reads its bins."""
    tables = flat_tables()
    low = case.get("bin", 20)
    # windows based at the seed bin less 100, so only seed hits in bin 100
    # reach the dense bins and the others have no road
    pairs = case.get("pairs", 1)
    for eng in tables["eng"]:
        eng["align"] = [{"ratio": 16384, "offset": -100, "reverse": 0},
                        {"ratio": 16384, "offset": -100, "reverse": 0}]
        for e in range(pairs):
            eng["map"][e] = {"first_x": low + 2 * e, "mask_x": 0b0011,
                             "first_y": low + 2 * e, "mask_y": 0b0011, "neg": 0, "pos": 1}
        # a subset of entry 0's bins, which the lane has read already
        eng["map"][pairs] = {"first_x": low, "mask_x": 0b0001, "first_y": low + 1,
                             "mask_y": 0b0001, "neg": 0, "pos": 1}
        eng["seed_coef"] = [[0, -4096, 4096], [0, 4096, 0], [4096, 4096, 0],
                            [-4096, 0, 4096]]
        eng["min_hits"] = 4
        eng["proj"][0].update({"c_phi0": 4096, "c_z0": 4096, "win_phi": 1, "win_z": 0,
                               "range": 1})
        eng["proj"][1].update({"c_phi0": 4096, "c_z0": 4096, "off_z": 1000, "win_phi": 1,
                               "win_z": 0, "range": 1})
        eng["proj"][2].update({"off_phi": 4000})
    tables["dup_n"] = case.get("dup_n", 4)
    per_bin = case.get("per_bin", 3)
    words = []
    for n, event in enumerate(case["events"]):
        layers = []
        for layer in range(LAYERS):
            if layer == 2:
                layers.append([(int(s[0]), int(s[1])) for s in event["a"]])
                continue
            if layer == 5:
                layers.append([(int(s[0]), int(s[1])) for s in event["b"]])
                continue
            # z 0 to 2 per_bin - 1 on layers 1 and 2, steps of 10 on 4 and 5
            step = 1 if layer < 3 else 10
            hits = [(low + i // per_bin, step * i) for i in range(2 * pairs * per_bin)]
            order = rng.permutation(len(hits))
            layers.append([hits[i] for i in order])
        words += layer_event(1 + n, layers, n * case.get("spacing", 5000))
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


# DUPLICATES WITHIN ONE SEED HIT

def fixed_window_engine(eng, roads):
    """Windows at bin 0, the given positive roads as (first_x, mask_x,
    first_y, mask_y), curvature and phi0 from the X and Y phi, z0 and
    tan-lambda from their z."""
    eng["align"] = [{"ratio": 0, "offset": 0, "reverse": 0},
                    {"ratio": 0, "offset": 0, "reverse": 0}]
    for e, (first_x, mask_x, first_y, mask_y) in enumerate(roads):
        eng["map"][e] = {"first_x": first_x, "mask_x": mask_x, "first_y": first_y,
                         "mask_y": mask_y, "neg": 0, "pos": 1}
    eng["seed_coef"] = [[0, 4096, 0], [0, 0, 4096], [0, 4096, 0], [0, 0, 4096]]


def seed_duplicate_tables(case):
    """Engine A with windows at bin 0 and four roads whose X and Y bins
    overlap, so that one seed hit forms the same X and Y pair on more than
    one road. Every triplet projects onto the one hit in bin 50 of layers 4
    to 6, and the fit leaves the seed parameters alone with a chi-square of
    zX^2 + zY^2, unless fit_coef gives every coefficient set. The R-z filter
    passes a triplet only where zX = zY."""
    tables = flat_tables()
    eng = tables["eng"][0]
    fixed_window_engine(eng, case["roads"])
    for proj in eng["proj"]:
        proj.update({"off_phi": 50, "win_phi": 0, "win_z": 2047, "range": 0})
    eng["rz_drx"], eng["rz_dry"], eng["rz_tol"] = 1, 1, 0
    for layer in (0, 1):
        tables["fit"][layer]["w_z"] = 1
    tables["chi_cut"] = 0xFFFF
    tables["dup_n"] = case["dup_n"][0]
    if "fit_coef" in case:
        # The layer predictions stay 0, so the fitted parameters leave the
        # chi-square alone
        tables["fit_coef"][:] = case["fit_coef"]
        tables["fit_coef_list"] = tables["fit_coef"].tolist()
    if "spread" in case:
        spread_tables(tables, case["spread"])
    return tables


def spread_tables(tables, spread):
    """Engine B with windows at bin 0 and its own roads, so that its one seed
    hit has many items whose projected hits and chi-square are all alike
    but for layer 1. Projection table 0 puts the layer 1 prediction at the
    X hit's bin plus an offset, and the other two read the one hit in bin
    50 of layers 2 and 3. The chi-square is the sum of the squared z of the
    layer 1 and layer 2 hits, which are all 0, so every item ties."""
    eng = tables["eng"][1]
    fixed_window_engine(eng, spread["roads"])
    eng["proj"][0].update({"c_curv": 4096, "off_phi": spread["offset"], "win_phi": 0,
                           "win_z": 2047, "range": 0})
    for proj in eng["proj"][1:]:
        proj.update({"off_phi": 50, "win_phi": 0, "win_z": 2047, "range": 0})


def spread_layers(spread):
    """Hits of the spread event. An X hit in one of the slow bins has its
    layer 1 prediction on a bin of `dense` hits, which projection reads
    whole, and any other X hit on a bin of one hit."""
    x_hits = [tuple(h) for h in spread["x_hits"]]
    first = []
    for bin_ in sorted({phi for phi, _ in x_hits}):
        count = spread["dense"] if bin_ in spread["slow"] else 1
        first += [(bin_ + spread["offset"], 0)] * count
    return [first, [(50, 0)], [(50, 0)], x_hits, [tuple(h) for h in spread["y_hits"]],
            [tuple(spread["seed"])]]


def case_seed_duplicates(case, rng):
    """Candidates of one seed hit share the seed hit and the three projected
    hits, and an X or a Y hit where roads overlap. Several have the same
    chi-square, so that duplicate removal keeps the one earliest in item
    order within its seed hit: roads ascending, then X hits by bin and
    newest first, then Y hits. Each duplicate threshold gets one event with
    a single seed hit and one with several, which the dispatcher deals to
    different lanes and ways. With spread, each threshold also gets an
    event whose one engine B seed hit has many tied items, dealt over the
    ways, whose lower numbers read more hits in projection and so tend to
    leave it later."""
    tables = seed_duplicate_tables(case)
    x_hits = [tuple(h) for h in case["x_hits"]]
    y_hits = [tuple(h) for h in case["y_hits"]]
    projected = [(50, 0)]
    spacing = case.get("spacing", 4000)
    events = []
    for seeds in ([case["seeds"][0]], case["seeds"]):
        events.append([x_hits, y_hits, [tuple(s) for s in seeds], projected, projected,
                       projected])
    if "spread" in case:
        events.append(spread_layers(case["spread"]))
    ops = lst_gen.program_ops(tables, None)
    words = []
    tag = 1
    for n, dup_n in enumerate(case["dup_n"]):
        start = len(events) * n * spacing
        if n:
            ops.append({"op": "W", "addr": lst_regs.DUP_N, "data": dup_n, "cycle": start - 400})
            ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": start - 200})
        for layers in events:
            words += layer_event(tag, layers, start)
            tag += 1
            start += spacing
    return stimulus(tables, ops, words)


# ITEMS OF ONE SEED HIT OVER THE WAYS

def seed_window_tables(offset):
    """Engine A with windows based at the seed bin plus an offset, phi0
    equal to the seed hit's phi, and projection table 0 reading layer 4 at
    the seed bin. The other two tables read bin 400 of layers 5 and 6,
    which stay empty, so they read no store."""
    tables = flat_tables()
    eng = tables["eng"][0]
    eng["align"] = [{"ratio": 16384, "offset": offset, "reverse": 0},
                    {"ratio": 16384, "offset": offset, "reverse": 0}]
    eng["seed_coef"] = [[0, 0, 0], [4096, 0, 0], [0, 0, 0], [0, 0, 0]]
    eng["proj"][0].update({"c_phi0": 4096, "win_phi": 0, "win_z": 2047, "range": 0})
    for proj in eng["proj"][1:]:
        proj.update({"off_phi": 400})
    return tables


def case_way_cut(case, rng):
    """A cut while the items of one seed hit are spread over the ways. Engine
    A's one road pairs the X and Y hits of the seed bin. Light seed hits
    come first, each with one item that reads one hit of layer 4, and the
    last seed hit pairs `heavy` X and Y hits, so its items are dealt to
    every way, and each reads the `dense` hits of its layer 4 bin. The
    header two tags on arrives `cut_after` cycles after the first event is
    filled, long before those reads can be done."""
    tables = seed_window_tables(0)
    tables["eng"][0]["map"][0] = {"first_x": 0, "mask_x": 1, "first_y": 0, "mask_y": 1,
                                  "neg": 0, "pos": 1}
    light = [(b, 0) for b in case["light"]]
    heavy = case["heavy_bin"]
    heavy_x, heavy_y = case["heavy"]
    x_hits = light + [(heavy, int(z)) for z in rng.integers(-20, 21, heavy_x)]
    y_hits = light + [(heavy, int(z)) for z in rng.integers(-20, 21, heavy_y)]
    projected = light + [(heavy, int(z)) for z in rng.integers(-20, 21, case["dense"])]
    first = [x_hits, y_hits, light + [(heavy, 0)], projected, [], []]
    words = layer_event(1, first, 0)
    fill = end_of(words)
    small = [light[:1], light[:1], light[:1], light[:1], [], []]
    words += layer_event(2, small, fill + 20)
    words += layer_event(3, small, fill + case["cut_after"])
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


# TABLE VERSION OF THE CLIP

def shift_tables(case):
    """Engine A with one road that pairs the X and Y hits of the seed bin and
    projection table 0 predicting phi = 8 phi0 on layer 4, whose binning
    has 8 strips a bin. The new tables give layer 4 4 strips a bin over
    half the strips, with the range widened to cover the same phi window."""
    old = seed_window_tables(0)
    eng = old["eng"][0]
    eng["map"][0] = {"first_x": 0, "mask_x": 1, "first_y": 0, "mask_y": 1,
                     "neg": 0, "pos": 1}
    win = case["win_phi"]
    eng["proj"][0].update({"c_phi0": 8 * 4096, "win_phi": win, "win_z": 2047,
                           "range": -(-win // 8) + 1})
    old["ing"][3] = {"phi_low": 0, "phi_high": 4095, "shift": 3}
    new = copy.deepcopy(old)
    new["ing"][3] = {"phi_low": 0, "phi_high": 2047, "shift": 2}
    new["eng"][0]["proj"][0]["range"] = -(-win // 4) + 1
    return old, new


def case_commit_shift(case, rng):
    """A commit that changes layer 4's shift from 3 to 2, bound to the event
    behind a heavy one, whose header arrives while engine A still projects
    the heavy event. Each light seed hit of the first event has one item,
    and the heavy seed hit pairs `heavy` X and Y hits, so its items are
    dealt to every way and each reads the `dense` layer 4 hits inside its
    phi window, besides `outside` hits that only the range reaches. The
    second event has light seed hits only, projected under the new binning.

    The first event cannot start before it is filled, and a bank copy
    returns at most one hit a cycle, so the heavy items' reads of the busier
    layer 4 bank take at least their count over the layer's copies, counted
    from the fill. The second event's header comes `next_after` cycles after
    the fill, and facts_commit_shift fails the run unless that bound is more
    than twice as long, so most heavy items are projected after ingest has
    switched layer 4 to the new binning."""
    old, new = shift_tables(case)
    win = case["win_phi"]
    light = case["light"]
    heavy = case["heavy_bin"]
    heavy_x, heavy_y = case["heavy"]

    def z_values(count):
        return [int(z) for z in rng.integers(-20, 21, count)]

    def layer4(bins, dense):
        """One hit per light seed bin near its prediction, and for a heavy
        bin the dense hits inside the window and the outside hits just past
        it, on both sides."""
        hits = [(8 * b + int(rng.integers(-3, 4)), z) for b, z in zip(bins, z_values(len(bins)))]
        if dense:
            centre = 8 * heavy
            inside = rng.integers(centre - win, centre + win + 1, case["dense"])
            reach = 8 * old["eng"][0]["proj"][0]["range"]
            low = np.arange(centre - reach, centre - win)
            high = np.arange(centre + win + 1, centre + reach + 8)
            outside = rng.choice(np.concatenate((low, high)), case["outside"], replace=False)
            phis = [int(p) for p in np.concatenate((inside, outside))]
            hits += list(zip(phis, z_values(len(phis))))
        order = rng.permutation(len(hits))
        return [hits[i] for i in order]

    seeds = [(b, 0) for b in light]
    first = [seeds + [(heavy, z) for z in z_values(heavy_x)],
             seeds + [(heavy, z) for z in z_values(heavy_y)],
             seeds + [(heavy, 0)], layer4(light, True), [], []]
    start = case["first_at"]
    words = layer_event(1, first, start)
    fill = end_of(words)
    second = [seeds, seeds, seeds, layer4(light, False), [], []]
    words += layer_event(2, second, fill + case["next_after"])

    ops = lst_gen.program_ops(old, None)
    ops += table_diff_ops(old, new, case["write_at"])
    if ops[-1]["cycle"] + 4 > start:
        raise ValueError("the new tables are not written before the first event")
    commit = start + case["commit_after"]
    if not (start + lst_model.COMMIT_GUARD <= commit
            and commit + lst_model.COMMIT_GUARD + 2 <= fill + case["next_after"]):
        raise ValueError(f"the commit at cycle {commit} does not bind to the second event")
    ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": commit})
    return stimulus(old, ops, words)


# ITEM LIMIT

def case_item_limit(case, rng):
    """Seed hits at the item limit and past it. Engine A's windows start at
    the seed bin less 200, and entry e covers positions e to e+3 on both
    layers for both charges. A seed hit in bin 200 sees bins 0 to 127: in
    the first event bin 0 holds `boundary` X and Y hits, which only road 0
    covers, and in the second every fourth bin holds one X and one Y hit,
    so all 128 roads fire, but for the crowded bin, which seven roads cover
    and which holds `crowded` X and Y hits. Either way the seed hit names
    fewer than 128 hits. Light seed hits in bin 330 sit around it with four
    items each. The heavy seed hits project onto an empty bin and fail the
    minimum of 4 hits, so the candidate buffer never fills, and the light
    ones find a layer 4 hit."""
    tables = seed_window_tables(-200)
    eng = tables["eng"][0]
    for e in range(64):
        eng["map"][e] = {"first_x": e, "mask_x": 0xF, "first_y": e, "mask_y": 0xF,
                         "neg": 1, "pos": 1}
    eng["min_hits"] = 4
    tables["dup_n"] = 0
    light = (330, 0)
    seeds = [light, (200, 0), light]
    spacing = case.get("spacing", 10000)
    def bins_of(counts):
        bins = [bin_ for bin_, count in counts for _ in range(count)]
        return [(bin_, int(z)) for bin_, z in zip(bins, rng.integers(-20, 21, len(bins)))]

    crowded_bin = case["crowded_bin"]
    events = [[bins_of([(0, count)]) for count in case["boundary"]]]
    events.append([bins_of([(4 * i, count if 4 * i == crowded_bin else 1) for i in range(32)])
                   for count in case["crowded"]])
    words = []
    for n, (x_hits, y_hits) in enumerate(events):
        layers = [[(140, 0)] + x_hits, [(140, 0)] + y_hits, seeds, [light], [], []]
        words += layer_event(1 + n, layers, n * spacing)
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


# COMMIT AGAINST A FIRST HEADER

def case_commit_exact(case, rng):
    """Commits with their access phase one or two cycles before, in, or one
    cycle after the cycle of an event's first header. A commit in the
    header's own cycle, or after it, binds to the next event. Where the
    other layers' headers follow the first by two cycles, a commit between
    them also binds to the next event, with a new binning table that would
    drop the layer 2 hit of the event it misses. Each commit also flips the
    curvature coefficient, so the version shows in the tracks as well as in
    the headers."""
    tables = straight_tables()
    spacing = case.get("spacing", 800)
    stagger = case.get("stagger", 2)
    commits = {int(n): c for n, c in case["commits"].items()}
    basic = [[(27, 0), (4, 0)], [(3, 0)], [(30, 0), (8, 0)], [], [], []]
    words = []
    heads = []
    for n in range(case["events"]):
        start = n * spacing
        heads.append(start)
        late = stagger if commits.get(n, {}).get("stagger") else 0
        for layer, hits in enumerate(basic):
            words += link_words(1 + n, layer, hits, start + (late if layer else 0))
    ops = lst_gen.program_ops(tables, None)
    current = tables
    for n, commit in sorted(commits.items()):
        new = copy.deepcopy(current)
        curv = new["eng"][0]["seed_coef"][0]
        curv[0] = -2048 if curv[0] == -4096 else -4096
        new["ing"][1]["phi_high"] = commit.get("phi_high_2", 511)
        ops += table_diff_ops(current, new, heads[n] - 300)
        ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1,
                    "cycle": heads[n] + commit["offset"]})
        current = new
    ops.append({"op": "R", "addr": lst_regs.STATUS, "cycle": case["events"] * spacing + 2000})
    return stimulus(tables, ops, words, commit_exact=True)


# COMMIT BETWEEN THE HEADERS OF A REORDERED LINK

# Every layer leads with a hit at phi 500, which one table version keeps
# as hit 0 and the next drops at its window edge
MARKED = [[(500, 0), (27, 0), (4, 0)], [(500, 0), (3, 0)], [(500, 0), (30, 0), (8, 0)],
          [(500, 0)], [(500, 0)], [(500, 0)]]


def flip_curvature(tables):
    new = copy.deepcopy(tables)
    curv = new["eng"][0]["seed_coef"][0]
    curv[0] = -2048 if curv[0] == -4096 else -4096
    return new


def flip_windows(tables):
    new = copy.deepcopy(tables)
    for ing in new["ing"]:
        ing["phi_high"] = 499 if ing["phi_high"] == 511 else 511
    return new


def case_commit_reorder(case, rng):
    """A link loses event k+1 and sends the header of k+2 early, so that
    k+2 opens first and k+1 opens behind it on the other links (tags 40 to
    43 when k is 40). A commit written between the early header and the
    other links' headers of k+1, or in the cycle of those headers, binds to
    k+3, and k+1 and k+2 keep the old version. One written before the early
    header binds to k+2, and k+1 follows it. With resync the link rejoins
    k+1 by resynchronizing behind its last tag, so k+1 is processed under
    the version of k+2 instead of being cut. Each commit flips the
    curvature coefficient and moves every layer's window edge across the
    hit at phi 500, so the version shows in the curvature, the hit ids and
    the seed index of the tracks as well as in the header.

    With late, the link's header of k+2 comes after the other links have
    opened k+1, and a commit written between the two binds to k+2. The
    link's resynchronized header of k+1 then joins an event of an older
    version than its last, so it is rejected and k+1 is cut by k+3. STATUS
    is read while that commit is pending and again while it protects the
    shadow."""
    tables = straight_tables()
    spacing = case.get("spacing", 1000)
    early = case.get("early", 80)
    everyone = range(LAYERS)
    words = []

    def send(tag, layers, start):
        for layer in layers:
            words.extend(link_words(tag, layer, MARKED[layer], start))

    send(1, everyone, 0)
    ops = lst_gen.program_ops(tables, None)
    current = tables
    tag = 1
    for n, scenario in enumerate(case["scenarios"]):
        link = scenario["layer"] - 1
        others = [layer for layer in everyone if layer != link]
        first = (3 * n + 1) * spacing
        late = scenario.get("late", False)
        ahead = first + early if late else first - early
        send(tag + 1, others, first)
        send(tag + 2, [link], ahead)
        if scenario.get("resync"):
            # the link's old tag is rejected and the next one resynchronizes
            back = ahead + 20 if late else first + 20
            words.append((back, link, header_word(tag), None))
            send(tag + 1, [link], back + 1)
        send(tag + 2, others, first + spacing)
        send(tag + 3, everyone, first + 2 * spacing)

        commit = {"before": ahead - early // 2, "between": ahead + early // 2,
                  "header": first, "after": first + early // 2}[scenario["commit"]]
        new = flip_windows(flip_curvature(current))
        ops += table_diff_ops(current, new, commit - 200)
        ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": commit})
        if late:
            ops += [{"op": "R", "addr": lst_regs.STATUS, "cycle": commit + 8},
                    {"op": "R", "addr": lst_regs.STATUS, "cycle": first + spacing // 2}]
        current = new
        tag += 3
    ops.append({"op": "R", "addr": lst_regs.STATUS,
                "cycle": (3 * len(case["scenarios"]) + 1) * spacing + 2000})
    return stimulus(tables, ops, words, commit_exact=True)


def case_commit_idle(case, rng):
    """Commits written while an event is in flight, with no header before
    that event leaves. Each applies in the first cycle in which nothing is
    in flight, so a STATUS read, a table write and a second commit made
    before the next header are accepted, and the next event runs two
    versions on. The first commit of a pair flips the curvature, the second
    the window edges. With stray, a header that the tag check rejects
    arrives in the cycle of the second commit, which keeps it pending for
    that cycle. With malformed, every event but the last has a hit of
    another tag on layer 2, and the first commit can be placed past the
    model's bound on the end of such an event, where it applies at once."""
    tables = straight_tables()
    spacing = case.get("spacing", 2000)
    gap = case.get("gap", 8)
    words = []
    ops = lst_gen.program_ops(tables, None)
    current = tables
    events = case.get("events", 4)
    for n in range(events):
        start = n * spacing
        event = layer_event(1 + n, MARKED, start, gap)
        if n == events - 1:
            words += event
            break
        if case.get("malformed"):
            at = [k for k, w in enumerate(event)
                  if w[1] == 1 and w[2] >> 62 == lst_core.WORD_HIT][0]
            event[at] = (event[at][0], 1, hit_word(n + 50, 3, 0), None)
        words += event
        new = flip_curvature(current)
        ops += table_diff_ops(current, new, start - 200 if n else start + 4)
        ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1,
                    "cycle": start + case.get("offset", 2 * gap)})
        later = start + spacing // 2
        ops.append({"op": "R", "addr": lst_regs.STATUS, "cycle": later})
        current, new = new, flip_windows(new)
        ops += table_diff_ops(current, new, later + 8)
        commit = later + 200
        ops.append({"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": commit})
        if case.get("stray"):
            words.append((commit, 3, header_word(n + 100), None))
        ops.append({"op": "R", "addr": lst_regs.STATUS, "cycle": commit + 100})
        current = new
    return stimulus(tables, ops, words, commit_exact=True)


# HEADERS OF ONE CYCLE ON ONE BUFFER

def case_header_race(case, rng):
    """Headers of different tags for the same buffer on several layers in
    one cycle, which the block takes in layer order. Each step lists the
    layers and tags of one cycle, and the layers that send a tag 50 cycles
    later. A step with a pause starts that many cycles later than the
    spacing alone gives, with every link silent in between."""
    tables = straight_tables()
    basic = [[(27, 0), (4, 0)], [(3, 0)], [(30, 0), (8, 0)], [], [], []]
    words = []

    def send(layer, tag, start, full=True):
        words.extend(link_words(tag, layer, basic[layer] if full else [], start))

    t = 0
    for tag in case.get("lead", (1, 2)):
        for layer in range(LAYERS):
            send(layer, tag, t)
        t += case.get("spacing", 400)
    for step in case["steps"]:
        t += step.get("pause", 0)
        listed = {int(layer) - 1: tag for layer, tag in step["headers"].items()}
        for layer, tag in listed.items():
            send(layer, tag, t)
        for layer, tag in step.get("later", {}).items():
            send(int(layer) - 1, tag, t + 50)
        t += case.get("spacing", 400)
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


# WORDS BY LINK AND CYCLE

LISTED_WORDS = {"header": header_word, "trailer": trailer_word, "invalid": invalid_word}


def listed_words(spec):
    """Words of one list entry: [type, tag] for a header, trailer or invalid
    word, [hit, tag, phi, z] for a hit, [hits, tag, count, phi] for count
    hits in one strip, and null for an idle cycle."""
    if spec is None:
        return [None]
    kind, tag = spec[0], spec[1]
    if kind == "hit":
        return [hit_word(tag, spec[2], spec[3])]
    if kind == "hits":
        return [hit_word(tag, spec[3], 0)] * spec[2]
    return [LISTED_WORDS[kind](tag)]


def case_words_by_cycle(case, rng):
    """Words placed by link and cycle. Each entry of `links` sends one word a
    cycle from cycle `at` on each of its layers: an event of the straight
    example (its header, the layer's hits and, unless `trailer` is false,
    its trailer) or the listed words."""
    tables = straight_tables()
    basic = [[(27, 0), (4, 0)], [(3, 0)], [(30, 0), (8, 0)], [], [], []]
    words = []
    taken = set()
    for entry in case["links"]:
        for layer in (link - 1 for link in entry["layers"]):
            if "event" in entry:
                tag = entry["event"]
                row = [header_word(tag)] + [hit_word(tag, p, z) for p, z in basic[layer]]
                if entry.get("trailer", True):
                    row.append(trailer_word(tag))
            else:
                row = [w for spec in entry["words"] for w in listed_words(spec)]
            for n, word in enumerate(row):
                if word is None:
                    continue
                cycle = entry["at"] + n
                if (cycle, layer) in taken:
                    raise ValueError(f"case {case['name']}: two words on layer {layer + 1} "
                                     f"in cycle {cycle}")
                taken.add((cycle, layer))
                words.append((cycle, layer, word, None))
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


# COUNTER UPDATES AGAINST READS AND CLEARS

def case_counter_clear(case, rng):
    """Framing drops from hit words outside any event, read and cleared in
    the cycles around their updates. The total counts a drop three cycles
    after it, a read returns the value of the cycle before its access phase,
    and a clear wins over an update in its own cycle. One event before the first
    clear gives every counter a value to clear."""
    tables = straight_tables()
    words = layer_event(1, [[(27, 0), (4, 0)], [(3, 0)], [(30, 0), (8, 0)], [], [], []], 0)
    for cycle in case["drops"]:
        words.append((cycle, 0, hit_word(1, 5, 0), None))
    ops = lst_gen.program_ops(tables, None)
    for cycle in case["reads"]:
        ops.append({"op": "R", "addr": lst_regs.COUNTER_ADDR["TOT_FRAME_DROPS"], "cycle": cycle})
    for cycle in case["clears"]:
        ops.append({"op": "W", "addr": lst_regs.CTRL, "data": 1, "cycle": cycle})
    return stimulus(tables, ops, words)


# MALFORMED INPUT ACROSS THE TAG WRAP

def case_malformed(case, rng):
    """Every malformation of the framing rules on its own event, with tags
    that wrap from 255 to 0 on the way: a header repeated inside its open
    event, stray words after a trailer, a trailer and a hit of another tag,
    an invalid word, a lost trailer, an event that every link jumps to and
    that is rejected, a resynchronization onto tag 0, a tag skip, events
    empty on one layer and on every layer, and a layer that repeats its
    event after the trailer."""
    tables = straight_tables()
    basic = [[(27, 0), (4, 0)], [(3, 0)], [(30, 0), (8, 0)], [(40, 1)], [(41, 2)], [(42, 3)]]
    spacing = case.get("spacing", 400)
    words = []

    def rows_of(tag, layers=basic):
        return [[header_word(tag)] + [hit_word(tag, p, z) for p, z in hits]
                + [trailer_word(tag)] for hits in layers]

    def send(start, rows):
        for layer, row in enumerate(rows):
            for n, word in enumerate(row):
                words.append((start + n, layer, word, None))

    t = 0
    first = case.get("first_tag", 244)
    tag = first

    def step(rows):
        nonlocal t
        send(t, rows)
        t += spacing

    step(rows_of(tag))

    # the header again after a hit on layer 2, then more hits and the trailer
    tag += 1
    rows = rows_of(tag)
    rows[1][2:2] = [header_word(tag), hit_word(tag, 9, 0)]
    step(rows)

    # a hit, a trailer and an invalid word after the trailers of layers 1, 3
    # and 4, and a hit outside the window of layer 5 inside its event
    tag += 1
    rows = rows_of(tag)
    rows[0] += [hit_word(tag, 5, 0)]
    rows[2] += [trailer_word(tag)]
    rows[3] += [invalid_word(tag)]
    rows[4].insert(1, hit_word(tag, 700, 0))
    step(rows)

    # a trailer of the next tag on layer 5
    tag += 1
    rows = rows_of(tag)
    rows[4][-1] = trailer_word(tag + 1)
    step(rows)

    # the trailer of layer 6 is lost, so the next header closes the event
    tag += 1
    rows = rows_of(tag)
    rows[5].pop()
    step(rows)

    # a hit of another tag on layer 1 and an invalid word on layer 3
    tag += 1
    rows = rows_of(tag)
    rows[0][1] = hit_word(tag ^ 0x10, 27, 0)
    rows[2].insert(2, invalid_word(tag))
    step(rows)

    tag += 1
    step(rows_of(tag))

    # every link jumps five tags ahead onto 255, which fails the tag check,
    # and tag 0 right after it resynchronizes across the wrap
    jump = (tag + 5) & 0xFF
    step(rows_of(jump))
    tag = (jump + 1) & 0xFF
    step(rows_of(tag))
    tag = (tag + 1) & 0xFF
    step(rows_of(tag))

    # a skipped tag, an event empty on every layer, then one empty on layer 4
    # whose layer 2 sends it again after the trailer
    tag = (tag + 2) & 0xFF
    step(rows_of(tag))
    tag = (tag + 1) & 0xFF
    step(rows_of(tag, [[] for _ in range(LAYERS)]))
    tag = (tag + 1) & 0xFF
    layers = copy.deepcopy(basic)
    layers[3] = []
    rows = rows_of(tag, layers)
    rows[1] += rows_of(tag)[1]
    step(rows)
    tag = (tag + 1) & 0xFF
    step(rows_of(tag))
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


# COMPLETION BOUND

BOUND_X_BIN, BOUND_Y_BIN = 10, 20      # engine A's one pair of road bins
BOUND_PREDICTED = 300                   # engine A's predicted bin on layers 4 to 6
BOUND_REACH = 7
BOUND_B_OFFSET = 400                    # engine B's window base, for its bins 450 and 460


def bound_tables(case):
    """Flat tables. Engine A has `roads` map entries that all pair X bin 10
    with Y bin 20, and it predicts bin 300 with z = 0 on layers 4 to 6, where
    it needs a hit inside the windows (4 hits). Engine B pairs X bin 450 with
    Y bin 460 and projects where no layer has a hit, so each of its seed hits
    gives a candidate of three hits."""
    tables = flat_tables()
    eng = tables["eng"][0]
    eng["align"] = [{"ratio": 0, "offset": 0, "reverse": 0},
                    {"ratio": 0, "offset": 0, "reverse": 0}]
    for entry in range(case.get("roads", 5)):
        eng["map"][entry] = {"first_x": BOUND_X_BIN, "mask_x": 1, "first_y": BOUND_Y_BIN,
                             "mask_y": 1, "neg": 0, "pos": 1}
    eng["min_hits"] = 4
    for proj in eng["proj"]:
        proj.update({"off_phi": BOUND_PREDICTED, "off_z": 0, "win_phi": BOUND_REACH,
                     "win_z": 0, "range": BOUND_REACH})
    other = tables["eng"][1]
    other["align"] = [{"ratio": 0, "offset": BOUND_B_OFFSET, "reverse": 0},
                      {"ratio": 0, "offset": BOUND_B_OFFSET, "reverse": 0}]
    other["map"][0] = {"first_x": 50, "mask_x": 1, "first_y": 60, "mask_y": 1,
                       "neg": 0, "pos": 1}
    for proj in other["proj"]:
        proj.update({"off_phi": 500})
    return tables


def bound_layers(kind, case, n):
    """Hits of a light or heavy event. A light event has one engine A seed
    hit, whose roads all give the same candidate, and one engine B seed hit.
    A heavy event has `heavy_seeds` engine A seed hits, each of whose items
    reads the `spread` hits around bin 300 on layers 4 and 5, none of them
    inside the z window, and `b_seeds` light seed hits on engine B."""
    b_pair = ([(BOUND_B_OFFSET + 50, n)], [(BOUND_B_OFFSET + 60, n)])
    if kind == "light":
        track = (BOUND_PREDICTED, 0)
        return [[(BOUND_X_BIN, n)], [(BOUND_Y_BIN, n)], [(100, n)],
                [track] + b_pair[0], [track] + b_pair[1], [track]]
    spread = [(BOUND_PREDICTED - BOUND_REACH + k % (2 * BOUND_REACH + 1), 1 + k)
              for k in range(case.get("spread", 120))]
    seeds = [(100 + 2 * k, k) for k in range(case.get("heavy_seeds", 16))]
    b_seeds = [(200 + 2 * k, k) for k in range(case.get("b_seeds", 8))]
    return [[(BOUND_X_BIN, n)], [(BOUND_Y_BIN, n)], seeds,
            spread + b_pair[0], spread + b_pair[1], b_seeds]


def case_bound(case, rng):
    """Light and heavy events on a schedule for the completion bound. Each
    entry sends one event on the links it lists (all by default) with its
    headers in cycle `at`, one hit a cycle after them and then the trailer,
    so a tag can reach different links at different times."""
    tables = bound_tables(case)
    words = []
    for n, entry in enumerate(case["schedule"]):
        layers = bound_layers(entry["kind"], case, n)
        for link in entry.get("links", range(1, LAYERS + 1)):
            words += link_words(entry["tag"], link - 1, layers[link - 1], entry["at"])
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


# EVENTS BY LINK FOR THE BUFFER RULES

SEQUENCE_PAD = 150      # first bin of the padding hits, read by no road or window


def sequence_entries(case):
    """The schedule with every repeated entry spread out: an entry with
    `count` stands for that many events of consecutive tags (mod 256), or
    tags `step` apart, one every `every` cycles."""
    entries = []
    for entry in case["schedule"]:
        for k in range(entry.get("count", 1)):
            entries.append(dict(entry, tag=(entry["tag"] + k * entry.get("step", 1)) % 256,
                                at=entry["at"] + k * entry.get("every", 0)))
    return entries


def sequence_layers(entry, case, n):
    """Hits of a light or heavy event, with `pad` hits ahead of them on the
    links named there, in bins that no road or window reads, and `extra`
    hits after them that repeat the bin of the link's last hit with another
    z."""
    layers = [list(hits) for hits in bound_layers(entry.get("kind", "light"), case, n)]
    for link, count in entry.get("pad", {}).items():
        layers[int(link) - 1][:0] = [(SEQUENCE_PAD + m, 0) for m in range(count)]
    for link, count in entry.get("extra", {}).items():
        phi, z = layers[int(link) - 1][-1]
        layers[int(link) - 1] += [(phi, z + 1 + m) for m in range(count)]
    return layers


def case_sequence(case, rng):
    """Events of the completion-bound tables on a schedule, each sent on the
    links it lists (all by default) with its headers in cycle `at`, one hit
    a cycle after them and then the trailer. A link that lags, returns
    after an outage or sends a stray tag is written as entries of its own.
    An entry with `header` sends a header of that tag ahead of the words of
    its own tag (a corrupted header), or none if it is null (a lost one)."""
    tables = bound_tables(case)
    words = []
    for n, entry in enumerate(sequence_entries(case)):
        layers = sequence_layers(entry, case, n)
        for link in entry.get("links", range(1, LAYERS + 1)):
            own = link_words(entry["tag"], link - 1, layers[link - 1], entry["at"])
            if "header" in entry:
                cycle, layer, _, label = own[0]
                head = [] if entry["header"] is None else [
                    (cycle, layer, header_word(entry["header"]), label)]
                own = head + own[1:]
            words += own
    return stimulus(tables, lst_gen.program_ops(tables, None), words)


KINDS = {
    "straight_example": case_straight_example,
    "curved": case_curved,
    "all_roads": case_all_roads,
    "edge_roads": case_edge_roads,
    "dense_bin": case_dense_bin,
    "layer_129": case_layer_129,
    "registers": case_registers,
    "framing": case_framing,
    "cut": case_cut,
    "map_swap": case_map_swap,
    "dedup_switch": case_dedup_switch,
    "commit_lost_event": case_commit_lost_event,
    "full_empty_light": case_full_empty_light,
    "held_start": case_held_start,
    "egress_full": case_egress_full,
    "dense_cross": case_dense_cross,
    "table_tail": case_table_tail,
    "lane_stall": case_lane_stall,
    "lane_tail_switch": case_lane_tail_switch,
    "dense_lanes": case_dense_lanes,
    "commit_exact": case_commit_exact,
    "commit_reorder": case_commit_reorder,
    "commit_idle": case_commit_idle,
    "header_race": case_header_race,
    "words_by_cycle": case_words_by_cycle,
    "counter_clear": case_counter_clear,
    "seed_duplicates": case_seed_duplicates,
    "way_cut": case_way_cut,
    "item_limit": case_item_limit,
    "malformed": case_malformed,
    "commit_shift": case_commit_shift,
    "bound": case_bound,
    "sequence": case_sequence,
}


# WHAT A CASE SHOWS
# Each directed case of the item number states what it is built to show,
# as (holds, text) pairs from the model and, in a run, from the observed
# trailers (a dict of decoded trailers by tag).

def facts_seed_duplicates(case, model, build, trailers):
    """Every spread event has one engine B seed hit whose items tie on
    chi-square, are more than the ways, and read more hits in projection
    at their lower numbers, so ranking them in read order instead of item
    order changes the output."""
    if "spread" not in case:
        return []
    facts = []
    changes = []
    for result in model["results"]:
        items = result.candidates[1]
        if not items:
            continue
        reads = [sum(lst_core.projection_reads(result.event, result.tables, c)) for c in items]
        tag = result.event.tag
        facts.append((len({c["seed"] for c in items}) == 1
                      and len({c["chi2"] for c in items}) == 1
                      and len(items) >= 2 * build["ways"],
                      f"event {tag}: engine B seed hit 0 has {len(items)} items of chi-square "
                      f"{items[0]['chi2']} for {ways_text(build)}"))
        slow = [c["item"] for c, r in zip(items, reads) if r == max(reads)]
        fast = [c["item"] for c, r in zip(items, reads) if r < max(reads)]
        facts.append((bool(fast) and min(slow) < min(fast) < max(slow),
                      f"event {tag}: items {format_items(slow)} read {max(reads)} hits in "
                      f"projection, items {format_items(fast)} read {min(reads)}"))

        # the same items with the ones that read fewer hits numbered first
        order = sorted(range(len(items)), key=lambda n: (reads[n], items[n]["item"]))
        renumbered = [dict(items[n], item=k) for k, n in enumerate(order)]
        other = lst_core.select_tracks((result.candidates[0], renumbered), result.prefixes,
                                       result.tables["dup_n"], build)

        def keys(tracks):
            return [(t["engine"], t["seed"], t["road"], tuple(t["ids"])) for t in tracks]

        # Without duplicate removal only the output order can change
        removes = build["dedup"] and result.tables["dup_n"] not in (0, 7)
        if removes:
            differs = set(keys(other)) != set(keys(result.tracks))
            what = "set of kept tracks"
        else:
            differs = keys(other) != keys(result.tracks)
            what = "output order"
        changes.append(differs)
        facts.append((True, f"event {tag}, duplicate threshold {result.tables['dup_n']}: "
                            f"ranking the items in read order "
                            f"{'changes' if differs else 'does not change'} the {what} "
                            f"({len(result.tracks)} tracks)"))
    facts.append((any(changes), "read order changes the output of at least one spread event"))
    return facts


def ways_text(build):
    return f"{build['ways']} way" + ("s" if build["ways"] > 1 else "")


def trailer_text(trailer):
    if trailer is None:
        return "missing"
    return (f"prefixes {trailer['prefixes'][0]} and {trailer['prefixes'][1]}, cut "
            f"{trailer['cut']}, item truncation {trailer['item_trunc']}")


def format_items(numbers):
    """Item numbers as ranges: 0-5, 12-17."""
    runs = []
    for n in sorted(numbers):
        if runs and n == runs[-1][1] + 1:
            runs[-1][1] = n
        else:
            runs.append([n, n])
    return ", ".join(f"{a}-{b}" if b > a else f"{a}" for a, b in runs)


def facts_way_cut(case, model, build, trailers):
    """The heavy seed hit's items outnumber the ways, and their layer 4 reads
    alone outlast the time from the fill to the cutting header, so the cut
    falls while they are in projection. In a run the trailer must show the
    prefix ending at the heavy seed hit, every light one complete."""
    result = model["results"][0]
    heavy = len(case["light"])
    items = [c for c in result.candidates[0] if c["seed"] == heavy]
    copies = build["copies"][lst_core.ENGINE_LAYERS[0]["proj"][0]]
    reads = sum(lst_core.projection_reads(result.event, result.tables, c)[0] for c in items)
    bound = reads // copies
    window = result.event.cut_cycle - result.event.fill_cycle
    facts = [
        (len(items) >= 4 * build["ways"],
         f"event 1: seed hit {heavy} has {len(items)} items for {ways_text(build)}"),
        (result.cut_uncertain and bound > 2 * window,
         f"event 1: its layer 4 reads take at least {bound} cycles ({reads} hits on "
         f"{copies} copies), and the cutting header arrives {window} cycles after the fill"),
    ]
    if trailers is not None:
        trailer = trailers.get(result.event.tag)
        facts.append((trailer is not None and trailer["cut"] == 1
                      and trailer["prefixes"][0] == heavy,
                      f"event 1: trailer {trailer_text(trailer)}, expected a cut with "
                      f"engine A prefix {heavy}"))
    return facts


def facts_item_limit(case, model, build, trailers):
    """The first event's heavy seed hit passes exactly the limit and the
    second's passes more, which ends engine A's prefix there."""
    facts = []
    for n, result in enumerate(model["results"]):
        stats = result.engine_stats[0]
        seed = int(np.argmax(stats["items"]))
        count = stats["items"][seed]
        over = count > lst_core.ITEM_LIMIT
        expected = (count == lst_core.ITEM_LIMIT, count > lst_core.ITEM_LIMIT)[n]
        facts.append((expected and result.item_trunc == over
                      and result.prefixes[0] == (seed if over else stats["seeds"]),
                      f"event {result.event.tag}: engine A seed hit {seed} passes {count} items "
                      f"against the limit of {lst_core.ITEM_LIMIT}, prefix "
                      f"{result.prefixes[0]} of {stats['seeds']}, item truncation "
                      f"{int(result.item_trunc)}"))
        if trailers is not None:
            trailer = trailers.get(result.event.tag)
            facts.append((trailer is not None and trailer["item_trunc"] == int(over)
                          and trailer["prefixes"][0] == result.prefixes[0],
                          f"event {result.event.tag}: trailer {trailer_text(trailer)}"))
    return facts


def facts_commit_shift(case, model, build, trailers):
    """The first event is projected under layer 4's old binning while the
    second event's header switches ingest to the new one. Every bank copy
    returns at most one hit a cycle, so the heavy items' reads of the
    busier bank take at least their count over the copies, counted from
    the fill, before which the event cannot start. A clip with the new
    binning would miss every heavy item's layer 4 hit."""
    first, second = model["results"][:2]
    layer = lst_core.ENGINE_LAYERS[0]["proj"][0]
    copies = build["copies"][layer]
    coef = first.tables["eng"][0]["proj"][0]
    held, live = first.tables["ing"][layer], second.tables["ing"][layer]
    heavy = len(case["light"])
    items = [c for c in first.candidates[0] if c["seed"] == heavy]
    bins = [hit[2] for hit in first.event.hits[layer]]
    bank_reads = [0, 0]
    missed = 0
    for c in items:
        phi_pred, _ = lst_core.predict(coef, c["par"])
        pb, low, high = lst_core.projection_span(coef, held, phi_pred)
        for bin_ in bins:
            if low <= bin_ <= high:
                bank_reads[bin_ & 1] += 1

        # the range around the held pb, clipped with the live binning
        _, live_low, live_high = lst_core.projection_span(coef, live, phi_pred)
        low, high = max(pb - coef["range"], live_low), min(pb + coef["range"], live_high)
        kept = c["ids"][layer]
        missed += kept is not None and not low <= bins[kept] <= high
    bound = max(bank_reads) // copies
    gap = second.event.first_header - first.event.fill_cycle
    facts = [
        ((held["shift"], live["shift"]) == (3, 2) and second.version == first.version + 1,
         f"event {first.event.tag}: layer 4 shift {held['shift']} under version "
         f"{first.version}, event {second.event.tag}: shift {live['shift']} under version "
         f"{second.version}"),
        (len(items) >= 4 * build["ways"],
         f"event {first.event.tag}: seed hit {heavy} has {len(items)} items for "
         f"{ways_text(build)}"),
        (bound > 2 * gap,
         f"event {first.event.tag}: its heavy items read {bank_reads[0]} and {bank_reads[1]} "
         f"hits of layer 4 in the even and odd banks, at least {bound} cycles on {copies} "
         f"copies, and the header of event {second.event.tag} arrives {gap} cycles after "
         f"the fill"),
        (bool(items) and missed == len(items),
         f"event {first.event.tag}: a clip with the binning of version {second.version} "
         f"loses the layer 4 hit of {missed} of the {len(items)} heavy items"),
    ]
    return facts


def facts_bound(case, model, build, trailers):
    """Every heavy event is cut while it runs, by a header that arrives long
    before its layer 4 reads could be done, and in a run its trailer shows
    the cut with engine A's prefix short. Every header listed as refused
    passes the tag check and finds its buffer held by an older tag, so only
    the queue rules refuse it, and its tag is accepted later on another
    link."""
    facts = []
    results = {r.event.tag: r for r in model["results"]}
    events = model["events"]
    accepts = model["ingest"]["accepts"]
    layer = lst_core.ENGINE_LAYERS[0]["proj"][0]
    copies = build["copies"][layer]
    for entry in case["schedule"]:
        tag = entry["tag"]
        if entry["kind"] == "heavy":
            result = results[tag]
            event = result.event
            seeds = case.get("heavy_seeds", 16)
            cutter = next((e for e in events if e.first_header == event.cut_cycle
                           and e.tag % 2 == tag % 2 and e is not event), None)
            items = result.engine_stats[0]["triplets"]
            reads = items * case.get("spread", 120)
            least = reads // (2 * copies)
            window = (event.cut_cycle or 0) - event.fill_cycle
            facts.append((result.processed and result.cut_uncertain and cutter is not None
                          and least > 2 * window,
                          f"event {tag}: cut by the header of "
                          f"{cutter.tag if cutter else None} in cycle {event.cut_cycle}, "
                          f"{window} cycles after its fill, while its {items} engine A items "
                          f"read {reads} hits of layer {layer + 1}, at least {least} cycles on "
                          f"{copies} cop{'y' if copies == 1 else 'ies'}"))
            if trailers is not None:
                trailer = trailers.get(tag)
                facts.append((trailer is not None and trailer["cut"] == 1
                              and trailer["prefixes"][0] < seeds,
                              f"event {tag}: trailer {trailer_text(trailer)}, expected a cut "
                              f"with engine A prefix below {seeds}"))
        if entry.get("refused"):
            at = entry["at"]
            for link in entry.get("links", range(1, LAYERS + 1)):
                last = [owner.tag for cycle, other, owner in accepts
                        if other == link - 1 and cycle < at]
                owner = [e for e in events if e.tag % 2 == tag % 2 and e.first_header < at]
                refused = not any(cycle == at and other == link - 1
                                  for cycle, other, _ in accepts)
                passes = bool(last) and 1 <= (tag - last[-1]) % 256 <= 4
                older = not owner or lst_core.newer(tag, owner[-1].tag)
                later = [e.first_header for e in events if e.tag == tag and e.first_header > at]
                facts.append((refused and passes and older and bool(later),
                              f"header of {tag} on layer {link} in cycle {at}: "
                              f"{'refused' if refused else 'accepted'}, the layer's last tag "
                              f"{last[-1] if last else None}, its buffer's owner "
                              f"{owner[-1].tag if owner else None}, accepted on another link "
                              f"in cycle {later[0] if later else None}"))
    return facts


def outcome_list(case):
    """The expected output as (tag, flags) in order, from entries such as
    "37", "40 cut" or "14-30 cut" (a range of tags, mod 256)."""
    events = []
    for text in case["out"]:
        tags, *flags = text.split()
        first, _, last = tags.partition("-")
        first = int(first)
        last = int(last) if last else first
        for k in range((last - first) % 256 + 1):
            events.append(((first + k) % 256, frozenset(flags)))
    return events


def outcome_text(events):
    return ", ".join(" ".join([str(tag)] + sorted(flags)) for tag, flags in events)


def result_flags(result):
    flags = {"cut"} if result.cut else set()
    if result.event.malformed:
        flags.add("malformed")
    if any(result.event.truncated):
        flags.add("truncated")
    return frozenset(flags)


def trailer_flags(trailer):
    return frozenset(name for name in ("cut", "malformed", "truncated") if trailer[name])


def facts_sequence(case, model, build, trailers):
    """The model puts out exactly the events of `out`, in that order and
    with those flags, and in a run the last trailer of every tag agrees.
    Each header listed in `refused` or `taken` (on its tag's first entry
    for the link, or in cycle `at`) is judged so, and the owner of its
    buffer at the time is shown."""
    expected = outcome_list(case)
    results = [r for r in model["results"] if not r.stalled]
    modelled = [(r.event.tag, result_flags(r)) for r in results]
    facts = [(modelled == expected,
              f"the model puts out {len(modelled)} events: {outcome_text(modelled)}"
              + ("" if modelled == expected else f"; expected {outcome_text(expected)}"))]
    if trailers is not None:
        last = dict(expected)
        wrong = [tag for tag, flags in last.items()
                 if tag not in trailers or trailer_flags(trailers[tag]) != flags]
        extra = sorted(set(trailers) - set(last))
        facts.append((not wrong and not extra,
                      f"observed trailers of {len(trailers)} tags, wrong or missing "
                      f"{tag_list(wrong)}, not expected {tag_list(extra)}"))

    entries = sequence_entries(case)
    facts += padded_facts(entries, results, build)

    accepts = model["ingest"]["accepts"]
    for verdict in ("refused", "taken"):
        for header in case.get(verdict, []):
            tag, link = header["tag"], header["link"]
            at = header.get("at", next(e["at"] for e in entries if e["tag"] == tag
                                       and link in e.get("links", range(1, LAYERS + 1))))
            taken = any(cycle == at and layer == link - 1 for cycle, layer, _ in accepts)
            owners = [e for e in model["events"] if e.tag % 2 == tag % 2 and e.first_header < at]
            owner = owners[-1] if owners else None
            if owner is None:
                state = "its buffer free"
            else:
                ahead = (tag - owner.tag) % 256
                place = ("the tag of" if ahead == 0 else f"{ahead} ahead of" if ahead < 128
                         else f"{256 - ahead} behind")
                filled = ("not filled" if owner.fill_cycle is None
                          else f"filled in cycle {owner.fill_cycle}")
                state = f"{place} its buffer's owner {owner.tag}, {filled}"
            facts.append((taken == (verdict == "taken"),
                          f"header of {tag} on layer {link} in cycle {at}: "
                          f"{'taken' if taken else 'refused'}, {state}"))
    return facts


def padded_facts(entries, results, build):
    """A padded link stores 128 hits, the last of them the event's own hit,
    and the event's tracks change without that hit, so a hit stored too late
    for the engines shows in the output."""
    facts = []

    def keys(tracks):
        return [(t["engine"], t["seed"], t["road"], tuple(t["ids"])) for t in tracks]

    for entry in entries:
        result = next((r for r in results if r.event.tag == entry["tag"]), None)
        for link, count in entry.get("pad", {}).items():
            if result is None:
                facts.append((False, f"event {entry['tag']} is not in the output"))
                continue
            layer = int(link) - 1
            hits = result.event.hits[layer]
            event = copy.copy(result.event)
            event.hits = list(event.hits)
            event.hits[layer] = hits[:-1]
            runs = [lst_core.run_engine(event, result.tables, engine, build) for engine in (0, 1)]
            tracks = lst_core.select_tracks((runs[0][0], runs[1][0]),
                                            tuple(st["seeds"] for _, st in runs),
                                            result.tables["dup_n"], build)
            last = hits[-1][0] if hits else None
            changed = keys(tracks) != keys(result.tracks)
            facts.append((len(hits) == lst_core.HITS_MAX and changed
                          and last not in range(SEQUENCE_PAD, SEQUENCE_PAD + count),
                          f"event {entry['tag']}: layer {link} stores {len(hits)} hits, the last "
                          f"at phi {last}, and without it the event's {len(result.tracks)} "
                          f"tracks {'change' if changed else 'stay'} ({len(tracks)} left)"))
    return facts


def facts_outcome(case, model, build, trailers):
    """Of the events from tag first to last, the model puts out exactly
    those listed whole and cut and no other, at least `least` of them, and
    in a run at least that many leave with a trailer."""
    outcome = case.get("outcome")
    if not outcome:
        return []
    first, last, least = outcome["first"], outcome["last"], outcome["least"]
    tags = [(first + n) % 256 for n in range((last - first) % 256 + 1)]
    results = [r for r in model["results"] if not r.stalled and r.event.tag in tags]
    whole = sorted(r.event.tag for r in results if not r.cut)
    cut = sorted(r.event.tag for r in results if r.cut)
    facts = [(whole == sorted(outcome["whole"]) and cut == sorted(outcome["cut"])
              and len(results) >= least,
              f"events {first} to {last}: the model puts out {len(results)}, whole "
              f"{tag_list(whole)} and cut {tag_list(cut)}, against at least {least}")]
    if trailers is not None:
        seen = [tag for tag in tags if tag in trailers]
        shown = [tag for tag in seen if trailers[tag]["cut"]]
        facts.append((len(seen) >= least,
                      f"events {first} to {last}: {len(seen)} observed with a trailer, "
                      f"cut {tag_list(shown)}, against at least {least}"))
    return facts


def tag_list(tags):
    return ", ".join(str(tag) for tag in tags) if tags else "none"


def layer_list(bits):
    return [layer + 1 for layer in range(LAYERS) if (bits >> layer) & 1]


def facts_words_by_cycle(case, model, build, trailers):
    """The outcome the case states: the flags, per-layer bits and track count
    of the listed events in the model's words and, in a run, in the observed
    trailers, the headers the model accepts or refuses, and the model's
    totals, which the run compares with the counters read."""
    import lst_model
    facts = []
    results = {r.event.tag: r for r in model["results"] if not r.stalled}
    for entry in case.get("expect", []):
        tag = entry["tag"]
        result = results.get(tag)
        if result is None:
            facts.append((False, f"event {tag}: the model puts it out nowhere"))
            continue
        words = result.words()
        header = words[0]
        shown = {"malformed": (header >> 44) & 1, "cut": (header >> 43) & 1,
                 "truncated_layers": layer_list(header >> 37),
                 "malformed_layers": layer_list(header >> 31),
                 "tracks": (words[-1] >> 45) & 0xFF}
        wanted = {name: entry[name] for name in shown if name in entry}
        facts.append((all(shown[name] == value for name, value in wanted.items()),
                      f"event {tag}: the model gives "
                      + ", ".join(f"{name} {shown[name]}" for name in wanted)
                      + ", expected " + ", ".join(f"{name} {value}"
                                                  for name, value in wanted.items())))
        if trailers is not None:
            trailer = trailers.get(tag)
            wanted = {name: entry[name] for name in ("malformed", "cut", "tracks") if name in entry}
            if "truncated_layers" in entry:
                wanted["truncated"] = int(bool(entry["truncated_layers"]))
            observed = {name: trailer[name] for name in wanted} if trailer else None
            facts.append((observed == wanted,
                          f"event {tag}: observed trailer {observed if observed else 'missing'}, "
                          f"expected {wanted}"))
    accepts = model["ingest"]["accepts"]
    for entry in case.get("headers", []):
        layer, cycle, tag = entry["layer"], entry["cycle"], entry["tag"]
        accepted = any(at == cycle and other == layer - 1 and owner.tag == tag
                       for at, other, owner in accepts)
        facts.append((accepted == entry["accepted"],
                      f"header of {tag} on layer {layer} in cycle {cycle}: the model "
                      f"{'accepts' if accepted else 'refuses'} it"))
    counters = lst_model.expected_counters(model, {})
    for name, value in sorted(case.get("counters", {}).items()):
        facts.append((counters.get(name) == value,
                      f"counter {name}: the model gives {counters.get(name)}, expected {value}"))
    return facts


FACTS = {
    "header_race": facts_outcome,
    "bound": facts_bound,
    "commit_shift": facts_commit_shift,
    "seed_duplicates": facts_seed_duplicates,
    "way_cut": facts_way_cut,
    "item_limit": facts_item_limit,
    "words_by_cycle": facts_words_by_cycle,
    "sequence": facts_sequence,
}


def case_facts(case, model, build, trailers=None):
    kind = FACTS.get(case["kind"])
    return kind(case, model, build, trailers) if kind else []


def build_case(case, case_dir=None):
    rng = np.random.default_rng(case.get("seed", 1))
    kinds = KINDS
    if case["kind"] not in kinds:
        # the seeded stress and register kinds build on this file, so they
        # are loaded late
        import lst_regcases
        import lst_stress
        kinds = dict(lst_stress.KINDS, **lst_regcases.KINDS)
    result = kinds[case["kind"]](case, rng)
    if "proc_bound" in case:
        result["proc_bound"] = case["proc_bound"]
    result["targets"] = case.get("targets", {})
    result["tb"] = case.get("tb", {})
    return result
