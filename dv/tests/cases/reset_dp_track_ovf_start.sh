#!/usr/bin/env bash
# The stimulus of reset_dp_track_ovf, cut at the slot start of event 12.
set -euo pipefail
bash dv/tests/cases/reset_dp_track_ovf.sh "$1"
