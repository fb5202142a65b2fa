// Per-lane stub store with three event banks, event record and replay.

module mtf_stub_buf (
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
    m_good_valid,
    m_good_tag,
    m_good_mask,
    m_rec_valid,
    m_rec_tag,
    m_rec_event_id,
    m_rec_bunch_id,
    m_rec_status,
    m_rec_n_stubs,
    m_rec_n_drop,
    m_rec_n_ovl,
    m_rp_valid,
    m_rp_stub,
    m_rp_slot,
    m_rp_start,
    m_rp_tag
);

  `include "mtf_defs.vh"

  localparam integer N_BANK = 3;
  localparam integer BANK_W = 2;
  localparam integer AGE_W = $clog2(T_REPLAY + N_STUB + 1);
  localparam integer PAIR_W = COUNT_W + 1;  // one layer's count
  localparam integer DROP_STEP_W = $clog2(N_LANE + 1);
  localparam integer BANK_MAX = N_BANK - 1;
  localparam integer SUM_AGE = T_RECORD - 2;  // counts final, layer sums start
  localparam integer READ_FIRST = T_REPLAY - 1;
  localparam integer READ_LAST = T_REPLAY + N_STUB - 2;
  localparam [BANK_W-1:0] BANK_LAST = BANK_MAX[BANK_W-1:0];
  localparam [COUNT_W-1:0] SLOT_COUNT = N_STUB[COUNT_W-1:0];
  localparam [CNT8_W-1:0] CNT8_MAX = {CNT8_W{1'b1}};

  // BANK AGES
  // A bank's age is the number of cycles since its event's S_F.
  localparam [AGE_W-1:0] AGE_FILL_LAST = T_STUB_CLOSE[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_SUM = SUM_AGE[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_READ_FIRST = READ_FIRST[AGE_W-1:0];
  localparam [AGE_W-1:0] AGE_READ_LAST = READ_LAST[AGE_W-1:0];

  // BANK STATES
  localparam [1:0] BANK_FREE = 2'd0;
  localparam [1:0] BANK_FILL = 2'd1;
  localparam [1:0] BANK_WAIT = 2'd2;
  localparam [1:0] BANK_REPLAY = 2'd3;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [N_LANE-1:0] s_fs_valid;
  input wire [N_LANE*FSTUB_W-1:0] s_fs_stub;
  input wire s_fs_start;
  input wire [TAG_W-1:0] s_fs_tag;
  input wire [N_LANE-1:0] s_fs_drop;
  input wire close_valid;
  input wire [TAG_W-1:0] close_tag;
  input wire [N_LANE*LSTAT_W-1:0] close_status;
  input wire [EVENT_ID_W-1:0] close_event_id;
  input wire [BUNCH_ID_W-1:0] close_bunch_id;
  output wire m_good_valid;
  output wire [TAG_W-1:0] m_good_tag;
  output wire [N_LANE-1:0] m_good_mask;
  output wire m_rec_valid;
  output wire [TAG_W-1:0] m_rec_tag;
  output wire [EVENT_ID_W-1:0] m_rec_event_id;
  output wire [BUNCH_ID_W-1:0] m_rec_bunch_id;
  output wire [N_LANE*LSTAT_W-1:0] m_rec_status;
  output wire [NSTUBS_W-1:0] m_rec_n_stubs;
  output wire [CNT8_W-1:0] m_rec_n_drop;
  output wire [CNT8_W-1:0] m_rec_n_ovl;
  output wire [N_LANE-1:0] m_rp_valid;
  output wire [N_LANE*FSTUB_W-1:0] m_rp_stub;
  output wire [SLOT_W-1:0] m_rp_slot;
  output wire m_rp_start;
  output wire [TAG_W-1:0] m_rp_tag;


  // BANK OWNERSHIP
  // Every bank goes free -> fill -> wait -> replay -> free. The event three
  // slots later takes the bank again only after its replay has ended.
  reg [1:0] bank_state_reg[0:N_BANK-1];
  reg [AGE_W-1:0] bank_age_reg[0:N_BANK-1];
  reg [TAG_W-1:0] bank_tag_reg[0:N_BANK-1];
  reg [N_BANK-1:0] bank_committed_reg;
  reg [N_LANE-1:0] bank_good_reg[0:N_BANK-1];
  reg [COUNT_W-1:0] bank_count_reg[0:N_BANK*N_LANE-1];
  reg [COUNT_W-1:0] bank_ovl_reg[0:N_BANK*N_LANE-1];
  reg [BANK_W-1:0] next_bank_reg;
  reg [BANK_W-1:0] fill_bank_reg;
  reg fill_active_reg;

  // FILL
  wire [BANK_W-1:0] write_bank = s_fs_start ? next_bank_reg : fill_bank_reg;
  wire filling = s_fs_start | fill_active_reg;
  wire fill_end = fill_active_reg & (bank_age_reg[fill_bank_reg] == AGE_FILL_LAST);
  reg [COUNT_W-1:0] write_slot[0:N_LANE-1];
  reg [COUNT_W-1:0] write_ovl[0:N_LANE-1];
  reg [N_LANE-1:0] write_en;

  always @* begin : p_fill_slot
    integer lane;

    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      write_slot[lane] = s_fs_start ? {COUNT_W{1'b0}} : bank_count_reg[fill_bank_reg*N_LANE+lane];
      write_ovl[lane]  = s_fs_start ? {COUNT_W{1'b0}} : bank_ovl_reg[fill_bank_reg*N_LANE+lane];
      write_en[lane]   = filling & s_fs_valid[lane] & (write_slot[lane] != SLOT_COUNT);
    end
  end

  // REPLAY
  reg read_active_reg;
  reg [BANK_W-1:0] read_bank_reg;
  reg [SLOT_W-1:0] read_slot_reg;
  reg [N_BANK-1:0] read_start;

  always @* begin : p_read_start
    integer bank;

    for (bank = 0; bank < N_BANK; bank = bank + 1) begin
      read_start[bank] = (bank_state_reg[bank] == BANK_WAIT) &&
          (bank_age_reg[bank] == AGE_READ_FIRST - 1'b1);
    end
  end

  wire read_last = read_active_reg & (bank_age_reg[read_bank_reg] == AGE_READ_LAST);

  always @(posedge clk) begin : p_read
    integer bank;

    if (!rst_n) begin
      read_active_reg <= 1'b0;
      read_bank_reg   <= {BANK_W{1'b0}};
      read_slot_reg   <= {SLOT_W{1'b0}};
    end else if (|read_start) begin
      read_active_reg <= 1'b1;
      read_slot_reg   <= {SLOT_W{1'b0}};
      for (bank = 0; bank < N_BANK; bank = bank + 1) begin
        if (read_start[bank]) begin
          read_bank_reg <= bank[BANK_W-1:0];
        end
      end
    end else if (read_active_reg) begin
      read_active_reg <= ~read_last;
      read_slot_reg   <= read_slot_reg + 1'b1;
    end
  end

  // BANK STATE
  always @(posedge clk) begin : p_bank_state
    integer bank;

    if (!rst_n) begin
      for (bank = 0; bank < N_BANK; bank = bank + 1) begin
        bank_state_reg[bank] <= BANK_FREE;
        bank_age_reg[bank]   <= {AGE_W{1'b0}};
        bank_tag_reg[bank]   <= {TAG_W{1'b0}};
      end
      bank_committed_reg <= {N_BANK{1'b0}};
      next_bank_reg <= {BANK_W{1'b0}};
      fill_bank_reg <= {BANK_W{1'b0}};
      fill_active_reg <= 1'b0;
    end else begin
      for (bank = 0; bank < N_BANK; bank = bank + 1) begin
        if (bank_state_reg[bank] != BANK_FREE) begin
          bank_age_reg[bank] <= bank_age_reg[bank] + 1'b1;
        end
        case (bank_state_reg[bank])
          BANK_FILL: begin
            if (bank_age_reg[bank] == AGE_FILL_LAST) begin
              bank_state_reg[bank] <= BANK_WAIT;
            end
          end
          BANK_WAIT: begin
            if (read_start[bank]) begin
              bank_state_reg[bank] <= BANK_REPLAY;
            end
          end
          BANK_REPLAY: begin
            if (read_last && read_bank_reg == bank[BANK_W-1:0]) begin
              bank_state_reg[bank] <= BANK_FREE;
              bank_committed_reg[bank] <= 1'b0;
            end
          end
          BANK_FREE: begin
            if (s_fs_start && next_bank_reg == bank[BANK_W-1:0]) begin
              bank_state_reg[bank] <= BANK_FILL;
              bank_age_reg[bank]   <= {{(AGE_W - 1) {1'b0}}, 1'b1};
              bank_tag_reg[bank]   <= s_fs_tag;
            end
          end
        endcase
      end
      if (close_valid) begin
        bank_committed_reg[fill_bank_reg] <= 1'b1;
      end
      if (s_fs_start) begin
        next_bank_reg   <= (next_bank_reg == BANK_LAST) ? {BANK_W{1'b0}} : next_bank_reg + 1'b1;
        fill_bank_reg   <= next_bank_reg;
        fill_active_reg <= 1'b1;
      end else if (fill_end) begin
        fill_active_reg <= 1'b0;
      end
    end
  end

  // SLOT COUNTS
  always @(posedge clk) begin : p_slot_counts
    integer lane;
    integer entry;

    if (!rst_n) begin
      for (entry = 0; entry < N_BANK * N_LANE; entry = entry + 1) begin
        bank_count_reg[entry] <= {COUNT_W{1'b0}};
        bank_ovl_reg[entry]   <= {COUNT_W{1'b0}};
      end
    end else if (filling) begin
      for (lane = 0; lane < N_LANE; lane = lane + 1) begin
        bank_count_reg[write_bank*N_LANE+lane] <= write_slot[lane] + {{(COUNT_W - 1) {1'b0}}, write_en[lane]};
        bank_ovl_reg[write_bank*N_LANE+lane] <= write_ovl[lane] +
            {{(COUNT_W - 1) {1'b0}}, write_en[lane] & s_fs_stub[lane*FSTUB_W+FS_OVL_BIT]};
      end
    end
  end

  // LANE RAMS
  wire [N_LANE*FSTUB_W-1:0] read_data;

  genvar lane_index;
  generate
    for (lane_index = 0; lane_index < N_LANE; lane_index = lane_index + 1) begin : g_lane
      mtf_ram_1r1w #(
          .WIDTH(FSTUB_W),
          .DEPTH(N_BANK * N_STUB)
      ) u_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .we   (write_en[lane_index]),
          .waddr({write_bank, write_slot[lane_index][SLOT_W-1:0]}),
          .wdata(s_fs_stub[lane_index*FSTUB_W+:FSTUB_W]),
          .re   (read_active_reg),
          .raddr({read_bank_reg, read_slot_reg}),
          .rdata(read_data[lane_index*FSTUB_W+:FSTUB_W])
      );
    end
  endgenerate

  // REPLAY CONTROL
  // Valid, slot and tag are registered to line up with the RAM read data.
  reg [N_LANE-1:0] rp_valid_reg;
  reg [SLOT_W-1:0] rp_slot_reg;
  reg rp_start_reg;
  reg [TAG_W-1:0] rp_tag_reg;

  always @(posedge clk) begin : p_replay_out
    integer lane;

    if (!rst_n) begin
      rp_valid_reg <= {N_LANE{1'b0}};
      rp_slot_reg  <= {SLOT_W{1'b0}};
      rp_start_reg <= 1'b0;
      rp_tag_reg   <= {TAG_W{1'b0}};
    end else begin
      for (lane = 0; lane < N_LANE; lane = lane + 1) begin
        rp_valid_reg[lane] <= read_active_reg & bank_committed_reg[read_bank_reg] &
            bank_good_reg[read_bank_reg][lane] &
            ({1'b0, read_slot_reg} < bank_count_reg[read_bank_reg*N_LANE+lane]);
      end
      rp_slot_reg  <= read_slot_reg;
      rp_start_reg <= read_active_reg & (read_slot_reg == {SLOT_W{1'b0}});
      if (read_active_reg) begin
        rp_tag_reg <= bank_tag_reg[read_bank_reg];
      end
    end
  end

  // CLOSE
  reg good_valid_reg;
  reg [TAG_W-1:0] good_tag_reg;
  reg [N_LANE-1:0] good_mask_reg;
  reg [N_LANE-1:0] close_good;
  reg [TAG_W-1:0] close_tag_reg;
  reg [EVENT_ID_W-1:0] close_event_reg;
  reg [BUNCH_ID_W-1:0] close_bunch_reg;
  reg [N_LANE*LSTAT_W-1:0] close_status_reg;

  always @* begin : p_close_good
    integer lane;

    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      close_good[lane] = close_status[lane*LSTAT_W+:LSTAT_W] == LSTAT_OK;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      good_valid_reg <= 1'b0;
      good_tag_reg   <= {TAG_W{1'b0}};
      good_mask_reg  <= {N_LANE{1'b0}};
    end else begin
      good_valid_reg <= close_valid;
      if (close_valid) begin
        good_tag_reg  <= close_tag;
        good_mask_reg <= close_good;
      end
    end
    if (close_valid) begin
      bank_good_reg[fill_bank_reg] <= close_good;
      close_tag_reg <= close_tag;
      close_event_reg <= close_event_id;
      close_bunch_reg <= close_bunch_id;
      close_status_reg <= close_status;
    end
  end

  // DROP COUNT
  // Counted over the whole stub window, on every lane that reached the lookup.
  reg [DROP_STEP_W-1:0] drop_step;
  reg [DROP_STEP_W-1:0] drop_step_reg;
  reg drop_first_reg;
  reg [CNT8_W-1:0] drop_total_reg;
  wire [CNT8_W:0] drop_sum = {1'b0, drop_total_reg} + {{(CNT8_W + 1 - DROP_STEP_W) {1'b0}}, drop_step_reg};

  always @* begin : p_drop_step
    integer lane;

    drop_step = {DROP_STEP_W{1'b0}};
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      drop_step = drop_step + {{(DROP_STEP_W - 1) {1'b0}}, s_fs_drop[lane]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_step_reg  <= {DROP_STEP_W{1'b0}};
      drop_first_reg <= 1'b0;
      drop_total_reg <= {CNT8_W{1'b0}};
    end else begin
      drop_step_reg  <= drop_step;
      drop_first_reg <= s_fs_start;
      if (drop_first_reg) begin
        drop_total_reg <= {{(CNT8_W - DROP_STEP_W) {1'b0}}, drop_step_reg};
      end else begin
        drop_total_reg <= drop_sum[CNT8_W] ? CNT8_MAX : drop_sum[CNT8_W-1:0];
      end
    end
  end

  // RECORD
  // Stage 1 adds the committed counts of each layer's lanes, stage 2 adds
  // the layers. The counts are final one cycle after the last stub.
  reg [N_BANK-1:0] sum_pick;
  reg [COUNT_W-1:0] sum_count[0:N_LANE-1];
  reg [COUNT_W-1:0] sum_ovl[0:N_LANE-1];
  reg sum_stage_reg;
  reg [PAIR_W-1:0] pair_count_reg[0:N_LAYER-1];
  reg [PAIR_W-1:0] pair_ovl_reg[0:N_LAYER-1];
  reg [NSTUBS_W-1:0] total_count;
  reg [NSTUBS_W-1:0] total_ovl;

  always @* begin : p_record_sums
    integer lane;
    integer bank;
    integer layer;

    for (bank = 0; bank < N_BANK; bank = bank + 1) begin
      sum_pick[bank] = (bank_state_reg[bank] == BANK_WAIT) && (bank_age_reg[bank] == AGE_SUM);
    end
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      sum_count[lane] = {COUNT_W{1'b0}};
      sum_ovl[lane]   = {COUNT_W{1'b0}};
      for (bank = 0; bank < N_BANK; bank = bank + 1) begin
        if (sum_pick[bank] && bank_good_reg[bank][lane]) begin
          sum_count[lane] = sum_count[lane] | bank_count_reg[bank*N_LANE+lane];
          sum_ovl[lane]   = sum_ovl[lane] | bank_ovl_reg[bank*N_LANE+lane];
        end
      end
    end
    total_count = {NSTUBS_W{1'b0}};
    total_ovl   = {NSTUBS_W{1'b0}};
    for (layer = 0; layer < N_LAYER; layer = layer + 1) begin
      total_count = total_count + {{(NSTUBS_W - PAIR_W) {1'b0}}, pair_count_reg[layer]};
      total_ovl   = total_ovl + {{(NSTUBS_W - PAIR_W) {1'b0}}, pair_ovl_reg[layer]};
    end
  end

  always @(posedge clk) begin : p_pair_sums
    integer layer;

    if (!rst_n) begin
      sum_stage_reg <= 1'b0;
    end else begin
      sum_stage_reg <= |sum_pick;
    end
    for (layer = 0; layer < N_LAYER; layer = layer + 1) begin
      if (LANES_PER_LAYER > 1) begin
        pair_count_reg[layer] <= {1'b0, sum_count[LANES_PER_LAYER*layer]} +
            {1'b0, sum_count[LANES_PER_LAYER*layer+LANES_PER_LAYER-1]};
        pair_ovl_reg[layer] <= {1'b0, sum_ovl[LANES_PER_LAYER*layer]} +
            {1'b0, sum_ovl[LANES_PER_LAYER*layer+LANES_PER_LAYER-1]};
      end else begin
        pair_count_reg[layer] <= {1'b0, sum_count[layer]};
        pair_ovl_reg[layer]   <= {1'b0, sum_ovl[layer]};
      end
    end
  end

  reg rec_valid_reg;
  reg [TAG_W-1:0] rec_tag_reg;
  reg [EVENT_ID_W-1:0] rec_event_reg;
  reg [BUNCH_ID_W-1:0] rec_bunch_reg;
  reg [N_LANE*LSTAT_W-1:0] rec_status_reg;
  reg [NSTUBS_W-1:0] rec_n_stubs_reg;
  reg [CNT8_W-1:0] rec_n_drop_reg;
  reg [CNT8_W-1:0] rec_n_ovl_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 1'b0;
    end else begin
      rec_valid_reg <= sum_stage_reg;
    end
    if (sum_stage_reg) begin
      rec_tag_reg <= close_tag_reg;
      rec_event_reg <= close_event_reg;
      rec_bunch_reg <= close_bunch_reg;
      rec_status_reg <= close_status_reg;
      rec_n_stubs_reg <= total_count;
      rec_n_drop_reg <= drop_total_reg;
      rec_n_ovl_reg <= (|total_ovl[NSTUBS_W-1:CNT8_W]) ? CNT8_MAX : total_ovl[CNT8_W-1:0];
    end
  end

  // OUTPUTS
  assign m_good_valid = good_valid_reg;
  assign m_good_tag = good_tag_reg;
  assign m_good_mask = good_mask_reg;
  assign m_rec_valid = rec_valid_reg;
  assign m_rec_tag = rec_tag_reg;
  assign m_rec_event_id = rec_event_reg;
  assign m_rec_bunch_id = rec_bunch_reg;
  assign m_rec_status = rec_status_reg;
  assign m_rec_n_stubs = rec_n_stubs_reg;
  assign m_rec_n_drop = rec_n_drop_reg;
  assign m_rec_n_ovl = rec_n_ovl_reg;
  assign m_rp_valid = rp_valid_reg;
  assign m_rp_stub = read_data;
  assign m_rp_slot = rp_slot_reg;
  assign m_rp_start = rp_start_reg;
  assign m_rp_tag = rp_tag_reg;

endmodule
