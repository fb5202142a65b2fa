+incdir+rtl
-f rtl/mtf_ht.f
dv/checkers/mtf_ht_chk.sv
dv/unit/ht/tb_ht.sv
