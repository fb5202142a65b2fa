-f rtl/mtf_kf.f
dv/checkers/mtf_kf_chk.sv
dv/checkers/mtf_kf_cov_chk.sv
dv/checkers/mtf_kf_clamp_chk.sv
dv/checkers/mtf_ram_1r1w_chk.sv
dv/unit/kf/tb_kf.sv
