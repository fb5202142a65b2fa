#!/usr/bin/env bash
set -euo pipefail
MTF_SMALL=1 bash dv/tests/bend_win_stim.sh "$1" 129
