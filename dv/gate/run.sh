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

  # The buffers of synthesis are removed and their output nets read from
  # their inputs, or assigned where they drive a port. They pass their input
  # unchanged, and even as assignments they took the compile of the small top
  # past 7 GB.
  command -v python3 > /dev/null || fail "python3 missing"
  python3 dv/gate/unbuffer.py "$design" --out "$dir/netlist.v" || fail "buffer removal from $design"
  echo "netlist $design: $(grep -c -E '^ +sg13g2_' "$design") cells written," \
    "$(grep -c -E '^ +sg13g2_' "$dir/netlist.v") after buffer removal"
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
