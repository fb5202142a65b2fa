#!/usr/bin/env bash
# One selected track per event, at the first and last Z0 of a bin and elsewhere.
set -euo pipefail
dir=$1
python3 model/case_stim.py vtx_lone_bin --seed 1 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
