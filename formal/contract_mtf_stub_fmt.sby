[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_ram_1p --top mtf_stub_fmt mtf_ram_1p.v mtf_stub_fmt.v contract_mtf_stub_fmt.sv contract_bind.sv
hierarchy -top mtf_stub_fmt

# Geometry lookup and stub words
cutpoint -blackbox
cutpoint w:fs_stub_reg w:geo_rdata_reg

prep -top mtf_stub_fmt
flatten
opt -full
setundef -undriven -anyseq
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[file contract_bind.sv]
bind mtf_stub_fmt mtf_stub_fmt_contract #(
    .UNIT_PROOF(1)
) u_contract (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_raw_valid(s_raw_valid),
    .s_raw_start(s_raw_start),
    .s_raw_tag  (s_raw_tag),
    .m_fs_valid (m_fs_valid),
    .m_fs_start (m_fs_start),
    .m_fs_tag   (m_fs_tag)
);

[files]
rtl/mtf_defs.vh
rtl/mtf_ram_1p.v
rtl/mtf_stub_fmt.v
formal/contract_mtf_stub_fmt.sv
