[tasks]
marker
fits

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DMTF_SMALL --no-implicit-memories --blackboxed-module mtf_kf_update --blackboxed-module mtf_kf_recip --top contract_mtf_kf_unit mtf_ram_1r1w.v mtf_kf_recip.v mtf_kf_view_product.v mtf_kf_view_numerator.v mtf_kf_view_residual.v mtf_kf_view_gain.v mtf_kf_view_state.v mtf_kf_view.v mtf_kf_update.v mtf_kf_prep.v mtf_kf_engine.v mtf_kf.v contract_mtf_kf.sv unit.sv
hierarchy -top contract_mtf_kf_unit

# Pending jobs and the engine datapath
cutpoint w:u_dut.pend_job_reg
cutpoint -blackbox

proc
async2sync
flatten
opt_clean

# Assertions of the task
marker: select -set keep n:*kev_on_time n:*kev_fields n:*inv_marker_*
fits: select -set keep n:*kev_fits n:*inv_*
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
rtl/mtf_kf_recip_table.vh
rtl/mtf_ram_1r1w.v
rtl/mtf_kf_recip.v
rtl/mtf_kf_update_func.vh
rtl/mtf_kf_view_product.v
rtl/mtf_kf_view_numerator.v
rtl/mtf_kf_view_residual.v
rtl/mtf_kf_view_gain.v
rtl/mtf_kf_view_state.v
rtl/mtf_kf_view.v
rtl/mtf_kf_update.v
rtl/mtf_kf_prep.v
rtl/mtf_kf_engine.v
rtl/mtf_kf.v
formal/contract_mtf_kf.sv

[file unit.sv]
module contract_mtf_kf_unit (
    clk,
    rst_n,
    s_job_valid,
    s_job_data,
    s_job_tag,
    s_jev_valid,
    s_jev_tag,
    s_jev_flags,
    cfg_kf_kr,
    cfg_var_phi,
    cfg_var_z,
    cfg_ms
);

  `include "mtf_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [N_COMB-1:0] s_job_valid;
  input logic [N_COMB*JOB_W-1:0] s_job_data;
  input logic [TAG_W-1:0] s_job_tag;
  input logic s_jev_valid;
  input logic [TAG_W-1:0] s_jev_tag;
  input logic [EVF_W-1:0] s_jev_flags;
  input logic [HT_KR_W-1:0] cfg_kf_kr;
  input logic [N_LAYER*VAR_W-1:0] cfg_var_phi;
  input logic [N_LAYER*VAR_W-1:0] cfg_var_z;
  input logic [N_MS*MS_ENTRY_W-1:0] cfg_ms;

  logic [N_COMB-1:0] m_res_valid;
  logic [N_COMB*RES_W-1:0] m_res_data;
  logic [N_COMB*TAG_W-1:0] m_res_tag;
  logic m_kev_valid;
  logic [TAG_W-1:0] m_kev_tag;
  logic [EVF_W-1:0] m_kev_flags;
  logic [NFIT_W-1:0] m_kev_nfit;
  logic [N_COMB-1:0] stat_fit_drop;
  logic stat_sat;

  // Reset in the first cycle, free afterwards
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb if (init_reg) assume (!rst_n);

  mtf_kf u_dut (.*);

  mtf_kf_contract #(.UNIT_PROOF(1'b1)) u_contract (.*);

  // INDUCTION INVARIANTS
  // Markers are a slot apart and an event stays open for MARKER_DELAY - 1
  // cycles, so only the latest event can be open, at the head of the event
  // queue. The pending jobs are all its own.
  localparam integer OPEN_AGE = T_FIT_DEADLINE - T_JEV - 1;
  localparam integer PTR_W = $clog2(PENDING_DEPTH);
  localparam integer AGE_W = 8;

  logic open;
  logic [1:0] head;
  logic [AGE_W-1:0] last_age;
  logic [AGE_W-1:0] early_age;
  logic pend_tags_ok;
  logic [NCAND_W-1:0] last_count;
  logic [PTR_W-1:0] pend_index;

  assign last_age = u_contract.last_age_reg;
  assign early_age = u_contract.early_age_reg;
  assign open = u_contract.last_seen_reg && last_age <= AGE_W'(OPEN_AGE);
  assign head = u_dut.evq_head_reg;
  assign last_count = u_contract.last_flags_reg[EVF_NCAND_LSB+:NCAND_W];

  always_comb begin
    pend_tags_ok = 1'b1;
    for (int entry = 0; entry < PENDING_DEPTH; entry++) begin
      pend_index = u_dut.pend_rd_reg + PTR_W'(entry);
      if ((PTR_W + 1)'(entry) < u_dut.pend_count_reg &&
          u_dut.pend_tag_reg[pend_index*TAG_W+:TAG_W] !=
          u_contract.last_tag_reg) begin
        pend_tags_ok = 1'b0;
      end
    end
  end

  inv_marker_history :
  assert property (@(posedge clk) disable iff (!rst_n)
      (u_contract.last_seen_reg ? last_age != '0 : !u_contract.early_seen_reg) &&
      (!u_contract.early_seen_reg || early_age == '1 ||
       (early_age >= last_age && early_age - last_age >= AGE_W'(EVENT_PERIOD))));
  inv_marker_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!u_contract.last_seen_reg ||
       (u_contract.last_flags_reg[EVF_NCAND_LSB+:NCAND_W] <= NCAND_W'(N_CAND) &&
        u_contract.last_jobs_reg <= 7'(N_COMB) * (last_age > 8'(last_count) ?
                                    7'(last_count) : 7'(last_age - 1'b1)))) &&
      (!u_contract.early_seen_reg || u_contract.early_jobs_reg <= 7'(N_FIT)));
  inv_marker_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.evq_valid_reg == (open ? 4'b0001 << head : 4'b0000) &&
      u_dut.evq_tail_reg == head + open);
  inv_marker_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !open || (u_dut.evq_delay_reg[head] == 6'(OPEN_AGE) - 6'(last_age) &&
                u_dut.evq_tag_reg[head] == u_contract.last_tag_reg &&
                u_dut.evq_flags_reg[head] == u_contract.last_flags_reg));
  inv_fits_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.pend_wr_reg == u_dut.pend_rd_reg + PTR_W'(u_dut.pend_count_reg) &&
      u_dut.pend_count_reg <= (PTR_W + 1)'(PENDING_DEPTH) && pend_tags_ok &&
      (open ? u_dut.pend_count_reg == u_dut.evq_pend_reg[head] &&
       7'(u_dut.evq_nfit_reg[head]) + 7'(u_dut.evq_pend_reg[head]) <= u_contract.last_jobs_reg :
       u_dut.pend_count_reg == '0));

endmodule
