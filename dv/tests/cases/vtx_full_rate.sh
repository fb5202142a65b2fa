#!/usr/bin/env bash
# Vertex-mode events in consecutive slots.
set -euo pipefail
dir=$1
python3 model/toysim.py --vertex --events 200 --seed 93 --vertex-tracks 16 --pileup 10 --noise 150 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
