[tasks]
step
cover

[options]
step: mode prove
step: depth 14
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories --blackboxed-module mtf_kf_recip --top mtf_kf_update mtf_kf_recip.v mtf_kf_view_product.v mtf_kf_view_numerator.v mtf_kf_view_residual.v mtf_kf_view_gain.v mtf_kf_view_state.v mtf_kf_view.v mtf_kf_update.v mutant_m11_step_prop.sv
hierarchy -top mtf_kf_update
cutpoint -blackbox
prep -top mtf_kf_update
flatten
opt -full
setundef -undriven -anyseq
setundef -anyseq
select -set coi t:$check %ci*
delete @coi %n
opt_clean
stat

[files]
rtl/mtf_defs.vh
rtl/mtf_kf_recip_table.vh
rtl/mtf_kf_update_func.vh
rtl/mtf_kf_recip.v
rtl/mtf_kf_view_product.v
rtl/mtf_kf_view_numerator.v
rtl/mtf_kf_view_residual.v
rtl/mtf_kf_view_gain.v
rtl/mtf_kf_view_state.v
rtl/mtf_kf_view.v
rtl/mtf_kf_update.v
dv/mutants/mutant_m11_step_prop.sv
