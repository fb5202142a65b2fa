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
