#!/usr/bin/env bash
# The stimulus of reset_dp_dropped, cut one edge earlier.
set -euo pipefail
bash dv/tests/cases/reset_dp_dropped.sh "$1"
