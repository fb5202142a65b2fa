[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top contract_mtf_z0_hist_unit mtf_z0_hist_peak.v mtf_z0_hist.v contract_mtf_z0_hist.sv unit.sv
hierarchy -top contract_mtf_z0_hist_unit

# Peak of the histogram
cutpoint w:u_dut.peak_sum
cutpoint w:u_dut.peak_bin

proc
async2sync
flatten
opt_clean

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
rtl/mtf_z0_hist_peak.v
rtl/mtf_z0_hist.v
formal/contract_mtf_z0_hist.sv

[file unit.sv]
module contract_mtf_z0_hist_unit (
    clk,
    rst_n,
    s_vtx_ev,
    s_vtx_ev_tag,
    s_vtx_ev_n_tracks,
    s_vtx_trk_valid,
    s_vtx_trk,
    cfg_vtx_bin_shift,
    cfg_vtx_min_layers,
    cfg_vtx_win,
    cfg_vtx_min_sum,
    cfg_vtx_weight
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_vtx_ev;
  input logic [TAG_W-1:0] s_vtx_ev_tag;
  input logic [NCAND_W-1:0] s_vtx_ev_n_tracks;
  input logic [1:0] s_vtx_trk_valid;
  input logic [2*VT_W-1:0] s_vtx_trk;
  input logic [VTX_SHIFT_W-1:0] cfg_vtx_bin_shift;
  input logic [VTX_LAYERS_W-1:0] cfg_vtx_min_layers;
  input logic [VTX_WIN_W-1:0] cfg_vtx_win;
  input logic [VTX_SUM_W-1:0] cfg_vtx_min_sum;
  input logic [VTX_N_WEIGHT*VTX_WEIGHT_W-1:0] cfg_vtx_weight;

  logic m_vtx_valid;
  logic [TAG_W-1:0] m_vtx_tag;
  logic m_vtx_found;
  logic [VTX_Z0_W-1:0] m_vtx_z0;
  logic [VTX_SUM_W-1:0] m_vtx_sum;
  logic [N_TRACK-1:0] m_vtx_mask;

  // Reset in the first cycle, free afterwards
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb if (init_reg) assume (!rst_n);

  mtf_z0_hist u_dut (.*);

  mtf_z0_hist_contract #(.UNIT_PROOF(1'b1)) u_contract (.*);

  // INDUCTION INVARIANTS
  // The marker delay line holds exactly the latest marker at its age, and
  // the event registers hold its tag and track count until its record.
  localparam integer AGE_W = 8;
  localparam integer RECORD_AT = T_VTX_DONE - T_VTX_EV;

  logic latest;
  logic timing_ok;
  logic event_ok;

  always_comb begin
    latest = u_contract.seen_reg[0] && u_contract.age_reg[0] < AGE_W'(RECORD_AT);
    timing_ok = 1'b1;
    for (int age = 1; age < RECORD_AT; age++) begin
      if (u_dut.ev_reg[age] != (u_contract.seen_reg[0] && u_contract.age_reg[0] == AGE_W'(age))) begin
        timing_ok = 1'b0;
      end
    end
    event_ok = !latest || (u_dut.tag_reg == u_contract.tag_reg[0] &&
        u_dut.n_tracks_reg == u_contract.n_tracks_reg[0]);
  end

  inv_marker_timing :
  assert property (@(posedge clk) disable iff (!rst_n) timing_ok);
  inv_marker_event :
  assert property (@(posedge clk) disable iff (!rst_n) event_ok);

endmodule
