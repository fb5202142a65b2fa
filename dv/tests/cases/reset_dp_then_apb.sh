#!/usr/bin/env bash
# An rst_n pulse, then a presetn pulse while tready stays low: the abort
# trailer owed after rst_n is still the first beat after presetn.
set -euo pipefail
dir=$1
python3 model/toysim.py --events 20 --seed 69 --muons 10 --noise 100 --out "$dir/stim.hex"
python3 model/toysim.py --events 10 --seed 70 --muons 10 --noise 100 --out "$dir/after.hex"
{
  grep '^C' "$dir/stim.hex"
  grep -v '^C' "$dir/after.hex"
} > "$dir/stim_post.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/mtf_model.py "$dir/stim_post.hex" --out "$dir/stim_post.exp"
python3 model/case_stim.py counts --stim "$dir/stim_post.hex" > "$dir/stim_post.cnt"
