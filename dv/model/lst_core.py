import numpy as np

from lst_regs import LAYERS, MAP_ENTRIES

# BUILDS
# Stages kept, encoder lanes N, projection ways P and the store read copies
# of layers 1 to 6. Lanes, ways and copies show only in the CONFIG registers.
BUILD_TABLE = {
    #            fit rz dedup  N  P  copies
    "default":  (1, 1, 1, 4, 1, (2, 2, 1, 1, 1, 1)),
    "minimal":  (0, 0, 0, 4, 6, (3, 3, 3, 3, 3, 3)),
    "no_fit":   (0, 1, 1, 4, 1, (2, 2, 1, 1, 1, 1)),
    "no_rz":    (1, 0, 1, 4, 6, (3, 3, 3, 3, 3, 3)),
    "no_dedup": (1, 1, 0, 4, 1, (2, 2, 1, 1, 1, 1)),
}
BUILDS = {name: {"name": name, "fit": fit, "rz": rz, "dedup": dedup, "bins": 512,
                 "lanes": lanes, "ways": ways, "copies": copies}
          for name, (fit, rz, dedup, lanes, ways, copies) in BUILD_TABLE.items()}
BUILD_DEFAULT = BUILDS["default"]
BUILD_MINIMAL = BUILDS["minimal"]

HITS_MAX = 128
CANDIDATES_MAX = 128
ITEM_LIMIT = 1023       # items a seed hit may pass the R-z filter with
OUTPUT_ROWS = 384

# layers are 0-based here: engine A seeds on layer index 2 with 0 and 1
ENGINE_LAYERS = (
    {"seed": 2, "x": 0, "y": 1, "proj": (3, 4, 5)},
    {"seed": 5, "x": 3, "y": 4, "proj": (0, 1, 2)},
)

WORD_HIT, WORD_HEADER, WORD_TRAILER, WORD_INVALID = 0, 1, 2, 3

# COMPLETION BOUND
# Transfer of the trailer of cut event k at the latest (Completion bound):
# max(c + A, T[k-1] + 2, T[k-3] + B) + per_candidate * n + end + 2 m, with c
# its cut point, T the trailers of events k-1 and k-3, n the candidates
# entered and m the tracks written
COMPLETION_BOUND = {
    "default": {"A": 56, "B": 27, "per_candidate": 2, "end": 5},
    "minimal": {"A": 39, "B": 13, "per_candidate": 1, "end": 3},
}

# Margin in cycles on the timing bounds that decide whether a cut is certain.
SLACK = 16

# Events opened and not yet started. A header that would open one more is
# rejected, and the last place is kept for a header that cuts the oldest.
WAITING_MAX = 4

# A tag 1 to OLD behind a buffer's owning tag is refused by that buffer
OLD = 16


def newer(tag, owner):
    """True when `tag` is ahead of the owning tag or far behind it, that is
    neither the owner's own tag nor old against it."""
    return tag != owner and not 1 <= (owner - tag) % 256 <= OLD


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return low if value < low else high if value > high else value


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# INPUT WORDS

def hit_word(tag, phi, z):
    return WORD_HIT << 62 | (tag & 0xFF) << 28 | (z & 0xFFF) << 16 | (phi & 0xFFFF)


def header_word(tag):
    return WORD_HEADER << 62 | (tag & 0xFF) << 28


def trailer_word(tag):
    return WORD_TRAILER << 62 | (tag & 0xFF) << 28


def invalid_word(tag):
    return WORD_INVALID << 62 | (tag & 0xFF) << 28


# EVENT RECORD

class Event:
    def __init__(self, tag, cycle, version):
        self.tag = tag
        self.first_header = cycle
        self.version = version            # index into the version list
        self.layer_state = [None] * LAYERS  # None, "open", "trailer", "malformed"
        self.malformed_layers = [0] * LAYERS
        self.truncated = [0] * LAYERS
        self.hits = [[] for _ in range(LAYERS)]    # (phi, z, bin, label)
        self.window_drops = 0
        self.owns = True
        self.cut_cycle = None
        self.fill_cycle = None
        self.header_layers = set()
        self.all_headers_cycle = None     # cycle in which the sixth layer took its header
        self.opened_first = False         # opened by its layer's first accepted header

    @property
    def unconfirmed(self):
        return self.opened_first and len(self.header_layers) == 1

    @property
    def malformed(self):
        return any(self.malformed_layers)

    def close(self, layer, kind, cycle):
        # A close after a newer tag took the buffer does not count, so it
        # neither marks the event malformed nor fills it.
        if not self.owns:
            return
        self.layer_state[layer] = kind
        if kind == "malformed":
            self.malformed_layers[layer] = 1
        if self.fill_cycle is None and all(
                state in ("trailer", "malformed") for state in self.layer_state):
            self.fill_cycle = cycle


