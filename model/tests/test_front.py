import binascii
import unittest

import numpy as np

import mtf_config as regs
import mtf_formats as fmt
import mtf_front as front
import stim as stimfile
import toysim

OK, MISSING, MISMATCH, CRC, PROTOCOL, OVERLONG, TRUNCATED = range(7)


def crc_reference(beats):
    data = b"".join(beat.to_bytes(8, "big") for beat in beats)
    return binascii.crc_hqx(data, 0xFFFF) ^ 0xFFFF


def owner_config(**entries):
    """Banks 0 to 11 owned by lanes 0 to 11, and the given geometry entries."""
    cfg = regs.Config()
    cfg.write(0x040, 0x76543210)
    cfg.write(0x044, 0xFFFFBA98)
    for module, entry in entries.items():
        words = fmt.pack_geo(entry)
        for word in range(3):
            cfg.write(0x4000 + 16 * int(module[1:]) + 4 * word, words[word])
    cfg.write(0x004, 1)
    return cfg


def frame_tokens(lane, event_id=5, bunch_id=6, stubs=(), lane_id=None, crc_xor=0, count=None,
                 trailer=True, idle_before_trailer=0, extra=(), flip=()):
    """Tokens of one lane frame. extra beats go after the stubs and are not counted."""
    header = fmt.pack_lane_header(lane if lane_id is None else lane_id, event_id, bunch_id)
    beats = [header] + list(stubs)
    crc = crc_reference(beats) ^ crc_xor
    beats += list(extra)
    tokens = stimfile.make_tokens(beats, flip)
    if trailer:
        tokens += [(None, False)] * idle_before_trailer
        trailer_beat = fmt.pack_lane_trailer(len(stubs) if count is None else count, crc)
        tokens.append((trailer_beat, "trailer" not in flip))
    return tokens


def make_stim(events):
    """events: list of (slot, {lane: (skew, tokens)})."""
    stim = stimfile.Stim()
    for slot, lanes in events:
        event = stimfile.StimEvent(slot)
        for lane, (skew, tokens) in lanes.items():
            event.frames[lane] = stimfile.LaneFrame(lane, skew, tokens)
        stim.events.append(event)
    return stim


def entry(**fields):
    base = {"phi_ref": 0, "dz": 0, "dphi": 0, "bscale": 0, "overlap": 0, "valid": 1, "r": 0,
            "z_ref": 0}
    base.update(fields)
    return fmt.GeoEntry(**base)


def fstub(phi, inc, col_lo=0, col_hi=31, valid=True):
    return front.FStub(phi=phi, r=0, z=0, inc=inc, col_lo=col_lo, col_hi=col_hi,
                       win_valid=valid, ovl=False)


# SCAN ORDER WRITTEN OUT: 15, 16, 14, 17, ..., 0, 31
SCAN_ORDER = [col for pair in zip(range(15, -1, -1), range(16, 32)) for col in pair]


