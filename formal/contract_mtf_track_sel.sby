[options]
mode prove
depth 4

[engines]
smtbmc yices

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
  logic m_vtx_ev;
  logic [TAG_W-1:0] m_vtx_ev_tag;
  logic [NCAND_W-1:0] m_vtx_ev_n_tracks;
  logic [1:0] m_vtx_trk_valid;
  logic [2*VT_W-1:0] m_vtx_trk;

  // Reset in the first cycle, free afterwards
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb if (init_reg) assume (!rst_n);

  mtf_track_sel u_dut (.*);

  mtf_track_sel_contract #(.UNIT_PROOF(1'b1)) u_contract (.*);

  // INDUCTION INVARIANTS
  // Internal state: every marker of the last RESULT_DELAY cycles has its
  // entry in the event queue, with the timer counting down to its result.
  // Entries from iss to col are collected and done, or being ranked in the
  // cycle after their collection. An entry not yet collected has a timer of
  // at least FORCE_AT, where collection is forced.
  localparam integer AGE_W = 8;
  localparam integer DEPTH = 3;
  localparam integer DUE_AGE = T_SEL_DONE - T_FIT_DEADLINE - 1;  // age of the issue
  localparam integer FORCE_AT = 2;
  localparam integer TIMER_W = 7;

  logic [2:0] waiting;
  logic [2:0] collected;
  logic [1:0] iss;
  logic [1:0] col;
  logic [1:0] wr;
  logic entries_ok;
  logic queue_ok;
  logic history_ok;
  logic counts_ok;

  assign wr = u_dut.evq_wr_reg[1:0];
  assign col = u_dut.evq_col_reg[1:0];
  assign iss = u_dut.evq_iss_reg[1:0];
  assign collected = u_dut.evq_col_reg - u_dut.evq_iss_reg;

  always_comb begin
    waiting = '0;
    history_ok = 1'b1;
    entries_ok = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [1:0] index;
      index = wr - 2'(entry + 1);
      if (u_contract.seen_reg[entry] && u_contract.age_reg[entry] <= AGE_W'(DUE_AGE)) begin
        waiting = waiting + 1'b1;
        if (u_dut.evq_tag_reg[index] != u_contract.tag_reg[entry] ||
            u_dut.evq_flags_reg[index] != u_contract.flags_reg[entry] ||
            u_dut.evq_nfit_reg[index] != u_contract.nfit_reg[entry] ||
            u_dut.evq_timer_reg[index] != TIMER_W'(DUE_AGE) - TIMER_W'(u_contract.age_reg[entry])) begin
          entries_ok = 1'b0;
        end
      end
      if (u_contract.seen_reg[entry] && (u_contract.age_reg[entry] == '0 ||
          u_contract.nfit_reg[entry] > NFIT_W'(N_FIT))) begin
        history_ok = 1'b0;
      end
      if (entry > 0 && u_contract.seen_reg[entry] && !(u_contract.seen_reg[entry-1] &&
          (u_contract.age_reg[entry] == '1 ||
           (u_contract.age_reg[entry] >= u_contract.age_reg[entry-1] &&
            u_contract.age_reg[entry] - u_contract.age_reg[entry-1] >= AGE_W'(EVENT_PERIOD)))))
      begin
        history_ok = 1'b0;
      end
    end
  end

  logic [3:0] kept_count;

  always_comb begin
    kept_count = '0;
    for (int fit = 0; fit < N_FIT; fit++) kept_count = kept_count + 4'(u_dut.u_rank.kept_reg[fit]);
  end

  always_comb begin
    queue_ok = u_dut.evq_wr_reg - u_dut.evq_iss_reg == waiting && collected <= waiting;
    counts_ok = 1'b1;
    for (int entry = 0; entry < DEPTH; entry++) begin
      logic [1:0] index;
      index = iss + 2'(entry);
      if (3'(entry) < collected) begin
        if (!(u_dut.evq_done_reg[index] || (u_dut.u_rank.busy_reg &&
              u_dut.u_rank.event_reg == index && u_dut.evq_timer_reg[index] != '0))) begin
          queue_ok = 1'b0;
        end
        if (u_dut.evq_done_reg[index] && u_dut.evq_n_tracks_reg[index] > NCAND_W'(N_TRACK)) begin
          counts_ok = 1'b0;
        end
        if (u_dut.evq_done_reg[index] &&
            NFIT_W'(u_dut.evq_n_tracks_reg[index]) > u_dut.evq_nfit_reg[index]) begin
          counts_ok = 1'b0;
        end
      end else if (3'(entry) < waiting) begin
        if (u_dut.evq_done_reg[index] || u_dut.evq_timer_reg[index] < TIMER_W'(FORCE_AT)) begin
          queue_ok = 1'b0;
        end
      end
    end
    if (u_dut.u_rank.busy_reg && !(collected != '0 && u_dut.u_rank.event_reg == col - 1'b1 &&
        !u_dut.evq_done_reg[col-1'b1] &&
        (collected == waiting || u_dut.evq_timer_reg[col] > TIMER_W'(FORCE_AT)))) begin
      queue_ok = 1'b0;
    end
    if (u_dut.u_rank.busy_reg && (u_dut.u_rank.step_reg != '0 ||
        NFIT_W'(kept_count) > u_dut.evq_nfit_reg[u_dut.u_rank.event_reg])) begin
      counts_ok = 1'b0;
    end
    if (collected == waiting ? u_dut.u_cmp.count_reg != '0 :
        u_dut.u_cmp.count_reg > u_dut.evq_nfit_reg[col]) begin
      counts_ok = 1'b0;
    end
  end

  inv_marker_history :
  assert property (@(posedge clk) disable iff (!rst_n) history_ok);
  inv_marker_entries :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok);
  inv_marker_queue :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ok);
  inv_counts :
  assert property (@(posedge clk) disable iff (!rst_n) counts_ok);

endmodule
