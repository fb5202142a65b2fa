[tasks]
frame
order
timing

[options]
frame: mode prove
order: mode bmc
order: depth 240
timing: mode bmc
timing: depth 272

[engines]
frame: abc scorr; dc2; pdr
order: abc scorr; dc2; bmc3
timing: abc scorr; dc2; bmc3

[script]
frame: read_slang -DMTF_SMALL --no-implicit-memories --top contract_mtf_out_unit mtf_out.v contract_mtf_out.sv unit.sv
order: read_slang -DMTF_SMALL -DONE_RESET --no-implicit-memories --top contract_mtf_out_unit mtf_out.v contract_mtf_out.sv unit.sv
timing: read_slang -DMTF_SMALL -DREADY_HIGH --no-implicit-memories --top contract_mtf_out_unit mtf_out.v contract_mtf_out.sv unit.sv
hierarchy -top contract_mtf_out_unit
proc
async2sync
flatten
opt_clean

# Assertions of the task
frame: select -set keep n:*track_in_frame n:*trailer_in_frame n:*trailer_count n:*abort_after_reset n:*trailer_last
order: select -set keep n:*header_in_order n:*header_closes_frame n:*header_track_cap n:*trailer_tag_matches
timing: select -set keep n:*header_after_due n:*header_on_grid n:*header_on_time n:*frame_no_gap n:*track_within_count n:*trailer_complete
delete t:$assert @keep %d
select -set coi t:$check t:$assert %u t:$assume %u %ci*
delete @coi %n
opt_clean
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
opt_clean

[files]
rtl/mtf_defs.vh
rtl/mtf_out.v
formal/contract_mtf_out.sv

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

  // Both resets in the first cycle, free afterwards. The frame reset comes
  // only with the datapath reset, as in mtf_top. The bounded tasks reset
  // once, and the timing task holds tready high, since its properties hold
  // only while tready has been high since reset.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n && !frame_rst_n);
    if (!frame_rst_n) assume (!rst_n);
`ifdef ONE_RESET
    if (!init_reg) assume (rst_n && frame_rst_n);
`endif
`ifdef READY_HIGH
    if (!init_reg) assume (rst_n && frame_rst_n && m_axis_tready);
`endif
  end

  mtf_out u_dut (.*);

  mtf_out_contract #(.UNIT_PROOF(1'b1)) u_contract (.*);

endmodule
