#!/usr/bin/env bash
# Events in consecutive slots. The bench writes CTRL.RELOCK between the
# windows of slots 8 and 9 and inside the window of slot 20, after its
# headers. The headers of slots 9 and 21 then come too early to lock the
# timer, so those events are late and the model runs without them.
set -euo pipefail
dir=$1
python3 model/toysim.py --events 30 --seed 27 --muons 5 --noise 100 --out "$dir/stim.hex"
awk 'BEGIN { keep = 1 } $1 == "E" { keep = $2 != 9 && $2 != 21 } keep' "$dir/stim.hex" > "$dir/relocked.hex"
python3 model/mtf_model.py "$dir/relocked.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/relocked.hex" > "$dir/stim.cnt"
