#!/usr/bin/env bash
# Vertex-mode events before rst_n, which the bench places in the histogram
# fill or while the trailer waits for S + D_VTX, and events after it that
# the model runs on their own with the same configuration.
set -euo pipefail
dir=$1
python3 model/toysim.py --vertex --events 20 --seed 95 --noise 100 --out "$dir/stim.hex"
python3 model/toysim.py --vertex --events 10 --seed 96 --noise 100 --out "$dir/after.hex"
{
  grep '^C' "$dir/stim.hex"
  grep -v '^C' "$dir/after.hex"
} > "$dir/stim_post.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/mtf_model.py "$dir/stim_post.hex" --out "$dir/stim_post.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
python3 dv/tests/event_counts.py "$dir/stim.hex" > "$dir/stim_events.cnt"
python3 model/case_stim.py counts --stim "$dir/stim_post.hex" > "$dir/stim_post.cnt"
