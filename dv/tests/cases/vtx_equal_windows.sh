#!/usr/bin/env bash
# Two clusters with equal window sums and equal centre bins.
set -euo pipefail
dir=$1
python3 model/case_stim.py vtx_equal_windows --seed 5 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
