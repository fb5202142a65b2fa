#!/usr/bin/env bash
# 16 events with the reset weight table written out, then a second run with
# the table reversed, written between the runs.
set -euo pipefail
dir=$1
weights() {
  python3 - "$1" <<'PYTHON'
import sys

sys.path.insert(0, "model")
import case_stim
import mtf_config

table = list(mtf_config.VTX_WEIGHT_RESET)
if sys.argv[1] == "reversed":
    table.reverse()
print(" ".join(f"--write {addr:#x}:{data:#x}" for addr, data in case_stim.weight_writes(table)))
PYTHON
}
# shellcheck disable=SC2046
python3 model/toysim.py --vertex --events 16 --seed 99 --noise 100 $(weights reset) \
  --out "$dir/stim.hex"
# shellcheck disable=SC2046
python3 model/toysim.py --vertex --events 10 --seed 100 --noise 100 $(weights reversed) \
  --out "$dir/stim_post.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/mtf_model.py "$dir/stim_post.hex" --out "$dir/stim_post.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
python3 model/case_stim.py counts --stim "$dir/stim_post.hex" > "$dir/stim_post.cnt"
