#!/usr/bin/env bash
# Full lanes in consecutive slots. The bench clears CTRL.EN 20 cycles after
# the headers of slot 11, when every frame has sent 19 of its 32 stubs, and
# sets it again after the frames of slot 16. The model sees slot 11 with its
# frames cut at that point, so every lane is TRUNCATED, and runs without
# slots 12 to 16.
set -euo pipefail
dir=$1
python3 model/toysim.py --events 22 --seed 33 --muons 5 --full --out "$dir/stim.hex"
awk 'BEGIN { keep = 1 }
  $1 == "E" { keep = $2 < 12 || $2 > 16; cut = $2 == 11 }
  keep && cut && $1 == "L" { $0 = $1 " " $2 " " $3 " " $4; for (i = 5; i <= 23; i++) $0 = $0 " " $i }
  keep' "$dir/stim.hex" > "$dir/enabled.hex"
python3 model/mtf_model.py "$dir/enabled.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/enabled.hex" > "$dir/stim.cnt"
