#!/usr/bin/env bash
# Events every other slot. The bench clears CTRL.EN in slot 11 and sets it
# again in slot 17, so the events of slots 12, 14 and 16 are discarded and
# the model runs without them.
set -euo pipefail
dir=$1
python3 model/toysim.py --events 16 --seed 26 --muons 5 --noise 100 --gap-slots 1 --out "$dir/stim.hex"
awk 'BEGIN { keep = 1 } $1 == "E" { keep = $2 < 12 || $2 > 16 } keep' "$dir/stim.hex" > "$dir/enabled.hex"
python3 model/mtf_model.py "$dir/enabled.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/enabled.hex" > "$dir/stim.cnt"
