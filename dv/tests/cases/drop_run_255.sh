#!/usr/bin/env bash
# The stimulus of drop_run_256, under a stall that drops exactly 255 events in
# a row.
set -euo pipefail
bash dv/tests/cases/drop_run_256.sh "$1"
