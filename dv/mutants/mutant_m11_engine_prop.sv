// Range of the Kalman determinant D at every update input of an engine, from the seed and the rise per update.

module mutant_m11_engine_prop (
    clk,
    rst_n,
    ring_slot,
    start,
    active,
    round_now,
    busy,
    rounds,
    p_rdata,
    p_mem,
    upd_valid,
    upd_hit,
    upd_p
);

  `include "mtf_defs.vh"

  localparam integer RING_W = $clog2(KF_RING);
  localparam integer ROUND_W = $clog2(N_ROUND);
  localparam integer PRAM_W = 2 * KF_PS_W;
  localparam integer EXP_W = KF_EXP_W + 2;
  localparam integer DROP = 26;  // largest fall of the exponent in one update
  localparam integer WRITTEN_AGE = KF_UPD_LAT + 1;  // entry to a visible write-back

  input logic clk;
  input logic rst_n;
  input logic [RING_W-1:0] ring_slot;
  input logic start;
  input logic active;
  input logic [ROUND_W-1:0] round_now;
  input logic [KF_RING-1:0] busy;
  input logic [KF_RING*ROUND_W-1:0] rounds;
  input logic [PRAM_W-1:0] p_rdata;
  input logic [KF_RING*PRAM_W-1:0] p_mem;
  input logic upd_valid;
  input logic upd_hit;
  input logic [PRAM_W-1:0] upd_p;

  // BOUND AFTER r UPDATES
  // mantissa at the seed exponent, 2^16 (65/64)^r rounded down step by step
  function automatic int bound_mant(int rounds_done);
    int mant = 1 << (KF_FMANT_W - 1);
    for (int r = 0; r < rounds_done; r++) mant = (mant * 65) / 64;
    return mant;
  endfunction

  function automatic logic d_bounded(logic [KF_PS_W-1:0] state, int rounds_done);
    logic [KF_FMANT_W-1:0] mant;
    logic signed [KF_EXP_W-1:0] exponent;
    int limit;
    mant = state[KF_PS_DF_LSB+:KF_FMANT_W];
    exponent = state[KF_PS_DE_LSB+:KF_EXP_W];
    limit = bound_mant(rounds_done);
    return mant[KF_FMANT_W-1] && int'(exponent) >= KF_D0_EXP - DROP * rounds_done &&
        (int'(exponent) < KF_D0_EXP || (int'(exponent) == KF_D0_EXP && int'(mant) <= limit));
  endfunction

  // D' normalized and at most 65/64 D
  function automatic logic d_rise_ok(logic [KF_PS_W-1:0] state_in, logic [KF_PS_W-1:0] state_out);
    logic [KF_FMANT_W-1:0] mant_before;
    logic [KF_FMANT_W-1:0] mant_after;
    logic signed [EXP_W-1:0] rise;
    mant_before = state_in[KF_PS_DF_LSB+:KF_FMANT_W];
    mant_after = state_out[KF_PS_DF_LSB+:KF_FMANT_W];
    rise = EXP_W'($signed(state_out[KF_PS_DE_LSB+:KF_EXP_W])) -
        EXP_W'($signed(state_in[KF_PS_DE_LSB+:KF_EXP_W]));
    return mant_after[KF_FMANT_W-1] && rise >= -DROP &&
        (rise < 0 || (rise == 0 && 64 * int'(mant_after) <= 65 * int'(mant_before)) ||
         (rise == 1 && 128 * int'(mant_after) <= 65 * int'(mant_before)));
  endfunction

  function automatic logic [KF_PS_W-1:0] seed_state();
    logic [KF_PS_W-1:0] state;
    state = '0;
    state[KF_PS_DF_LSB+:KF_FMANT_W] = 1 << (KF_FMANT_W - 1);
    state[KF_PS_DE_LSB+:KF_EXP_W] = KF_D0_EXP;
    return state;
  endfunction

  function automatic logic [KF_PS_W-1:0] d_only(logic [KF_PS_W-1:0] state);
    logic [KF_PS_W-1:0] fields;
    fields = '0;
    fields[KF_PS_DF_LSB+:KF_FMANT_W+KF_EXP_W] = state[KF_PS_DF_LSB+:KF_FMANT_W+KF_EXP_W];
    return fields;
  endfunction

  // RESET
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb assume (rst_n == !init_reg);

  // SCHEDULE
  // The calendar of mtf_kf steps the ring slot every cycle and starts a fit
  // only in a free slot (start_slot_free of formal/kf_retire.sby).
  logic [RING_W-1:0] slot_prev_reg;

  always_ff @(posedge clk) slot_prev_reg <= ring_slot;

  always_comb if (!init_reg) assume (ring_slot == slot_prev_reg + 1'b1);

  always_comb assume (!(start && busy[ring_slot]));

  // UPDATE
  // The input state of each update in flight, and the rise of D that
  // M11_step.sby and M11_recip.sby give while S >= V - 3. The update input
  // is recomputed here as in the engine, because the update is cut.
  logic [ PRAM_W-1:0] in_p;
  logic [KF_PS_W-1:0] in_pipe[1:KF_UPD_LAT][0:1];

  assign in_p = start ? {2{seed_state()}} : p_rdata;

  always_ff @(posedge clk) begin
    for (int v = 0; v < 2; v++) begin
      in_pipe[1][v] <= d_only(in_p[v*KF_PS_W+:KF_PS_W]);
      for (int k = 2; k <= KF_UPD_LAT; k++) in_pipe[k][v] <= in_pipe[k-1][v];
    end
  end

  for (genvar v = 0; v < 2; v++) begin : g_rise
    always_comb
      if (!init_reg && upd_valid && upd_hit)
        assume (d_rise_ok(in_pipe[KF_UPD_LAT][v], upd_p[v*KF_PS_W+:KF_PS_W]));
  end

  // INPUT RANGE
  for (genvar v = 0; v < 2; v++) begin : g_input
    always_comb
      if (!init_reg && active) assert (d_bounded(in_p[v*KF_PS_W+:KF_PS_W], int'(round_now)));
  end

  // STORED STATE
  // A busy slot's word holds its state after its rounds so far, or before
  // the last one while that write-back is in flight, except in the first
  // round, where the word is left from an earlier fit.
  for (genvar slot = 0; slot < KF_RING; slot++) begin : g_slot
    logic [RING_W-1:0] age;
    logic [ROUND_W-1:0] done;
    logic written;

    assign age = ring_slot - RING_W'(slot);
    assign done = rounds[slot*ROUND_W+:ROUND_W];
    assign written = age == 0 || int'(age) >= WRITTEN_AGE;

    always_comb if (!init_reg && busy[slot]) assert (done >= 1 && done < N_ROUND);

    for (genvar v = 0; v < 2; v++) begin : g_view
      always_comb
        if (!init_reg && busy[slot] && (written || done >= 2))
          assert (d_bounded(p_mem[slot*PRAM_W+v*KF_PS_W+:KF_PS_W], int'(done)));
    end
  end

  // VACUITY
  // the third round with a D above what one update allows
  always_comb
    cover (!init_reg && active && round_now == 2 && !start && !d_bounded(in_p[0+:KF_PS_W], 1));

endmodule

// KF_RING is 16 in both configurations.
bind mtf_kf_engine mutant_m11_engine_prop u_mutant_m11_engine_prop (
    .clk(clk),
    .rst_n(rst_n),
    .ring_slot(ring_slot),
    .start(start),
    .active(active),
    .round_now(round_now),
    .busy(busy_reg),
    .rounds({
      round_reg[15],
      round_reg[14],
      round_reg[13],
      round_reg[12],
      round_reg[11],
      round_reg[10],
      round_reg[9],
      round_reg[8],
      round_reg[7],
      round_reg[6],
      round_reg[5],
      round_reg[4],
      round_reg[3],
      round_reg[2],
      round_reg[1],
      round_reg[0]
    }),
    .p_rdata(p_rdata),
    .p_mem({
      u_p_ram.g_flops.mem[15],
      u_p_ram.g_flops.mem[14],
      u_p_ram.g_flops.mem[13],
      u_p_ram.g_flops.mem[12],
      u_p_ram.g_flops.mem[11],
      u_p_ram.g_flops.mem[10],
      u_p_ram.g_flops.mem[9],
      u_p_ram.g_flops.mem[8],
      u_p_ram.g_flops.mem[7],
      u_p_ram.g_flops.mem[6],
      u_p_ram.g_flops.mem[5],
      u_p_ram.g_flops.mem[4],
      u_p_ram.g_flops.mem[3],
      u_p_ram.g_flops.mem[2],
      u_p_ram.g_flops.mem[1],
      u_p_ram.g_flops.mem[0]
    }),
    .upd_valid(upd_valid),
    .upd_hit(upd_hit),
    .upd_p(upd_p)
);
