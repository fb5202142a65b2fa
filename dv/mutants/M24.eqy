# The submodule is the same in both designs and stays a black box.
[gold]
read_slang -Irtl rtl/mtf_stub_collect.v rtl/mtf_stub_collect_cand.v --top mtf_stub_collect --blackboxed-module mtf_stub_collect_cand
hierarchy -top mtf_stub_collect
proc
opt_clean -purge

[gate]
read_slang -Ibuild/mutants/M24/rtl build/mutants/M24/rtl/mtf_stub_collect.v build/mutants/M24/rtl/mtf_stub_collect_cand.v --top mtf_stub_collect --blackboxed-module mtf_stub_collect_cand
hierarchy -top mtf_stub_collect
proc
opt_clean -purge

[strategy sat]
use sat
depth 5
