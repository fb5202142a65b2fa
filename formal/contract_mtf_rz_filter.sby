[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_rz_seed --top contract_mtf_rz_filter_unit mtf_rz_seed.v mtf_rz_filter.v contract_mtf_rz_filter.sv unit.sv
hierarchy -top contract_mtf_rz_filter_unit

# Seed choice
cutpoint w:u_dut.g_comb[*].chosen
cutpoint -blackbox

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
rtl/mtf_rz_seed.v
rtl/mtf_rz_filter.v
formal/contract_mtf_rz_filter.sv

[file unit.sv]
module contract_mtf_rz_filter_unit (
    clk,
    rst_n,
    s_cl_valid,
    s_cl_tag,
    s_cl_rank,
    s_cl_col,
    s_cl_bin,
    s_cl_count,
    s_cl_nstub,
    s_cl_list,
    s_cev_valid,
    s_cev_tag,
    s_cev_flags,
    cfg_r_nom,
    cfg_inv_dr,
    cfg_z_win,
    cfg_z0_win,
    cfg_cot_win,
    cfg_min_layers
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_cl_valid;
  input logic [TAG_W-1:0] s_cl_tag;
  input logic [RANK_W-1:0] s_cl_rank;
  input logic [COL_W-1:0] s_cl_col;
  input logic [BIN_W-1:0] s_cl_bin;
  input logic [2:0] s_cl_count;
  input logic [NLIST_W-1:0] s_cl_nstub;
  input logic [LIST_W-1:0] s_cl_list;
  input logic s_cev_valid;
  input logic [TAG_W-1:0] s_cev_tag;
  input logic [EVF_W-1:0] s_cev_flags;
  input logic [N_LAYER*R_W-1:0] cfg_r_nom;
  input logic [N_PAIR*INV_DR_W-1:0] cfg_inv_dr;
  input logic [N_LAYER*WIN16_W-1:0] cfg_z_win;
  input logic [WIN16_W-1:0] cfg_z0_win;
  input logic [WIN16_W-1:0] cfg_cot_win;
  input logic [2:0] cfg_min_layers;

  logic [N_COMB-1:0] m_job_valid;
  logic [N_COMB*JOB_W-1:0] m_job_data;
  logic [TAG_W-1:0] m_job_tag;
  logic m_jev_valid;
  logic [TAG_W-1:0] m_jev_tag;
  logic [EVF_W-1:0] m_jev_flags;

  // Reset in the first cycle, free afterwards
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb if (init_reg) assume (!rst_n);

  mtf_rz_filter u_dut (.*);

  mtf_rz_filter_contract #(.UNIT_PROOF(1'b1)) u_contract (.*);

endmodule
