#!/usr/bin/env bash
# The stimulus of reset_dp_dropped, with rst_n and presetn falling together.
set -euo pipefail
bash dv/tests/cases/reset_dp_dropped.sh "$1"
