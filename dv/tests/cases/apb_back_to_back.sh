#!/usr/bin/env bash
# The stimulus of apb_regs, on which the bench runs its register transfers
# back to back.
set -euo pipefail
bash dv/tests/cases/apb_regs.sh "$1"
