#!/usr/bin/env bash
# The stimulus of reset_dp_dropped, with presetn alone in place of rst_n.
set -euo pipefail
bash dv/tests/cases/reset_dp_dropped.sh "$1"
