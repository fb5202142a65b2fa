#!/usr/bin/env bash
# 1.504 GeV/c muons of both charges within a bin of either edge of the owned
# phi range, which reach the ends of the outer layers' wider coverage.
set -euo pipefail
dir=$1
export MTF_WIDE=1
python3 model/toysim.py --events 20 --seed 41 --muons 2 --noise 50 --qpt 0.665 --phi-edge --out "$dir/plus.hex"
python3 model/toysim.py --events 20 --seed 42 --muons 2 --noise 50 --qpt -0.665 --phi-edge --out "$dir/minus.hex"
python3 model/wide_stim.py join "$dir/plus.hex" "$dir/minus.hex" --out "$dir/stim.hex"
python3 model/wide_stim.py check-outer "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
