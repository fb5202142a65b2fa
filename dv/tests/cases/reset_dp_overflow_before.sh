#!/usr/bin/env bash
# The stimulus of reset_dp_overflow, cut one edge earlier.
set -euo pipefail
bash dv/tests/cases/reset_dp_overflow.sh "$1"
