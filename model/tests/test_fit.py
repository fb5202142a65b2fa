import random
import unittest
from fractions import Fraction

import mtf_config as regs
import mtf_fit as fit
import mtf_formats as fmt
from mtf_front import Cand, ListStub


def track_beat(fit_id, qpt=100, phi0=0, chi2=(8, 8), refs=None, sat=False):
    """Track beat with stubs given as {layer: (lane_sel, slot)}."""
    refs = refs or {}
    stub_ref = [refs.get(layer) for layer in range(fmt.N_LAYER)]
    mask = sum(1 << layer for layer in refs)
    return fmt.pack_track(qpt, phi0, 0, 0, chi2[0], chi2[1], mask, stub_ref, fit_id, sat)


def select_config(chi2_cut=511):
    cfg = regs.Config()
    cfg.chi2_cut = chi2_cut
    return cfg


def six_refs(slots):
    return {layer: (0, slot) for layer, slot in enumerate(slots)}


class TrackSelectTest(unittest.TestCase):
    def test_duplicates_independent_of_arrival_order(self):
        # A shares 5 stubs with B and 4 with C, B and C share 4, C and D
        # share 3. B (6 layers, smallest chi2) removes A (5 layers) and C
        # (6 layers, larger chi2). D shares only 3 stubs and stays.
        a = track_beat(2, qpt=10, refs={l: (0, l) for l in range(5)})
        b = track_beat(4, qpt=20, chi2=(4, 4), refs=six_refs([0, 1, 2, 3, 4, 9]))
        c = track_beat(6, qpt=30, chi2=(8, 8), refs=six_refs([0, 1, 2, 3, 7, 8]))
        d = track_beat(8, qpt=40, refs=six_refs([10, 11, 12, 3, 7, 8]))
        expected = [b, d]
        beats = [a, b, c, d]
        rng = random.Random(7)
        for _ in range(24):
            rng.shuffle(beats)
            tracks, flags = fit.track_select(select_config(), list(beats))
            self.assertEqual(tracks, expected)
            self.assertEqual(flags["n_tracks"], 2)

    def test_duplicate_tie_goes_to_smaller_fit_id(self):
        first = track_beat(3, refs=six_refs(range(6)))
        second = track_beat(2, refs=six_refs(range(6)))
        tracks, _ = fit.track_select(select_config(), [first, second])
        self.assertEqual(tracks, [second])

    def test_chi2_cut_before_duplicates(self):
        # The better-ranked duplicate fails the cut, so it removes nothing.
        good = track_beat(5, chi2=(100, 100), refs=six_refs(range(6)))
        cut = track_beat(1, chi2=(200, 200), refs=six_refs(range(6)))
        tracks, _ = fit.track_select(select_config(chi2_cut=300), [cut, good])
        self.assertEqual(tracks, [good])

    def test_ownership_half_open(self):
        edge = 30 * 4096
        kept = [track_beat(0, phi0=-edge), track_beat(2, phi0=edge - 1)]
        dropped = [track_beat(4, phi0=-edge - 1), track_beat(6, phi0=edge)]
        tracks, flags = fit.track_select(select_config(), kept + dropped)
        self.assertEqual(sorted(tracks), sorted(kept))
        self.assertEqual(flags["n_tracks"], 2)

    def test_pt_order_tie_by_fit_id(self):
        beats = [track_beat(9, qpt=-500), track_beat(4, qpt=500), track_beat(6, qpt=499),
                 track_beat(1, qpt=-7000)]
        tracks, _ = fit.track_select(select_config(), beats)
        self.assertEqual([fmt.unpack_track(beat)["fit_id"] for beat in tracks], [6, 4, 9, 1])

    def test_track_overflow(self):
        beats = [track_beat(fit_id, qpt=fit_id) for fit_id in range(30)]
        tracks, flags = fit.track_select(select_config(), beats)
        self.assertEqual(len(tracks), 24)
        self.assertTrue(flags["track_ovf"])
        self.assertEqual(fmt.unpack_track(tracks[-1])["fit_id"], 23)
        self.assertFalse(flags["sat"])


