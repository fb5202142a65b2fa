#!/usr/bin/env bash
# Events from slot 6 on move 3 slots later, which leaves a gap for
# CTRL.RELOCK that keeps the timer's phase. Word 1 of every geometry entry is
# written with its reserved bit 30 set, which the lookups must ignore.
set -euo pipefail
dir=$1
python3 model/toysim.py --events 12 --seed 20 --muons 3 --noise 100 --lane-error crc:2:3 \
  --lane-error late:9:8 --foreign --out "$dir/no_gap.hex"
awk '($1 == "E" || $1 == "T" || $1 == "U") && $2 >= 6 { $2 += 3 } { print }' \
  "$dir/no_gap.hex" > "$dir/gap.hex"
python3 - "$dir/gap.hex" > "$dir/stim.hex" <<'PY'
import sys

for line in open(sys.argv[1]):
    words = line.split()
    if words[:1] == ["C"] and int(words[1], 16) >= 0x4000 and int(words[1], 16) % 16 == 4:
        line = f"C {words[1]} {int(words[2], 16) | 1 << 30:08x}\n"
    sys.stdout.write(line)
PY
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
