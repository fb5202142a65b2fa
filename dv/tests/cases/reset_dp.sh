#!/usr/bin/env bash
# Events before the reset, and events after it that the model runs on their
# own with the same configuration.
set -euo pipefail
dir=$1
bash dv/tests/reset_stim.sh "$dir" 24 25
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
python3 dv/tests/event_counts.py "$dir/stim.hex" > "$dir/stim_events.cnt"
