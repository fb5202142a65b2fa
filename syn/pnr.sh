#!/usr/bin/env bash
set -u -o pipefail

top=${1:-mtf_top}
list=${2:-rtl/mtf_top.f}
size=${3:-small}
root=$(pwd)
work=${PNR_BUILD:-build/pnr}/$top
logs=$work/logs/ihp-sg13g2/$top/base

fail() {
  echo "FAIL pnr $top ($1)"
  shift
  printf '  %s\n' "$@"
  exit 1
}

orfs() {
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top" \
    MTF_FILE_LIST="$root/$list" MTF_SIZE="$size" WORK_HOME="$root/$work" \
    NUM_CORES="${NUM_CORES:-4}" "$@"
}

[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not hold the flow"
[ -d "${PDK_ROOT:-}/ihp-sg13g2" ] || fail "PDK_ROOT does not hold ihp-sg13g2"
[ -f "$list" ] || fail "$list missing"
command -v python3 > /dev/null || fail "python3 missing"

# FLOW
# PNR_STAGE=synth stops after synthesis, for the gate-level test.
# PNR_MEMORY_KB caps the virtual memory of every tool in the run, so that a
# unit too large for the machine stops with an error instead of swapping.
if [ -n "${PNR_MEMORY_KB:-}" ]; then
  ulimit -v "$PNR_MEMORY_KB" || fail "cannot cap memory at $PNR_MEMORY_KB kB"
fi
mkdir -p "$work"
start=$(date +%s)
orfs clean_all > /dev/null 2>&1
if [ "${PNR_STAGE:-}" = synth ]; then
  orfs synth > "$work/flow.log" 2>&1 || fail "synthesis, see $work/flow.log" \
    "$(grep -m 5 -E 'ERROR|Error|error:' "$work/flow.log")"
  echo "  synthesis time $(( ($(date +%s) - start) / 60 )) min"
  exit 0
fi
if ! orfs finish > "$work/flow.log" 2>&1; then
  stage=$(ls -t "$logs" 2> /dev/null | head -n 1)
  fail "flow stopped in ${stage:-no stage}, see $work/flow.log" \
    "$(grep -m 5 -E '\[ERROR|^Error|error:' "$work/flow.log")"
fi

# REPORT
if ! orfs run RUN_SCRIPT="$root/syn/layout.tcl" RUN_LOG_NAME_STEM=layout \
  > "$work/layout.log" 2>&1; then
  fail "layout report, see $work/layout.log" "$(grep -m 5 -E 'ERROR|Error' "$work/layout.log")"
fi
echo "  flow time $(( ($(date +%s) - start) / 60 )) min, logs in $logs"
python3 syn/check_layout.py "$work" "$top"
