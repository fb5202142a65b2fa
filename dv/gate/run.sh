#!/usr/bin/env bash
set -u -o pipefail

bench=$1
netlist=$2
dir=$3
shift 3
cells=${PDK_ROOT:-}/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog

fail() {
  echo "FAIL $1"
  exit 1
}

command -v iverilog > /dev/null || fail "iverilog missing"
[ -f "$cells/sg13g2_stdcell.v" ] || fail "PDK_ROOT does not hold the SG13G2 cell models"
[ -f "$netlist" ] || fail "netlist $netlist missing"

# BUILD
# Timing checks are left out (-gno-specify), so the cells are zero-delay
# and their flops start unknown. The SRAM macros use the project's models.
mkdir -p "$dir"
iverilog -g2012 -gno-specify -DMTF_SMALL -Irtl -s "$bench" -o "$dir/$bench.vvp" \
  "dv/gate/$bench.v" "$netlist" "$cells/sg13g2_stdcell.v" "$cells/sg13g2_udp.v" \
  dv/gate/mtf_sram_model.v dv/gate/mtf_sram_1p.v dv/gate/mtf_sram_2p.v \
  > "$dir/$bench.build.log" 2>&1 || fail "build of $bench, see $dir/$bench.build.log"

# RUN
vvp -n "$dir/$bench.vvp" "$@"
