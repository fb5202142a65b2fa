# Run from build/formal_once/<run>/, with the old file in gold/ and the file
# under test in gate/. The other files of the unit are the same on both sides
# and stay black boxes.
[gold]
read_slang -I../../../rtl -DMTF_SMALL --no-implicit-memories gold/mtf_track_sel.v ../../../rtl/mtf_ram_1r1w.v ../../../rtl/mtf_track_sel_popcount.v ../../../rtl/mtf_track_sel_cmp.v ../../../rtl/mtf_track_sel_rank.v --top mtf_track_sel --blackboxed-module mtf_ram_1r1w --blackboxed-module mtf_track_sel_popcount --blackboxed-module mtf_track_sel_cmp --blackboxed-module mtf_track_sel_rank
hierarchy -top mtf_track_sel
proc

# Field array in the order of the flat vector
# The array is flattened with element [0][0] at the top, so its 24 entries
# of 38 bits (small size) are taken in reverse to line up with vtx_field.
add -wire vtx_field 912
connect -set vtx_field[37:0] vtx_field_reg[911:874]
connect -set vtx_field[75:38] vtx_field_reg[873:836]
connect -set vtx_field[113:76] vtx_field_reg[835:798]
connect -set vtx_field[151:114] vtx_field_reg[797:760]
connect -set vtx_field[189:152] vtx_field_reg[759:722]
connect -set vtx_field[227:190] vtx_field_reg[721:684]
connect -set vtx_field[265:228] vtx_field_reg[683:646]
connect -set vtx_field[303:266] vtx_field_reg[645:608]
connect -set vtx_field[341:304] vtx_field_reg[607:570]
connect -set vtx_field[379:342] vtx_field_reg[569:532]
connect -set vtx_field[417:380] vtx_field_reg[531:494]
connect -set vtx_field[455:418] vtx_field_reg[493:456]
connect -set vtx_field[493:456] vtx_field_reg[455:418]
connect -set vtx_field[531:494] vtx_field_reg[417:380]
connect -set vtx_field[569:532] vtx_field_reg[379:342]
connect -set vtx_field[607:570] vtx_field_reg[341:304]
connect -set vtx_field[645:608] vtx_field_reg[303:266]
connect -set vtx_field[683:646] vtx_field_reg[265:228]
connect -set vtx_field[721:684] vtx_field_reg[227:190]
connect -set vtx_field[759:722] vtx_field_reg[189:152]
connect -set vtx_field[797:760] vtx_field_reg[151:114]
connect -set vtx_field[835:798] vtx_field_reg[113:76]
connect -set vtx_field[873:836] vtx_field_reg[75:38]
connect -set vtx_field[911:874] vtx_field_reg[37:0]
setattr -set keep 1 w:vtx_field
opt_clean -purge

[gate]
read_slang -I../../../rtl -DMTF_SMALL --no-implicit-memories gate/mtf_track_sel.v ../../../rtl/mtf_ram_1r1w.v ../../../rtl/mtf_track_sel_popcount.v ../../../rtl/mtf_track_sel_cmp.v ../../../rtl/mtf_track_sel_rank.v --top mtf_track_sel --blackboxed-module mtf_ram_1r1w --blackboxed-module mtf_track_sel_popcount --blackboxed-module mtf_track_sel_cmp --blackboxed-module mtf_track_sel_rank
hierarchy -top mtf_track_sel
proc
setattr -set keep 1 w:vtx_field
opt_clean -purge

# The sat strategy is not used because it proved a register against its
# inverse with the installed eqy. Its base case is empty when a gate
# partition holds a flop.
[strategy sby]
use sby
engine smtbmc yices
depth 5
