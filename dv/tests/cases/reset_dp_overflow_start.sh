#!/usr/bin/env bash
# The stimulus of reset_dp_overflow, cut at the slot start of event 12.
set -euo pipefail
bash dv/tests/cases/reset_dp_overflow.sh "$1"
