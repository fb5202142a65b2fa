[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top mtf_link_rx mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v link_rx_relock_prop.sv contract_mtf_link_rx.sv contract_mtf_link_rx_inv.sv contract_bind.sv
hierarchy -top mtf_link_rx

# Stub words and the parity of the deskew head
cutpoint w:g_lane[*].u_lane.fifo_head w:g_lane[*].u_lane.raw_stub_reg

prep -top mtf_link_rx
flatten
opt -full
setundef -undriven -anyseq

# The close IDs and their invariants
chformal -lower
select -set keep n:*.close_ids_lane0 n:*.inv_*
select -assert-count 1 t:$assert n:*.close_ids_lane0 %i
delete t:$assert @keep %d
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean

[file contract_bind.sv]
bind mtf_link_rx mtf_link_rx_contract #(
    .UNIT_PROOF(1)
) u_contract (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .cfg_en        (cfg_en),
    .cfg_relock    (cfg_relock),
    .m_raw_valid   (m_raw_valid),
    .m_raw_start   (m_raw_start),
    .m_raw_tag     (m_raw_tag),
    .close_valid   (close_valid),
    .close_tag     (close_tag),
    .close_event_id(close_event_id),
    .close_bunch_id(close_bunch_id)
);

bind mtf_link_rx mtf_link_rx_contract_inv u_contract_inv (
    .clk           (clk),
    .rst_n         (rst_n),
    .grid_ok       (u_contract.grid_ok_reg),
    .grid_locked   (u_contract.locked_reg),
    .grid_phase    (u_contract.phase_reg),
    .grid_slot     (u_contract.slot_reg),
    .grid_seen     (u_contract.seen_reg),
    .lane0_id_even (u_contract.lane0_id_reg[0]),
    .lane0_id_odd  (u_contract.lane0_id_reg[1]),
    .locked        (locked_reg),
    .phase         (phase_reg),
    .slot_par      (slot_par_reg),
    .miss          (miss_reg),
    .win_hit       (win_hit_reg),
    .unlock_pending(unlock_pending_reg),
    .release_event (release_reg),
    .pop_active    (pop_active_reg),
    .pop_par       (pop_par_reg),
    .vote_stage    (vote_stage_reg),
    .close_valid   (close_valid_reg),
    .release_count (release_count_reg),
    .pop_tag       (pop_tag_reg),
    .start_pipe    (start_pipe_reg),
    .raw_start     (raw_start_reg),
    .raw_tag       (raw_tag_reg),
    .joined        (joined_reg),
    .match         (match_reg),
    .lane_id       ({id_reg[1], id_reg[0]}),
    .votes         ({votes_reg[1], votes_reg[0]}),
    .ref_id        (ref_id_reg),
    .in_valid      ({g_lane[1].u_lane.in_valid_reg, g_lane[0].u_lane.in_valid_reg}),
    .in_data       ({g_lane[1].u_lane.in_data_reg, g_lane[0].u_lane.in_data_reg}),
    .flag_hdr      ({g_lane[1].u_lane.flag_hdr_reg, g_lane[0].u_lane.flag_hdr_reg})
);

[files]
rtl/mtf_defs.vh
rtl/mtf_crc16_64.v
rtl/mtf_link_lane.v
rtl/mtf_link_rx.v
formal/link_rx_relock_prop.sv
formal/contract_mtf_link_rx.sv
formal/contract_mtf_link_rx_inv.sv
