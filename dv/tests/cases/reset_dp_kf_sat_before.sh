#!/usr/bin/env bash
# The stimulus of reset_dp_kf_sat, cut one edge earlier.
set -euo pipefail
bash dv/tests/cases/reset_dp_kf_sat.sh "$1"
