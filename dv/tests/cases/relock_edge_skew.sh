#!/usr/bin/env bash
# The stimulus of relock_edge with lanes 0 to 3 two cycles ahead in slot 6.
set -euo pipefail
bash dv/tests/cases/relock_edge.sh "$1" 0 1 2 3
