[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DMTF_SMALL --no-implicit-memories --top contract_mtf_stub_collect_unit mtf_stub_collect_cand.v mtf_stub_collect.v contract_mtf_stub_collect.sv unit.sv
hierarchy -top contract_mtf_stub_collect_unit

# Candidate records, matches and lists
cutpoint w:u_dut.g_cand[*].u_cand.record_reg
cutpoint w:u_dut.g_cand[*].u_cand.match_next
cutpoint w:u_dut.g_cand[*].u_cand.g_layer[*].g_entry[*].stub_reg
cutpoint w:u_dut.stream_reg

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
rtl/mtf_stub_collect_cand.v
rtl/mtf_stub_collect.v
formal/contract_mtf_stub_collect.sv

[file unit.sv]
module contract_mtf_stub_collect_unit (
    clk,
    rst_n,
    s_cand_valid,
    s_cand_tag,
    s_cand_count,
    s_cand_ovf,
    s_cand_data,
    s_rp_valid,
    s_rp_stub,
    s_rp_slot,
    s_rp_start,
    s_rp_tag
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic s_cand_valid;
  input logic [TAG_W-1:0] s_cand_tag;
  input logic [NCAND_W-1:0] s_cand_count;
  input logic s_cand_ovf;
  input logic [N_CAND*CREC_W-1:0] s_cand_data;
  input logic [N_LANE-1:0] s_rp_valid;
  input logic [N_LANE*FSTUB_W-1:0] s_rp_stub;
  input logic [SLOT_W-1:0] s_rp_slot;
  input logic s_rp_start;
  input logic [TAG_W-1:0] s_rp_tag;

  logic m_cl_valid;
  logic [TAG_W-1:0] m_cl_tag;
  logic [RANK_W-1:0] m_cl_rank;
  logic [COL_W-1:0] m_cl_col;
  logic [BIN_W-1:0] m_cl_bin;
  logic [2:0] m_cl_count;
  logic [NLIST_W-1:0] m_cl_nstub;
  logic [LIST_W-1:0] m_cl_list;
  logic m_cev_valid;
  logic [TAG_W-1:0] m_cev_tag;
  logic [EVF_W-1:0] m_cev_flags;
  logic stat_list_full_valid;
  logic [15:0] stat_list_full_count;

  // Reset in the first cycle, free afterwards
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb if (init_reg) assume (!rst_n);

  mtf_stub_collect u_dut (.*);

  mtf_stub_collect_contract #(.UNIT_PROOF(1'b1)) u_contract (.*);

endmodule
