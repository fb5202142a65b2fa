#!/usr/bin/env bash
# The stimulus of reset_dp_track_ovf, cut one edge earlier.
set -euo pipefail
bash dv/tests/cases/reset_dp_track_ovf.sh "$1"
