#!/usr/bin/env bash
# rst_n alone while tready has been low for long enough that whole events
# are being dropped, then events after the reset with tready high.
set -euo pipefail
dir=$1
python3 model/toysim.py --events 32 --seed 73 --muons 10 --noise 100 --out "$dir/stim.hex"
python3 model/toysim.py --events 10 --seed 74 --muons 10 --noise 100 --out "$dir/after.hex"
{
  grep '^C' "$dir/stim.hex"
  grep -v '^C' "$dir/after.hex"
} > "$dir/stim_post.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/mtf_model.py "$dir/stim_post.hex" --out "$dir/stim_post.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
python3 dv/tests/event_counts.py "$dir/stim.hex" > "$dir/stim_events.cnt"
python3 model/case_stim.py counts --stim "$dir/stim_post.hex" > "$dir/stim_post.cnt"
