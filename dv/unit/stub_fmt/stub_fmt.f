+incdir+rtl
rtl/mtf_ram_1p.v
rtl/mtf_stub_fmt.v
dv/checkers/mtf_stub_fmt_chk.sv
dv/unit/stub_fmt/tb_stub_fmt.sv
