// Stub collector: fills the candidate lists from the stub replay and streams them to the r-z filter.

module mtf_stub_collect (
    clk,
    rst_n,
    s_cand_valid,
    s_cand_tag,
    s_cand_count,
    s_cand_ovf,
    s_cand_data,
    s_rp_valid,
    s_rp_stub,
    s_rp_slot,
    s_rp_start,
    s_rp_tag,
    m_cl_valid,
    m_cl_tag,
    m_cl_rank,
    m_cl_col,
    m_cl_bin,
    m_cl_count,
    m_cl_nstub,
    m_cl_list,
    m_cev_valid,
    m_cev_tag,
    m_cev_flags,
    stat_list_full_valid,
    stat_list_full_count
);

  `include "mtf_defs.vh"

  localparam integer LAYER_COUNT_W = CR_WIN_LSB - CR_COUNT_LSB;
  localparam integer LIST_COUNT_W = NLIST_W / N_LAYER;
  localparam integer REFUSED_W = $clog2(N_LANE + 1);
  localparam integer TOTAL_W = $clog2(N_LANE * N_CAND + 1);
  localparam integer STAT_W = 16;
  localparam integer FIT_DROP_W = EVF_W - EVF_FIT_DROP_BIT;
  // marker cycle, counted from the slot 0 replay
  localparam integer MARKER_PHASE = T_LIST_DONE - 1 - T_REPLAY;
  localparam integer PHASE_W = $clog2(MARKER_PHASE + 1);
  localparam integer MARKER_LOAD = MARKER_PHASE - 1;
  localparam [PHASE_W-1:0] MARKER_LOAD_PHASE = MARKER_LOAD[PHASE_W-1:0];
  localparam [PHASE_W-1:0] STREAM_LOAD_PHASE = MARKER_PHASE[PHASE_W-1:0];

  // stream entry: col, bin, layer count, list sizes, lists
  localparam integer ENTRY_COL_LSB = 0;
  localparam integer ENTRY_BIN_LSB = ENTRY_COL_LSB + COL_W;
  localparam integer ENTRY_COUNT_LSB = ENTRY_BIN_LSB + BIN_W;
  localparam integer ENTRY_NSTUB_LSB = ENTRY_COUNT_LSB + LAYER_COUNT_W;
  localparam integer ENTRY_LIST_LSB = ENTRY_NSTUB_LSB + NLIST_W;
  localparam integer ENTRY_W = ENTRY_LIST_LSB + LIST_W;

  // PORTS
  input wire clk;
  input wire rst_n;
  // ranked candidates
  input wire s_cand_valid;
  input wire [TAG_W-1:0] s_cand_tag;
  input wire [NCAND_W-1:0] s_cand_count;
  input wire s_cand_ovf;
  input wire [N_CAND*CREC_W-1:0] s_cand_data;
  // stub replay
  input wire [N_LANE-1:0] s_rp_valid;
  input wire [N_LANE*FSTUB_W-1:0] s_rp_stub;
  input wire [SLOT_W-1:0] s_rp_slot;
  input wire s_rp_start;
  input wire [TAG_W-1:0] s_rp_tag;
  // candidates with lists
  output wire m_cl_valid;
  output wire [TAG_W-1:0] m_cl_tag;
  output wire [RANK_W-1:0] m_cl_rank;
  output wire [COL_W-1:0] m_cl_col;
  output wire [BIN_W-1:0] m_cl_bin;
  output wire [LAYER_COUNT_W-1:0] m_cl_count;
  output wire [NLIST_W-1:0] m_cl_nstub;
  output wire [LIST_W-1:0] m_cl_list;
  // event marker
  output wire m_cev_valid;
  output wire [TAG_W-1:0] m_cev_tag;
  output wire [EVF_W-1:0] m_cev_flags;
  // refused matches
  output wire stat_list_full_valid;
  output wire [STAT_W-1:0] stat_list_full_count;

  // EVENT RECORD
  reg [TAG_W-1:0] event_tag_reg;
  reg [NCAND_W-1:0] event_count_reg;
  reg event_ovf_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_tag_reg   <= {TAG_W{1'b0}};
      event_count_reg <= {NCAND_W{1'b0}};
      event_ovf_reg   <= 1'b0;
    end else if (s_cand_valid) begin
      event_tag_reg   <= s_cand_tag;
      event_count_reg <= s_cand_count;
      event_ovf_reg   <= s_cand_ovf;
    end
  end

  // REPLAY FIELDS
  wire [N_LANE*PHI_W-1:0] rp_phi;
  wire [N_LANE*COL_W-1:0] rp_col_lo;
  wire [N_LANE*COL_W-1:0] rp_col_hi;
  wire [N_LANE-1:0] rp_win_valid;
  wire [N_LANE*LSTUB_W-1:0] rp_list_stub;
  wire [N_LANE*(INC_W+1)-1:0] unused_rp_fields;

  genvar lane;
  generate
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin : g_lane
      wire [FSTUB_W-1:0] stub;
      wire [ LREF_W-1:0] stub_ref;

      assign stub = s_rp_stub[lane*FSTUB_W+:FSTUB_W];
      assign stub_ref = {lane % LANES_PER_LAYER != 0, s_rp_slot};

      assign rp_phi[lane*PHI_W+:PHI_W] = stub[FS_PHI_LSB+:PHI_W];
      assign rp_col_lo[lane*COL_W+:COL_W] = stub[FS_COL_LO_LSB+:COL_W];
      assign rp_col_hi[lane*COL_W+:COL_W] = stub[FS_COL_HI_LSB+:COL_W];
      assign rp_win_valid[lane] = stub[FS_WIN_VALID_BIT];

      assign rp_list_stub[lane*LSTUB_W+LS_REF_LSB+:LREF_W] = stub_ref;
      assign rp_list_stub[lane*LSTUB_W+LS_PHI_LSB+:PHI_W] = stub[FS_PHI_LSB+:PHI_W];
      assign rp_list_stub[lane*LSTUB_W+LS_R_LSB+:R_W] = stub[FS_R_LSB+:R_W];
      assign rp_list_stub[lane*LSTUB_W+LS_Z_LSB+:Z_W] = stub[FS_Z_LSB+:Z_W];

      assign unused_rp_fields[lane*(INC_W+1)+:INC_W+1] = {
        stub[FS_OVL_BIT], stub[FS_INC_LSB+:INC_W]
      };
    end
  endgenerate

  // The replay tag is checked against the candidate tag by the bound checker.
  wire unused_inputs = &{1'b0, s_rp_tag, unused_rp_fields};

  // APPEND STAGE
  // Matches are registered in the candidates, so the list stubs are delayed
  // by one cycle to meet them.
  reg append_start_reg;
  reg [N_LANE*LSTUB_W-1:0] append_stub_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      append_start_reg <= 1'b0;
    end else begin
      append_start_reg <= s_rp_start;
    end
  end

  always @(posedge clk) begin
    append_stub_reg <= rp_list_stub;
  end

  // CANDIDATES
  wire [N_CAND*ENTRY_W-1:0] cand_entry;
  wire [N_CAND*REFUSED_W-1:0] cand_refused;
  wire [N_CAND-1:0] cand_list_full;

  genvar cand;
  generate
    for (cand = 0; cand < N_CAND; cand = cand + 1) begin : g_cand
      wire [ENTRY_W-1:0] entry;

      mtf_stub_collect_cand u_cand (
          .clk         (clk),
          .rst_n       (rst_n),
          .load        (s_cand_valid),
          .load_active (s_cand_count > cand),
          .load_record (s_cand_data[cand*CREC_W+:CREC_W]),
          .rp_valid    (s_rp_valid),
          .rp_phi      (rp_phi),
          .rp_col_lo   (rp_col_lo),
          .rp_col_hi   (rp_col_hi),
          .rp_win_valid(rp_win_valid),
          .append_start(append_start_reg),
          .append_stub (append_stub_reg),
          .col         (entry[ENTRY_COL_LSB+:COL_W]),
          .bin         (entry[ENTRY_BIN_LSB+:BIN_W]),
          .layer_count (entry[ENTRY_COUNT_LSB+:LAYER_COUNT_W]),
          .nstub       (entry[ENTRY_NSTUB_LSB+:NLIST_W]),
          .list        (entry[ENTRY_LIST_LSB+:LIST_W]),
          .refused     (cand_refused[cand*REFUSED_W+:REFUSED_W]),
          .list_full   (cand_list_full[cand])
      );

      assign cand_entry[cand*ENTRY_W+:ENTRY_W] = entry;
    end
  endgenerate

  // EVENT PHASE
  // Counts cycles from the slot 0 replay. The last slot reaches the lists in
  // phase N_STUB, before the marker is loaded.
  reg phase_active_reg;
  reg [PHASE_W-1:0] phase_reg;
  wire marker_load;
  wire stream_load;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_active_reg <= 1'b0;
      phase_reg <= {PHASE_W{1'b0}};
    end else if (s_rp_start) begin
      phase_active_reg <= 1'b1;
      phase_reg <= {{(PHASE_W - 1) {1'b0}}, 1'b1};
    end else if (phase_active_reg) begin
      phase_reg <= phase_reg + 1'b1;
      if (phase_reg == STREAM_LOAD_PHASE) begin
        phase_active_reg <= 1'b0;
      end
    end
  end

  assign marker_load = phase_active_reg && (phase_reg == MARKER_LOAD_PHASE);
  assign stream_load = phase_active_reg && (phase_reg == STREAM_LOAD_PHASE);

  // REFUSED MATCH COUNT
  reg [TOTAL_W-1:0] refused_total_reg;
  reg [TOTAL_W-1:0] refused_total_next;
  reg [STAT_W-1:0] refused_count_reg;
  wire [STAT_W:0] refused_sum;
  reg total_start_reg;
  reg count_start_reg;
  reg stat_valid_reg;
  integer index;

  always @(*) begin
    refused_total_next = {TOTAL_W{1'b0}};
    for (index = 0; index < N_CAND; index = index + 1) begin
      refused_total_next = refused_total_next +
          {{(TOTAL_W - REFUSED_W) {1'b0}}, cand_refused[index*REFUSED_W+:REFUSED_W]};
    end
  end

  assign refused_sum = {1'b0, refused_count_reg} + {{(STAT_W + 1 - TOTAL_W) {1'b0}}, refused_total_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      refused_total_reg <= {TOTAL_W{1'b0}};
      refused_count_reg <= {STAT_W{1'b0}};
      total_start_reg <= 1'b0;
      count_start_reg <= 1'b0;
      stat_valid_reg <= 1'b0;
    end else begin
      refused_total_reg <= refused_total_next;
      total_start_reg <= append_start_reg;
      count_start_reg <= total_start_reg;
      stat_valid_reg <= stream_load;
      if (count_start_reg) begin
        refused_count_reg <= {{(STAT_W - TOTAL_W) {1'b0}}, refused_total_reg};
      end else if (refused_sum[STAT_W]) begin
        refused_count_reg <= {STAT_W{1'b1}};
      end else begin
        refused_count_reg <= refused_sum[STAT_W-1:0];
      end
    end
  end

  assign stat_list_full_valid = stat_valid_reg;
  assign stat_list_full_count = refused_count_reg;

  // EVENT MARKER
  reg cev_valid_reg;
  reg [TAG_W-1:0] cev_tag_reg;
  reg [EVF_W-1:0] cev_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cev_valid_reg <= 1'b0;
    end else begin
      cev_valid_reg <= marker_load;
    end
  end

  always @(posedge clk) begin
    if (marker_load) begin
      cev_tag_reg <= event_tag_reg;
      cev_flags_reg[EVF_NCAND_LSB+:NCAND_W] <= event_count_reg;
      cev_flags_reg[EVF_CAND_OVF_BIT] <= event_ovf_reg;
      cev_flags_reg[EVF_LIST_FULL_BIT] <= |cand_list_full;
      cev_flags_reg[EVF_FIT_DROP_BIT+:FIT_DROP_W] <= {FIT_DROP_W{1'b0}};
    end
  end

  assign m_cev_valid = cev_valid_reg;
  assign m_cev_tag   = cev_tag_reg;
  assign m_cev_flags = cev_flags_reg;

  // CANDIDATE STREAM
  // The lists are copied into a shift register, so the next event can refill
  // them while this one is streamed.
  reg [N_CAND*ENTRY_W-1:0] stream_reg;  // rank order, head in the low slice
  reg cl_valid_reg;
  reg [RANK_W-1:0] cl_rank_reg;
  reg [TAG_W-1:0] cl_tag_reg;
  reg [NCAND_W-1:0] stream_count_reg;
  wire [RANK_W-1:0] next_rank;

  always @(posedge clk) begin
    if (stream_load) begin
      stream_reg <= cand_entry;
    end else if (cl_valid_reg) begin
      stream_reg[(N_CAND-1)*ENTRY_W-1:0] <= stream_reg[N_CAND*ENTRY_W-1:ENTRY_W];
    end
  end

  assign next_rank = cl_rank_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      cl_valid_reg <= 1'b0;
      cl_rank_reg  <= {RANK_W{1'b0}};
    end else if (stream_load) begin
      cl_valid_reg <= event_count_reg != {NCAND_W{1'b0}};
      cl_rank_reg  <= {RANK_W{1'b0}};
    end else if (cl_valid_reg) begin
      cl_valid_reg <= next_rank < stream_count_reg;
      cl_rank_reg  <= next_rank;
    end
  end

  always @(posedge clk) begin
    if (stream_load) begin
      cl_tag_reg <= event_tag_reg;
      stream_count_reg <= event_count_reg;
    end
  end

  assign m_cl_valid = cl_valid_reg;
  assign m_cl_tag   = cl_tag_reg;
  assign m_cl_rank  = cl_rank_reg;
  assign m_cl_col   = stream_reg[ENTRY_COL_LSB+:COL_W];
  assign m_cl_bin   = stream_reg[ENTRY_BIN_LSB+:BIN_W];
  assign m_cl_count = stream_reg[ENTRY_COUNT_LSB+:LAYER_COUNT_W];
  assign m_cl_nstub = stream_reg[ENTRY_NSTUB_LSB+:NLIST_W];

  // Entries past a list's count are cleared here, once, rather than in every
  // candidate.
  genvar layer;
  genvar list_entry;
  generate
    for (layer = 0; layer < N_LAYER; layer = layer + 1) begin : g_list_layer
      wire [LIST_COUNT_W-1:0] count;

      assign count = m_cl_nstub[layer*LIST_COUNT_W+:LIST_COUNT_W];

      for (list_entry = 0; list_entry < N_LIST; list_entry = list_entry + 1) begin : g_list_entry
        assign m_cl_list[(layer*N_LIST+list_entry)*LSTUB_W+:LSTUB_W] =
            (count > list_entry) ?
            stream_reg[ENTRY_LIST_LSB+(layer*N_LIST+list_entry)*LSTUB_W+:LSTUB_W] :
            {LSTUB_W{1'b0}};
      end
    end
  endgenerate

endmodule
