import contextlib
import copy
import io
import json
import os
import shutil
import sys
import tempfile
import unittest

import numpy as np

# keep the source folder free of byte code
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import lst_cases  # noqa: E402
import lst_check  # noqa: E402
import lst_core  # noqa: E402
import lst_gen  # noqa: E402
import lst_model  # noqa: E402
import lst_regs  # noqa: E402
import lst_stress  # noqa: E402
from lst_core import header_word, hit_word, trailer_word  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
NO_FILTERS = lst_core.BUILDS["minimal"]



def in_quiet_stream(ops):
    """Register ops in a stream with no words."""
    stream = {"header_cycles": set(), "openings": [], "accepts": []}
    return lst_model.run_ops(ops, lst_core.BUILD_DEFAULT, [], [], stream=stream)


def event_from(layers, tables, build=lst_core.BUILD_DEFAULT):
    words = lst_cases.layer_event(1, [[(p, z) for p, z in hits] for hits in layers], 0)
    versions = [(1, tables)]
    events, _ = lst_core.ingest(sorted(words, key=lambda w: (w[0], w[1])), versions,
                                lambda cycle: 0, build["bins"])
    return events[0]


def naive_triplets(event, tables, engine, bins=512):
    """Scalar brute force: every seed hit, every road, every X hit and
    every Y hit, with the road's bins computed from its positions."""
    layers = lst_core.ENGINE_LAYERS[engine]
    eng = tables["eng"][engine]
    hits = event.hits
    found = []
    for seed_id, seed in enumerate(hits[layers["seed"]]):
        bs = seed[2]
        for road in range(128):
            entry = eng["map"][road % 64]
            negative = road >= 64
            if not (entry["neg"] if negative else entry["pos"]):
                continue
            covered = []
            first_bins = []
            for n, name in enumerate(("x", "y")):
                align = eng["align"][n]
                base = ((bs * align["ratio"] + 8192) >> 14) + align["offset"]
                covered_bins = set()
                first_bin = None
                for i in range(4):
                    if not (entry["mask_" + name] >> i) & 1:
                        continue
                    position = entry["first_" + name] + i
                    if negative:
                        position = 127 - position
                    bin_ = base - position if align["reverse"] else base + position
                    if first_bin is None:
                        first_bin = bin_ & 0x1FF
                    if 0 <= entry["first_" + name] + i <= 127 and 0 <= bin_ < bins:
                        covered_bins.add(bin_)
                covered.append(covered_bins)
                first_bins.append(first_bin)
            x_hits = sorted((h[2], -i, i) for i, h in enumerate(hits[layers["x"]]))
            y_hits = sorted((h[2], -i, i) for i, h in enumerate(hits[layers["y"]]))
            for xb, _, x_id in x_hits:
                for yb, _, y_id in y_hits:
                    if xb in covered[0] and yb in covered[1]:
                        found.append((seed_id, road, x_id, y_id, first_bins[0], bs, first_bins[1]))
    return found


class TripletSearch(unittest.TestCase):
    def test_documents_example(self):
        tables = lst_cases.straight_tables()
        event = event_from([[(27, 0), (4, 0)], [(3, 0)], [(30, 0), (8, 0)], [], [], []],
                           tables)
        candidates, stats = lst_core.run_engine(event, tables, 0, lst_core.BUILD_DEFAULT)
        found = [(c["ka"], c["kb"], c["kc"], c["ids"][0]) for c in candidates]
        self.assertEqual(found, [(27, 30, 3, 0), (5, 8, 3, 1)])
        self.assertEqual(stats["noroad"], 0)

    def test_against_scalar_search(self):
        rng = np.random.default_rng(21)
        for trial in range(12):
            tables = lst_cases.flat_tables()
            for engine in range(2):
                eng = tables["eng"][engine]
                eng["align"] = [{"ratio": int(rng.integers(0, 1 << 16)),
                                 "offset": int(rng.integers(-300, 300)),
                                 "reverse": int(rng.integers(0, 2))} for _ in range(2)]
                for e in range(64):
                    eng["map"][e] = {"first_x": int(rng.integers(0, 128)),
                                     "mask_x": int(rng.integers(0, 16)),
                                     "first_y": int(rng.integers(0, 128)),
                                     "mask_y": int(rng.integers(0, 16)),
                                     "neg": int(rng.integers(0, 2)),
                                     "pos": int(rng.integers(0, 2))}
            layers = []
            for layer in range(6):
                n = int(rng.integers(0, 40))
                centre = int(rng.integers(0, 512))
                layers.append([(int(np.clip(centre + rng.integers(-60, 60), 0, 511)), 0)
                               for _ in range(n)])
            event = event_from(layers, tables, NO_FILTERS)
            for engine in range(2):
                candidates, _ = lst_core.run_engine(event, tables, engine, NO_FILTERS)
                layers_e = lst_core.ENGINE_LAYERS[engine]
                got = [(c["seed"], c["road"], c["ids"][layers_e["x"]], c["ids"][layers_e["y"]],
                        c["ka"], c["kb"], c["kc"]) for c in candidates]
                self.assertEqual(got, naive_triplets(event, tables, engine), f"trial {trial}")

    def test_positions_past_127_and_bins_outside(self):
        tables = lst_cases.flat_tables()
        eng = tables["eng"][0]
        eng["align"] = [{"ratio": 16384, "offset": -64, "reverse": 0},
                        {"ratio": 16384, "offset": 0, "reverse": 0}]
        # positions 126..129: only 126 and 127 exist
        eng["map"][0] = {"first_x": 126, "mask_x": 0xF, "first_y": 0, "mask_y": 1,
                         "neg": 0, "pos": 1}
        # first X position at bin -3, second at bin 0: KA is -3 in 9 bits
        eng["map"][1] = {"first_x": 61, "mask_x": 0b1001, "first_y": 0, "mask_y": 1,
                         "neg": 0, "pos": 1}
        event = event_from([[(62, 0), (63, 0), (0, 0)], [(0, 0)], [(0, 0)], [], [], []],
                           tables, NO_FILTERS)
        candidates, _ = lst_core.run_engine(event, tables, 0, NO_FILTERS)
        self.assertEqual([(c["road"], c["ids"][0], c["ka"]) for c in candidates],
                         [(0, 0, 62), (0, 1, 62), (1, 2, 509)])


class Arithmetic(unittest.TestCase):
    def test_rounding_and_saturation(self):
        coef = {"c_curv": 4096, "c_phi0": 0, "off_phi": 0, "c_z0": 2048, "c_tanl": 0, "off_z": 0}
        self.assertEqual(lst_core.predict(coef, [5, 0, 3, 0]), (5, 2))     # 1.5 rounds up
        self.assertEqual(lst_core.predict(coef, [5, 0, -3, 0]), (5, -1))   # -1.5 rounds up
        self.assertEqual(lst_core.sat(1 << 20, 18), 131071)
        self.assertEqual(lst_core.sat(-(1 << 20), 18), -131072)

    def test_seed_parameters_and_rz(self):
        tables = lst_cases.straight_tables()
        eng = tables["eng"][0]
        eng["rz_drx"], eng["rz_dry"], eng["rz_tol"] = 3, -2, 10
        build = dict(lst_core.BUILD_DEFAULT)
        # zs 5, zx 1, zy 4: |(4-5)*3 - (1-5)*(-2)| = 11 fails, zy 6 gives 5
        for zy, expect in ((4, 0), (6, 1)):
            event = event_from([[(20, 1)], [(5, zy)], [(25, 5)], [], [], []], tables)
            candidates, _ = lst_core.run_engine(event, tables, 0, build)
            self.assertEqual(len(candidates), expect)
        c = candidates[0]
        self.assertEqual(c["par"], [20 + 5 - 25, 20, 5, 6 - 1])

    def test_fit_accuracy_on_clean_tracks(self):
        tables, info = lst_cases._curved(7, lst_gen.PT_MAP)
        geo = info["geometry"]
        rng = np.random.default_rng(5)
        tracks = lst_gen.make_tracks(rng, geo, 3000, pt_low=2.0)
        phi, z = lst_gen.track_hits(geo, tracks)
        eng = tables["eng"][0]
        within = 0
        for t in range(3000):
            par = lst_gen.seed_parameters(eng, phi[2, t], phi[0, t], phi[1, t],
                                          z[2, t], z[0, t], z[1, t])
            eta = sum(1 for thr in tables["eta_thr"] if abs(par[3]) >= thr)
            coef = tables["fit_coef"][8 * eta + 7]
            ids = list(range(6))
            hit_phi = {layer: int(phi[layer, t]) for layer in range(6)}
            hit_z = {layer: int(z[layer, t]) for layer in range(6)}
            r = lst_core.fit_residuals(tables, ids, hit_phi, hit_z, par)
            fitted = [lst_core.sat(par[j] + ((sum(int(coef[j][i]) * r[i] for i in range(12))
                                              + 2048) >> 12), 18) for j in range(4)]
            ideal = lst_gen.double_fit(tables["fit"], 0x3F, hit_phi, hit_z)
            within += all(abs(f - d) <= 1 for f, d in zip(fitted, ideal))
        self.assertGreaterEqual(within / 3000, 0.999)


