// Unit testbench of the vertex histogram, driven and checked from generated vectors.

module tb_z0_hist;

  `include "mtf_defs.vh"

  localparam integer RESET_CYCLES = 8;
  localparam integer FIRST_START = 20;
  localparam integer RECORD_AT = T_VTX_DONE - T_VTX_EV;
  localparam integer DRAIN = 60;
  localparam integer MAX_REPORT = 20;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic s_vtx_ev;
  logic [TAG_W-1:0] s_vtx_ev_tag;
  logic [NCAND_W-1:0] s_vtx_ev_n_tracks;
  logic [1:0] s_vtx_trk_valid;
  logic [2*VT_W-1:0] s_vtx_trk;
  logic [VTX_SHIFT_W-1:0] cfg_vtx_bin_shift;
  logic [VTX_LAYERS_W-1:0] cfg_vtx_min_layers;
  logic [VTX_WIN_W-1:0] cfg_vtx_win;
  logic [VTX_SUM_W-1:0] cfg_vtx_min_sum;
  logic [VTX_N_WEIGHT*VTX_WEIGHT_W-1:0] cfg_vtx_weight;
  logic m_vtx_valid;
  logic [TAG_W-1:0] m_vtx_tag;
  logic m_vtx_found;
  logic [VTX_Z0_W-1:0] m_vtx_z0;
  logic [VTX_SUM_W-1:0] m_vtx_sum;
  logic [N_TRACK-1:0] m_vtx_mask;

  always #5 clk = ~clk;

  mtf_z0_hist u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_vtx_ev          (s_vtx_ev),
      .s_vtx_ev_tag      (s_vtx_ev_tag),
      .s_vtx_ev_n_tracks (s_vtx_ev_n_tracks),
      .s_vtx_trk_valid   (s_vtx_trk_valid),
      .s_vtx_trk         (s_vtx_trk),
      .cfg_vtx_bin_shift (cfg_vtx_bin_shift),
      .cfg_vtx_min_layers(cfg_vtx_min_layers),
      .cfg_vtx_win       (cfg_vtx_win),
      .cfg_vtx_min_sum   (cfg_vtx_min_sum),
      .cfg_vtx_weight    (cfg_vtx_weight),
      .m_vtx_valid       (m_vtx_valid),
      .m_vtx_tag         (m_vtx_tag),
      .m_vtx_found       (m_vtx_found),
      .m_vtx_z0          (m_vtx_z0),
      .m_vtx_sum         (m_vtx_sum),
      .m_vtx_mask        (m_vtx_mask)
  );

  // VECTORS
  typedef struct {
    int shift;
    int min_layers;
    int win;
    int min_sum;
    int weight[VTX_N_WEIGHT];
  } config_t;

  typedef struct {
    string name;
    int gap;
    int n_tracks;
    int first_track;
    int config_index;
    bit new_config;
    int start;
    bit found;
    int z0;
    int sum;
    longint mask;
    bit has_record;
    bit lost;
    logic [TAG_W-1:0] tag;
  } event_t;

  config_t configs[$];
  event_t events[$];
  logic [VT_W-1:0] tracks[$];
  int reset_begin[$];
  int reset_end[$];

  int errors = 0;
  int checked_events = 0;
  int lost_events = 0;
  int found_events = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORT) $display("FAIL %s", text);
  endfunction

  // Signed decimal tokens of a line after its kind letter
  function automatic void numbers(string line, ref longint values[$]);
    longint value = 0;
    bit negative = 0;
    bit in_number = 0;
    values = {};
    for (int index = 1; index <= line.len(); index++) begin
      byte char = index < line.len() ? line[index] : " ";
      if (char == "-") begin
        negative  = 1;
        in_number = 1;
      end else if (char >= "0" && char <= "9") begin
        value = value * 10 + longint'(char) - longint'("0");
        in_number = 1;
      end else if (in_number) begin
        values.push_back(negative ? -value : value);
        value = 0;
        negative = 0;
        in_number = 0;
      end
    end
  endfunction

  task automatic load(string path);
    int file;
    string line;
    longint values[$];
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    while ($fgets(
        line, file
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      case (line[0])
        "C": begin
          config_t entry;
          numbers(line, values);
          if (values.size() != 4 + VTX_N_WEIGHT) fail($sformatf("bad C line: %s", line));
          entry.shift = int'(values[0]);
          entry.min_layers = int'(values[1]);
          entry.win = int'(values[2]);
          entry.min_sum = int'(values[3]);
          for (int index = 0; index < VTX_N_WEIGHT; index++)
          entry.weight[index] = int'(values[4+index]);
          configs.push_back(entry);
        end
        "E": begin
          event_t entry;
          string name;
          int gap;
          int n_tracks;
          if ($sscanf(line, "E %s %d %d", name, gap, n_tracks) != 3)
            fail($sformatf("bad E line: %s", line));
          entry.name = name;
          entry.gap = gap;
          entry.n_tracks = n_tracks;
          entry.first_track = tracks.size();
          entry.config_index = configs.size() - 1;
          entry.new_config = events.size() == 0 ||
              events[events.size()-1].config_index != entry.config_index;
          entry.start = events.size() == 0 ? FIRST_START + gap :
              events[events.size()-1].start + EVENT_PERIOD + gap;
          entry.has_record = 1'b0;
          entry.lost = 1'b0;
          events.push_back(entry);
        end
        "T": begin
          logic [VT_W-1:0] word = '0;
          int index = tracks.size() - events[events.size()-1].first_track;
          numbers(line, values);
          if (values.size() != 4) fail($sformatf("bad T line: %s", line));
          word[VT_Z0_LSB+:TRK_Z0_W] = TRK_Z0_W'(values[0]);
          word[VT_QPT_LSB+:TRK_QPT_W] = TRK_QPT_W'(values[1]);
          word[VT_LAYERS_LSB+:VTX_LAYERS_W] = VTX_LAYERS_W'(values[2]);
          word[VT_SAT_BIT] = values[3] != 0;
          word[VT_INDEX_LSB+:NCAND_W] = NCAND_W'(index);
          tracks.push_back(word);
        end
        "X": begin
          string mask_text;
          int found;
          int z0;
          int sum;
          if ($sscanf(line, "X %d %d %d %s", found, z0, sum, mask_text) != 4)
            fail($sformatf("bad X line: %s", line));
          events[events.size()-1].found = found != 0;
          events[events.size()-1].z0 = z0;
          events[events.size()-1].sum = sum;
          events[events.size()-1].mask = longint'(mask_text.atohex());
          events[events.size()-1].has_record = 1'b1;
        end
        "R": begin
          numbers(line, values);
          if (values.size() != 2) fail($sformatf("bad R line: %s", line));
          reset_begin.push_back(events[events.size()-1].start + int'(values[0]));
          reset_end.push_back(events[events.size()-1].start + int'(values[0] + values[1]));
        end
        default: fail($sformatf("unknown line: %s", line));
      endcase
    end
    $fclose(file);
  endtask

  // STIMULUS
  // Inputs are driven and outputs sampled at the falling edge, so cycle c is
  // the interval that ends at the rising edge where the DUT takes the inputs
  // of c. Tags count from 0 after every reset, as upstream.
  int cycle = 0;
  int current = -1;  // event whose marker or tracks fall in the cycle
  int next_out = 0;
  logic [TAG_W-1:0] next_tag;

  task automatic apply_config(int index);
    cfg_vtx_bin_shift  = VTX_SHIFT_W'(configs[index].shift);
    cfg_vtx_min_layers = VTX_LAYERS_W'(configs[index].min_layers);
    cfg_vtx_win        = VTX_WIN_W'(configs[index].win);
    cfg_vtx_min_sum    = VTX_SUM_W'(configs[index].min_sum);
    for (int entry = 0; entry < VTX_N_WEIGHT; entry++)
      cfg_vtx_weight[entry*VTX_WEIGHT_W+:VTX_WEIGHT_W] = VTX_WEIGHT_W'(configs[index].weight[entry]);
  endtask

  task automatic drive();
    int offset;
    bit cut;
    s_vtx_ev = 1'b0;
    s_vtx_ev_tag = '0;
    s_vtx_ev_n_tracks = '0;
    s_vtx_trk_valid = '0;
    s_vtx_trk = '0;
    if (!rst_n) next_tag = '0;
    if (current + 1 < events.size() && events[current+1].start == cycle) current++;
    // A reset ends the tracks of the event in flight, as it does upstream
    cut = 1'b0;
    if (current >= 0)
      foreach (reset_begin[pulse])
        if (events[current].start < reset_begin[pulse] && cycle >= reset_begin[pulse]) cut = 1'b1;
    if (current >= 0 && !cut) begin
      offset = cycle - events[current].start;
      if (offset == 0) begin
        s_vtx_ev = 1'b1;
        s_vtx_ev_tag = next_tag;
        s_vtx_ev_n_tracks = NCAND_W'(events[current].n_tracks);
        events[current].tag = next_tag;
        next_tag = next_tag + 1'b1;
      end else if (offset <= N_TRACK / 2) begin
        for (int lane = 0; lane < 2; lane++) begin
          int index = 2 * (offset - 1) + lane;
          if (index < events[current].n_tracks) begin
            s_vtx_trk_valid[lane] = 1'b1;
            s_vtx_trk[lane*VT_W+:VT_W] = tracks[events[current].first_track+index];
          end
        end
      end
    end
    // A new configuration is applied after the previous record has left
    for (int index = 0; index < events.size(); index++) begin
      if (events[index].new_config &&
          cycle == (index == 0 ? 0 : events[index-1].start + RECORD_AT + 1))
        apply_config(events[index].config_index);
    end
  endtask

  // CHECK
  task automatic check();
    while (next_out < events.size() && events[next_out].lost) begin
      next_out++;
      lost_events++;
    end
    if (next_out < events.size() && !m_vtx_valid && cycle == events[next_out].start + RECORD_AT)
    begin
      fail($sformatf(
           "event %0d (%s): no record at S_F + %0d", next_out, events[next_out].name, T_VTX_DONE));
      next_out++;
      return;
    end
    if (!m_vtx_valid) return;
    if (next_out >= events.size()) begin
      fail($sformatf("cycle %0d: m_vtx_valid with no event left", cycle));
      return;
    end
    begin
      event_t entry = events[next_out];
      string where = $sformatf("event %0d (%s)", next_out, entry.name);
      logic [N_TRACK-1:0] mask = N_TRACK'(entry.mask);
      if (cycle != entry.start + RECORD_AT)
        fail($sformatf(
             "%s: record %0d cycles after the marker, expected %0d",
             where,
             cycle - entry.start,
             RECORD_AT
             ));
      if (m_vtx_tag != entry.tag)
        fail($sformatf("%s: tag %0d, expected %0d", where, m_vtx_tag, entry.tag));
      if (m_vtx_found != entry.found || int'($signed(
              m_vtx_z0
          )) != entry.z0 || int'(m_vtx_sum) != entry.sum || m_vtx_mask != mask ||
              longint'(mask) != entry.mask)
        fail($sformatf(
             "%s: found %0d z0 %0d sum %0d mask %h, expected found %0d z0 %0d sum %0d mask %h",
             where,
             m_vtx_found,
             $signed(
                 m_vtx_z0
             ),
             m_vtx_sum,
             m_vtx_mask,
             entry.found,
             entry.z0,
             entry.sum,
             mask
             ));
      if (entry.found) found_events++;
      checked_events++;
      next_out++;
    end
  endtask

  // RUN
  initial begin
    string path;
    string command;
    int status;
    if (!$value$plusargs("vectors=%s", path)) begin
`ifdef MTF_SMALL
      path = "build/unit/z0_hist_small/vectors.txt";
      command = {"MTF_SMALL=1 python3 dv/unit/z0_hist/gen_vectors.py --out ", path};