class FormatStubTest(unittest.TestCase):
    def setUp(self):
        self.cfg = owner_config(
            m5=entry(phi_ref=1000, dphi=3000, dz=30, z_ref=-100, r=7360, bscale=85),
            m6=entry(phi_ref=1000, dphi=1024, bscale=85, overlap=2),
            m7=entry(phi_ref=-5000, dphi=6144, overlap=1),
            m8=entry(phi_ref=(1 << 19) - 1, dphi=2048),
            m9=entry(valid=0),
            m70=entry(bscale=85),
            m130=entry(bscale=85),
            m900=entry(),
        )
        self.cfg.write(0x028, 72096)

    def test_coordinates(self):
        stub = front.format_stub(self.cfg, 0, fmt.pack_stub(5, 5, 3, 3))
        # 5 * 3000 / 2048 = 7.32 rounds to 7; 7360 * 72096 / 65536 = 8096.72 rounds to 8097
        self.assertEqual((stub.phi, stub.z, stub.r, stub.inc), (1007, -10, 7360, 8097))
        self.assertFalse(stub.ovl)
        self.assertEqual(front.format_stub(self.cfg, 0, fmt.pack_stub(5, 7, 0, 0)).phi, 1010)

    def test_phi_rounds_half_up(self):
        self.assertEqual(front.format_stub(self.cfg, 0, fmt.pack_stub(6, 1, 0, 0)).phi, 1001)
        self.assertEqual(front.format_stub(self.cfg, 0, fmt.pack_stub(6, 3, 0, 0)).phi, 1002)
        self.assertEqual(front.format_stub(self.cfg, 0, fmt.pack_stub(7, 2, 0, 0)).phi, -4994)

    def test_phi_wraps(self):
        self.assertEqual(front.format_stub(self.cfg, 0, fmt.pack_stub(8, 1, 0, 0)).phi, -(1 << 19))

    def test_overlap_flag(self):
        self.assertTrue(front.format_stub(self.cfg, 0, fmt.pack_stub(6, 0, 0, 0)).ovl)
        self.assertTrue(front.format_stub(self.cfg, 0, fmt.pack_stub(7, 0, 0, 0)).ovl)

    def test_column_window(self):
        def window(bend, lane=0):
            stub = front.format_stub(self.cfg, lane, fmt.pack_stub({0: 5, 2: 130}[lane], 0, 0, bend))
            return stub.col_lo, stub.col_hi, stub.win_valid
        # bend 0: (1024 -+ 64) / 64 gives columns 15 to 17 around q/pT = 0
        self.assertEqual(window(0), (15, 17, True))
        # bend 3: u = 255, 1215 / 64 = 18.98 and 1343 / 64 = 20.98
        self.assertEqual(window(3), (18, 20, True))
        # bend 12: u = 1020, columns 30 to 32 clipped to 31
        self.assertEqual(window(12), (30, 31, True))
        # bend -12: u = -1020, -60 / 64 floors to -1, clipped to 0
        self.assertEqual(window(-12), (0, 1, True))
        # bend +-15 falls outside the array
        self.assertFalse(window(15)[2])
        self.assertFalse(window(-15)[2])
        self.assertEqual(window(-15)[:2], (0, -3))
        self.cfg.write(0x104 + 32 * 0, 0)
        self.assertEqual(window(3), (19, 19, True))
        self.assertEqual(window(3, lane=2), (18, 20, True))

    def test_drops(self):
        self.assertIsNone(front.format_stub(self.cfg, 0, fmt.pack_stub(9, 0, 0, 0)))
        self.assertIsNone(front.format_stub(self.cfg, 1, fmt.pack_stub(5, 0, 0, 0)))
        self.assertIsNone(front.format_stub(self.cfg, 0, fmt.pack_stub(10, 0, 0, 0)))
        self.assertIsNone(front.format_stub(self.cfg, 14 % 12, fmt.pack_stub(900, 0, 0, 0)))
        self.assertIsNotNone(front.format_stub(self.cfg, 1, fmt.pack_stub(70, 0, 0, 0)))


