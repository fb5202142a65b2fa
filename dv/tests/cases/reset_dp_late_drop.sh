#!/usr/bin/env bash
# rst_n alone around the stub count bound of event 12. Lane 5 runs 8 cycles
# behind the others with 32 stubs, and in events 0 to 12 its last stub is on
# a module of another lane's bank, so the drop is among the last lookups of
# the event. Events 13 to 19 drop no stub.
set -euo pipefail
dir=$1
python3 - "$dir/stim.hex" <<'PYTHON'
import math
import sys

import numpy as np

sys.path.insert(0, "model")
import mtf_config
import mtf_formats as fmt
import mtf_front
import stim as stimfile
import toysim

EVENTS = 20
CUT = 12
LATE_LANE = 5
NOISE = 100

rng = np.random.default_rng(79)
writes = toysim.config_writes()
args = toysim.parse_args(["--muons", "10", "--out", "unused"])
stats = {"overlap_hit": 0, "overlap_missed": 0, "muon_stubs_cut": 0}

stim = stimfile.Stim(writes=writes)
for index in range(EVENTS):
    event = stimfile.StimEvent(index)
    lanes = [[] for _ in range(fmt.N_LANE)]
    for particle, (muon, stubs) in enumerate(toysim.event_muons(args, rng, stats)):
        event.truths.append({"id": particle, "q": 1 if muon["qpt"] >= 0 else -1,
                             "pt": abs(1 / muon["qpt"]), **muon, "eta": math.asinh(muon["cot"])})
        for lane, beat, _ in stubs:
            lanes[lane].append((beat, particle))

    # Noise, lane 5 full
    picks = rng.integers(fmt.N_LANE, size=NOISE)
    for lane in range(fmt.N_LANE):
        lanes[lane] = lanes[lane][:fmt.N_STUB]
        room = fmt.N_STUB - len(lanes[lane])
        wanted = room if lane == LATE_LANE else min(room, int(np.count_nonzero(picks == lane)))
        lanes[lane] += [(beat, -1) for beat in toysim.noise_stubs(lane, wanted, rng)]
        lanes[lane] = [lanes[lane][position] for position in rng.permutation(len(lanes[lane]))]

    # Foreign stub last on lane 5
    if index <= CUT:
        late = lanes[LATE_LANE]
        noise = [position for position, (_, owner) in enumerate(late) if owner < 0]
        del late[noise[-1] if noise else -1]
        late.append((toysim.foreign_stub(LATE_LANE, rng), -1))

    # Frames
    bunch_id = (37 * index + 11) % 3564
    for lane in range(fmt.N_LANE):
        beats = [beat for beat, _ in lanes[lane]]
        skew = fmt.SKEW_MAX if lane == LATE_LANE else 0
        event.frames[lane] = stimfile.LaneFrame(
            lane, skew, stimfile.make_tokens(fmt.lane_frame(lane, index, bunch_id, beats)))
        for position, (_, owner) in enumerate(lanes[lane]):
            if owner >= 0:
                event.stub_truth.setdefault(owner, []).append((lane, position))
    event.stub_truth = dict(sorted(event.stub_truth.items()))
    stim.events.append(event)
stimfile.write_stim(sys.argv[1], stim)

# One drop in each event up to 12 and none after, with every lane OK
stim = stimfile.read_stim(sys.argv[1])
events, _ = mtf_front.run_front(mtf_config.from_stim(stim), stim)
drops = [ev.n_stub_drop for ev in events]
late = [len(stim.events[index].frames[LATE_LANE].tokens) - 2 for index in range(EVENTS)]
print(f"reset_dp_late_drop: stubs dropped per event {drops}, lane {LATE_LANE} stubs {late}")
if drops != [1] * (CUT + 1) + [0] * (EVENTS - CUT - 1) or set(late) != {fmt.N_STUB}:
    raise SystemExit("reset_dp_late_drop: not one late drop in each event up to 12")
PYTHON
python3 model/toysim.py --events 10 --seed 80 --muons 10 --noise 100 --out "$dir/after.hex"
{
  grep '^C' "$dir/stim.hex"
  grep -v '^C' "$dir/after.hex"
} > "$dir/stim_post.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/mtf_model.py "$dir/stim_post.hex" --out "$dir/stim_post.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
python3 dv/tests/event_counts.py "$dir/stim.hex" > "$dir/stim_events.cnt"
python3 model/case_stim.py counts --stim "$dir/stim_post.hex" > "$dir/stim_post.cnt"
