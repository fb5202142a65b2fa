#!/usr/bin/env bash
# rst_n alone around the due cycle of event 12, the only event with more than
# 24 tracks passing selection. Event 12 holds 14 pairs of muons, each pair
# with one q/pT, phi0 and cot(theta) and z0 150 mm apart, so most candidates
# keep two tracks that share no stub. The other events are those of
# reset_stim.sh.
set -euo pipefail
dir=$1
bash dv/tests/reset_stim.sh "$dir" 85 86
python3 - "$dir/stim.hex" "$dir/stim_post.hex" <<'PYTHON'
import math
import sys

import numpy as np

sys.path.insert(0, "model")
import case_stim
import mtf_config
import mtf_formats as fmt
import stim as stimfile
import toysim

CUT = 12
PAIRS = 14
PAIR_DZ = 150.0
NOISE = 100
TRIES = 200

rng = np.random.default_rng(85)
stim = stimfile.read_stim(sys.argv[1])
cfg = mtf_config.from_writes(stim.writes)
args = toysim.parse_args(["--out", "unused"])


def marks(result):
    ev, _, fits, flags = result
    found = set()
    if ev.cand_ovf:
        found.add("CAND_OVF")
    if ev.list_full_count:
        found.add("LIST_FULL")
    if flags["fit_drop"]:
        found.add("FIT_DROP")
    if flags["track_ovf"]:
        found.add("TRACK_OVF")
    if any(fields["sat"] for fields in fits):
        found.add("KF_SAT")
    return found


def pairs():
    muons = []
    span = 1.8 * toysim.OWNED_HALF
    for index in range(PAIRS):
        muon = toysim.draw_muon(args, rng)
        muon["phi0"] = -0.9 * toysim.OWNED_HALF + (index + rng.uniform(0.3, 0.7)) * span / PAIRS
        muons.append(muon)
        muons.append(dict(muon, z0=muon["z0"] - math.copysign(PAIR_DZ, muon["z0"])))
    return muons


def build(index, muons):
    event = stimfile.StimEvent(index)
    lanes = [[] for _ in range(fmt.N_LANE)]
    for particle, muon in enumerate(muons):
        event.truths.append({"id": particle, "q": 1 if muon["qpt"] >= 0 else -1,
                             "pt": abs(1 / muon["qpt"]), **muon, "eta": math.asinh(muon["cot"])})
        for lane, beat, _ in toysim.simulate_muon(muon["qpt"], muon["phi0"], muon["cot"],
                                                  muon["z0"], rng):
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


for _ in range(TRIES):
    event = build(CUT, pairs())
    result = case_stim.model_events(stimfile.Stim(writes=[], events=[event]), cfg)[0]
    if marks(result) == {"TRACK_OVF"}:
        break
else:
    raise SystemExit(f"reset_dp_track_ovf: no event with TRACK_OVF alone in {TRIES} tries")
stim.events[CUT] = event
stimfile.write_stim(sys.argv[1], stim)

# Whole stimulus, and the events after the reset
results = case_stim.model_events(stimfile.read_stim(sys.argv[1]))
marked = {index: sorted(marks(result)) for index, result in enumerate(results) if marks(result)}
after = [index for index, result in enumerate(case_stim.model_events(stimfile.read_stim(sys.argv[2])))
         if marks(result)]
print(f"reset_dp_track_ovf: flags by event {marked}, {results[CUT][3]['passing']} tracks "
      f"passing selection in event {CUT}, events after the reset with a flag {after}")
if marked != {CUT: ["TRACK_OVF"]} or after:
    raise SystemExit("reset_dp_track_ovf: flags outside event 12")
PYTHON
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
python3 dv/tests/event_counts.py "$dir/stim.hex" > "$dir/stim_events.cnt"
