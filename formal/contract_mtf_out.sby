[tasks]
frame
order
marks
span
due
timing

[options]
frame: mode prove
order: mode prove
order: depth 1
marks: mode prove
marks: depth 1
span: mode prove
span: depth 1
due: mode prove
due: depth 1
timing: mode prove
timing: depth 1

[engines]
frame: abc scorr; dc2; pdr
order: smtbmc bitwuzla
marks: smtbmc bitwuzla
span: smtbmc bitwuzla
due: smtbmc bitwuzla
timing: smtbmc bitwuzla

[script]
frame: read_slang -DMTF_SMALL --no-implicit-memories --top contract_mtf_out_unit mtf_out.v contract_mtf_out.sv unit.sv
order: read_slang -DMTF_SMALL -DINVARIANTS --no-implicit-memories --top contract_mtf_out_unit mtf_out.v contract_mtf_out.sv contract_mtf_out_inv.sv unit.sv
marks: read_slang -DMTF_SMALL -DINVARIANTS --no-implicit-memories --top contract_mtf_out_unit mtf_out.v contract_mtf_out.sv contract_mtf_out_inv.sv unit.sv
span: read_slang -DMTF_SMALL -DINVARIANTS --no-implicit-memories --top contract_mtf_out_unit mtf_out.v contract_mtf_out.sv contract_mtf_out_inv.sv unit.sv
due: read_slang -DMTF_SMALL -DINVARIANTS --no-implicit-memories --top contract_mtf_out_unit mtf_out.v contract_mtf_out.sv contract_mtf_out_inv.sv unit.sv
timing: read_slang -DMTF_SMALL -DINVARIANTS -DTIMING_INVARIANTS --no-implicit-memories --top contract_mtf_out_unit mtf_out.v contract_mtf_out.sv contract_mtf_out_inv.sv unit.sv
hierarchy -top contract_mtf_out_unit
proc
async2sync
flatten
opt_clean

# Assertions of the task
frame: select -set keep n:*track_in_frame n:*trailer_in_frame n:*trailer_count n:*abort_after_reset n:*trailer_last n:*idle_in_reset
order: select -set keep n:*header_in_order n:*header_closes_frame n:*header_track_cap n:*trailer_tag_matches n:*abort_first n:*abort_fields n:*inv_* n:*inv_owed* %d n:*inv_mark_* %d
marks: select -set keep n:*inv_mark_* n:*inv_mark_span %d
span: select -set keep n:*inv_mark_span
due: select -set keep n:*header_after_due n:*inv_owed*
timing: select -set keep n:*header_on_grid n:*header_on_time n:*abort_on_time n:*frame_no_gap n:*trailer_on_time n:*trailer_not_early n:*track_within_count n:*trailer_complete n:*g_timing.*

# Lemmas
# A task takes as assumptions only invariants that another task proves
# without them: order proves the unit invariants alone, marks the steps of
# the ghost marks on those, span the mark spans on both, due the count of
# events owed on all three, and timing its tready-high invariants on those
# of order. The timing build adds assertions only, so its state is that of
# the others.
marks: select -set lemma n:*inv_* n:*inv_owed* %d n:*inv_mark_* %d
span: select -set lemma n:*inv_* n:*inv_owed* %d n:*inv_mark_span %d
due: select -set lemma n:*inv_* n:*inv_owed* %d
timing: select -set lemma n:*inv_* n:*inv_owed* %d n:*inv_mark_* %d n:*g_timing.* %d
marks: chformal -assert -assert2assume @lemma
span: chformal -assert -assert2assume @lemma
due: chformal -assert -assert2assume @lemma
timing: chformal -assert -assert2assume @lemma
delete t:$assert @keep %d
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean
frame: techmap
frame: opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_out.v
formal/contract_mtf_out.sv
formal/contract_mtf_out_inv.sv

