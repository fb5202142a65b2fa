#!/usr/bin/env bash
set -euo pipefail
dir=$1

# Each event holds a steep track and a muon from the toy detector, with 100
# noise stubs, on the toy detector's own modules and configuration. The steep
# track has cot(theta) near 2 and z0 near -317 mm (mirrored for negative
# cot), so it leaves the barrel in z after layer 2. Its stubs on layers 0 to
# 2 lie on the helix, on the outer module of layer 0 and the inner modules of
# layers 1 and 2. Its stubs on layers 3 to 5 lie at the helix's phi on the
# last segment of the barrel. The seed pair takes R_NOM, 4 mm more than the
# true distance of these modules, so the seed passes COT_WIN and Z0_WIN while
# the fit on the true radii reaches the edge of the COT field and sends a
# saturated track.
python3 - "$dir/stim.hex" <<'PYTHON'
import math
import sys

import numpy as np

sys.path.insert(0, "model")
import case_stim
import mtf_config
import mtf_formats as fmt
import stim as stimfile
import toysim

EVENTS = 20
NOISE = 100
TRIES = 2000
COT_LIMIT = (1 << (fmt.TRK_COT_W - 1)) - 1

rng = np.random.default_rng(53)
args = toysim.parse_args(["--out", "-"])
writes = toysim.config_writes()
cfg = mtf_config.from_writes(writes)


def steep_stubs(side):
    """Stub beats by lane of a steep track, or None when its phi misses a module."""
    muon = {"qpt": rng.uniform(-0.3, 0.3), "phi0": rng.uniform(-0.8, 0.8) * toysim.OWNED_HALF,
            "cot": side * rng.uniform(1.995, 2.02), "z0": -side * rng.uniform(314.0, 321.0)}
    track = toysim.Track(muon["qpt"], muon["phi0"], muon["cot"], muon["z0"])
    parity = [1, 0, 0] + [int(rng.integers(2)) for _ in range(fmt.N_LAYER - 3)]
    lanes = [[] for _ in range(fmt.N_LANE)]
    for layer in range(fmt.N_LAYER):
        offset = toysim.MODULE_OFFSET if parity[layer] else -toysim.MODULE_OFFSET
        x, y, psi, z = track.crossing(toysim.LAYER_RADIUS[layer] + offset)
        phi = math.atan2(y, x)
        crossing = math.remainder(psi - phi, 2 * math.pi)
        bend = round(-toysim.bend_gain(layer) * math.tan(crossing))
        bend = min(max(bend, -toysim.BEND_MAX), toysim.BEND_MAX)
        edge = -toysim.LAYER_GRID[layer][(0, 0)].z_lo - 1
        z_lsb = min(max(round(z / toysim.Z_LSB), -edge), edge)
        lanes_tried = [2 * layer + parity[layer]]
        if layer >= 3:
            lanes_tried.append(lanes_tried[0] ^ 1)
        for lane in lanes_tried:
            try:
                lanes[lane].append(case_stim.toy_stub(lane, round(phi / toysim.PHI_LSB), z_lsb,
                                                      bend))
                break
            except case_stim.CaseError:
                continue
        else:
            return None, muon
    return lanes, muon


def event_stubs(index):
    side = 1 if index % 2 else -1
    for _ in range(TRIES):
        steep, truth = steep_stubs(side)
        if steep is None:
            continue
        lanes = [list(stubs) for stubs in steep]
        muon = toysim.draw_muon(args, rng)
        for lane, beat, _ in toysim.simulate_muon(muon["qpt"], muon["phi0"], muon["cot"],
                                                  muon["z0"], rng):
            lanes[lane].append(beat)
        picks = rng.integers(fmt.N_LANE, size=NOISE)
        for lane in range(fmt.N_LANE):
            room = fmt.N_STUB - len(lanes[lane])
            wanted = int(np.count_nonzero(picks == lane))
            lanes[lane] += toysim.noise_stubs(lane, min(wanted, room), rng)
        for lane in range(fmt.N_LANE):
            lanes[lane] = [lanes[lane][position] for position in rng.permutation(len(lanes[lane]))]
        trial = stimfile.Stim(writes=[], events=[case_stim.toy_event(index, lanes)])
        _, tracks, _, _ = case_stim.model_events(trial, cfg)[0]
        if any(track["sat"] and abs(track["cot"]) >= COT_LIMIT for track in tracks):
            return lanes, truth, muon
    raise SystemExit(f"kf_sat_cot_edge: no event with a saturated COT sent in {TRIES} tries")


stim = stimfile.Stim(writes=writes)
for index in range(EVENTS):
    lanes, steep, muon = event_stubs(index)
    event = case_stim.toy_event(index, lanes)
    for particle, truth in enumerate([steep, muon]):
        event.truths.append({"id": particle, "q": 1 if truth["qpt"] >= 0 else -1,
                             "pt": abs(1 / truth["qpt"]), **truth,
                             "eta": math.asinh(truth["cot"])})
    stim.events.append(event)
stimfile.write_stim(sys.argv[1], stim)
PYTHON

# The model must send a track with a saturated COT in every event
python3 - "$dir/stim.hex" <<'PYTHON'
import sys

sys.path.insert(0, "model")
import case_stim
import mtf_formats as fmt
import stim as stimfile

limit = (1 << (fmt.TRK_COT_W - 1)) - 1
results = case_stim.model_events(stimfile.read_stim(sys.argv[1]))
sent = sum(any(track["sat"] and abs(track["cot"]) >= limit for track in tracks)
           for _, tracks, _, _ in results)
flagged = sum(flags["sat"] for _, _, _, flags in results)
print(f"kf_sat_cot_edge: {len(results)} events, {sent} with a track of saturated COT sent, "
      f"{flagged} with header SAT")
if len(results) != 20 or sent != len(results) or flagged != len(results):
    raise SystemExit("kf_sat_cot_edge: stimulus does not send a saturated COT in every event")
PYTHON
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