def ingest(words, versions, version_at, bins, in_use=None):
    """Runs the framing, tag and binning rules over the time-ordered words.

    words: (cycle, layer, word, label) sorted by cycle, then layer.
    version_at(cycle): index of the version an event gets when its first
    header is accepted in that cycle.
    in_use(event, cycle): whether a filled owning event still uses its
    buffer at the start of the cycle, which the event timing decides; each
    question and its answer are kept in stats["use_checks"]. Without it
    every such event is taken as having left.
    """
    layer_open = [None] * LAYERS
    layer_last = [None] * LAYERS
    layer_event = [None] * LAYERS       # owner of its buffer after the last accepted header
    layer_taken = [None] * LAYERS       # cycle of the last accepted header
    layer_rejected = [None] * LAYERS
    layer_heard = [False] * LAYERS      # a header received since reset
    buffers = [None, None]
    events = []
    stats = {"frame_drops": 0, "window_drops": 0, "uncertain_counters": False,
             "frame_drop_cycles": [], "window_drop_cycles": [],
             "openings": [], "header_cycles": set(), "accepts": [],
             "version_rejects": 0, "use_checks": []}
    current = None
    start_owners = [None, None]
    unready = 0         # first event in order that is neither filled nor cut

    for cycle, layer, word, label in words:
        kind = word >> 62
        tag = (word >> 28) & 0xFF
        event = layer_open[layer]
        if cycle != current:
            current = cycle
            start_owners = list(buffers)

        if kind == WORD_HEADER:
            stats["header_cycles"].add(cycle)
            if event is not None:
                event.close(layer, "malformed", cycle)
                layer_open[layer] = None
            # Until the layer accepts a header, only its first header and a
            # resynchronization pass
            last = layer_last[layer]
            passes = (not layer_heard[layer]
                      or last is not None and 1 <= (tag - last) % 256 <= 4
                      or (layer_rejected[layer] is not None
                          and tag == (layer_rejected[layer] + 1) % 256))
            layer_heard[layer] = True
            owner = buffers[tag % 2]
            free = passes and takes_buffer(tag, layer, owner, cycle, in_use, stats)
            opens = owner is None or owner.tag != tag

            # Every event from the first one neither filled nor cut before
            # this cycle onward has surely not started. With three of them
            # waiting, the first is the oldest waiting event, or else a fourth
            # one waits too and the header is refused anyway.
            while unready < len(events) and ready_before(events[unready], cycle):
                unready += 1
            waiting = len(events) - unready
            if passes and free and opens:
                if waiting >= WAITING_MAX:
                    free = False
                elif waiting == WAITING_MAX - 1:
                    oldest = events[unready]
                    if oldest.owns and oldest.tag % 2 != tag % 2:
                        free = False
            if passes and free and not opens and layer in owner.header_layers:
                free = False
            # An event opened before the layer's last one, under another table
            # version. No distance of version numbers is taken, so the rule
            # holds after any number of commits.
            last_event = layer_event[layer]
            if (passes and free and not opens and last_event is not None
                    and owner.first_header < last_event.first_header
                    and versions[owner.version][0] != versions[last_event.version][0]):
                free = False
                stats["version_rejects"] += 1
            if passes and free:
                first = layer_last[layer] is None
                layer_last[layer] = tag
                layer_rejected[layer] = None
                if opens:
                    if owner is not None:
                        owner.owns = False
                        owner.cut_cycle = cycle
                    cut = owner
                    owner = Event(tag, cycle, version_at(cycle))
                    owner.opened_first = first
                    # A layer that joined the cut event earlier in this cycle
                    # holds the tables of the buffer's owner at its end
                    for other in range(layer):
                        joined = layer_event[other] is cut and layer_taken[other] == cycle
                        if cut is not None and joined:
                            layer_event[other] = owner
                            stats["accepts"].append((cycle, other, owner))
                    buffers[tag % 2] = owner
                    events.append(owner)
                    opening = stats["openings"][-1] if stats["openings"] else None
                    if opening is None or opening["cycle"] != cycle:
                        opening = {"cycle": cycle, "events": [], "owners": start_owners}
                        stats["openings"].append(opening)
                    opening["events"].append(owner)
                owner.layer_state[layer] = "open"
                owner.header_layers.add(layer)
                layer_event[layer] = owner
                layer_taken[layer] = cycle
                stats["accepts"].append((cycle, layer, owner))
                if len(owner.header_layers) == LAYERS and owner.all_headers_cycle is None:
                    owner.all_headers_cycle = cycle
                layer_open[layer] = owner
            else:
                layer_rejected[layer] = tag
                stats["frame_drops"] += 1
                stats["frame_drop_cycles"].append(cycle)
            continue

        if event is None:
            stats["frame_drops"] += 1
            stats["frame_drop_cycles"].append(cycle)
            continue
        if not event.owns:
            # The buffer went to a newer event; what the block counts for
            # these words is not specified.
            stats["uncertain_counters"] = True
        if kind == WORD_INVALID or tag != event.tag:
            event.close(layer, "malformed", cycle)
            layer_open[layer] = None
            continue
        if kind == WORD_TRAILER:
            event.close(layer, "trailer", cycle)
            layer_open[layer] = None
            continue

        ing = versions[event.version][1]["ing"][layer]
        phi = word & 0xFFFF
        z = signed(word >> 16, 12)
        if not ing["phi_low"] <= phi <= ing["phi_high"]:
            event.window_drops += 1
            stats["window_drops"] += 1
            stats["window_drop_cycles"].append(cycle)
            continue
        bin_ = (phi - ing["phi_low"]) >> ing["shift"]
        if bin_ >= bins:
            event.window_drops += 1
            stats["window_drops"] += 1
            stats["window_drop_cycles"].append(cycle)
            continue
        if len(event.hits[layer]) >= HITS_MAX:
            event.truncated[layer] = 1
            continue
        event.hits[layer].append((phi, z, bin_, label))

    return events, stats


