#!/usr/bin/env bash
# 48 six-layer fits in every slot, from events that alternate between tracks
# in every part of the array and tracks of both charges in its edge columns
# (1.504 to 1.511 GeV/c).
set -euo pipefail
dir=$1
export MTF_WIDE=1
python3 model/wide_stim.py full-load --events 1000 --seed 1 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
