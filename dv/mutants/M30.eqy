# The submodule is the same in both designs and stays a black box.
[gold]
read_slang -Irtl rtl/mtf_track_sel_rank.v rtl/mtf_track_sel_popcount.v --top mtf_track_sel_rank --blackboxed-module mtf_track_sel_popcount
hierarchy -top mtf_track_sel_rank
proc
opt_clean -purge

[gate]
read_slang -Ibuild/mutants/eqy/M30/rtl build/mutants/eqy/M30/rtl/mtf_track_sel_rank.v build/mutants/eqy/M30/rtl/mtf_track_sel_popcount.v --top mtf_track_sel_rank --blackboxed-module mtf_track_sel_popcount
hierarchy -top mtf_track_sel_rank
proc
opt_clean -purge

[strategy sat]
use sat
depth 5