def takes_buffer(tag, layer, owner, cycle, in_use, stats):
    """Buffer rule for a header that passed the tag check: True when it
    takes or joins the buffer, before the queue and version rules."""
    if owner is None or owner.tag == tag:
        return True
    # An owner that only its opener's first header joined may be a
    # corrupted tag, so any other layer with another tag takes it
    if owner.unconfirmed and layer not in owner.header_layers:
        return True
    distance = (tag - owner.tag) % 256
    if distance <= 127:
        return True
    if distance >= 256 - OLD:
        return False

    # Far behind: refused only by a filled event that the layer joined and
    # that still uses its buffer, so that a resynchronizing link cannot cut it
    filled = owner.fill_cycle is not None and owner.fill_cycle < cycle
    if layer not in owner.header_layers or not filled:
        return True
    used = bool(in_use(owner, cycle)) if in_use is not None else False
    stats["use_checks"].append((cycle, owner, used))
    return not used


def ready_before(event, cycle):
    return any(t is not None and t < cycle for t in (event.fill_cycle, event.cut_cycle))


def waiting_unknown(events, stats, results):
    """First cycle in which a header opens an event while four earlier ones
    may still wait to start, though ingest could not show that they all do;
    None if there is none. Start bounds rise with the event order."""
    position = {id(event): n for n, event in enumerate(events)}
    for opening in stats["openings"]:
        cycle = opening["cycle"]
        for event in opening["events"]:
            possible = 0
            for earlier in range(position[id(event)] - 1, -1, -1):
                if earlier < len(results) and not results[earlier].stalled \
                        and results[earlier].start_hi + 2 < cycle:
                    break
                possible += 1
            if possible >= WAITING_MAX:
                return cycle
    return None


# SEEDING

def road_table(eng):
    """Positions of every road: (roads, 4) array, -1 where unused, and the
    first used position of each road and layer."""
    positions = np.full((2, 2 * MAP_ENTRIES, 4), -1, dtype=np.int64)
    first = np.zeros((2, 2 * MAP_ENTRIES), dtype=np.int64)
    enabled = np.zeros(2 * MAP_ENTRIES, dtype=bool)
    for e, entry in enumerate(eng["map"]):
        enabled[e] = bool(entry["pos"])
        enabled[MAP_ENTRIES + e] = bool(entry["neg"])
        for n, (start, mask) in enumerate(((entry["first_x"], entry["mask_x"]),
                                           (entry["first_y"], entry["mask_y"]))):
            used = [start + i for i in range(4) if (mask >> i) & 1]
            if used:
                first[n, e] = used[0]
                first[n, MAP_ENTRIES + e] = 127 - used[0]
            for i, p in enumerate(used):
                if p <= 127:
                    positions[n, e, i] = p
                    positions[n, MAP_ENTRIES + e, i] = 127 - p
            if not used:
                enabled[e] = False
                enabled[MAP_ENTRIES + e] = False
    return positions, first, enabled