class HoughFillTest(unittest.TestCase):
    def test_lower_edge(self):
        # phi at -32 bins and one bin per column: b(m) = m - 16
        page = front.ht_fill([[], [], [], [fstub(-131072, 65536)]])
        expected = np.zeros((32, 64), dtype=np.int64)
        expected[15][0] = 8
        for col in range(16, 32):
            expected[col][col - 16] = 8
            expected[col][col - 15] = 8
        np.testing.assert_array_equal(page, expected)

    def test_upper_edge(self):
        # phi at +31 bins: b(m) = m + 47, clipped at bin 63
        page = front.ht_fill([[fstub(126976, 65536)]])
        expected = np.zeros((32, 64), dtype=np.int64)
        for col in range(0, 15):
            expected[col][col + 47] = 1
            expected[col][col + 48] = 1
        expected[15][62] = expected[15][63] = 1
        expected[16][63] = 1
        np.testing.assert_array_equal(page, expected)

    def test_straight_stub_near_zero_qpt(self):
        page = front.ht_fill([[fstub(100, 0, 15, 16)]])
        expected = np.zeros((32, 64), dtype=np.int64)
        expected[15][32] = expected[16][32] = 1
        np.testing.assert_array_equal(page, expected)

    def test_half_bin_slope(self):
        # half a bin per column from phi = half a bin: b(m) = floor((m - 15) / 2) + 32
        page = front.ht_fill([[fstub(2048, 32768)]])
        self.assertEqual(list(np.nonzero(page[15])[0]), [32])
        self.assertEqual(list(np.nonzero(page[16])[0]), [32, 33])
        self.assertEqual(list(np.nonzero(page[14])[0]), [31, 32])
        self.assertEqual(list(np.nonzero(page[0])[0]), [24, 25])
        self.assertEqual(list(np.nonzero(page[31])[0]), [40])

    def test_invalid_window_and_lane_bits(self):
        page = front.ht_fill([[fstub(0, 0, 3, 2, valid=False)]])
        self.assertFalse(page.any())
        stub = fstub(0, 0)
        page = front.ht_fill([[stub]] + [[]] * 10 + [[stub]])
        self.assertEqual(int(page[7][32]), 0x801)
        self.assertEqual(int(np.count_nonzero(page)), 32)


