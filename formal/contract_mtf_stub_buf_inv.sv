// Induction invariants of the mtf_stub_buf contract proof: bank states, ages and tags follow the start history.

module mtf_stub_buf_contract_inv (
    clk,
    rst_n,
    started,
    since,
    latest_tag,
    start_hist,
    tag_hist,
    rec_started,
    rec_tag,
    rp_started,
    rp_tag,
    held_event_id,
    held_bunch_id,
    fill_active,
    fill_bank,
    read_active,
    read_bank,
    read_slot,
    next_bank,
    bank_state0,
    bank_state1,
    bank_state2,
    bank_age0,
    bank_age1,
    bank_age2,
    bank_tag0,
    bank_tag1,
    bank_tag2,
    sum_stage,
    close_tag_held,
    close_event_held,
    close_bunch_held
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 8;
  localparam integer N_BANK = 3;
  localparam integer BANK_W = 2;
  localparam integer DUT_AGE_W = $clog2(T_REPLAY + N_STUB + 1);
  localparam integer HIST = T_REPLAY + N_STUB;
  localparam integer WAIT_FIRST = T_STUB_CLOSE + 1;  // bank ages of each state
  localparam integer WAIT_LAST = T_REPLAY - 2;
  localparam integer REPLAY_FIRST = T_REPLAY - 1;
  localparam integer REPLAY_LAST = T_REPLAY + N_STUB - 2;
  localparam integer FLIGHT_W = 2;
  localparam [1:0] BANK_FREE = 2'd0;
  localparam [1:0] BANK_FILL = 2'd1;
  localparam [1:0] BANK_WAIT = 2'd2;
  localparam [1:0] BANK_REPLAY = 2'd3;

  input logic clk;
  input logic rst_n;
  input logic started;
  input logic [AGE_W-1:0] since;
  input logic [TAG_W-1:0] latest_tag;
  input logic [HIST:1] start_hist;
  input logic [HIST:1][TAG_W-1:0] tag_hist;
  input logic rec_started;
  input logic [TAG_W-1:0] rec_tag;
  input logic rp_started;
  input logic [TAG_W-1:0] rp_tag;
  input logic [EVENT_ID_W-1:0] held_event_id;
  input logic [BUNCH_ID_W-1:0] held_bunch_id;
  input logic fill_active;
  input logic [BANK_W-1:0] fill_bank;
  input logic read_active;
  input logic [BANK_W-1:0] read_bank;
  input logic [SLOT_W-1:0] read_slot;
  input logic [BANK_W-1:0] next_bank;
  input logic [1:0] bank_state0;
  input logic [1:0] bank_state1;
  input logic [1:0] bank_state2;
  input logic [DUT_AGE_W-1:0] bank_age0;
  input logic [DUT_AGE_W-1:0] bank_age1;
  input logic [DUT_AGE_W-1:0] bank_age2;
  input logic [TAG_W-1:0] bank_tag0;
  input logic [TAG_W-1:0] bank_tag1;
  input logic [TAG_W-1:0] bank_tag2;
  input logic sum_stage;
  input logic [TAG_W-1:0] close_tag_held;
  input logic [EVENT_ID_W-1:0] close_event_held;
  input logic [BUNCH_ID_W-1:0] close_bunch_held;

  logic [1:0] bank_state[N_BANK];
  logic [DUT_AGE_W-1:0] bank_age[N_BANK];
  logic [TAG_W-1:0] bank_tag[N_BANK];

  assign bank_state = '{bank_state0, bank_state1, bank_state2};
  assign bank_age = '{bank_age0, bank_age1, bank_age2};
  assign bank_tag = '{bank_tag0, bank_tag1, bank_tag2};

  // STARTS IN FLIGHT
  logic [FLIGHT_W-1:0] newer[HIST+2];  // starts younger than each age

  always_comb begin
    newer[1] = '0;
    for (int age = 1; age <= HIST; age++) newer[age+1] = newer[age] + FLIGHT_W'(start_hist[age]);
  end

  // EVENT LEVEL
  always_comb begin
    if (rst_n) begin
      inv_pointers : assert (next_bank < BANK_W'(N_BANK) && fill_bank < BANK_W'(N_BANK) &&
                             read_bank < BANK_W'(N_BANK));
      inv_idle : assert (started || (!fill_active && !read_active && bank_state[0] == BANK_FREE &&
                                     bank_state[1] == BANK_FREE && bank_state[2] == BANK_FREE));
      inv_none : assert (started ? since != '0 : start_hist == '0);
      inv_fill_owns : assert (!fill_active || bank_state[fill_bank] == BANK_FILL);
      inv_read_owns : assert (!read_active || bank_state[read_bank] == BANK_REPLAY);
      inv_sum_stage : assert (sum_stage == start_hist[T_RECORD-1]);
      inv_latest : assert (!(started && since <= AGE_W'(HIST)) ||
                           (start_hist[since] && tag_hist[since] == latest_tag));
      inv_rec_order : assert (started ? latest_tag == (rec_started ? rec_tag : '1) +
                                       TAG_W'(newer[T_RECORD+1]) : !rec_started);
      inv_rp_order : assert (started ? latest_tag == (rp_started ? rp_tag : '1) +
                                      TAG_W'(newer[T_REPLAY+1]) : !rp_started);
    end
  end

  // BANKS
  // Bank k back is the bank of the k-th latest start.
  for (genvar back = 1; back <= N_BANK; back++) begin : g_back
    logic [BANK_W-1:0] bank;
    logic busy;
    logic [AGE_W:0] age;

    assign bank = BANK_W'((int'(next_bank) + N_BANK - back) % N_BANK);
    assign busy = bank_state[bank] != BANK_FREE;
    assign age  = (AGE_W + 1)'(bank_age[bank]);

    always_comb begin
      if (rst_n) begin
        inv_busy_age : assert (!busy || (started && age >= (AGE_W + 1)'(since) +
                                         (AGE_W + 1)'((back - 1) * EVENT_PERIOD)));
      end
    end
    if (back == 1) begin : g_latest
      always_comb begin
        if (rst_n) begin
          inv_latest_bank : assert (!started || since > AGE_W'(REPLAY_LAST) ||
                                    (busy && age == (AGE_W + 1)'(since)));
          inv_fill : assert (fill_active == (started && busy && bank_state[bank] == BANK_FILL) &&
                             (!fill_active || fill_bank == bank));
        end
      end
    end
  end

  for (genvar bank = 0; bank < N_BANK; bank++) begin : g_bank
    always_comb begin
      if (rst_n) begin
        inv_fill_age : assert (bank_state[bank] != BANK_FILL ||
            (bank_age[bank] >= DUT_AGE_W'(1) && bank_age[bank] <= DUT_AGE_W'(T_STUB_CLOSE)));
        inv_wait_age : assert (bank_state[bank] != BANK_WAIT ||
            (bank_age[bank] >= DUT_AGE_W'(WAIT_FIRST) && bank_age[bank] <= DUT_AGE_W'(WAIT_LAST)));
        inv_replay_age : assert (bank_state[bank] != BANK_REPLAY ||
            (bank_age[bank] >= DUT_AGE_W'(REPLAY_FIRST) &&
             bank_age[bank] <= DUT_AGE_W'(REPLAY_LAST)));
        inv_replay_read : assert (bank_state[bank] != BANK_REPLAY ||
            (read_active && read_bank == BANK_W'(bank) &&
             read_slot == SLOT_W'(bank_age[bank] - DUT_AGE_W'(REPLAY_FIRST))));
        inv_busy_start : assert (bank_state[bank] == BANK_FREE ||
            (start_hist[bank_age[bank]] && bank_tag[bank] == tag_hist[bank_age[bank]]));
      end
    end
  end

  // HISTORY
  for (genvar age = 1; age <= HIST; age++) begin : g_hist
    always_comb begin
      if (rst_n) begin
        inv_since : assert (!start_hist[age] || (started && since <= AGE_W'(age)));
        inv_tag : assert (!start_hist[age] || tag_hist[age] == latest_tag - TAG_W'(newer[age]));
      end
    end
    for (genvar later = age + 1; later <= HIST && later < age + EVENT_PERIOD; later++) begin : g_apart
      always_comb begin
        if (rst_n) inv_apart : assert (!(start_hist[age] && start_hist[later]));
      end
    end
    if (age <= REPLAY_LAST) begin : g_busy
      always_comb begin
        if (rst_n) begin
          inv_hist_bank : assert (!start_hist[age] ||
              (bank_state[0] != BANK_FREE && bank_age[0] == DUT_AGE_W'(age)) ||
              (bank_state[1] != BANK_FREE && bank_age[1] == DUT_AGE_W'(age)) ||
              (bank_state[2] != BANK_FREE && bank_age[2] == DUT_AGE_W'(age)));
        end
      end
    end
    if (age >= T_CLOSE && age < T_RECORD) begin : g_close
      always_comb begin
        if (rst_n) begin
          inv_close : assert (!start_hist[age] || (close_tag_held == tag_hist[age] &&
              close_event_held == held_event_id && close_bunch_held == held_bunch_id));
        end
      end
    end
  end

endmodule