def layer_arrays(hits):
    if not hits:
        empty = np.zeros(0, dtype=np.int64)
        return empty, empty, empty
    array = np.array([(h[0], h[1], h[2]) for h in hits], dtype=np.int64)
    return array[:, 0], array[:, 1], array[:, 2]


def predict(coef, par):
    """Phi and z prediction of one layer for a parameter set."""
    phi = ((coef["c_curv"] * par[0] + coef["c_phi0"] * par[1] + 2048) >> 12) + coef["off_phi"]
    z = ((coef["c_z0"] * par[2] + coef["c_tanl"] * par[3] + 2048) >> 12) + coef["off_z"]
    return phi, z


def projection_span(coef, ing, phi_pred, bins=512):
    """Predicted bin and the first and last bin that projection reads on one
    layer: the range around pb inside the bins of phi_pred -/+ win_phi, cut
    to the layer's bins only at the end, so that a window past an edge never
    wraps. The span is empty when its first bin is above its last."""
    pb = (phi_pred - ing["phi_low"]) >> ing["shift"]
    clip_low = (phi_pred - coef["win_phi"] - ing["phi_low"]) >> ing["shift"]
    clip_high = (phi_pred + coef["win_phi"] - ing["phi_low"]) >> ing["shift"]
    low = max(pb - coef["range"], clip_low, 0)
    high = min(pb + coef["range"], clip_high, bins - 1)
    return pb, low, high


def projection_reads(event, tables, candidate, bins=512):
    """Hits that projection reads for a candidate, per projection layer."""
    layers = ENGINE_LAYERS[candidate["engine"]]
    eng = tables["eng"][candidate["engine"]]
    reads = []
    for k, layer in enumerate(layers["proj"]):
        phi_pred, _ = predict(eng["proj"][k], candidate["par"])
        _, low, high = projection_span(eng["proj"][k], tables["ing"][layer], phi_pred, bins)
        reads.append(sum(1 for hit in event.hits[layer] if low <= hit[2] <= high))
    return reads


def road_members(eng, positions, n, seed_bins, hit_bins, bins):
    """members[s, r, h]: hit h (in read order) lies in a bin that road r
    covers for seed hit s. Every hit is checked against every road."""
    align = eng["align"][n]
    base = ((seed_bins * align["ratio"] + 8192) >> 14) + align["offset"]
    pos = positions[n][None, :, :]
    bin_of = base[:, None, None] - pos if align["reverse"] else base[:, None, None] + pos
    valid = (pos >= 0) & (bin_of >= 0) & (bin_of < bins)
    bin_of = np.where(valid, bin_of, -1)
    members = np.zeros((len(seed_bins), positions.shape[1], len(hit_bins)), dtype=bool)
    for i in range(positions.shape[2]):
        members |= bin_of[:, :, i, None] == hit_bins[None, None, :]
    return members, base


def covering_roads(tables, engine, seed_bin, x_bin, y_bin, bins=512):
    """Roads of an engine whose bins hold the given X and Y bins for a seed
    hit in seed_bin."""
    eng = tables["eng"][engine]
    positions, _, enabled = road_table(eng)
    seed_bins = np.array([seed_bin], dtype=np.int64)
    x, _ = road_members(eng, positions, 0, seed_bins, np.array([x_bin]), bins)
    y, _ = road_members(eng, positions, 1, seed_bins, np.array([y_bin]), bins)
    return np.flatnonzero(enabled & x[0, :, 0] & y[0, :, 0]).tolist()


