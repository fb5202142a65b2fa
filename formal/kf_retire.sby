[tasks]
schedule
starts
retire

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
schedule: read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_kf_update -G START_CHECKS=0 -G RETIRE_CHECKS=0 --top kf_retire_prop mtf_ram_1r1w.v mtf_kf_recip.v mtf_kf_view_product.v mtf_kf_view_numerator.v mtf_kf_view_residual.v mtf_kf_view_gain.v mtf_kf_view_state.v mtf_kf_view.v mtf_kf_update.v mtf_kf_prep.v mtf_kf_engine.v mtf_kf.v kf_retire_prop.sv
starts: read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_kf_update -G SCHEDULE_CHECKS=0 -G RETIRE_CHECKS=0 --top kf_retire_prop mtf_ram_1r1w.v mtf_kf_recip.v mtf_kf_view_product.v mtf_kf_view_numerator.v mtf_kf_view_residual.v mtf_kf_view_gain.v mtf_kf_view_state.v mtf_kf_view.v mtf_kf_update.v mtf_kf_prep.v mtf_kf_engine.v mtf_kf.v kf_retire_prop.sv
retire: read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_kf_update -G SCHEDULE_CHECKS=0 -G START_CHECKS=0 --top kf_retire_prop mtf_ram_1r1w.v mtf_kf_recip.v mtf_kf_view_product.v mtf_kf_view_numerator.v mtf_kf_view_residual.v mtf_kf_view_gain.v mtf_kf_view_state.v mtf_kf_view.v mtf_kf_update.v mtf_kf_prep.v mtf_kf_engine.v mtf_kf.v kf_retire_prop.sv
hierarchy -top kf_retire_prop
cutpoint -blackbox
prep -top kf_retire_prop
flatten
opt -full
peepopt
wreduce
opt -full
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
splitnets -driver
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_kf_recip_table.vh
rtl/mtf_kf_update_func.vh
rtl/mtf_ram_1r1w.v
rtl/mtf_kf_recip.v
rtl/mtf_kf_view_product.v
rtl/mtf_kf_view_numerator.v
rtl/mtf_kf_view_residual.v
rtl/mtf_kf_view_gain.v
rtl/mtf_kf_view_state.v
rtl/mtf_kf_view.v
rtl/mtf_kf_update.v
rtl/mtf_kf_prep.v
rtl/mtf_kf_engine.v
rtl/mtf_kf.v
formal/kf_retire_prop.sv
