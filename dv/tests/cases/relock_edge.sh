#!/usr/bin/env bash
# Events in slots 0 to 5, then 18 cycles into slots 6 and 7, past the windows
# of the grid and after S + 37 of slot 5. The bench completes a CTRL write of
# EN and RELOCK at the edge that transfers the headers of slot 6, so they see
# the RELOCK and lock the timer anew. Lanes named after the folder send their
# slot 6 header two cycles earlier, under the old lock, so those frames are
# late and the model runs without them.
set -euo pipefail
dir=$1
shift
python3 model/toysim.py --events 8 --seed 33 --muons 5 --noise 100 --out "$dir/toy.hex"
python3 - "$dir" "$@" <<'PYTHON'
import sys

sys.path.insert(0, "model")
import mtf_config
import mtf_formats as fmt
import mtf_front
import stim as stimfile

RELOCK_SLOT = 6
OFFSET = 18
EARLY = 2

folder = sys.argv[1]
early = {int(lane) for lane in sys.argv[2:]}
stim = stimfile.read_stim(f"{folder}/toy.hex")
if [event.slot for event in stim.events] != list(range(RELOCK_SLOT + 2)):
    raise SystemExit("relock_edge: toysim did not fill consecutive slots")
for event in stim.events[RELOCK_SLOT:]:
    for frame in event.frames.values():
        frame.skew = OFFSET
for lane in early:
    stim.events[RELOCK_SLOT].frames[lane].skew = OFFSET - EARLY
stimfile.write_stim(f"{folder}/stim.hex", stim)

# Header cycles of slot 6, counted from the first slot as the bench does
relock_edge = fmt.EVENT_PERIOD * RELOCK_SLOT + OFFSET
headers = {lane: beat.cycle for lane, beats in enumerate(stimfile.lane_beats(stim))
           for beat in beats
           if beat.event == RELOCK_SLOT and fmt.beat_type(beat.beat) == fmt.BEAT_HEADER}
planned = {lane: relock_edge - (EARLY if lane in early else 0) for lane in range(fmt.N_LANE)}
if headers != planned:
    raise SystemExit(f"relock_edge: slot {RELOCK_SLOT} headers in cycles {headers}, "
                     f"planned {planned}")

# The model's timer never relocks, so it gets the new grid as its own
for event in stim.events[RELOCK_SLOT:]:
    for frame in event.frames.values():
        frame.skew = 0
for lane in early:
    del stim.events[RELOCK_SLOT].frames[lane]
stimfile.write_stim(f"{folder}/model.hex", stim)
events, late = mtf_front.run_front(mtf_config.from_stim(stim), stim)
print(f"relock_edge: {len(events)} events released, late frames per lane {late}")
if len(events) != len(stim.events) or any(late):
    raise SystemExit("relock_edge: the model does not release every event")
PYTHON
python3 model/mtf_model.py "$dir/model.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/model.hex" > "$dir/stim.cnt"
