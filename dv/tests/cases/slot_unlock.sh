#!/usr/bin/env bash
set -euo pipefail
dir=$1
python3 model/toysim.py --events 8 --seed 75 --muons 10 --noise 100 --out "$dir/toy.hex"

# Events moved to slots and skews around the unlock after four empty slots.
# Slots 3 to 6 pass without a header, so the headers of slot 6, 20 cycles
# into it, lock the timer again. On that grid slots 8 and 9 pass empty and
# the headers of slot 10 come 38 cycles into it, 18 cycles after the centre
# of its window. That makes three empty windows, so the timer is still
# locked and all 12 frames are late. Slot 12 comes after the fourth empty
# window of the new grid and locks the timer again.
python3 - "$dir/toy.hex" "$dir/stim.hex" <<'PYTHON'
import sys

sys.path.insert(0, "model")
import mtf_config
import mtf_formats as fmt
import mtf_front
import stim as stimfile

PLACES = [(0, 0), (1, 0), (2, 0), (6, 20), (7, 20), (10, 38), (12, 0), (13, 0)]

stim = stimfile.read_stim(sys.argv[1])
for event, (slot, skew) in zip(stim.events, PLACES):
    event.slot = slot
    for frame in event.frames.values():
        frame.skew = skew
stimfile.write_stim(sys.argv[2], stim)

stim = stimfile.read_stim(sys.argv[2])
events, late = mtf_front.run_front(mtf_config.from_stim(stim), stim)
sources = [ev.source_event for ev in events]
print(f"slot_unlock: {len(events)} events released from stimulus events {sources}, "
      f"late frames per lane {late}")
if sources != [0, 1, 2, 3, 4, 6, 7] or late != [1] * fmt.N_LANE:
    raise SystemExit("slot_unlock: the model does not relock and discard as planned")
PYTHON
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
