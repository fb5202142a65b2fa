#!/usr/bin/env bash
# The bench first writes outside the legal ranges of the vertex registers, and the
# events use other vertex settings.
set -euo pipefail
dir=$1
python3 model/toysim.py --vertex --events 12 --seed 94 --noise 100 --write 0x300:5 --write 0x304:5 --write 0x308:64 --write 0x30C:20 --write 0x340:0x28303840 --write 0x35C:0x01020304 --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
