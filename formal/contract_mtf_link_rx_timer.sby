[tasks]
start
tag

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top mtf_link_rx mtf_crc16_64.v mtf_link_lane.v mtf_link_rx.v link_rx_relock_prop.sv contract_mtf_link_rx.sv contract_bind.sv
hierarchy -top mtf_link_rx

# Stub words and the parity of the deskew head
cutpoint w:g_lane[*].u_lane.fifo_head w:g_lane[*].u_lane.raw_stub_reg

prep -top mtf_link_rx
flatten
opt -full
setundef -undriven -anyseq
# The timer guarantee of the contract, one property per task, each with
# every invariant of the relock proof
chformal -lower
select -set keep n:*.raw_start_on_timer n:*.raw_tag_on_timer n:*.inv_*
delete t:$assert @keep %d
start: delete t:$assert n:*.raw_tag_on_timer %i
tag: delete t:$assert n:*.raw_start_on_timer %i
select -assert-count 24 t:$assert
select -assert-count 23 t:$assert n:*.inv_* %i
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

bind mtf_link_rx link_rx_relock_inv u_relock_inv (
    .clk           (clk),
    .init          (u_contract.u_timer.init_reg),
    .header        (u_contract.u_timer.header_reg),
    .model_locked  (u_contract.u_timer.locked_reg),
    .model_phase   (u_contract.u_timer.phase_reg),
    .model_tag     (u_contract.u_timer.tag_reg),
    .model_released(u_contract.u_timer.released_reg),
    .model_hit     (u_contract.u_timer.hit_reg),
    .model_seen    (u_contract.u_timer.seen_reg),
    .model_miss    (u_contract.u_timer.miss_reg),
    .model_pending (u_contract.u_timer.pending_reg),
    .model_since   (u_contract.u_timer.since_release_reg),
    .locked        (locked_reg),
    .phase         (phase_reg),
    .slot_par      (slot_par_reg),
    .miss          (miss_reg),
    .win_hit       (win_hit_reg),
    .unlock_pending(unlock_pending_reg),
    .release_event (release_reg),
    .release_count (release_count_reg),
    .pop_active    (pop_active_reg),
    .pop_par       (pop_par_reg),
    .pop_tag       (pop_tag_reg),
    .start_pipe    (start_pipe_reg),
    .raw_tag       (raw_tag_reg),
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