class ReadoutTest(unittest.TestCase):
    def setUp(self):
        self.cfg = regs.Config()

    @staticmethod
    def put(page, col, bin_index, layers):
        for layer in range(layers):
            page[col][bin_index] |= 1 << (2 * layer)

    def cells(self, page, mask=0xFFF):
        cands, count, ovf = front.ht_readout(self.cfg, page, mask)
        self.assertEqual(count, len(cands))
        self.assertEqual([cand.rank for cand in cands], list(range(len(cands))))
        return [(cand.col, cand.bin, cand.count) for cand in cands], ovf

    def test_scan_positions(self):
        self.assertEqual([front.scan_position(col) for col in SCAN_ORDER], list(range(32)))

    def test_layer_count_and_good_mask(self):
        page = np.zeros((32, 64), dtype=np.int64)
        page[3][4] = 0b000101010101        # lanes 0, 2, 4, 6, 8: five layers
        page[9][9] = 0b111111111111        # six layers, both lanes of each
        page[20][20] = 0b000000000011      # one layer twice
        counts = front.layer_counts(page, 0xFFF)
        self.assertEqual((counts[3][4], counts[9][9], counts[20][20]), (5, 6, 1))
        self.assertEqual(front.layer_counts(page, 0xEFF)[3][4], 4)
        self.assertEqual(front.layer_counts(page, 0x555)[9][9], 6)
        self.assertEqual(self.cells(page)[0], [(9, 9, 6), (3, 4, 5)])
        self.assertEqual(self.cells(page, 0xEFF)[0], [(9, 9, 6)])

    def test_threshold(self):
        page = np.zeros((32, 64), dtype=np.int64)
        self.put(page, 10, 10, 4)
        self.assertEqual(self.cells(page)[0], [])
        self.cfg.write(0x010, 4)
        self.assertEqual(self.cells(page)[0], [(10, 10, 4)])

    def test_equal_neighbours_keep_earlier_scan_position(self):
        page = np.zeros((32, 64), dtype=np.int64)
        self.put(page, 15, 10, 5)
        self.put(page, 16, 10, 5)
        self.assertEqual(self.cells(page)[0], [(15, 10, 5)])

    def test_equal_neighbours_in_a_column_keep_lower_bin(self):
        page = np.zeros((32, 64), dtype=np.int64)
        self.put(page, 16, 11, 5)
        self.put(page, 16, 10, 5)
        self.assertEqual(self.cells(page)[0], [(16, 10, 5)])

    def test_diagonal_neighbour(self):
        page = np.zeros((32, 64), dtype=np.int64)
        self.put(page, 14, 20, 5)
        self.put(page, 15, 21, 5)
        self.assertEqual(self.cells(page)[0], [(15, 21, 5)])

    def test_greater_count_wins_over_key(self):
        page = np.zeros((32, 64), dtype=np.int64)
        self.put(page, 19, 30, 5)
        self.put(page, 20, 30, 6)
        self.assertEqual(self.cells(page)[0], [(20, 30, 6)])

    def test_suppressed_cell_still_suppresses(self):
        # 14 loses to 15, and 13 still loses to 14 although 14 is not kept
        page = np.zeros((32, 64), dtype=np.int64)
        for col in (13, 14, 15):
            self.put(page, col, 5, 5)
        self.assertEqual(self.cells(page)[0], [(15, 5, 5)])

    def test_separated_cells_both_kept(self):
        page = np.zeros((32, 64), dtype=np.int64)
        self.put(page, 10, 5, 5)
        self.put(page, 10, 7, 5)
        self.assertEqual(self.cells(page)[0], [(10, 5, 5), (10, 7, 5)])

    def test_rank_order(self):
        page = np.zeros((32, 64), dtype=np.int64)
        self.put(page, 31, 63, 6)
        self.put(page, 0, 0, 6)
        self.put(page, 15, 40, 5)
        self.put(page, 15, 38, 5)
        self.put(page, 16, 2, 5)
        self.assertEqual(self.cells(page)[0],
                         [(0, 0, 6), (31, 63, 6), (15, 38, 5), (15, 40, 5), (16, 2, 5)])

    def cap_page(self, cells):
        page = np.zeros((32, 64), dtype=np.int64)
        for col, bin_index in cells:
            self.put(page, col, bin_index, 5)
        return page

    def test_candidate_cap(self):
        grid = [(col, bin_index) for col in range(0, 32, 2) for bin_index in (0, 2)]
        ranked = [(col, bin_index) for col in SCAN_ORDER for bin_index in (0, 2) if col % 2 == 0]
        kept, ovf = self.cells(self.cap_page(grid[:30]))
        self.assertTrue(ovf)
        order = [cell for cell in ranked if cell in grid[:30]]
        self.assertEqual([(col, bin_index) for col, bin_index, _ in kept], order[:24])
        kept, ovf = self.cells(self.cap_page(grid[:24]))
        self.assertFalse(ovf)
        self.assertEqual(len(kept), 24)
        kept, ovf = self.cells(self.cap_page(grid[:25]))
        self.assertTrue(ovf)
        self.assertEqual(len(kept), 24)

    def test_windows(self):
        self.cfg.write(0x100, 7360)
        self.cfg.write(0x028, 72096)
        self.cfg.write(0x024, 16)
        lo, hi = front.cand_windows(self.cfg, 20, 40)
        # inc_0 = 8097; 40 * 65536 - 2^21 - 5 * 8097 - 16 and 41 * 65536 - 2^21 - 1 - 4 * 8097 + 16
        self.assertEqual((lo[0], hi[0]), (483787, 557451))
        self.assertEqual((lo[1], hi[1]), (524272, 589839))


