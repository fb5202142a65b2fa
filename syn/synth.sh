#!/usr/bin/env bash
set -u -o pipefail

top=${1:-mtf_top}
list=${2:-rtl/mtf_top.f}
root=$(pwd)
shells=${SYNTH_SHELLS:-}
keep=${SYNTH_SHELL_KEEP:-}
# A run with shells gives no netlist of the top, so it builds apart.
work=${SYNTH_BUILD:-build/synth}/$top${shells:+.shells}
reports=$work/reports/ihp-sg13g2/$top/base

fail() {
  echo "FAIL synth $top ($1)"
  shift
  printf '  %s\n' "$@"
  exit 1
}

parts=${SYNTH_PARTS:-}
join=${SYNTH_JOIN:-netlists}
glue=$work/glue
netlist=$work/results/ihp-sg13g2/$top/base/1_2_yosys.v
flow_work=$work

# The flow's rules are not safe to run in parallel (one rule ran two Yosys
# copies into one folder), so its make takes one job and the tools take
# NUM_CORES threads.
orfs() {
  make -j1 -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top" \
    MTF_FILE_LIST="$root/$list" MTF_SIZE="${SYNTH_SIZE:-full}" WORK_HOME="$root/$flow_work" \
    NUM_CORES="${NUM_CORES:-3}" "$@"
}

