#!/usr/bin/env bash
# The stimulus of vtx_reset_fill, cut at another edge.
set -euo pipefail
bash dv/tests/cases/vtx_reset_fill.sh "$1"
