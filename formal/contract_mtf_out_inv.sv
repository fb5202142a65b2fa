// Induction invariants of the mtf_out contract proof: due queue, record FIFO and frame state follow the record history.

module mtf_out_contract_inv #(
    parameter bit TIMING = 1'b0  // 1: add the invariants that hold while tready stays high
) (
    clk,
    rst_n,
    seen,
    age,
    tag,
    event_id,
    bunch_id,
    frame_open,
    frame_tag,
    frame_tracks,
    beats,
    first_header,
    after_reset,
    resumed,
    ready,
    owed,
    since_due,
    now,
    dueq_wr,
    dueq_rd,
    dueq_stamp,
    dueq_stored,
    dueq_tag,
    pending_drop,
    due_stored,
    due_drop,
    rec_wr,
    rec_rd,
    rec_due,
    rec_sel,
    rec_tag,
    rec_event_id,
    rec_bunch_id,
    rec_dropped,
    rec_sel_done,
    rec_n_tracks,
    rec_dead,
    state,
    sent,
    out_tracks,
    out_frame_open,
    out_valid,
    out_data,
    out_user,
    tready,
    tokq_wr,
    tokq_rd,
    tokq_tag,
    tokq_dead,
    fetch,
    read_pending,
    pf_count,
    vtx_wait
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 9;
  localparam integer TRAILER_DELAY = D_VTX - L_IN - T_RECORD;  // record to S + D_VTX
  localparam integer DEPTH = (TRAILER_DELAY + EVENT_PERIOD - 1) / EVENT_PERIOD;
  // events between their record and their due, as in mtf_out
  localparam integer DUEQ_DEPTH = (D_OUT_F - T_RECORD + EVENT_PERIOD - 1) / EVENT_PERIOD;
  localparam integer REC_W = $clog2(RECORD_DEPTH);
  localparam integer DUEQ_W = $clog2(DUEQ_DEPTH + 1);
  localparam integer VTX_WAIT = D_VTX - D_OUT;
  localparam integer WAIT_W = $clog2(VTX_WAIT + 1);
  localparam integer SINCE_W = WAIT_W;
  localparam integer TOKQ_W = 2;
  localparam integer TIME_W = 9;
  localparam integer OWED_W = REC_W + CNT8_W + 1;
  localparam integer MARK_W = OWED_W + 1;
  localparam integer BUF_W = 3;  // prefetched tracks and the read in flight

  // Record ages of the steps
  localparam integer SEL_AGE = T_SEL_DONE - T_RECORD;  // selection result
  localparam integer DUE_AGE = D_OUT_F - T_RECORD - 2;  // due queue pop
  localparam integer LOAD_AGE = DUE_AGE + 1;  // header into the output register
  localparam integer HEADER_AGE = DUE_AGE + 2;  // header on the port
  localparam integer TRAILER_AGE = HEADER_AGE + VTX_WAIT;  // earliest trailer on the port

  localparam [2:0] ST_RESUME = 3'd0;
  localparam [2:0] ST_IDLE = 3'd1;
  localparam [2:0] ST_TRACK = 3'd2;
  localparam [2:0] ST_ABORT = 3'd3;

  input logic clk;
  input logic rst_n;
  // contract
  input logic [DEPTH-1:0] seen;
  input logic [AGE_W-1:0] age[DEPTH];
  input logic [TAG_W-1:0] tag[DEPTH];
  input logic [EVENT_ID_W-1:0] event_id[DEPTH];
  input logic [BUNCH_ID_W-1:0] bunch_id[DEPTH];
  input logic frame_open;
  input logic [TAG_W-1:0] frame_tag;
  input logic [NCAND_W-1:0] frame_tracks;
  input logic [NCAND_W-1:0] beats;
  input logic first_header;
  input logic after_reset;
  input logic resumed;
  input logic ready;
  input logic [OWED_W-1:0] owed;
  input logic [SINCE_W-1:0] since_due;
  // due queue
  input logic [TIME_W-1:0] now;
  input logic [DUEQ_W:0] dueq_wr;
  input logic [DUEQ_W:0] dueq_rd;
  input logic [TIME_W-1:0] dueq_stamp[1<<DUEQ_W];
  input logic [(1<<DUEQ_W)-1:0] dueq_stored;
  input logic [TAG_W-1:0] dueq_tag[1<<DUEQ_W];
  input logic [CNT8_W-1:0] pending_drop;
  input logic due_stored;
  input logic due_drop;
  // record FIFO
  input logic [REC_W:0] rec_wr;
  input logic [REC_W:0] rec_rd;
  input logic [REC_W:0] rec_due;
  input logic [REC_W:0] rec_sel;
  input logic [TAG_W-1:0] rec_tag[RECORD_DEPTH];
  input logic [EVENT_ID_W-1:0] rec_event_id[RECORD_DEPTH];
  input logic [BUNCH_ID_W-1:0] rec_bunch_id[RECORD_DEPTH];
  input logic [CNT8_W-1:0] rec_dropped[RECORD_DEPTH];
  input logic [RECORD_DEPTH-1:0] rec_sel_done;
  input logic [NCAND_W-1:0] rec_n_tracks[RECORD_DEPTH];
  input logic [RECORD_DEPTH-1:0] rec_dead;
  // frame sequence and output register
  input logic [2:0] state;
  input logic [NCAND_W-1:0] sent;
  input logic [NCAND_W-1:0] out_tracks;
  input logic out_frame_open;
  input logic out_valid;
  input logic [OUT_DATA_W-1:0] out_data;
  input logic [OUT_USER_W-1:0] out_user;
  input logic tready;
  // track set tokens and prefetch
  input logic [TOKQ_W:0] tokq_wr;
  input logic [TOKQ_W:0] tokq_rd;
  input logic [TAG_W-1:0] tokq_tag[1<<TOKQ_W];
  input logic [(1<<TOKQ_W)-1:0] tokq_dead;
  input logic [NCAND_W-1:0] fetch;
  input logic read_pending;
  input logic [1:0] pf_count;
  // vertex wait
  input logic [WAIT_W-1:0] vtx_wait;

  // QUEUE POSITIONS
  // Entry e of the contract history has its due queue slot while its age is
  // at most DUE_AGE. A stored entry has a record among the waiting records,
  // the newest last.
  logic [DUEQ_W:0] queued;
  logic [REC_W:0] records;
  logic [REC_W:0] due_records;
  logic [REC_W:0] waiting;
  logic [DEPTH-1:0] in_queue;
  logic [DEPTH-1:0] stored;
  logic [REC_W:0] stored_newer[DEPTH+1];
  logic [DUEQ_W-1:0] slot[DEPTH];
  logic [REC_W-1:0] record[DEPTH];
  logic [REC_W-1:0] head;

  assign queued = dueq_wr - dueq_rd;
  assign records = rec_wr - rec_rd;
  assign due_records = rec_due - rec_rd;
  assign waiting = rec_wr - rec_due;
  assign head = rec_rd[REC_W-1:0];

  always_comb begin
    stored_newer[0] = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      in_queue[entry] = (DUEQ_W + 1)'(entry) < queued;
      slot[entry] = dueq_wr[DUEQ_W-1:0] - DUEQ_W'(entry + 1);
      stored[entry] = in_queue[entry] && dueq_stored[slot[entry]];
      record[entry] = rec_wr[REC_W-1:0] - REC_W'(1) - stored_newer[entry][REC_W-1:0];
      stored_newer[entry+1] = stored_newer[entry] + (REC_W + 1)'(stored[entry]);
    end
  end

  // CONTRACT HISTORY
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_history
    always_comb begin
      if (rst_n) begin
        inv_age : assert (!seen[entry] || age[entry] != '0);
        if (entry > 0) begin
          inv_seen : assert (!seen[entry] || seen[entry-1]);
          inv_apart : assert (!seen[entry] || age[entry] == '1 ||
                              (AGE_W + 1)'(age[entry]) >= (AGE_W + 1)'(age[entry-1]) +
                              (AGE_W + 1)'(EVENT_PERIOD));
          inv_tag_step : assert (!seen[entry] || tag[entry] == tag[entry-1] - 1'b1);
          inv_tag_first : assert (!(seen[entry-1] && !seen[entry]) || tag[entry-1] == '0);
        end
        inv_queue : assert (in_queue[entry] == (seen[entry] && age[entry] <= AGE_W'(DUE_AGE)));
        inv_slot : assert (!in_queue[entry] ||
                           (dueq_stamp[slot[entry]] ==
                            now + TIME_W'(DUE_AGE) - TIME_W'(age[entry]) &&
                            dueq_tag[slot[entry]] == tag[entry]));
        inv_record : assert (!stored[entry] ||
                             (rec_tag[record[entry]] == tag[entry] && !rec_dead[record[entry]]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      inv_queue_size : assert (queued <= (DUEQ_W + 1)'(DUEQ_DEPTH));
      inv_records : assert (records <= (REC_W + 1)'(RECORD_DEPTH) && due_records <= records);
      inv_waiting : assert (waiting == stored_newer[DEPTH]);
    end
  end

  // VERTEX WAIT
  // The wait counts from the due of the newest event out of the due queue,
  // which is the history entry just past the queued ones.
  logic newest_seen;
  logic [AGE_W-1:0] newest_age;

  always_comb begin
    newest_seen = 1'b0;
    newest_age  = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (queued == (DUEQ_W + 1)'(entry)) begin
        newest_seen = seen[entry];
        newest_age  = age[entry];
      end
    end
  end

  // The contract's count runs from the header cycle of the newest event past it
  logic header_seen;
  logic [AGE_W-1:0] header_age;

  always_comb begin
    header_seen = 1'b0;
    header_age  = '0;
    for (int entry = DEPTH - 1; entry >= 0; entry--) begin
      if (seen[entry] && age[entry] > AGE_W'(HEADER_AGE)) begin
        header_seen = 1'b1;
        header_age  = age[entry];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      inv_since_due : assert (since_due == (header_seen && header_age <= AGE_W'(TRAILER_AGE) ?
                                            SINCE_W'(header_age - AGE_W'(HEADER_AGE)) :
                                            SINCE_W'(VTX_WAIT)));
      inv_vtx_wait : assert (vtx_wait == (newest_seen && newest_age <= AGE_W'(DUE_AGE + VTX_WAIT) ?
                                          WAIT_W'(AGE_W'(DUE_AGE + VTX_WAIT + 1) - newest_age) : '0));
    end
  end

  // TAG CHAIN
  // Every due record follows the one before it by one plus its DROPPED, the
  // oldest follows the last header on the port, and the next event to become
  // due follows the newest due record by one plus the drops pending.
  logic header_waiting;
  logic [TAG_W-1:0] last_due_tag;
  logic [TAG_W-1:0] next_due_tag;

  assign header_waiting = state == ST_IDLE || state == ST_ABORT ||
      (state == ST_TRACK && out_valid && out_user == OBEAT_HEADER);
  assign last_due_tag = due_records != '0 ? rec_tag[rec_due[REC_W-1:0]-REC_W'(1)] :
      first_header ? '1 : frame_tag;
  assign next_due_tag = queued != '0 ? dueq_tag[dueq_rd[DUEQ_W-1:0]] :
      seen[0] ? tag[0] + 1'b1 : '0;

  always_comb begin
    if (rst_n) begin
      inv_pending : assert (pending_drop == '1 ||
                            next_due_tag == last_due_tag + 1'b1 + TAG_W'(pending_drop));
      inv_head_chain : assert (!(due_records != '0 && header_waiting) ||
                               rec_dropped[head] == '1 || rec_tag[head] ==
                               (first_header ? '0 : frame_tag + 1'b1) + TAG_W'(rec_dropped[head]));
    end
  end

  // EVENTS OWED
  // Ghost marks count the events out of the due queue as the DUT counts
  // them: every stored event, and every drop while DROPPED can still count
  // it. A record's mark is the count at its due, and a header on the port
  // pays up to its record's mark. The marks of the due records step by their
  // DROPPED plus one, so the contract's count, with the events it adds in
  // this cycle and the next, covers everything not yet paid. Their steps are
  // bounded one record at a time, which keeps the count below its cap.
  logic [MARK_W-1:0] popped_reg;
  logic [MARK_W-1:0] paid_reg;
  logic [MARK_W-1:0] mark_reg[RECORD_DEPTH];
  logic header_sent;
  logic [MARK_W-1:0] last_mark;
  logic counted_next;
  logic counted_now;

  assign header_sent = rst_n && out_valid && tready && out_user == OBEAT_HEADER;
  assign last_mark = due_records != '0 ? mark_reg[rec_due[REC_W-1:0]-REC_W'(1)] : paid_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      popped_reg <= '0;
      paid_reg   <= '0;
    end else begin
      if (due_stored || (due_drop && pending_drop != '1)) popped_reg <= popped_reg + 1'b1;
      if (header_sent) paid_reg <= mark_reg[head];
    end
  end

  always_ff @(posedge clk) begin
    if (due_stored) mark_reg[rec_due[REC_W-1:0]] <= popped_reg + 1'b1;
  end

  always_comb begin
    counted_next = 1'b0;
    counted_now  = 1'b0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (queued == (DUEQ_W + 1)'(entry) && seen[entry]) begin
        counted_next = age[entry] == AGE_W'(LOAD_AGE);
        counted_now  = age[entry] == AGE_W'(HEADER_AGE);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      inv_mark_pending : assert (popped_reg - last_mark == MARK_W'(pending_drop));
      inv_mark_head : assert (due_records == '0 || mark_reg[head] - paid_reg ==
                              (header_waiting ? MARK_W'(rec_dropped[head]) + 1'b1 : '0));
      inv_owed : assert (MARK_W'(owed) + MARK_W'(counted_now) + MARK_W'(counted_next) >=
                         popped_reg - paid_reg &&
                         popped_reg - paid_reg <= MARK_W'((RECORD_DEPTH + 1) << CNT8_W));
      inv_owed_next : assert (!(counted_next && state == ST_TRACK && out_valid &&
                                out_user == OBEAT_HEADER) ||
                              due_records > (REC_W + 1)'(1) || pending_drop != '0);
    end
  end

  // Each due record after the oldest steps by its DROPPED plus one, and the
  // newest due record is at most one full count per record ahead of it
  for (genvar index = 0; index < RECORD_DEPTH; index++) begin : g_mark
    localparam integer BEFORE = (index + RECORD_DEPTH - 1) % RECORD_DEPTH;

    logic [REC_W-1:0] offset;
    logic [REC_W-1:0] newer;  // due records after this one

    assign offset = REC_W'(index) - head;
    assign newer = due_records[REC_W-1:0] - offset - 1'b1;

    always_comb begin
      if (rst_n) begin
        inv_mark_chain : assert (!(offset != '0 && {1'b0, offset} < due_records) ||
                                 mark_reg[index] - mark_reg[BEFORE] ==
                                 MARK_W'(rec_dropped[index]) + 1'b1);
        inv_mark_span : assert (!({1'b0, offset} < due_records) ||
                                popped_reg - MARK_W'(pending_drop) - mark_reg[index] <=
                                MARK_W'({newer, CNT8_W'(0)}));
      end
    end
  end

  for (genvar offset = 0; offset < RECORD_DEPTH; offset++) begin : g_fifo
    logic [REC_W-1:0] index;

    assign index = head + REC_W'(offset);

    always_comb begin
      if (rst_n) begin
        if (offset > 0) begin
          inv_chain : assert (!((REC_W + 1)'(offset) < due_records) ||
                              rec_dropped[index] == '1 || rec_tag[index] ==
                              rec_tag[index-REC_W'(1)] + 1'b1 + TAG_W'(rec_dropped[index]));
        end
        inv_track_cap : assert (!((REC_W + 1)'(offset) < records && rec_sel_done[index]) ||
                                rec_n_tracks[index] <= NCAND_W'(N_TRACK));
      end
    end
  end

  // FRAME STATE
  // Idle: no beat, or the trailer of the frame open at the receiver. Track:
  // the head record's header waits in the output register, or its frame is
  // open with the tracks sent counted. A frame that a reset left open at the
  // receiver stays open through the first cycle after reset, then waits for
  // its abort trailer.
  logic [TAG_W-1:0] out_header_tag;
  logic [CNT8_W-1:0] out_header_dropped;
  logic [NCAND_W-1:0] out_header_tracks;
  logic [TAG_W-1:0] out_trailer_tag;
  logic [NCAND_W-1:0] out_trailer_sent;
  logic idle_ok;
  logic track_ok;
  logic abort_ok;
  logic frame_ok;

  assign out_header_tag = out_data[OHDR_TAG_LSB+:TAG_W];
  assign out_header_dropped = out_data[OHDR_DROPPED_LSB+:CNT8_W];
  assign out_header_tracks = out_data[OHDR_NTRACKS_LSB+:NCAND_W];
  assign out_trailer_tag = out_data[OTRL_TAG_LSB+:TAG_W];
  assign out_trailer_sent = out_data[OTRL_NSENT_LSB+:NCAND_W];

  assign idle_ok = out_valid ? out_user == OBEAT_TRAILER && frame_open &&
      !out_data[OTRL_ABORT_BIT] && out_trailer_tag == frame_tag && out_trailer_sent == beats :
      !frame_open;
  assign track_ok = due_records != '0 && sent <= out_tracks && out_tracks <= NCAND_W'(N_TRACK) &&
      (out_valid && out_user == OBEAT_HEADER ? !frame_open && sent == '0 &&
       out_header_tag == rec_tag[head] && out_header_dropped == rec_dropped[head] &&
       out_header_tracks == out_tracks :
       frame_open && frame_tag == rec_tag[head] && frame_tracks == out_tracks &&
       (out_valid ? out_user == OBEAT_TRACK && sent != '0 && beats == sent - 1'b1 :
        beats == sent));

  assign abort_ok = out_valid && out_user == OBEAT_TRAILER && out_data[OTRL_ABORT_BIT] &&
      out_data[OTRL_NSENT_LSB+:NCAND_W] == '0 && out_data[OTRL_NCUT_LSB+:NCAND_W] == '0 &&
      out_data[OTRL_VTX_MASK_LSB+OTRL_VTX_MASK_W-1:OTRL_VTX_VALID_BIT] == '0 &&
      out_data[OTRL_EVENT_LSB+:EVENT_ID_W] == '0 && out_trailer_tag == '0 && frame_open;
  assign frame_ok = !frame_open ||
      (after_reset ? state == ST_RESUME || state == ST_ABORT : !first_header);

  always_comb begin
    if (rst_n) begin
      inv_frame_flag : assert (out_frame_open == frame_open && (!after_reset || first_header) &&
                               frame_ok);
      inv_state : assert (state == ST_IDLE || state == ST_TRACK ||
                          (state == ST_RESUME && !out_valid && records == '0 && seen == '0 &&
                           after_reset) ||
                          (state == ST_ABORT && after_reset));
      inv_resumed : assert (resumed == (state != ST_RESUME));
      inv_idle : assert (state != ST_IDLE || idle_ok);
      inv_track : assert (state != ST_TRACK || track_ok);
      inv_abort : assert (state != ST_ABORT || abort_ok);
    end
  end

  // TREADY HIGH SINCE RESET
  // Every event is stored, and at most one is due. Its age gives the frame
  // step: the header loaded at LOAD_AGE, on the port at HEADER_AGE, then one
  // track a cycle and the trailer. Its track set token is live from the
  // selection result on, and the prefetch runs the set ahead of the port.
  if (TIMING) begin : g_timing
    localparam [BUF_W-1:0] TWO = BUF_W'(2);

    logic [DUEQ_W:0] due_entry;  // history entry of the due or newest sent record
    logic due_seen;
    logic [AGE_W-1:0] due_age;
    logic [TAG_W-1:0] due_tag;
    logic [EVENT_ID_W-1:0] due_event_id;
    logic [BUNCH_ID_W-1:0] due_bunch_id;
    logic [AGE_W-1:0] head_age;
    logic [TOKQ_W:0] tokens;
    logic [TOKQ_W-1:0] token_head;
    logic selected;
    logic active;
    logic [NCAND_W-1:0] tracks;
    logic [BUF_W-1:0] buffered;
    logic [BUF_W-1:0] left;
    logic head_ok;
    logic sent_ok;
    logic prefetch_ok;

    assign due_entry = queued;
    assign tokens = tokq_wr - tokq_rd;
    assign token_head = tokq_rd[TOKQ_W-1:0];
    assign tracks = rec_n_tracks[head];
    assign buffered = BUF_W'(pf_count) + BUF_W'(read_pending);
    assign left = BUF_W'(tracks - sent);

    always_comb begin
      due_seen = 1'b0;
      due_age = '0;
      due_tag = '0;
      due_event_id = '0;
      due_bunch_id = '0;
      head_age = '0;
      selected = 1'b0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (due_entry == (DUEQ_W + 1)'(entry)) begin
          due_seen = seen[entry];
          due_age = age[entry];
          due_tag = tag[entry];
          due_event_id = event_id[entry];
          due_bunch_id = bunch_id[entry];
        end
        if (due_records == '0 && due_entry == (DUEQ_W + 1)'(entry + 1)) head_age = age[entry];
        if (stored[entry] && age[entry] > AGE_W'(SEL_AGE)) selected = 1'b1;
      end
      if (due_records != '0) head_age = due_age;
    end

    assign active = due_records != '0 || head_age > AGE_W'(SEL_AGE);

    // the due record against its history entry and the frame step
    // After its last track a frame waits for its vertex time, so its last
    // step before the trailer is the later of the two.
    logic [AGE_W-1:0] last_track_age;
    logic [AGE_W-1:0] last_step_age;
    logic [AGE_W-1:0] trailer_age;

    assign last_track_age = AGE_W'(HEADER_AGE) + AGE_W'(tracks);
    assign last_step_age = last_track_age > AGE_W'(TRAILER_AGE - 1) ? last_track_age :
        AGE_W'(TRAILER_AGE - 1);
    assign trailer_age = AGE_W'(HEADER_AGE + 1) + AGE_W'(out_trailer_sent) > AGE_W'(TRAILER_AGE) ?
        AGE_W'(HEADER_AGE + 1) + AGE_W'(out_trailer_sent) : AGE_W'(TRAILER_AGE);

    assign head_ok = due_seen && due_age >= AGE_W'(LOAD_AGE) && due_age <= last_step_age &&
        rec_tag[head] == due_tag && rec_event_id[head] == due_event_id &&
        rec_bunch_id[head] == due_bunch_id && rec_dropped[head] == '0 && !rec_dead[head] &&
        rec_sel_done[head] &&
        (due_age == AGE_W'(LOAD_AGE) ? state == ST_IDLE && !out_valid :
         due_age > last_track_age ? state == ST_TRACK && !out_valid && out_tracks == tracks &&
         sent == tracks :
         state == ST_TRACK && out_valid && out_tracks == tracks &&
         AGE_W'(sent) == due_age - AGE_W'(HEADER_AGE) &&
         out_user == (due_age == AGE_W'(HEADER_AGE) ? OBEAT_HEADER : OBEAT_TRACK) &&
         (due_age != AGE_W'(HEADER_AGE) ||
          (out_data[OHDR_EVENT_LSB+:EVENT_ID_W] == due_event_id &&
           out_data[OHDR_BUNCH_LSB+:BUNCH_ID_W] == due_bunch_id)));
    assign sent_ok = !(due_seen && due_age <= AGE_W'(HEADER_AGE)) &&
        (!out_valid || (due_seen && due_age == trailer_age && out_trailer_sent == frame_tracks));

    // prefetch by frame step
    always_comb begin
      prefetch_ok = 1'b1;
      if (!active) begin
        prefetch_ok = fetch == '0 && pf_count == '0 && !read_pending &&
            (tokens == '0 || (tokens == (TOKQ_W + 1)'(1) && tokq_dead[token_head]));
      end else begin
        prefetch_ok = tokens == (TOKQ_W + 1)'(1) && !tokq_dead[token_head] &&
            tokq_tag[token_head] == rec_tag[head] && rec_sel_done[head] &&
            tracks <= NCAND_W'(N_TRACK) && fetch <= tracks && buffered <= BUF_W'(3);
        if (head_age == AGE_W'(SEL_AGE + 1)) begin
          prefetch_ok = prefetch_ok && fetch == '0 && buffered == '0;
        end else if (head_age == AGE_W'(DUE_AGE)) begin
          prefetch_ok = prefetch_ok && pf_count == '0 && fetch == NCAND_W'(tracks != '0) &&
              read_pending == (tracks != '0);
        end else if (head_age == AGE_W'(LOAD_AGE)) begin
          prefetch_ok = prefetch_ok && pf_count == 2'(tracks != '0) &&
              read_pending == (tracks > NCAND_W'(1)) && fetch == NCAND_W'(buffered);
        end else begin
          prefetch_ok = prefetch_ok && fetch == sent + NCAND_W'(buffered) &&
              (sent == tracks || pf_count != '0) && buffered >= (left < TWO ? left : TWO);
        end
      end
    end

    always_comb begin
      if (rst_n && ready) begin
        inv_no_drop : assert (stored == in_queue && pending_drop == '0 && owed == '0 &&
                              due_records <= (REC_W + 1)'(1) && tokens <= (TOKQ_W + 1)'(1));
        inv_due_head : assert (due_records == '0 || head_ok);
        inv_sent_head : assert (due_records != '0 || state == ST_RESUME || state == ST_ABORT ||
                                sent_ok);
        inv_abort_early : assert (state != ST_ABORT ||
                                  (seen[DEPTH-1:1] == '0 && (!seen[0] || age[0] == AGE_W'(1))));
        inv_prefetch : assert (prefetch_ok);
      end
    end

    // selection results in order
    always_comb begin
      if (rst_n) begin
        inv_select : assert (rec_sel - rec_due == (REC_W + 1)'(selected));
      end
    end

    for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
      always_comb begin
        if (rst_n) begin
          inv_record_fields : assert (!stored[entry] ||
              (rec_event_id[record[entry]] == event_id[entry] &&
               rec_bunch_id[record[entry]] == bunch_id[entry] &&
               rec_sel_done[record[entry]] == (age[entry] > AGE_W'(SEL_AGE))));
        end
      end
    end

    for (genvar offset = 0; offset < RECORD_DEPTH; offset++) begin : g_due
      always_comb begin
        if (rst_n) begin
          inv_due_selected : assert (!((REC_W + 1)'(offset) < due_records) ||
                                     rec_sel_done[head+REC_W'(offset)]);
        end
      end
    end
  end

endmodule