def run_engine(event, tables, engine, build):
    """Every candidate of one engine in production order, with the fields the
    track words and duplicate removal need."""
    layers = ENGINE_LAYERS[engine]
    eng = tables["eng"][engine]
    bins = build["bins"]
    hits = event.hits
    positions, first, enabled = road_table(eng)
    seed_layer, x_layer, y_layer = layers["seed"], layers["x"], layers["y"]
    seed_bins = np.array([h[2] for h in hits[seed_layer]], dtype=np.int64)
    stats = {"seeds": len(seed_bins), "noroad": 0, "halts": 0, "roads": 0,
             "triplets": 0, "rz_drops": 0, "minhit_drops": 0, "chi_drops": 0,
             "candidates": 0, "items": [0] * len(seed_bins), "overflow": None,
             "projected": 0, "proj_reads": [0, 0, 0], "max_roads": 0}
    candidates = []
    if len(seed_bins) == 0:
        return candidates, stats

    # X and Y hits in read order: ascending bin, newest first within a bin
    members = []
    orders = []
    bases = []
    for n, layer in enumerate((x_layer, y_layer)):
        hit_bins = np.array([h[2] for h in hits[layer]], dtype=np.int64)
        order = np.lexsort((-np.arange(len(hit_bins)), hit_bins)) if len(hit_bins) else \
            np.zeros(0, dtype=np.int64)
        member, base = road_members(eng, positions, n, seed_bins, hit_bins[order], bins)
        members.append(member)
        orders.append(order)
        bases.append(base)
    fired = enabled[None, :] & members[0].any(axis=2) & members[1].any(axis=2)
    count = fired.sum(axis=1)
    stats["noroad"] = int((count == 0).sum())
    stats["halts"] = int(np.maximum(count - 1, 0).sum())
    stats["roads"] = int(count.sum())
    stats["max_roads"] = int(count.max())

    by_bin = []
    for layer in range(LAYERS):
        table = {}
        for hit_id, hit in enumerate(hits[layer]):
            table.setdefault(hit[2], []).append(hit_id)
        by_bin.append(table)

    for seed_id, road in zip(*np.nonzero(fired)):
        seed_id, road = int(seed_id), int(road)
        k_bins = []
        for n in range(2):
            p = int(first[n, road])
            base = int(bases[n][seed_id])
            reverse = eng["align"][n]["reverse"]
            k_bins.append((base - p if reverse else base + p) & 0x1FF)
        xs = orders[0][members[0][seed_id, road]]
        ys = orders[1][members[1][seed_id, road]]
        for x_id in xs:
            for y_id in ys:
                stats["triplets"] += 1
                if build["rz"] and not rz_passes(event, eng, layers, seed_id, x_id, y_id):
                    stats["rz_drops"] += 1
                    continue

                # Items past the limit are dropped in the lane, and the seed
                # hit never completes
                item = stats["items"][seed_id]
                stats["items"][seed_id] += 1
                if item >= ITEM_LIMIT:
                    if stats["overflow"] is None:
                        stats["overflow"] = seed_id
                    continue
                candidate = triplet_candidate(
                    event, tables, engine, build, by_bin, seed_id, int(x_id),
                    int(y_id), road, k_bins[0], int(seed_bins[seed_id]), k_bins[1], stats)
                if candidate is not None:
                    candidate["item"] = item
                    candidates.append(candidate)
    stats["candidates"] = len(candidates)
    return candidates, stats


def rz_passes(event, eng, layers, seed_id, x_id, y_id):
    hits = event.hits
    zs = hits[layers["seed"]][seed_id][1]
    zx = hits[layers["x"]][x_id][1]
    zy = hits[layers["y"]][y_id][1]
    return abs((zy - zs) * eng["rz_drx"] - (zx - zs) * eng["rz_dry"]) <= eng["rz_tol"]


