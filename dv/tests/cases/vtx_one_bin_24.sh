#!/usr/bin/env bash
# 24 tracks of weight 255 in one bin with VTX_MIN_SUM 6120, and a sum one short.
set -euo pipefail
dir=$1
python3 model/case_stim.py vtx_one_bin_24 --seed 7 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
