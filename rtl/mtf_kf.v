// Kalman fit unit: pending-fit FIFO, start calendar, engines and result merge.

module mtf_kf (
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
    cfg_ms,
    m_res_valid,
    m_res_data,
    m_res_tag,
    m_kev_valid,
    m_kev_tag,
    m_kev_flags,
    m_kev_nfit,
    stat_fit_drop,
    stat_sat
);

  `include "mtf_defs.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  // jobs from rz_filter
  input wire [N_COMB-1:0] s_job_valid;
  input wire [N_COMB*JOB_W-1:0] s_job_data;
  input wire [TAG_W-1:0] s_job_tag;
  input wire s_jev_valid;
  input wire [TAG_W-1:0] s_jev_tag;
  input wire [EVF_W-1:0] s_jev_flags;
  // configuration
  input wire [HT_KR_W-1:0] cfg_kf_kr;
  input wire [N_LAYER*VAR_W-1:0] cfg_var_phi;
  input wire [N_LAYER*VAR_W-1:0] cfg_var_z;
  input wire [N_MS*MS_ENTRY_W-1:0] cfg_ms;
  // results to track_sel
  output wire [N_COMB-1:0] m_res_valid;
  output wire [N_COMB*RES_W-1:0] m_res_data;
  output wire [N_COMB*TAG_W-1:0] m_res_tag;
  output wire m_kev_valid;
  output wire [TAG_W-1:0] m_kev_tag;
  output wire [EVF_W-1:0] m_kev_flags;
  output wire [NFIT_W-1:0] m_kev_nfit;
  // statistics
  output wire [N_COMB-1:0] stat_fit_drop;
  output wire stat_sat;

  // CALENDAR
  // A start is offered in cycles with t mod CAL_PERIOD < CAL_OPEN, on slot
  // t mod KF_RING of the engine pair counted for that slot.
  localparam integer CAL_PERIOD = 12;
  localparam integer CAL_OPEN = 8;
  localparam integer CAL_PHASE_W = 4;
  localparam integer CAL_PAIRS = N_ROUND * CAL_OPEN / CAL_PERIOD;  // starts per slot per period
  localparam integer PAIR_W = $clog2(CAL_PAIRS);
  localparam integer PHASE_LAST = CAL_PERIOD - 1;
  localparam integer PAIR_LAST = CAL_PAIRS - 1;
  localparam integer RING_W = $clog2(KF_RING);
  localparam integer N_ENGINE_PAIR = N_ENGINE / N_COMB;

  // PENDING FIFO AND EVENT QUEUE
  localparam integer PEND_PTR_W = $clog2(PENDING_DEPTH);
  localparam integer PEND_CNT_W = PEND_PTR_W + 1;
  localparam integer SEQ_CNT_W = PEND_CNT_W + 1;  // FIFO plus arrivals
  localparam integer EVQ_DEPTH = 4;
  localparam integer EVQ_PTR_W = 2;
  localparam integer DELAY_W = 6;
  // Starts are decided one cycle ahead, so an event closes in the cycle
  // before its last start.
  localparam integer CLOSE_DELAY = T_FIT_DEADLINE - T_JEV - 2;
  localparam integer OWED_W = 6;

  genvar gi;
  integer slot;
  integer arrival;
  integer entry;
  integer queue;

  // CALENDAR STATE
  // Every slot has exactly CAL_PAIRS open cycles in a period of
  // N_ROUND * KF_RING cycles, so a count of them per slot wraps with the
  // period and gives the pair o directly.
  reg [CAL_PHASE_W-1:0] cal_phase_reg;
  reg [RING_W-1:0] cal_slot_reg;
  reg [PAIR_W-1:0] cal_pair_reg[0:KF_RING-1];
  wire [CAL_PHASE_W-1:0] cal_phase_next;
  wire [RING_W-1:0] cal_slot_next;
  wire cal_usable;
  wire [PAIR_W-1:0] next_pair;
  wire next_open;

  assign cal_phase_next = (cal_phase_reg == PHASE_LAST[CAL_PHASE_W-1:0]) ? {CAL_PHASE_W{1'b0}} :
      cal_phase_reg + 1'b1;
  assign cal_slot_next = cal_slot_reg + 1'b1;
  assign cal_usable = (cal_phase_reg < CAL_OPEN[CAL_PHASE_W-1:0]);

  generate
    if (N_ENGINE_PAIR > 1) begin : g_pairs
      assign next_pair = cal_pair_reg[cal_slot_next];
      assign next_open = (cal_phase_next < CAL_OPEN[CAL_PHASE_W-1:0]) &&
          ({1'b0, next_pair} < N_ENGINE_PAIR[PAIR_W:0]);
    end else begin : g_one_pair
      // SPREAD CALENDAR
      // A single pair takes the open cycles of one pair only, which would
      // leave most of the period without a start. It opens instead every
      // N_ROUND cycles, one cycle later in the second half of the period.
      // With N_ROUND = 6 and KF_RING = 16 the first half visits the even
      // slots and the second half the odd ones, each once per period.
      localparam integer SPREAD_W = 3;
      localparam integer INDEX_W = RING_W;
      localparam integer SPREAD_LAST_INT = N_ROUND - 1;
      localparam [SPREAD_W-1:0] SPREAD_LAST = SPREAD_LAST_INT[SPREAD_W-1:0];
      reg [SPREAD_W-1:0] spread_phase_reg;
      reg [INDEX_W-1:0] spread_index_reg;
      wire [SPREAD_W-1:0] spread_phase_next;
      wire [INDEX_W-1:0] spread_index_next;
      wire spread_wrap;
      wire unused_pair;

      assign spread_wrap = (spread_phase_reg == SPREAD_LAST);
      assign spread_phase_next = spread_wrap ? {SPREAD_W{1'b0}} : spread_phase_reg + 1'b1;
      assign spread_index_next = spread_index_reg + spread_wrap;

      always @(posedge clk) begin
        if (!rst_n) begin
          spread_phase_reg <= {SPREAD_W{1'b0}};
          spread_index_reg <= {INDEX_W{1'b0}};
        end else begin
          spread_phase_reg <= spread_phase_next;
          spread_index_reg <= spread_index_next;
        end
      end

      assign next_pair = {PAIR_W{1'b0}};
      assign next_open = (spread_phase_next == {{(SPREAD_W - 1) {1'b0}},
          spread_index_next[INDEX_W-1]});
      assign unused_pair = ^cal_pair_reg[cal_slot_next];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      cal_phase_reg <= {CAL_PHASE_W{1'b0}};
      cal_slot_reg  <= {RING_W{1'b0}};
      for (slot = 0; slot < KF_RING; slot = slot + 1) begin
        cal_pair_reg[slot] <= {PAIR_W{1'b0}};
      end
    end else begin
      cal_phase_reg <= cal_phase_next;
      cal_slot_reg  <= cal_slot_next;
      if (cal_usable) begin
        cal_pair_reg[cal_slot_reg] <= (cal_pair_reg[cal_slot_reg] == PAIR_LAST[PAIR_W-1:0]) ?
            {PAIR_W{1'b0}} : cal_pair_reg[cal_slot_reg] + 1'b1;
      end
    end
  end

  // PENDING FIFO STORAGE
  // Flat registers, because two entries are read and two written per cycle
  reg [PENDING_DEPTH*JOB_W-1:0] pend_job_reg;
  reg [PENDING_DEPTH*TAG_W-1:0] pend_tag_reg;
  reg [PEND_PTR_W-1:0] pend_rd_reg;
  reg [PEND_PTR_W-1:0] pend_wr_reg;
  reg [PEND_CNT_W-1:0] pend_count_reg;

  // EVENT QUEUE
  // Open events in marker order, from the head (oldest) to the tail.
  reg [EVQ_DEPTH-1:0] evq_valid_reg;
  reg [EVQ_PTR_W-1:0] evq_head_reg;
  reg [EVQ_PTR_W-1:0] evq_tail_reg;
  reg [TAG_W-1:0] evq_tag_reg[0:EVQ_DEPTH-1];
  reg [EVF_W-1:0] evq_flags_reg[0:EVQ_DEPTH-1];
  reg [DELAY_W-1:0] evq_delay_reg[0:EVQ_DEPTH-1];
  reg [PEND_CNT_W-1:0] evq_pend_reg[0:EVQ_DEPTH-1];
  reg [NFIT_W-1:0] evq_nfit_reg[0:EVQ_DEPTH-1];
  reg [EVQ_DEPTH-1:0] evq_drop_reg;

  // ARRIVALS
  // Per-cycle counts are kept SEQ_CNT_W wide (FIFO plus two arrivals).
  wire [JOB_W-1:0] arr_job0;
  wire [JOB_W-1:0] arr_job1;
  wire [SEQ_CNT_W-1:0] arr_raw;
  reg [EVQ_DEPTH-1:0] arr_match;
  wire arr_known;
  wire [SEQ_CNT_W-1:0] arr_n;
  wire [SEQ_CNT_W-1:0] arr_lost;

  assign arr_job0 = s_job_valid[0] ? s_job_data[0+:JOB_W] : s_job_data[JOB_W+:JOB_W];
  assign arr_job1 = s_job_data[JOB_W+:JOB_W];
  assign arr_raw = {{(SEQ_CNT_W - 1) {1'b0}}, s_job_valid[0]} +
      {{(SEQ_CNT_W - 1) {1'b0}}, s_job_valid[1]};

  always @* begin
    for (arrival = 0; arrival < EVQ_DEPTH; arrival = arrival + 1) begin
      arr_match[arrival] = evq_valid_reg[arrival] && (evq_tag_reg[arrival] == s_job_tag);
    end
  end

  // A job whose event is not open can be neither started nor closed, so it
  // is dropped on arrival.
  assign arr_known = |arr_match;
  assign arr_n = arr_known ? arr_raw : {SEQ_CNT_W{1'b0}};
  assign arr_lost = arr_known ? {SEQ_CNT_W{1'b0}} : arr_raw;

  // SEQUENCE HEAD
  // The two oldest jobs, taken from the FIFO and then from this cycle's arrivals.
  wire [PEND_PTR_W-1:0] pend_rd_next1;
  wire [JOB_W-1:0] seq_job0;
  wire [JOB_W-1:0] seq_job1;
  wire [TAG_W-1:0] seq_tag0;
  wire [TAG_W-1:0] seq_tag1;
  wire [SEQ_CNT_W-1:0] seq_avail;
  wire [SEQ_CNT_W-1:0] pend_count_ext;

  assign pend_rd_next1 = pend_rd_reg + 1'b1;
  assign pend_count_ext = {1'b0, pend_count_reg};
  assign seq_job0 = (pend_count_reg != 0) ? pend_job_reg[pend_rd_reg*JOB_W+:JOB_W] : arr_job0;
  assign seq_tag0 = (pend_count_reg != 0) ? pend_tag_reg[pend_rd_reg*TAG_W+:TAG_W] : s_job_tag;
  assign seq_job1 = (pend_count_reg > 1) ? pend_job_reg[pend_rd_next1*JOB_W+:JOB_W] :
      (pend_count_reg == 1) ? arr_job0 : arr_job1;
  assign seq_tag1 = (pend_count_reg > 1) ? pend_tag_reg[pend_rd_next1*TAG_W+:TAG_W] : s_job_tag;
  assign seq_avail = pend_count_ext + arr_n;

  // START DECISION AND CLOSE
  reg [SEQ_CNT_W-1:0] n_start;
  reg start_one;
  reg start_two;
  reg owns0;
  reg owns1;
  reg [SEQ_CNT_W-1:0] start_q[0:EVQ_DEPTH-1];
  reg [SEQ_CNT_W-1:0] arr_q[0:EVQ_DEPTH-1];
  reg [SEQ_CNT_W-1:0] ovf_q[0:EVQ_DEPTH-1];
  reg closing;
  reg [SEQ_CNT_W-1:0] close_drop;
  reg [SEQ_CNT_W-1:0] consumed;
  reg [SEQ_CNT_W-1:0] fill;
  reg [SEQ_CNT_W-1:0] ovf;
  reg [SEQ_CNT_W-1:0] n_write;
  reg close_flag;

  always @* begin
    if (!next_open) begin
      n_start = {SEQ_CNT_W{1'b0}};
    end else if (seq_avail >= N_COMB[SEQ_CNT_W-1:0]) begin
      n_start = N_COMB[SEQ_CNT_W-1:0];
    end else begin
      n_start = seq_avail;
    end

    start_one = (n_start != 0);
    start_two = (n_start == N_COMB[SEQ_CNT_W-1:0]);
    for (entry = 0; entry < EVQ_DEPTH; entry = entry + 1) begin
      owns0 = evq_valid_reg[entry] && (seq_tag0 == evq_tag_reg[entry]);
      owns1 = evq_valid_reg[entry] && (seq_tag1 == evq_tag_reg[entry]);
      start_q[entry] = {{(SEQ_CNT_W - 1) {1'b0}}, start_one && owns0} +
          {{(SEQ_CNT_W - 1) {1'b0}}, start_two && owns1};
      arr_q[entry] = arr_match[entry] ? arr_n : {SEQ_CNT_W{1'b0}};
    end

    // the oldest event takes its last start and drops the rest
    closing = evq_valid_reg[evq_head_reg] && (evq_delay_reg[evq_head_reg] == 0);
    close_drop = {SEQ_CNT_W{1'b0}};
    if (closing) begin
      close_drop = {1'b0, evq_pend_reg[evq_head_reg]} + arr_q[evq_head_reg] - start_q[evq_head_reg];
    end

    // FIFO fill, arrivals beyond the depth overflow
    consumed = n_start + close_drop;
    fill = seq_avail - consumed;
    ovf = (fill > PENDING_DEPTH[SEQ_CNT_W-1:0]) ? fill - PENDING_DEPTH[SEQ_CNT_W-1:0] :
        {SEQ_CNT_W{1'b0}};
    n_write = arr_n - ovf;

    for (entry = 0; entry < EVQ_DEPTH; entry = entry + 1) begin
      ovf_q[entry] = arr_match[entry] ? ovf : {SEQ_CNT_W{1'b0}};
    end
    close_flag = evq_drop_reg[evq_head_reg] || (close_drop != 0) || (ovf_q[evq_head_reg] != 0);
  end

  // FIFO UPDATE
  wire [PEND_PTR_W-1:0] pend_wr_next1;
  wire [ SEQ_CNT_W-1:0] fill_kept;
  assign pend_wr_next1 = pend_wr_reg + 1'b1;
  assign fill_kept = fill - ovf;

  // the FIFO never holds more than PENDING_DEPTH jobs
  wire unused_fill;
  assign unused_fill = fill_kept[SEQ_CNT_W-1];

  always @(posedge clk) begin
    if (n_write != 0) begin
      pend_job_reg[pend_wr_reg*JOB_W+:JOB_W] <= arr_job0;
      pend_tag_reg[pend_wr_reg*TAG_W+:TAG_W] <= s_job_tag;
    end
    if (n_write == N_COMB[SEQ_CNT_W-1:0]) begin
      pend_job_reg[pend_wr_next1*JOB_W+:JOB_W] <= arr_job1;
      pend_tag_reg[pend_wr_next1*TAG_W+:TAG_W] <= s_job_tag;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_rd_reg <= {PEND_PTR_W{1'b0}};
      pend_wr_reg <= {PEND_PTR_W{1'b0}};
      pend_count_reg <= {PEND_CNT_W{1'b0}};
    end else begin
      pend_rd_reg <= pend_rd_reg + consumed[PEND_PTR_W-1:0];
      pend_wr_reg <= pend_wr_reg + n_write[PEND_PTR_W-1:0];
      pend_count_reg <= fill_kept[PEND_CNT_W-1:0];
    end
  end

  // EVENT QUEUE UPDATE
  wire evq_push;
  assign evq_push = s_jev_valid &&
      (!evq_valid_reg[evq_tail_reg] || (closing && (evq_tail_reg == evq_head_reg)));

  always @(posedge clk) begin
    if (!rst_n) begin
      evq_valid_reg <= {EVQ_DEPTH{1'b0}};
      evq_head_reg  <= {EVQ_PTR_W{1'b0}};
      evq_tail_reg  <= {EVQ_PTR_W{1'b0}};
      evq_drop_reg  <= {EVQ_DEPTH{1'b0}};
      for (queue = 0; queue < EVQ_DEPTH; queue = queue + 1) begin
        evq_tag_reg[queue]   <= {TAG_W{1'b0}};
        evq_flags_reg[queue] <= {EVF_W{1'b0}};
        evq_delay_reg[queue] <= {DELAY_W{1'b0}};
        evq_pend_reg[queue]  <= {PEND_CNT_W{1'b0}};
        evq_nfit_reg[queue]  <= {NFIT_W{1'b0}};
      end
    end else begin
      for (queue = 0; queue < EVQ_DEPTH; queue = queue + 1) begin
        if (evq_push && (queue[EVQ_PTR_W-1:0] == evq_tail_reg)) begin
          evq_valid_reg[queue] <= 1'b1;
          evq_tag_reg[queue]   <= s_jev_tag;
          evq_flags_reg[queue] <= s_jev_flags;
          evq_delay_reg[queue] <= CLOSE_DELAY[DELAY_W-1:0];
          evq_pend_reg[queue]  <= {PEND_CNT_W{1'b0}};
          evq_nfit_reg[queue]  <= {NFIT_W{1'b0}};
          evq_drop_reg[queue]  <= 1'b0;
        end else if (closing && (queue[EVQ_PTR_W-1:0] == evq_head_reg)) begin
          evq_valid_reg[queue] <= 1'b0;
        end else if (evq_valid_reg[queue]) begin
          if (evq_delay_reg[queue] != 0) begin
            evq_delay_reg[queue] <= evq_delay_reg[queue] - 1'b1;
          end
          evq_pend_reg[queue] <= evq_pend_reg[queue] + arr_q[queue][PEND_CNT_W-1:0] -
              ovf_q[queue][PEND_CNT_W-1:0] - start_q[queue][PEND_CNT_W-1:0];
          evq_nfit_reg[queue] <= evq_nfit_reg[queue] +
              {{(NFIT_W - SEQ_CNT_W) {1'b0}}, start_q[queue]};
          evq_drop_reg[queue] <= evq_drop_reg[queue] || (ovf_q[queue] != 0);
        end
      end
      evq_head_reg <= evq_head_reg + closing;
      evq_tail_reg <= evq_tail_reg + evq_push;
    end
  end

  // EVENT MARKER TO TRACK_SEL
  reg kev_valid_reg;
  reg [TAG_W-1:0] kev_tag_reg;
  reg [EVF_W-1:0] kev_flags_reg;
  reg [NFIT_W-1:0] kev_nfit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      kev_valid_reg <= 1'b0;
    end else begin
      kev_valid_reg <= closing;
    end
  end

  always @(posedge clk) begin
    if (closing) begin
      kev_tag_reg <= evq_tag_reg[evq_head_reg];
      kev_flags_reg <= evq_flags_reg[evq_head_reg] |
          ({{(EVF_W - 1) {1'b0}}, close_flag} << EVF_FIT_DROP_BIT);
      kev_nfit_reg  <= evq_nfit_reg[evq_head_reg] +
          {{(NFIT_W - SEQ_CNT_W) {1'b0}}, start_q[evq_head_reg]};
    end
  end

  assign m_kev_valid = kev_valid_reg;
  assign m_kev_tag   = kev_tag_reg;
  assign m_kev_flags = kev_flags_reg;
  assign m_kev_nfit  = kev_nfit_reg;

  // DROP STATISTICS
  // Up to PENDING_DEPTH jobs can be dropped at a close, so the pulses are
  // paid out two per cycle from a counter.
  reg [OWED_W-1:0] owed_reg;
  reg [1:0] drop_pulse_reg;
  wire [OWED_W-1:0] owed_sum;
  wire [OWED_W-1:0] owed_paid;

  assign owed_sum  = owed_reg + close_drop + ovf + arr_lost;
  assign owed_paid = (owed_sum >= N_COMB[OWED_W-1:0]) ? N_COMB[OWED_W-1:0] : owed_sum;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed_reg <= {OWED_W{1'b0}};
      drop_pulse_reg <= 2'b00;
    end else begin
      owed_reg <= owed_sum - owed_paid;
      drop_pulse_reg <= {owed_paid == N_COMB[OWED_W-1:0], owed_paid != 0};
    end
  end

  assign stat_fit_drop = drop_pulse_reg;

  // KALMAN CONSTANTS
  // K = max(KF_KR, KF_KR_MIN) and its reciprocal for the q/pT field follow
  // the register through a short pipeline. The engines round q/pT at the
  // fixed bit KR_TOP + 6, so -yK is scaled by 2^(KR_TOP - LK) here instead
  // of shifting every result by LK + 6.
  localparam integer L_W = $clog2(KF_S_W);
  localparam integer KR_TOP = HT_KR_W - 1;  // largest LK
  localparam integer NEG_YK_W = KF_RECIP_W + 1 + KR_TOP - $clog2(KF_KR_MIN);
  localparam [HT_KR_W-1:0] KR_MIN = KF_KR_MIN[HT_KR_W-1:0];
  localparam [HT_KR_W-1:0] KR_MAX = KF_KR_MAX[HT_KR_W-1:0];

  wire [HT_KR_W-1:0] kf_k_next;
  reg [HT_KR_W-1:0] kf_k_reg;
  wire [KF_RECIP_W-1:0] k_recip_y;
  wire [L_W-1:0] k_recip_l;
  wire [L_W-1:0] yk_shift;
  wire signed [NEG_YK_W-1:0] yk_scaled;
  reg signed [NEG_YK_W-1:0] neg_yk_reg;

  // The wide build also clamps K from above, so that the r-phi seed cannot
  // wrap whatever drives the register input.
  generate
    if (KR_MAX != {HT_KR_W{1'b1}}) begin : g_kr_max
      assign kf_k_next = (cfg_kf_kr < KR_MIN) ? KR_MIN : (cfg_kf_kr > KR_MAX) ? KR_MAX : cfg_kf_kr;
    end else begin : g_kr_full
      assign kf_k_next = (cfg_kf_kr < KR_MIN) ? KR_MIN : cfg_kf_kr;
    end
  endgenerate

  assign yk_shift  = KR_TOP[L_W-1:0] - k_recip_l;
  assign yk_scaled = $signed({{(NEG_YK_W - KF_RECIP_W) {1'b0}}, k_recip_y}) <<< yk_shift;

  always @(posedge clk) begin
    kf_k_reg   <= kf_k_next;
    neg_yk_reg <= -yk_scaled;
  end

  mtf_kf_recip u_k_recip (
      .clk     (clk),
      .in_value({{(KF_S_W - HT_KR_W) {1'b0}}, kf_k_reg}),
      .out_y   (k_recip_y),
      .out_l   (k_recip_l)
  );

  // DISPATCH
  // The starts of the next cycle are decoded per engine ahead of the start
  // flops. The engine start input drives its RAM write enables and ring
  // muxes, so it must leave no logic in front of the engine boundary.

  wire [N_COMB-1:0] start_lane;
  wire [N_ENGINE-1:0] eng_start_next;
  reg [N_ENGINE-1:0] eng_start_reg;
  wire [N_COMB*KF_OP0_W-1:0] st_op0;
  wire [N_COMB*KF_ROW_W-1:0] st_row;
  wire [N_COMB*KF_META_W-1:0] st_meta;
  wire [N_COMB*2*KF_XS_W-1:0] st_seed_x;

  assign start_lane = {n_start == N_COMB[SEQ_CNT_W-1:0], n_start != 0};

  generate
    for (gi = 0; gi < N_ENGINE; gi = gi + 1) begin : g_start
      localparam integer PAIR = gi / N_COMB;
      localparam integer LANE = gi % N_COMB;
      assign eng_start_next[gi] = start_lane[LANE] && (next_pair == PAIR[PAIR_W-1:0]);
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_start_reg <= {N_ENGINE{1'b0}};
    end else begin
      eng_start_reg <= eng_start_next;
    end
  end

  mtf_kf_prep u_prep0 (
      .clk        (clk),
      .load       (n_start != 0),
      .in_job     (seq_job0),
      .in_tag     (seq_tag0),
      .cfg_var_phi(cfg_var_phi),
      .cfg_var_z  (cfg_var_z),
      .cfg_ms     (cfg_ms),
      .kf_k       (kf_k_reg),
      .op0        (st_op0[0+:KF_OP0_W]),
      .row        (st_row[0+:KF_ROW_W]),
      .meta       (st_meta[0+:KF_META_W]),
      .seed_x     (st_seed_x[0+:2*KF_XS_W])
  );

  mtf_kf_prep u_prep1 (
      .clk        (clk),
      .load       (n_start == N_COMB[SEQ_CNT_W-1:0]),
      .in_job     (seq_job1),
      .in_tag     (seq_tag1),
      .cfg_var_phi(cfg_var_phi),
      .cfg_var_z  (cfg_var_z),
      .cfg_ms     (cfg_ms),
      .kf_k       (kf_k_reg),
      .op0        (st_op0[KF_OP0_W+:KF_OP0_W]),
      .row        (st_row[KF_ROW_W+:KF_ROW_W]),
      .meta       (st_meta[KF_META_W+:KF_META_W]),
      .seed_x     (st_seed_x[2*KF_XS_W+:2*KF_XS_W])
  );

  // ENGINES
  wire [N_ENGINE-1:0] eng_res_valid;
  wire [N_ENGINE*RES_W-1:0] eng_res_data;
  wire [N_ENGINE*TAG_W-1:0] eng_res_tag;

  generate
    for (gi = 0; gi < N_ENGINE; gi = gi + 1) begin : g_engine
      localparam integer LANE = gi % N_COMB;

      mtf_kf_engine u_engine (
          .clk       (clk),
          .rst_n     (rst_n),
          .ring_slot (cal_slot_reg),
          .start     (eng_start_reg[gi]),
          .start_op0 (st_op0[LANE*KF_OP0_W+:KF_OP0_W]),
          .start_row (st_row[LANE*KF_ROW_W+:KF_ROW_W]),
          .start_meta(st_meta[LANE*KF_META_W+:KF_META_W]),
          .seed_x    (st_seed_x[LANE*2*KF_XS_W+:2*KF_XS_W]),
          .neg_yk    (neg_yk_reg),
          .res_valid (eng_res_valid[gi]),
          .res_data  (eng_res_data[gi*RES_W+:RES_W]),
          .res_tag   (eng_res_tag[gi*TAG_W+:TAG_W])
      );
    end
  endgenerate

  // RESULT MERGE
  // Only the pair that the calendar started 96 cycles ago retires in a
  // cycle, engine 2o on result 0 and engine 2o + 1 on result 1.
  reg [N_COMB-1:0] merge_valid;
  reg [N_COMB*RES_W-1:0] merge_data;
  reg [N_COMB*TAG_W-1:0] merge_tag;
  reg merge_sat;
  integer e;

  always @* begin
    merge_valid = {N_COMB{1'b0}};
    merge_data  = {N_COMB * RES_W{1'b0}};
    merge_tag   = {N_COMB * TAG_W{1'b0}};
    for (e = 0; e < N_ENGINE; e = e + 1) begin
      if (eng_res_valid[e]) begin
        merge_valid[e%N_COMB] = 1'b1;
        merge_data[(e%N_COMB)*RES_W+:RES_W] = merge_data[(e%N_COMB)*RES_W+:RES_W] |
            eng_res_data[e*RES_W+:RES_W];
        merge_tag[(e%N_COMB)*TAG_W+:TAG_W] = merge_tag[(e%N_COMB)*TAG_W+:TAG_W] |
            eng_res_tag[e*TAG_W+:TAG_W];
      end
    end
    merge_sat = (merge_valid[0] && merge_data[TRK_SAT_BIT]) ||
        (merge_valid[1] && merge_data[RES_W+TRK_SAT_BIT]);
  end

  reg [N_COMB-1:0] res_valid_reg;
  reg [N_COMB*RES_W-1:0] res_data_reg;
  reg [N_COMB*TAG_W-1:0] res_tag_reg;
  reg sat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      res_valid_reg <= {N_COMB{1'b0}};
      sat_reg <= 1'b0;
    end else begin
      res_valid_reg <= merge_valid;
      sat_reg <= merge_sat;
    end
  end

  always @(posedge clk) begin
    res_data_reg <= merge_data;
    res_tag_reg  <= merge_tag;
  end

  assign m_res_valid = res_valid_reg;
  assign m_res_data = res_data_reg;
  assign m_res_tag = res_tag_reg;
  assign stat_sat = sat_reg;

endmodule
