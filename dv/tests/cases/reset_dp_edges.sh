#!/usr/bin/env bash
# As reset_mid_frame, with register transfers inside rst_n, a geometry read and a
# held lane beat as it ends, and tready high again inside the reset.
set -euo pipefail
dir=$1
python3 model/toysim.py --events 20 --seed 61 --muons 10 --noise 100 --out "$dir/stim.hex"
python3 model/toysim.py --events 10 --seed 62 --muons 10 --noise 100 --out "$dir/after.hex"
{
  grep '^C' "$dir/stim.hex"
  grep -v '^C' "$dir/after.hex"
} > "$dir/stim_post.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/mtf_model.py "$dir/stim_post.hex" --out "$dir/stim_post.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
python3 dv/tests/event_counts.py "$dir/stim.hex" > "$dir/stim_events.cnt"
python3 model/case_stim.py counts --stim "$dir/stim_post.hex" > "$dir/stim_post.cnt"
