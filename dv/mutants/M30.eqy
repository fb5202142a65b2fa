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

# The rows of the order matrix are plain copies of tri_reg bits. Left
# unmatched, they fall into the partitions of the row selects, which cuts
# about 2,300 one-bit partitions and keeps the run inside the time limit.
[match mtf_track_sel_rank]
gold-nomatch /g_lane\[\d+\]\.step_row/

[strategy sby]
use sby
depth 5
engine smtbmc yices
