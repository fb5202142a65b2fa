// Formal wrapper for mtf_stub_buf: bank ownership, replay schedule and stored stubs.

module stub_buf_banks_prop (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_stub,
    s_fs_start,
    s_fs_tag,
    s_fs_drop,
    close_valid,
    close_tag,
    close_status,
    close_event_id,
    close_bunch_id,
    pick,
    watch_lane,
    watch_slot
);

  `include "mtf_defs.vh"

  localparam integer N_BANK = 3;
  localparam integer BANK_W = 2;
  localparam integer ADDR_W = BANK_W + SLOT_W;
  localparam integer AGE_W = 8;
  localparam integer DUT_AGE_W = $clog2(T_REPLAY + N_STUB + 1);
  localparam integer HIST = T_REPLAY + N_STUB;
  localparam integer REPLAY_END = T_REPLAY + N_STUB - 1;  // last replay cycle at the port
  localparam integer WAIT_FIRST = T_STUB_CLOSE + 1;  // bank ages of each state
  localparam integer WAIT_LAST = T_REPLAY - 2;
  localparam integer REPLAY_FIRST = T_REPLAY - 1;
  localparam integer REPLAY_LAST = T_REPLAY + N_STUB - 2;
  localparam [1:0] BANK_FREE = 2'd0;
  localparam [1:0] BANK_FILL = 2'd1;
  localparam [1:0] BANK_WAIT = 2'd2;
  localparam [1:0] BANK_REPLAY = 2'd3;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_fs_valid;
  input logic [N_LANE*FSTUB_W-1:0] s_fs_stub;
  input logic s_fs_start;
  input logic [TAG_W-1:0] s_fs_tag;
  input logic [N_LANE-1:0] s_fs_drop;
  input logic close_valid;
  input logic [TAG_W-1:0] close_tag;
  input logic [N_LANE*LSTAT_W-1:0] close_status;
  input logic [EVENT_ID_W-1:0] close_event_id;
  input logic [BUNCH_ID_W-1:0] close_bunch_id;
  input logic pick;  // selects the tracked event
  input logic [LANE_W-1:0] watch_lane;  // lane and slot of the tracked stub
  input logic [SLOT_W-1:0] watch_slot;

  logic m_good_valid;
  logic [TAG_W-1:0] m_good_tag;
  logic [N_LANE-1:0] m_good_mask;
  logic m_rec_valid;
  logic [TAG_W-1:0] m_rec_tag;
  logic [EVENT_ID_W-1:0] m_rec_event_id;
  logic [BUNCH_ID_W-1:0] m_rec_bunch_id;
  logic [N_LANE*LSTAT_W-1:0] m_rec_status;
  logic [NSTUBS_W-1:0] m_rec_n_stubs;
  logic [CNT8_W-1:0] m_rec_n_drop;
  logic [CNT8_W-1:0] m_rec_n_ovl;
  logic [N_LANE-1:0] m_rp_valid;
  logic [N_LANE*FSTUB_W-1:0] m_rp_stub;
  logic [SLOT_W-1:0] m_rp_slot;
  logic m_rp_start;
  logic [TAG_W-1:0] m_rp_tag;

  mtf_stub_buf u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_fs_valid    (s_fs_valid),
      .s_fs_stub     (s_fs_stub),
      .s_fs_start    (s_fs_start),
      .s_fs_tag      (s_fs_tag),
      .s_fs_drop     (s_fs_drop),
      .close_valid   (close_valid),
      .close_tag     (close_tag),
      .close_status  (close_status),
      .close_event_id(close_event_id),
      .close_bunch_id(close_bunch_id),
      .m_good_valid  (m_good_valid),
      .m_good_tag    (m_good_tag),
      .m_good_mask   (m_good_mask),
      .m_rec_valid   (m_rec_valid),
      .m_rec_tag     (m_rec_tag),
      .m_rec_event_id(m_rec_event_id),
      .m_rec_bunch_id(m_rec_bunch_id),
      .m_rec_status  (m_rec_status),
      .m_rec_n_stubs (m_rec_n_stubs),
      .m_rec_n_drop  (m_rec_n_drop),
      .m_rec_n_ovl   (m_rec_n_ovl),
      .m_rp_valid    (m_rp_valid),
      .m_rp_stub     (m_rp_stub),
      .m_rp_slot     (m_rp_slot),
      .m_rp_start    (m_rp_start),
      .m_rp_tag      (m_rp_tag)
  );

  // INTERNAL STATE
  // The k-induction needs the bank states, ages, tags, counts and good lanes,
  // the commit flags, the fill and replay pointers, the record pipeline and the lane RAM words
  // of mtf_stub_buf.
  logic fill_active;
  logic [BANK_W-1:0] fill_bank;
  logic read_active;
  logic [BANK_W-1:0] read_bank;
  logic [SLOT_W-1:0] read_slot;
  logic [BANK_W-1:0] next_bank;
  logic [1:0] bank_state[N_BANK];
  logic [DUT_AGE_W-1:0] bank_age[N_BANK];
  logic [TAG_W-1:0] bank_tag[N_BANK];
  logic [N_LANE-1:0] bank_good[N_BANK];
  logic [N_BANK-1:0] bank_committed;
  logic [COUNT_W-1:0] bank_count[N_BANK][N_LANE];
  logic [FSTUB_W-1:0] ram_word[N_LANE][N_BANK*N_STUB];
  logic sum_stage;
  logic [TAG_W-1:0] close_tag_held;
  logic [NSTUBS_W-1:0] pair_total;

  assign fill_active = u_dut.fill_active_reg;
  assign fill_bank = u_dut.fill_bank_reg;
  assign read_active = u_dut.read_active_reg;
  assign read_bank = u_dut.read_bank_reg;
  assign read_slot = u_dut.read_slot_reg;
  assign next_bank = u_dut.next_bank_reg;
  assign sum_stage = u_dut.sum_stage_reg;
  assign close_tag_held = u_dut.close_tag_reg;
  assign bank_committed = u_dut.bank_committed_reg;

  for (genvar bank = 0; bank < N_BANK; bank++) begin : g_bank_state
    assign bank_state[bank] = u_dut.bank_state_reg[bank];
    assign bank_age[bank]   = u_dut.bank_age_reg[bank];
    assign bank_tag[bank]   = u_dut.bank_tag_reg[bank];
    assign bank_good[bank]  = u_dut.bank_good_reg[bank];
    for (genvar lane = 0; lane < N_LANE; lane++) begin : g_lane
      assign bank_count[bank][lane] = u_dut.bank_count_reg[bank*N_LANE+lane];
    end
  end

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_ram_word
    for (genvar word = 0; word < N_BANK * N_STUB; word++) begin : g_word
      assign ram_word[lane][word] = u_dut.g_lane[lane].u_ram.g_flops.mem[word];
    end
  end

  always_comb begin
    pair_total = '0;
    for (int layer = 0; layer < N_LAYER; layer++) begin
      pair_total = pair_total + NSTUBS_W'(u_dut.pair_count_reg[layer]);
    end
  end

  // RESET
  // The unit starts from arbitrary flop values and is reset in the first cycle.
  logic init_reg = 1'b1;

  always_ff @(posedge clk) init_reg <= 1'b0;

  always_comb begin
    if (init_reg) assume (!rst_n);
  end

  // INPUT SCHEDULE
  // Starts at least a slot apart, stubs inside the stub window and the close
  // of the latest start at S_F + T_CLOSE - 1 with its tag.
  logic started_reg;
  logic [AGE_W-1:0] since_start_reg;
  logic [TAG_W-1:0] start_tag_reg;
  logic [HIST:1] start_hist_reg;  // bit k: a start k cycles ago
  logic [AGE_W-1:0] offset;

  assign offset = s_fs_start ? '0 : since_start_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_reg <= 1'b0;
      since_start_reg <= '0;
      start_hist_reg <= '0;
    end else begin
      start_hist_reg <= {start_hist_reg[HIST-1:1], s_fs_start};
      if (s_fs_start) begin
        started_reg <= 1'b1;
        since_start_reg <= AGE_W'(1);
        start_tag_reg <= s_fs_tag;
      end else if (since_start_reg != '1) begin
        since_start_reg <= since_start_reg + 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(s_fs_start && started_reg && since_start_reg < AGE_W'(EVENT_PERIOD)));
      assume (s_fs_valid == '0 || ((s_fs_start || started_reg) && offset <= AGE_W'(T_STUB_CLOSE)));
      assume (close_valid == (started_reg && !s_fs_start && since_start_reg == AGE_W'(T_CLOSE - 1)));
      assume (!close_valid || close_tag == start_tag_reg);
    end
  end

  // TRACKED EVENT
  // The solver picks one event by pick at its start. Its stubs are counted per
  // lane, and the stub at watch_lane and watch_slot is kept to compare with
  // the replay. The RAM stores every bit of a stub alike, so the comparison
  // covers the two lowest bits, the window-valid bit and the overlap bit,
  // which keeps the other RAM bits out of the proof.
  logic [LANE_W-1:0] watch_lane_reg;
  logic [SLOT_W-1:0] watch_slot_reg;

  always_ff @(posedge clk) begin
    watch_lane_reg <= watch_lane;
    watch_slot_reg <= watch_slot;
  end

  always_comb begin
    assume (watch_lane < LANE_W'(N_LANE));
    if (!init_reg) assume (watch_lane == watch_lane_reg && watch_slot == watch_slot_reg);
  end

  function automatic logic [3:0] checked_bits(input logic [FSTUB_W-1:0] stub);
    return {stub[FS_WIN_VALID_BIT], stub[FS_OVL_BIT], stub[1:0]};
  endfunction

  logic track_reg;
  logic tracked_reg;
  logic [AGE_W-1:0] age_reg;
  logic [TAG_W-1:0] tag_reg;
  logic [BANK_W-1:0] bank_reg;  // bank taken by the tracked event
  logic [COUNT_W-1:0] count_reg[N_LANE];
  logic [N_LANE-1:0] good_reg;
  logic [3:0] data_reg;
  logic take;
  logic in_window;
  logic [COUNT_W-1:0] count_now[N_LANE];
  logic [3:0] watch_bits;
  logic [3:0] replay_bits;
  logic [3:0] stored_bits;

  assign take = s_fs_start && pick && !track_reg && !tracked_reg;
  assign in_window = take || (track_reg && age_reg <= AGE_W'(T_STUB_CLOSE));

  always_comb begin
    watch_bits  = '0;
    replay_bits = '0;
    stored_bits = '0;
    for (int lane = 0; lane < N_LANE; lane++) begin
      count_now[lane] = take ? '0 : count_reg[lane];
      if (watch_lane == LANE_W'(lane)) begin
        watch_bits  = checked_bits(s_fs_stub[lane*FSTUB_W+:FSTUB_W]);
        replay_bits = checked_bits(m_rp_stub[lane*FSTUB_W+:FSTUB_W]);
        for (int word = 0; word < N_BANK * N_STUB; word++) begin
          if ({bank_reg, watch_slot} == ADDR_W'(word)) begin
            stored_bits = checked_bits(ram_word[lane][word]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_reg <= 1'b0;
      tracked_reg <= 1'b0;
      age_reg <= '0;
    end else begin
      if (take) begin
        track_reg <= 1'b1;
        tracked_reg <= 1'b1;
        age_reg <= AGE_W'(1);
        tag_reg <= s_fs_tag;
        bank_reg <= next_bank;
      end else if (track_reg) begin
        age_reg <= age_reg + 1'b1;
        if (age_reg == AGE_W'(REPLAY_END)) track_reg <= 1'b0;
      end
      if (in_window) begin
        for (int lane = 0; lane < N_LANE; lane++) begin
          if (s_fs_valid[lane] && count_now[lane] != COUNT_W'(N_STUB)) begin
            count_reg[lane] <= count_now[lane] + 1'b1;
          end else begin
            count_reg[lane] <= count_now[lane];
          end
        end
        if (s_fs_valid[watch_lane] && count_now[watch_lane] == COUNT_W'(watch_slot)) begin
          data_reg <= watch_bits;
        end
      end
      if (track_reg && close_valid && age_reg == AGE_W'(T_CLOSE - 1)) begin
        for (int lane = 0; lane < N_LANE; lane++) begin
          good_reg[lane] <= close_status[lane*LSTAT_W+:LSTAT_W] == LSTAT_OK;
        end
      end
    end
  end

  logic [NSTUBS_W-1:0] good_total;
  logic at_good;
  logic at_record;
  logic at_replay;
  logic at_watch;
  logic watch_written;
  logic watch_stored;

  always_comb begin
    good_total = '0;
    for (int lane = 0; lane < N_LANE; lane++) begin
      if (good_reg[lane]) good_total = good_total + NSTUBS_W'(count_reg[lane]);
    end
  end

  assign at_good = track_reg && age_reg == AGE_W'(T_CLOSE);
  assign at_record = track_reg && age_reg == AGE_W'(T_RECORD);
  assign at_replay = track_reg && age_reg >= AGE_W'(T_REPLAY) && age_reg <= AGE_W'(REPLAY_END);
  assign at_watch = track_reg && age_reg == AGE_W'(T_REPLAY) + AGE_W'(watch_slot);
  assign watch_written = count_reg[watch_lane] > COUNT_W'(watch_slot);
  assign watch_stored = good_reg[watch_lane] && watch_written;

  // BANK OWNERSHIP
  fill_not_replayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fill_active && read_active && fill_bank == read_bank));
  start_not_replayed :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_fs_start && read_active && next_bank == read_bank));
  start_not_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(s_fs_start && fill_active && next_bank == fill_bank));
  start_takes_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      !s_fs_start || bank_state[next_bank] == BANK_FREE);
  fill_owns_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fill_active || bank_state[fill_bank] == BANK_FILL);
  read_owns_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !read_active || bank_state[read_bank] == BANK_REPLAY);

  // RAM PORTS
  // A lane RAM is never written in the bank it is reading.
  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_ram
    logic we;
    logic re;
    logic [ADDR_W-1:0] waddr;
    logic [ADDR_W-1:0] raddr;

    assign we = u_dut.g_lane[lane].u_ram.we;
    assign re = u_dut.g_lane[lane].u_ram.re;
    assign waddr = u_dut.g_lane[lane].u_ram.waddr;
    assign raddr = u_dut.g_lane[lane].u_ram.raddr;

    ram_bank_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(we && re && waddr[ADDR_W-1-:BANK_W] == raddr[ADDR_W-1-:BANK_W]));
  end

  // EVENT OUTPUTS, EXACTLY ONCE AND ON TIME
  good_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_good_valid == start_hist_reg[T_CLOSE]);
  record_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid == start_hist_reg[T_RECORD]);
  replay_once :
  assert property (@(posedge clk) disable iff (!rst_n) m_rp_start == start_hist_reg[T_REPLAY]);
  replay_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rp_valid == '0 || start_hist_reg[REPLAY_END:T_REPLAY] != '0);

  // TRACKED EVENT OUTPUTS
  good_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !at_good || m_good_tag == tag_reg);
  good_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !at_good || m_good_mask == good_reg);
  record_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !at_record || m_rec_tag == tag_reg);
  record_count :
  assert property (@(posedge clk) disable iff (!rst_n) !at_record || m_rec_n_stubs == good_total);
  replay_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(at_replay && m_rp_start) || m_rp_tag == tag_reg);
  replay_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !at_replay || m_rp_valid == '0 || m_rp_slot == SLOT_W'(age_reg - AGE_W'(T_REPLAY)));
  replay_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !at_watch || m_rp_valid[watch_lane] == watch_stored);
  replay_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(at_watch && watch_stored) || replay_bits == data_reg);

  // INDUCTION INVARIANTS
  // These make the properties above k-inductive. Bank k back is the bank of
  // the k-th latest start: it is busy only while that start is at most
  // REPLAY_LAST cycles old, and then it is at least k - 1 slots older than the
  // latest start.
  inv_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_bank < BANK_W'(N_BANK) && fill_bank < BANK_W'(N_BANK) && read_bank < BANK_W'(N_BANK));
  inv_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      started_reg || (!fill_active && !read_active && bank_state[0] == BANK_FREE &&
                      bank_state[1] == BANK_FREE && bank_state[2] == BANK_FREE));
  inv_since_start :
  assert property (@(posedge clk) disable iff (!rst_n) !started_reg || since_start_reg != '0);
  inv_sum_stage :
  assert property (@(posedge clk) disable iff (!rst_n) sum_stage == start_hist_reg[T_RECORD-1]);

  for (genvar back = 1; back <= N_BANK; back++) begin : g_back
    logic [BANK_W-1:0] bank;
    logic busy;
    logic [AGE_W:0] age;

    assign bank = BANK_W'((int'(next_bank) + N_BANK - back) % N_BANK);
    assign busy = bank_state[bank] != BANK_FREE;
    assign age  = (AGE_W + 1)'(bank_age[bank]);

    inv_busy_age :
    assert property (@(posedge clk) disable iff (!rst_n)
        !busy || (started_reg && age >= (AGE_W + 1)'(since_start_reg) +
                  (AGE_W + 1)'((back - 1) * EVENT_PERIOD)));
    if (back == 1) begin : g_latest
      inv_latest :
      assert property (@(posedge clk) disable iff (!rst_n)
          !started_reg || since_start_reg > AGE_W'(REPLAY_LAST) ||
          (busy && age == (AGE_W + 1)'(since_start_reg)));
      inv_fill :
      assert property (@(posedge clk) disable iff (!rst_n)
          fill_active == (started_reg && busy && bank_state[bank] == BANK_FILL) &&
          (!fill_active || fill_bank == bank));
    end
  end

  for (genvar bank = 0; bank < N_BANK; bank++) begin : g_bank
    inv_fill_age :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[bank] != BANK_FILL ||
        (bank_age[bank] >= DUT_AGE_W'(1) && bank_age[bank] <= DUT_AGE_W'(T_STUB_CLOSE)));
    inv_wait_age :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[bank] != BANK_WAIT ||
        (bank_age[bank] >= DUT_AGE_W'(WAIT_FIRST) && bank_age[bank] <= DUT_AGE_W'(WAIT_LAST)));
    inv_replay_age :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[bank] != BANK_REPLAY ||
        (bank_age[bank] >= DUT_AGE_W'(REPLAY_FIRST) && bank_age[bank] <= DUT_AGE_W'(REPLAY_LAST)));
    inv_replay_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[bank] != BANK_REPLAY || (read_active && read_bank == BANK_W'(bank) &&
        read_slot == SLOT_W'(bank_age[bank] - DUT_AGE_W'(REPLAY_FIRST))));
    inv_busy_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[bank] == BANK_FREE || start_hist_reg[bank_age[bank]]);
  end

  for (genvar age = 1; age <= HIST; age++) begin : g_hist
    inv_hist_since :
    assert property (@(posedge clk) disable iff (!rst_n)
        !start_hist_reg[age] || (started_reg && since_start_reg <= AGE_W'(age)));
    if (age <= REPLAY_LAST) begin : g_busy
      inv_hist_bank :
      assert property (@(posedge clk) disable iff (!rst_n)
          !start_hist_reg[age] ||
          (bank_state[0] != BANK_FREE && bank_age[0] == DUT_AGE_W'(age)) ||
          (bank_state[1] != BANK_FREE && bank_age[1] == DUT_AGE_W'(age)) ||
          (bank_state[2] != BANK_FREE && bank_age[2] == DUT_AGE_W'(age)));
    end
  end

  inv_track_age :
  assert property (@(posedge clk) disable iff (!rst_n)
      !track_reg || (tracked_reg && started_reg && age_reg >= AGE_W'(1) &&
                     age_reg <= AGE_W'(REPLAY_END) && since_start_reg <= age_reg));
  inv_track_latest :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && age_reg < AGE_W'(EVENT_PERIOD)) ||
      (since_start_reg == age_reg && start_tag_reg == tag_reg));
  inv_track_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && age_reg <= AGE_W'(REPLAY_LAST)) ||
      (bank_reg < BANK_W'(N_BANK) && bank_state[bank_reg] != BANK_FREE &&
       bank_age[bank_reg] == DUT_AGE_W'(age_reg) && bank_tag[bank_reg] == tag_reg));
  inv_track_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && age_reg >= AGE_W'(T_CLOSE) && age_reg < AGE_W'(T_RECORD)) ||
      close_tag_held == tag_reg);
  inv_track_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && age_reg >= AGE_W'(T_CLOSE)) || (bank_good[bank_reg] == good_reg &&
      (bank_committed[bank_reg] || age_reg > AGE_W'(REPLAY_LAST))));
  inv_track_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && age_reg == AGE_W'(T_RECORD - 1)) || pair_total == good_total);
  inv_track_ram :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(track_reg && watch_written) || stored_bits == data_reg);

  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_track_count
    inv_track_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        !track_reg || bank_count[bank_reg][lane] == count_reg[lane]);
    for (genvar bank = 0; bank < N_BANK; bank++) begin : g_bank
      inv_count_max :
      assert property (@(posedge clk) disable iff (!rst_n)
          bank_count[bank][lane] <= COUNT_W'(N_STUB));
    end
  end

endmodule