class RzFilterTest(unittest.TestCase):
    def config(self):
        cfg = regs.Config()
        cfg.min_layers = 3
        cfg.r_nom = [8192, 12288, 16384, 20480, 24576, 28672]        # 256 mm to 896 mm
        cfg.inv_dr = [round((1 << 29) / (cfg.r_nom[b] - cfg.r_nom[a])) for a, b in fmt.LAYER_PAIRS]
        cfg.z_win = [160] * fmt.N_LAYER
        return cfg

    def test_seed_arithmetic(self):
        cfg = self.config()
        cand = Cand(rank=3, col=20, bin=33, count=3)
        cand.lists[0] = [ListStub(0, 0, 0, 8192, 100)]
        cand.lists[1] = [ListStub(1, 0, 0, 12288, 300)]
        cand.lists[2] = [ListStub(0, 1, 0, 16384, 500)]
        jobs = fit.rz_filter(cfg, cand)
        # INV_DR = 2^29 / 4096 = 2^17, cot = 200 * 2^17 / 2^16 = 400 (2^-12),
        # z0 = 100 - 8192 * 400 / 2^13 = -300, layer 2 predicted at -300 + 800 = 500.
        self.assertEqual(len(jobs), 1)
        self.assertEqual((jobs[0].cot, jobs[0].z0, jobs[0].mask, jobs[0].fit_id), (400, -300, 7, 6))

    def test_seed_ties_take_lower_seed_index(self):
        cfg = self.config()
        cand = Cand(rank=5, col=16, bin=32, count=3)
        # Two identical stubs on layer 0 and two on layer 1: seeds 0, 1, 4, 5
        # all reach 3 layers with D = 10; seeds 0 and 1 win, in that order.
        cand.lists[0] = [ListStub(0, 0, 0, 8192, 0), ListStub(1, 1, 0, 8192, 0)]
        cand.lists[1] = [ListStub(0, 2, 0, 12288, 0), ListStub(1, 3, 0, 12288, 0)]
        cand.lists[2] = [ListStub(0, 4, 0, 16384, 10), ListStub(1, 5, 0, 16384, -10)]
        jobs = fit.rz_filter(cfg, cand)
        self.assertEqual([job.comb for job in jobs], [0, 1])
        self.assertEqual([(job.stubs[0].slot, job.stubs[1].slot) for job in jobs], [(0, 2), (0, 3)])
        # closest stub tie on layer 2 (both at distance 10): lower list index
        self.assertEqual([job.stubs[2].slot for job in jobs], [4, 4])

    def test_more_layers_beat_smaller_residual(self):
        cfg = self.config()
        cand = Cand(rank=0, col=16, bin=32, count=4)
        cand.lists[0] = [ListStub(0, 0, 0, 8192, 0), ListStub(0, 1, 0, 8192, 200)]
        cand.lists[1] = [ListStub(0, 2, 0, 12288, 0)]
        cand.lists[2] = [ListStub(0, 3, 0, 16384, 150)]
        cand.lists[3] = [ListStub(0, 4, 0, 20480, 0)]
        jobs = fit.rz_filter(cfg, cand)
        # Seed 0 (z = 0, 0) joins layer 3 only (layer 2 is 150 away, inside
        # 160): n = 4, D = 150. Seed 4 (z = 200, 0) joins neither.
        self.assertEqual(len(jobs), 1)
        self.assertEqual(jobs[0].stubs[0].slot, 0)
        self.assertEqual(jobs[0].mask, 15)

    def test_seed_outside_job_field(self):
        cfg = self.config()
        cfg.cot_win = 0xFFFF
        cfg.z0_win = 0xFFFF
        cand = Cand(rank=0, col=16, bin=32, count=3)
        # cot = 16384 * 2^17 / 2^16 = 32768 does not fit the 16-bit job field
        cand.lists[0] = [ListStub(0, 0, 0, 8192, 0)]
        cand.lists[1] = [ListStub(0, 1, 0, 12288, 16384)]
        cand.lists[2] = [ListStub(0, 2, 0, 16384, 32767)]
        self.assertEqual(fit.rz_filter(cfg, cand), [])
        cand.lists[1] = [ListStub(0, 1, 0, 12288, 16383)]
        self.assertEqual([job.cot for job in fit.rz_filter(cfg, cand)], [32766])

    def test_too_few_layers(self):
        cfg = self.config()
        cfg.min_layers = 4
        cand = Cand(rank=0, col=16, bin=32, count=3)
        for layer in range(3):
            cand.lists[layer] = [ListStub(0, layer, 0, cfg.r_nom[layer], 0)]
        self.assertEqual(fit.rz_filter(cfg, cand), [])


class ReciprocalTest(unittest.TestCase):
    def test_table_ends(self):
        self.assertEqual(len(fit.RECIP_TABLE), 256)
        self.assertEqual(fit.RECIP_TABLE[0], 130816)
        self.assertEqual(fit.RECIP_TABLE[255], 65600)

    def test_every_mantissa(self):
        for mant in range(1 << 16, 1 << 17, 7):
            y, top = fit.recip(mant)
            self.assertEqual(top, 16)
            self.assertLess(abs(y * mant / 2.0 ** 33 - 1), 2.0 ** -16)

    def test_wide_values(self):
        rng = random.Random(3)
        for _ in range(2000):
            value = rng.randrange(1, 1 << 34)
            y, top = fit.recip(value)
            self.assertLess(abs(Fraction(y * value, 1 << (top + 17)) - 1), Fraction(1, 1 << 15))