[file unit.sv]
module contract_mtf_out_unit (
    clk,
    rst_n,
    frame_rst_n,
    s_rec_valid,
    s_rec_tag,
    s_rec_event_id,
    s_rec_bunch_id,
    s_rec_status,
    s_rec_n_stubs,
    s_rec_n_drop,
    s_rec_n_ovl,
    s_sel_valid,
    s_sel_tag,
    s_sel_n_tracks,
    s_sel_flags,
    s_sel_track_ovf,
    s_sel_sat,
    s_vtx_valid,
    s_vtx_tag,
    s_vtx_found,
    s_vtx_z0,
    s_vtx_sum,
    s_vtx_mask,
    trk_rd_data,
    m_axis_tready
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic frame_rst_n;
  input logic s_rec_valid;
  input logic [TAG_W-1:0] s_rec_tag;
  input logic [EVENT_ID_W-1:0] s_rec_event_id;
  input logic [BUNCH_ID_W-1:0] s_rec_bunch_id;
  input logic [N_LANE*LSTAT_W-1:0] s_rec_status;
  input logic [NSTUBS_W-1:0] s_rec_n_stubs;
  input logic [CNT8_W-1:0] s_rec_n_drop;
  input logic [CNT8_W-1:0] s_rec_n_ovl;
  input logic s_sel_valid;
  input logic [TAG_W-1:0] s_sel_tag;
  input logic [NCAND_W-1:0] s_sel_n_tracks;
  input logic [EVF_W-1:0] s_sel_flags;
  input logic s_sel_track_ovf;
  input logic s_sel_sat;
  input logic s_vtx_valid;
  input logic [TAG_W-1:0] s_vtx_tag;
  input logic s_vtx_found;
  input logic [VTX_Z0_W-1:0] s_vtx_z0;
  input logic [VTX_SUM_W-1:0] s_vtx_sum;
  input logic [N_TRACK-1:0] s_vtx_mask;
  input logic [RES_W-1:0] trk_rd_data;
  input logic m_axis_tready;

  logic [NCAND_W-1:0] trk_rd_index;
  logic trk_release;
  logic [OUT_DATA_W-1:0] m_axis_tdata;
  logic [OUT_USER_W-1:0] m_axis_tuser;
  logic m_axis_tlast;
  logic m_axis_tvalid;
  logic stat_trunc;
  logic stat_evt_drop;
  logic stat_abort;
  logic stat_track_sent;
  logic stat_vtx;

  // Both resets in the first cycle, free afterwards. The frame reset comes
  // only with the datapath reset, as in mtf_top.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n && !frame_rst_n);
    if (!frame_rst_n) assume (!rst_n);
  end

  mtf_out u_dut (.*);

  mtf_out_contract #(.UNIT_PROOF(1'b1)) u_contract (.*);

  // INDUCTION INVARIANTS
`ifdef INVARIANTS
`ifdef TIMING_INVARIANTS
  localparam bit TIMING = 1'b1;
`else
  localparam bit TIMING = 1'b0;
`endif

  // The frame flags keep their value through a reset of rst_n alone, so
  // they are tied in reset cycles as well
  always_comb begin
    if (!init_reg) inv_frame_same : assert (u_contract.frame_open_reg == u_dut.frame_open_reg);
  end

  mtf_out_contract_inv #(
      .TIMING(TIMING)
  ) u_inv (
      .clk           (clk),
      .rst_n         (rst_n),
      .seen          (u_contract.seen_reg),
      .age           (u_contract.age_reg),
      .tag           (u_contract.tag_reg),
      .event_id      (u_contract.event_id_reg),
      .bunch_id      (u_contract.bunch_id_reg),
      .frame_open    (u_contract.frame_open_reg),
      .frame_tag     (u_contract.frame_tag_reg),
      .frame_tracks  (u_contract.frame_tracks_reg),
      .beats         (u_contract.beats_reg),
      .first_header  (u_contract.first_header_reg),
      .after_reset   (u_contract.after_reset_reg),
      .resumed       (u_contract.resumed_reg),
      .ready         (u_contract.ready_reg),
      .owed          (u_contract.owed_reg),
      .since_due     (u_contract.since_due_reg),
      .now           (u_dut.now_reg),
      .dueq_wr       (u_dut.dueq_wr_reg),
      .dueq_rd       (u_dut.dueq_rd_reg),
      .dueq_stamp    (u_dut.dueq_stamp_reg),
      .dueq_stored   (u_dut.dueq_stored_reg),
      .dueq_tag      (u_dut.dueq_tag_reg),
      .pending_drop  (u_dut.pending_drop_reg),
      .due_stored    (u_dut.due_stored),
      .due_drop      (u_dut.due_drop),
      .rec_wr        (u_dut.rec_wr_reg),
      .rec_rd        (u_dut.rec_rd_reg),
      .rec_due       (u_dut.rec_due_reg),
      .rec_sel       (u_dut.rec_sel_reg),
      .rec_tag       (u_dut.rec_tag_reg),
      .rec_event_id  (u_dut.rec_event_id_reg),
      .rec_bunch_id  (u_dut.rec_bunch_id_reg),
      .rec_dropped   (u_dut.rec_dropped_reg),
      .rec_sel_done  (u_dut.rec_sel_done_reg),
      .rec_n_tracks  (u_dut.rec_n_tracks_reg),
      .rec_dead      (u_dut.rec_dead_reg),
      .state         (u_dut.state_reg),
      .sent          (u_dut.sent_reg),
      .out_tracks    (u_dut.frame_tracks_reg),
      .out_frame_open(u_dut.frame_open_reg),
      .out_valid     (u_dut.o_valid_reg),
      .out_data      (u_dut.o_data_reg),
      .out_user      (u_dut.o_user_reg),
      .tready        (m_axis_tready),
      .tokq_wr       (u_dut.tokq_wr_reg),
      .tokq_rd       (u_dut.tokq_rd_reg),
      .tokq_tag      (u_dut.tokq_tag_reg),
      .tokq_dead     (u_dut.tokq_dead_reg),
      .fetch         (u_dut.fetch_reg),
      .read_pending  (u_dut.read_pending_reg),
      .pf_count      (u_dut.pf_count_reg),
      .vtx_wait      (u_dut.vtx_wait_reg)
  );
`endif

endmodule
