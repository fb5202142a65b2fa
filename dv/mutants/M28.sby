# The proof runs at full size. In the small configuration a fit has two
# layers, fewer than the four shared stubs of a duplicate, so no count is
# ever compared there.
[tasks]
equal
cover
offset

[options]
equal: mode prove
equal: depth 1
cover: mode cover
cover: depth 5
offset: mode cover
offset: depth 4

[engines]
smtbmc bitwuzla

[script]
# The offset task plants a first layer sum of 2 in its own copy of the mutant, which wraps
# the count of six layers to 0, so the outputs must differ. The grep stops the task if the
# line was not found.
offset: !sed "s/layer_sum\[0\] = {NL_W{1'b1}};/layer_sum[0] = {{(NL_W - 2) {1'b0}}, 2'd2};/" mtf_track_sel_cmp_gate.v > mtf_track_sel_cmp_offset.v
offset: !grep -q "layer_sum\[0\] = {{(NL_W - 2) {1'b0}}, 2'd2};" mtf_track_sel_cmp_offset.v
~offset: read_slang --no-implicit-memories --top mutant_m28_miter mtf_track_sel_cmp.v mtf_track_sel_cmp_gate.v mutant_m28_miter.sv
offset: read_slang -DM28_OFFSET=2 --no-implicit-memories --top mutant_m28_miter mtf_track_sel_cmp.v mtf_track_sel_cmp_offset.v mutant_m28_miter.sv
prep
flatten
opt -full
setundef -undriven -anyseq
setundef -anyseq
opt_clean
stat

[files]
rtl/mtf_defs.vh
rtl/mtf_track_sel_cmp.v
build/mutants/eqy/M28/gate/mtf_track_sel_cmp_gate.v
dv/mutants/mutant_m28_miter.sv
