#!/usr/bin/env bash
# Runs at q/pT zero, across the centre columns and at both edges of the wide
# array (1.504 GeV/c), one after the other in one stimulus.
set -euo pipefail
dir=$1
export MTF_WIDE=1
runs=()
seed=30
for qpt in 0.0 0.01 -0.01 0.665 -0.665; do
  python3 model/toysim.py --events 8 --seed $seed --muons 2 --noise 50 --qpt $qpt --out "$dir/run$seed.hex"
  runs+=("$dir/run$seed.hex")
  seed=$((seed + 1))
done
python3 model/wide_stim.py join "${runs[@]}" --out "$dir/stim.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/wide_stim.py check-edges "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
