import unittest

import mtf_config as regs
import mtf_formats as fmt
import mtf_vertex

SIX = 0b111111


def track(z0, qpt=0, layer_mask=SIX, sat=False):
    return {"z0": z0, "qpt": qpt, "layer_mask": layer_mask, "sat": bool(sat)}


def config(**values):
    cfg = regs.Config()
    for name, value in values.items():
        setattr(cfg, name, value)
    return cfg


def result(valid, z0, total, mask):
    return {"vtx_valid": valid, "vtx_z0": z0, "vtx_sum": total, "vtx_mask": mask}


# Expected values below are worked by hand from the interface specification,
# section "Vertex", with the reset registers unless a case sets them:
# VTX_BIN_SHIFT 6, VTX_MIN_LAYERS 4, VTX_WIN 96, VTX_MIN_SUM 1 and weights
# 100, 64, 38, 27, ... for |QPT| >>> 10 = 0, 1, 2, 3, ...
class VertexTest(unittest.TestCase):
    def check(self, tracks, expected, cfg=None):
        self.assertEqual(mtf_vertex.vertex(cfg or config(), tracks), expected)

    def test_lone_track_in_bin_64(self):
        # H[64] = 100, so windows 63, 64 and 65 sum 100 and window 64 has the
        # larger centre bin: VTX_Z0 = 0 * 64 + 32.
        self.check([track(10)], result(1, 32, 100, 0b1))

    def test_negative_z0_rounds_down(self):
        # -1 >>> 6 = -1, bin 63, centre -64 + 32
        self.check([track(-1)], result(1, -32, 100, 0b1))

    def test_two_adjacent_bins(self):
        # Bin 64 weight 64 (|QPT| 1100), bin 65 weight 38 (|QPT| 2100).
        # W[64] = W[65] = 102 and H[64] = 64 > H[65] = 38, so window 64.
        self.check([track(40, 1100), track(100, -2100)], result(1, 32, 102, 0b11))
        # The heavier bin above: window 65, centre 64 + 32 = 96
        self.check([track(40, 2100), track(100, -1100)], result(1, 96, 102, 0b11))
        # Equal bins: window 64, the lower one
        self.check([track(40, 2100), track(100, 2100)], result(1, 32, 76, 0b11))

    def test_equal_windows_in_two_clusters(self):
        # Lone tracks of weight 64 in bins 30 and 90 give equal sums and
        # centre bins, so window 30: (30 - 64) * 64 + 32 = -2144.
        self.check([track(-2150, 1024), track(1700, -1024)], result(1, -2144, 64, 0b01))
        self.check([track(1700, 1024), track(-2150, -1024)], result(1, -2144, 64, 0b10))

    def test_heavier_window_wins(self):
        # Bin 30 weight 100, bins 89 and 90 weight 64 each: W[89] = W[90] = 128
        # with equal centre bins, so window 89, centre 25 * 64 + 32 = 1632.
        tracks = [track(-2150), track(1600, 1024), track(1664, 1024)]
        self.check(tracks, result(1, 1632, 128, 0b110))

    def test_outside_the_range(self):
        # 5790 >>> 6 = 90, bin 154, so only the track in bin 30 is entered
        tracks = [track(-2150), track(5790, 1024), track(5830, 1024)]
        self.check(tracks, result(1, -2144, 100, 0b001))

    def test_range_ends_at_every_shift(self):
        # Bins 0 and 127 at shifts 4 to 7. At shift 8 the 14-bit Z0 reaches
        # bins 32 and 95 only, whose centres lie 128 and 127 from the track,
        # beyond VTX_WIN.
        ends = {4: (-1024, 1023, -1016, 1016, 1), 5: (-2048, 2047, -2032, 2032, 1),
                6: (-4096, 4095, -4064, 4064, 1), 7: (-8192, 8191, -8128, 8128, 1),
                8: (-8192, 8191, -8064, 8064, 0)}
        for shift, (low, high, low_z0, high_z0, mask) in ends.items():
            with self.subTest(shift=shift):
                cfg = config(vtx_bin_shift=shift)
                self.check([track(low)], result(1, low_z0, 100, mask), cfg)
                self.check([track(high)], result(1, high_z0, 100, mask), cfg)

    def test_just_outside_the_range(self):
        # Only shifts 4 to 6 leave Z0 values outside the bins. The track of
        # weight 3 (|QPT| >>> 10 = 31) in bin 64 gives centre 2^(s - 1).
        outside = {4: (-1025, 1024, 8), 5: (-2049, 2048, 16), 6: (-4097, 4096, 32)}
        for shift, (low, high, centre) in outside.items():
            with self.subTest(shift=shift):
                cfg = config(vtx_bin_shift=shift)
                self.check([track(low)], result(0, 0, 0, 0), cfg)
                self.check([track(high)], result(0, 0, 0, 0), cfg)
                self.check([track(low), track(0, 31 * 1024)], result(1, centre, 3, 0b10), cfg)
                self.check([track(0, 31 * 1024), track(high)], result(1, centre, 3, 0b01), cfg)

    def test_saturated_track_is_not_entered(self):
        # At shift 7, +8191 lies in bin 127. With its weight of 100 it would
        # win, but SAT keeps it out, so the good track in bin 64 (weight 64)
        # gives centre 64.
        cfg = config(vtx_bin_shift=7)
        self.check([track(8191, sat=True), track(0, 1024)], result(1, 64, 64, 0b10), cfg)
        # A saturated track near the vertex still gets its mask bit
        self.check([track(100, sat=True), track(0, 1024)], result(1, 64, 64, 0b11), cfg)

    def test_layer_count(self):
        # Three layers are below VTX_MIN_LAYERS = 4, so only the 4-layer
        # track in bin 66 is entered, and 10 lies 150 from its centre 160.
        tracks = [track(10, layer_mask=0b000111), track(140, 1024, layer_mask=0b011110)]
        self.check(tracks, result(1, 160, 64, 0b10))
        # Both entered: H[64] = 100, H[66] = 64, so W[65] = 164 wins, centre 96
        self.check(tracks, result(1, 96, 164, 0b11), config(vtx_min_layers=3))

    def test_all_weights_zero(self):
        cfg = config(vtx_weight=[0] * fmt.VTX_N_WEIGHT)
        self.check([track(10), track(20, 5000), track(-3000, -40000)], result(0, 0, 0, 0), cfg)

    def test_no_track(self):
        self.check([], result(0, 0, 0, 0))

    def test_weight_index(self):
        self.assertEqual([mtf_vertex.weight_index(q) for q in (0, 1023, 1024, -1024, 2047, 2048)],
                         [0, 0, 1, 1, 1, 2])
        self.assertEqual(mtf_vertex.weight_index(31 * 1024), 31)
        self.assertEqual(mtf_vertex.weight_index(-65536), 31)

    def test_min_sum_limits(self):
        weights = [0] * fmt.VTX_N_WEIGHT
        weights[0] = 1
        self.check([track(10)], result(1, 32, 1, 1), config(vtx_weight=weights))
        weights = [255] * fmt.VTX_N_WEIGHT
        weights[1] = 254
        full = [track(2 * i) for i in range(24)]
        self.check(full, result(1, 32, 6120, (1 << 24) - 1),
                   config(vtx_weight=weights, vtx_min_sum=6120))
        short = [track(2 * i) for i in range(23)] + [track(46, 1024)]
        self.check(short, result(0, 0, 6119, 0), config(vtx_weight=weights, vtx_min_sum=6120))
        self.check(short, result(1, 32, 6119, (1 << 24) - 1),
                   config(vtx_weight=weights, vtx_min_sum=6119))

    def test_window_edge(self):
        # |Z0 - VTX_Z0| <= VTX_WIN: with VTX_WIN 96 and centre 32, -64 and 128
        # are in, -65 and 129 are out. Their three layers keep them out of
        # the histogram.
        three = 0b000111
        tracks = [track(10)] + [track(z0, layer_mask=three) for z0 in (-64, 128, -65, 129)]
        self.check(tracks, result(1, 32, 100, 0b00111))
        self.check(tracks, result(1, 32, 100, 0b00001), config(vtx_win=22))
        self.check(tracks, result(1, 32, 100, 0b00000), config(vtx_win=21))


