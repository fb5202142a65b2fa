// Unit testbench of mtf_track_sel: the fits of two events against the selection rules and the vertex feed, or a fit that breaks the handoff rule.

module tb_track_sel;

  `include "mtf_defs.vh"

  localparam integer OWNED_HI = (SECTOR_BINS / 2) << PHI_BIN_SHIFT;
  localparam integer PHI0_MAX = (1 << (TRK_PHI0_W - 1)) - 1;
  localparam integer DUP_SHARED = 4;
  localparam integer REFS_W = N_LAYER * TRK_REF_W;
  localparam integer FIRST_FIT = 216;  // earliest retire after S_F
  localparam integer LAST_FIT = 251;  // latest retire after S_F
  localparam integer FIRST_S_F = 8;  // S_F of event 0, cycles after reset
  localparam integer CHI2_CUT = 320;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N_COMB-1:0] s_res_valid = '0;
  logic [N_COMB*RES_W-1:0] s_res_data;
  logic [N_COMB*TAG_W-1:0] s_res_tag;
  logic s_kev_valid = 1'b0;
  logic [TAG_W-1:0] s_kev_tag;
  logic [EVF_W-1:0] s_kev_flags;
  logic [NFIT_W-1:0] s_kev_nfit;
  logic m_sel_valid;
  logic [TAG_W-1:0] m_sel_tag;
  logic [NCAND_W-1:0] m_sel_n_tracks;
  logic [EVF_W-1:0] m_sel_flags;
  logic m_sel_track_ovf;
  logic m_sel_sat;
  logic [NCAND_W-1:0] trk_rd_index = '0;
  logic [RES_W-1:0] trk_rd_data;
  logic trk_release = 1'b0;
  logic m_vtx_ev;
  logic [TAG_W-1:0] m_vtx_ev_tag;
  logic [NCAND_W-1:0] m_vtx_ev_n_tracks;
  logic [1:0] m_vtx_trk_valid;
  logic [2*VT_W-1:0] m_vtx_trk;

  mtf_track_sel dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_res_valid      (s_res_valid),
      .s_res_data       (s_res_data),
      .s_res_tag        (s_res_tag),
      .s_kev_valid      (s_kev_valid),
      .s_kev_tag        (s_kev_tag),
      .s_kev_flags      (s_kev_flags),
      .s_kev_nfit       (s_kev_nfit),
      .cfg_chi2_cut     (CHI2_CUT_W'(CHI2_CUT)),
      .m_sel_valid      (m_sel_valid),
      .m_sel_tag        (m_sel_tag),
      .m_sel_n_tracks   (m_sel_n_tracks),
      .m_sel_flags      (m_sel_flags),
      .m_sel_track_ovf  (m_sel_track_ovf),
      .m_sel_sat        (m_sel_sat),
      .trk_rd_index     (trk_rd_index),
      .trk_rd_data      (trk_rd_data),
      .trk_release      (trk_release),
      .m_vtx_ev         (m_vtx_ev),
      .m_vtx_ev_tag     (m_vtx_ev_tag),
      .m_vtx_ev_n_tracks(m_vtx_ev_n_tracks),
      .m_vtx_trk_valid  (m_vtx_trk_valid),
      .m_vtx_trk        (m_vtx_trk)
  );

  always #5 clk = ~clk;

  int cycle = 0;  // rising edges since reset
  int error_count = 0;
  int results_seen = 0;

  function automatic void error(string message);
    if (++error_count <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // FIT FIELDS
  typedef logic [RES_W-1:0] beat_t;

  function automatic int abs_qpt(beat_t beat);
    int qpt = int'($signed(beat[TRK_QPT_LSB+:TRK_QPT_W]));
    return qpt < 0 ? -qpt : qpt;
  endfunction

  function automatic int phi0(beat_t beat);
    return int'($signed(beat[TRK_PHI0_LSB+:TRK_PHI0_W]));
  endfunction

  function automatic int chi2_sum(beat_t beat);
    return int'(beat[TRK_CHI2_RPHI_LSB+:CHI2_W]) + int'(beat[TRK_CHI2_RZ_LSB+:CHI2_W]);
  endfunction

  function automatic int layers(beat_t beat);
    return $countones(beat[TRK_MASK_LSB+:N_LAYER]);
  endfunction

  function automatic int fit_id(beat_t beat);
    return int'(beat[TRK_FIT_ID_LSB+:FIT_ID_W]);
  endfunction

  function automatic int shared_stubs(beat_t a, beat_t b);
    int count = 0;
    for (int l = 0; l < N_LAYER; l++)
      if (a[TRK_MASK_LSB+l] && b[TRK_MASK_LSB+l] &&
          a[TRK_REF_LSB+l*TRK_REF_W+:TRK_REF_W] == b[TRK_REF_LSB+l*TRK_REF_W+:TRK_REF_W])
        count++;
    return count;
  endfunction

  // a removes its duplicate b
  function automatic bit ranks_above(beat_t a, beat_t b);
    if (layers(a) != layers(b)) return layers(a) > layers(b);
    if (chi2_sum(a) != chi2_sum(b)) return chi2_sum(a) < chi2_sum(b);
    return fit_id(a) < fit_id(b);
  endfunction

  function automatic bit sent_before(beat_t a, beat_t b);
    if (abs_qpt(a) != abs_qpt(b)) return abs_qpt(a) < abs_qpt(b);
    return fit_id(a) < fit_id(b);
  endfunction

  // REFERENCE SELECTION
  typedef struct {
    logic [TAG_W-1:0] tag;
    logic [EVF_W-1:0] flags;
    beat_t fits[$];
    beat_t sent[$];
    bit ovf;
    bit sat;
    int cut;  // fits stopped by each rule
    int duplicate_key[3];  // by layers, chi-square, fit ID
    int owner;
    int qpt_tie;  // sent tracks of equal |QPT|
    int sat_unsent;  // kept past the first N_TRACK with SAT set
  } event_t;

  function automatic event_t select(event_t ev);
    beat_t kept[$];
    foreach (ev.fits[i]) begin
      bit beaten = 1'b0;
      if (chi2_sum(ev.fits[i]) > CHI2_CUT) begin
        ev.cut++;
        continue;
      end
      foreach (ev.fits[j])
        if (!beaten && j != i && chi2_sum(ev.fits[j]) <= CHI2_CUT &&
            shared_stubs(ev.fits[i], ev.fits[j]) >= DUP_SHARED &&
            ranks_above(ev.fits[j], ev.fits[i])) begin
          beaten = 1'b1;
          if (layers(ev.fits[j]) != layers(ev.fits[i])) ev.duplicate_key[0]++;
          else if (chi2_sum(ev.fits[j]) != chi2_sum(ev.fits[i])) ev.duplicate_key[1]++;
          else ev.duplicate_key[2]++;
        end
      if (beaten) continue;
      if (phi0(ev.fits[i]) < -OWNED_HI || phi0(ev.fits[i]) >= OWNED_HI) ev.owner++;
      else kept.push_back(ev.fits[i]);
    end

    // Insertion sort by |QPT|, then fit ID
    for (int i = 1; i < kept.size(); i++)
      for (int j = i; j > 0 && sent_before(kept[j], kept[j-1]); j--) begin
        beat_t swap = kept[j];
        kept[j] = kept[j-1];
        kept[j-1] = swap;
      end

    ev.sent.delete();
    ev.sat = 1'b0;
    foreach (kept[i]) begin
      if (i >= N_TRACK) begin
        ev.sat_unsent += int'(kept[i][TRK_SAT_BIT]);
        continue;
      end
      ev.sent.push_back(kept[i]);
      ev.sat |= kept[i][TRK_SAT_BIT];
      if (i > 0 && abs_qpt(kept[i]) == abs_qpt(kept[i-1])) ev.qpt_tie++;
    end
    ev.ovf = kept.size() > N_TRACK;
    return ev;
  endfunction

  // STIMULUS
  // Only the largest |QPT| saturates, so that an event of more than N_TRACK
  // kept fits has its saturated tracks among those not sent.
  function automatic beat_t random_fit(int id);
    int qpt_values[] = '{0, 5, 600, 600, 2047, 30000, 65535};
    int qpt = qpt_values[$urandom_range(qpt_values.size() - 1)];
    int phi = $urandom_range(2 * PHI0_MAX + 1) - PHI0_MAX - 1;
    int chi_rphi = $urandom_range(200);
    int chi_rz = $urandom_range(200);
    logic [N_LAYER-1:0] mask = '1;
    logic [REFS_W-1:0] refs = REFS_W'({$urandom, $urandom});
    beat_t beat;

    if ($urandom_range(1) != 0) qpt = -qpt;

    repeat ($urandom_range(2)) mask[$urandom_range(N_LAYER - 1)] = 1'b0;
    for (int l = 0; l < N_LAYER; l++) if (!mask[l]) refs[l*TRK_REF_W+:TRK_REF_W] = '0;

    beat = RES_W'({$urandom, $urandom, $urandom, $urandom});
    beat[TRK_QPT_LSB+:TRK_QPT_W] = TRK_QPT_W'(qpt);
    beat[TRK_PHI0_LSB+:TRK_PHI0_W] = TRK_PHI0_W'(phi);
    beat[TRK_CHI2_RPHI_LSB+:CHI2_W] = CHI2_W'(chi_rphi);
    beat[TRK_CHI2_RZ_LSB+:CHI2_W] = CHI2_W'(chi_rz);
    beat[TRK_MASK_LSB+:N_LAYER] = mask;
    beat[TRK_REF_LSB+:REFS_W] = refs;
    beat[TRK_FIT_ID_LSB+:FIT_ID_W] = FIT_ID_W'(id);
    beat[TRK_SAT_BIT] = qpt == 65535 || qpt == -65535;
    return beat;
  endfunction

  // Fit schedule, two slots per cycle, keyed by cycle
  logic [N_COMB-1:0] plan_valid[int];
  logic [N_COMB*RES_W-1:0] plan_data[int];
  logic [N_COMB*TAG_W-1:0] plan_tag[int];

  function automatic void plan_fit(int at, int slot, logic [TAG_W-1:0] tag, beat_t beat);
    if (!plan_valid.exists(at)) begin
      plan_valid[at] = '0;
      plan_data[at] = '0;
      plan_tag[at] = '0;
    end
    plan_valid[at][slot] = 1'b1;
    plan_data[at][slot*RES_W+:RES_W] = beat;
    plan_tag[at][slot*TAG_W+:TAG_W] = tag;
  endfunction

  // Spreads the fits over the cycles from pinned to far, in random order, with
  // at least one fit in the pinned cycle.
  function automatic void plan_event(event_t ev, int pinned, int far);
    int order[$];
    int step = far >= pinned ? 1 : -1;
    int at = pinned;
    foreach (ev.fits[i]) order.push_back(i);
    order.shuffle();
    while (order.size() > 0) begin
      int left = (far - at) * step + 1;
      int take = order.size() >= 2 * left - 1 ? 2 : $urandom_range(2);
      if (at == pinned && take == 0) take = 1;
      if (take > order.size()) take = order.size();
      if (take == 2) begin
        plan_fit(at, 0, ev.tag, ev.fits[order.pop_front()]);
        plan_fit(at, 1, ev.tag, ev.fits[order.pop_front()]);
      end else if (take == 1) begin
        plan_fit(at, $urandom_range(1), ev.tag, ev.fits[order.pop_front()]);
      end
      at += step;
    end
  endfunction

  int marker_cycle[$];
  event_t events[$];

  // Adds to the last event a passing, owned, saturated fit and a copy of it
  // with the stubs of moved layers changed, one layer fewer when drop is set,
  // and a chi-square larger by chi_step.
  function automatic void add_pair(int moved, bit drop, int chi_step);
    beat_t base = random_fit(events[$].fits.size());
    beat_t copy;
    base[TRK_QPT_LSB+:TRK_QPT_W] = TRK_QPT_W'(65535);
    base[TRK_PHI0_LSB+:TRK_PHI0_W] = '0;
    base[TRK_CHI2_RPHI_LSB+:CHI2_W] = CHI2_W'(100);
    base[TRK_CHI2_RZ_LSB+:CHI2_W] = CHI2_W'(100);
    base[TRK_MASK_LSB+:N_LAYER] = '1;
    base[TRK_SAT_BIT] = 1'b1;
    copy = base;
    copy[TRK_FIT_ID_LSB+:FIT_ID_W] = FIT_ID_W'(events[$].fits.size() + 1);
    copy[TRK_CHI2_RPHI_LSB+:CHI2_W] = CHI2_W'(100 + chi_step);
    for (int l = 0; l < moved; l++) copy[TRK_REF_LSB+l*TRK_REF_W] ^= 1'b1;
    if (drop) begin
      copy[TRK_MASK_LSB+N_LAYER-1] = 1'b0;
      copy[TRK_REF_LSB+(N_LAYER-1)*TRK_REF_W+:TRK_REF_W] = '0;
    end
    events[$].fits.push_back(base);
    events[$].fits.push_back(copy);
  endfunction

  function automatic void add_event(int fits);
    event_t ev;
    ev.tag = TAG_W'(events.size());
    ev.flags = EVF_W'($urandom);
    for (int i = 0; i < fits; i++) ev.fits.push_back(random_fit(i));
    marker_cycle.push_back(FIRST_S_F + events.size() * EVENT_PERIOD + T_FIT_DEADLINE);
    events.push_back(ev);
  endfunction

  // DRIVERS
  always @(posedge clk) cycle <= rst_n ? cycle + 1 : 0;

  always @(negedge clk) begin
    s_res_valid = '0;
    s_kev_valid = 1'b0;
    if (rst_n && plan_valid.exists(cycle)) begin
      s_res_valid = plan_valid[cycle];
      s_res_data  = plan_data[cycle];
      s_res_tag   = plan_tag[cycle];
    end
    foreach (marker_cycle[e])
      if (rst_n && cycle == marker_cycle[e]) begin
        s_kev_valid = 1'b1;
        s_kev_tag   = events[e].tag;
        s_kev_flags = events[e].flags;
        s_kev_nfit  = NFIT_W'(events[e].fits.size());
      end
  end

  // Reads the tracks of each result, then releases its set
  task automatic read_results();
    foreach (events[e]) begin
      do @(negedge clk); while (!m_sel_valid);
      if (m_sel_tag !== events[e].tag || m_sel_flags !== events[e].flags)
        error($sformatf("result %0d: tag %0d flags %02h, expected %0d %02h", e, m_sel_tag,
                        m_sel_flags, events[e].tag, events[e].flags));
      if (m_sel_n_tracks !== NCAND_W'(events[e].sent.size()) ||
          m_sel_track_ovf !== events[e].ovf || m_sel_sat !== events[e].sat)
        error($sformatf("event %0d: %0d tracks, ovf %b, sat %b, expected %0d, %b, %b", e,
                        m_sel_n_tracks, m_sel_track_ovf, m_sel_sat, events[e].sent.size(),
                        events[e].ovf, events[e].sat));
      foreach (events[e].sent[k]) begin
        trk_rd_index = NCAND_W'(k);
        @(negedge clk);
        if (trk_rd_data !== events[e].sent[k])
          error($sformatf("event %0d track %0d: fit %0d, expected fit %0d", e, k,
                          fit_id(trk_rd_data), fit_id(events[e].sent[k])));
      end
      trk_release = 1'b1;
      @(negedge clk);
      trk_release = 1'b0;
    end
  endtask

  always @(posedge clk) if (rst_n && m_sel_valid) results_seen++;

  // VERTEX FEED
  // Each marker against its event, and the tracks of the following cycles
  // against the event's selected tracks, two a cycle in sent order.
  int vtx_markers = 0;
  int vtx_step = -1;

  always @(posedge clk) begin
    if (rst_n && m_vtx_ev) begin
      if (vtx_markers >= events.size()) error("vertex marker without an event");
      else if (m_vtx_ev_tag !== events[vtx_markers].tag ||
               m_vtx_ev_n_tracks !== NCAND_W'(events[vtx_markers].sent.size()))
        error($sformatf("vertex marker %0d: tag %0d, %0d tracks, expected %0d, %0d", vtx_markers,
                        m_vtx_ev_tag, m_vtx_ev_n_tracks, events[vtx_markers].tag,
                        events[vtx_markers].sent.size()));
      if (vtx_step >= 0) error("vertex marker during a feed");
      vtx_step = 0;
      vtx_markers++;
    end else if (rst_n && vtx_step >= 0) begin
      for (int lane = 0; lane < 2; lane++) begin
        automatic int index = 2 * vtx_step + lane;
        automatic logic [VT_W-1:0] word = m_vtx_trk[lane*VT_W+:VT_W];
        beat_t beat;
        automatic logic [VT_W-1:0] expected = '0;
        if (index < events[vtx_markers-1].sent.size()) begin
          beat = events[vtx_markers-1].sent[index];
          expected[VT_Z0_LSB+:TRK_Z0_W] = beat[TRK_Z0_LSB+:TRK_Z0_W];
          expected[VT_QPT_LSB+:TRK_QPT_W] = TRK_QPT_W'(abs_qpt(beat));
          expected[VT_LAYERS_LSB+:VTX_LAYERS_W] = VTX_LAYERS_W'($countones(
              beat[TRK_MASK_LSB+:N_LAYER]
          ));
          expected[VT_SAT_BIT] = beat[TRK_SAT_BIT];
          expected[VT_INDEX_LSB+:NCAND_W] = NCAND_W'(index);
        end
        if (m_vtx_trk_valid[lane] !== (index < events[vtx_markers-1].sent.size()) ||
            word !== expected)
          error($sformatf("vertex event %0d index %0d: valid %b word %h, expected %h",
                          vtx_markers - 1, index, m_vtx_trk_valid[lane], word, expected));
      end
      vtx_step = vtx_step == N_TRACK / 2 - 1 ? -1 : vtx_step + 1;
    end else if (rst_n && m_vtx_trk_valid != '0) begin
      error("vertex track outside a feed");
    end
  end

  // Adds an event of N_TRACK + 3 fits that pass the cut and are owned but
  // for one on each side of the cut and of the owned range, so that exactly
  // N_TRACK are kept.
  function automatic void add_edge_event();
    int chi2_rz[7] = '{CHI2_CUT - 160, CHI2_CUT - 160, CHI2_CUT - 159, 0, 0, 0, 0};
    int phi[7] = '{0, 0, 0, -OWNED_HI, OWNED_HI - 1, -OWNED_HI - 1, OWNED_HI};
    add_event(N_TRACK + 3);
    for (int i = 0; i < N_TRACK + 3; i++) begin
      beat_t fit = events[$].fits[i];
      fit[TRK_CHI2_RPHI_LSB+:CHI2_W] = CHI2_W'(160);
      fit[TRK_CHI2_RZ_LSB+:CHI2_W] = CHI2_W'(i < 7 ? chi2_rz[i] : i);
      fit[TRK_PHI0_LSB+:TRK_PHI0_W] = TRK_PHI0_W'(i < 7 ? phi[i] : 0);
      events[$].fits[i] = fit;
    end
  endfunction

  // TESTS
  // Legal: event 1 sends its first fit in the cycle after the last fit of
  // event 0, the closest that the interface allows. Event 2 follows event 1
  // as closely where the random order allows.
  task automatic test_legal();
    add_event(N_FIT);
    add_event(14);

    // Pairs of event 1: a duplicate removed by layers, by chi-square either
    // way and by fit ID, and a pair of three shared stubs that both stay
    add_pair(1, 1'b1, 0);
    add_pair(1, 1'b0, 1);
    add_pair(2, 1'b0, 0);
    add_pair(2, 1'b0, -1);
    add_pair(3, 1'b0, 0);
    add_edge_event();
    foreach (events[e]) begin
      events[e] = select(events[e]);
      $display("NOTE event %0d: %0d fits, %0d cut, duplicates %0d %0d %0d, %0d not owned", e,
               events[e].fits.size(), events[e].cut, events[e].duplicate_key[0],
               events[e].duplicate_key[1], events[e].duplicate_key[2], events[e].owner);
      $display("NOTE event %0d: %0d sent, %0d |QPT| ties, overflow %b, SAT %b (%0d not sent)",
               e, events[e].sent.size(), events[e].qpt_tie, events[e].ovf, events[e].sat,
               events[e].sat_unsent);
    end
    plan_event(events[0], FIRST_S_F + LAST_FIT, FIRST_S_F + FIRST_FIT);
    plan_event(events[1], FIRST_S_F + LAST_FIT + 1, FIRST_S_F + EVENT_PERIOD + LAST_FIT);
    plan_event(events[2], FIRST_S_F + 2 * EVENT_PERIOD + FIRST_FIT,
               FIRST_S_F + 2 * EVENT_PERIOD + LAST_FIT);
    foreach (events[1].duplicate_key[k])
      if (events[1].duplicate_key[k] == 0) error($sformatf("no duplicate removed by key %0d", k));
    if (events[2].cut != 1 || events[2].owner != 2 || events[2].sent.size() != N_TRACK ||
        events[2].ovf || !events[0].ovf || events[0].qpt_tie == 0 || events[0].sat ||
        events[0].sat_unsent == 0 || !events[1].sat)
      error("the stimulus does not reach every selection rule");

    rst_n = 1'b1;
    read_results();
    repeat (EVENT_PERIOD) @(negedge clk);
    if (results_seen != events.size())
      error($sformatf("%0d results, expected %0d", results_seen, events.size()));
    if (vtx_markers != events.size())
      error($sformatf("%0d vertex markers, expected %0d", vtx_markers, events.size()));
    if (error_count == 0) $display("PASS track_sel");
    else $display("FAIL track_sel (%0d errors)", error_count);
  endtask

  // Broken rule: a fit of event 1 arrives in the cycle of the last fit of
  // event 0, so a_no_handoff_write must fail one cycle later.
  task automatic test_break_handoff();
    int last = FIRST_S_F + LAST_FIT;
    beat_t final_fit;
    add_event(6);
    add_event(4);
    final_fit = events[0].fits.pop_back();
    plan_event(events[0], last - 1, FIRST_S_F + FIRST_FIT);
    events[0].fits.push_back(final_fit);
    plan_fit(last, 0, events[0].tag, final_fit);
    plan_fit(last, 1, events[1].tag, events[1].fits[0]);

    rst_n = 1'b1;
    wait (cycle == last + 1);
    @(posedge clk);
    $display("EXPECT a_no_handoff_write at [%0t]", $time);
    repeat (4) @(negedge clk);
    if (error_count == 0) $display("END track_sel +break_handoff");
    else $display("FAIL track_sel +break_handoff (%0d errors)", error_count);
  endtask

  initial begin
    repeat (4) @(negedge clk);
    if ($test$plusargs("break_handoff")) test_break_handoff();
    else test_legal();
    $finish;
  end

  initial begin
    repeat (1000) @(posedge clk);
    $display("FAIL track_sel (watchdog at cycle %0d)", cycle);
    $finish;
  end

endmodule
