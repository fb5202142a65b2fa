#!/usr/bin/env bash
# The stimulus of reset_dp_counts, cut at another edge.
set -euo pipefail
bash dv/tests/cases/reset_dp_counts.sh "$1"
