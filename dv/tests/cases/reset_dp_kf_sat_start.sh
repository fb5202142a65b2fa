#!/usr/bin/env bash
# The stimulus of reset_dp_kf_sat, cut at the slot start of event 12.
set -euo pipefail
bash dv/tests/cases/reset_dp_kf_sat.sh "$1"
