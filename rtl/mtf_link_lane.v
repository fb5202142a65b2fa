// One input lane: frame parser, CRC and status flags, and the deskew FIFO.

module mtf_link_lane (
    clk,
    rst_n,
    s_tdata,
    s_tvalid,
    s_tlast,
    cfg_en,
    join_open,
    join_par,
    pop_active,
    pop_par,
    deadline,
    close,
    send,
    hdr_join,
    hdr_event_id,
    hdr_bunch_id,
    late,
    m_raw_valid,
    m_raw_stub,
    status
);

  `include "mtf_defs.vh"

  parameter integer LANE = 0;

  localparam integer FIFO_W = RAW_STUB_W + 1;  // stub and window parity
  localparam integer PTR_W = $clog2(DESKEW_DEPTH);
  localparam integer LEVEL_W = $clog2(DESKEW_DEPTH + 1);
  localparam integer DEPTH_LAST = DESKEW_DEPTH - 1;
  localparam integer STUB_OVER = N_STUB + 1;
  localparam [LANE_W-1:0] LANE_ID = LANE[LANE_W-1:0];
  localparam [PTR_W-1:0] LAST_PTR = DEPTH_LAST[PTR_W-1:0];
  localparam [LEVEL_W-1:0] FIFO_FULL_LEVEL = DESKEW_DEPTH[LEVEL_W-1:0];
  localparam [TRL_COUNT_W-1:0] STUB_LIMIT = N_STUB[TRL_COUNT_W-1:0];
  localparam [TRL_COUNT_W-1:0] STUB_COUNT_MAX = STUB_OVER[TRL_COUNT_W-1:0];
  localparam [1:0] BEAT_INVALID = 2'b00;

  // FRAME STATES
  localparam [1:0] FRAME_IDLE = 2'd0;  // hunting for a header
  localparam [1:0] FRAME_OPEN = 2'd1;
  localparam [1:0] FRAME_DISCARD = 2'd2;  // late or closed frame, up to its trailer

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [LANE_DATA_W-1:0] s_tdata;
  input wire s_tvalid;
  input wire s_tlast;
  input wire cfg_en;
  input wire join_open;  // a header now joins a window
  input wire join_par;  // parity of that window
  input wire pop_active;  // released event in its stub window
  input wire pop_par;
  input wire deadline;  // last cycle for the trailer of event pop_par
  input wire close;  // last stub cycle of event pop_par, flags evaluated and cleared
  input wire send;  // lane carries the reference IDs
  output wire hdr_join;
  output wire [EVENT_ID_W-1:0] hdr_event_id;
  output wire [BUNCH_ID_W-1:0] hdr_bunch_id;
  output wire late;
  output wire m_raw_valid;
  output wire [RAW_STUB_W-1:0] m_raw_stub;
  output wire [LSTAT_W-1:0] status;

  // INPUT REGISTER
  reg in_valid_reg;
  reg in_last_reg;
  reg [LANE_DATA_W-1:0] in_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= s_tvalid;
    end
    in_last_reg <= s_tlast;
    in_data_reg <= s_tdata;
  end

  // BEAT DECODE
  wire [1:0] beat_type = in_data_reg[BEAT_TYPE_LSB+:2];
  wire beat_live = in_valid_reg & cfg_en;
  wire is_header = beat_live & (beat_type == BEAT_HEADER);
  wire is_stub = beat_live & (beat_type == BEAT_STUB);
  wire is_trailer = beat_live & (beat_type == BEAT_TRAILER);
  wire is_invalid = beat_live & (beat_type == BEAT_INVALID);
  wire lane_id_bad = in_data_reg[HDR_LANE_LSB+:LANE_W] != LANE_ID;

  // FRAME AND EVENT FLAGS
  reg [1:0] frame_state_reg;
  reg [1:0] frame_state_next;
  reg frame_par_reg;
  reg frame_par_next;
  reg [CRC_W-1:0] crc_reg;
  reg [CRC_W-1:0] crc_next;
  reg [TRL_COUNT_W-1:0] stub_count_reg;
  reg [TRL_COUNT_W-1:0] stub_count_next;
  // After the trailer deadline a frame only delivers stubs, for one more cycle.
  reg overdue_reg;
  reg overdue_next;
  reg push;

  // One flag set per window parity, because the frame of the next event can
  // open before the trailer deadline of the current one.
  reg [1:0] flag_hdr_reg;
  reg [1:0] flag_hdr_next;
  reg [1:0] flag_trl_reg;
  reg [1:0] flag_trl_next;
  reg [1:0] flag_long_reg;
  reg [1:0] flag_long_next;
  reg [1:0] flag_prot_reg;
  reg [1:0] flag_prot_next;
  reg [1:0] flag_crc_reg;
  reg [1:0] flag_crc_next;

  wire frame_open = frame_state_reg == FRAME_OPEN;

  // A second header from the lane in the same window is treated as late.
  assign hdr_join = is_header & join_open & ~flag_hdr_reg[join_par];
  wire header_late = is_header & ~hdr_join;

  wire [CRC_W-1:0] crc_seed = is_header ? CRC_INIT : crc_reg;
  wire [CRC_W-1:0] crc_beat;

  mtf_crc16_64 u_crc (
      .crc_in (crc_seed),
      .data   (in_data_reg),
      .crc_out(crc_beat)
  );

  wire crc_match = (crc_reg ^ CRC_XOROUT) == in_data_reg[TRL_CRC_LSB+:CRC_W];
  wire count_match = in_data_reg[TRL_COUNT_LSB+:TRL_COUNT_W] == stub_count_reg;

  // LANE STATUS
  reg [LSTAT_W-1:0] status_reg;
  reg [LSTAT_W-1:0] status_eval;

  always @* begin
    frame_state_next = frame_state_reg;
    frame_par_next = frame_par_reg;
    crc_next = crc_reg;
    stub_count_next = stub_count_reg;
    overdue_next = overdue_reg;
    push = 1'b0;
    flag_hdr_next = flag_hdr_reg;
    flag_trl_next = flag_trl_reg;
    flag_long_next = flag_long_reg;
    flag_prot_next = flag_prot_reg;
    flag_crc_next = flag_crc_reg;

    if (!cfg_en) begin
      frame_state_next = FRAME_IDLE;
    end else if (is_header) begin
      if (hdr_join) begin
        frame_state_next = FRAME_OPEN;
        frame_par_next = join_par;
        crc_next = crc_beat;
        stub_count_next = {TRL_COUNT_W{1'b0}};
        overdue_next = 1'b0;
        flag_hdr_next[join_par] = 1'b1;
        flag_trl_next[join_par] = 1'b0;
        flag_long_next[join_par] = 1'b0;
        flag_crc_next[join_par] = 1'b0;
        flag_prot_next[join_par] = lane_id_bad | in_last_reg;
      end else begin
        frame_state_next = FRAME_DISCARD;
      end
    end else if (frame_open) begin
      if (is_stub) begin
        crc_next = crc_beat;
        if (stub_count_reg != STUB_COUNT_MAX) begin
          stub_count_next = stub_count_reg + 1'b1;
        end
        if (stub_count_reg < STUB_LIMIT) begin
          push = 1'b1;
        end else if (!overdue_reg) begin
          flag_long_next[frame_par_reg] = 1'b1;
        end
        if (in_last_reg && !overdue_reg) begin
          flag_prot_next[frame_par_reg] = 1'b1;
        end
      end else if (is_trailer) begin
        frame_state_next = FRAME_IDLE;
        if (!overdue_reg) begin
          flag_trl_next[frame_par_reg] = 1'b1;
          flag_crc_next[frame_par_reg] = ~crc_match;
          if (!count_match || !in_last_reg) begin
            flag_prot_next[frame_par_reg] = 1'b1;
          end
        end
      end else if (is_invalid && !overdue_reg) begin
        flag_prot_next[frame_par_reg] = 1'b1;
      end
    end else if (frame_state_reg == FRAME_DISCARD && is_trailer) begin
      frame_state_next = FRAME_IDLE;
    end

    // TRAILER DEADLINE
    if (deadline && frame_state_next == FRAME_OPEN && frame_par_next == pop_par) begin
      overdue_next = 1'b1;
    end

    // EVENT CLOSE
    // The status takes the flags after this cycle's beat, which may still be
    // a stub of the closing frame.
    if (!flag_hdr_next[pop_par]) begin
      status_eval = LSTAT_MISSING;
    end else if (!send) begin
      status_eval = LSTAT_MISMATCH;
    end else if (flag_long_next[pop_par]) begin
      status_eval = LSTAT_OVERLONG;
    end else if (!flag_trl_next[pop_par]) begin
      status_eval = LSTAT_TRUNCATED;
    end else if (flag_prot_next[pop_par]) begin
      status_eval = LSTAT_PROTOCOL;
    end else if (flag_crc_next[pop_par]) begin
      status_eval = LSTAT_CRC;
    end else begin
      status_eval = LSTAT_OK;
    end

    if (close) begin
      if (frame_state_next == FRAME_OPEN && frame_par_next == pop_par) begin
        frame_state_next = FRAME_DISCARD;
      end
      flag_hdr_next[pop_par]  = 1'b0;
      flag_trl_next[pop_par]  = 1'b0;
      flag_long_next[pop_par] = 1'b0;
      flag_prot_next[pop_par] = 1'b0;
      flag_crc_next[pop_par]  = 1'b0;
    end
  end

  // Every header reseeds the CRC, but the CRC is reset as well. The
  // synthesized CRC network reads the old value through XOR terms that cancel
  // only when it is known, which left the first header's CRC unknown in a
  // gate-level start from X.
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_state_reg <= FRAME_IDLE;
      frame_par_reg <= 1'b0;
      crc_reg <= CRC_INIT;
      stub_count_reg <= {TRL_COUNT_W{1'b0}};
      overdue_reg <= 1'b0;
      flag_hdr_reg <= 2'b00;
      flag_trl_reg <= 2'b00;
      flag_long_reg <= 2'b00;
      flag_prot_reg <= 2'b00;
      flag_crc_reg <= 2'b00;
    end else begin
      frame_state_reg <= frame_state_next;
      frame_par_reg <= frame_par_next;
      crc_reg <= crc_next;
      stub_count_reg <= stub_count_next;
      overdue_reg <= overdue_next;
      flag_hdr_reg <= flag_hdr_next;
      flag_trl_reg <= flag_trl_next;
      flag_long_reg <= flag_long_next;
      flag_prot_reg <= flag_prot_next;
      flag_crc_reg <= flag_crc_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      status_reg <= LSTAT_OK;
    end else if (close) begin
      status_reg <= status_eval;
    end
  end

  // DESKEW FIFO
  reg [FIFO_W-1:0] fifo_mem[0:DESKEW_DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [LEVEL_W-1:0] level_reg;

  wire fifo_empty = level_reg == {LEVEL_W{1'b0}};
  wire fifo_full = level_reg == FIFO_FULL_LEVEL;
  wire [FIFO_W-1:0] fifo_head = fifo_mem[rd_ptr_reg];
  wire head_par = fifo_head[RAW_STUB_W];
  wire fifo_push = push & ~fifo_full;
  wire fifo_pop = pop_active & ~fifo_empty & (head_par == pop_par);

  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[wr_ptr_reg] <= {frame_par_reg, in_data_reg[RAW_STUB_W-1:0]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      level_reg  <= {LEVEL_W{1'b0}};
    end else begin
      if (fifo_push) begin
        wr_ptr_reg <= (wr_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
      end
      if (fifo_pop) begin
        rd_ptr_reg <= (rd_ptr_reg == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        level_reg <= level_reg + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        level_reg <= level_reg - 1'b1;
      end
    end
  end

  // RAW STUB OUTPUT
  // The pop stage gives the reference vote one more cycle before the send gate.
  reg pop_valid_reg;
  reg [RAW_STUB_W-1:0] pop_stub_reg;
  reg raw_valid_reg;
  reg [RAW_STUB_W-1:0] raw_stub_reg;
  reg late_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_valid_reg <= 1'b0;
      raw_valid_reg <= 1'b0;
      late_reg <= 1'b0;
    end else begin
      pop_valid_reg <= fifo_pop;
      raw_valid_reg <= pop_valid_reg & send;
      late_reg <= header_late;
    end
    pop_stub_reg <= fifo_head[RAW_STUB_W-1:0];
    raw_stub_reg <= pop_stub_reg;
  end

  // OUTPUTS
  assign hdr_event_id = in_data_reg[HDR_EVENT_LSB+:EVENT_ID_W];
  assign hdr_bunch_id = in_data_reg[HDR_BUNCH_LSB+:BUNCH_ID_W];
  assign late = late_reg;
  assign m_raw_valid = raw_valid_reg;
  assign m_raw_stub = raw_stub_reg;
  assign status = status_reg;

endmodule
