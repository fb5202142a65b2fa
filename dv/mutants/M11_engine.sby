[tasks]
range
cover

[options]
range: mode prove
range: depth 18
cover: mode cover
cover: depth 36
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories --blackboxed-module mtf_kf_update --top mtf_kf_engine mtf_ram_1r1w.v mtf_kf_recip.v mtf_kf_view_product.v mtf_kf_view_numerator.v mtf_kf_view_residual.v mtf_kf_view_gain.v mtf_kf_view_state.v mtf_kf_view.v mtf_kf_update.v mtf_kf_engine.v mutant_m11_engine_prop.sv
hierarchy -top mtf_kf_engine
cutpoint -blackbox
prep -top mtf_kf_engine
flatten
opt -full
techmap
opt -fast
splitnets -driver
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
rtl/mtf_ram_1r1w.v
rtl/mtf_kf_recip.v
rtl/mtf_kf_view_product.v
rtl/mtf_kf_view_numerator.v
rtl/mtf_kf_view_residual.v
rtl/mtf_kf_view_gain.v
rtl/mtf_kf_view_state.v
rtl/mtf_kf_view.v
rtl/mtf_kf_update.v
rtl/mtf_kf_engine.v
dv/mutants/mutant_m11_engine_prop.sv
