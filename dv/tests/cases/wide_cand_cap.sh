#!/usr/bin/env bash
set -euo pipefail
dir=$1
export MTF_WIDE=1
python3 model/wide_stim.py cap --events 40 --seed 9 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
