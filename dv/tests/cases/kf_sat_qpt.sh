#!/usr/bin/env bash
set -euo pipefail
dir=$1

# The toy detector's configuration with KF_KR at its reset value 0, so the
# engines take K = 4096 while HT_KR stays at 72095. The fitted slope is that
# of the stubs, and QPT = q/pT x HT_KR / 4096 leaves its 17-bit field above
# 1.82 columns. Each event holds a muon of pT 3 to 10 GeV, whose QPT
# saturates, a muon of pT 40 to 100 GeV of the other charge, whose QPT does
# not, and 100 noise stubs.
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
QPT_LIMIT = (1 << (fmt.TRK_QPT_W - 1)) - 1

rng = np.random.default_rng(61)
args = toysim.parse_args(["--out", "-"])
kf_kr = mtf_config.SCALARS["kf_kr"][0]
writes = [(addr, 0 if addr == kf_kr else data) for addr, data in toysim.config_writes()]
cfg = mtf_config.from_writes(writes)


def saturated(track):
    return track["sat"] and abs(track["qpt"]) >= QPT_LIMIT


def event_stubs(index):
    side = 1 if index % 2 else -1
    for _ in range(TRIES):
        soft = toysim.draw_muon(args, rng)
        soft["qpt"] = side / rng.uniform(3.0, 10.0)
        stiff = toysim.draw_muon(args, rng)
        stiff["qpt"] = -side / rng.uniform(40.0, 100.0)
        lanes = [[] for _ in range(fmt.N_LANE)]
        for muon in (soft, stiff):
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
        if any(map(saturated, tracks)) and not all(map(saturated, tracks)):
            return lanes, [soft, stiff]
    raise SystemExit(f"kf_sat_qpt: no event with a saturated QPT sent in {TRIES} tries")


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

# The model must send a track with a saturated QPT and one without in every event
python3 - "$dir/stim.hex" <<'PYTHON'
import sys

sys.path.insert(0, "model")
import case_stim
import mtf_formats as fmt
import stim as stimfile

limit = (1 << (fmt.TRK_QPT_W - 1)) - 1
results = case_stim.model_events(stimfile.read_stim(sys.argv[1]))
sent = sum(any(track["sat"] and abs(track["qpt"]) >= limit for track in tracks)
           for _, tracks, _, _ in results)
plain = sum(any(not track["sat"] for track in tracks) for _, tracks, _, _ in results)
flagged = sum(flags["sat"] for _, _, _, flags in results)
print(f"kf_sat_qpt: {len(results)} events, {sent} with a track of saturated QPT sent, "
      f"{plain} with a track without SAT, {flagged} with header SAT")
if len(results) != 20 or sent != len(results) or plain != len(results) or flagged != len(results):
    raise SystemExit("kf_sat_qpt: stimulus does not send a saturated QPT in every event")
PYTHON
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