class Ingest(unittest.TestCase):
    def run_words(self, words, tables=None):
        tables = tables or lst_cases.straight_tables()
        return lst_core.ingest(words, [(1, tables)], lambda cycle: 0, 512)

    def test_tag_check_and_resynchronization(self):
        words = []
        t = 0
        for tag in (10, 75, 12, 200, 201):
            for layer in range(6):
                words.append((t, layer, header_word(tag), None))
                words.append((t + 1, layer, trailer_word(tag), None))
            t += 10
        events, stats = self.run_words(words)
        # 75 is 65 ahead and 200 is 188 ahead: both rejected, 201 follows 200
        self.assertEqual([e.tag for e in events], [10, 12, 201])
        self.assertEqual(stats["frame_drops"], 2 * 6 * 2)

    def test_tag_check_before_the_first_accept(self):
        # layer 6's first header 10 passes the tag check and is refused by
        # its buffer, owned by 12. Until the layer accepts a header, only one
        # more than its latest refused header passes: 116 and 11 fail, 12
        # joins and 13 follows it
        words = [(0, 0, header_word(12), None), (0, 1, header_word(12), None),
                 (1, 5, header_word(10), None), (2, 5, header_word(116), None),
                 (3, 5, header_word(11), None), (4, 5, header_word(12), None),
                 (5, 5, header_word(13), None)]
        events, stats = self.run_words(words)
        self.assertEqual([e.tag for e in events], [12, 13])
        self.assertEqual(events[0].header_layers, {0, 1, 5})
        self.assertEqual(events[1].header_layers, {5})
        self.assertEqual(stats["frame_drops"], 3)
        # the first header of a layer passes whatever the others did
        words = [(0, 0, header_word(12), None), (1, 5, header_word(99), None)]
        events, stats = self.run_words(words)
        self.assertEqual([e.tag for e in events], [12, 99])

    def buffer_words(self, tag, owner=200):
        # layers 1 and 3 open and join the owner, layer 2 sends its first header
        return [(0, 0, header_word(owner), None), (0, 2, header_word(owner), None),
                (5, 1, header_word(tag), None)]

    def test_buffer_rule_against_the_owner(self):
        # a header up to OLD behind the owning tag is refused, and one ahead
        # or far behind takes the buffer
        owner = 200
        for behind, takes in ((2, False), (lst_core.OLD, False), (lst_core.OLD + 2, True),
                              (118, True), (128, True), (130, True), (254, True)):
            tag = (owner - behind) % 256
            events, stats = self.run_words(self.buffer_words(tag, owner))
            self.assertEqual([e.tag for e in events], [owner, tag] if takes else [owner],
                             behind)
            self.assertEqual(events[0].cut_cycle, 5 if takes else None, behind)
            self.assertEqual(stats["use_checks"], [])
        for behind in range(256):
            self.assertEqual(lst_core.newer((owner - behind) % 256, owner),
                             not 0 <= behind <= lst_core.OLD, behind)
        self.assertFalse(lst_core.newer(250, 10))
        self.assertTrue(lst_core.newer(249, 10))

    def test_far_header_of_a_layer_in_the_owner(self):
        # layer 3 joined 49, which every layer filled. Its 30 fails the tag
        # check and 31 resynchronizes 18 behind 49: refused while 49 uses
        # its buffer, so only 50 is lost, and taken once 49 has left, so 50
        # and 51 are lost and 31 opens an extra event
        words = []
        for layer in range(6):
            words += lst_cases.link_words(49, layer, [(5, 0)], 0)
            for tag, start in ((50, 100), (51, 200), (52, 300), (53, 400)):
                if layer != 2 or tag != 50:
                    words += lst_cases.link_words(tag, layer, [(5, 0)], start)
        words += lst_cases.link_words(30, 2, [(5, 0)], 100)
        words += lst_cases.link_words(31, 2, [(5, 0)], 103)
        words = sorted(words, key=lambda w: (w[0], w[1]))
        tables = lst_cases.straight_tables()
        asked = []

        def in_use(used):
            def answer(event, cycle):
                asked.append((event.tag, cycle))
                return used
            return answer

        events, stats = lst_core.ingest(words, [(1, tables)], lambda cycle: 0, 512,
                                        in_use(True))
        self.assertEqual(asked, [(49, 103)])
        self.assertEqual([e.tag for e in events], [49, 50, 51, 52, 53])
        self.assertEqual([e.fill_cycle is not None for e in events],
                         [True, False, True, True, True])
        self.assertEqual(events[1].cut_cycle, 300)
        self.assertEqual(stats["use_checks"], [(103, events[0], True)])
        events, stats = lst_core.ingest(words, [(1, tables)], lambda cycle: 0, 512,
                                        in_use(False))
        self.assertEqual([e.tag for e in events], [49, 50, 31, 51, 52, 53])
        self.assertEqual([e.fill_cycle is not None for e in events],
                         [True, False, False, False, True, True])
        self.assertEqual([e.cut_cycle for e in events[1:4]], [300, 200, 400])
        # an owner not yet filled is taken without asking
        asked.clear()
        late = [w for w in words if w[:2] != (2, 5)]
        late = sorted([(w[0] + 10 if w[1] == 5 and 100 <= w[0] < 200 else w[0],) + w[1:]
                       for w in late], key=lambda w: (w[0], w[1]))
        events, _ = lst_core.ingest(late, [(1, tables)], lambda cycle: 0, 512, in_use(True))
        self.assertEqual(asked, [])
        self.assertEqual([e.tag for e in events][:3], [49, 50, 31])

    def test_unconfirmed_owner(self):
        # a corrupted first tag 108 on layer 2 between the 100 of layer 1 and
        # that of layers 3 to 6: each takes the buffer from the one before,
        # because only its opener joined it
        words = [(0, layer, header_word(108 if layer == 1 else 100), None)
                 for layer in range(6)]
        for n, tag in enumerate(range(101, 105)):
            words += [(100 * (n + 1), layer, header_word(tag), None) for layer in range(6)]
        words += [(100 * n + 2, layer, trailer_word(tag), None)
                  for n, tag in enumerate(range(100, 105)) for layer in range(6)]
        words[len(words) - 30 + 1] = (2, 1, trailer_word(108), None)
        events, stats = self.run_words(sorted(words, key=lambda w: (w[0], w[1])))
        self.assertEqual([e.tag for e in events], [100, 108, 100, 101, 102, 103, 104])
        self.assertEqual([e.cut_cycle for e in events[:4]], [0, 0, 200, 300])
        self.assertEqual(events[2].header_layers, {2, 3, 4, 5})
        self.assertEqual(events[3].header_layers, {0, 2, 3, 4, 5})
        self.assertEqual([e.fill_cycle is not None for e in events],
                         [False, False, False, False, True, True, True])
        # the corrupted tag on layer 1: layer 2 takes the buffer back
        words = [(0, layer, header_word(108 if layer == 0 else 100), None)
                 for layer in range(6)]
        events, _ = self.run_words(words)
        self.assertEqual([e.tag for e in events], [108, 100])
        self.assertEqual(events[0].cut_cycle, 0)
        self.assertEqual(events[1].header_layers, {1, 2, 3, 4, 5})
        # an owner opened by a first header and joined by another layer is
        # confirmed, and a header 2 behind it is refused
        words = [(0, 0, header_word(100), None), (0, 1, header_word(100), None),
                 (0, 2, header_word(98), None)]
        events, _ = self.run_words(words)
        self.assertEqual([e.tag for e in events], [100])

    def test_corrupted_first_tag(self):
        # 219 for 100 on layer 2 at reset: 101 takes its buffer and cuts it,
        # layer 2 resynchronizes on 102, and every event from 102 fills
        words = []
        for layer in range(6):
            words += lst_cases.link_words(219 if layer == 1 else 100, layer, [(5, 0)], 0)
            for n, tag in enumerate(range(101, 106)):
                words += lst_cases.link_words(tag, layer, [(5, 0)], 300 * (n + 1))
        events, stats = self.run_words(sorted(words, key=lambda w: (w[0], w[1])))
        self.assertEqual([e.tag for e in events], [100, 219, 101, 102, 103, 104, 105])
        self.assertEqual([e.cut_cycle for e in events[:3]], [600, 300, 900])
        self.assertEqual([e.fill_cycle is not None for e in events],
                         [False, False, False, True, True, True, True])
        self.assertEqual(stats["frame_drops"], 3)

    def test_owners_left_before_a_long_outage(self):
        # after 130 tags without a word the first tag fails the tag check
        # and the next takes the buffer of a long-gone owner at once
        words = []
        for n, tag in enumerate((40, 41, 176, 177, 178)):
            for layer in range(6):
                words += lst_cases.link_words(tag, layer, [(5, 0)], 216 * n)
        events, stats = self.run_words(sorted(words, key=lambda w: (w[0], w[1])))
        self.assertEqual([e.tag for e in events], [40, 41, 177, 178])
        self.assertTrue(all(e.fill_cycle is not None for e in events))
        self.assertEqual(stats["frame_drops"], 6 * 3)
        # within OLD of the owners the returning tags stay refused
        words = []
        for n, tag in enumerate((40, 41, 30, 31, 32)):
            for layer in range(6):
                words += lst_cases.link_words(tag, layer, [(5, 0)], 216 * n)
        events, _ = self.run_words(sorted(words, key=lambda w: (w[0], w[1])))
        self.assertEqual([e.tag for e in events], [40, 41])

    def test_truncation_and_window(self):
        hits = [(5, 0)] * 129 + [(600, 0)]
        words = lst_cases.layer_event(3, [hits, [], [], [], [], []], 0)
        events, stats = self.run_words(words)
        self.assertEqual(len(events[0].hits[0]), 128)
        self.assertEqual(events[0].truncated, [1, 0, 0, 0, 0, 0])
        self.assertEqual(stats["window_drops"], 1)

    def test_malformed_and_cut_before_start(self):
        words = lst_cases.layer_event(1, [[(5, 0)]] * 6, 0)
        words = [w if not (w[1] == 1 and w[2] >> 62 == 0) else (w[0], 1, hit_word(2, 5, 0), None)
                 for w in words]
        # tag 3 arrives on layer 1 while tag 1 still misses layer 6's trailer
        late = lst_cases.layer_event(3, [[]] * 6, 100)
        words = [w for w in words if not (w[1] == 5 and w[2] >> 62 == 2)] + late
        words.append((200, 5, trailer_word(1), None))
        events, _ = self.run_words(sorted(words, key=lambda w: (w[0], w[1])))
        self.assertTrue(events[0].malformed)
        # layer 6 closes 1 on its header of 3, after 3 took the buffer on
        # layer 1, so that close does not count
        self.assertEqual(events[0].malformed_layers, [0, 1, 0, 0, 0, 0])
        self.assertIsNone(events[0].fill_cycle)
        self.assertEqual(events[0].cut_cycle, 100)

    def test_headers_of_one_cycle_in_layer_order(self):
        words = []
        for layer in range(6):
            words += [(0, layer, header_word(1), None), (1, layer, trailer_word(1), None)]
        # tag 5 on layer 1 and tag 3 on layers 2 to 6 in one cycle, both buffer 1
        words.append((10, 0, header_word(5), None))
        for layer in range(1, 6):
            words += [(10, layer, header_word(3), None), (11, layer, trailer_word(3), None)]
        events, stats = self.run_words(sorted(words, key=lambda w: (w[0], w[1])))
        self.assertEqual([e.tag for e in events], [1, 5])
        self.assertEqual(stats["frame_drops"], 10)
        # the older tag on layer 1 and the newer on layer 2: the newer cuts it
        words = [(0, 0, header_word(3), None), (0, 1, header_word(5), None)]
        events, _ = self.run_words(words)
        self.assertEqual([e.tag for e in events], [3, 5])
        self.assertEqual(events[0].cut_cycle, 0)

    def test_close_after_a_newer_tag_took_the_buffer(self):
        words = [(0, layer, header_word(42), None) for layer in range(6)]
        words += [(5, layer, trailer_word(42), None) for layer in (0, 2, 3, 4, 5)]
        # layer 3 skips to 46, which cuts 42, then layer 2 closes 42 on 46
        words += [(20, 2, header_word(46), None), (26, 1, header_word(46), None)]
        events, _ = self.run_words(sorted(words, key=lambda w: (w[0], w[1])))
        self.assertEqual([e.tag for e in events], [42, 46])
        self.assertEqual(events[0].cut_cycle, 20)
        self.assertFalse(events[0].malformed)
        self.assertIsNone(events[0].fill_cycle)

    def test_last_place_kept_for_the_oldest_buffer(self):
        # 1 never fills, and 2 and 4 wait behind it. 6 and 8 would take the
        # last place without cutting 1, and 9 (one after the rejected 8)
        # takes the buffer of 1
        words = [(10 * n, 0, header_word(tag), None) for n, tag in enumerate((1, 2, 4, 6, 8, 9))]
        events, stats = self.run_words(words)
        self.assertEqual([e.tag for e in events], [1, 2, 4, 9])
        self.assertEqual(stats["frame_drops"], 2)
        self.assertEqual([e.cut_cycle for e in events], [50, 20, None, None])

    def test_last_place_with_heads_of_the_same_cycle(self):
        # 10 opened first in the cycle is the oldest waiting event: 15 would
        # take the last place, 14 cuts 10, and 17 would open a fifth
        words = [(0, layer, header_word(tag), None)
                 for layer, tag in enumerate((10, 11, 13, 15, 14, 17))]
        events, stats = self.run_words(words)
        self.assertEqual([e.tag for e in events], [10, 11, 13, 14])
        self.assertEqual(stats["frame_drops"], 2)
        self.assertEqual(events[0].cut_cycle, 0)

    def test_last_place_open_after_a_cut(self):
        # 10 waits unfilled with 11 behind it; in one cycle 12 cuts 10, so
        # 13 may take the last place although 10 is still the oldest
        words = [(0, 0, header_word(10), None), (0, 1, header_word(11), None),
                 (9, 0, header_word(12), None), (9, 1, header_word(13), None),
                 (9, 2, header_word(15), None)]
        events, stats = self.run_words(words)
        self.assertEqual([e.tag for e in events], [10, 11, 12, 13])
        self.assertEqual([e.cut_cycle for e in events], [9, 9, None, None])
        # 15 in the same cycle would open a fifth
        self.assertEqual(stats["frame_drops"], 1)

    def test_header_of_a_taken_event_again(self):
        # layer 1 falls behind to 39, resynchronizes on 40 and meets the
        # event 40 that it has already joined
        words = []
        for layer in range(6):
            words += lst_cases.link_words(40, layer, [(5, 0)], 0)
            words += lst_cases.link_words(41, layer, [(5, 0)], 100)
        words += [(200, 0, header_word(39), None), (201, 0, header_word(40), None),
                  (202, 0, hit_word(40, 5, 0), None), (203, 0, trailer_word(40), None)]
        events, stats = self.run_words(sorted(words, key=lambda w: (w[0], w[1])))
        self.assertEqual([e.tag for e in events], [40, 41])
        self.assertEqual([len(e.hits[0]) for e in events], [1, 1])
        self.assertEqual(stats["frame_drops"], 4)

    def test_header_of_an_older_version(self):
        # every layer takes 60, all but layer 3 take 61, and layer 3 opens 62
        # with version 2; its later header of 61 (version 1) is refused
        words = []
        for layer in range(6):
            words += lst_cases.link_words(60, layer, [(5, 0)], 0)
            if layer != 2:
                words += lst_cases.link_words(61, layer, [(5, 0)], 300)
                words += lst_cases.link_words(62, layer, [(5, 0)], 800)
        words += lst_cases.link_words(62, 2, [(5, 0)], 600)
        words += [(650, 2, header_word(60), None)] + lst_cases.link_words(61, 2, [(5, 0)], 700)
        words = sorted(words, key=lambda w: (w[0], w[1]))
        tables = lst_cases.straight_tables()
        # refused whatever the distance of the version numbers
        for newer in (2, 129, 201, 0):
            versions = [(1, tables), (newer, tables)]
            events, stats = lst_core.ingest(words, versions, lambda cycle: int(cycle >= 600),
                                            512)
            self.assertEqual([(e.tag, e.version) for e in events], [(60, 0), (61, 0), (62, 1)])
            self.assertEqual(stats["version_rejects"], 1, newer)
            self.assertIsNone(events[1].fill_cycle)
            self.assertEqual(events[1].layer_state[2], None)
        # in one version the same header joins
        events, stats = lst_core.ingest(words, versions, lambda cycle: 0, 512)
        self.assertEqual(stats["version_rejects"], 0)
        self.assertIsNotNone(events[1].fill_cycle)

    def test_layer_holds_the_owner_at_the_end_of_the_cycle(self):
        # every layer takes 39 and 40, layers 2 to 6 take 41; in one cycle
        # layer 1 joins 40 late and layer 2 opens 42 with the new version,
        # which cuts 40, so layer 1 holds 42's tables and its header of 41,
        # opened earlier under the old version, is refused
        words = []
        for layer in range(6):
            words += lst_cases.link_words(39, layer, [(5, 0)], 0)
            if layer:
                words += lst_cases.link_words(40, layer, [(5, 0)], 300, gap=200)
                words += lst_cases.link_words(41, layer, [(5, 0)], 600)
            if layer > 1:
                words += lst_cases.link_words(42, layer, [(5, 0)], 1100)
        words += [(700, 0, header_word(40), None), (700, 1, header_word(42), None),
                  (701, 1, trailer_word(42), None)]
        words += lst_cases.link_words(41, 0, [(5, 0)], 710)
        words = sorted(words, key=lambda w: (w[0], w[1]))
        tables = lst_cases.straight_tables()
        versions = [(1, tables), (2, tables)]
        events, stats = lst_core.ingest(words, versions, lambda cycle: int(cycle >= 700), 512)
        self.assertEqual([(e.tag, e.version) for e in events],
                         [(39, 0), (40, 0), (41, 0), (42, 1)])
        self.assertEqual(events[1].cut_cycle, 700)
        self.assertEqual(stats["version_rejects"], 1)
        self.assertIsNone(events[2].layer_state[0])
        # with one version the header of 41 joins
        events, stats = lst_core.ingest(words, versions, lambda cycle: 0, 512)
        self.assertEqual(stats["version_rejects"], 0)
        self.assertEqual(events[2].layer_state[0], "trailer")

    def test_headers_after_many_commits(self):
        # 400 commits bind between 60 and 61, which layer 1 opens; layer 2
        # joins it in the same cycle and layer 3 one cycle later, and no
        # layer is refused although 145 is 112 behind 1 (mod 256)
        words = []
        for layer in range(6):
            words += lst_cases.link_words(60, layer, [(5, 0)], 0)
            words += lst_cases.link_words(61, layer, [(5, 0)], 1000 + min(layer, 2) // 2
                                          + 5 * max(layer - 2, 0))
        words = sorted(words, key=lambda w: (w[0], w[1]))
        tables = lst_cases.straight_tables()
        versions = [(1, tables)] + [((1 + n) & 0xFF, tables) for n in range(1, 401)]
        events, stats = lst_core.ingest(words, versions,
                                        lambda cycle: 400 if cycle >= 900 else 0, 512)
        self.assertEqual([(e.tag, e.first_header, e.version) for e in events],
                         [(60, 0, 0), (61, 1000, 400)])
        self.assertEqual(versions[400][0], 145)
        self.assertEqual(stats["version_rejects"], 0)
        self.assertEqual(stats["frame_drops"], 0)
        self.assertIsNotNone(events[1].fill_cycle)

    def test_fifth_event_by_timing_is_uncertain(self):
        # layer 1 alone sends headers of 1 to 5 in consecutive cycles: 3 and
        # 4 cut 1 and 2, and whether those two have started by the header of
        # 5 is timing
        words = [(n, 0, header_word(n + 1), None) for n in range(5)]
        stimulus = {"ops": [], "hits": words}
        with self.assertRaises(lst_model.Uncertain):
            lst_model.run_model(stimulus, dict(lst_core.BUILD_DEFAULT))
        # with 5 two cycles later the first cut event has surely started
        stimulus["hits"] = words[:4] + [(6, 0, header_word(5), None)]
        model = lst_model.run_model(stimulus, dict(lst_core.BUILD_DEFAULT))
        self.assertEqual(len(model["events"]), 5)

