#!/usr/bin/env bash
# VTX_BIN_SHIFT 4: tracks at Z0 -1024 and 1023 and one LSB outside.
set -euo pipefail
dir=$1
python3 model/case_stim.py vtx_range_ends_4 --seed 3 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
