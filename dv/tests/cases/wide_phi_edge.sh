#!/usr/bin/env bash
set -euo pipefail
dir=$1
export MTF_WIDE=1
python3 model/toysim.py --events 30 --seed 16 --muons 3 --noise 100 --phi-edge --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
