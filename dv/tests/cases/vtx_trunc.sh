#!/usr/bin/env bash
# Vertex-mode events of about 24 tracks, in which the bench stalls tready.
set -euo pipefail
dir=$1
python3 model/toysim.py --vertex --events 24 --seed 90 --vertex-tracks 18 --pileup 10 --noise 100 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
