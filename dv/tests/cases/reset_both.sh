#!/usr/bin/env bash
# Events before the reset, and events after it that the model runs on their
# own with the same configuration.
set -euo pipefail
dir=$1
bash dv/tests/reset_stim.sh "$dir" 43 44
