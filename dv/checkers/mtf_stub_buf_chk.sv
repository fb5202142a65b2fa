// Bound assertions for the stub buffer: bank ownership, fill limits, schedule and tag order.

module mtf_stub_buf_chk (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_start,
    s_fs_tag,
    close_valid,
    close_tag,
    bank_state_reg,
    bank_tag_reg,
    bank_committed_reg,
    next_bank_reg,
    fill_bank_reg,
    fill_active_reg,
    read_active_reg,
    read_bank_reg,
    write_slot,
    m_good_valid,
    m_good_tag,
    m_rec_valid,
    m_rec_tag,
    m_rp_valid,
    m_rp_slot,
    m_rp_start,
    m_rp_tag
);

  `include "mtf_defs.vh"

  localparam integer N_BANK = 3;
  localparam integer BANK_W = 2;
  localparam logic [1:0] BANK_FREE = 2'd0;
  localparam logic [1:0] BANK_FILL = 2'd1;
  localparam logic [1:0] BANK_WAIT = 2'd2;
  localparam logic [1:0] BANK_REPLAY = 2'd3;
  localparam integer HIST = T_REPLAY;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_fs_valid;
  input logic s_fs_start;
  input logic [TAG_W-1:0] s_fs_tag;
  input logic close_valid;
  input logic [TAG_W-1:0] close_tag;
  input logic [1:0] bank_state_reg[N_BANK];
  input logic [TAG_W-1:0] bank_tag_reg[N_BANK];
  input logic [N_BANK-1:0] bank_committed_reg;
  input logic [BANK_W-1:0] next_bank_reg;
  input logic [BANK_W-1:0] fill_bank_reg;
  input logic fill_active_reg;
  input logic read_active_reg;
  input logic [BANK_W-1:0] read_bank_reg;
  input logic [COUNT_W-1:0] write_slot[N_LANE];
  input logic m_good_valid;
  input logic [TAG_W-1:0] m_good_tag;
  input logic m_rec_valid;
  input logic [TAG_W-1:0] m_rec_tag;
  input logic [N_LANE-1:0] m_rp_valid;
  input logic [SLOT_W-1:0] m_rp_slot;
  input logic m_rp_start;
  input logic [TAG_W-1:0] m_rp_tag;

  // EVENT HISTORY
  logic [TAG_W-1:0] good_count;
  logic [TAG_W-1:0] rec_count;
  logic [TAG_W-1:0] replay_count;
  logic [TAG_W-1:0] last_start_tag;
  logic started;
  int since_start;
  int since_replay;
  logic [HIST-1:0] start_hist;  // bit n: start n + 1 cycles ago

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_hist <= '0;
      good_count <= '0;
      rec_count <= '0;
      replay_count <= '0;
      started <= 1'b0;
      since_start <= 0;
      since_replay <= N_STUB;
    end else begin
      start_hist <= {start_hist[HIST-2:0], s_fs_start};
      if (m_good_valid) good_count <= good_count + 1'b1;
      if (m_rec_valid) rec_count <= rec_count + 1'b1;
      if (m_rp_start) replay_count <= replay_count + 1'b1;
      if (s_fs_start) begin
        started <= 1'b1;
        last_start_tag <= s_fs_tag;
        since_start <= 1;
      end else if (since_start < 4 * EVENT_PERIOD) begin
        since_start <= since_start + 1;
      end
      if (m_rp_start) since_replay <= 1;
      else if (since_replay < N_STUB) since_replay <= since_replay + 1;
    end
  end

  // BANK OWNERSHIP
  fill_takes_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start |-> bank_state_reg[next_bank_reg] == BANK_FREE)
  else $error("fill takes bank %0d in state %0d", next_bank_reg, bank_state_reg[next_bank_reg]);

  replay_reads_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_active_reg |-> bank_state_reg[read_bank_reg] == BANK_REPLAY &&
          bank_committed_reg[read_bank_reg])
  else $error("replay reads bank %0d in state %0d", read_bank_reg, bank_state_reg[read_bank_reg]);

  fill_owns_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_active_reg |-> bank_state_reg[fill_bank_reg] == BANK_FILL)
  else $error("filling bank %0d is not in fill", fill_bank_reg);

  stubs_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) (|s_fs_valid) |-> s_fs_start || fill_active_reg)
  else $error("formatted stub outside a fill");

  close_matches_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> fill_active_reg && close_tag == bank_tag_reg[fill_bank_reg])
  else $error("close tag %0d does not match the filling event", close_tag);

  next_bank_range :
  assert property (@(posedge clk) disable iff (!rst_n) next_bank_reg < BANK_W'(N_BANK))
  else $error("next bank %0d", next_bank_reg);

  for (genvar bank = 0; bank < N_BANK; bank++) begin : gen_bank
    wire  [1:0] state = bank_state_reg[bank];
    logic [1:0] last_state;

    always_ff @(posedge clk) last_state <= state;

    bank_sequence :
    assert property (@(posedge clk) disable iff (!rst_n)
        state != last_state |-> state == last_state + 2'd1)
    else $error("bank %0d went from state %0d to %0d", bank, last_state, state);
  end

  for (genvar lane = 0; lane < N_LANE; lane++) begin : gen_lane
    slot_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_fs_valid[lane] && (s_fs_start || fill_active_reg) |-> write_slot[lane] < COUNT_W'(N_STUB))
    else $error("lane %0d brought more than %0d stubs", lane, N_STUB);
  end

  // SCHEDULE
  close_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_fs_start |-> ##(T_CLOSE-1) close_valid)
  else $error("close not at S_F + %0d", T_CLOSE - 1);

  good_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_fs_start |-> ##T_CLOSE m_good_valid)
  else $error("good mask not at S_F + T_CLOSE");

  good_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_good_valid |-> start_hist[T_CLOSE-1])
  else $error("good mask without an event");

  record_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_fs_start |-> ##T_RECORD m_rec_valid)
  else $error("record not at S_F + T_RECORD");

  record_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> start_hist[T_RECORD-1])
  else $error("record without an event");

  replay_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) s_fs_start |-> ##T_REPLAY m_rp_start)
  else $error("replay not at S_F + T_REPLAY");

  replay_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_rp_start |-> start_hist[T_REPLAY-1])
  else $error("replay without an event");

  replay_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|m_rp_valid) |-> m_rp_start || since_replay < N_STUB)
  else $error("replayed stub outside the replay");

  replay_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|m_rp_valid) |-> int'(m_rp_slot) == (m_rp_start ? 0 : since_replay))
  else $error("replay slot %0d, expected %0d", m_rp_slot, since_replay);

  // TAG ORDER
  start_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_fs_start && started |-> s_fs_tag == last_start_tag + 1'b1)
  else $error("start tag %0d after %0d", s_fs_tag, last_start_tag);

  good_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_good_valid |-> m_good_tag == good_count)
  else $error("good tag %0d, expected %0d", m_good_tag, good_count);

  record_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_rec_valid |-> m_rec_tag == rec_count)
  else $error("record tag %0d, expected %0d", m_rec_tag, rec_count);

  replay_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n) m_rp_start |-> m_rp_tag == replay_count)
  else $error("replay tag %0d, expected %0d", m_rp_tag, replay_count);

endmodule

bind mtf_stub_buf mtf_stub_buf_chk u_mtf_stub_buf_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_fs_valid        (s_fs_valid),
    .s_fs_start        (s_fs_start),
    .s_fs_tag          (s_fs_tag),
    .close_valid       (close_valid),
    .close_tag         (close_tag),
    .bank_state_reg    (bank_state_reg),
    .bank_tag_reg      (bank_tag_reg),
    .bank_committed_reg(bank_committed_reg),
    .next_bank_reg     (next_bank_reg),
    .fill_bank_reg     (fill_bank_reg),
    .fill_active_reg   (fill_active_reg),
    .read_active_reg   (read_active_reg),
    .read_bank_reg     (read_bank_reg),
    .write_slot        (write_slot),
    .m_good_valid      (m_good_valid),
    .m_good_tag        (m_good_tag),
    .m_rec_valid       (m_rec_valid),
    .m_rec_tag         (m_rec_tag),
    .m_rp_valid        (m_rp_valid),
    .m_rp_slot         (m_rp_slot),
    .m_rp_start        (m_rp_start),
    .m_rp_tag          (m_rp_tag)
);
