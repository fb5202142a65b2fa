import json
import os
import subprocess
import sys
import tempfile
import textwrap
import unittest

import mtf_config as regs
import mtf_formats as fmt
from model.tests.test_formats import ROOT, read_defs

SIZES = ["N_LANE", "N_LAYER", "N_STUB", "N_COL", "N_BIN", "N_CAND", "N_GEO_BANK", "COL_W",
         "STUB_BEND_LSB", "BEND_W", "TRK_QPT_W", "TRK_QPT_FRAC"]


def run_wide(code, small=False):
    """Run a snippet in the wide build (MTF_WIDE=1) and return what it prints as JSON."""
    env = dict(os.environ, MTF_WIDE="1", MTF_SMALL="1" if small else "0")
    prelude = ("import json, sys\nsys.path.insert(0, 'model')\n"
               "import mtf_config as regs, mtf_formats as fmt, mtf_front as front, mtf_fit as fit\n")
    result = subprocess.run([sys.executable, "-c", prelude + textwrap.dedent(code)], cwd=ROOT, env=env,
                            check=True, capture_output=True, text=True)
    return json.loads(result.stdout.strip().splitlines()[-1])


def run_tool(args, small=False):
    env = dict(os.environ, MTF_WIDE="1", MTF_SMALL="1" if small else "0")
    return subprocess.run([sys.executable] + args, cwd=ROOT, env=env, check=True,
                          capture_output=True, text=True)


class DefaultBuildTest(unittest.TestCase):
    def setUp(self):
        if fmt.WIDE or fmt.SMALL:
            self.skipTest("MTF_WIDE or MTF_SMALL is set in this environment")

    def test_default_formats_kept(self):
        self.assertEqual((fmt.N_COL, fmt.STUB_BEND_LSB, fmt.BEND_W, fmt.TRK_QPT_FRAC), (32, 0, 5, 11))
        self.assertEqual(regs.ID_VALUE, 0x4D544631)
        self.assertEqual(regs.ms_addr(1, 5, 1), 0x1000 + 8 * (32 + 5) + 4)
        cfg = regs.Config()
        cfg.write(regs.ms_addr(0, 0, 0), 0x3FFFF)
        self.assertEqual(cfg.ms[0][0][0], 0xFFFF)


class SizesTest(unittest.TestCase):
    def sizes(self, small):
        return run_wide(f"print(json.dumps({{name: getattr(fmt, name) for name in {SIZES!r}}}))", small)

    def test_sizes_match_rtl(self):
        for small in (False, True):
            sizes = self.sizes(small)
            defs = read_defs(small=small, wide=True)
            for name in SIZES:
                self.assertEqual(sizes[name], defs[name], f"{name}, small {small}")
            self.assertEqual(sizes["N_COL"], 8 if small else 64)
            # the vertex weight index, min(31, |QPT| >>> 9), counts half columns
            self.assertEqual(defs["VTX_QPT_SHIFT"], 9)
            self.assertEqual(sizes["TRK_QPT_FRAC"] - 1, 9)

    def test_ms_window_and_kf_kr_match_rtl(self):
        defs = read_defs(wide=True)
        got = run_wide("print(json.dumps([regs.MS_LAYER_COLS, regs.MS_ENTRY_W[0], regs.KF_KR_MAX, "
                       "fit.KR_MAX]))")
        self.assertEqual(got, [defs["MS_COL_STRIDE"], defs["MS_ENTRY_W"], defs["KF_KR_MAX"],
                               defs["KF_KR_MAX"]])
        self.assertEqual(regs.KF_KR_MAX, read_defs()["KF_KR_MAX"])


