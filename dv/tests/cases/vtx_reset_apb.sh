#!/usr/bin/env bash
# presetn in a frame, with VTX_BIN_SHIFT written as 5 before it, so that the
# first transfer after presetn reads its reset value 6.
set -euo pipefail
dir=$1
python3 model/toysim.py --vertex --events 20 --seed 97 --noise 100 --write 0x300:5 \
  --out "$dir/stim.hex"
python3 model/toysim.py --vertex --events 10 --seed 98 --noise 100 --write 0x300:5 \
  --out "$dir/after.hex"
{
  grep '^C' "$dir/stim.hex"
  grep -v '^C' "$dir/after.hex"
} > "$dir/stim_post.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/mtf_model.py "$dir/stim_post.hex" --out "$dir/stim_post.exp"
python3 model/case_stim.py counts --stim "$dir/stim_post.hex" > "$dir/stim_post.cnt"
