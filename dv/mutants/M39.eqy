# The proof runs in the wide build, the only one that elaborates the mutated
# branch of the K clamp. The reciprocal, the preparation and the engine are the
# same in both designs and stay black boxes, and the files below them are read
# only because slang elaborates every module that a black box instantiates.
# The memories are mapped to registers, because the partition step crashed on
# the unmapped memory cells.
[gold]
read_slang -Irtl -DMTF_WIDE rtl/mtf_ram_1r1w.v rtl/mtf_kf_recip.v rtl/mtf_kf_view_product.v rtl/mtf_kf_view_numerator.v rtl/mtf_kf_view_residual.v rtl/mtf_kf_view_gain.v rtl/mtf_kf_view_state.v rtl/mtf_kf_view.v rtl/mtf_kf_update.v rtl/mtf_kf_prep.v rtl/mtf_kf_engine.v rtl/mtf_kf.v --top mtf_kf --blackboxed-module mtf_kf_recip --blackboxed-module mtf_kf_prep --blackboxed-module mtf_kf_engine
hierarchy -top mtf_kf
proc
memory
opt_clean -purge

[gate]
read_slang -Ibuild/mutants/eqy/M39/rtl -DMTF_WIDE build/mutants/eqy/M39/rtl/mtf_ram_1r1w.v build/mutants/eqy/M39/rtl/mtf_kf_recip.v build/mutants/eqy/M39/rtl/mtf_kf_view_product.v build/mutants/eqy/M39/rtl/mtf_kf_view_numerator.v build/mutants/eqy/M39/rtl/mtf_kf_view_residual.v build/mutants/eqy/M39/rtl/mtf_kf_view_gain.v build/mutants/eqy/M39/rtl/mtf_kf_view_state.v build/mutants/eqy/M39/rtl/mtf_kf_view.v build/mutants/eqy/M39/rtl/mtf_kf_update.v build/mutants/eqy/M39/rtl/mtf_kf_prep.v build/mutants/eqy/M39/rtl/mtf_kf_engine.v build/mutants/eqy/M39/rtl/mtf_kf.v --top mtf_kf --blackboxed-module mtf_kf_recip --blackboxed-module mtf_kf_prep --blackboxed-module mtf_kf_engine
hierarchy -top mtf_kf
proc
memory
opt_clean -purge

[strategy sby]
use sby
depth 5
engine smtbmc yices
noapply mtf_kf.pend_job_reg

# The pending job register is written by a computed part select. Yices at
# depth 5 had not finished its partition after 15 minutes, so it is proven
# with bitwuzla at depth 2.
[strategy words]
use sby
depth 2
engine smtbmc bitwuzla
apply mtf_kf.pend_job_reg
