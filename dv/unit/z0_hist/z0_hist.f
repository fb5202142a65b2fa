+incdir+rtl
-f rtl/mtf_z0_hist.f
formal/contract_mtf_z0_hist.sv
dv/checkers/mtf_z0_hist_chk.sv
dv/unit/z0_hist/tb_z0_hist.sv