class CollectTest(unittest.TestCase):
    def setUp(self):
        self.cfg = regs.Config()

    @staticmethod
    def cand(col=5, lo=160, hi=320):
        return front.Cand(rank=0, col=col, bin=0, count=5, lo=[lo] * 6, hi=[hi] * 6)

    @staticmethod
    def stub(phi, col_lo=0, col_hi=31, valid=True, z=0):
        return front.FStub(phi=phi, r=100 + phi, z=z, inc=0, col_lo=col_lo, col_hi=col_hi,
                           win_valid=valid, ovl=False)

    def test_list_full_and_replay_order(self):
        stored = [[] for _ in range(12)]
        stored[0] = [self.stub(12, z=0), self.stub(12, z=1), self.stub(12, z=2)]
        stored[1] = [self.stub(12, z=10), self.stub(12, z=11)]
        stored[2] = [self.stub(15, z=20)]
        cands, refused = front.collect(self.cfg, [self.cand()], stored)
        lists = cands[0].lists
        self.assertEqual(refused, 1)
        self.assertEqual([(stub.lane_sel, stub.slot, stub.z) for stub in lists[0]],
                         [(0, 0, 0), (1, 0, 10), (0, 1, 1), (1, 1, 11)])
        self.assertEqual([(stub.lane_sel, stub.slot, stub.phi, stub.r) for stub in lists[1]],
                         [(0, 0, 15, 115)])
        self.assertEqual([len(stubs) for stubs in lists[2:]], [0, 0, 0, 0])

    def test_window_edges_inclusive(self):
        stored = [[self.stub(phi) for phi in (9, 10, 20, 21)]] + [[] for _ in range(11)]
        cands, refused = front.collect(self.cfg, [self.cand()], stored)
        self.assertEqual([stub.phi for stub in cands[0].lists[0]], [10, 20])
        self.assertEqual(refused, 0)

    def test_column_window(self):
        stored = [[self.stub(15, 3, 5), self.stub(15, 3, 4), self.stub(15, 5, 5),
                   self.stub(15, 0, 31, valid=False)]] + [[] for _ in range(11)]
        cands, _ = front.collect(self.cfg, [self.cand(col=5)], stored)
        self.assertEqual([stub.slot for stub in cands[0].lists[0]], [0, 2])

    def test_stub_joins_every_matching_candidate(self):
        stored = [[] for _ in range(12)]
        stored[5] = [self.stub(15)]
        cands, _ = front.collect(self.cfg, [self.cand(), self.cand(col=7)], stored)
        for cand in cands:
            self.assertEqual([(stub.lane_sel, stub.slot) for stub in cand.lists[2]], [(1, 0)])


