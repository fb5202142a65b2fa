// Bound assertions of mtf_regs_stat: status bits and counters when a clear meets a set or an increment.

module mtf_regs_stat_chk #(
    parameter integer COUNT_BITS = 32
) (
    input logic clk,
    input logic presetn,
    input logic cnt_clr,
    input logic [31:0] status_clear,
    input logic [31:0] status_set,
    input logic [31:0] status,
    input logic [COUNT_BITS-1:0] counters,
    input logic stat_vtx,
    input logic [31:0] vtx_count
);

  // W1C AGAINST A SET
  // Checked one edge after the requests, so that the first check falls after
  // the reset synchronizer has cleared at power-up.
  wire [31:0] clear_only = status_clear & ~status_set;

  a_set_wins :
  assert property (@(posedge clk) disable iff (!presetn) 1'b1 |=> (status & $past(
      status_set
  )) == $past(
      status_set
  ));
  a_clear_applies :
  assert property (@(posedge clk) disable iff (!presetn) 1'b1 |=> (status & $past(
      clear_only
  )) == 32'd0);

  // COUNTER CLEAR AGAINST AN INCREMENT
  a_clear_wins :
  assert property (@(posedge clk) disable iff (!presetn) cnt_clr |=> counters == '0);

  // VTX_CNT
  // A trailer pulse lands two edges later, as a sent track does in TRACK_CNT,
  // unless a clear comes in between. Nothing is checked until presetn has
  // been high at two edges in a row.
  // verilator lint_off PROCASSINIT
  logic [1:0] settled = 2'd0;
  // verilator lint_on PROCASSINIT
  logic [1:0] vtx_pulse;
  logic [31:0] vtx_count_last;
  logic clear_last;

  always_ff @(posedge clk) begin
    vtx_pulse <= {vtx_pulse[0], stat_vtx};
    vtx_count_last <= vtx_count;
    clear_last <= cnt_clr;
    if (!presetn) settled <= 2'd0;
    else if (settled != 2'd2) settled <= settled + 2'd1;
  end

  a_vtx_count :
  assert property (@(posedge clk) disable iff (!presetn) settled == 2'd2 |->
    vtx_count == (clear_last ? 32'd0 : vtx_count_last + 32'(vtx_pulse[1])));

endmodule

bind mtf_regs_stat mtf_regs_stat_chk #(
    .COUNT_BITS(N_CNT * CNT_W)
) u_mtf_regs_stat_chk (
    .clk         (clk),
    .presetn     (presetn),
    .cnt_clr     (cnt_clr),
    .status_clear(status_clear),
    .status_set  (status_set_reg),
    .status      (status),
    .counters    (counters),
    .stat_vtx    (stat_vtx),
    .vtx_count   (counters[C_VTX*CNT_W+:CNT_W])
);
