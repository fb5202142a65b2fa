#!/usr/bin/env bash
# Events in consecutive slots. The bench holds tready low from the start of
# traffic for long enough that more than 255 events are dropped in a row.
set -euo pipefail
dir=$1
python3 model/toysim.py --events 300 --seed 64 --muons 2 --noise 20 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
