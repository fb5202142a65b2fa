#!/usr/bin/env bash
set -u -o pipefail

top=${1:-mtf_stub_fmt}
list=${2:-rtl/mtf_top.f}
size=${3:-small}
root=$(pwd)
work=${PNR_BUILD:-build/pnr}/$top
case $work in
  /*) ;;
  *) work=$root/$work ;;
esac
results=$work/results/ihp-sg13g2/$top/base
logs=$work/logs/ihp-sg13g2/$top/base
reports=$work/reports/ihp-sg13g2/$top/base

fail() {
  echo "FAIL eco $top ($1)"
  shift
  printf '  %s\n' "$@"
  exit 1
}

orfs() {
  make -j1 -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
    DESIGN_NAME="${PNR_DESIGN:-$top}" DESIGN_NICKNAME="$top" \
    MTF_FILE_LIST="$root/$list" MTF_SIZE="$size" MTF_LAYOUT=1 WORK_HOME="$work" \
    NUM_CORES="${NUM_CORES:-3}" "$@"
}

[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not hold the flow"
[ -f "$results/5_2_route.odb" ] || [ -f "$results/5_2_route_flow.odb" ] ||
  fail "no routed database in $results"

# FLOW ROUTE
# The first run keeps the flow's own route under *_flow names, and every run
# starts from those, so a second run with another margin is not stacked on
# the first.
for file in "$results/5_2_route.odb" "$logs/5_2_route.log" "$reports/5_route_drc.rpt"; do
  kept=${file%.*}_flow.${file##*.}
  [ -f "$kept" ] || cp "$file" "$kept" || fail "cannot keep $file"
done

# REROUTE
# The log takes the name of the flow's route log, which check_layout.py reads.
start=$(date +%s)
rm -f "$results/5_2_route.odb"
MTF_ECO_MARGIN="${PNR_ECO_MARGIN:-0}" orfs run RUN_SCRIPT="$root/syn/eco_reroute.tcl" \
  RUN_LOG_NAME_STEM=5_2_route > "$work/eco.log" 2>&1
[ -f "$results/5_2_route.odb" ] ||
  fail "reroute, see $logs/5_2_route.log" "$(grep -m 5 -E '\[ERROR|^Error' "$work/eco.log")"
sed -n '/^ECO rerouting/,/^[^ E]/{/^[^ E]/d;p}' "$logs/5_2_route.log"
grep 'Number of violations' "$logs/5_2_route.log" | tail -n 1

# FINISH
orfs do-5_3_fillcell do-5_route do-5_route.sdc do-finish do-gds > "$work/eco_finish.log" 2>&1 ||
  fail "finish, see $work/eco_finish.log" "$(grep -m 5 -E '\[ERROR|^Error|error:' "$work/eco_finish.log")"
if ! orfs run RUN_SCRIPT="$root/syn/layout.tcl" RUN_LOG_NAME_STEM=layout \
  > "$work/layout.log" 2>&1; then
  fail "layout report, see $work/layout.log" "$(grep -m 5 -E 'ERROR|Error' "$work/layout.log")"
fi
echo "  eco time $(( ($(date +%s) - start) / 60 )) min, logs in $logs"
python3 syn/check_layout.py "$work" "$top"
