[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top mtf_stub_buf mtf_ram_1r1w.v mtf_stub_buf.v contract_mtf_stub_buf.sv contract_mtf_stub_buf_inv.sv contract_bind.sv
hierarchy -top mtf_stub_buf

# Stored stubs and record counts
cutpoint w:g_lane[*].u_ram.g_flops.rdata_reg
cutpoint w:rec_status_reg w:rec_n_stubs_reg w:rec_n_drop_reg w:rec_n_ovl_reg

prep -top mtf_stub_buf
flatten
opt -full
setundef -undriven -anyseq
setundef -anyseq
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[file contract_bind.sv]
bind mtf_stub_buf mtf_stub_buf_contract #(
    .UNIT_PROOF(1)
) u_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_fs_valid    (s_fs_valid),
    .s_fs_start    (s_fs_start),
    .s_fs_tag      (s_fs_tag),
    .close_valid   (close_valid),
    .close_tag     (close_tag),
    .close_event_id(close_event_id),
    .close_bunch_id(close_bunch_id),
    .m_good_valid  (m_good_valid),
    .m_good_tag    (m_good_tag),
    .m_rec_valid   (m_rec_valid),
    .m_rec_tag     (m_rec_tag),
    .m_rec_event_id(m_rec_event_id),
    .m_rec_bunch_id(m_rec_bunch_id),
    .m_rp_valid    (m_rp_valid),
    .m_rp_slot     (m_rp_slot),
    .m_rp_start    (m_rp_start),
    .m_rp_tag      (m_rp_tag)
);

bind mtf_stub_buf mtf_stub_buf_contract_inv u_contract_inv (
    .clk             (clk),
    .rst_n           (rst_n),
    .started         (u_contract.in_started_reg),
    .since           (u_contract.in_since_reg),
    .latest_tag      (u_contract.in_tag_reg),
    .start_hist      (u_contract.start_hist_reg),
    .tag_hist        (u_contract.tag_hist_reg),
    .rec_started     (u_contract.rec_started_reg),
    .rec_tag         (u_contract.rec_tag_reg),
    .rp_started      (u_contract.rp_started_reg),
    .rp_tag          (u_contract.rp_tag_reg),
    .held_event_id   (u_contract.close_event_reg),
    .held_bunch_id   (u_contract.close_bunch_reg),
    .fill_active     (fill_active_reg),
    .fill_bank       (fill_bank_reg),
    .read_active     (read_active_reg),
    .read_bank       (read_bank_reg),
    .read_slot       (read_slot_reg),
    .next_bank       (next_bank_reg),
    .bank_state0     (bank_state_reg[0]),
    .bank_state1     (bank_state_reg[1]),
    .bank_state2     (bank_state_reg[2]),
    .bank_age0       (bank_age_reg[0]),
    .bank_age1       (bank_age_reg[1]),
    .bank_age2       (bank_age_reg[2]),
    .bank_tag0       (bank_tag_reg[0]),
    .bank_tag1       (bank_tag_reg[1]),
    .bank_tag2       (bank_tag_reg[2]),
    .sum_stage       (sum_stage_reg),
    .close_tag_held  (close_tag_reg),
    .close_event_held(close_event_reg),
    .close_bunch_held(close_bunch_reg)
);

[files]
rtl/mtf_defs.vh
rtl/mtf_ram_1r1w.v
rtl/mtf_stub_buf.v
formal/contract_mtf_stub_buf.sv
formal/contract_mtf_stub_buf_inv.sv