class CommitBinding(unittest.TestCase):
    def test_commit_in_the_cycle_of_a_first_header(self):
        stimulus = lst_cases.build_case({"kind": "commit_exact", "events": 4, "spacing": 800,
                                         "commits": {"1": {"offset": -1}, "2": {"offset": 0}}})
        model = lst_model.run_model(stimulus, lst_core.BUILD_DEFAULT)
        # the commit one cycle before event 1 binds to it, the one in event
        # 2's header cycle binds to event 3
        self.assertEqual([r.version for r in model["results"]], [1, 2, 2, 3])

    @staticmethod
    def versions_of(words, ops):
        words = sorted(words, key=lambda w: (w[0], w[1]))
        tables = lst_cases.straight_tables()
        ops = lst_gen.program_ops(tables, None) + ops
        model = lst_model.run_model({"ops": ops, "hits": words, "commit_exact": True},
                                    lst_core.BUILD_DEFAULT)
        return model, {r.event.tag: r.version for r in model["results"]}

    @staticmethod
    def commit(cycle):
        return {"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": cycle}

    def lost_event(self, resync=False):
        """Every layer takes 40, layer 1 loses 41 and sends 42 before the
        other layers send 41, then 42 and 43 follow on every layer."""
        track = [[(27, 0)], [(3, 0)], [(30, 0)], [], [], []]
        words = []
        for layer in range(6):
            words += lst_cases.link_words(40, layer, track[layer], 0)
            words += lst_cases.link_words(43, layer, track[layer], 900)
            if layer:
                words += lst_cases.link_words(41, layer, track[layer], 300)
                words += lst_cases.link_words(42, layer, track[layer], 600)
        words += lst_cases.link_words(42, 0, track[0], 200)
        if resync:
            words.append((320, 0, header_word(40), None))
            words += lst_cases.link_words(41, 0, track[0], 321)
        return words

    def test_commit_after_an_early_header(self):
        # 41 opens behind 42, which owns the other buffer, so the commit
        # waits for 43
        for cycle in (250, 300):
            model, versions = self.versions_of(self.lost_event(), [self.commit(cycle)])
            self.assertEqual([r.event.tag for r in model["results"]], [40, 42, 41, 43])
            self.assertEqual(versions, {40: 1, 42: 1, 41: 1, 43: 2}, cycle)
            self.assertEqual(model["results"][2].tracks, [])
        # before the early header it binds to 42, and 41 follows
        _, versions = self.versions_of(self.lost_event(), [self.commit(150)])
        self.assertEqual(versions, {40: 1, 42: 2, 41: 2, 43: 2})

    def test_commit_after_an_early_header_with_resync(self):
        model, versions = self.versions_of(self.lost_event(resync=True), [self.commit(250)])
        self.assertEqual(versions, {40: 1, 42: 1, 41: 1, 43: 2})
        self.assertEqual(len(model["results"][2].tracks), 1)
        self.assertEqual(model["ingest"]["frame_drops"], 1)

    def test_older_version_refused_after_a_resync(self):
        # layer 3 loses 61 and opens 62, to which the commit binds, then
        # resynchronizes on 60 and 61: its 61 is refused, so 61 waits
        # unfilled until 63 cuts it
        track = [[(27, 0)], [(3, 0)], [(30, 0)], [], [], []]
        words = []
        for layer in range(6):
            words += lst_cases.link_words(60, layer, track[layer], 0)
            words += lst_cases.link_words(63, layer, track[layer], 1100)
            if layer != 2:
                words += lst_cases.link_words(61, layer, track[layer], 300)
                words += lst_cases.link_words(62, layer, track[layer], 800)
        words += lst_cases.link_words(62, 2, track[2], 600)
        words += [(650, 2, header_word(60), None)] + lst_cases.link_words(61, 2, track[2], 700)
        model, versions = self.versions_of(words, [self.commit(500)])
        self.assertEqual(versions, {60: 1, 61: 1, 62: 2, 63: 2})
        self.assertEqual(model["ingest"]["version_rejects"], 1)
        cut = model["results"][1]
        self.assertEqual((cut.event.tag, cut.cut, cut.tracks), (61, True, []))
        self.assertEqual(len(model["results"][2].tracks), 1)

    def test_protection_until_every_layer_switched(self):
        # layer 1 opens 62 while 61 waits for the other layers, and layer 6
        # loses 62 to 64 and switches only on its header of 65
        words = []
        for layer in range(6):
            gap = 1 if layer == 0 else 300
            words += lst_cases.link_words(60, layer, [(5, 0)], 0)
            words += lst_cases.link_words(61, layer, [(5, 0)], 480, gap=gap)
            if layer != 5:
                for n, tag in enumerate((62, 63, 64)):
                    words += lst_cases.link_words(tag, layer, [(5, 0)], 500 + gap + 300 * n)
        words += lst_cases.link_words(65, 5, [(5, 0)], 5000)
        write = {"op": "W", "addr": lst_regs.DUP_N, "data": 5}
        ops = [self.commit(500), dict(write, cycle=3000), dict(write, cycle=5100)]
        model, versions = self.versions_of(words, ops)
        self.assertEqual(versions[62], 2)
        self.assertTrue(model["results"][2].cut)
        self.assertEqual(model["reg_lines"][-2:], ["@3000 WE 03D4 00000005",
                                                   "@5100 W 03D4 00000005"])
        # at the header of 65 the block may not have switched yet
        with self.assertRaises(lst_model.Uncertain):
            self.versions_of(words, [self.commit(500), dict(write, cycle=5005)])
        # bound to 62 and still protected: no longer pending, new version
        status = {"op": "R", "addr": lst_regs.STATUS, "cycle": 3000}
        model, _ = self.versions_of(words, [self.commit(500), status])
        self.assertEqual(model["reg_lines"][-1], "@3000 R 000C 0000020A")

    def test_protection_ends_with_a_late_join(self):
        # layers 2 to 6 take 40 and 41 while layer 1 stays on 39, and the
        # commit is pending; layer 1 joins 40 in the cycle in which layer 2
        # takes its buffer with 42, to which the commit binds, and sends no
        # header after it. Layer 1 holds 42's tables, so the protection ends
        # once 42 has left, although layer 1 never accepts a header of 42.
        words = []
        for layer in range(6):
            words += lst_cases.link_words(39, layer, [(5, 0)], 0)
            if layer:
                words += lst_cases.link_words(40, layer, [(5, 0)], 100)
                words += lst_cases.link_words(41, layer, [(5, 0)], 300)
                words += lst_cases.link_words(42, layer, [(5, 0)], 500 if layer == 1 else 600)
                words += lst_cases.link_words(43, layer, [(5, 0)], 800)
                words.append((1100, layer, header_word(44), None))
        words += [(500, 0, header_word(40), None), (501, 0, trailer_word(40), None)]
        status = {"op": "R", "addr": lst_regs.STATUS, "cycle": 3000}
        write = {"op": "W", "addr": lst_regs.ing_addr(0, "shift"), "data": 1, "cycle": 3010}
        model, versions = self.versions_of(words, [self.commit(400), status, write])
        self.assertEqual(versions, {39: 1, 40: 1, 41: 1, 42: 2, 43: 2})
        self.assertEqual([r.cut for r in model["results"]], [False, True, True, True, False])
        self.assertEqual(model["reg_lines"][-2:], ["@3000 R 000C 00000208",
                                                   "@3010 W 0208 00000001"])

    def test_status_while_pending(self):
        # the commit at 250 binds to 43 at cycle 900: pending before it,
        # with the old version
        status = {"op": "R", "addr": lst_regs.STATUS}
        for cycle, shown in ((400, "0000010B"), (890, None), (905, None)):
            ops = [self.commit(250), dict(status, cycle=cycle)]
            if shown is None:
                with self.assertRaises(lst_model.Uncertain):
                    self.versions_of(self.lost_event(), ops)
            else:
                model, _ = self.versions_of(self.lost_event(), ops)
                self.assertEqual(model["reg_lines"][-1], f"@{cycle} R 000C {shown}")
        # bit 3 keeps the old bank until a bank swap binds
        swap = dict(self.commit(250), data=3)
        model, _ = self.versions_of(self.lost_event(), [swap, dict(status, cycle=400)])
        self.assertEqual(model["reg_lines"][-1], "@400 R 000C 0000010B")

    def test_idle_rule(self):
        # pending while 40 is in flight; once it has left, the shadow is free
        words = []
        for layer in range(6):
            words += lst_cases.link_words(40, layer, [(5, 0)], 0, gap=20)
            words += lst_cases.link_words(41, layer, [(5, 0)], 3000)
        ops = [self.commit(10),
               {"op": "R", "addr": lst_regs.STATUS, "cycle": 1000},
               {"op": "W", "addr": lst_regs.DUP_N, "data": 5, "cycle": 1010},
               self.commit(1020)]
        model, versions = self.versions_of(words, ops)
        self.assertEqual(versions, {40: 1, 41: 3})
        self.assertEqual(model["reg_lines"][-3:], ["@1000 R 000C 00000208",
                                                   "@1010 W 03D4 00000005",
                                                   "@1020 W 0010 00000001"])
        # still in flight: refused
        ops[1:] = [{"op": "W", "addr": lst_regs.DUP_N, "data": 5, "cycle": 12}]
        model, versions = self.versions_of(words, ops)
        self.assertEqual(model["reg_lines"][-1], "@12 WE 03D4 00000005")
        self.assertEqual(versions, {40: 1, 41: 2})

    def test_header_in_the_commit_cycle(self):
        words = []
        for layer in range(6):
            words += lst_cases.link_words(40, layer, [], 0)
        words.append((500, 3, header_word(200), None))
        words.sort(key=lambda w: (w[0], w[1]))
        tables = lst_cases.straight_tables()
        events, stream = lst_core.ingest(words, [(1, tables)], lambda cycle: 0, 512)
        model = lst_model.run_model({"ops": [], "hits": words}, lst_core.BUILD_DEFAULT)
        results = model["results"]
        # nothing in flight: at once, or in the next cycle after a rejected header
        self.assertEqual(lst_model.commit_binding(499, events, results, stream),
                         (None, None, (499, 499)))
        self.assertEqual(lst_model.commit_binding(500, events, results, stream),
                         (None, None, (501, 501)))

    def test_owner_that_may_be_freed(self):
        owner = lst_core.Event(40, 0, 0)
        opened = lst_core.Event(39, 100, 0)
        opening = {"cycle": 100, "events": [opened], "owners": [owner, None]}
        self.assertFalse(lst_model.tag_ahead(opening))
        owner.all_headers_cycle = 50
        self.assertIsNone(lst_model.tag_ahead(opening))
        opened.tag = 41
        self.assertTrue(lst_model.tag_ahead(opening))
        # a tag more than OLD behind an owner is newer than it
        opened.tag = (40 - lst_core.OLD - 1) % 256
        self.assertTrue(lst_model.tag_ahead(opening))
        opened.tag = 40 + 129
        self.assertTrue(lst_model.tag_ahead(opening))
        owner.all_headers_cycle = None
        opened.tag = 40 - lst_core.OLD
        self.assertFalse(lst_model.tag_ahead(opening))

    def test_window_after_an_unprocessed_event(self):
        # 40 is malformed on layer 2 and leaves duplicate removal at least
        # 8 cycles after its fill, at most the model's bound after it
        words = []
        for layer in range(6):
            words += lst_cases.link_words(40, layer, [(5, 0)], 0)
            words += lst_cases.link_words(41, layer, [(5, 0)], 3000)
        words = [w if w[:2] != (1, 1) else (1, 1, hit_word(7, 5, 0), None) for w in words]
        write = {"op": "W", "addr": lst_regs.DUP_N, "data": 5}
        model, _ = self.versions_of(words, [self.commit(2), dict(write, cycle=6)])
        self.assertTrue(model["results"][0].event.malformed)
        self.assertEqual(model["reg_lines"][-1], "@6 WE 03D4 00000005")
        with self.assertRaises(lst_model.Uncertain):
            self.versions_of(words, [self.commit(20), dict(write, cycle=30)])
        model, versions = self.versions_of(words, [self.commit(20), dict(write, cycle=400)])
        self.assertEqual(model["reg_lines"][-1], "@400 W 03D4 00000005")
        self.assertEqual(versions, {40: 1, 41: 2})


class CounterTiming(unittest.TestCase):
    def test_frame_drop_reads_and_clears(self):
        drops = [100, 200, 201, 202]
        # counted three cycles after the drop, read as in the cycle before access
        self.assertEqual(lst_model.frame_drop_total(drops, [], 104), 0)
        self.assertEqual(lst_model.frame_drop_total(drops, [], 105), 1)
        # a clear in the update cycle of the drop at 200 wins over it
        self.assertEqual(lst_model.frame_drop_total(drops, [203], 212), 2)
        self.assertEqual(lst_model.frame_drop_total(drops, [203], 204), 1)


