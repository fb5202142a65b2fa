[options]
mode prove
depth 36

[engines]
smtbmc yices

[script]
read_slang -DMTF_SMALL -DMTF_WIDE --no-implicit-memories --top mtf_ht mtf_ht_array.v mtf_ht_suppress.v mtf_ht_rank.v mtf_ht_window.v mtf_ht_readout.v mtf_ht.v contract_mtf_ht.sv contract_mtf_ht_inv.sv contract_bind.sv
hierarchy -top mtf_ht

# Cell masks from the array to the readout
cutpoint w:u_readout.rd_lower w:u_readout.rd_upper

prep -top mtf_ht
flatten
opt -full
peepopt
wreduce
opt -full
techmap
opt -fast
setundef -undriven -anyseq
splitnets -driver
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[file contract_bind.sv]
bind mtf_ht mtf_ht_contract #(
    .UNIT_PROOF(1)
) u_contract (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_fs_valid  (s_fs_valid),
    .s_fs_start  (s_fs_start),
    .s_fs_tag    (s_fs_tag),
    .s_good_valid(s_good_valid),
    .s_good_tag  (s_good_tag),
    .m_cand_valid(m_cand_valid),
    .m_cand_tag  (m_cand_tag),
    .m_cand_count(m_cand_count),
    .m_cand_ovf  (m_cand_ovf)
);

bind mtf_ht mtf_ht_contract_inv u_contract_inv (
    .clk        (clk),
    .rst_n      (rst_n),
    .started    (u_contract.in_started_reg),
    .since      (u_contract.in_since_reg),
    .latest_tag (u_contract.in_tag_reg),
    .start_hist (u_contract.start_hist_reg),
    .tag_hist   (u_contract.tag_hist_reg),
    .out_started(u_contract.out_started_reg),
    .out_tag    (u_contract.out_tag_reg),
    .array_start(u_array.in_start_reg),
    .array_tag  (u_array.in_tag_reg),
    .wait_active(u_readout.wait_active_reg),
    .wait_count (u_readout.wait_count_reg),
    .wait_tag   (u_readout.wait_tag_reg),
    .seq_active (u_readout.seq_active_reg),
    .seq_step   (u_readout.seq_step_reg),
    .seq_tag    (u_readout.seq_tag_reg)
);

[files]
rtl/mtf_defs.vh
rtl/mtf_ht_array.v
rtl/mtf_ht_suppress.v
rtl/mtf_ht_rank.v
rtl/mtf_ht_window.v
rtl/mtf_ht_readout.v
rtl/mtf_ht.v
formal/contract_mtf_ht.sv
formal/contract_mtf_ht_inv.sv
