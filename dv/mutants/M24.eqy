# The proof runs in the small configuration (MTF_SMALL). At full size the
# stream_reg partition holds 34,176 bits of state, and its run with the sat
# strategy did not fit in 5 GB. The candidates are the same in both designs
# and stay black boxes.
[gold]
read_slang -Irtl -DMTF_SMALL rtl/mtf_stub_collect.v rtl/mtf_stub_collect_cand.v --top mtf_stub_collect --blackboxed-module mtf_stub_collect_cand
hierarchy -top mtf_stub_collect
proc
opt_clean -purge

[gate]
read_slang -Ibuild/mutants/eqy/M24/rtl -DMTF_SMALL build/mutants/eqy/M24/rtl/mtf_stub_collect.v build/mutants/eqy/M24/rtl/mtf_stub_collect_cand.v --top mtf_stub_collect --blackboxed-module mtf_stub_collect_cand
hierarchy -top mtf_stub_collect
proc
opt_clean -purge

[strategy sby]
use sby
depth 5
engine smtbmc yices