class StubBeatTest(unittest.TestCase):
    def test_bend_at_38_32(self):
        # 10 | module 5 << 22 | strip 100 << 10 | segment 3 << 5, bend -24 = 0x68 at [38:32]
        got = run_wide("""
            beat = fmt.pack_stub(5, 100, 3, -24)
            print(json.dumps([beat, fmt.unpack_stub(beat), fmt.unpack_stub(beat | 0x1F)]))
        """)
        self.assertEqual(got[0], 0x8000006801419060)
        self.assertEqual(got[1], {"module": 5, "strip": 100, "segment": 3, "bend": -24})
        self.assertEqual(got[2]["bend"], -24)

    def test_bend_range(self):
        got = run_wide("""
            ends = [fmt.unpack_stub(fmt.pack_stub(0, 0, 0, bend))["bend"] for bend in (63, -63)]
            try:
                fmt.pack_stub(0, 0, 0, 64)
                refused = False
            except ValueError:
                refused = True
            print(json.dumps([ends, refused]))
        """)
        self.assertEqual(got, [[63, -63], True])

    def test_column_window_from_wide_bend(self):
        # BEND_WIN at reset, 64: u = bend * 85, lo = (2048 + u - 64) >>> 6, hi = (2048 + u + 64) >>> 6,
        # clamped to 0..63
        got = run_wide("""
            cfg = regs.Config()
            cfg.write(0x040, 0x76543210)
            cfg.geo[0] = fmt.GeoEntry(bscale=85, valid=1, r=7200)
            out = []
            for bend in (-24, 24, 0, -63, 63, 1):
                stub = front.format_stub(cfg, 0, fmt.pack_stub(0, 0, 0, bend))
                out.append([stub.col_lo, stub.col_hi, stub.win_valid])
            print(json.dumps(out))
        """)
        # bend -63 and 63 give an empty window, whatever the ends hold
        self.assertEqual([row[2] for row in got], [True, True, True, False, False, True])
        self.assertEqual([row[:2] for row in got[:3] + got[5:]], [[0, 1], [62, 63], [31, 33], [32, 34]])


class HoughTest(unittest.TestCase):
    def test_scan_positions(self):
        got = run_wide("print(json.dumps([front.scan_position(c) for c in (31, 32, 30, 33, 0, 63)]))")
        self.assertEqual(got, [0, 1, 2, 3, 62, 63])

    def test_one_bin_per_column(self):
        # inc = 65536: e(m) = (m - 32) * 65536, b(m) = m, so column c covers bins c and c + 1
        got = run_wide("""
            stub = front.FStub(phi=0, r=0, z=0, inc=65536, col_lo=0, col_hi=63, win_valid=True,
                               ovl=False)
            page = front.ht_fill([[stub]] + [[] for _ in range(fmt.N_LANE - 1)])
            print(json.dumps([[int(b) for b in (page[c] != 0).nonzero()[0]] for c in range(64)]))
        """)
        for col in range(63):
            self.assertEqual(got[col], [col, col + 1])
        self.assertEqual(got[63], [63])

    def test_suppression_and_rank_across_centre_and_edges(self):
        # Equal counts in columns 31 and 32 of one bin: column 31 scans first and suppresses 32.
        # Columns 0 and 63 tie on count and rank by scan position, 62 before 63.
        got = run_wide("""
            import numpy as np
            cfg = regs.Config()
            page = np.zeros((64, 64), dtype=np.int64)
            page[31, 10] = page[32, 10] = 0b010101010101
            page[0, 40] = page[63, 40] = 0b010101010101
            page[63, 20] = 0b111111111111
            print(json.dumps(front.kept_cells(cfg, page, 0xFFF)))
        """)
        self.assertEqual(got, [[6, 31, 10], [6, 0, 40], [6, 63, 20], [6, 63, 40]])

    def test_cap_with_both_halves_over(self):
        # 30 kept cells in each half, two bins apart: the 24 earliest keys, all six-layer, win.
        got = run_wide("""
            import numpy as np
            cfg = regs.Config()
            page = np.zeros((64, 64), dtype=np.int64)
            for index in range(30):
                page[20, 2 * index] = 0xFFF
                page[44, 2 * index] = 0xFFF
            cands, n_cand, ovf = front.ht_readout(cfg, page, 0xFFF)
            print(json.dumps([n_cand, ovf, [[c.col, c.bin] for c in cands]]))
        """)
        n_cand, ovf, cells = got
        self.assertEqual((n_cand, ovf), (24, True))
        # column 20 has scan position 22, column 44 position 25
        self.assertEqual(cells, [[20, 2 * index] for index in range(24)])


