#!/usr/bin/env bash
# The stimulus of reset_dp_late_drop, cut one edge earlier.
set -euo pipefail
bash dv/tests/cases/reset_dp_late_drop.sh "$1"