class DuplicateRemoval(unittest.TestCase):
    def candidate(self, engine, seed, chi2, hits, item=0):
        ids = [None] * 6
        for layer, hit_id in hits:
            ids[layer] = hit_id
        return {"engine": engine, "seed": seed, "item": item, "chi2": chi2, "ids": ids}

    def test_only_kept_candidates_discard(self):
        # P and Q share nothing; M takes three hits from each
        p = self.candidate(0, 0, 2, [(0, 1), (1, 1), (2, 1), (3, 1), (4, 1), (5, 1)])
        m = self.candidate(0, 1, 5, [(0, 1), (1, 1), (2, 1), (3, 2), (4, 2), (5, 2)])
        q = self.candidate(0, 2, 6, [(0, 2), (1, 2), (2, 2), (3, 2), (4, 2), (5, 2)])
        kept = lst_core.select_tracks(([p, m, q], []), (3, 0), 3, lst_core.BUILD_DEFAULT)
        self.assertEqual(kept, [p, q])

    def test_tie_and_order_and_prefix(self):
        a = self.candidate(1, 0, 4, [(0, 1), (1, 1), (2, 1)])
        b = self.candidate(0, 5, 4, [(0, 1), (1, 1), (2, 1)])
        c = self.candidate(0, 7, 1, [(0, 3), (1, 3), (2, 3)])
        # equal chi-square: engine A comes first in output order and wins
        kept = lst_core.select_tracks(([b, c], [a]), (8, 1), 3, lst_core.BUILD_DEFAULT)
        self.assertEqual(kept, [b, c])
        kept = lst_core.select_tracks(([b, c], [a]), (6, 1), 3, lst_core.BUILD_DEFAULT)
        self.assertEqual(kept, [b])
        kept = lst_core.select_tracks(([b, c], [a]), (8, 1), 7, lst_core.BUILD_DEFAULT)
        self.assertEqual(kept, [b, c, a])

    def test_item_number_orders_a_seed_hit(self):
        # items 0 to 3 of one seed hit, all tied, in every arrival order
        hits = [(0, 1), (1, 1), (2, 1)]
        items = [self.candidate(0, 2, 3, hits + [(3, n)], item=n) for n in range(4)]
        other = self.candidate(0, 1, 3, [(0, 5), (1, 5), (2, 5)])
        rng = np.random.default_rng(3)
        for _ in range(6):
            arrived = [items[n] for n in rng.permutation(4)] + [other]
            for build in (lst_core.BUILD_DEFAULT, NO_FILTERS):
                kept = lst_core.select_tracks((arrived, []), (3, 0), 3, build)
                expected = [other, items[0]] if build["dedup"] else [other] + items
                self.assertEqual(kept, expected)


class Registers(unittest.TestCase):
    def test_round_trip(self):
        tables, _ = lst_cases._curved(7, lst_gen.PT_MAP)
        regs = lst_regs.RegisterModel(lst_core.BUILD_DEFAULT)
        for op in lst_gen.program_ops(tables, None, check_reads=False):
            self.assertEqual(regs.write(op["addr"], op["data"]) if op["op"] == "W" else 0, 0)
        decoded = regs.tables()
        for key in ("ing", "fit", "eng", "chi_shift", "chi_cut", "eta_thr", "dup_n"):
            self.assertEqual(decoded[key], {k: v for k, v in tables.items()}[key], key)
        self.assertTrue((decoded["fit_coef"] == tables["fit_coef"]).all())
        self.assertEqual(regs.status_value(), 1 << 8 | 1 << 3)

    def test_protection_and_refusals(self):
        regs = lst_regs.RegisterModel(lst_core.BUILD_DEFAULT)
        self.assertEqual(regs.write(lst_regs.ID, 0), 1)
        self.assertEqual(regs.write(0x0020, 0), 1)
        self.assertEqual(regs.write(lst_regs.DUP_N, 0xFF, strobe=0x7), 1)
        self.assertEqual(regs.write(lst_regs.DUP_N, 0xFF), 0)
        self.assertEqual(regs.read(lst_regs.DUP_N), (0, 7))
        regs.protected = True
        self.assertEqual(regs.write(lst_regs.DUP_N, 1), 1)
        self.assertEqual(regs.write(lst_regs.COMMIT, 1), 1)
        self.assertEqual(regs.write(lst_regs.SCRATCH, 1), 0)
        self.assertEqual(regs.write(lst_regs.FIT_CMD, 2), 1)

    def test_options_and_busy_command(self):
        ops = [{"op": "W", "addr": lst_regs.FIT_CMD, "data": 5 | 1 << 8 | 1 << 16},
               {"op": "R", "addr": lst_regs.FIT_CMD, "idle": 4, "prot": 5},
               {"op": "W", "addr": lst_regs.SCRATCH, "data": 1, "strb": 0x7}]
        lines = lst_model.run_ops(ops, lst_core.BUILD_DEFAULT)[0]
        self.assertEqual(lines[1:], ["R 0018 00000105 prot=5 idle=4",
                                     "WE 0014 00000001 strb=7"])
        # idle cycles move the access phase one cycle each
        lines = lst_model.run_ops(ops[:1] + [{"op": "R", "addr": lst_regs.FIT_CMD, "idle": 3}],
                                  lst_core.BUILD_DEFAULT)[0]
        self.assertEqual(lines[-1], "R 0018 80000105 idle=3")
        lines = lst_model.run_ops(ops[:1] + [{"op": "W", "addr": lst_regs.FIT_STAGE, "data": 0}],
                                  lst_core.BUILD_DEFAULT)[0]
        self.assertEqual(lines[-1], "WE 0400 00000000")

    @staticmethod
    def after_command(data, build=lst_core.BUILD_DEFAULT):
        regs = lst_regs.RegisterModel(build)
        for i in range(lst_regs.FIT_RESIDUALS):
            regs.write(lst_regs.FIT_STAGE + 4 * i, 0x100 + i, at=-10 + i)
        regs.write(lst_regs.FIT_CMD, 7 | 2 << 8 | 1 << 16, at=-20)
        regs.command_at = None
        for i in range(lst_regs.FIT_RESIDUALS):
            regs.write(lst_regs.FIT_STAGE + 4 * i, 0x200 + i, at=-10 + i)
        regs.write(lst_regs.FIT_CMD, data, at=0)
        return regs

    def test_busy_refusals_by_cycle(self):
        # cycle 0 is the command's access phase; busy refuses in 1 to 4
        for command in (1 << 16, 1 << 17):
            for since in range(1, 9):
                refused = int(since <= lst_regs.BUSY_CYCLES)
                for addr, data in ((lst_regs.COMMIT, 3), (lst_regs.FIT_STAGE + 8, 5),
                                   (lst_regs.FIT_CMD, 9 | 1 << 16), (lst_regs.FIT_CMD, 9),
                                   (lst_regs.FIT_CMD, 9 | 1 << 17)):
                    regs = self.after_command(command)
                    self.assertEqual(regs.write(addr, data, at=since), refused,
                                     (command, since, hex(addr), data))
                regs = self.after_command(command)
                self.assertEqual(regs.write(lst_regs.SCRATCH, 1, at=since), 0)
                self.assertEqual(regs.write(lst_regs.DUP_N, 1, at=since), 0)
        # a refused command starts no busy of its own
        regs = self.after_command(1 << 16)
        self.assertEqual(regs.write(lst_regs.FIT_CMD, 1 << 16, at=3), 1)
        self.assertEqual(regs.write(lst_regs.COMMIT, 1, at=5), 0)
        # a write with no row bit is no command
        regs = self.after_command(3)
        self.assertEqual(regs.write(lst_regs.COMMIT, 1, at=2), 0)
        # nor is one with both bits, which is refused
        regs = self.after_command(3 << 16)
        self.assertEqual(regs.write(lst_regs.COMMIT, 1, at=2), 0)

    def test_busy_reads_by_cycle(self):
        # a read returns the value of the cycle before its access phase
        for since in range(2, 10):
            busy = int(2 <= since <= lst_regs.BUSY_CYCLES + 1)
            regs = self.after_command(0x3F | 3 << 8 | 1 << 17)
            self.assertEqual(regs.read(lst_regs.FIT_CMD, at=since), (0, 0x33F | busy << 31))
            self.assertEqual(regs.read(lst_regs.STATUS, at=since), (0, busy << 2))

    def test_row_read_loads_the_staging_words_after_busy(self):
        for build in (lst_core.BUILD_DEFAULT, lst_core.BUILDS["minimal"]):
            row = [0x100 + i if build["fit"] else 0 for i in range(lst_regs.FIT_RESIDUALS)]
            old = [0x200 + i for i in range(lst_regs.FIT_RESIDUALS)]
            for since in range(2, 9):
                regs = self.after_command(7 | 2 << 8 | 1 << 17, build)
                words = [regs.read(lst_regs.FIT_STAGE + 4 * i, at=since + 2 * i)[1]
                         for i in range(lst_regs.FIT_RESIDUALS)]
                expect = [old[i] if since + 2 * i <= 5 else row[i]
                          for i in range(lst_regs.FIT_RESIDUALS)]
                self.assertEqual(words, expect, (build["name"], since))
            # a write in cycle 5 acts after the load
            regs = self.after_command(7 | 2 << 8 | 1 << 17, build)
            self.assertEqual(regs.write(lst_regs.FIT_STAGE + 4, 0x3FFFF, at=5), 0)
            self.assertEqual(regs.read(lst_regs.FIT_STAGE + 4, at=7), (0, 0x3FFFF))
            self.assertEqual(regs.read(lst_regs.FIT_STAGE, at=9), (0, row[0]))

    def test_commit_while_busy(self):
        command = {"op": "W", "addr": lst_regs.FIT_CMD, "data": 5 | 1 << 16}
        scratch = {"op": "R", "addr": lst_regs.SCRATCH}
        for data in (0x1, 0x3, 0x0):
            commit = {"op": "W", "addr": lst_regs.COMMIT, "data": data}
            # in the next two accesses back to back, in cycles 2 and 4
            for before in ([], [scratch]):
                lines, versions, _, _ = lst_model.run_ops([command] + before + [commit],
                                                          lst_core.BUILD_DEFAULT)
                self.assertEqual(lines[-1], f"WE 0010 {data:08X}")
                self.assertEqual(len(versions), 1)
            # in the stream: refused up to cycle 4 after the command, taken from 5
            for cycle in (101, 102, 104, 105, 107):
                lines, versions, _, _ = in_quiet_stream([dict(command, cycle=100),
                                                         dict(commit, cycle=cycle)])
                refused = cycle <= 104
                self.assertEqual(lines[-1], f"@{cycle} {'WE' if refused else 'W'} 0010 "
                                            f"{data:08X}")
                self.assertEqual(len(versions), 1 + int(data & 1 and not refused))
        # taken in the third access, and with idle cycles in the second
        commit = {"op": "W", "addr": lst_regs.COMMIT, "data": 0x3}
        lines, versions, _, _ = lst_model.run_ops([command, scratch, scratch, commit],
                                                  lst_core.BUILD_DEFAULT)
        self.assertEqual(lines[-1], "W 0010 00000003")
        self.assertEqual(len(versions), 2)
        for idle, taken in ((2, False), (3, True)):
            lines, versions, _, _ = lst_model.run_ops(
                [command, dict(commit, idle=idle), {"op": "R", "addr": lst_regs.STATUS}],
                lst_core.BUILD_DEFAULT)
            self.assertEqual(lines[-1], "R 000C 00000108" if taken else "R 000C 00000000")
        # refused while the shadow is protected, busy or not
        regs = lst_regs.RegisterModel(lst_core.BUILD_DEFAULT)
        regs.write(lst_regs.FIT_CMD, 5 | 1 << 16, at=0)
        regs.protected = True
        self.assertEqual(regs.write(lst_regs.COMMIT, 1, at=9), 1)
        self.assertEqual(regs.write(lst_regs.FIT_STAGE, 1, at=11), 1)

    def test_stream_ops_that_start_late(self):
        # a stream op placed less than 2 cycles after the one before starts
        # late, and the first has its access phase in cycle 1 at the earliest
        command = {"op": "W", "addr": lst_regs.FIT_CMD, "data": 5 | 1 << 17, "cycle": 0}
        status = {"op": "R", "addr": lst_regs.STATUS}
        lines = in_quiet_stream([command] + [dict(status, cycle=c) for c in (1, 2, 3, 8)])[0]
        # the command is in cycle 1 and the reads in 3, 5, 7 and 9
        self.assertEqual(lines, ["@0 W 0018 00020005", "@1 R 000C 00000004",
                                 "@2 R 000C 00000004", "@3 R 000C 00000000",
                                 "@8 R 000C 00000000"])

    def test_setup_command_ahead_of_the_stream(self):
        # stream cycle 0 comes 3 cycles after the last setup access, and 2
        # later in the reset probe, so a stream op that sees a setup command
        # differently in the two is uncertain
        command = {"op": "W", "addr": lst_regs.FIT_CMD, "data": 5 | 1 << 16}
        for cycle, expect in ((1, None), (2, "@2 W 0010 00000001"), (3, "@3 W 0010 00000001")):
            ops = [command, {"op": "W", "addr": lst_regs.COMMIT, "data": 1, "cycle": cycle}]
            if expect is None:
                with self.assertRaises(lst_model.Uncertain):
                    in_quiet_stream(ops)
            else:
                self.assertEqual(in_quiet_stream(ops)[0][-1], expect)
        status = {"op": "R", "addr": lst_regs.STATUS}
        for cycle, expect in ((1, None), (2, None), (3, "@3 R 000C 00000000")):
            ops = [command, dict(status, cycle=cycle)]
            if expect is None:
                with self.assertRaises(lst_model.Uncertain):
                    in_quiet_stream(ops)
            else:
                self.assertEqual(in_quiet_stream(ops)[0][-1], expect)
        # registers that busy does not touch are certain
        scratch = {"op": "R", "addr": lst_regs.SCRATCH, "cycle": 1}
        lines = in_quiet_stream([command, scratch])[0]
        self.assertEqual(lines[-1], "@1 R 0014 00000000")

    def test_fit_command_refused_while_protected(self):
        regs = lst_regs.RegisterModel(lst_core.BUILD_DEFAULT)
        regs.write(lst_regs.FIT_STAGE, 0x155)
        regs.protected = True
        self.assertEqual(regs.write(lst_regs.FIT_CMD, 5 | 2 << 8 | 1 << 16), 1)
        self.assertEqual(regs.read(lst_regs.FIT_CMD), (0, 0))
        self.assertFalse(regs.banks.any())
        regs.protected = False
        self.assertEqual(regs.write(lst_regs.FIT_CMD, 5 | 2 << 8 | 1 << 16), 0)
        self.assertEqual(regs.banks[1, 5, 2, 0], 0x155)

    def test_fit_command_reads_and_busy(self):
        command = {"op": "W", "addr": lst_regs.FIT_CMD, "data": 0x3F | 3 << 8 | 1 << 17}
        scratch = {"op": "R", "addr": lst_regs.SCRATCH}
        # set and parameter read back, row bits read 0, busy in the next two accesses
        lines, _, _, _ = lst_model.run_ops(
            [command, scratch, scratch, {"op": "R", "addr": lst_regs.FIT_CMD},
             {"op": "R", "addr": lst_regs.STATUS}], lst_core.BUILD_DEFAULT)
        self.assertEqual(lines[3:], ["R 0018 0000033F", "R 000C 00000000"])
        for addr, busy in ((lst_regs.FIT_CMD, "8000033F"), (lst_regs.STATUS, "00000004")):
            lines = lst_model.run_ops([command, {"op": "R", "addr": addr}],
                                      lst_core.BUILD_DEFAULT)[0]
            self.assertEqual(lines[-1], f"R {addr:04X} {busy}")
            lines = lst_model.run_ops([command, scratch, {"op": "R", "addr": addr}],
                                      lst_core.BUILD_DEFAULT)[0]
            self.assertEqual(lines[-1], f"R {addr:04X} {busy}")
        lines = lst_model.run_ops([command, scratch, {"op": "W", "addr": lst_regs.FIT_STAGE + 8,
                                                      "data": 1}], lst_core.BUILD_DEFAULT)[0]
        self.assertEqual(lines[-1], "WE 0408 00000001")
        # in the stream, reads from cycle 2 to 5 after the command see busy
        timed = dict(command, cycle=100)
        for cycle in range(102, 109):
            ops = [timed, {"op": "R", "addr": lst_regs.STATUS, "cycle": cycle}]
            lines, _, _, _ = in_quiet_stream(ops)
            busy = int(cycle <= 105)
            self.assertEqual(lines[-1], f"@{cycle} R 000C {busy << 2:08X}")
        # a write without a row command only sets the fields
        regs = lst_regs.RegisterModel(lst_core.BUILD_DEFAULT)
        self.assertEqual(regs.write(lst_regs.FIT_CMD, 0x8000_0207), 0)
        self.assertEqual(regs.read(lst_regs.FIT_CMD), (0, 0x207))
        self.assertEqual(regs.read(lst_regs.STATUS, at=2), (0, 0))