class FitTest(unittest.TestCase):
    def test_track_qpt_lsb(self):
        # K = 98304: x1 = round(63 * K, 1) = 3096576 for column 0, 1/K = 87381 * 2^-33 and
        # QPT = round(-x1 * 87381, 16 + 7) = -32256, that is -31.5 columns in 1/1024.
        # One stub at r_ref = 4096 and phi = x2 / 16 leaves the seed unchanged.
        got = run_wide("""
            cfg = regs.Config()
            cfg.kf_kr = 98304
            out = []
            for col, phi in ((0, 14144), (63, -10048)):
                stubs = [front.ListStub(lane_sel=0, slot=0, phi=phi, r=4096, z=0)]
                stubs += [None] * (fmt.N_LAYER - 1)
                job = fit.Job(rank=0, comb=0, col=col, bin=32, cot=0, z0=0, stubs=stubs)
                fields, _ = fit.kf_fit(cfg, job)
                out.append([fields["qpt"], fields["phi0"], fields["sat"]])
            print(json.dumps(out))
        """)
        # column 63: x1 = -3096576, x2 = 32768 - 193536 = -160768, phi = -10048. PHI0 is the
        # centre of bin 32, 4096 / 2 phi LSB.
        self.assertEqual(got, [[-32256, 2048, False], [32256, 2048, False]])

    def test_ms_table_address_and_width(self):
        got = run_wide("""
            cfg = regs.Config()
            oks = [cfg.write(regs.ms_addr(1, 5, 0), 0x3FFFF), cfg.write(regs.ms_addr(1, 5, 1), 0x3FFFF),
                   cfg.write(0x1000 + 8 * (64 * 5 + 63), 7), cfg.write(regs.ms_addr(1, 6, 1), 0x30000)]
            print(json.dumps([regs.ms_addr(1, 5, 0), cfg.ms[1][5], cfg.ms[5][63][0], cfg.ms[1][6][1],
                              oks, regs.ID_VALUE, cfg.read(0)]))
        """)
        # bits 17 and 16 of a r-z entry are reserved
        self.assertEqual(got, [0x1228, [0x3FFFF, 0xFFFF], 7, 0, [True] * 4, 0x4D544657, 0x4D544657])

    def test_kf_kr_range_and_clamp(self):
        # writes above 196,607 are refused; a larger K from a bench is clamped in the engine
        got = run_wide("""
            cfg = regs.Config()
            oks = [cfg.write(regs.ADDR_KF_KR, 196608), cfg.write(regs.ADDR_KF_KR, 196607)]
            kept = cfg.kf_kr
            cfg.kf_kr = 262143
            print(json.dumps([oks, kept, fit.kf_k(cfg), fit.seed_states(cfg, fit.Job(
                rank=0, comb=0, col=0, bin=32, cot=0, z0=0), 0)[0].x1]))
        """)
        # x1 = round(63 * 196607, 1) = round(12386241, 1) = 6193121
        self.assertEqual(got, [[False, True], 196607, 196607, 6193121])

    def test_rphi_variance_clamp(self):
        # Vr_phi = min(max(VAR_PHI + MS, 1), 2^18 - 1), Vr_z = max(VAR_Z + MS[15:0], 1)
        got = run_wide("""
            cfg = regs.Config()
            cfg.write(regs.layer_addr(2, "var_phi"), 0xFFFF)
            cfg.write(regs.layer_addr(2, "var_z"), 0xFFFF)
            cfg.write(regs.ms_addr(2, 40, 0), 0x3FFFF)
            cfg.write(regs.ms_addr(2, 40, 1), 0xFFFF)
            cfg.write(regs.ms_addr(2, 41, 0), 190971)
            print(json.dumps([fit.stub_variance(cfg, 2, 40, 0), fit.stub_variance(cfg, 2, 40, 1),
                              fit.stub_variance(cfg, 2, 41, 0), fit.stub_variance(cfg, 3, 0, 0)]))
        """)
        self.assertEqual(got, [262143, 0xFFFF + 0xFFFF, 0xFFFF + 190971, 1])

    def test_small_wide_ms_window(self):
        # stride of 64 columns, columns 0 to 7 mapped
        got = run_wide("""
            cfg = regs.Config()
            print(json.dumps([cfg.write(0x1000 + 8 * (64 + 7), 1), cfg.write(0x1000 + 8 * 8, 1),
                              cfg.write(0x1000 + 8 * (64 + 32), 1), cfg.ms[1][7][0]]))
        """, small=True)
        self.assertEqual(got, [True, False, False, 1])


