#!/usr/bin/env bash
# The bench holds tready low for five slots behind one frame.
set -euo pipefail
dir=$1
python3 model/toysim.py --vertex --events 20 --seed 91 --noise 100 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
