// Output scoreboard for mtf_top: beats against the model, framing, timing and counters.

package mtf_scoreboard_pkg;

  import tb_pkg::*;

  localparam longint unsigned UNBOUNDED = 64'd1 << 40;
  localparam int unsigned CNT8_MAX = (1 << CNT8_W) - 1;

  // First edge, after S, that may sample rst_n low for an event's count to
  // stay when the datapath reset cuts it
  localparam integer CUT_EVENT = 1;  // EVENT_CNT
  localparam integer CUT_LANE = 37;  // LANE_ERR_CNT, lane status final
  localparam integer CUT_STUB_FULL = 46;  // STUB_DROP_CNT, every dropped stub
  localparam integer CUT_DROP = D_OUT - 1;  // EVT_DROP_CNT, dropped event due

  class mtf_scoreboard;
    slot_timer timer;

    // EXPECTED FRAMES OF THE CURRENT PHASE
    out_frame expected[$];
    int next;  // first expected frame neither received nor dropped
    longint unsigned header_first[$];  // per expected frame, 0 if not sent
    longint unsigned trailer_first[$];
    longint unsigned trailer_cycle[$];

    // RECEIVED FRAME
    bit frame_open;
    int open_index;
    int tracks_sent;
    longint unsigned last_frame_beat;  // transfer cycle of the frame's header or latest track
    bit any_trailer;
    longint unsigned last_trailer;  // transfer cycle of the latest trailer
    bit abort_pending;
    longint unsigned abort_first;  // abort trailer presented
    longint unsigned abort_cycle;  // abort trailer taken
    int header_dropped;  // DROPPED of the latest header

    // FIGURES
    int frames_received;
    int tracks_received;
    int frames_truncated;
    int frames_dropped;
    int longest_drop;  // most frames skipped before one header
    int aborts;
    int timing_checks;
    int trailer_checks;  // trailers whose presentation cycle was checked
    int vertices;  // trailers sent with VTX_VALID
    int cut_mask_bits;  // VTX_MASK bits of tracks cut from truncated frames
    longint unsigned worst_trailer_wait;  // trailer presented after S + D_VTX, cycles
    int worst_latency;
    int worst_stalled_latency;
    bit latency_seen;

    // EXPECTED REGISTER VALUES SINCE THE LAST REGISTER RESET
    longint unsigned count_min[int unsigned];
    longint unsigned count_max[int unsigned];
    logic [31:0] status_must;  // bits that must be set
    logic [31:0] status_may;  // bits that may be set

    // MODEL COUNTS OF EACH EXPECTED FRAME, WHEN GIVEN
    bit event_counts;
    longint unsigned event_list_full[$];
    longint unsigned event_fit_drop[$];
    bit event_kf_sat[$];

    function new(slot_timer shared_timer);
      timer = shared_timer;
      frames_received = 0;
      tracks_received = 0;
      frames_truncated = 0;
      frames_dropped = 0;
      longest_drop = 0;
      aborts = 0;
      timing_checks = 0;
      trailer_checks = 0;
      vertices = 0;
      cut_mask_bits = 0;
      worst_trailer_wait = 0;
      worst_latency = 0;
      worst_stalled_latency = 0;
      latency_seen = 1'b0;
      frame_open = 1'b0;
      abort_pending = 1'b0;
      any_trailer = 1'b0;
      clear_counts();
      expected.delete();
      next = 0;
    endfunction

    function void clear_counts();
      count_min.delete();
      count_max.delete();
      add_count(REG_EVENT_CNT, 0, 0);
      add_count(REG_TRACK_CNT, 0, 0);
      add_count(REG_STUB_DROP_CNT, 0, 0);
      add_count(REG_LIST_FULL_CNT, 0, 0);
      add_count(REG_FIT_DROP_CNT, 0, 0);
      add_count(REG_EVT_DROP_CNT, 0, 0);
      add_count(REG_TRUNC_CNT, 0, 0);
      add_count(REG_CAND_OVF_CNT, 0, 0);
      add_count(REG_LATE_FRAME_CNT, 0, 0);
      add_count(REG_VTX_CNT, 0, 0);
      for (int lane = 0; lane < N_LANE; lane++) add_count(REG_LANE_ERR_CNT + 4 * lane, 0, 0);
      status_must = '0;
      status_may = '0;
    endfunction

    function void add_count(int unsigned addr, longint unsigned low, longint unsigned high);
      if (!count_min.exists(addr)) begin
        count_min[addr] = 0;
        count_max[addr] = 0;
      end
      count_min[addr] += low;
      count_max[addr] = count_max[addr] >= UNBOUNDED || high >= UNBOUNDED ? UNBOUNDED :
          count_max[addr] + high;
    endfunction

    function void add_status(int bit_index, bit must);
      status_may[bit_index] = 1'b1;
      if (must) status_must[bit_index] = 1'b1;
    endfunction

    // PHASES
    // A phase is the run between two datapath resets, with its own expected
    // file from the model.
    function void start_phase(ref out_frame frames[$]);
      expected = frames;
      next = 0;
      event_counts = 1'b0;
      event_list_full.delete();
      event_fit_drop.delete();
      event_kf_sat.delete();
      header_first.delete();
      trailer_first.delete();
      trailer_cycle.delete();
      foreach (expected[i]) begin
        header_first.push_back(0);
        trailer_first.push_back(0);
        trailer_cycle.push_back(0);
      end
    endfunction

    // Called once the datapath is in reset, with the edge that first sampled
    // a reset input low. Frames not yet output are lost, and each event in
    // flight counts what the reset let it count.
    function void datapath_reset(longint unsigned reset_low, bit both_low);
      bit dropped[];
      if (frame_open && !both_low) abort_pending = 1'b1;
      if (both_low) abort_pending = 1'b0;
      frame_open = 1'b0;
      drops_before(reset_low, dropped);
      for (int i = next; i < expected.size() && i < timer.windows.size(); i++)
        cut_frame(expected[i], i, timer.windows[i].slot_start, reset_low,
                  dropped[i-next] && reset_low >= timer.windows[i].slot_start + CUT_DROP);
      note($sformatf("datapath reset at edge %0d: %0d of %0d expected frames output, %0d released",
                     reset_low, next, expected.size(), timer.windows.size()));
      expected.delete();
      next = 0;
      timer.reset();
    endfunction

    function void register_reset();
      clear_counts();
      timer.clear_late();
    endfunction

    // COUNTS OF AN EVENT CUT BY A DATAPATH RESET
    function void cut_frame(out_frame frame, int index, longint unsigned slot_start,
                            longint unsigned reset_low, bit dropped);
      int n;
      bit stubs_full;
      bit stubs_some;
      if (reset_low >= slot_start + CUT_EVENT) add_count(REG_EVENT_CNT, 1, 1);
      if (reset_low >= slot_start + CUT_LANE)
        for (int lane = 0; lane < N_LANE; lane++)
          if (frame.lane_status(lane) != LSTAT_OK) begin
            add_count(REG_LANE_ERR_CNT + 4 * lane, 1, 1);
            add_status(ST_LANE_ERR_LSB + lane, 1'b1);
          end
      n = int'(frame.header[HEAD_N_STUB_DROP_LSB+:CNT8_W]);
      stubs_full = reset_low >= slot_start + CUT_STUB_FULL;
      stubs_some = reset_low > slot_start;
      if (n != 0 && stubs_some) begin
        add_count(REG_STUB_DROP_CNT, stubs_full ? n : 0, n == CNT8_MAX ? UNBOUNDED : n);
        add_status(ST_STUB_DROP, stubs_full);
      end
      if (dropped) begin
        add_count(REG_EVT_DROP_CNT, 1, 1);
        add_status(ST_EVT_DROP, 1'b1);
        frames_dropped++;
      end
      flag_counts(frame, index, reset_low >= slot_start + D_OUT, stubs_some);
    endfunction

    // CAND_OVF_CNT, LIST_FULL_CNT, FIT_DROP_CNT and their STATUS bits, with
    // TRACK_OVF and KF_SAT, of one event: the full count, or when only some
    // is allowed, anything from nothing to the full count
    function void flag_counts(out_frame frame, int index, bit full, bit some);
      longint unsigned list_full;
      longint unsigned fit_drop;
      if (!some) return;
      if (frame.header[HEAD_CAND_OVF_BIT]) begin
        add_count(REG_CAND_OVF_CNT, full, 1);
        add_status(ST_CAND_OVF, full);
      end
      if (frame.header[HEAD_TRACK_OVF_BIT]) add_status(ST_TRACK_OVF, full);

      // The header flags bound the counts from below only, and the SAT bit
      // misses a fit that was not selected.
      if (!event_counts) begin
        if (frame.header[HEAD_LIST_FULL_BIT]) begin
          add_count(REG_LIST_FULL_CNT, full, UNBOUNDED);
          add_status(ST_LIST_FULL, full);
        end
        if (frame.header[HEAD_FIT_DROP_BIT]) begin
          add_count(REG_FIT_DROP_CNT, full, UNBOUNDED);
          add_status(ST_FIT_DROP, full);
        end
        if (frame.header[HEAD_SAT_BIT]) add_status(ST_KF_SAT, full);
        return;
      end

      // Model counts of the event
      list_full = event_list_full[index];
      fit_drop = event_fit_drop[index];
      if (list_full != 0) begin
        add_count(REG_LIST_FULL_CNT, full ? list_full : 0, list_full);
        add_status(ST_LIST_FULL, full);
      end
      if (fit_drop != 0) begin
        add_count(REG_FIT_DROP_CNT, full ? fit_drop : 0, fit_drop);
        add_status(ST_FIT_DROP, full);
      end
      if (event_kf_sat[index]) add_status(ST_KF_SAT, full);
    endfunction

    function longint unsigned at_record(int index);
      longint unsigned at;
      void'(record_cycle(index, at));
      return at;
    endfunction

    // Events not yet output that the output dropped whole before the reset.
    // An event reaching S + 46 finds held the records of the earlier frames
    // whose trailer has not been presented, and of the earlier events that
    // were neither output nor dropped. A dropped event is counted only when
    // it becomes due, so the count of one not yet due is lost with the reset.
    function void drops_before(longint unsigned reset_low, ref bit dropped[]);
      longint unsigned at;
      longint unsigned earlier;
      int held;
      dropped = new[expected.size() > next ? expected.size() - next : 0];
      for (int i = next; i < expected.size(); i++) begin
        if (i >= timer.windows.size() || reset_low < at_record(i)) break;
        at = at_record(i);
        held = 0;
        for (int j = 0; j < i; j++)
          if (j < next) begin
            if (header_first[j] != 0 && record_cycle(j, earlier) && earlier <= at
                && (trailer_first[j] == 0 || trailer_first[j] > at))
              held++;
          end else if (!dropped[j-next]) held++;
        dropped[i-next] = held >= RECORD_DEPTH;
      end
    endfunction

    // COUNTERS OF ONE EVENT
    function void count_frame(out_frame frame, int index, bit released, bit finished);
      int n;
      add_count(REG_EVENT_CNT, released, 1);
      for (int lane = 0; lane < N_LANE; lane++)
        if (frame.lane_status(lane) != LSTAT_OK) begin
          add_count(REG_LANE_ERR_CNT + 4 * lane, released, 1);
          add_status(ST_LANE_ERR_LSB + lane, released);
        end
      n = int'(frame.header[HEAD_N_STUB_DROP_LSB+:CNT8_W]);
      if (n != 0) begin
        add_count(REG_STUB_DROP_CNT, released ? n : 0, n == CNT8_MAX ? UNBOUNDED : n);
        add_status(ST_STUB_DROP, released);
      end
      flag_counts(frame, index, finished, 1'b1);
    endfunction

    // TIMING
    function bit due_cycle(int index, output longint unsigned due);
      due = 0;
      if (index >= timer.windows.size()) return 1'b0;
      due = timer.windows[index].slot_start + D_OUT;
      return 1'b1;
    endfunction

    function bit stalled_since(longint unsigned from);
      return sink_ever_low && sink_last_low >= from;
    endfunction

    // Check that the bench timer and the model agree on an event.
    function void check_release(int index);
      logic [EVENT_ID_W-1:0] ref_event;
      logic [BUNCH_ID_W-1:0] ref_bunch;
      if (index >= timer.windows.size()) begin
        error($sformatf("expected frame %0d (event 0x%0h) has no released slot in the bench timer",
                        index, expected[index].event_id()));
        return;
      end
      timer.windows[index].reference(ref_event, ref_bunch);
      if (ref_event != expected[index].header[HEAD_EVENT_LSB+:EVENT_ID_W]
          || ref_bunch != expected[index].header[HEAD_BUNCH_LSB+:BUNCH_ID_W])
        error($sformatf(
            "bench timer and model disagree on frame %0d: timer event 0x%0h bunch 0x%0h", index,
            ref_event, ref_bunch));
    endfunction

    // The output holds an event's record from S + 46 until its trailer is
    // presented. Records held by earlier frames when frame "index" reaches
    // S + 46, counting a trailer presented in that very cycle when
    // "inclusive" is set.
    function bit record_cycle(int index, output longint unsigned at);
      at = 0;
      if (index >= timer.windows.size()) return 1'b0;
      at = timer.windows[index].slot_start + L_IN + T_RECORD;
      return 1'b1;
    endfunction

    function int records_held(int index, bit inclusive);
      longint unsigned at;
      longint unsigned earlier;
      int count = 0;
      if (!record_cycle(index, at)) return 0;
      for (int i = 0; i < index; i++)
        if (header_first[i] != 0 && record_cycle(i, earlier) && earlier <= at
            && (trailer_first[i] > at || (inclusive && trailer_first[i] == at)))
          count++;
      return count;
    endfunction

    // BEATS
    function void beat(out_beat_t received);
      case (received.user)
        OBEAT_HEADER: header_beat(received);
        OBEAT_TRACK: track_beat(received);
        OBEAT_TRAILER: trailer_beat(received);
        default: error($sformatf("output beat with tuser 0: %032h", received.data));
      endcase
    endfunction

    function void header_beat(out_beat_t received);
      int found;
      bit matched;
      int dropped;
      longint unsigned due;
      longint unsigned ready_at;
      logic [OUT_DATA_W-1:0] mask;
      if (abort_pending) begin
        error("header sent before the abort trailer owed after a reset");
        abort_pending = 1'b0;
      end
      if (frame_open) error("header sent inside an open frame");
      frame_open = 1'b0;

      // Find the frame by event ID and tag.
      found = -1;
      for (int i = next; i < expected.size() && found < 0; i++)
        if (expected[i].header[HEAD_EVENT_LSB+:EVENT_ID_W] ==
            received.data[HEAD_EVENT_LSB+:EVENT_ID_W]
            && expected[i].header[HEAD_TAG_LSB+:TAG_W] == received.data[HEAD_TAG_LSB+:TAG_W])
          found = i;
      matched = found >= 0;
      if (!matched) begin
        for (int i = 0; i < next; i++)
          if (expected[i].header == received.data) begin
            error($sformatf("frame %0d (event 0x%0h) received again or out of order", i,
                            expected[i].event_id()));
            return;
          end
        if (next >= expected.size()) begin
          error($sformatf("unexpected header %032h after the last expected frame", received.data));
          return;
        end
        error($sformatf("header of frame %0d: %s", next, header_diff(expected[next].header,
                                                                     received.data)));
        found = next;
      end

      // Dropped events
      dropped = found - next;
      header_dropped = int'(received.data[HEAD_DROPPED_LSB+:CNT8_W]);
      if (received.data[HEAD_DROPPED_LSB+:CNT8_W] != (dropped > CNT8_MAX ? CNT8_MAX : dropped))
        error($sformatf("header of frame %0d: DROPPED %0d, %0d frames skipped", found,
                        received.data[HEAD_DROPPED_LSB+:CNT8_W], dropped));
      for (int i = next; i < found; i++) begin
        check_release(i);
        if (records_held(i, 1'b1) < RECORD_DEPTH)
          error($sformatf("frame %0d (event 0x%0h) dropped with %0d records held", i,
                          expected[i].event_id(), records_held(i, 1'b1)));
        count_frame(expected[i], i, 1'b1, 1'b1);
      end
      if (records_held(found, 1'b0) >= RECORD_DEPTH)
        error($sformatf("frame %0d (event 0x%0h) sent with %0d records held at S + %0d", found,
                        expected[found].event_id(), records_held(found, 1'b0),
                        L_IN + T_RECORD));
      if (dropped > longest_drop) longest_drop = dropped;
      if (dropped != 0) begin
        frames_dropped += dropped;
        add_count(REG_EVT_DROP_CNT, dropped, dropped);
        add_status(ST_EVT_DROP, 1'b1);
        note($sformatf("%0d frames dropped before frame %0d", dropped, found));
      end

      // Fields
      mask = '1;
      mask[HEAD_DROPPED_LSB+:CNT8_W] = '0;
      if (matched && (received.data & mask) != (expected[found].header & mask))
        error($sformatf("header of frame %0d: %s", found, header_diff(expected[found].header,
                                                                      received.data)));

      // Timing
      check_release(found);
      if (due_cycle(found, due)) begin
        ready_at = any_trailer && last_trailer >= due ? last_trailer + 1 : due;
        timing_checks++;
        if (received.first != ready_at)
          error($sformatf("header of frame %0d presented in cycle %0d, expected %0d (S %0d + %0d%s)",
                          found, received.first, ready_at, timer.windows[found].slot_start, D_OUT,
                          choose(ready_at != due, ", after the previous trailer", "")));
      end

      header_first[found] = received.first;
      last_frame_beat = received.cycle;
      next = found + 1;
      frame_open = 1'b1;
      open_index = found;
      tracks_sent = 0;
      frames_received++;
      count_frame(expected[found], found, 1'b1, 1'b1);
    endfunction

    function void track_beat(out_beat_t received);
      out_frame frame;
      int latency;
      longint unsigned due;
      if (!frame_open) begin
        error($sformatf("track beat outside a frame: %032h", received.data));
        return;
      end
      frame = expected[open_index];
      tracks_received++;
      last_frame_beat = received.cycle;
      add_count(REG_TRACK_CNT, 1, 1);
      if (tracks_sent >= frame.n_tracks()) begin
        error($sformatf("frame %0d: track %0d beyond the %0d expected", open_index, tracks_sent,
                        frame.n_tracks()));
        tracks_sent++;
        return;
      end
      if (due_cycle(open_index + 1, due) && received.first >= due)
        error($sformatf("frame %0d track %0d presented in cycle %0d, the next event was due in %0d",
                        open_index, tracks_sent, received.first, due));
      if (received.data != frame.track[tracks_sent])
        error($sformatf("frame %0d track %0d: expected %032h got %032h%s", open_index, tracks_sent,
                        frame.track[tracks_sent], received.data,
                        track_diff(frame.track[tracks_sent], received.data)));
      tracks_sent++;

      // Latency from the event's last input trailer
      if (open_index < timer.windows.size() && due_cycle(open_index, due)) begin
        latency = int'(received.cycle - timer.windows[open_index].last_input());
        if (stalled_since(due)) begin
          if (latency > worst_stalled_latency) worst_stalled_latency = latency;
        end else begin
          latency_seen = 1'b1;
          if (latency > worst_latency) worst_latency = latency;
          if (latency > LATENCY_LIMIT)
            error($sformatf("frame %0d track %0d left %0d cycles after the last input trailer",
                            open_index, tracks_sent - 1, latency));
        end
      end
    endfunction

    function void trailer_beat(out_beat_t received);
      out_frame frame;
      int n_sent;
      int n_cut;
      bit trunc;
      longint unsigned due_next;
      n_sent = int'(received.data[TRAIL_N_SENT_LSB+:NCAND_W]);
      n_cut = int'(received.data[TRAIL_N_CUT_LSB+:NCAND_W]);
      trunc = received.data[TRAIL_TRUNC_BIT];
      any_trailer = 1'b1;
      last_trailer = received.cycle;
      if (!received.last) error("trailer beat without tlast");

      // Abort trailer owed after a reset
      if (abort_pending) begin
        abort_pending = 1'b0;
        aborts++;
        add_status(ST_OUT_ABORT, 1'b1);
        abort_first = received.first;
        abort_cycle = received.cycle;
        note($sformatf("abort trailer %032h presented in cycle %0d, taken in cycle %0d",
                       received.data, received.first, received.cycle));
        if (received.data != OUT_DATA_W'(1) << TRAIL_ABORT_BIT)
          error($sformatf("first beat after reset %032h, expected the abort trailer %032h",
                          received.data, OUT_DATA_W'(1) << TRAIL_ABORT_BIT));
        return;
      end
      if (received.data[TRAIL_ABORT_BIT]) error("abort trailer without a reset");
      if (!frame_open) begin
        error($sformatf("trailer outside a frame: %032h", received.data));
        return;
      end
      frame = expected[open_index];
      frame_open = 1'b0;
      trailer_first[open_index] = received.first;
      trailer_cycle[open_index] = received.cycle;
      if (frame.trailer[TRAIL_VTX_VALID_BIT]) begin
        add_count(REG_VTX_CNT, 1, 1);
        vertices++;
      end

      // Frame with every track sent
      if (tracks_sent == frame.n_tracks()) begin
        if (received.data != frame.trailer)
          error($sformatf("trailer of frame %0d: expected %032h got %032h%s", open_index,
                          frame.trailer, received.data, trailer_diff(frame.trailer, received.data)));
        check_trailer_cycle(received, 1'b0);
        return;
      end

      // Truncated frame
      frames_truncated++;
      add_count(REG_TRUNC_CNT, 1, 1);
      add_status(ST_OUT_TRUNC, 1'b1);
      if (!trunc || n_cut == 0)
        error($sformatf("frame %0d ends after %0d of %0d tracks with TRUNC %0d and N_CUT %0d",
                        open_index, tracks_sent, frame.n_tracks(), trunc, n_cut));
      if (n_sent != tracks_sent)
        error($sformatf("truncated frame %0d: N_SENT %0d, %0d tracks sent", open_index, n_sent,
                        tracks_sent));
      if (n_sent + n_cut != frame.n_tracks())
        error($sformatf("truncated frame %0d: N_SENT %0d + N_CUT %0d, N_TRACKS %0d", open_index,
                        n_sent, n_cut, frame.n_tracks()));
      if (received.data[TRAIL_EVENT_LSB+:EVENT_ID_W] != frame.trailer[TRAIL_EVENT_LSB+:EVENT_ID_W]
          || received.data[TRAIL_TAG_LSB+:TAG_W] != frame.trailer[TRAIL_TAG_LSB+:TAG_W]
          || received.data[OUT_DATA_W-1:TRAIL_USED_W+TRAIL_VTX_W] != 0)
        error($sformatf("truncated frame %0d: trailer %032h, expected IDs of %032h", open_index,
                        received.data, frame.trailer));

      // The vertex is that of every selected track, cut or not
      for (int i = n_sent; i < frame.n_tracks() && i < OTRL_VTX_MASK_W; i++)
        if (frame.trailer[TRAIL_VTX_MASK_LSB+i]) cut_mask_bits++;
      if (received.data[TRAIL_VTX_VALID_BIT+:TRAIL_VTX_W] !=
          frame.trailer[TRAIL_VTX_VALID_BIT+:TRAIL_VTX_W])
        error($sformatf("truncated frame %0d: vertex fields of %032h, expected those of %032h%s",
                        open_index, received.data, frame.trailer,
                        trailer_diff(frame.trailer, received.data)));
      if (!due_cycle(open_index + 1, due_next))
        error($sformatf("frame %0d truncated with no later event due", open_index));
      else if (received.first < due_next)
        error($sformatf("frame %0d truncated in cycle %0d, before the next event is due in %0d",
                        open_index, received.first, due_next));
      check_trailer_cycle(received, 1'b1);
    endfunction

    // The trailer is presented in the later of the cycle after the frame's
    // last beat and S + D_VTX. A truncated trailer also waits for the next
    // event to become due, since the header of a late frame may be followed
    // by idle cycles that the cut falls into.
    function void check_trailer_cycle(out_beat_t received, bit truncated);
      longint unsigned ready_at;
      longint unsigned due_next;
      if (open_index >= timer.windows.size()) return;
      ready_at = timer.windows[open_index].slot_start + D_VTX;
      if (last_frame_beat + 1 > ready_at) ready_at = last_frame_beat + 1;
      if (truncated && due_cycle(open_index + 1, due_next) && due_next > ready_at)
        ready_at = due_next;
      trailer_checks++;
      if (received.first > timer.windows[open_index].slot_start + D_VTX
          && received.first - timer.windows[open_index].slot_start - D_VTX > worst_trailer_wait)
        worst_trailer_wait = received.first - timer.windows[open_index].slot_start - D_VTX;
      if (received.first != ready_at)
        error($sformatf("trailer of frame %0d presented in cycle %0d, expected %0d (S %0d + %0d, %s in %0d)",
                        open_index, received.first, ready_at, timer.windows[open_index].slot_start,
                        D_VTX, choose(tracks_sent == 0, "header taken", "last track taken"),
                        last_frame_beat));
    endfunction

    // END OF A PHASE THAT WAS NOT CUT BY A RESET
    function void finish_phase();
      if (abort_pending) error("abort trailer owed after a reset was never sent");
      if (frame_open) error($sformatf("frame %0d never ended", open_index));
      if (next < expected.size()) begin
        error($sformatf("%0d of %0d expected frames never received, first event 0x%0h",
                        expected.size() - next, expected.size(), expected[next].event_id()));
        for (int i = next; i < expected.size(); i++) count_frame(expected[i], i, 1'b0, 1'b0);
      end
      if (timer.windows.size() != expected.size())
        error($sformatf("bench timer released %0d events, model expects %0d frames",
                        timer.windows.size(), expected.size()));
    endfunction

    // REPORTS
    function string header_diff(logic [OUT_DATA_W-1:0] want, logic [OUT_DATA_W-1:0] got);
      string text;
      text = "";
      if (want[HEAD_EVENT_LSB+:EVENT_ID_W] != got[HEAD_EVENT_LSB+:EVENT_ID_W])
        text = {text, $sformatf(" EVENT_ID %0h/%0h", want[HEAD_EVENT_LSB+:EVENT_ID_W],
                                got[HEAD_EVENT_LSB+:EVENT_ID_W])};
      if (want[HEAD_BUNCH_LSB+:BUNCH_ID_W] != got[HEAD_BUNCH_LSB+:BUNCH_ID_W])
        text = {text, $sformatf(" BUNCH_ID %0h/%0h", want[HEAD_BUNCH_LSB+:BUNCH_ID_W],
                                got[HEAD_BUNCH_LSB+:BUNCH_ID_W])};
      for (int lane = 0; lane < N_LANE; lane++)
        if (want[HEAD_STATUS_LSB+LSTAT_W*lane+:LSTAT_W] != got[HEAD_STATUS_LSB+LSTAT_W*lane+:LSTAT_W])
          text = {text, $sformatf(" LANE_STATUS[%0d] %0d/%0d", lane,
                                  want[HEAD_STATUS_LSB+LSTAT_W*lane+:LSTAT_W],
                                  got[HEAD_STATUS_LSB+LSTAT_W*lane+:LSTAT_W])};
      text = {text, field_diff("N_TRACKS", want, got, HEAD_N_TRACKS_LSB, NCAND_W)};
      text = {text, field_diff("N_CAND", want, got, HEAD_N_CAND_LSB, NCAND_W)};
      text = {text, field_diff("CAND_OVF", want, got, HEAD_CAND_OVF_BIT, 1)};
      text = {text, field_diff("LIST_FULL", want, got, HEAD_LIST_FULL_BIT, 1)};
      text = {text, field_diff("FIT_DROP", want, got, HEAD_FIT_DROP_BIT, 1)};
      text = {text, field_diff("TRACK_OVF", want, got, HEAD_TRACK_OVF_BIT, 1)};
      text = {text, field_diff("SAT", want, got, HEAD_SAT_BIT, 1)};
      text = {text, field_diff("TAG", want, got, HEAD_TAG_LSB, TAG_W)};
      text = {text, field_diff("N_STUBS", want, got, HEAD_N_STUBS_LSB, NSTUBS_W)};
      text = {text, field_diff("N_STUB_DROP", want, got, HEAD_N_STUB_DROP_LSB, CNT8_W)};
      text = {text, field_diff("N_OVERLAP", want, got, HEAD_N_OVERLAP_LSB, CNT8_W)};
      text = {text, field_diff("reserved", want, got, HEAD_N_OVERLAP_LSB + CNT8_W,
                               OUT_DATA_W - HEAD_N_OVERLAP_LSB - CNT8_W)};
      return $sformatf("expected %032h got %032h (expected/got:%s)", want, got, text);
    endfunction

    function string track_diff(logic [OUT_DATA_W-1:0] want, logic [OUT_DATA_W-1:0] got);
      string text;
      text = "";
      text = {text, field_diff("QPT", want, got, TRK_QPT_LSB, TRK_QPT_W)};
      text = {text, field_diff("PHI0", want, got, TRK_PHI0_LSB, TRK_PHI0_W)};
      text = {text, field_diff("COT", want, got, TRK_COT_LSB, TRK_COT_W)};
      text = {text, field_diff("Z0", want, got, TRK_Z0_LSB, TRK_Z0_W)};
      text = {text, field_diff("CHI2_RPHI", want, got, TRK_CHI2_RPHI_LSB, CHI2_W)};
      text = {text, field_diff("CHI2_RZ", want, got, TRK_CHI2_RZ_LSB, CHI2_W)};
      text = {text, field_diff("LAYER_MASK", want, got, TRK_MASK_LSB, N_LAYER)};
      text = {text, field_diff("STUB_REF", want, got, TRK_REF_LSB, N_LAYER * TRK_REF_W)};
      text = {text, field_diff("FIT_ID", want, got, TRK_FIT_ID_LSB, FIT_ID_W)};
      text = {text, field_diff("SAT", want, got, TRK_SAT_BIT, 1)};
      return {" (expected/got:", text, ")"};
    endfunction

    function string trailer_diff(logic [OUT_DATA_W-1:0] want, logic [OUT_DATA_W-1:0] got);
      string text;
      text = "";
      text = {text, field_diff("N_SENT", want, got, TRAIL_N_SENT_LSB, NCAND_W)};
      text = {text, field_diff("N_CUT", want, got, TRAIL_N_CUT_LSB, NCAND_W)};
      text = {text, field_diff("TRUNC", want, got, TRAIL_TRUNC_BIT, 1)};
      text = {text, field_diff("ABORT", want, got, TRAIL_ABORT_BIT, 1)};
      text = {text, field_diff("EVENT_ID", want, got, TRAIL_EVENT_LSB, EVENT_ID_W)};
      text = {text, field_diff("TAG", want, got, TRAIL_TAG_LSB, TAG_W)};
      text = {text, field_diff("VTX_VALID", want, got, TRAIL_VTX_VALID_BIT, 1)};
      text = {text, field_diff("VTX_Z0", want, got, TRAIL_VTX_Z0_LSB, VTX_Z0_W)};
      text = {text, field_diff("VTX_SUM", want, got, TRAIL_VTX_SUM_LSB, VTX_SUM_W)};
      text = {text, field_diff("VTX_MASK", want, got, TRAIL_VTX_MASK_LSB, OTRL_VTX_MASK_W)};
      text = {text, field_diff("reserved", want, got, TRAIL_USED_W + TRAIL_VTX_W,
                               OUT_DATA_W - TRAIL_USED_W - TRAIL_VTX_W)};
      return {" (expected/got:", text, ")"};
    endfunction

    function string field_diff(string name, logic [OUT_DATA_W-1:0] want,
                               logic [OUT_DATA_W-1:0] got, int lsb, int width);
      logic [OUT_DATA_W-1:0] a;
      logic [OUT_DATA_W-1:0] b;
      a = (want >> lsb) & ((128'd1 << width) - 1);
      b = (got >> lsb) & ((128'd1 << width) - 1);
      return choose(a == b, "", $sformatf(" %s %0h/%0h", name, a, b));
    endfunction
  endclass

endpackage
