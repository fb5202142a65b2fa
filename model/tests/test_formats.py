import binascii
import os
import random
import re
import tempfile
import unittest

import mtf_config as regs
import mtf_formats as fmt
import stim as stimfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def crc_reference(beats):
    """CRC-16/GENIBUS from the standard library: CCITT polynomial, preset 0xFFFF, inverted."""
    data = b"".join(beat.to_bytes(8, "big") for beat in beats)
    return binascii.crc_hqx(data, 0xFFFF) ^ 0xFFFF


def read_defs(small=False, wide=False):
    """Numeric localparams of rtl/mtf_defs.vh, full size or with MTF_SMALL and MTF_WIDE defined."""
    values = {}
    defines = {"MTF_SMALL": small, "MTF_WIDE": wide}
    taken = []      # one entry per open `ifdef, True where its branch is read
    namespace = {"clog2": lambda value: (value - 1).bit_length()}
    with open(os.path.join(ROOT, "rtl", "mtf_defs.vh")) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            if line.startswith("`ifdef") or line.startswith("`ifndef"):
                defined = defines.get(line.split()[1], False)
                taken.append(defined if line.startswith("`ifdef") else not defined)
            elif line.startswith("`else"):
                taken[-1] = not taken[-1]
            elif line.startswith("`endif"):
                taken.pop()
            elif line.startswith("localparam") and all(taken):
                match = re.match(r"localparam\s+(?:integer|\[[^\]]*\])\s+(\w+)\s*=\s*(.+);", line)
                name, expr = match.groups()
                expr = expr.replace("$clog2", "clog2")
                expr = re.sub(r"\d+'([bhd])([0-9a-fA-F_]+)",
                              lambda m: str(int(m.group(2).replace("_", ""),
                                                {"b": 2, "h": 16, "d": 10}[m.group(1)])), expr)
                expr = expr.replace("/", "//")
                ternary = re.match(r"(.+?)\?(.+):(.+)", expr)
                if ternary:
                    cond, then, other = ternary.groups()
                    expr = f"({then}) if ({cond}) else ({other})"
                values[name] = eval(expr, dict(namespace), dict(values))
    return values


class CrcTest(unittest.TestCase):
    def test_check_string(self):
        self.assertEqual(fmt.crc16_bytes(b"123456789"), 0xD64E)

    def test_single_beat_against_stdlib(self):
        for beat in (0x4000000000000001, 0x8000000012345678, 0xFFFFFFFFFFFFFFFF, 0):
            self.assertEqual(fmt.crc16_beats([beat]), crc_reference([beat]))

    def test_beat_is_fed_msb_first(self):
        beat = 0x3132333435363738       # ASCII "12345678"
        self.assertEqual(fmt.crc16_beats([beat]), fmt.crc16_bytes(b"12345678"))
        self.assertEqual(fmt.crc16_beats([beat]), crc_reference([beat]))

    def test_frames_fast_and_bitwise_agree(self):
        rng = random.Random(5)
        for length in (1, 2, 9, 33):
            beats = [rng.getrandbits(64) for _ in range(length)]
            expected = crc_reference(beats)
            self.assertEqual(fmt.crc16_beats(beats), expected)
            self.assertEqual(fmt.crc16_beats_fast(beats), expected)


class LaneBeatTest(unittest.TestCase):
    def test_header_fields(self):
        self.assertEqual(fmt.pack_lane_header(11, 0xABCDEF, 0x123), 0x6C00000123ABCDEF)
        self.assertEqual(fmt.unpack_lane_header(0x6C00000123ABCDEF),
                         {"lane": 11, "bunch_id": 0x123, "event_id": 0xABCDEF})

    def test_stub_fields(self):
        self.assertEqual(fmt.pack_stub(0x3FF, 0, 0, 0), 0x80000000FFC00000)
        self.assertEqual(fmt.pack_stub(0, 0xFFF, 0, 0), 0x80000000003FFC00)
        self.assertEqual(fmt.pack_stub(0, 0, 31, 0), 0x80000000000003E0)
        self.assertEqual(fmt.pack_stub(0, 0, 0, -1), 0x800000000000001F)
        self.assertEqual(fmt.pack_stub(0, 0, 0, -16), 0x8000000000000010)
        self.assertEqual(fmt.unpack_stub(0x800000000000001F)["bend"], -1)
        with self.assertRaises(ValueError):
            fmt.pack_stub(0, 0, 0, 16)
        with self.assertRaises(ValueError):
            fmt.pack_stub(1024, 0, 0, 0)

    def test_trailer_fields(self):
        self.assertEqual(fmt.pack_lane_trailer(32, 0xBEEF), 0xC00000000020BEEF)
        self.assertEqual(fmt.unpack_lane_trailer(0xC00000000020BEEF), {"count": 32, "crc": 0xBEEF})

    def test_stub_round_trip(self):
        rng = random.Random(1)
        for _ in range(200):
            stub = {"module": rng.randrange(1024), "strip": rng.randrange(4096),
                    "segment": rng.randrange(32), "bend": rng.randrange(-16, 16)}
            self.assertEqual(fmt.unpack_stub(fmt.pack_stub(**stub)), stub)

    def test_frame_trailer(self):
        stubs = [fmt.pack_stub(5, 6, 7, -3), fmt.pack_stub(8, 9, 10, 4)]
        beats = fmt.lane_frame(3, 77, 88, stubs)
        self.assertEqual(len(beats), 4)
        self.assertEqual(fmt.unpack_lane_trailer(beats[-1]),
                         {"count": 2, "crc": crc_reference(beats[:3])})