def triplet_candidate(event, tables, engine, build, by_bin, seed_id, x_id, y_id,
                      road, ka, kb, kc, stats):
    layers = ENGINE_LAYERS[engine]
    eng = tables["eng"][engine]
    hits = event.hits
    ids = [None] * LAYERS
    ids[layers["seed"]] = seed_id
    ids[layers["x"]] = x_id
    ids[layers["y"]] = y_id
    phi = {}
    z = {}
    for layer in (layers["seed"], layers["x"], layers["y"]):
        phi[layer], z[layer] = hits[layer][ids[layer]][0], hits[layer][ids[layer]][1]
    zs, zx, zy = z[layers["seed"]], z[layers["x"]], z[layers["y"]]

    # seed parameters
    values = ((phi[layers["seed"]], phi[layers["x"]], phi[layers["y"]]), (zs, zx, zy))
    par = []
    for j in range(4):
        v = values[0] if j < 2 else values[1]
        c = eng["seed_coef"][j]
        par.append(sat((c[0] * v[0] + c[1] * v[1] + c[2] * v[2] + 2048) >> 12, 18))

    # projection: smallest phi residual inside the windows, lower id on a tie
    stats["projected"] += 1
    proj_mask = 0
    for k, layer in enumerate(layers["proj"]):
        coef = eng["proj"][k]
        phi_pred, z_pred = predict(coef, par)
        _, low, high = projection_span(coef, tables["ing"][layer], phi_pred, build["bins"])
        best = None
        for bin_ in range(low, high + 1):
            stats["proj_reads"][k] += len(by_bin[layer].get(bin_, ()))
            for hit_id in by_bin[layer].get(bin_, ()):
                hit = hits[layer][hit_id]
                dphi = abs(hit[0] - phi_pred)
                if dphi <= coef["win_phi"] and abs(hit[1] - z_pred) <= coef["win_z"]:
                    if best is None or (dphi, hit_id) < best:
                        best = (dphi, hit_id)
        if best is None:
            continue
        ids[layer] = best[1]
        phi[layer], z[layer] = hits[layer][best[1]][0], hits[layer][best[1]][1]
        proj_mask |= 1 << k

    n_hits = sum(1 for i in ids if i is not None)
    if n_hits < max(eng["min_hits"], 3):
        stats["minhit_drops"] += 1
        return None

    # fit
    fitted = list(par)
    chi2 = 0
    fit_set = None
    if build["fit"]:
        tanl = abs(par[3])
        eta = sum(1 for thr in tables["eta_thr"] if tanl >= thr)
        fit_set = 32 * engine + 8 * eta + proj_mask
        residuals = fit_residuals(tables, ids, phi, z, par)
        coef = tables["fit_coef_list"][fit_set]
        for j in range(4):
            total = sum(c * r for c, r in zip(coef[j], residuals))
            fitted[j] = sat(par[j] + ((total + 2048) >> 12), 18)
        after = fit_residuals(tables, ids, phi, z, fitted)
        total = 0
        for layer in range(LAYERS):
            if ids[layer] is not None:
                fit = tables["fit"][layer]
                total += (fit["w_phi"] * after[2 * layer] ** 2
                          + fit["w_z"] * after[2 * layer + 1] ** 2)
        chi2 = min(total >> tables["chi_shift"], 0xFFFF)
        if chi2 > tables["chi_cut"]:
            stats["chi_drops"] += 1
            return None

    mask = sum(1 << layer for layer in range(LAYERS) if ids[layer] is not None)
    labels = [hits[layer][ids[layer]][3] if ids[layer] is not None else None
              for layer in range(LAYERS)]
    return {
        "engine": engine, "seed": seed_id, "road": road,
        "ka": ka, "kb": kb & 0x1FF, "kc": kc,
        "par": par, "fitted": fitted, "chi2": chi2,
        "ids": ids, "mask": mask, "proj_mask": proj_mask, "fit_set": fit_set,
        "phi": phi, "z": z, "labels": labels,
    }


def fit_residuals(tables, ids, phi, z, par):
    residuals = [0] * 12
    for layer in range(LAYERS):
        if ids[layer] is None:
            continue
        phi_pred, z_pred = predict(tables["fit"][layer], par)
        residuals[2 * layer] = sat(phi[layer] - phi_pred, 18)
        residuals[2 * layer + 1] = sat(z[layer] - z_pred, 18)
    return residuals


# DUPLICATE REMOVAL AND OUTPUT

def select_tracks(candidates, prefixes, dup_n, build):
    """Kept candidates in output order for the given engine prefixes. Items
    of one seed hit may reach duplicate removal in any order, so the order
    within a seed hit is the item number, not the list order."""
    ordered = sorted((c for engine in (0, 1) for c in candidates[engine]
                      if c["seed"] < prefixes[engine]),
                     key=lambda c: (c["engine"], c["seed"], c["item"]))
    if not build["dedup"] or dup_n in (0, 7):
        return ordered
    rank = sorted(range(len(ordered)), key=lambda i: (ordered[i]["chi2"], i))
    hit_sets = [{(layer, c["ids"][layer]) for layer in range(LAYERS)
                 if c["ids"][layer] is not None} for c in ordered]
    kept = []
    keep = [False] * len(ordered)
    for i in rank:
        if all(len(hit_sets[i] & hit_sets[j]) < dup_n for j in kept):
            kept.append(i)
            keep[i] = True
    return [c for i, c in enumerate(ordered) if keep[i]]


def track_words(track):
    par = track["fitted"]
    word0 = (2 << 61 | track["engine"] << 60 | track["seed"] << 52 | track["road"] << 45
             | track["ka"] << 36 | track["kb"] << 27 | track["kc"] << 18
             | (par[0] & 0x3FFFF))
    word1 = (3 << 61 | (par[1] & 0x3FFFF) << 43 | (par[2] & 0x3FFFF) << 25
             | (par[3] & 0x3FFFF) << 7 | track["mask"] << 1)
    ids = 0
    for layer in range(LAYERS):
        if track["ids"][layer] is not None:
            ids |= track["ids"][layer] << (7 * layer)
    word2 = 4 << 61 | track["chi2"] << 45 | ids
    return [word0, word1, word2]


def header_out(event, version, cut):
    truncated = sum(t << i for i, t in enumerate(event.truncated))
    malformed = sum(m << i for i, m in enumerate(event.malformed_layers))
    return (1 << 61 | event.tag << 53 | version << 45 | int(event.malformed) << 44
            | int(cut) << 43 | truncated << 37 | malformed << 31)


