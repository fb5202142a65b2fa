#!/usr/bin/env bash
# rst_n alone around the due cycle of event 12, the only event of the first
# stimulus with a candidate overflow and a full candidate list.
set -euo pipefail
dir=$1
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
CUT = 12
BUNDLE = 6
NOISE = 100

rng = np.random.default_rng(77)
writes = toysim.config_writes()
cfg = mtf_config.from_writes(writes)
plain = toysim.parse_args(["--muons", "10", "--out", "unused"])
spread = toysim.parse_args(["--cap", "--out", "unused"])
stats = {"overlap_hit": 0, "overlap_missed": 0, "muon_stubs_cut": 0}


def bundle(event):
    qpt = (1 if rng.random() < 0.5 else -1) * rng.uniform(1 / 50.0, 1 / 5.0)
    phi0 = rng.uniform(-0.8, 0.8) * toysim.OWNED_HALF
    z0 = float(np.clip(rng.normal(0, toysim.Z0_SIGMA), -toysim.Z0_MAX, toysim.Z0_MAX))
    eta = rng.uniform(-0.8, 0.8)
    muons = []
    for _ in range(BUNDLE):
        muon = {"qpt": qpt * (1 + rng.uniform(-0.05, 0.05)),
                "phi0": phi0 + rng.uniform(-0.2, 0.2) * toysim.BIN_WIDTH,
                "cot": math.sinh(eta + rng.uniform(-0.02, 0.02)), "z0": z0}
        muons.append((muon, toysim.simulate_muon(muon["qpt"], muon["phi0"], muon["cot"],
                                                 muon["z0"], rng)))
    return muons


def build(index):
    muons = toysim.event_muons(spread if index == CUT else plain, rng, stats)
    if index == CUT:
        muons = bundle(index) + muons
    event = stimfile.StimEvent(index)
    lanes = [[] for _ in range(fmt.N_LANE)]
    for particle, (muon, stubs) in enumerate(muons):
        event.truths.append({"id": particle, "q": 1 if muon["qpt"] > 0 else -1,
                             "pt": abs(1 / muon["qpt"]), **muon, "eta": math.asinh(muon["cot"])})
        for lane, beat, _ in stubs:
            lanes[lane].append((beat, particle))

    # Noise
    picks = rng.integers(fmt.N_LANE, size=NOISE)
    for lane in range(fmt.N_LANE):
        lanes[lane] = lanes[lane][:fmt.N_STUB]
        room = fmt.N_STUB - len(lanes[lane])
        wanted = int(np.count_nonzero(picks == lane))
        lanes[lane] += [(beat, -1) for beat in toysim.noise_stubs(lane, min(wanted, room), rng)]

    # Frames
    bunch_id = (37 * index + 11) % 3564
    for lane in range(fmt.N_LANE):
        stubs = [lanes[lane][position] for position in rng.permutation(len(lanes[lane]))]
        beats = [beat for beat, _ in stubs]
        event.frames[lane] = stimfile.LaneFrame(
            lane, 0, stimfile.make_tokens(fmt.lane_frame(lane, index, bunch_id, beats)))
        for position, (_, owner) in enumerate(stubs):
            if owner >= 0:
                event.stub_truth.setdefault(owner, []).append((lane, position))
    event.stub_truth = dict(sorted(event.stub_truth.items()))
    return event


def flags(event):
    ev, _, _, found = case_stim.model_events(stimfile.Stim(writes=[], events=[event]), cfg)[0]
    return bool(ev.cand_ovf), ev.list_full_count, found["fit_drop"]


stim = stimfile.Stim(writes=writes)
for index in range(EVENTS):
    for _ in range(200):
        event = build(index)
        overflow, refused, dropped = flags(event)
        wanted = index == CUT
        if overflow == wanted and (refused != 0) == wanted and dropped == 0:
            break
    else:
        raise SystemExit(f"reset_dp_overflow: no event {index} with the wanted flags")
    stim.events.append(event)
stimfile.write_stim(sys.argv[1], stim)

# Whole stimulus
results = case_stim.model_events(stimfile.read_stim(sys.argv[1]))
marked = [index for index, (ev, _, _, found) in enumerate(results)
          if ev.cand_ovf or ev.list_full_count or found["fit_drop"]]
print(f"reset_dp_overflow: events with a flag {marked}, "
      f"{results[CUT][0].list_full_count} matches refused in event {CUT}")
if marked != [CUT] or not results[CUT][0].cand_ovf:
    raise SystemExit("reset_dp_overflow: flags outside event 12")
PYTHON
python3 model/toysim.py --events 10 --seed 78 --muons 10 --noise 100 --out "$dir/after.hex"
{
  grep '^C' "$dir/stim.hex"
  grep -v '^C' "$dir/after.hex"
} > "$dir/stim_post.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/mtf_model.py "$dir/stim_post.hex" --out "$dir/stim_post.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
python3 dv/tests/event_counts.py "$dir/stim.hex" > "$dir/stim_events.cnt"
python3 model/case_stim.py counts --stim "$dir/stim_post.hex" > "$dir/stim_post.cnt"