class GeometryTest(unittest.TestCase):
    def test_entry_words(self):
        entry = fmt.GeoEntry(phi_ref=-1, dz=0xABC, dphi=0x3FFFF, bscale=-2, overlap=2, valid=1,
                             r=0x1234, z_ref=-2)
        self.assertEqual(fmt.pack_geo(entry), [0xABCFFFFF, 0xAFFBFFFF, 0xFFFE1234])
        self.assertEqual(fmt.unpack_geo([0xABCFFFFF, 0xAFFBFFFF, 0xFFFE1234]), entry)

    def test_round_trip(self):
        rng = random.Random(2)
        for _ in range(200):
            entry = fmt.GeoEntry(phi_ref=rng.randrange(-(1 << 19), 1 << 19), dz=rng.randrange(4096),
                                 dphi=rng.randrange(1 << 18), bscale=rng.randrange(-512, 512),
                                 overlap=rng.randrange(4), valid=rng.randrange(2),
                                 r=rng.randrange(1 << 16), z_ref=rng.randrange(-(1 << 15), 1 << 15))
            self.assertEqual(fmt.unpack_geo(fmt.pack_geo(entry)), entry)


class OutputBeatTest(unittest.TestCase):
    def test_header_positions(self):
        status = [0] * 12
        status[11] = 6
        self.assertEqual(fmt.pack_header(0, 0, status), 6 << 69)
        self.assertEqual(fmt.pack_header(0, 0, [0] * 12, tag=15), 15 << 87)
        self.assertEqual(fmt.pack_header(0, 0, [0] * 12, n_stubs=384), 384 << 99)
        self.assertEqual(fmt.pack_header(0, 0, [0] * 12, sat=True), 1 << 86)
        self.assertEqual(fmt.pack_header(0, 0, [0] * 12, n_stub_drop=300), 255 << 108)
        self.assertEqual(fmt.pack_header(0xFFFFFF, 0xFFF, [0] * 12), (1 << 36) - 1)
        self.assertEqual(fmt.pack_header(0, 0, [0] * 12, n_overlap=1), 1 << 116)

    def test_header_round_trip(self):
        rng = random.Random(3)
        for _ in range(100):
            fields = {
                "event_id": rng.randrange(1 << 24), "bunch_id": rng.randrange(4096),
                "lane_status": [rng.randrange(7) for _ in range(12)],
                "n_tracks": rng.randrange(25), "n_cand": rng.randrange(25),
                "cand_ovf": rng.randrange(2), "list_full": rng.randrange(2),
                "fit_drop": rng.randrange(2), "track_ovf": rng.randrange(2), "sat": rng.randrange(2),
                "tag": rng.randrange(16), "dropped": rng.randrange(256),
                "n_stubs": rng.randrange(385), "n_stub_drop": rng.randrange(256),
                "n_overlap": rng.randrange(256),
            }
            beat = fmt.pack_header(**fields)
            self.assertLess(beat, 1 << 124)
            self.assertEqual(fmt.unpack_header(beat), fields)

    def test_track_positions(self):
        refs = [None] * 6
        refs[5] = (1, 31)
        self.assertEqual(fmt.pack_track(0, 0, 0, 0, 0, 0, 0, refs, 0), 63 << 115)
        self.assertEqual(fmt.pack_track(-1, 0, 0, 0, 0, 0, 0, [None] * 6, 0), 0x1FFFF)
        self.assertEqual(fmt.pack_track(0, -1, 0, 0, 0, 0, 0, [None] * 6, 0), 0x3FFFF << 17)
        self.assertEqual(fmt.pack_track(0, 0, 0, 0, 0, 0, 0, [None] * 6, 63, sat=True),
                         (63 << 121) | (1 << 127))
        self.assertEqual(fmt.pack_track(0, 0, 0, 0, 255, 1, 0x3F, [None] * 6, 0),
                         (255 << 63) | (1 << 71) | (0x3F << 79))
        with self.assertRaises(ValueError):
            fmt.pack_track(1 << 16, 0, 0, 0, 0, 0, 0, [None] * 6, 0)

    def test_track_round_trip(self):
        rng = random.Random(4)
        for _ in range(100):
            mask = rng.randrange(64)
            fields = {
                "qpt": rng.randrange(-(1 << 16), 1 << 16), "phi0": rng.randrange(-(1 << 17), 1 << 17),
                "cot": rng.randrange(-(1 << 13), 1 << 13), "z0": rng.randrange(-(1 << 13), 1 << 13),
                "chi2_rphi": rng.randrange(256), "chi2_rz": rng.randrange(256), "layer_mask": mask,
                "stub_ref": [(rng.randrange(2), rng.randrange(32)) if mask >> layer & 1 else None
                             for layer in range(6)],
                "fit_id": rng.randrange(64), "sat": rng.randrange(2),
            }
            self.assertEqual(fmt.unpack_track(fmt.pack_track(**fields)), fields)

    def test_trailer_positions(self):
        self.assertEqual(fmt.pack_trailer(24, 0xABCDEF, 9, n_cut=3, trunc=True),
                         24 | 3 << 5 | 1 << 10 | 0xABCDEF << 12 | 9 << 36)
        self.assertEqual(fmt.pack_trailer(0, 0, 0, abort=True), 1 << 11)
        self.assertEqual(fmt.unpack_trailer(fmt.pack_trailer(5, 17, 3)),
                         {"n_sent": 5, "n_cut": 0, "trunc": 0, "abort": 0, "event_id": 17, "tag": 3,
                          "vtx_valid": 0, "vtx_z0": 0, "vtx_sum": 0, "vtx_mask": 0})