class VertexRegisterTest(unittest.TestCase):
    def test_reset_values(self):
        cfg = regs.Config()
        self.assertEqual((cfg.vtx_bin_shift, cfg.vtx_min_layers, cfg.vtx_win, cfg.vtx_min_sum),
                         (6, 4, 96, 1))
        expected = [min(100, (384 + 2 * i + 1) // (2 * (2 * i + 1))) for i in range(32)]
        self.assertEqual(cfg.vtx_weight, expected)
        self.assertEqual(cfg.read(0x340), 100 | 64 << 8 | 38 << 16 | 27 << 24)
        self.assertEqual(cfg.read(0x35C), 0x03030303)

    def test_legal_ranges(self):
        cfg = regs.Config()
        for addr, low, high in ((0x300, 4, 8), (0x304, 2, 6), (0x30C, 1, 6120)):
            self.assertFalse(cfg.write(addr, low - 1))
            self.assertFalse(cfg.write(addr, high + 1))
            self.assertTrue(cfg.write(addr, low))
            self.assertEqual(cfg.read(addr), low)
            self.assertTrue(cfg.write(addr, high))
            self.assertEqual(cfg.read(addr), high)
        self.assertFalse(cfg.write(0x30C, 0))
        self.assertTrue(cfg.write(0x308, 0xFFFF))
        self.assertTrue(cfg.write(0x308, 0x12340000))
        self.assertEqual(cfg.vtx_win, 0)

    def test_read_only_counter(self):
        self.assertFalse(regs.Config().write(0x074, 0))

    def test_weight_words(self):
        cfg = regs.Config()
        self.assertTrue(cfg.write(0x344, 0x04030201))
        self.assertEqual(cfg.vtx_weight[4:8], [1, 2, 3, 4])
        self.assertEqual(cfg.vtx_weight[:4], [100, 64, 38, 27])
        self.assertTrue(cfg.write(0x35C, 0xFFFFFFFF))
        self.assertEqual(cfg.vtx_weight[28:], [255] * 4)
        self.assertFalse(cfg.write(0x360, 1))
        self.assertFalse(cfg.write(0x342, 1))


class TrailerTest(unittest.TestCase):
    def test_vertex_positions(self):
        beat = fmt.pack_trailer(0, 0, 0, vtx_valid=True, vtx_z0=-1, vtx_sum=6120,
                                vtx_mask=0xFFFFFF)
        self.assertEqual(beat, 1 << 40 | 0xFFFF << 41 | 6120 << 57 | 0xFFFFFF << 70)
        self.assertEqual(fmt.unpack_trailer(beat)["vtx_z0"], -1)
        beat = fmt.pack_trailer(3, 5, 2, vtx_valid=True, vtx_z0=16256, vtx_sum=1, vtx_mask=0b101)
        self.assertEqual(mtf_vertex.trailer_vertex(beat),
                         result(1, 16256, 1, 0b101))


if __name__ == "__main__":
    unittest.main()
