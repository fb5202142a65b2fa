import json
import os
import subprocess
import sys
import tempfile
import unittest

import mtf_formats as fmt
from model.tests.test_formats import ROOT, read_defs

SIZES = ["N_LANE", "LANES_PER_LAYER", "N_LAYER", "N_STUB", "N_COL", "N_BIN", "N_CAND", "N_TRACK",
         "N_GEO_BANK", "N_GEO", "N_PAIR", "N_LIST"]


def run_small(args):
    env = dict(os.environ, MTF_SMALL="1")
    return subprocess.run([sys.executable] + args, cwd=ROOT, env=env, check=True,
                          capture_output=True, text=True).stdout


class SmallConfigTest(unittest.TestCase):
    def test_full_size_by_default(self):
        if os.environ.get("MTF_SMALL", "0") not in ("", "0"):
            self.skipTest("MTF_SMALL is set in this environment")
        defs = read_defs()
        self.assertFalse(fmt.SMALL)
        for name in SIZES:
            self.assertEqual(getattr(fmt, name), defs[name], name)

    def test_sizes_match_rtl(self):
        code = ("import json, sys; sys.path.insert(0, 'model'); import mtf_formats as fmt; "
                f"print(json.dumps({{name: getattr(fmt, name) for name in {SIZES!r}}}))")
        sizes = json.loads(run_small(["-c", code]))
        defs = read_defs(small=True)
        for name in SIZES:
            self.assertEqual(sizes[name], defs[name], name)

    def test_toy_events_give_two_layer_fits(self):
        with tempfile.TemporaryDirectory() as tmp:
            stim = os.path.join(tmp, "small.hex")
            expected = os.path.join(tmp, "small.exp")
            run_small(["model/toysim.py", "--events", "20", "--seed", "3", "--muons", "2",
                       "--out", stim])
            run_small(["model/mtf_model.py", stim, "--out", expected])
            code = ("import json, sys; sys.path.insert(0, 'model'); import stim; "
                    "import mtf_formats as fmt; "
                    f"beats = stim.read_beats({expected!r}); "
                    "tracks = [fmt.unpack_track(beat) for kind, beat in beats if kind == 'K']; "
                    "print(json.dumps({'frames': sum(kind == 'H' for kind, _ in beats), "
                    "'tracks': len(tracks), 'masks': sorted({t['layer_mask'] for t in tracks}), "
                    "'selects': sorted({ref[0] for t in tracks for ref in t['stub_ref'] if ref})}))")
            result = json.loads(run_small(["-c", code]))
        self.assertEqual(result["frames"], 20)
        self.assertGreater(result["tracks"], 0)
        self.assertEqual(result["masks"], [3])
        self.assertEqual(result["selects"], [0])

    def test_bend_window_wider_than_centre(self):
        # lo = (64 N_COL / 2 + u - BEND_WIN) >>> 6 and hi = (64 N_COL / 2 + u + BEND_WIN) >>> 6,
        # clamped to the array, with u = bend * 85
        code = ("import json, sys; sys.path.insert(0, 'model'); "
                "import mtf_config as regs, mtf_formats as fmt, mtf_front as front; "
                "cfg = regs.Config(); cfg.write(0x040, 0x10); "
                "cfg.geo[0] = fmt.GeoEntry(bscale=85, valid=1, r=7200); out = []\n"
                "for bend, window in json.loads(sys.argv[1]):\n"
                "    cfg.write(0x104, window)\n"
                "    stub = front.format_stub(cfg, 0, fmt.pack_stub(0, 0, 0, bend))\n"
                "    out.append([stub.col_lo, stub.col_hi, stub.win_valid])\n"
                "print(json.dumps(out))")
        cases = {
            # centre 128: -171 and -725 floor below column 0, -592 >>> 6 is -10
            "0": ([[0, 128], [0, 129], [-2, 129], [2, 1023], [-12, 300]],
                  [[0, 3, True], [0, 3, True], [0, 1, True], [0, 3, True], [0, -10, False]]),
            # centre 256: -299 >>> 6 is -5 and 301 >>> 6 is 4
            "1": ([[0, 256], [0, 257], [3, 512], [-3, 300]],
                  [[0, 7, True], [0, 7, True], [0, 7, True], [0, 4, True]]),
        }
        for wide, (stubs, expected) in cases.items():
            env = dict(os.environ, MTF_SMALL="1", MTF_WIDE=wide)
            result = subprocess.run([sys.executable, "-c", code, json.dumps(stubs)], cwd=ROOT, env=env,
                                    check=True, capture_output=True, text=True).stdout
            self.assertEqual(json.loads(result), expected, f"MTF_WIDE={wide}")
