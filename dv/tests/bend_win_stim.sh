#!/usr/bin/env bash
# Usage: bend_win_stim.sh <dir> <window>, run with MTF_SMALL=1 and, for the
# small wide configuration, MTF_WIDE=1
set -euo pipefail
dir=$1
window=$2

# One clean muon per slot in 15 slots, q/pT from the middle of the lowest
# column to the middle of the highest, BEND_WIN of every layer at <window>
qpt_list=$(python3 -c '
import sys
sys.path.insert(0, "model")
import toysim, mtf_formats as fmt
half = fmt.N_COL / 2 - 0.5
print(" ".join(f"{toysim.COL_WIDTH * (-half + 2 * half * k / 14):.6f}" for k in range(15)))
')
read -r -a qpts <<< "$qpt_list"
writes=()
layers=$(python3 -c 'import sys; sys.path.insert(0, "model"); import mtf_formats as fmt; print(fmt.N_LAYER)')
for ((layer = 0; layer < layers; layer++)); do
  writes+=(--write "$((0x104 + 32 * layer)):$window")
done

# Each event is a run of its own, its slot moved to its place.
rm -f "$dir/stim.hex"
for slot in "${!qpts[@]}"; do
  python3 model/toysim.py --events 1 --seed $((60 + slot)) --muons 1 --qpt "${qpts[slot]}" \
    "${writes[@]}" --out "$dir/slot.hex"
  if [ "$slot" -eq 0 ]; then cat "$dir/slot.hex" > "$dir/stim.hex"; continue; fi
  awk -v slot="$slot" '
    $1 == "C" { next }
    $1 == "E" || $1 == "T" || $1 == "U" { $2 += slot }
    { print }' "$dir/slot.hex" >> "$dir/stim.hex"
done
rm -f "$dir/slot.hex"
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
