[tasks]
marker
tracks

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top contract_mtf_track_sel_unit mtf_ram_1r1w.v mtf_track_sel_popcount.v mtf_track_sel_cmp.v mtf_track_sel_rank.v mtf_track_sel.v contract_mtf_track_sel.sv unit.sv
hierarchy -top contract_mtf_track_sel_unit

# Duplicate and order comparisons of the fitted tracks
cutpoint w:u_dut.u_cmp.dup0
cutpoint w:u_dut.u_cmp.dup1
cutpoint w:u_dut.u_cmp.win0
cutpoint w:u_dut.u_cmp.win1
cutpoint w:u_dut.u_cmp.less0
cutpoint w:u_dut.u_cmp.less1
cutpoint w:u_dut.u_cmp.pair_dup
cutpoint w:u_dut.u_cmp.pair_win0
cutpoint w:u_dut.u_cmp.pair_less

proc
async2sync
flatten
opt_clean

# Assertions of the task
marker: select -set keep n:*sel_on_time n:*sel_fields
tracks: select -set keep n:*sel_tracks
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
rtl/mtf_ram_1r1w.v
rtl/mtf_track_sel_popcount.v
rtl/mtf_track_sel_cmp.v
rtl/mtf_track_sel_rank.v
rtl/mtf_track_sel.v
formal/contract_mtf_track_sel.sv

[file unit.sv]
module contract_mtf_track_sel_unit (
    clk,
    rst_n,
    s_res_valid,
    s_res_data,
    s_res_tag,
    s_kev_valid,
    s_kev_tag,
    s_kev_flags,
    s_kev_nfit,
    cfg_chi2_cut,
    trk_rd_index,
    trk_release
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [N_COMB-1:0] s_res_valid;
  input logic [N_COMB*RES_W-1:0] s_res_data;
  input logic [N_COMB*TAG_W-1:0] s_res_tag;
  input logic s_kev_valid;
  input logic [TAG_W-1:0] s_kev_tag;
  input logic [EVF_W-1:0] s_kev_flags;
  input logic [NFIT_W-1:0] s_kev_nfit;
  input logic [CHI2_CUT_W-1:0] cfg_chi2_cut;
  input logic [NCAND_W-1:0] trk_rd_index;
  input logic trk_release;

  logic m_sel_valid;
  logic [TAG_W-1:0] m_sel_tag;
  logic [NCAND_W-1:0] m_sel_n_tracks;
  logic [EVF_W-1:0] m_sel_flags;
  logic m_sel_track_ovf;
  logic m_sel_sat;
  logic [RES_W-1:0] trk_rd_data;

  // Reset in the first cycle, free afterwards
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb if (init_reg) assume (!rst_n);

  mtf_track_sel u_dut (.*);

  mtf_track_sel_contract #(.UNIT_PROOF(1'b1)) u_contract (.*);

endmodule
