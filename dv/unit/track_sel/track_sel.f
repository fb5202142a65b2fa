+incdir+rtl
rtl/mtf_ram_1r1w.v
rtl/mtf_track_sel_popcount.v
rtl/mtf_track_sel_cmp.v
rtl/mtf_track_sel_rank.v
rtl/mtf_track_sel.v
dv/checkers/mtf_track_sel_chk.sv
dv/checkers/mtf_ram_1r1w_chk.sv
dv/unit/track_sel/tb_track_sel.sv
