#!/usr/bin/env bash
set -euo pipefail
dir=$1

# The toy detector's configuration with Z0_WIN at 0xFFFF (4,096 mm), so a
# seed may lie past the 512 mm of the Z0 field. Each event holds a muon with
# |z0| from 530 to 640 mm and cot(theta) of the other sign from 0.5 to 1.5,
# which crosses every layer inside the barrel, a muon from the toy detector's
# own distribution and 100 noise stubs. The first muon's fitted Z0 saturates.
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
TRIES = 200
Z0_LIMIT = (1 << (fmt.TRK_Z0_W - 1)) - 1

rng = np.random.default_rng(67)
args = toysim.parse_args(["--out", "-"])
z0_win = mtf_config.SCALARS["z0_win"][0]
writes = [(addr, 0xFFFF if addr == z0_win else data) for addr, data in toysim.config_writes()]
cfg = mtf_config.from_writes(writes)


def saturated(track):
    return track["sat"] and abs(track["z0"]) >= Z0_LIMIT


def event_stubs(index):
    side = 1 if index % 2 else -1
    for _ in range(TRIES):
        far = toysim.draw_muon(args, rng)
        far["z0"] = side * rng.uniform(530.0, 640.0)
        far["cot"] = -side * rng.uniform(0.5, 1.5)
        plain = toysim.draw_muon(args, rng)
        lanes = [[] for _ in range(fmt.N_LANE)]
        for muon in (far, plain):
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
        if any(map(saturated, tracks)):
            return lanes, [far, plain]
    raise SystemExit(f"kf_sat_z0: no event with a saturated Z0 sent in {TRIES} tries")


stim = stimfile.Stim(writes=writes)
for index in range(EVENTS):
    lanes, muons = event_stubs(index)
    event = case_stim.toy_event(index, lanes)
    for particle, truth in enumerate(muons):
        event.truths.append({"id": particle, "q": 1 if truth["qpt"] >= 0 else -1,
                             "pt": abs(1 / truth["qpt"]), **truth,
                             "eta": math.asinh(truth["cot"])})
    stim.events.append(event)
stimfile.write_stim(sys.argv[1], stim)
PYTHON

# The model must send a track with a saturated Z0 in every event
python3 - "$dir/stim.hex" <<'PYTHON'
import sys

sys.path.insert(0, "model")
import case_stim
import mtf_formats as fmt
import stim as stimfile

limit = (1 << (fmt.TRK_Z0_W - 1)) - 1
results = case_stim.model_events(stimfile.read_stim(sys.argv[1]))
sent = sum(any(track["sat"] and abs(track["z0"]) >= limit for track in tracks)
           for _, tracks, _, _ in results)
high = sum(track["sat"] and track["z0"] == limit for _, tracks, _, _ in results for track in tracks)
flagged = sum(flags["sat"] for _, _, _, flags in results)
print(f"kf_sat_z0: {len(results)} events, {sent} with a track of saturated Z0 sent "
      f"({high} at the upper limit), {flagged} with header SAT")
if len(results) != 20 or sent != len(results) or flagged != len(results) or high in (0, sent):
    raise SystemExit("kf_sat_z0: stimulus does not send a saturated Z0 of both signs in every event")
PYTHON
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