class DefsTest(unittest.TestCase):
    def test_shared_constants_agree(self):
        defs = read_defs()
        common = [name for name in defs if hasattr(fmt, name)]
        self.assertGreater(len(common), 50)
        for name in common:
            self.assertEqual(getattr(fmt, name), defs[name], name)


class ConfigTest(unittest.TestCase):
    def test_reset_values(self):
        cfg = regs.Config()
        self.assertEqual((cfg.ht_thresh, cfg.min_layers, cfg.chi2_cut), (5, 4, 511))
        self.assertEqual((cfg.z0_win, cfg.cot_win, cfg.collect_margin), (4800, 8192, 0))
        self.assertEqual(cfg.bend_win, [64] * 6)
        self.assertEqual(cfg.z_win, [160] * 6)
        self.assertEqual(cfg.bank_owner, [15] * 16)
        self.assertEqual(cfg.read(0x000), 0x4D544631)
        self.assertEqual(cfg.en, 0)

    def test_geometry_commit_on_word_2(self):
        cfg = regs.Config()
        self.assertTrue(cfg.write(0x4000 + 16 * 5 + 0, 0x11111111))
        self.assertTrue(cfg.write(0x4000 + 16 * 5 + 4, 0x22222222))
        self.assertIsNone(cfg.geo[5])
        self.assertTrue(cfg.write(0x4000 + 16 * 5 + 8, 0x33333333))
        self.assertEqual(fmt.pack_geo(cfg.geo[5]), [0x11111111, 0x22222222, 0x33333333])
        # The staging registers are shared, so word 2 of another entry takes
        # the words staged last, whatever entry they were written for.
        self.assertTrue(cfg.write(0x4000 + 16 * 9 + 0, 0x44444444))
        self.assertTrue(cfg.write(0x4000 + 16 * 7 + 8, 0x55555555))
        self.assertEqual(fmt.pack_geo(cfg.geo[7]), [0x44444444, 0x22222222, 0x55555555])
        self.assertIsNone(cfg.geo[9])
        self.assertEqual(cfg.read(0x4000 + 16 * 7 + 4), 0x22222222)

    def test_geometry_word_3_unmapped(self):
        cfg = regs.Config()
        self.assertFalse(cfg.write(0x4000 + 16 * 5 + 12, 1))
        self.assertIsNone(cfg.geo[5])

    def test_refused_writes(self):
        cfg = regs.Config()
        self.assertFalse(cfg.write(0x010, 0))
        self.assertFalse(cfg.write(0x010, 7))
        self.assertEqual(cfg.ht_thresh, 5)
        self.assertTrue(cfg.write(0x010, 6))
        self.assertEqual(cfg.ht_thresh, 6)
        self.assertFalse(cfg.write(0x014, 1))
        self.assertEqual(cfg.min_layers, 4)
        self.assertTrue(cfg.write(0x010, 0xFFFFFF03))     # reserved bits ignored
        self.assertEqual(cfg.ht_thresh, 3)
        self.assertFalse(cfg.write(0x000, 1))
        self.assertFalse(cfg.write(0x050, 1))
        self.assertFalse(cfg.write(0x0AC, 1))
        self.assertFalse(cfg.write(0x012, 5))
        self.assertFalse(cfg.write(0x030, 5))
        self.assertFalse(cfg.write(0x114, 5))
        self.assertFalse(cfg.write(0x23C, 5))
        self.assertFalse(cfg.write(0x028, 5, strobe=0x7))
        self.assertEqual(len(cfg.refused), 11)

    def test_register_decode(self):
        cfg = regs.Config()
        cfg.write(0x044, 0x76543210)
        self.assertEqual(cfg.bank_owner[8:], [0, 1, 2, 3, 4, 5, 6, 7])
        cfg.write(0x144, 0xFFFFFFFF)
        self.assertEqual(cfg.bend_win[2], 1023)
        cfg.write(0x1A0, 1234)
        self.assertEqual(cfg.r_nom[5], 1234)
        cfg.write(0x1B0, 77)
        self.assertEqual(cfg.var_z[5], 77)
        cfg.write(0x238, 0xFFFFFFFF)
        self.assertEqual(cfg.inv_dr[14], (1 << 18) - 1)
        cfg.write(0x1000 + 8 * (32 * 3 + 17) + 4, 0x12345)
        self.assertEqual(cfg.ms[3][17][1], 0x2345)
        self.assertEqual(cfg.ms[3][17][0], 0)
        cfg.write(0x004, 7)
        self.assertEqual((cfg.en, cfg.relock_count, cfg.cnt_clr_count), (1, 1, 1))
        self.assertEqual(cfg.read(0x004), 1)


