#!/usr/bin/env bash
set -euo pipefail
dir=$1
python3 model/toysim.py --events 20 --seed 71 --muons 10 --noise 100 --out "$dir/toy.hex"

# A copy of a frame's header sent again before its trailer, in the same slot
# window: the first frame is cut and reports TRUNCATED, and the second is a
# late frame discarded up to its trailer. Each entry is (event, lane, stub
# beats before the second header), so that the second header arrives that
# many cycles plus one after the first. Offsets 8 and 9 put it on either side
# of the window's last cycle.
python3 - "$dir/toy.hex" "$dir/stim.hex" <<'PYTHON'
import sys

sys.path.insert(0, "model")
import mtf_config
import mtf_formats as fmt
import mtf_front
import stim as stimfile

REPEATS = [(0, 0, 4), (3, 5, 2), (7, 0, 7), (11, 9, 8), (15, 11, 0)]

stim = stimfile.read_stim(sys.argv[1])
for event_index, lane, before in REPEATS:
    frame = stim.events[event_index].frames[lane]
    stubs = [token for token in frame.tokens if fmt.beat_type(token[0]) == fmt.BEAT_STUB]
    if len(stubs) < before or len(frame.tokens) + 1 > fmt.EVENT_PERIOD - 8:
        raise SystemExit(f"lane_second_header: frame of lane {lane} in event {event_index} "
                         "does not fit a second header")
    frame.tokens.insert(1 + before, frame.tokens[0])
stimfile.write_stim(sys.argv[2], stim)

stim = stimfile.read_stim(sys.argv[2])
events, late = mtf_front.run_front(mtf_config.from_stim(stim), stim)
cut = sum(events[event_index].lane_status[lane] == fmt.LSTAT_TRUNCATED
          for event_index, lane, _ in REPEATS)
others = sum(code != fmt.LSTAT_OK for ev in events for code in ev.lane_status) - cut
print(f"lane_second_header: {len(events)} events, {cut} frames cut by a second header, "
      f"{others} other lane errors, late frames per lane {late}")
if len(events) != 20 or cut != len(REPEATS) or others or sum(late) != len(REPEATS):
    raise SystemExit("lane_second_header: the model does not cut every repeated frame")
PYTHON
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
