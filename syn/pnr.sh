#!/usr/bin/env bash
set -u -o pipefail

top=${1:-mtf_top}
list=${2:-rtl/mtf_top.f}
size=${3:-small}
root=$(pwd)
work=${PNR_BUILD:-build/pnr}/$top
logs=$work/logs/ihp-sg13g2/$top/base
reports=$work/reports/ihp-sg13g2/$top/base
design=${PNR_DESIGN:-$top}
params=${PNR_PARAMS:-}
shells=${PNR_SHELLS:-}

fail() {
  echo "FAIL pnr $top ($1)"
  shift
  printf '  %s\n' "$@"
  exit 1
}

# A piece is the module PNR_DESIGN (the piece's own name by default) with the
# top parameters PNR_PARAMS (NAME=VALUE ...), and the flow knows it by the
# piece's name, so each parameter set has its own logs and results. For a
# piece with shells, syn/shells.tcl removes their instances before synthesis,
# so that the nets on their pins become ports of the piece.
#
# The flow's rules are not safe to run in parallel (one rule ran two Yosys
# copies into one folder), so its make takes one job and the tools take
# NUM_CORES threads.
orfs() {
  MTF_SHELLS="$shells" make -j1 -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="$design" DESIGN_NICKNAME="$top" \
    MTF_FILE_LIST="$root/$list" MTF_SIZE="$size" MTF_LAYOUT=1 WORK_HOME="$root/$work" \
    NUM_CORES="${NUM_CORES:-4}" \
    ${params:+VERILOG_TOP_PARAMS="${params//=/ }"} \
    ${shells:+SYNTH_CANONICALIZE_TCL="$root/syn/shells.tcl"} "$@"
}

[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not hold the flow"
[ -d "${PDK_ROOT:-}/ihp-sg13g2" ] || fail "PDK_ROOT does not hold ihp-sg13g2"
[ -f "$list" ] || fail "$list missing"
command -v python3 > /dev/null || fail "python3 missing"

# FLOW
# PNR_STAGE=<flow target> (synth, floorplan, place, cts) stops after that step.
# PNR_MEMORY_KB caps the virtual memory of every tool in the run, so that a
# unit too large for the machine stops with an error instead of swapping.
# The log begins with the defines that syn/config.mk took from the list.
if [ -n "${PNR_MEMORY_KB:-}" ]; then
  ulimit -v "$PNR_MEMORY_KB" || fail "cannot cap memory at $PNR_MEMORY_KB kB"
fi
mkdir -p "$work"
start=$(date +%s)
orfs clean_all > /dev/null 2>&1
if [ -n "${PNR_STAGE:-}" ]; then
  { orfs print-VERILOG_DEFINES && orfs "$PNR_STAGE"; } > "$work/flow.log" 2>&1 ||
    fail "flow up to $PNR_STAGE, see $work/flow.log" \
    "$(grep -m 5 -E '\[ERROR|ERROR:|^Error|error:' "$work/flow.log")"
  cells=$(sed -n 's/^ *\([0-9][0-9]*\) *[0-9.E+-]* *cells$/\1/p' "$reports/synth_stat.txt" | tail -n 1)
  [ -n "$cells" ] || fail "no cell count in $reports/synth_stat.txt"
  echo "  $cells cells after synthesis of $design${params:+ ($params)}${shells:+ (shells: $shells)}"

  # The floorplan adds a tie cell for every flop reset pin that is tied off.
  metrics=$logs/2_1_floorplan.json
  if [ -f "$metrics" ]; then
    instances=$(python3 -c 'import json, sys
print(json.load(open(sys.argv[1]))["floorplan__design__instance__count"])' "$metrics") ||
      fail "no instance count in $metrics"
    echo "  $instances instances after the floorplan"
  fi
  echo "  stopped after $PNR_STAGE, time $(( ($(date +%s) - start) / 60 )) min, logs in $logs"
  exit 0
fi
if ! { orfs print-VERILOG_DEFINES && orfs finish; } > "$work/flow.log" 2>&1; then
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