def trailer_out(event, tracks, prefixes, cut, cand_full, out_full, entered,
                item_trunc=False):
    return (7 << 61 | event.tag << 53 | tracks << 45 | prefixes[0] << 37
            | prefixes[1] << 29 | int(cut) << 28 | int(cand_full) << 27
            | int(out_full) << 26 | int(event.malformed) << 25
            | int(any(event.truncated)) << 24 | entered << 16 | int(item_trunc) << 15)


def decode_trailer(word):
    return {
        "tag": (word >> 53) & 0xFF, "tracks": (word >> 45) & 0xFF,
        "prefixes": ((word >> 37) & 0xFF, (word >> 29) & 0xFF),
        "cut": (word >> 28) & 1, "cand_full": (word >> 27) & 1,
        "out_full": (word >> 26) & 1, "malformed": (word >> 25) & 1,
        "truncated": (word >> 24) & 1, "entered": (word >> 16) & 0xFF,
        "item_trunc": (word >> 15) & 1,
    }


# EVENT SEQUENCE

class EventResult:
    """Expected outcome of one event.

    certain: the model predicts the output exactly. Otherwise the trailer
    decides the prefixes, and the cut flag where the cut is timing, and
    check() recomputes the tracks. The candidate-buffer-full flag is always
    the model's, because the same candidates enter in any order."""

    def __init__(self, event, version_number, tables):
        self.event = event
        self.version = version_number
        self.tables = tables
        self.processed = False
        self.candidates = ([], [])
        self.engine_stats = (None, None)
        self.full_prefixes = (0, 0)
        self.cut = False
        self.cut_uncertain = False
        self.cand_full = False
        self.item_trunc = False     # a seed hit passed ITEM_LIMIT items
        self.prefix_limit = None    # largest prefixes a full candidate buffer allows
        self.prefixes = (0, 0)
        self.entered = 0
        self.tracks = []
        self.egress = None      # ("written", tracks) or ("dropped",) where known
        self.room = False       # the output buffer is known to take every track

    @property
    def certain(self):
        return not self.cut_uncertain and self.prefix_limit is None

    def words(self, prefixes=None, cut=None, cand_full=None, entered=None,
              out_full=False, tracks_written=None, build=None, item_trunc=None):
        """Output words for the given trailer view (defaults: the model's)."""
        prefixes = self.prefixes if prefixes is None else prefixes
        cut = self.cut if cut is None else cut
        cand_full = self.cand_full if cand_full is None else cand_full
        entered = self.entered if entered is None else entered
        item_trunc = self.item_trunc if item_trunc is None else item_trunc
        tracks = self.tracks_for(prefixes, build)
        if tracks_written is not None:
            tracks = tracks[:tracks_written]
        words = [header_out(self.event, self.version, cut)]
        for track in tracks:
            words += track_words(track)
        words.append(trailer_out(self.event, len(tracks), prefixes, cut,
                                 cand_full, out_full, entered, item_trunc))
        return words

    def tracks_for(self, prefixes, build=None):
        if tuple(prefixes) == tuple(self.prefixes):
            return self.tracks
        return select_tracks(self.candidates, prefixes, self.tables["dup_n"],
                             build or self.build)


def in_order_prefix(candidates, seeds):
    """Prefix of an engine whose candidates fill the buffer alone and in
    seed order."""
    if len(candidates) > CANDIDATES_MAX:
        return candidates[CANDIDATES_MAX]["seed"]
    return seeds


