#!/usr/bin/env bash
# Vertex-mode events with VTX_BIN_SHIFT 6.
set -euo pipefail
dir=$1
python3 model/toysim.py --vertex --events 20 --seed 86 --noise 100 --write 0x300:6 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
