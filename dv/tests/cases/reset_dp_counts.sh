#!/usr/bin/env bash
# rst_n alone after events with lane errors of several kinds and one dropped
# stub each, in every event around the reset.
set -euo pipefail
dir=$1
errors=()
for item in crc:3:5 missing:5:6 eventid:1:7 trailer:7:8 crc:10:9 overlong:2:10 count:9:11 \
  bunchid:0:12 tlast:11:13 laneid:4:14 crc:6:15 missing:8:16 crc:1:17 trailer:2:18; do
  errors+=(--lane-error "$item")
done
python3 model/toysim.py --events 20 --seed 71 --muons 10 --noise 100 --foreign "${errors[@]}" \
  --out "$dir/stim.hex"
python3 model/toysim.py --events 10 --seed 72 --muons 10 --noise 100 --foreign \
  --lane-error crc:4:2 --lane-error missing:9:5 --out "$dir/after.hex"
{
  grep '^C' "$dir/stim.hex"
  grep -v '^C' "$dir/after.hex"
} > "$dir/stim_post.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/mtf_model.py "$dir/stim_post.hex" --out "$dir/stim_post.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
python3 dv/tests/event_counts.py "$dir/stim.hex" > "$dir/stim_events.cnt"
python3 model/case_stim.py counts --stim "$dir/stim_post.hex" > "$dir/stim_post.cnt"