class StoppedLink(unittest.TestCase):
    @staticmethod
    def modelled(name, build=lst_core.BUILD_DEFAULT):
        with open(os.path.join(CASES, name + ".json")) as f:
            case = json.load(f)
        return case, lst_model.run_model(lst_cases.build_case(case), build)

    @staticmethod
    def block(model, start, end):
        """Register lines of the stream ops from cycle start to end."""
        lines = []
        for line in model["reg_lines"]:
            if line.startswith("@") and start <= int(line.split()[0][1:]) < end:
                lines.append(line.split()[1:])
        return lines

    def check_protected(self, case, model):
        times = case["times"]
        lines = self.block(model, times["protected"], times["protected"] + 200)
        link = case["layer"] - 1
        results = model["results"]

        # the bound event is out, and the stopped layer has no newer event
        self.assertEqual(results[1].event.tag, 2)
        self.assertTrue(results[1].cut)
        self.assertLess(results[1].emit_hi + lst_core.SLACK, times["protected"])
        accepted = [event.tag for cycle, layer, event in model["ingest"]["accepts"]
                    if layer == link and cycle < times["protected"] + 200]
        self.assertEqual(accepted, [] if case.get("silent") else [1])

        # STATUS reads bound and protected, every table, staging, FIT_CMD and
        # COMMIT write is refused and reads back as before, SCRATCH is taken
        status = [int(data, 16) for op, addr, data in lines if addr == "000C"]
        self.assertEqual([value & 3 for value in status], [2, 2, 2])
        self.assertEqual(len({value >> 8 for value in status}), 1)
        for op, addr, *_ in lines:
            if op.startswith("W"):
                self.assertEqual(op, "W" if addr == "0014" else "WE", addr)
        self.assertEqual(sum(op == "WE" for op, *_ in lines), 10)
        return lines, status[0]

    def test_free_once_the_link_returns(self):
        for build in (lst_core.BUILD_DEFAULT, lst_core.BUILDS["minimal"]):
            case, model = self.modelled("stopped_link", build)
            protected, status = self.check_protected(case, model)
            times = case["times"]
            free = self.block(model, times["free"], times["free"] + 200)

            # the same writes are taken and read back, and their commit
            # applies at once, one version on
            written = [(addr, data) for op, addr, data in protected if op == "WE"]
            self.assertEqual([(addr, data) for op, addr, data in free if op == "W"],
                             written[:8])
            reads = {addr: data for op, addr, data in free if op == "R"}
            for addr, data in written[:6]:
                self.assertEqual(reads[addr], data)
            self.assertEqual(int(free[0][2], 16), status & ~2)
            self.assertEqual(int(free[-1][2], 16), (status & ~2) + (1 << 8))

            # the returning link's events run under the bound version, the
            # last one under the commit made after the link returned
            versions = {r.event.tag: r.version for r in model["results"]}
            self.assertEqual(versions[2], versions[1] + 1)
            self.assertEqual(versions[4], versions[2])
            self.assertEqual(versions[5], versions[2])
            self.assertEqual(versions[6], versions[2] + 1)
            self.assertTrue(model["results"][3].tracks)

    def test_silent_layer_has_no_last_event(self):
        case, model = self.modelled("stopped_link_silent")
        self.check_protected(case, model)
        self.assertEqual([r.cut for r in model["results"][:3]], [True] * 3)
        times = case["times"]
        free = self.block(model, times["free"], times["free"] + 200)
        self.assertFalse(any(op == "WE" for op, *_ in free))

    def test_protected_to_the_end_without_the_link(self):
        for name in ("stopped_link_reset", "stopped_link_silent_reset"):
            case, model = self.modelled(name)
            self.check_protected(case, model)
            end = self.block(model, case["times"]["end"], case["times"]["end"] + 100)
            self.assertEqual([op for op, *_ in end], ["R", "WE", "R"])
            self.assertEqual(int(end[0][2], 16) & 3, 2)
            self.assertTrue(any(r.stalled for r in model["results"]))

            # the setup makes the writes that the protection refuses, on a
            # free shadow, ahead of the tables
            setup = [line.split() for line in model["reg_lines"] if not line.startswith("@")]
            self.assertEqual(setup[0], ["R", "000C", "00000000"])
            self.assertFalse(any(op == "WE" for op, *_ in setup[:16]))
            self.assertEqual(setup[15], ["R", "000C", "00000100"])


class Builds(unittest.TestCase):
    def test_stages_follow_the_name(self):
        self.assertEqual(set(lst_core.BUILDS),
                         {"default", "minimal", "no_fit", "no_rz", "no_dedup"})
        for name, build in lst_core.BUILDS.items():
            left_out = {stage for stage in ("fit", "rz", "dedup") if not build[stage]}
            expect = {"default": set(), "minimal": {"fit", "rz", "dedup"}}.get(
                name, {name[3:]})
            self.assertEqual(left_out, expect, name)
            self.assertEqual(build["bins"], 512)
            self.assertTrue(1 <= build["lanes"] <= 15 and 1 <= build["ways"] <= 15, name)
            self.assertEqual(len(build["copies"]), 6)
            self.assertTrue(all(1 <= c <= 7 for c in build["copies"]), name)

    def test_config_fields(self):
        build = {"fit": 1, "rz": 0, "dedup": 1, "bins": 512, "lanes": 3, "ways": 2,
                 "copies": (1, 2, 3, 4, 5, 6)}
        regs = lst_regs.RegisterModel(build)
        self.assertEqual(regs.read(lst_regs.IP_VERSION), (0, 0x00010000))
        self.assertEqual(regs.read(lst_regs.CONFIG), (0, 0x02000235))
        self.assertEqual(regs.read(lst_regs.CONFIG_COPIES), (0, 0x00654321))
        self.assertEqual(regs.write(lst_regs.CONFIG_COPIES, 0), 1)
        self.assertEqual(regs.read(0x0024), (1, 0))

    def test_default_build_reads_as_specified(self):
        regs = lst_regs.RegisterModel(lst_core.BUILD_DEFAULT)
        self.assertEqual(regs.read(lst_regs.CONFIG), (0, 0x02000147))
        self.assertEqual(regs.read(lst_regs.CONFIG_COPIES), (0, 0x00111122))

    def test_register_case_on_every_build(self):
        with open(os.path.join(CASES, "registers.json")) as f:
            stimulus = lst_cases.build_case(json.load(f))
        for name, build in lst_core.BUILDS.items():
            lines = lst_model.run_model(stimulus, build)["reg_lines"]
            config = build["fit"] | build["rz"] << 1 | build["dedup"] << 2
            config |= build["lanes"] << 4 | build["ways"] << 8 | 512 << 16
            copies = 0
            for layer, count in enumerate(build["copies"]):
                copies |= count << 4 * layer
            for expect in ("R 0004 00010000", f"R 001C {config:08X}",
                           f"R 0020 {copies:08X}", "WE 0020 12345678"):
                self.assertIn(expect, lines, name)

    def test_command_line_builds(self):
        for name in lst_core.BUILDS:
            self.assertEqual(lst_model.parse_build(name)["name"], name)


class LoopSaturate(unittest.TestCase):
    def floor_checks(self, case, build):
        target = case["targets"]["loop_saturated"]
        model = lst_model.run_model(lst_cases.build_case(case), build)
        tally = lst_check.Tally()
        with contextlib.redirect_stdout(io.StringIO()):
            lst_check.check_loop_saturated(target, model, None, tally, build)
        return tally

    def test_case_fills_the_loop_time_on_every_build(self):
        with open(os.path.join(CASES, "loop_saturate.json")) as f:
            case = json.load(f)
        for name, build in lst_core.BUILDS.items():
            tally = self.floor_checks(case, build)
            self.assertEqual((tally.passed, tally.failed), (3, 0), name)

    def test_one_road_per_seed_hit_cannot(self):
        # With one road each, the limits let a lane hold 43 seed hits, so
        # the four lanes may hold the whole event
        with open(os.path.join(CASES, "loop_saturate.json")) as f:
            case = json.load(f)
        case.update({"roads": 1, "x_hits": 6, "y_hits": 6})
        case["targets"]["loop_saturated"].update({"roads": 1, "triplets_per_road": 36})
        tally = self.floor_checks(case, lst_core.BUILD_MINIMAL)
        self.assertEqual((tally.passed, tally.failed), (2, 1))


class SeedDuplicates(unittest.TestCase):
    def setUp(self):
        with open(os.path.join(CASES, "seed_duplicates.json")) as f:
            self.case = json.load(f)
        self.stimulus = lst_cases.build_case(self.case)

    def run_build(self, name):
        return lst_model.run_model(self.stimulus, lst_core.BUILDS[name])["results"]

    @staticmethod
    def key(track):
        return (track["seed"], track["road"], track["ids"][0], track["ids"][1])

    def test_item_order_decides(self):
        # Under threshold 4 with the fitter, the one candidate of chi-square 0
        # wins whatever the order
        depends = set()
        for name in ("default", "no_fit", "no_rz"):
            for result in self.run_build(name):
                first = [c for c in result.candidates[0] if c["seed"] == 0]
                if not first:
                    continue
                rest = [c for c in result.candidates[0] if c["seed"] != 0]
                chi2 = [c["chi2"] for c in first]
                self.assertLess(len(set(chi2)), len(chi2), name)
                self.assertEqual([c["item"] for c in first], list(range(len(first))))

                # arrival in reverse changes nothing, reversed item numbers may
                arrived = (first[::-1] + rest, result.candidates[1])
                other = lst_core.select_tracks(arrived, result.prefixes,
                                               result.tables["dup_n"], result.build)
                self.assertEqual(other, result.tracks)
                numbers = [dict(c, item=len(first) - 1 - c["item"]) for c in first]
                swapped = (numbers + rest, result.candidates[1])
                other = lst_core.select_tracks(swapped, result.prefixes,
                                               result.tables["dup_n"], result.build)
                if [self.key(t) for t in other] != [self.key(t) for t in result.tracks]:
                    depends.add((name, result.tables["dup_n"]))
        self.assertEqual(depends, {(name, dup_n) for name in ("default", "no_fit", "no_rz")
                                   for dup_n in (5, 6, 4)} - {("default", 4), ("no_rz", 4)})

    def test_spread_event(self):
        for name in ("default", "minimal", "no_fit", "no_rz", "no_dedup"):
            model = lst_model.run_model(self.stimulus, lst_core.BUILDS[name])
            facts = lst_cases.case_facts(self.case, model, lst_core.BUILDS[name])
            self.assertEqual(len(facts), 3 * 3 + 1)
            for holds, text in facts:
                self.assertTrue(holds, f"{name}: {text}")

    def test_newest_first_within_a_bin(self):
        # X hits 0 and 2 share bin 10 and z, so hit 2 arrives first and wins
        event = self.run_build("no_rz")[0]
        self.assertEqual([self.key(t) for t in event.tracks],
                         [(0, 0, 2, 1), (0, 0, 0, 0), (0, 2, 3, 2)])
        self.assertEqual([t["chi2"] for t in event.tracks], [2, 5, 0])

    def test_builds_differ(self):
        counts = {name: [len(r.candidates[0]) for r in self.run_build(name)]
                  for name in ("default", "no_rz", "no_dedup")}
        self.assertEqual(counts["no_rz"], [15, 75, 0] * 3)
        self.assertEqual(counts["default"], [5, 25, 0] * 3)
        for result in self.run_build("no_dedup"):
            self.assertEqual(result.tracks, result.candidates[0] + result.candidates[1])
        for result in self.run_build("no_fit"):
            self.assertEqual({c["chi2"] for c in result.candidates[0] + result.candidates[1]},
                             {0})
        # repeated pairs of overlapping roads go only where the threshold is 6
        identical = [len(r.tracks) for r in self.run_build("no_rz")]
        self.assertEqual(identical[3], 12)


