#!/usr/bin/env bash
set -u -o pipefail

bench=$1
design=$2
dir=$3
shift 3
cells=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

fail() {
  echo "FAIL $1"
  exit 1
}

command -v iverilog > /dev/null || fail "iverilog missing"
[ -f "$design" ] || fail "design $design missing"

# SOURCES
# A file list (.f) runs the benches on the RTL, with the RAM wrappers on their
# flop models. A netlist is read with the cell models and timing checks left
# out (-gno-specify), so the cells are zero-delay and their flops start
# unknown. Its SRAM macros use the project's models.
mkdir -p "$dir"
start=$(date +%s)
if [[ $design == *.f ]]; then
  sources=(-f "$design")
else
  [ -f "$cells/sg13g2_stdcell.v" ] || fail "PDK_ROOT does not hold the SG13G2 cell models"

  # BUFFER REMOVAL
  # Yosys maps every buffer and delay cell to a plain connection and merges
  # the nets it joined, so the netlist keeps its function by construction.
  # With the buffers in, or as assignments, Icarus took the small top past
  # 7 GB. The map is used only for cells whose Liberty function is exactly A.
  lib=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
  map=dv/gate/unbuffer_map.v
  [ -f "$lib" ] || fail "PDK_ROOT does not hold the SG13G2 Liberty files"
  command -v "${YOSYS:-yosys}" > /dev/null || fail "yosys missing"
  mapped=$(sed -n 's/.*techmap_celltype = "\([^"]*\)".*/\1/p' "$map")
  [ -n "$mapped" ] || fail "no cell list in $map"
  for cell in $mapped; do
    pins=$(awk -v cell="$cell" '
      /^  cell \(/ { inside = $0 ~ "\\(" cell "\\)" }
      inside && /pin \(|direction|function|three_state/ { gsub(/[ ;{]/, ""); print }' "$lib" |
      sort | tr '\n' ' ')
    [ "$pins" = 'direction:"input" direction:"output" function:"A" pin(A) pin(X) ' ] ||
      fail "$cell is not a plain buffer from A to X in $lib (${pins:-not found})"
  done
  "${YOSYS:-yosys}" -q -l "$dir/unbuffer.log" -p "
    read_liberty -lib $lib
    read_verilog -lib dv/gate/mtf_sram_1p.v dv/gate/mtf_sram_2p.v
    read_verilog $design
    hierarchy -check
    techmap -map $map
    select -assert-none t:sg13g2_buf_* t:sg13g2_dlygate*
    opt_clean -purge
    write_verilog -noattr -noexpr $dir/netlist.v" > /dev/null 2>&1 ||
    fail "buffer removal from $design, see $dir/unbuffer.log"
  unused=$(awk '/^Removed [0-9]+ unused cells/ { sum += $2 } END { print sum + 0 }' "$dir/unbuffer.log")
  echo "netlist $design: $(grep -c -E '^ +sg13g2_' "$design") cells written," \
    "$(grep -c -E '^ +sg13g2_' "$dir/netlist.v") after buffer removal," \
    "$unused unused cells removed"
  sources=("$dir/netlist.v" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v"
    dv/gate/mtf_sram_model.v dv/gate/mtf_sram_1p.v dv/gate/mtf_sram_2p.v)
fi

# BUILD
iverilog -g2012 -gno-specify -DMTF_SMALL -Irtl -s "$bench" -o "$dir/$bench.vvp" \
  "dv/gate/$bench.v" "${sources[@]}" > "$dir/$bench.build.log" 2>&1 ||
  fail "build of $bench, see $dir/$bench.build.log"
echo "build time $(( $(date +%s) - start )) s"

# RUN
start=$(date +%s)
vvp -n "$dir/$bench.vvp" "$@"
status=$?
echo "run time $(( $(date +%s) - start )) s"
exit $status