def process_events(events, versions, build, proc_bound=None):
    """Expected outcome of every event in output order, with the timing
    bounds that decide which cuts are certain."""
    results = []
    finish_hi = []
    emit_hi = []
    for index, event in enumerate(events):
        version_number, tables = versions[event.version]
        result = EventResult(event, version_number, tables)
        results.append(result)
        if event.fill_cycle is None and event.cut_cycle is None:
            # never filled and never cut: this and every later event wait
            result.stalled = True
            break
        result.stalled = False

        before_start = event.cut_cycle is not None and (
            event.fill_cycle is None or event.cut_cycle <= event.fill_cycle)
        work = 0
        if not event.malformed and not before_start:
            result.processed = True
            runs = [run_engine(event, tables, engine, build) for engine in (0, 1)]
            result.candidates = (runs[0][0], runs[1][0])
            result.engine_stats = (runs[0][1], runs[1][1])
            # A seed hit over the item limit ends its engine's prefix
            result.full_prefixes = tuple(
                st["seeds"] if st["overflow"] is None else st["overflow"] for _, st in runs)
            result.item_trunc = any(st["overflow"] is not None for _, st in runs)
            for _, st in runs:
                work = max(work, st["seeds"] + st["roads"] + st["triplets"]
                           + 4 * st["candidates"])

        # Upper bounds: processing starts when the event is filled and its
        # predecessors allow, and takes at most proc_bound cycles. A cut is
        # certain only before the fill, absent only after the bound.
        ready = event.cut_cycle if before_start else event.fill_cycle
        start = max([ready] + finish_hi[index - 1:index]
                    + emit_hi[max(index - 2, 0):max(index - 1, 0)])
        if result.processed:
            length = proc_bound if proc_bound is not None else 100 + 4 * work
        else:
            length = 0
        finish = start + length
        if event.cut_cycle is not None and not before_start:
            if event.cut_cycle < finish + SLACK:
                result.cut_uncertain = True
                finish = min(finish, event.cut_cycle)
        emit = max([finish] + emit_hi[index - 1:index]) + SLACK + 2 * (
            len(result.candidates[0]) + len(result.candidates[1]))
        finish_hi.append(finish)
        emit_hi.append(emit)
        result.emit_hi = emit
        result.start_hi = start
        result.finish_hi = finish
        result.ready = ready

        result.cut = before_start or result.cut_uncertain
        if result.processed:
            ok = [len(c) for c in result.candidates]
            prefixes = result.full_prefixes
            if sum(ok) > CANDIDATES_MAX:
                # Encoder lanes interleave seed hits, so which candidate finds
                # the buffer full is timing and the trailer gives the prefixes.
                # Arrival in seed order gives each engine its largest prefix.
                result.cand_full = True
                result.entered = CANDIDATES_MAX
                result.prefix_limit = tuple(
                    min(in_order_prefix(result.candidates[engine], prefixes[engine]),
                        prefixes[engine])
                    for engine in (0, 1))
                prefixes = result.prefix_limit
            else:
                result.entered = sum(ok)
            result.prefixes = tuple(prefixes)
            result.tracks = select_tracks(result.candidates, result.prefixes,
                                          tables["dup_n"], build)
        else:
            result.prefixes = (0, 0)
            result.tracks = []

        # Lower bound: the header leaves duplicate removal at least 4 cycles
        # after the event is ready, and 2 after the previous trailer
        stored = result.entered if result.certain and not result.cut else 0
        trailer = 2 * stored + 5 if build["dedup"] else stored + 3
        emit = ready + 4 + trailer
        if index:
            emit = max(emit, results[index - 1].emit_lo + 1 + 2 + trailer)
        result.emit_lo = emit - 1
    return results


# OUTPUT BUFFER

def egress_under_stall(results, stall, ready_after=True, at_trailer=False):
    """Sets result.egress where the rows of the output buffer are known,
    for a sink that holds tready low for `stall` cycles from the first header
    it is offered and then takes a word in every cycle if ready_after. With
    at_trailer the stall starts at the first trailer instead, so the first
    event leaves whole but for its trailer, which keeps its row.

    An event whose emission ends before the stall can end has found every
    earlier row still in use, so its header and trailer rows and its tracks
    follow from the row rules alone. An event that can only arrive after the
    stalled rows have drained finds the buffer empty, and where the trailer
    decides its tracks it is only marked as having room. Events in between,
    and every stalled event behind one whose track count the model cannot
    tell, are left to their trailers."""
    live = [r for r in results if not r.stalled]
    if not live:
        return
    stall_end_lo = live[0].event.first_header + stall
    stall_end_hi = live[0].emit_hi + SLACK + stall
    empty_by = stall_end_hi + 3 * OUTPUT_ROWS + SLACK
    free = OUTPUT_ROWS
    known = True
    if at_trailer:
        # the first event's tracks must be out before the next header arrives
        first = live[0]
        drained = first.emit_hi + SLACK + 3 * len(first.tracks) + 2
        if not first.certain or len(live) > 1 and live[1].event.first_header <= drained:
            return
        live[0].egress = ("written", len(live[0].tracks))
        free -= 1
        live = live[1:]
    for result in live:
        if result.emit_hi + SLACK < stall_end_lo:
            if not (known and result.certain):
                known = False
                continue
            if free < 2:
                result.egress = ("dropped",)
                continue
            free -= 2
            written = min(len(result.tracks), free)
            free -= written
            result.egress = ("written", written)
        elif ready_after and result.event.first_header > empty_by:
            if result.certain:
                result.egress = ("written", len(result.tracks))
            else:
                result.room = True
