#!/usr/bin/env bash
# A heavy track with a saturated Z0 in an end bin beside a lighter good track.
set -euo pipefail
dir=$1
python3 model/case_stim.py vtx_sat --seed 6 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
