// Track selection: chi-square cut, duplicate removal, ownership and pT order per event.

module mtf_track_sel (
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
    m_sel_valid,
    m_sel_tag,
    m_sel_n_tracks,
    m_sel_flags,
    m_sel_track_ovf,
    m_sel_sat,
    trk_rd_index,
    trk_rd_data,
    trk_release,
    m_vtx_ev,
    m_vtx_ev_tag,
    m_vtx_ev_n_tracks,
    m_vtx_trk_valid,
    m_vtx_trk
);

  `include "mtf_defs.vh"

  localparam integer ENTRY_W = $clog2(N_FIT);
  localparam integer TRACK_INDEX_W = $clog2(N_TRACK);
  localparam integer TRI_W = N_FIT * (N_FIT - 1) / 2;
  localparam integer LANES = 8;  // as in mtf_track_sel_rank
  localparam integer STEPS = (N_FIT + LANES - 1) / LANES;
  localparam integer N_SET = 3;  // collect, select, send
  localparam integer SET_W = 2;
  localparam integer ROWS = N_FIT / 2;  // per RAM bank of a set
  localparam integer ROW_W = $clog2(ROWS);
  localparam integer EVQ_DEPTH = 4;
  localparam integer EVQ_W = 2;
  localparam integer SENDQ_DEPTH = 4;
  localparam integer SENDQ_W = 2;
  // The result leaves T_SEL_DONE - T_FIT_DEADLINE cycles after the marker.
  // The timer is loaded at the end of the marker cycle and the output is
  // registered, so it counts two cycles less.
  localparam integer SEL_TIMER = T_SEL_DONE - T_FIT_DEADLINE - 2;
  localparam integer TIMER_W = $clog2(SEL_TIMER + 1);
  // Latest timer value at which a forced end still ranks in time
  localparam integer FORCE_AT = STEPS + 1;
  localparam [TIMER_W-1:0] TIMER_LOAD = SEL_TIMER[TIMER_W-1:0];
  localparam [TIMER_W-1:0] TIMER_FORCE = FORCE_AT[TIMER_W-1:0];
  localparam integer VTX_LANES = 2;  // vertex feed tracks per cycle
  localparam integer VTX_STEPS = N_TRACK / VTX_LANES;
  localparam integer VTX_STEP_W = VTX_STEPS > 1 ? $clog2(VTX_STEPS) : 1;
  localparam integer VTX_LAST = VTX_STEPS - 1;
  localparam [VTX_STEP_W-1:0] VTX_LAST_STEP = VTX_LAST[VTX_STEP_W-1:0];
  localparam integer MASK_FIELD_W = TRK_REF_LSB - TRK_MASK_LSB;  // LAYER_MASK of the track beat
  localparam integer VFIELD_W = TRK_Z0_W + TRK_QPT_W + MASK_FIELD_W + 1;  // z0, qpt, mask, sat
  localparam integer SET_FIELD_W = N_FIT * VFIELD_W;

  // PORTS
  input wire clk;
  input wire rst_n;
  // fitted tracks
  input wire [N_COMB-1:0] s_res_valid;
  input wire [N_COMB*RES_W-1:0] s_res_data;
  input wire [N_COMB*TAG_W-1:0] s_res_tag;
  input wire s_kev_valid;
  input wire [TAG_W-1:0] s_kev_tag;
  input wire [EVF_W-1:0] s_kev_flags;
  input wire [NFIT_W-1:0] s_kev_nfit;
  input wire [CHI2_CUT_W-1:0] cfg_chi2_cut;
  // selection result
  output reg m_sel_valid;
  output reg [TAG_W-1:0] m_sel_tag;
  output reg [NCAND_W-1:0] m_sel_n_tracks;
  output reg [EVF_W-1:0] m_sel_flags;
  output reg m_sel_track_ovf;
  output reg m_sel_sat;
  // track read port of the send set, data one cycle after the index
  input wire [NCAND_W-1:0] trk_rd_index;
  output wire [RES_W-1:0] trk_rd_data;
  input wire trk_release;
  // vertex feed: marker at T_VTX_EV, then two tracks a cycle in sent order
  output reg m_vtx_ev;
  output reg [TAG_W-1:0] m_vtx_ev_tag;
  output reg [NCAND_W-1:0] m_vtx_ev_n_tracks;
  output reg [VTX_LANES-1:0] m_vtx_trk_valid;
  output reg [VTX_LANES*VT_W-1:0] m_vtx_trk;

  // EVENT QUEUE
  // Entries from the marker to the selection result. Pointers carry a wrap bit.
  reg [EVQ_W:0] evq_wr_reg;
  reg [EVQ_W:0] evq_col_reg;  // event being collected
  reg [EVQ_W:0] evq_iss_reg;  // next result to send
  reg [TAG_W-1:0] evq_tag_reg[0:EVQ_DEPTH-1];
  reg [EVF_W-1:0] evq_flags_reg[0:EVQ_DEPTH-1];
  reg [NFIT_W-1:0] evq_nfit_reg[0:EVQ_DEPTH-1];
  reg [TIMER_W-1:0] evq_timer_reg[0:EVQ_DEPTH-1];
  reg [EVQ_DEPTH-1:0] evq_claimed_reg;  // owns a track set
  reg [SET_W-1:0] evq_set_reg[0:EVQ_DEPTH-1];
  reg [EVQ_DEPTH-1:0] evq_done_reg;
  reg [NCAND_W-1:0] evq_n_tracks_reg[0:EVQ_DEPTH-1];
  reg [EVQ_DEPTH-1:0] evq_ovf_reg;
  reg [EVQ_DEPTH-1:0] evq_sat_reg;

  wire [EVQ_W-1:0] col = evq_col_reg[EVQ_W-1:0];
  wire [EVQ_W:0] col_after = evq_col_reg + 1'b1;
  wire [EVQ_W-1:0] iss = evq_iss_reg[EVQ_W-1:0];
  wire evq_full = (evq_wr_reg ^ evq_iss_reg) == {1'b1, {EVQ_W{1'b0}}};
  wire ev_valid = evq_col_reg != evq_wr_reg;
  wire iss_ready = evq_iss_reg != evq_col_reg && evq_done_reg[iss] &&
      evq_timer_reg[iss] == {TIMER_W{1'b0}};
  wire ev_force = evq_timer_reg[col] <= TIMER_FORCE;

  // COMPARISON CONTEXT
  wire cmp_done;
  wire [NFIT_W-1:0] cmp_done_count;
  wire [N_FIT-1:0] cmp_done_kept;
  wire [N_FIT-1:0] cmp_done_sat;
  wire [TRI_W-1:0] cmp_done_tri;
  wire [N_COMB-1:0] wr_valid;
  wire [N_COMB*ENTRY_W-1:0] wr_entry;
  wire [N_COMB*RES_W-1:0] wr_data;
  wire rank_free;

  mtf_track_sel_cmp u_cmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_res_valid (s_res_valid),
      .s_res_data  (s_res_data),
      .s_res_tag   (s_res_tag),
      .cfg_chi2_cut(cfg_chi2_cut),
      .ev_valid    (ev_valid),
      .ev_tag      (evq_tag_reg[col]),
      .ev_nfit     (evq_nfit_reg[col]),
      .ev_force    (ev_force),
      .rank_free   (rank_free),
      .done        (cmp_done),
      .done_count  (cmp_done_count),
      .done_kept   (cmp_done_kept),
      .done_sat    (cmp_done_sat),
      .done_tri    (cmp_done_tri),
      .wr_valid    (wr_valid),
      .wr_entry    (wr_entry),
      .wr_data     (wr_data)
  );

  // TRACK SET OWNERSHIP
  // A set is taken by the first fit of an event and freed when out releases
  // it. Events without fits take none and pass a null entry to out.
  reg [N_SET-1:0] set_busy_reg;

  wire claim_ev = |wr_valid && !evq_claimed_reg[col];
  wire [N_SET-1:0] set_free = ~set_busy_reg;
  // With no free set the claim falls on set 0, which the checker reports
  wire [SET_W-1:0] free_first = set_free[0] ? 2'd0 : set_free[1] ? 2'd1 : set_free[2] ? 2'd2 : 2'd0;
  wire [SET_W-1:0] ev_set = evq_claimed_reg[col] ? evq_set_reg[col] : free_first;

  // SEND QUEUE
  reg [SENDQ_W:0] sendq_wr_reg;
  reg [SENDQ_W:0] sendq_rd_reg;
  reg [SENDQ_DEPTH-1:0] sendq_real_reg;
  reg [SET_W-1:0] sendq_set_reg[0:SENDQ_DEPTH-1];

  wire [SENDQ_W-1:0] sendq_head = sendq_rd_reg[SENDQ_W-1:0];
  wire sendq_empty = sendq_wr_reg == sendq_rd_reg;
  wire send_real = !sendq_empty && sendq_real_reg[sendq_head];
  wire release_real = trk_release && send_real;
  wire [SET_W-1:0] send_set = sendq_set_reg[sendq_head];

  // Release and claims are decoded per set instead of shifted by the set
  // number. A shift by an unknown amount is X even when nothing is claimed, and
  // it would carry the unwritten queue entries of a start from X into the busy
  // flags.
  wire [N_SET-1:0] release_mask;
  wire [N_SET-1:0] claim_mask;
  genvar gr;
  generate
    for (gr = 0; gr < N_SET; gr = gr + 1) begin : g_release
      assign release_mask[gr] = release_real && send_set == gr;
      assign claim_mask[gr]   = claim_ev && ev_set == gr;
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      set_busy_reg <= {N_SET{1'b0}};
    end else begin
      set_busy_reg <= (set_busy_reg & ~release_mask) | claim_mask;
    end
  end

  // RANKING
  wire rank_load = cmp_done && cmp_done_count != {NFIT_W{1'b0}};
  wire [LANES-1:0] map_we;
  wire [SET_W-1:0] map_set;
  wire [LANES*TRACK_INDEX_W-1:0] map_rank;
  wire [LANES*ENTRY_W-1:0] map_entry;
  wire rank_result;
  wire [EVQ_W-1:0] rank_event;
  wire [NCAND_W-1:0] rank_n_tracks;
  wire rank_ovf;
  wire rank_sat;

  mtf_track_sel_rank u_rank (
      .clk            (clk),
      .rst_n          (rst_n),
      .load           (rank_load),
      .load_kept      (cmp_done_kept),
      .load_sat       (cmp_done_sat),
      .load_tri       (cmp_done_tri),
      .load_set       (ev_set),
      .load_event     (col),
      .free           (rank_free),
      .map_we         (map_we),
      .map_set        (map_set),
      .map_rank       (map_rank),
      .map_entry      (map_entry),
      .result_valid   (rank_result),
      .result_event   (rank_event),
      .result_n_tracks(rank_n_tracks),
      .result_ovf     (rank_ovf),
      .result_sat     (rank_sat)
  );

  // EVENT QUEUE UPDATE
  wire issue = iss_ready;
  integer e;

  always @(posedge clk) begin
    if (!rst_n) begin
      evq_wr_reg  <= {(EVQ_W + 1) {1'b0}};
      evq_col_reg <= {(EVQ_W + 1) {1'b0}};
      evq_iss_reg <= {(EVQ_W + 1) {1'b0}};
    end else begin
      if (s_kev_valid && !evq_full) begin
        evq_wr_reg <= evq_wr_reg + 1'b1;
      end
      if (cmp_done) begin
        evq_col_reg <= col_after;
      end
      if (issue) begin
        evq_iss_reg <= evq_iss_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < EVQ_DEPTH; e = e + 1) begin
      if (s_kev_valid && !evq_full && evq_wr_reg[EVQ_W-1:0] == e[EVQ_W-1:0]) begin
        evq_tag_reg[e] <= s_kev_tag;
        evq_flags_reg[e] <= s_kev_flags;
        evq_nfit_reg[e] <= s_kev_nfit;
        evq_timer_reg[e] <= TIMER_LOAD;
        evq_claimed_reg[e] <= 1'b0;
        evq_done_reg[e] <= 1'b0;
      end else begin
        if (evq_timer_reg[e] != {TIMER_W{1'b0}}) begin
          evq_timer_reg[e] <= evq_timer_reg[e] - 1'b1;
        end
        if (claim_ev && col == e[EVQ_W-1:0]) begin
          evq_claimed_reg[e] <= 1'b1;
          evq_set_reg[e] <= ev_set;
        end
        if (cmp_done && !rank_load && col == e[EVQ_W-1:0]) begin
          evq_done_reg[e] <= 1'b1;
          evq_n_tracks_reg[e] <= {NCAND_W{1'b0}};
          evq_ovf_reg[e] <= 1'b0;
          evq_sat_reg[e] <= 1'b0;
        end
        if (rank_result && rank_event == e[EVQ_W-1:0]) begin
          evq_done_reg[e] <= 1'b1;
          evq_n_tracks_reg[e] <= rank_n_tracks;
          evq_ovf_reg[e] <= rank_ovf;
          evq_sat_reg[e] <= rank_sat;
        end
      end
    end
  end

  // SELECTION RESULT
  always @(posedge clk) begin
    if (!rst_n) begin
      m_sel_valid <= 1'b0;
    end else begin
      m_sel_valid <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      m_sel_tag <= evq_tag_reg[iss];
      m_sel_n_tracks <= evq_n_tracks_reg[iss];
      m_sel_flags <= evq_flags_reg[iss];
      m_sel_track_ovf <= evq_ovf_reg[iss];
      m_sel_sat <= evq_sat_reg[iss];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sendq_wr_reg <= {(SENDQ_W + 1) {1'b0}};
      sendq_rd_reg <= {(SENDQ_W + 1) {1'b0}};
    end else begin
      if (issue) begin
        sendq_wr_reg <= sendq_wr_reg + 1'b1;
      end
      if (trk_release && !sendq_empty) begin
        sendq_rd_reg <= sendq_rd_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      sendq_real_reg[sendq_wr_reg[SENDQ_W-1:0]] <= evq_claimed_reg[iss];
      sendq_set_reg[sendq_wr_reg[SENDQ_W-1:0]]  <= evq_set_reg[iss];
    end
  end

  // ORDER MAPS
  // Entry r of set x holds the fit sent in place r.
  reg [ENTRY_W-1:0] map_reg[0:N_SET-1][0:N_TRACK-1];
  integer x;
  integer r;
  integer q;

  always @(posedge clk) begin
    for (x = 0; x < N_SET; x = x + 1) begin
      for (r = 0; r < N_TRACK; r = r + 1) begin
        for (q = 0; q < LANES; q = q + 1) begin
          if (map_we[q] && map_set == x[SET_W-1:0] &&
              map_rank[q*TRACK_INDEX_W+:TRACK_INDEX_W] == r[TRACK_INDEX_W-1:0]) begin
            map_reg[x][r] <= map_entry[q*ENTRY_W+:ENTRY_W];
          end
        end
      end
    end
  end

  // TRACK STORE
  // Each set has two RAM banks so that two fits of one event are written in
  // one cycle. Entry n sits in bank n[0], row n >> 1.
  // A bank is read only while the head of the send queue owns its set. An
  // empty or fitless head leaves a stale set number, which may name a free set
  // that is being filled, and the 2P macro must not read a row in the cycle it
  // is written.
  wire [ENTRY_W-1:0] rd_entry = map_reg[send_set][trk_rd_index[TRACK_INDEX_W-1:0]];
  reg [SET_W-1:0] rd_set_reg;
  reg rd_bank_reg;
  wire [RES_W-1:0] bank_rdata[0:2*N_SET-1];

  always @(posedge clk) begin
    rd_set_reg  <= send_set;
    rd_bank_reg <= rd_entry[0];
  end

  genvar gx;
  genvar gb;
  generate
    for (gx = 0; gx < N_SET; gx = gx + 1) begin : g_set
      for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
        wire hit0 = wr_valid[0] && ev_set == gx && wr_entry[0] == gb;
        wire hit1 = wr_valid[1] && ev_set == gx && wr_entry[ENTRY_W] == gb;

        mtf_ram_1r1w #(
            .WIDTH(RES_W),
            .DEPTH(ROWS)
        ) u_ram (
            .clk  (clk),
            .rst_n(rst_n),
            .we   (hit0 || hit1),
            .waddr(hit0 ? wr_entry[1+:ROW_W] : wr_entry[ENTRY_W+1+:ROW_W]),
            .wdata(hit0 ? wr_data[0+:RES_W] : wr_data[RES_W+:RES_W]),
            .re   (send_real && send_set == gx && rd_entry[0] == gb),
            .raddr(rd_entry[1+:ROW_W]),
            .rdata(bank_rdata[gx*2+gb])
        );
      end
    end
  endgenerate

  assign trk_rd_data = bank_rdata[{rd_set_reg, rd_bank_reg}];

  // VERTEX FIELDS
  // A narrow copy of every stored fit, in flops, gives the vertex feed two
  // read ports of its own, so that it never competes with the reads of out.
  // Each entry is a register of its own rather than an array element, because
  // synthesis would infer a memory from the array and refuse it at full size.
  wire [N_SET*SET_FIELD_W-1:0] vtx_field;

  genvar gs;
  genvar ge;
  generate
    for (gs = 0; gs < N_SET; gs = gs + 1) begin : g_vtx_set
      for (ge = 0; ge < N_FIT; ge = ge + 1) begin : g_vtx_entry
        localparam [SET_W-1:0] SET = gs;
        localparam [ENTRY_W-1:0] ENTRY = ge;
        reg [VFIELD_W-1:0] field_reg;
        integer port;

        // Write ports, the last one that names the entry wins
        always @(posedge clk) begin
          for (port = 0; port < N_COMB; port = port + 1) begin
            if (wr_valid[port] && ev_set == SET && wr_entry[port*ENTRY_W+:ENTRY_W] == ENTRY) begin
              field_reg <= {
                wr_data[port*RES_W+TRK_SAT_BIT],
                wr_data[port*RES_W+TRK_MASK_LSB+:MASK_FIELD_W],
                wr_data[port*RES_W+TRK_QPT_LSB+:TRK_QPT_W],
                wr_data[port*RES_W+TRK_Z0_LSB+:TRK_Z0_W]
              };
            end
          end
        end

        assign vtx_field[gs*SET_FIELD_W+ge*VFIELD_W+:VFIELD_W] = field_reg;
      end
    end
  endgenerate

  // VERTEX FEED
  // The first pair is looked up in the issue cycle, one cycle before the
  // marker, so that every pair leaves registered two cycles after its lookup.
  reg vtx_run_reg;
  reg [VTX_STEP_W-1:0] vtx_step_reg;
  reg [SET_W-1:0] vtx_set_reg;
  reg vtx_real_reg;
  reg [NCAND_W-1:0] vtx_n_reg;

  wire vtx_look = issue || vtx_run_reg;
  wire [VTX_STEP_W-1:0] vtx_step = issue ? {VTX_STEP_W{1'b0}} : vtx_step_reg;
  wire [SET_W-1:0] vtx_set = issue ? evq_set_reg[iss] : vtx_set_reg;
  wire vtx_real = issue ? evq_claimed_reg[iss] : vtx_real_reg;
  wire [NCAND_W-1:0] vtx_n = issue ? evq_n_tracks_reg[iss] : vtx_n_reg;
  wire [NCAND_W-1:0] vtx_first = {{(NCAND_W - VTX_STEP_W) {1'b0}}, vtx_step} << 1;

  always @(posedge clk) begin
    if (!rst_n) begin
      vtx_run_reg  <= 1'b0;
      vtx_step_reg <= {VTX_STEP_W{1'b0}};
    end else if (vtx_look) begin
      vtx_run_reg  <= vtx_step != VTX_LAST_STEP;
      vtx_step_reg <= vtx_step + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      vtx_set_reg  <= evq_set_reg[iss];
      vtx_real_reg <= evq_claimed_reg[iss];
      vtx_n_reg    <= evq_n_tracks_reg[iss];
    end
  end

  // Lookup of the stored entry by sent-order index
  reg [VTX_LANES-1:0] vtx_hit_reg;
  reg [SET_W-1:0] vtx_rd_set_reg;
  reg [ENTRY_W-1:0] vtx_entry_reg[0:VTX_LANES-1];
  reg [NCAND_W-1:0] vtx_index_reg[0:VTX_LANES-1];
  wire [NCAND_W-1:0] vtx_index[0:VTX_LANES-1];
  integer vh;
  integer vk;

  assign vtx_index[0] = vtx_first;
  assign vtx_index[1] = vtx_first | {{(NCAND_W - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      vtx_hit_reg <= {VTX_LANES{1'b0}};
    end else begin
      for (vh = 0; vh < VTX_LANES; vh = vh + 1) begin
        vtx_hit_reg[vh] <= vtx_look && vtx_real && vtx_index[vh] < vtx_n;
      end
    end
  end

  always @(posedge clk) begin
    vtx_rd_set_reg <= vtx_set;
    for (vk = 0; vk < VTX_LANES; vk = vk + 1) begin
      vtx_entry_reg[vk] <= map_reg[vtx_set][vtx_index[vk][TRACK_INDEX_W-1:0]];
      vtx_index_reg[vk] <= vtx_index[vk];
    end
  end

  // Field read and track word
  wire [SET_FIELD_W-1:0] vtx_set_field = vtx_field[vtx_rd_set_reg*SET_FIELD_W+:SET_FIELD_W];
  wire [VTX_LANES*VT_W-1:0] vtx_word;

  genvar gv;
  generate
    for (gv = 0; gv < VTX_LANES; gv = gv + 1) begin : g_vtx_lane
      wire [VFIELD_W-1:0] field = vtx_set_field[vtx_entry_reg[gv]*VFIELD_W+:VFIELD_W];
      wire [TRK_Z0_W-1:0] z0 = field[0+:TRK_Z0_W];
      wire [TRK_QPT_W-1:0] qpt = field[TRK_Z0_W+:TRK_QPT_W];
      wire [MASK_FIELD_W-1:0] mask = field[TRK_Z0_W+TRK_QPT_W+:MASK_FIELD_W];
      wire sat = field[VFIELD_W-1];
      wire [TRK_QPT_W-1:0] qpt_abs = qpt[TRK_QPT_W-1] ? -qpt : qpt;
      wire [VTX_LAYERS_W-1:0] layers;

      mtf_track_sel_popcount #(
          .WIDTH(MASK_FIELD_W)
      ) u_layers (
          .bits (mask),
          .count(layers)
      );

      assign vtx_word[gv*VT_W+VT_Z0_LSB+:TRK_Z0_W] = z0;
      assign vtx_word[gv*VT_W+VT_QPT_LSB+:TRK_QPT_W] = qpt_abs;
      assign vtx_word[gv*VT_W+VT_LAYERS_LSB+:VTX_LAYERS_W] = layers;
      assign vtx_word[gv*VT_W+VT_SAT_BIT] = sat;
      assign vtx_word[gv*VT_W+VT_INDEX_LSB+:NCAND_W] = vtx_index_reg[gv];
    end
  endgenerate

  // Outputs
  integer vo;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_vtx_ev <= 1'b0;
      m_vtx_trk_valid <= {VTX_LANES{1'b0}};
      m_vtx_trk <= {(VTX_LANES * VT_W) {1'b0}};
    end else begin
      m_vtx_ev <= issue;
      for (vo = 0; vo < VTX_LANES; vo = vo + 1) begin
        m_vtx_trk_valid[vo] <= vtx_hit_reg[vo];
        m_vtx_trk[vo*VT_W+:VT_W] <= vtx_hit_reg[vo] ? vtx_word[vo*VT_W+:VT_W] : {VT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      m_vtx_ev_tag <= evq_tag_reg[iss];
      m_vtx_ev_n_tracks <= evq_n_tracks_reg[iss];
    end
  end

  // A small configuration sends fewer tracks than the index can count
  generate
    if (TRACK_INDEX_W < NCAND_W) begin : g_index_high
      wire unused_index_high = |trk_rd_index[NCAND_W-1:TRACK_INDEX_W];
    end
  endgenerate

endmodule
