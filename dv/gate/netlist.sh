#!/usr/bin/env bash
set -u -o pipefail

top=$1
list=$2
build=$3
shift 3
parts=("$@")
root=$(pwd)
work=$build/$top
netlist=$work/netlist.v

fail() {
  echo "FAIL gate netlist $top ($1)"
  shift
  printf '  %s\n' "$@"
  exit 1
}

# Synthesis of one design at the small size in its own flow directory.
orfs() {
  local flow_work=$1
  shift
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" DESIGN_NAME="$top" \
    MTF_FILE_LIST="$root/$list" MTF_SIZE=small WORK_HOME="$root/$flow_work" \
    NUM_CORES="${NUM_CORES:-2}" "$@"
}

flow_netlist() {
  echo "$1/results/ihp-sg13g2/$top/base/1_2_yosys.v"
}

# Cells of the design with every part instance counted.
flat_cells() {
  awk -v top="$top" '
    /^module / { name = $2; sub(/\(.*/, "", name) }
    /^  sg13g2_/ { cells[name]++ }
    /^  mtf_[A-Za-z0-9_]+ / {
      if (!((name, $1) in uses)) list[name] = list[name] " " $1
      uses[name, $1]++
    }
    function total(module, parts, n, i, count) {
      count = cells[module]
      n = split(list[module], parts, " ")
      for (i = 1; i <= n; i++) count += uses[module, parts[i]] * total(parts[i])
      return count
    }
    END { print total(top) }' "$1"
}

[ -f "${FLOW_HOME:-}/Makefile" ] || fail "FLOW_HOME does not hold the flow"
[ -d "${PDK_ROOT:-}/ihp-sg13g2" ] || fail "PDK_ROOT does not hold ihp-sg13g2"
[ -f "$list" ] || fail "$list missing"

mkdir -p "$work"
rm -f "$netlist"
start=$(date +%s)

# LEAF UNIT
if [ ${#parts[@]} -eq 0 ]; then
  orfs "$work" clean_synth > /dev/null 2>&1
  orfs "$work" "$root/$(flow_netlist "$work")" > "$work/synth.log" 2>&1 ||
    fail "synthesis, see $work/synth.log" "$(grep -m 5 -E 'ERROR|Error|error:' "$work/synth.log")"
  cp "$(flow_netlist "$work")" "$netlist"
  echo "  $top: $(flat_cells "$netlist") cells, $(( $(date +%s) - start )) s"
  exit 0
fi

# GLUE AND PARTS
# The glue is synthesized with the parts as black boxes, and the part netlists
# are appended, as the flow's own netlist link does. Parameters of a black-box
# instance are dropped because the flattened part has none.
for part in "${parts[@]}"; do
  part_netlist=$build/$part/netlist.v
  [ -f "$part_netlist" ] || fail "no netlist of $part"
  grep -q -E "^module $part *\(" "$part_netlist" || fail "$part_netlist does not define $part"
done
glue=$work/glue
mkdir -p "$glue"
orfs "$glue" clean_synth > /dev/null 2>&1
orfs "$glue" "$root/$(flow_netlist "$glue")" SYNTH_BLACKBOXES="${parts[*]}" > "$work/glue.log" 2>&1 ||
  fail "glue synthesis, see $work/glue.log" "$(grep -m 5 -E 'ERROR|Error|error:' "$work/glue.log")"
perl -0pe 's/^(  mtf_\w+) #\(\n.*?^  \) /$1 /gms' "$(flow_netlist "$glue")" > "$work/glue.v"

for part in "${parts[@]}"; do
  grep -q -E "^ +$part " "$work/glue.v" || fail "glue has no instance of $part"
done
cat "$work/glue.v" > "$netlist.tmp"
for part in "${parts[@]}"; do
  cat "$build/$part/netlist.v" >> "$netlist.tmp"
done

# Every module must be defined once, or the simulator would take either copy.
duplicates=$(sed -n 's/^module \([A-Za-z0-9_$\\]*\).*/\1/p' "$netlist.tmp" | sort | uniq -d)
[ -z "$duplicates" ] || fail "modules defined twice" $duplicates
mv "$netlist.tmp" "$netlist"
echo "  $top: $(flat_cells "$netlist") cells with its parts," \
  "$(flat_cells "$work/glue.v") in its glue, $(( $(date +%s) - start )) s"