class StimFileTest(unittest.TestCase):
    def test_round_trip_and_timing(self):
        header = fmt.pack_lane_header(2, 1, 1)
        stub = fmt.pack_stub(1, 2, 3, 4)
        trailer = fmt.pack_lane_trailer(1, 0x1234)
        first = stimfile.StimEvent(0)
        first.frames[2] = stimfile.LaneFrame(2, 3, [(header, False), (None, False), (stub, True),
                                                     (trailer, True)])
        first.truths.append({"id": 0, "qpt": 0.25})
        first.stub_truth[0] = [(2, 0)]
        second = stimfile.StimEvent(1)
        second.frames[2] = stimfile.LaneFrame(2, 0, stimfile.make_tokens([header] + [stub] * 40))
        third = stimfile.StimEvent(2)
        third.frames[2] = stimfile.LaneFrame(2, 0, stimfile.make_tokens([header, trailer], {1}))
        stim = stimfile.Stim(writes=[(0x10, 5)], events=[first, second, third])
        with tempfile.TemporaryDirectory() as folder:
            path = os.path.join(folder, "s.hex")
            stimfile.write_stim(path, stim)
            with open(path) as handle:
                text = handle.read()
            self.assertIn("C 10 00000005\n", text)
            self.assertIn(f"L 2 3 {header:016x} - {stub:016x}! {trailer:016x}\n", text)
            self.assertIn(f"L 2 0 {header:016x} {trailer:016x}!\n", text)
            back = stimfile.read_stim(path)
        self.assertEqual(back.writes, [(0x10, 5)])
        self.assertEqual(back.events[0].frames[2].tokens, first.frames[2].tokens)
        self.assertEqual(back.events[0].truths, [{"id": 0, "qpt": 0.25}])
        self.assertEqual(back.events[0].stub_truth, {0: [(2, 0)]})
        beats = stimfile.lane_beats(back)[2]
        # Event 0 from cycle 3 with one idle token. Event 1 is 41 tokens long
        # from cycle 36, so event 2 waits for it and starts at cycle 77.
        self.assertEqual([beat.cycle for beat in beats[:3]], [3, 5, 6])
        self.assertEqual([beat.tlast for beat in beats[:3]], [False, True, True])
        self.assertEqual(beats[3].cycle, 36)
        self.assertEqual(beats[43].cycle, 76)
        self.assertEqual((beats[44].cycle, beats[45].cycle, beats[45].tlast), (77, 78, False))
        self.assertEqual(len(beats), 46)
        self.assertEqual(beats[1].stub_index, 0)
        self.assertEqual(beats[43].stub_index, 39)


if __name__ == "__main__":
    unittest.main()
