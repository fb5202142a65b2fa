#!/usr/bin/env bash
# Tracks at Z0 -4096 and 4095 and one LSB outside, at the reset VTX_BIN_SHIFT.
set -euo pipefail
dir=$1
python3 model/case_stim.py vtx_range_ends_6 --seed 4 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