class KalmanUpdateTest(unittest.TestCase):
    def test_first_update_by_hand(self):
        # r-z view, first stub (a = 0), z = 64, Vr = 2^16 so V = 2^27 and
        # S = 2^31 + 2^27 = 17 * 2^27. L = 31, s = 69632, index 16,
        # y0 = round(2^33 / 69760) = 123136, t - 2^33 = -15728640, d = -61440,
        # y = floor(123136 + 1/2 + 123136 * 61440 / 2^25) = 123361.
        state = fit.ViewState(x1=0, x2=0)
        out = fit.kf_update(state, 0, 64, 1 << 16, fit.RZ)
        # res = 1024 -> (65536, -6); v2 = 2^31 -> (65536, 15); g2 = 2^15;
        # x2 += round(2^15 * 123361, 22) = 964 (exact 1024 * 16 / 17 = 963.8)
        self.assertEqual((out.x1, out.x2), (0, 964))
        # chi2 = res^2 / S = 0.1176 / 256 LSB, rounds to 0
        self.assertEqual(out.chi2, 0)
        # N22 = V * P22 = 2^58 as (65536, 42): q = 65536 * y >>> 6 = 126321664,
        # plus margin 15420 and 2 (exact 2^31 / 17 = 126322567.5)
        self.assertEqual(out.p22, 126337086)
        # N11 = V * P11 + D = 2^58 + 2^62 as (69632, 46): q = 69632 * y >>> 2
        self.assertEqual(out.p11, 2147468288 + 262142 + 2)
        self.assertEqual(out.q12, 0)
        # D' = V D / S = W * y * 2^-48 with W = 2^89: (123361, 41)
        self.assertEqual(out.det, (123361, 41))
        self.assertFalse(out.sat)

    def test_updates_follow_exact_filter(self):
        # Chip updates against the exact covariance-form filter in rationals.
        rng = random.Random(11)
        for _ in range(40):
            view = rng.choice([fit.RPHI, fit.RZ])
            radii = sorted(rng.sample(range(7000, 35000), 6))
            exact_x = [Fraction(rng.randrange(-2 ** 20, 2 ** 20)), Fraction(0)]
            exact_p = [[Fraction(1 << 31), Fraction(0)], [Fraction(0), Fraction(1 << 31)]]
            state = fit.ViewState(x1=int(exact_x[0]), x2=0)
            # measurements on a line, scattered by their own variance
            slope = exact_x[0] + rng.gauss(0, 2 ** 14)
            for r in radii:
                a = r - radii[0]
                var = rng.randrange(10, 60000)
                line = float(slope) * a / 2 ** 20
                meas = round(line + rng.gauss(0, (var << fit.VAR_SHIFT[view]) ** 0.5 / 16))
                state = fit.kf_update(state, a, meas, var, view)
                h = [Fraction(a, 1 << 16), Fraction(1)]
                big_v = Fraction(var << fit.VAR_SHIFT[view])
                ph = [exact_p[0][0] * h[0] + exact_p[0][1], exact_p[1][0] * h[0] + exact_p[1][1]]
                s = h[0] * ph[0] + ph[1] + big_v
                res = 16 * meas - exact_x[1] - h[0] * exact_x[0]
                exact_x = [exact_x[i] + ph[i] * res / s for i in range(2)]
                exact_p = [[exact_p[i][j] - ph[i] * ph[j] / s for j in range(2)] for i in range(2)]
            sigma = [float(exact_p[i][i]) ** 0.5 for i in range(2)]
            self.assertLess(abs(state.x1 - float(exact_x[0])), 0.02 * sigma[0] + 1)
            self.assertLess(abs(state.x2 - float(exact_x[1])), 0.02 * sigma[1] + 1)
            self.assertLess(abs(state.p11 / float(exact_p[0][0]) - 1), 0.01)
            self.assertLess(abs(state.p22 / float(exact_p[1][1]) - 1), 0.01)
            scale = (float(exact_p[0][0]) * float(exact_p[1][1])) ** 0.5
            self.assertLess(abs(-state.q12 - float(exact_p[0][1])), 0.01 * scale)

    def test_covariance_stays_positive(self):
        rng = random.Random(5)
        for _ in range(3000):
            p11 = rng.randrange(2, 1 << 31)
            p22 = rng.randrange(2, 1 << 31)
            q12 = rng.randrange(0, int((p11 * p22) ** 0.5) + 1)
            while q12 * q12 > p11 * p22:
                q12 -= 1
            det = p11 * p22 - q12 * q12
            state = fit.ViewState(x1=rng.randrange(-2 ** 23, 2 ** 23), x2=rng.randrange(-2 ** 23, 2 ** 23),
                                  p11=p11, q12=q12, p22=p22,
                                  det=fit.norm(rng.choice([det, det // 3 + 1, 1])))
            a = rng.choice([0, rng.randrange(0, 1 << 16)])
            var = rng.choice([1, rng.randrange(1, 1 << 17)])
            view = rng.choice([fit.RPHI, fit.RZ])
            out = fit.kf_update(state, a, rng.randrange(-2 ** 19, 2 ** 19), var, view)
            self.assertGreaterEqual(out.p11, 2)
            self.assertGreaterEqual(out.p22, 2)
            self.assertGreaterEqual(out.q12, 0)
            self.assertGreaterEqual(out.p11 * out.p22, out.q12 ** 2)
            self.assertLess(max(out.p11, out.p22, out.q12), 1 << 32)
            # at least the exact D-form update for the computed S and D
            shift = fit.VAR_SHIFT[view]
            big_v = var << shift
            a1 = fit.rnd(a * p11, 16)
            a2 = fit.rnd(a * q12, 16)
            s = fit.rnd(a * a1, 16) - 2 * a2 + p22 + big_v
            d_in = Fraction(state.det[0]) * Fraction(2) ** state.det[1]
            slope = Fraction(a, 1 << 16)
            self.assertGreaterEqual(out.p11, (big_v * p11 + d_in) / s)
            self.assertGreaterEqual(out.p22, (big_v * p22 + slope * slope * d_in) / s)
            self.assertLessEqual(out.q12, (big_v * q12 + slope * d_in) / s)

    def test_chi2_saturates_without_sat(self):
        state = fit.ViewState(x1=0, x2=0, p11=4, q12=0, p22=4, det=fit.norm(16), chi2=60000)
        out = fit.kf_update(state, 1000, 2 ** 19 - 1, 1, fit.RPHI)
        self.assertEqual(out.chi2, (1 << 16) - 1)
        self.assertFalse(out.sat)

    def test_chi2_field_and_sat(self):
        cfg = regs.Config()
        cfg.kf_kr = 72095
        cfg.var_phi = [1] * 6
        cfg.var_z = [1] * 6
        job = fit.Job(rank=1, comb=1, col=16, bin=32, cot=0, z0=0)
        for layer in range(6):
            # a kink in phi no straight line fits, inside the state range
            job.stubs[layer] = ListStub(layer & 1, layer, 4000 * (layer % 2), 8000 + 4000 * layer, 0)
        fields, beat = fit.kf_fit(cfg, job)
        self.assertEqual(fields["chi2_rphi"], 255)
        self.assertEqual(fields["chi2_rz"], 0)
        self.assertFalse(fields["sat"])
        self.assertEqual(fields["fit_id"], 3)
        self.assertEqual(fmt.unpack_track(beat)["chi2_rphi"], 255)

    def test_state_saturation_sets_sat(self):
        cfg = regs.Config()
        cfg.kf_kr = 72095
        job = fit.Job(rank=0, comb=0, col=16, bin=32, cot=0, z0=0)
        # z far outside the 24-bit intercept range after scaling by 16
        job.stubs[0] = ListStub(0, 0, 0, 8000, -32768)
        job.stubs[1] = ListStub(0, 1, 0, 8001, 32767)
        job.stubs[2] = ListStub(0, 2, 0, 8002, -32768)
        job.stubs[3] = ListStub(0, 3, 0, 8003, 32767)
        fields, _ = fit.kf_fit(cfg, job)
        self.assertTrue(fields["sat"])


class JobLayoutTest(unittest.TestCase):
    def test_job_bus(self):
        job = fit.Job(rank=23, comb=1, col=31, bin=63, cot=-1, z0=-2)
        job.stubs[5] = ListStub(1, 31, -1, 0xFFFF, -1)
        word = fit.pack_job(job)
        job_w = 6 + 5 + 6 + 16 + 16 + 6 + 6 * 58
        self.assertEqual(word >> job_w, 0)
        self.assertEqual(word & 0x3F, 47)
        self.assertEqual(word >> (job_w - 16) & 0xFFFF, 0xFFFF)     # layer 5 z
        self.assertEqual(word >> 49 & 0x3F, 32)                     # mask
        self.assertEqual(word >> 55 + 5 * 58 & 0x3F, 63)           # layer 5 ref


if __name__ == "__main__":
    unittest.main()
