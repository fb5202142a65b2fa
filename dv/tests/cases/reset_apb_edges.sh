#!/usr/bin/env bash
# As reset_apb, with a register read under way when presetn falls and a lane
# header in the first cycle after it.
set -euo pipefail
dir=$1
bash dv/tests/reset_stim.sh "$dir" 34 35
