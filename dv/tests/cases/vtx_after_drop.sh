#!/usr/bin/env bash
# The bench holds tready low for 20 slots, so events are dropped whole.
set -euo pipefail
dir=$1
python3 model/toysim.py --vertex --events 60 --seed 92 --noise 100 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
