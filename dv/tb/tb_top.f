-f rtl/mtf_top.f
-f dv/checkers/checkers.f
dv/tb/tb_top.vlt
dv/tb/tb_pkg.sv
dv/tb/mtf_kf_shift_mon.sv
dv/tb/mtf_scoreboard.sv
dv/tb/mtf_lane_bfm.sv
dv/tb/mtf_out_bfm.sv
dv/tb/mtf_apb_bfm.sv
dv/tb/tb_top.sv