`else
      path = "build/unit/z0_hist/vectors.txt";
      command = {"python3 dv/unit/z0_hist/gen_vectors.py --out ", path};
`endif
      $display("running %s", command);
      status = $system(command);
      if (status != 0) begin
        $display("FAIL vector generator exited with %0d", status);
        $finish;
      end
    end
    load(path);
    if (events.size() == 0) fail("no events in the vectors");
    foreach (events[index])
    if (!events[index].has_record) fail($sformatf("event %0d has no X line", index));

    // An event whose marker is taken before a reset and whose record is not
    // out before it gives no record
    foreach (events[index]) begin
      foreach (reset_begin[pulse]) begin
        if (events[index].start < reset_begin[pulse] &&
            events[index].start + RECORD_AT > reset_begin[pulse])
          events[index].lost = 1'b1;
        if (events[index].start >= reset_begin[pulse] && events[index].start < reset_end[pulse])
          fail($sformatf("event %0d starts inside a reset", index));
      end
    end

    rst_n = 1'b0;
    next_tag = '0;
    s_vtx_ev = 1'b0;
    s_vtx_ev_tag = '0;
    s_vtx_ev_n_tracks = '0;
    s_vtx_trk_valid = '0;
    s_vtx_trk = '0;
    apply_config(0);
    for (cycle = 0; cycle < events[events.size()-1].start + RECORD_AT + DRAIN; cycle++) begin
      @(negedge clk);
      rst_n = cycle >= RESET_CYCLES;
      foreach (reset_begin[index])
      if (cycle >= reset_begin[index] && cycle < reset_end[index]) rst_n = 1'b0;
      check();
      drive();
    end

    if (next_out != events.size())
      fail($sformatf("%0d of %0d events accounted for", next_out, events.size()));
    $display("%0d events checked (%0d with a vertex), %0d lost to a reset as expected, %0d errors",
             checked_events, found_events, lost_events, errors);
    if (errors == 0) $display("PASS tb_z0_hist");
    else $display("FAIL tb_z0_hist");
    $finish;
  end

endmodule