class CheckMode(unittest.TestCase):
    def setUp(self):
        self.dir = tempfile.mkdtemp(prefix="lst_model_")

    def tearDown(self):
        shutil.rmtree(self.dir)

    def gen(self, name, build=lst_core.BUILD_DEFAULT):
        out = os.path.join(self.dir, name)
        with contextlib.redirect_stdout(io.StringIO()):
            model, stimulus = lst_model.gen(os.path.join(CASES, name + ".json"), out, build)
        return out, model

    def write_observed(self, out, words, model, snapshot=None):
        with open(os.path.join(out, "observed.txt"), "w") as f:
            for word in words:
                f.write(f"{word:016X}\n")
        counters = lst_model.expected_counters(model)
        counters.update(snapshot or {})
        counters.setdefault("TOT_DROPPED", 0)
        counters.setdefault("TOT_LOOP_A", 1)
        counters.setdefault("TOT_LOOP_B", 1)
        with open(os.path.join(out, "counters.txt"), "w") as f:
            for name, value in counters.items():
                f.write(f"{name} {value:x}\n")
        self.write_arrivals(out, words, model)

    def write_arrivals(self, out, words, model):
        """Arrivals at duplicate removal that give each event its trailer's
        prefixes: the kept seed hits first, then the later ones, then those
        at the prefixes, which a full buffer leaves out."""
        trailers = {lst_core.decode_trailer(word)["tag"]: word for word in words
                    if word >> 61 == 7}
        with open(os.path.join(out, "arrivals.txt"), "w") as f:
            for result in model["results"]:
                # an event dropped by the output buffer has passed duplicate removal
                trailer = trailers.get(result.event.tag, result.words()[-1])
                t = lst_core.decode_trailer(trailer)
                prefixes = t["prefixes"]
                cands = [(e, c["seed"]) for e in (0, 1) for c in result.candidates[e]]
                cands.sort(key=lambda c: (c[1] >= prefixes[c[0]], c[1] == prefixes[c[0]]))
                if t["cut"]:
                    # the work in flight at the cut never reaches duplicate removal
                    cands = cands[:t["entered"]]
                f.write(f"S 0 {result.event.tag}\nS 1 {result.event.tag}\n")
                f.writelines(f"C {e} {seed}\n" for e, seed in cands)
                ends = prefixes if t["cut"] else result.full_prefixes
                f.writelines(f"E {e} {ends[e]} {t['cut']} 0 0\n" for e in (0, 1))

    def run_check(self, name, out, build=lst_core.BUILD_DEFAULT):
        stdout = io.StringIO()
        with contextlib.redirect_stdout(stdout):
            code = lst_check.check(os.path.join(CASES, name + ".json"), out, build)
        return code, stdout.getvalue()

    def test_exact_match_and_mismatch(self):
        out, model = self.gen("straight_example")
        with open(os.path.join(out, "expect.txt")) as f:
            words = [int(line.split()[-1], 16) for line in f]
        self.write_observed(out, words, model)
        code, text = self.run_check("straight_example", out)
        self.assertEqual(code, 0, text)
        self.assertRegex(text.splitlines()[-1], r"^[1-9]\d* passed, 0 failed$")
        words[3] ^= 1 << 40
        self.write_observed(out, words, model)
        code, text = self.run_check("straight_example", out)
        self.assertEqual(code, 1)

    def test_cut_prefixes_from_trailer(self):
        out, model = self.gen("cut")
        uncertain = [r for r in model["results"] if not r.certain]
        self.assertTrue(uncertain)
        words = []
        for result in model["results"]:
            if result.certain:
                words += result.words()
            else:
                full = result.full_prefixes
                prefixes = (full[0] // 2, full[1] // 3)
                within = sum(1 for e in (0, 1) for c in result.candidates[e]
                             if c["seed"] < prefixes[e])
                words += result.words(prefixes=prefixes, cut=True, entered=within + 1)
        self.write_observed(out, words, model)
        code, text = self.run_check("cut", out)
        self.assertEqual(code, 0, text)
        # a track of the cut event that its prefixes do not allow
        result = uncertain[0]
        full = result.full_prefixes
        shown = result.words(prefixes=full, cut=True)
        index = sum(len(r.words()) for r in model["results"][:model["results"].index(result)])
        bad = words[:index]
        trailer = lst_core.decode_trailer(shown[-1])
        short = (max(full[0] - 5, 0), full[1])
        bad += shown[:-1] + [lst_core.trailer_out(
            result.event, trailer["tracks"], short, True, False, False, trailer["entered"])]
        bad += words[index + len(result.words(prefixes=(full[0] // 2, full[1] // 3))):]
        self.write_observed(out, bad, model)
        code, _ = self.run_check("cut", out)
        self.assertEqual(code, 1)

    def completion(self, tags, late, ready_high=True, out=None):
        """Runs the completion bound check on events of 20 candidates and 10
        tracks opened every 216 cycles on all links, each trailer out at its
        bound from the last header of its tag + 2, plus late[tag] cycles.
        The output holds the events of `out`, by default all of them."""
        bound = lst_core.COMPLETION_BOUND["default"]
        hits = [(216 * n, layer, lst_core.header_word(tag), None)
                for n, tag in enumerate(tags) for layer in range(lst_core.LAYERS)]
        observed, trailers = [], []
        for tag in tags if out is None else out:
            n = list(tags).index(tag)
            observed.append([1 << 61 | tag << 53, 7 << 61 | tag << 53 | 10 << 45 | 20 << 16])
            trailers.append(216 * (n + 2) + 1 + bound["A"] + 2 * 20 + bound["end"] + 2 * 10
                            + late.get(tag, 0))
        tally = lst_check.Tally()
        with contextlib.redirect_stdout(io.StringIO()) as stdout:
            lst_check.check_completion(hits, observed, trailers, lst_core.BUILD_DEFAULT,
                                       ready_high, tally)
        return tally, stdout.getvalue()

    def test_completion_bound(self):
        for late, failed in ((0, 0), (1, 1)):
            tally, text = self.completion(range(1, 7), {3: late})
            self.assertEqual(tally.failed, failed, text)
            self.assertIn("events checked 4,", text)
        _, text = self.completion(range(1, 7), {3: 1}, ready_high=False)
        self.assertIn("not checked", text)

    def test_completion_bound_skips_a_tag_gap(self):
        # 23 takes the buffer of 21 and 25 that of 23, while 22 and 24 never come
        tally, text = self.completion((19, 20, 21, 23, 25, 26), {21: 1000, 23: 1000})
        self.assertEqual(tally.failed, 0, text)
        self.assertIn("events checked 1,", text)
        self.assertIn("2 with tags out of order", text)

    def test_completion_bound_follows_the_output_order(self):
        # every link sends 3 in order, but the queue rules refuse it, so 1 and
        # 2 are not followed by their tag + 1 and + 2 and have no bound
        tally, text = self.completion(range(1, 7), {2: 1000}, out=(1, 2, 4, 5, 6))
        self.assertEqual(tally.failed, 0, text)
        self.assertIn("events checked 1,", text)
        self.assertIn("2 with tags out of order", text)
        tally, text = self.completion(range(1, 7), {4: 1}, out=(1, 2, 4, 5, 6))
        self.assertEqual(tally.failed, 1, text)

    def full_buffer_words(self, model, target, prefixes, cand_full=True, entered=None):
        words = []
        for result in model["results"]:
            if result is target:
                words += result.words(prefixes=prefixes, cand_full=cand_full,
                                      entered=lst_core.CANDIDATES_MAX if entered is None
                                      else entered)
            else:
                words += result.words()
        return words

    def test_full_buffer_model(self):
        _, model = self.gen("all_roads")
        first, second = model["results"]
        self.assertTrue(first.certain)
        self.assertFalse(first.cand_full)
        self.assertFalse(second.certain)
        self.assertTrue(second.cand_full)
        self.assertEqual((second.prefix_limit, second.entered), ((1, 0), 128))
        counters = lst_model.expected_counters(model)
        self.assertNotIn("EV_PREFIX", counters)
        self.assertEqual(counters["EV_CANDS"], 128)
        self.assertEqual(counters["TOT_TRUNCATED"], 1)

    def test_full_buffer_after_a_stall(self):
        _, model = self.gen("all_roads")
        first, second = model["results"]
        second.event.first_header = first.emit_hi + 3 * lst_core.OUTPUT_ROWS + 1000
        lst_core.egress_under_stall(model["results"], 216)
        self.assertIsNone(second.egress)
        self.assertTrue(second.room)
        self.assertNotIn("TOT_DROPPED", lst_model.expected_counters(model))
        first.egress = ("written", 128)
        counters = lst_model.expected_counters(model)
        self.assertEqual((counters["TOT_DROPPED"], counters["TOT_TRUNCATED"]), (0, 1))

    def test_full_buffer_prefix_below_in_order(self):
        out, model = self.gen("all_roads")
        second = model["results"][1]
        # every candidate of seed hit 0 found the buffer full after 128 had
        # entered from both seed hits
        for prefixes, tracks in (((0, 0), 0), ((1, 0), 128)):
            words = self.full_buffer_words(model, second, prefixes)
            self.write_observed(out, words, model,
                                {"EV_PREFIX": prefixes[0], "EV_TRACKS": tracks})
            code, text = self.run_check("all_roads", out)
            self.assertEqual(code, 0, text)

        # the snapshot must hold the trailer's prefix
        words = self.full_buffer_words(model, second, (0, 0))
        self.write_observed(out, words, model, {"EV_PREFIX": 1, "EV_TRACKS": 0})
        code, text = self.run_check("all_roads", out)
        self.assertEqual(code, 1)
        self.assertIn("counter EV_PREFIX", text)

    def test_full_buffer_prefix_below_arrivals(self):
        out, model = self.gen("all_roads")
        second = model["results"][1]
        words = self.full_buffer_words(model, second, (0, 0))
        self.write_observed(out, words, model, {"EV_PREFIX": 0, "EV_TRACKS": 0})
        # seed hit 0 arrived first and entered whole, so only seed hit 1 was
        # left out and the prefix of 0 is lower than the buffer forced
        with open(os.path.join(out, "arrivals.txt"), "w") as f:
            f.write("S 0 1\nS 1 1\n" + "C 0 0\n" * 128 + "E 0 1 0 0 0\nE 1 0 0 0 0\n")
            f.write("S 0 2\nS 1 2\n" + "C 0 0\n" * 128 + "C 0 1\n" * 128)
            f.write("E 0 2 0 0 0\nE 1 0 0 0 0\n")
        code, text = self.run_check("all_roads", out)
        self.assertEqual(code, 1)
        self.assertIn("engine A prefix 0, the arrivals force 1", text)

    def test_full_buffer_prefix_above_in_order(self):
        out, model = self.gen("layer_129")
        first = model["results"][0]
        self.assertEqual((first.prefix_limit, first.full_prefixes), ((2, 0), (4, 0)))
        words = self.full_buffer_words(model, first, (2, 0))
        self.write_observed(out, words, model)
        code, text = self.run_check("layer_129", out)
        self.assertEqual(code, 0, text)

        words = self.full_buffer_words(model, first, (3, 0))
        self.write_observed(out, words, model)
        code, text = self.run_check("layer_129", out)
        self.assertEqual(code, 1)
        self.assertIn("above the in-order prefixes", text)

    def test_full_buffer_wrong_words(self):
        out, model = self.gen("all_roads")
        second = model["results"][1]
        start = len(model["results"][0].words())
        snapshot = {"EV_PREFIX": 0, "EV_TRACKS": 0}

        # tracks of seed hit 0 under a trailer that gives prefix 0
        shown = second.words(prefixes=(1, 0), cand_full=True, entered=128)
        trailer = lst_core.trailer_out(second.event, 128, (0, 0), False, True, False, 128)
        self.write_observed(out, self.full_buffer_words(model, second, (0, 0))[:start]
                            + shown[:-1] + [trailer], model, dict(snapshot, EV_TRACKS=128))
        code, text = self.run_check("all_roads", out)
        self.assertEqual(code, 1)
        self.assertIn("event 2: output words differ", text)
        self.assertNotIn("FAIL counter", text)

        # the flag is the model's, whatever the prefixes
        words = self.full_buffer_words(model, second, (0, 0), cand_full=False)
        self.write_observed(out, words, model, snapshot)
        code, text = self.run_check("all_roads", out)
        self.assertEqual(code, 1)
        self.assertIn("event 2: output words differ", text)

        # fewer candidates entered than the buffer holds
        words = self.full_buffer_words(model, second, (0, 0), entered=127)
        self.write_observed(out, words, model, snapshot)
        code, text = self.run_check("all_roads", out)
        self.assertEqual(code, 1)
        self.assertIn("candidate buffer full with 127 entered", text)

        # one track word wrong under the trailer's prefixes
        out, model = self.gen("layer_129")
        first = model["results"][0]
        words = self.full_buffer_words(model, first, (1, 0))
        self.assertGreater(len(words), 6)
        words[4] ^= 1 << 20
        self.write_observed(out, words, model)
        code, text = self.run_check("layer_129", out)
        self.assertEqual(code, 1)
        self.assertIn("event 1: output words differ", text)

    def test_output_buffer_full(self):
        out, model = self.gen("egress_full")
        shown = [r.egress for r in model["results"]]
        self.assertEqual(shown, [("written", 128), ("written", 128), ("written", 122),
                                 ("dropped",), ("written", 128), ("written", 8)])
        with open(os.path.join(out, "expect.txt")) as f:
            words = [int(line.split()[-1], 16) for line in f]
        self.write_observed(out, words, model)
        code, text = self.run_check("egress_full", out)
        self.assertEqual(code, 0, text)

        # one track more in the event cut short by the full buffer
        third = model["results"][2]
        start = sum(len(r.words()) for r in model["results"][:2])
        longer = third.words(out_full=True, tracks_written=123)
        bad = words[:start] + longer + words[start + 2 + 3 * 122:]
        self.write_observed(out, bad, model)
        code, _ = self.run_check("egress_full", out)
        self.assertEqual(code, 1)

        # the event that had no room shows up
        bad = words[:start + 2 + 3 * 122] + model["results"][3].words() \
            + words[start + 2 + 3 * 122:]
        self.write_observed(out, bad, model)
        code, _ = self.run_check("egress_full", out)
        self.assertEqual(code, 1)

    def test_event_dropped_under_backpressure(self):
        out, model = self.gen("curved_10")
        with open(os.path.join(out, "expect.txt")) as f:
            lines = f.read().splitlines()
        headers = [line for line in lines if int(line.split()[-1], 16) >> 61 == 1]
        self.assertEqual(len(headers), len(model["results"]))
        self.assertTrue(all(line.startswith("~ ") for line in headers))
        # the fourth event is missing, as a sink that the case does not
        # stall can make it when the run holds tready low
        words = []
        cycles = []
        for n, result in enumerate(model["results"]):
            if n != 3:
                words += result.words()
                cycles += [result.ready] * len(result.words())
        rows = sum(2 + len(r.tracks) for r in model["results"][:3])
        path = os.path.join(CASES, "curved_10.json")

        def verdict(sink, rows_max, stamped, counted=1):
            self.write_observed(out, words, model, {"TOT_DROPPED": counted})
            if stamped:
                with open(os.path.join(out, "observed.txt"), "w") as f:
                    for word, cycle in zip(words, cycles):
                        f.write(f"{word:016X} # {cycle}\n")
            saved = lst_core.OUTPUT_ROWS
            lst_core.OUTPUT_ROWS = rows_max
            try:
                with contextlib.redirect_stdout(io.StringIO()) as stdout:
                    code = lst_check.check(path, out, lst_core.BUILD_DEFAULT, sink)
            finally:
                lst_core.OUTPUT_ROWS = saved
            return code, stdout.getvalue()

        # allowed only when the earlier events can fill all but one row
        self.assertLess(rows, lst_core.OUTPUT_ROWS - 1)
        for sink, rows_max, stamped, expected in (
                ({"ready_pct": 50}, rows + 1, False, 0),
                ({"ready_pct": 50}, rows + 2, False, 1),
                ({"ready_pct": 50}, lst_core.OUTPUT_ROWS, False, 1),
                ({"ready_pct": 50}, rows + 1, True, 1),
                ({}, rows + 1, False, 1)):
            code, text = verdict(sink, rows_max, stamped)
            self.assertEqual(code, expected, (sink, rows_max, stamped, text))

        # the drop must be counted
        code, text = verdict({"ready_pct": 50}, rows + 1, False, counted=0)
        self.assertEqual(code, 1, text)

    def test_drops_after_clear(self):
        out, model = self.gen("curved_10")
        results = model["results"]
        clear = results[4].ready
        low, high = lst_check.drops_after_clear(clear, [results[1], results[4], results[8]])
        self.assertEqual(low, 1)
        self.assertIn(high, (2, 3))

    def test_reset_probe(self):
        out, model = self.gen("straight_example")
        with open(os.path.join(out, "reset_expect.txt")) as f:
            words = [int(line.split()[-1], 16) for line in f]
        self.assertEqual(len(words), 2)
        trailer = lst_core.decode_trailer(words[1])
        self.assertEqual((trailer["tag"], trailer["prefixes"], trailer["tracks"]), (0, (1, 1), 0))
        self.assertEqual((words[0] >> 45) & 0xFF, 0)


class CompletionCases(unittest.TestCase):
    """The completion bound cases: the stream that the case builder makes,
    what the model gives for it, and which of its events the bound check
    holds."""

    def build(self, name):
        with open(os.path.join(CASES, name + ".json")) as f:
            case = json.load(f)
        stimulus = lst_cases.build_case(case)
        return case, stimulus, lst_model.run_model(stimulus, lst_core.BUILD_DEFAULT)

    def bound_check(self, stimulus, trailers):
        """Runs the bound check on events that leave as a header and a
        trailer with nothing entered, each trailer in the cycle given."""
        observed = [[1 << 61 | tag << 53, 7 << 61 | tag << 53] for tag in trailers]
        tally = lst_check.Tally()
        with contextlib.redirect_stdout(io.StringIO()) as stdout:
            outcomes = lst_check.check_completion(stimulus["hits"], observed,
                                                  list(trailers.values()),
                                                  lst_core.BUILD_DEFAULT, True, tally)
        return tally, outcomes, stdout.getvalue()

    def test_schedule_per_link(self):
        case, stimulus, _ = self.build("bound_refused")
        headers = {}
        for cycle, layer, word, _ in stimulus["hits"]:
            if word >> 62 == lst_core.WORD_HEADER:
                headers.setdefault((word >> 28) & 0xFF, []).append((cycle, layer + 1))
        self.assertEqual(headers[61], [(300, layer) for layer in range(1, 6)])
        self.assertEqual(headers[66], [(700, 1)] + [(1100, layer) for layer in range(2, 7)])
        self.assertNotIn(63, headers)
        cycles = [(w[0], w[1]) for w in stimulus["hits"]]
        self.assertEqual(len(cycles), len(set(cycles)))

    def test_refused_header(self):
        case, stimulus, model = self.build("bound_refused")
        events = {e.tag: e for e in model["events"]}
        self.assertEqual(list(events), [60, 61, 62, 64, 65, 66, 67, 68])
        # 61 waits unfilled with 62 and 64 behind it, so 66 on layer 1 is
        # refused and the frame drops are its header, hit and trailer
        self.assertIsNone(events[61].fill_cycle)
        self.assertEqual(model["ingest"]["frame_drop_cycles"], [700, 701, 702])
        self.assertEqual(events[61].cut_cycle, 800)
        self.assertEqual(events[66].first_header, 1100)
        self.assertEqual(events[64].cut_cycle, 1100)
        facts = lst_cases.case_facts(case, model, lst_core.BUILD_DEFAULT)
        self.assertTrue(facts)
        self.assertTrue(all(holds for holds, _ in facts), facts)

    def test_refused_header_bound(self):
        # The bound of 64 counts from the accepted header of 66 in cycle
        # 1100, not from the refused one in cycle 700
        _, stimulus, _ = self.build("bound_refused")
        limit = 1101 + lst_core.COMPLETION_BOUND["default"]["A"] + 5
        trailers = {60: 100, 61: 110, 62: 120, 64: limit, 65: limit + 10, 66: limit + 20,
                    67: limit + 30, 68: limit + 40}
        tally, outcomes, text = self.bound_check(stimulus, trailers)
        self.assertEqual(tally.failed, 0, text)
        self.assertEqual(outcomes[64]["outcome"], "checked")
        self.assertEqual(outcomes[64]["headers"], [700, 1100])
        self.assertEqual(outcomes[64]["limit"], limit)
        trailers[64] += 1
        tally, _, text = self.bound_check(stimulus, trailers)
        self.assertEqual(tally.failed, 1, text)
        self.assertIn("event 64:", text)

    def test_skipped_tags(self):
        case, stimulus, model = self.build("bound_skip")
        events = {e.tag: e for e in model["events"]}
        # no header takes the buffer of 20 before 26, nor that of 30 before 34
        self.assertEqual(events[20].cut_cycle, events[26].first_header)
        self.assertEqual(events[30].cut_cycle, events[34].first_header)
        self.assertEqual(events[21].cut_cycle, events[23].first_header)
        facts = lst_cases.case_facts(case, model, lst_core.BUILD_DEFAULT)
        self.assertTrue(facts)
        self.assertTrue(all(holds for holds, _ in facts), facts)

        # 20, 21 and 23 leave after 26 cut 20 and are not checked, whatever
        # their time; 25 and 26 are held to the bound from 27 and 28, which
        # follow them on the output
        a = lst_core.COMPLETION_BOUND["default"]["A"]
        trailers = {tag: 1000 + 2 * n for n, tag in enumerate((19, 20, 21, 23))}
        trailers[19] = 100
        trailers.update({25: 901 + a + 5, 26: 907 + a + 5, 27: 907 + a + 15, 28: 907 + a + 25})
        tally, outcomes, text = self.bound_check(
            {"hits": [w for w in stimulus["hits"] if w[0] < 2000]}, trailers)
        self.assertEqual(tally.failed, 0, text)
        self.assertEqual({tag: outcomes[tag]["outcome"] for tag in (20, 21, 23, 25, 26)},
                         {20: "uncut", 21: "apart", 23: "apart", 25: "checked",
                          26: "checked"})

    def test_named_events(self):
        case = {"name": "named", "bound": {"checked": [25], "unchecked": [21]}}
        for outcomes, failed in (({25: {"outcome": "checked", "trailer": 1, "limit": 2,
                                        "cut_point": 0, "headers": [0]},
                                   21: {"outcome": "apart"}}, 0),
                                 ({25: {"outcome": "uncut"}, 21: {"outcome": "checked"}}, 2),
                                 (None, 1)):
            tally = lst_check.Tally()
            with contextlib.redirect_stdout(io.StringIO()):
                lst_check.check_bound_events(case, outcomes, tally)
            self.assertEqual(tally.failed, failed)

    def test_event_started_as_cut(self):
        _, stimulus, model = self.build("bound_skip")
        result = next(r for r in model["results"] if r.event.tag == 21)
        self.assertTrue(result.processed)
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "arrivals.txt")
            with open(path, "w") as f:
                f.write("S 0 21\nS 1 21\nE 0 0 0 0 1\nE 1 0 0 0 1\n")
            for prefixes, failed in (((0, 0), 0), ((1, 1), 1)):
                words = result.words(prefixes=prefixes, cut=True, entered=0)
                tally = lst_check.Tally()
                with contextlib.redirect_stdout(io.StringIO()):
                    lst_check.check_arrivals([result], [(result, words)], path, tally)
                self.assertEqual(tally.failed, failed)
            # an end marker of three fields is refused
            with open(path, "w") as f:
                f.write("S 0 21\nS 1 21\nE 0 0 0 0\nE 1 0 0 0\n")
            tally = lst_check.Tally()
            with contextlib.redirect_stdout(io.StringIO()):
                lst_check.check_arrivals([result], [(result, words)], path, tally)
            self.assertEqual(tally.failed, 1)


class ItemNumber(unittest.TestCase):
    NO_RZ = lst_core.BUILDS["no_rz"]

    # the check-mode helpers, without running the check-mode tests again
    setUp = CheckMode.setUp
    tearDown = CheckMode.tearDown
    gen = CheckMode.gen
    write_observed = CheckMode.write_observed
    write_arrivals = CheckMode.write_arrivals
    run_check = CheckMode.run_check

    def test_numbered_after_the_filter(self):
        with open(os.path.join(CASES, "seed_duplicates.json")) as f:
            stimulus = lst_cases.build_case(json.load(f))
        plain = lst_model.run_model(stimulus, self.NO_RZ)["results"][1]
        filtered = lst_model.run_model(stimulus, lst_core.BUILD_DEFAULT)["results"][1]
        layers = lst_core.ENGINE_LAYERS[0]
        eng = plain.tables["eng"][0]
        for seed in range(5):
            every = [c for c in plain.candidates[0] if c["seed"] == seed]
            kept = [c for c in filtered.candidates[0] if c["seed"] == seed]
            self.assertEqual([c["item"] for c in every], list(range(len(every))))
            self.assertEqual([c["item"] for c in kept], list(range(len(kept))))
            passing = [c for c in every if lst_core.rz_passes(
                plain.event, eng, layers, seed, c["ids"][0], c["ids"][1])]
            self.assertEqual([(c["road"], c["ids"]) for c in kept],
                             [(c["road"], c["ids"]) for c in passing])
            self.assertLess(len(kept), len(every))

    def test_limit(self):
        out, model = self.gen("item_limit", self.NO_RZ)
        first, second = model["results"]
        self.assertEqual([first.engine_stats[0]["items"], second.engine_stats[0]["items"]],
                         [[4, 1023, 4], [4, 1129, 4]])
        self.assertEqual((first.prefixes, first.item_trunc), ((3, 0), False))
        self.assertEqual((second.prefixes, second.item_trunc), ((1, 0), True))
        self.assertTrue(first.certain and second.certain)

        # items past the limit are never projected
        for result in (first, second):
            self.assertEqual(result.engine_stats[0]["minhit_drops"], 1023)
        self.assertEqual({t["seed"] for t in second.tracks}, {0})
        self.assertEqual(second.entered, 8)

        # with a minimum of 3 hits items 0 to 1022 become candidates
        tables = copy.deepcopy(second.tables)
        tables["eng"][0]["min_hits"] = 3
        candidates, stats = lst_core.run_engine(second.event, tables, 0, self.NO_RZ)
        heavy = [c["item"] for c in candidates if c["seed"] == 1]
        self.assertEqual(heavy, list(range(lst_core.ITEM_LIMIT)))
        self.assertEqual(stats["overflow"], 1)

        # trailer bit 15, EV_INFO bit 22, TOT_TRUNCATED
        self.assertEqual(first.words()[-1] >> 15 & 1, 0)
        self.assertEqual(second.words()[-1] >> 15 & 1, 1)
        self.assertEqual(lst_core.decode_trailer(second.words()[-1])["item_trunc"], 1)
        counters = lst_model.expected_counters(model)
        self.assertEqual(counters["EV_INFO"] >> 22, 1)
        self.assertEqual(counters["EV_PREFIX"], 1)
        self.assertEqual(counters["TOT_TRUNCATED"], 1)

        for holds, text in lst_cases.case_facts({"kind": "item_limit"}, model, self.NO_RZ):
            self.assertTrue(holds, text)

    def test_check_of_the_flag(self):
        out, model = self.gen("item_limit", self.NO_RZ)
        words = [w for r in model["results"] for w in r.words()]
        self.write_observed(out, words, model)
        code, text = self.run_check("item_limit", out, self.NO_RZ)
        self.assertEqual(code, 0, text)

        words[-1] ^= 1 << 15
        self.write_observed(out, words, model)
        code, text = self.run_check("item_limit", out, self.NO_RZ)
        self.assertEqual(code, 1)
        self.assertIn("event 2: output words differ", text)

        words[-1] ^= 1 << 15
        self.write_observed(out, words, model, {"EV_INFO": 2 | 1 << 8})
        code, text = self.run_check("item_limit", out, self.NO_RZ)
        self.assertEqual(code, 1)
        self.assertIn("counter EV_INFO", text)

    def test_flag_of_a_cut_event(self):
        _, model = self.gen("item_limit", self.NO_RZ)
        for result, limited in zip(model["results"], (False, True)):
            result.cut = result.cut_uncertain = True
            for flag in (0, 1):
                words = result.words(prefixes=(1, 0), cut=True, item_trunc=bool(flag))
                tally = lst_check.Tally()
                expected = lst_check.expected_words(result, words[-1], tally, False)
                # a cut can come before the limit, so either flag is allowed
                # where the model finds it and only 0 elsewhere
                self.assertEqual(expected == words, limited or not flag)
                self.assertEqual(tally.failed, 0)

    def test_cut_among_the_ways(self):
        minimal = lst_core.BUILD_MINIMAL
        with open(os.path.join(CASES, "way_cut.json")) as f:
            case = json.load(f)
        model = lst_model.run_model(lst_cases.build_case(case), minimal)
        first = model["results"][0]
        self.assertTrue(first.cut_uncertain)
        heavy = len(case["light"])
        self.assertEqual(first.engine_stats[0]["items"], [1] * heavy + [96])

        facts = lst_cases.case_facts(case, model, minimal)
        self.assertEqual(len(facts), 2)
        for holds, text in facts:
            self.assertTrue(holds, text)

        # in a run the trailer must end engine A's prefix at the heavy seed hit
        words = first.words(prefixes=(heavy, 0), cut=True)
        trailer = lst_core.decode_trailer(words[-1])
        for prefix, cut, holds in ((heavy, 1, True), (heavy + 1, 1, False),
                                   (heavy - 1, 1, False), (heavy, 0, False)):
            shown = dict(trailer, prefixes=(prefix, 0), cut=cut)
            facts = lst_cases.case_facts(case, model, minimal, {first.event.tag: shown})
            self.assertEqual(facts[-1][0], holds, facts[-1][1])
        facts = lst_cases.case_facts(case, model, minimal, {})
        self.assertFalse(facts[-1][0])

    def test_candidate_figures(self):
        with open(os.path.join(CASES, "seed_duplicates.json")) as f:
            stimulus = lst_cases.build_case(json.load(f))
        model = lst_model.run_model(stimulus, self.NO_RZ)
        lines = lst_model.candidate_figures(model)
        self.assertEqual(len(lines), 3)
        self.assertRegex(lines[0], r"^PERF candidates per event after the minimum-hit check: "
                                   r"mean 42\.0, max 75 over 9 events \(engine A mean 30\.0, "
                                   r"max 75; engine B mean 12\.0, max 36\)")
        results = [r for r in model["results"] if r.processed]
        for engine, name in enumerate("AB"):
            stats = [r.engine_stats[engine] for r in results]
            projected = sum(st["triplets"] - st["rz_drops"] for st in stats)
            first = lst_core.ENGINE_LAYERS[engine]["proj"][0] + 1
            self.assertRegex(lines[1 + engine],
                             rf"^PERF model engine {name}: reads per projected triplet "
                             rf"\d+\.\d{{3}} \(layer {first}\), \d+\.\d{{3}} \(layer {first + 1}\), "
                             rf"\d+\.\d{{3}} \(layer {first + 2}\) over {projected} triplets$")


class ProjectionClip(unittest.TestCase):
    PROJ = {"range": 2, "win_phi": 20}

    def span(self, phi_pred, phi_low=0, shift=3, **proj):
        coef = dict(self.PROJ, **proj)
        return lst_core.projection_span(coef, {"phi_low": phi_low, "shift": shift}, phi_pred)

    def test_window_narrower_than_the_range(self):
        self.assertEqual(self.span(1600, win_phi=12, range=3), (200, 198, 201))

    def test_edges_keep_their_bin(self):
        # below phi_low the low bound is negative and must not wrap to 510
        self.assertEqual(self.span(1010, phi_low=1000), (1, 0, 3))
        self.assertEqual(self.span(4100), (512, 510, 511))

    def test_out_of_reach_is_empty(self):
        for pb, low, high in (self.span(900, phi_low=1000), self.span(70000),
                              self.span(-70000)):
            self.assertGreater(low, high, (pb, low, high))

    def test_tracks_do_not_change(self):
        stimulus = lst_cases.build_case({"kind": "curved", "seed": 5, "events": 12})
        plain = lst_core.projection_span

        def unclipped(coef, ing, phi_pred, bins=512):
            pb = (phi_pred - ing["phi_low"]) >> ing["shift"]
            return pb, max(pb - coef["range"], 0), min(pb + coef["range"], bins - 1)

        for build in (lst_core.BUILD_DEFAULT, lst_core.BUILD_MINIMAL):
            clipped = lst_model.run_model(stimulus, build)["results"]
            lst_core.projection_span = unclipped
            try:
                whole = lst_model.run_model(stimulus, build)["results"]
            finally:
                lst_core.projection_span = plain
            for a, b in zip(clipped, whole):
                self.assertEqual([c["ids"] for e in (0, 1) for c in a.candidates[e]],
                                 [c["ids"] for e in (0, 1) for c in b.candidates[e]])
                self.assertEqual([lst_core.track_words(t) for t in a.tracks],
                                 [lst_core.track_words(t) for t in b.tracks])
            for engine in (0, 1):
                fewer = [sum(r.engine_stats[engine]["proj_reads"]) for r in clipped]
                more = [sum(r.engine_stats[engine]["proj_reads"]) for r in whole]
                self.assertTrue(all(f <= m for f, m in zip(fewer, more)))
                self.assertLess(sum(fewer), sum(more), build["name"])

    def test_commit_shift_shows_what_it_claims(self):
        with open(os.path.join(CASES, "commit_shift.json")) as f:
            case = json.load(f)
        model = lst_model.run_model(lst_cases.build_case(case), lst_core.BUILD_MINIMAL)
        facts = lst_cases.case_facts(case, model, lst_core.BUILD_MINIMAL)
        self.assertEqual(len(facts), 4)
        for holds, text in facts:
            self.assertTrue(holds, text)

        # the claim fails when the next header waits for the projection
        late = dict(case, next_after=500)
        model = lst_model.run_model(lst_cases.build_case(late), lst_core.BUILD_MINIMAL)
        facts = lst_cases.case_facts(late, model, lst_core.BUILD_MINIMAL)
        self.assertEqual([holds for holds, _ in facts], [True, True, False, True])


class Generator(unittest.TestCase):
    def test_period_spread(self):
        base = {"kind": "curved", "seed": 5, "events": 12, "period": 216}
        plain = lst_cases.build_case(dict(base))["hits"]
        spread = lst_cases.build_case(dict(base, spread="period"))["hits"]
        for layer in range(6):
            a = [w[2] for w in sorted(plain, key=lambda w: w[0]) if w[1] == layer]
            b = [w[2] for w in sorted(spread, key=lambda w: w[0]) if w[1] == layer]
            self.assertEqual(a, b)
            own = sorted(w for w in spread if w[1] == layer)
            headers = [w[0] for w in own if w[2] >> 62 == lst_core.WORD_HEADER]
            trailers = [w[0] for w in own if w[2] >> 62 == lst_core.WORD_TRAILER]
            for n in range(len(headers) - 1):
                self.assertLess(trailers[n], headers[n + 1])
                self.assertGreater(trailers[n] - headers[n], 180)


class RandomCases(unittest.TestCase):
    SEEDS = range(1, 13)

    @staticmethod
    def link_events(stimulus):
        """Per event in header order, the hit words of each link with their
        tag bits cleared."""
        events = []
        for layer in range(6):
            own = sorted(w for w in stimulus["hits"] if w[1] == layer)
            n = -1
            for _, _, word, _ in own:
                kind = word >> 62
                if kind == lst_core.WORD_HEADER:
                    n += 1
                    while len(events) <= n:
                        events.append([[] for _ in range(6)])
                elif kind == lst_core.WORD_HIT:
                    events[n][layer].append(word & ~(0xFF << 28))
        return events

    def test_same_seed_same_stimulus(self):
        case = {"kind": "rand", "seed": 3}
        self.assertEqual(lst_cases.build_case(dict(case))["hits"],
                         lst_cases.build_case(dict(case))["hits"])
        self.assertNotEqual(lst_cases.build_case(dict(case))["hits"],
                            lst_cases.build_case(dict(case, seed=4))["hits"])

    def test_kept_events_and_dropped_hits(self):
        for seed in (2, 5):
            case = {"kind": "rand", "seed": seed}
            whole = self.link_events(lst_cases.build_case(dict(case)))
            count = lst_stress.rand_count(case)
            self.assertEqual(len(whole), count)
            kept = self.link_events(lst_cases.build_case(dict(case, keep=[count - 1, 1])))
            self.assertEqual(kept, [whole[count - 1], whole[1]])
            layer = max(range(6), key=lambda k: len(whole[1][k]))
            gone = [0, len(whole[1][layer]) - 1]
            dropped = self.link_events(lst_cases.build_case(
                dict(case, keep=[1], drop={"1": {str(layer + 1): gone}})))
            expected = [list(hits) for hits in whole[1]]
            expected[layer] = expected[layer][1:-1]
            self.assertEqual(dropped, [expected])

    def test_tables_round_trip(self):
        families = set()
        for seed in self.SEEDS:
            family, tables = lst_stress.rand_tables({"seed": seed})
            families.add(family)
            shadow = dict(lst_regs.encode_tables(tables))
            decoded = lst_regs.decode_tables(shadow, tables["fit_coef"])
            for key in ("ing", "fit", "chi_shift", "chi_cut", "eta_thr", "dup_n"):
                self.assertEqual(decoded[key], tables[key], (seed, key))
            for engine in (0, 1):
                for key, value in tables["eng"][engine].items():
                    self.assertEqual(decoded["eng"][engine][key], value, (seed, engine, key))
        self.assertEqual(families, {"curved", "flat", "wide"})

    def test_road_tracks_fire(self):
        fired = 0
        for seed in self.SEEDS:
            _, tables = lst_stress.rand_tables({"seed": seed})
            rng = np.random.default_rng(seed)
            for engine in (0, 1):
                layers = lst_core.ENGINE_LAYERS[engine]
                for _ in range(5):
                    hits = lst_stress.road_hits(rng, tables, engine)
                    if hits is None:
                        continue
                    bins = {}
                    for name in ("seed", "x", "y"):
                        ing = tables["ing"][layers[name]]
                        phi = hits[layers[name]][0]
                        self.assertTrue(lst_stress.in_window(ing, phi))
                        bins[name] = (phi - ing["phi_low"]) >> ing["shift"]
                    self.assertTrue(lst_core.covering_roads(tables, engine, bins["seed"],
                                                            bins["x"], bins["y"]))
                    fired += 1
        self.assertGreater(fired, 50)


class Cases(unittest.TestCase):
    def test_every_case_builds(self):
        for name in sorted(os.listdir(CASES)):
            if not name.endswith(".json") or name.startswith("sample"):
                continue
            with open(os.path.join(CASES, name)) as f:
                case = json.load(f)
            stimulus = lst_cases.build_case(case)
            cycles = [(w[0], w[1]) for w in stimulus["hits"]]
            self.assertEqual(len(cycles), len(set(cycles)), f"{name}: two words in one cycle")
            model = lst_model.run_model(stimulus, lst_core.BUILD_DEFAULT)
            self.assertTrue(model["results"], name)


    def test_sequence_headers_and_steps(self):
        with open(os.path.join(CASES, "corrupt_steps.json")) as f:
            stimulus = lst_cases.build_case(json.load(f))
        words = {(cycle, layer + 1): word for cycle, layer, word, _ in stimulus["hits"]}
        # a corrupted header ahead of the words of its own tag, and a lost one
        self.assertEqual(words[(648, 3)], lst_core.header_word(11))
        self.assertEqual((words[(649, 3)] >> 28) & 0xFF, 10)
        self.assertEqual(words[(650, 3)], lst_core.trailer_word(10))
        self.assertNotIn((6912, 3), words)
        self.assertEqual(words[(6913, 3)] >> 62, lst_core.WORD_HIT)
        self.assertEqual(words[(6912, 1)], lst_core.header_word(39))

        with open(os.path.join(CASES, "odd_tags.json")) as f:
            stimulus = lst_cases.build_case(json.load(f))
        tags = [(word >> 28) & 0xFF for _, layer, word, _ in sorted(stimulus["hits"])
                if layer == 0 and word >> 62 == lst_core.WORD_HEADER]
        odd = [(11 + 4 * k) % 256 for k in range(64)]
        self.assertEqual(tags, [8, 9, 10] + odd + [9, 10, 11, 12, 13])

    def test_runs_of_every_build(self):
        bench = os.path.join(os.path.dirname(CASES), "..", "tb")
        for folder in ("minimal", "no_fit", "no_rz", "no_dedup"):
            with open(os.path.join(bench, folder, "runs")) as f:
                runs = [line.split() for line in f if line.strip() and line[0] != "#"]
            for name, *args in runs:
                path = [a.split("=", 1)[1] for a in args if a.startswith("+case=")][0]
                if os.path.basename(path).startswith("sample"):
                    continue
                with open(os.path.join(CASES, os.path.basename(path))) as f:
                    stimulus = lst_cases.build_case(json.load(f))
                model = lst_model.run_model(stimulus, lst_core.BUILDS[folder])
                self.assertTrue(model["results"], f"{folder}/{name}")


if __name__ == "__main__":
    unittest.main()
