+incdir+rtl
rtl/mtf_track_sel_popcount.v
rtl/mtf_regs_stat.v
rtl/mtf_regs.v
dv/checkers/mtf_regs_chk.sv
dv/checkers/mtf_regs_stat_chk.sv
dv/tb/tb_top.vlt
dv/tb/tb_pkg.sv
dv/tb/mtf_apb_bfm.sv
dv/unit/regs/tb_regs.sv