class LinkTest(unittest.TestCase):
    def run_link(self, events):
        releases, late = front.link_rx(make_stim(events))
        return releases, late

    def test_first_window(self):
        releases, late = self.run_link([(0, {0: (0, frame_tokens(0)), 1: (8, frame_tokens(1)),
                                             2: (9, frame_tokens(2))})])
        self.assertEqual(len(releases), 1)
        self.assertEqual(releases[0].start, 9)
        self.assertEqual(releases[0].status[:3], [OK, OK, MISSING])
        self.assertEqual(late[2], 1)

    def test_second_window_edges(self):
        # Lock at 0, so window 1 runs from 28 to 44
        releases, late = self.run_link([(0, {0: (0, frame_tokens(0)), 3: (28, frame_tokens(3)),
                                             4: (27, frame_tokens(4)), 5: (44, frame_tokens(5)),
                                             6: (45, frame_tokens(6))})])
        self.assertEqual(len(releases), 2)
        self.assertEqual((releases[1].k, releases[1].start, releases[1].tag), (1, 45, 1))
        self.assertEqual([lane for lane in range(12) if releases[1].status[lane] == OK], [3, 5])
        self.assertEqual([late[lane] for lane in (3, 4, 5, 6)], [0, 1, 0, 1])

    def test_unlock_after_four_empty_slots(self):
        releases, _ = self.run_link([(0, {0: (0, frame_tokens(0))}),
                                     (5, {0: (3, frame_tokens(0))})])
        self.assertEqual(releases[1].start, 183 + 9)
        releases, _ = self.run_link([(0, {0: (0, frame_tokens(0))}),
                                     (4, {0: (3, frame_tokens(0))})])
        self.assertEqual(releases[1].start, 144 + 9)

    def test_trailer_deadline(self):
        # S = 9, so the trailer must come by cycle 43
        stubs = [fmt.pack_stub(1, 2, 3, 4)]
        releases, _ = self.run_link([(0, {
            0: (0, frame_tokens(0, stubs=stubs, idle_before_trailer=41)),
            1: (0, frame_tokens(1, stubs=stubs, idle_before_trailer=42)),
        })])
        self.assertEqual(releases[0].status[:2], [OK, TRUNCATED])

    def test_status_codes_and_priority(self):
        stubs = [fmt.pack_stub(1, 2, 3, 4), fmt.pack_stub(5, 6, 7, -8)]
        many = [fmt.pack_stub(lane, 0, 0, 0) for lane in range(33)]
        lanes = {
            0: (0, frame_tokens(0, stubs=stubs)),
            1: (0, frame_tokens(1, stubs=stubs, crc_xor=1)),
            2: (0, frame_tokens(2, event_id=9, stubs=stubs, crc_xor=1)),
            3: (0, frame_tokens(3, lane_id=2, stubs=stubs, crc_xor=1)),
            4: (0, frame_tokens(4, stubs=many, count=5)),
            5: (0, frame_tokens(5, stubs=stubs, trailer=False)),
            6: (0, frame_tokens(6, stubs=stubs, flip=("trailer",))),
            7: (0, frame_tokens(7, stubs=stubs, extra=[0x0000000000000123])),
            8: (0, frame_tokens(8, stubs=stubs, count=3)),
            9: (0, frame_tokens(9, stubs=stubs, flip=(1,))),
            11: (9, frame_tokens(11, stubs=stubs)),
        }
        releases, late = self.run_link([(0, lanes), (1, {5: (0, frame_tokens(5, event_id=6))})])
        self.assertEqual(len(releases), 2)
        self.assertEqual(releases[0].status, [OK, CRC, MISMATCH, PROTOCOL, OVERLONG, TRUNCATED,
                                              PROTOCOL, PROTOCOL, PROTOCOL, PROTOCOL, MISSING, MISSING])
        self.assertEqual((releases[0].event_id, releases[0].bunch_id), (5, 6))
        self.assertEqual(late, [0] * 11 + [1])
        self.assertEqual(releases[1].status[5], OK)
        self.assertEqual(releases[1].event_id, 6)

    def test_majority_and_lowest_lane(self):
        def ref(ids):
            lanes = {lane: (0, frame_tokens(lane, event_id=ev, bunch_id=bunch))
                     for lane, (ev, bunch) in ids.items()}
            release = self.run_link([(0, lanes)])[0][0]
            return (release.event_id, release.bunch_id), release.status
        pair, status = ref({lane: (1, 1) if lane < 6 else (2, 2) for lane in range(12)})
        self.assertEqual(pair, (1, 1))
        self.assertEqual(status, [OK] * 6 + [MISMATCH] * 6)
        pair, _ = ref({lane: (lane // 4, 0) for lane in range(12)})
        self.assertEqual(pair, (0, 0))
        pair, status = ref({5: (7, 7), 6: (7, 7), 2: (8, 8), 9: (8, 8)})
        self.assertEqual(pair, (8, 8))
        self.assertEqual([status[lane] for lane in (2, 5, 6, 9)], [OK, MISMATCH, MISMATCH, OK])
        pair, _ = ref({0: (1, 1), 1: (1, 1), 2: (1, 1), 3: (2, 2), 4: (2, 2), 5: (2, 2), 6: (2, 2)})
        self.assertEqual(pair, (2, 2))
        pair, _ = ref({0: (1, 1), 1: (1, 2), 2: (1, 2)})
        self.assertEqual(pair, (1, 2))

    def test_late_frame_opens_no_event(self):
        lanes = {lane: (0, frame_tokens(lane)) for lane in range(11)}
        lanes[11] = (20, frame_tokens(11, event_id=99))
        releases, late = self.run_link([(0, lanes)])
        self.assertEqual(len(releases), 1)
        self.assertEqual(releases[0].status[11], MISSING)
        self.assertEqual(late[11], 1)

    def test_second_header_in_the_same_window_is_late(self):
        releases, late = self.run_link([(0, {0: (0, frame_tokens(0) + frame_tokens(0))})])
        self.assertEqual(len(releases), 1)
        self.assertEqual(releases[0].status[0], OK)
        self.assertEqual(late[0], 1)

    def test_tags_count_releases(self):
        releases, _ = self.run_link([(slot, {0: (0, frame_tokens(0))}) for slot in range(18)])
        self.assertEqual([release.tag for release in releases], list(range(16)) + [0, 1])


class FrontEventTest(unittest.TestCase):
    def test_drops_slots_and_masking(self):
        cfg = owner_config(m0=entry(overlap=1, phi_ref=4096 * 10), m1=entry(phi_ref=4096 * 10),
                           m2=entry(valid=0), m64=entry(phi_ref=4096 * 10),
                           m128=entry(phi_ref=-4096 * 20))
        cfg.write(0x010, 1)
        lane0 = [fmt.pack_stub(0, 0, 0, 0), fmt.pack_stub(2, 0, 0, 0), fmt.pack_stub(64, 0, 0, 0),
                 fmt.pack_stub(1, 0, 0, 0)]
        lanes = {
            0: (0, frame_tokens(0, stubs=lane0)),
            1: (0, frame_tokens(1, stubs=[fmt.pack_stub(64, 0, 0, 0)])),
            2: (0, frame_tokens(2, stubs=[fmt.pack_stub(2, 0, 0, 0), fmt.pack_stub(128, 0, 0, 0)],
                                crc_xor=1)),
            3: (0, frame_tokens(3, event_id=1, stubs=[fmt.pack_stub(2, 0, 0, 0)])),
        }
        events, _ = front.run_front(cfg, make_stim([(0, lanes)]))
        ev = events[0]
        self.assertEqual(ev.lane_status[:4], [OK, OK, CRC, MISMATCH])
        self.assertEqual((ev.n_stubs, ev.n_stub_drop, ev.n_overlap), (3, 3, 1))
        self.assertEqual(ev.stub_src, {(0, 0): (0, 0), (0, 1): (0, 3), (1, 0): (0, 0)})
        self.assertEqual([len(stubs) for stubs in ev.stored[:3]], [2, 1, 0])
        # Lane 2 votes near bin 12 but is masked, so only the cell of lanes 0 and 1 is kept
        self.assertEqual([(cand.col, cand.bin, cand.count) for cand in ev.cands], [(15, 42, 1)])
        self.assertEqual([(stub.lane_sel, stub.slot) for stub in ev.cands[0].lists[0]],
                         [(0, 0), (1, 0), (0, 1)])


class ToyMuonTest(unittest.TestCase):
    def test_every_toy_muon_is_found(self):
        # Without noise each muon leaves a stub on all six layers, so some
        # candidate must list its own stubs on at least five of them.
        parsed = toysim.parse_args(["--events", "40", "--seed", "9", "--muons", "1",
                                    "--out", "unused"])
        rng = np.random.default_rng(9)
        stats = {"overlap_hit": 0, "overlap_missed": 0, "muon_stubs_cut": 0}
        stim = stimfile.Stim(writes=toysim.config_writes())
        stim.events = [toysim.build_event(index, parsed, rng, [0] * 12, {}, stats)
                       for index in range(40)]
        cfg = regs.from_stim(stim)
        events, late = front.run_front(cfg, stim)
        self.assertEqual(len(events), 40)
        self.assertEqual(late, [0] * 12)
        for index, ev in enumerate(events):
            own = set(stim.events[index].stub_truth[0])
            self.assertGreaterEqual(len({lane // 2 for lane, _ in own}), 6)
            best = 0
            for cand in ev.cands:
                layers = set()
                for layer, stubs in enumerate(cand.lists):
                    for stub in stubs:
                        lane = 2 * layer + stub.lane_sel
                        source = ev.stub_src[(lane, stub.slot)]
                        if source[0] == index and (lane, source[1]) in own:
                            layers.add(layer)
                best = max(best, len(layers))
            self.assertGreaterEqual(best, 5, f"event {index}")


if __name__ == "__main__":
    unittest.main()