class ToyDetectorTest(unittest.TestCase):
    def test_geometry_fits_the_table(self):
        got = run_wide("""
            import math, toysim
            counts = [len(modules) for modules in toysim.LANE_MODULES]
            widths = [toysim.LAYER_GRID[layer][(0, 0)].n_half for layer in range(fmt.N_LAYER)]
            edge = max(toysim.bend_gain(layer) * math.tan(math.asin(
                toysim.K_CURV * toysim.LAYER_RADIUS[layer] * toysim.QPT_MAX)) for layer in range(6))
            print(json.dumps([counts, toysim.bank_rule_entries(), widths, toysim.QPT_MAX,
                              toysim.COL_WIDTH, toysim.BEND_MAX, toysim.NOISE_BEND_MAX, edge]))
        """)
        counts, entries, widths, qpt_max, col_width, bend_max, noise_max, edge = got
        self.assertEqual(counts, [64] * 8 + [96, 96, 120, 120])
        self.assertLessEqual(entries, 1024)
        self.assertTrue(all(width <= 1 << fmt.STRIP_W for width in widths))
        self.assertAlmostEqual(qpt_max, 2 / 3)
        self.assertAlmostEqual(col_width, 1 / 48)
        self.assertEqual(bend_max, 63)
        # an edge track bends by about 24 half-strips, inside the field and the noise range
        self.assertLess(edge, noise_max)
        self.assertLess(noise_max, bend_max)

    def test_outer_coverage_reaches_the_edge_track(self):
        # a 1.5 GeV/c track at phi0 on the sector edge still crosses the outermost modules
        got = run_wide("""
            import math, toysim
            out = []
            for layer in range(fmt.N_LAYER):
                modules = [m for m in toysim.GEOMETRY if m.layer == layer]
                low = min(m.phi_ref for m in modules) * toysim.PHI_LSB
                high = max(m.phi_ref + m.n_half * m.dphi / 2 ** 11 for m in modules) * toysim.PHI_LSB
                bend = math.asin(toysim.K_CURV * toysim.LAYER_RADIUS[layer] * toysim.QPT_MAX)
                out.append([low, high, toysim.HOUGH_HALF + bend])
            print(json.dumps(out))
        """)
        for low, high, reach in got:
            self.assertLessEqual(low, -reach)
            self.assertGreaterEqual(high, reach)

    def test_ms_table_unclipped(self):
        got = run_wide("""
            import toysim, kf_tables
            values = kf_tables.kf_registers(toysim.detector_constants())
            rphi = [entry[0] for rows in values["MS"] for entry in rows]
            over16 = sum(value > 0xFFFF for value in rphi)
            print(json.dumps([values["MS_CLIPPED"], max(rphi), over16, len(rphi)]))
        """)
        clipped, largest, over16, entries = got
        self.assertEqual(clipped, [0, 0])
        self.assertEqual(entries, 6 * 64)
        # the figures of the verification notes
        self.assertEqual((largest, over16), (190971, 60))

    def test_edge_muons_of_both_charges(self):
        with tempfile.TemporaryDirectory() as tmp:
            out = {}
            for name, qpt in (("plus", "0.665"), ("minus", "-0.665")):
                stim = os.path.join(tmp, f"{name}.hex")
                expected = os.path.join(tmp, f"{name}.exp")
                run_tool(["model/toysim.py", "--events", "10", "--seed", "5", "--muons", "1",
                          "--qpt", qpt, "--out", stim])
                run_tool(["model/mtf_model.py", stim, "--out", expected])
                out[name] = run_wide(f"""
                    import stim
                    beats = stim.read_beats({expected!r})
                    tracks = [fmt.unpack_track(beat) for kind, beat in beats if kind == 'K']
                    print(json.dumps([[t['qpt'], t['sat']] for t in tracks]))
                """)
        for name, sign in (("plus", 1), ("minus", -1)):
            self.assertGreaterEqual(len(out[name]), 9, name)
            for qpt, sat in out[name]:
                self.assertFalse(sat)
                self.assertGreater(sign * qpt, 30 * 1024)


if __name__ == "__main__":
    unittest.main()
