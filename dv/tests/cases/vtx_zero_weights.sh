#!/usr/bin/env bash
# Vertex-mode events with every vertex weight written as 0.
set -euo pipefail
dir=$1
python3 model/toysim.py --vertex --events 12 --seed 81 --noise 100 --write 0x340:0 --write 0x344:0 --write 0x348:0 --write 0x34c:0 --write 0x350:0 --write 0x354:0 --write 0x358:0 --write 0x35c:0 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