[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not hold the flow"
[ -d "${PDK_ROOT:-}/ihp-sg13g2" ] || fail "PDK_ROOT does not hold ihp-sg13g2"
[ -f "$list" ] || fail "$list missing"
missing=$(sed -n 's|^\(rtl/[A-Za-z0-9_]*\.v\)$|\1|p' "$list" | while read -r file; do
  [ -f "$file" ] || echo "$file"
done)
[ -z "$missing" ] || fail "files of $list missing" $missing

# SYNTHESIS
# The first log of a run begins with the defines that syn/config.mk took
# from the file list.
mkdir -p "$work"
rm -f "$work"/model_*.lib
[ -n "$parts" ] && [ "$join" = models ] || rm -f "$work/netlist.v"
orfs clean_synth > /dev/null 2>&1
if [ -z "$parts" ]; then
  if ! { orfs print-VERILOG_DEFINES && orfs synth; } > "$work/synth.log" 2>&1; then
    fail "synthesis, see $work/synth.log" "$(grep -m 5 -E 'ERROR|Error|error:' "$work/synth.log")"
  fi
else
  # Glue logic with the parts as black boxes, then either the part netlists
  # joined to it and linked as one design, or (SYNTH_JOIN=models) the glue
  # alone timed with each part as its timing model.
  flow_work=$glue
  mkdir -p "$glue"
  orfs clean_synth > /dev/null 2>&1
  if ! { orfs print-VERILOG_DEFINES &&
    orfs "$root/$glue/results/ihp-sg13g2/$top/base/1_2_yosys.v" SYNTH_BLACKBOXES="$parts"; } \
    > "$work/glue.log" 2>&1; then
    fail "glue synthesis, see $work/glue.log" "$(grep -m 5 -E 'ERROR|Error|error:' "$work/glue.log")"
  fi
  # The black-box instances carry the parts' parameters, which the part
  # netlists no longer have, so they are dropped before the link.
  perl -0pe 's/^(  mtf_\w+) #\(\n.*?^  \) /$1 /gms' \
    "$glue/results/ihp-sg13g2/$top/base/1_2_yosys.v" > "$work/glue.v"
  flow_work=$work
fi

if [ -n "$parts" ] && [ "$join" = models ]; then
  for part in $parts; do
    for scene in slow fast; do
      [ -f "${SYNTH_BUILD:-build/synth}/$part/model_$scene.lib" ] || fail "no $scene model of $part"
    done
  done
  if ! orfs run RUN_SCRIPT="$root/syn/join.tcl" \
    RUN_LOG_NAME_STEM=join MTF_GLUE="$root/$work/glue.v" MTF_PARTS="$parts" \
    MTF_PART_DIR="$root/${SYNTH_BUILD:-build/synth}" > "$work/timing.log" 2>&1; then
    fail "model join, see $work/timing.log" "$(grep -m 5 -E 'ERROR|Error' "$work/timing.log")"
  fi
elif [ -n "$parts" ]; then
  netlists=()
  for part in $parts; do
    part_netlist=${SYNTH_BUILD:-build/synth}/$part/netlist.v
    [ -f "$part_netlist" ] || fail "no netlist of $part"
    if [[ " $shells " == *" $part "* ]]; then
      # A part named in SYNTH_SHELLS is linked as its ports alone, so its
      # cells are left out and every path through it is cut. Instances named
      # in SYNTH_SHELL_KEEP keep the whole netlist under a second name.
      perl -ne '
        BEGIN { $name = shift @ARGV }
        if (/^module (\w+)\(/) { $in = $1 eq $name; $head = 1 }
        next unless $in;
        if ($head) { print; $head = 0 if /\);/; next }
        print if /^\s*(input|output|inout)\b/;
        if (/^endmodule/) { print; $in = 0 }
      ' "$part" "$part_netlist" > "$work/$part.shell.v"
      grep -q '^endmodule' "$work/$part.shell.v" || fail "no module $part in $part_netlist"
      netlists+=("$root/$work/$part.shell.v")
      if [ -n "$keep" ]; then
        sed "s/^module $part(/module ${part}_kept(/" "$part_netlist" > "$work/$part.kept.v"
        netlists+=("$root/$work/$part.kept.v")
      fi
    else
      netlists+=("$root/$part_netlist")
    fi
  done
  read -r -a keep_list <<< "$keep"
  for instance in "${keep_list[@]}"; do
    SHELL_INSTANCE=$instance perl -pi -e \
      '$found += s/^(  mtf_\w+)( \\?\Q$ENV{SHELL_INSTANCE}\E )/$1_kept$2/; END { exit !$found }' \
      "$work/glue.v" || fail "no instance $instance in the glue"
  done
  flow_work=$work
  if ! orfs synth SYNTH_NETLIST_FILES="$root/$work/glue.v ${netlists[*]}" \
    > "$work/synth.log" 2>&1; then
    fail "netlist link, see $work/synth.log" "$(grep -m 5 -E 'ERROR|Error|error:' "$work/synth.log")"
  fi
fi

# TIMING
if [ -z "$parts" ] || [ "$join" != models ]; then
  [ -n "$shells" ] || cp "$netlist" "$work/netlist.v"
  if ! orfs run RUN_SCRIPT="$root/syn/timing.tcl" RUN_LOG_NAME_STEM=timing \
    > "$work/timing.log" 2>&1; then
    fail "timing, see $work/timing.log" "$(grep -m 5 -E 'ERROR|Error' "$work/timing.log")"
  fi
fi

grep -E '^(GROUP|UNIT|JOIN) ' "$work/timing.log" | sed -E 's/^(GROUP|UNIT|JOIN) /  /' > "$work/summary.txt"
[ -s "$work/summary.txt" ] || fail "no timing summary in $work/timing.log"

if [ -z "$shells" ]; then
  for scene in slow fast; do
    cp "$(dirname "$netlist")/model_$scene.lib" "$work/model_$scene.lib" ||
      fail "no timing model at the $scene corner, see $work/timing.log"
  done
fi

verdict=$(grep -m 1 '^VERDICT ' "$work/timing.log" | cut -d' ' -f2)
case "$verdict" in
  PASS) echo "PASS synth $top" ;;
  FAIL)
    if [ -n "$parts" ] && [ "$join" = models ]; then
      echo "FAIL synth $top (negative slack between parts or a check without paths, see $reports/join.rpt)"
    else
      echo "FAIL synth $top (setup slack below zero at the slow corner, see $reports/timing.rpt)"
    fi
    ;;
  *) fail "no timing verdict in $work/timing.log" ;;
esac
cat "$work/summary.txt"
[ "$verdict" = PASS ]
