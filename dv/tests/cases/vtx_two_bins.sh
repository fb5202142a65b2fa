#!/usr/bin/env bash
# Two tracks in adjacent bins with the heavier bin below, above, or equal weights.
set -euo pipefail
dir=$1
python3 model/case_stim.py vtx_two_bins --seed 2 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
