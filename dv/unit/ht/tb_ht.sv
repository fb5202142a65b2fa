// Unit testbench of the Hough unit, driven and checked from the model vectors.

module tb_ht;

  `include "mtf_defs.vh"

  localparam integer RESET_CYCLES = 8;
  localparam integer FIRST_START = 24;
  localparam integer DRAIN = 120;
  localparam integer MAX_REPORT = 20;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic [N_LANE-1:0] s_fs_valid;
  logic [N_LANE*FSTUB_W-1:0] s_fs_stub;
  logic s_fs_start;
  logic [TAG_W-1:0] s_fs_tag;
  logic s_good_valid;
  logic [TAG_W-1:0] s_good_tag;
  logic [N_LANE-1:0] s_good_mask;
  logic [2:0] cfg_ht_thresh;
  logic [N_LAYER*R_W-1:0] cfg_r_nom;
  logic [HT_KR_W-1:0] cfg_ht_kr;
  logic [WIN16_W-1:0] cfg_collect_margin;
  logic m_cand_valid;
  logic [TAG_W-1:0] m_cand_tag;
  logic [NCAND_W-1:0] m_cand_count;
  logic m_cand_ovf;
  logic [N_CAND*CREC_W-1:0] m_cand_data;

  always #5 clk = ~clk;

  mtf_ht u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_fs_valid        (s_fs_valid),
      .s_fs_stub         (s_fs_stub),
      .s_fs_start        (s_fs_start),
      .s_fs_tag          (s_fs_tag),
      .s_good_valid      (s_good_valid),
      .s_good_tag        (s_good_tag),
      .s_good_mask       (s_good_mask),
      .cfg_ht_thresh     (cfg_ht_thresh),
      .cfg_r_nom         (cfg_r_nom),
      .cfg_ht_kr         (cfg_ht_kr),
      .cfg_collect_margin(cfg_collect_margin),
      .m_cand_valid      (m_cand_valid),
      .m_cand_tag        (m_cand_tag),
      .m_cand_count      (m_cand_count),
      .m_cand_ovf        (m_cand_ovf),
      .m_cand_data       (m_cand_data)
  );

  // VECTORS
  typedef struct {
    int thresh;
    int ht_kr;
    int margin;
    int r_nom[N_LAYER];
  } config_t;

  typedef struct {
    string name;
    int gap;
    int good;
    int config_index;
    bit new_config;
    int start;
    int count;
    bit ovf;
    int first_cand;
    bit lost;
  } event_t;

  config_t configs[$];
  event_t events[$];
  logic [CREC_W-1:0] cands[$];
  logic [FSTUB_W-1:0] stubs[longint];  // key: (event * EVENT_PERIOD + cycle) * N_LANE + lane

  int errors = 0;
  int checked_events = 0;
  int checked_cands = 0;
  int lost_events = 0;
  int reset_begin[$];
  int reset_end[$];

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_REPORT) $display("FAIL %s", text);
  endfunction

  // Signed decimal tokens of a line after its kind letter.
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

  function automatic logic [FSTUB_W-1:0] pack_stub(longint values[$]);
    logic [FSTUB_W-1:0] packed_stub = '0;
    packed_stub[FS_PHI_LSB+:PHI_W] = PHI_W'(values[2]);
    packed_stub[FS_R_LSB+:R_W] = R_W'(values[3]);
    packed_stub[FS_Z_LSB+:Z_W] = Z_W'(values[4]);
    packed_stub[FS_INC_LSB+:INC_W] = INC_W'(values[5]);
    packed_stub[FS_COL_LO_LSB+:COL_W] = COL_W'(values[6]);
    packed_stub[FS_COL_HI_LSB+:COL_W] = COL_W'(values[7]);
    packed_stub[FS_WIN_VALID_BIT] = values[8] != 0;
    packed_stub[FS_OVL_BIT] = values[9] != 0;
    return packed_stub;
  endfunction

  function automatic logic [CREC_W-1:0] pack_cand(longint values[$]);
    logic [CREC_W-1:0] record = '0;
    record[CR_COL_LSB+:COL_W] = COL_W'(values[1]);
    record[CR_BIN_LSB+:BIN_W] = BIN_W'(values[2]);
    record[CR_WIN_LSB-1:CR_COUNT_LSB] = values[3][CR_WIN_LSB-CR_COUNT_LSB-1:0];
    for (int layer = 0; layer < N_LAYER; layer++) begin
      record[CR_WIN_LSB+2*layer*WIN_W+:WIN_W] = WIN_W'(values[4+2*layer]);
      record[CR_WIN_LSB+(2*layer+1)*WIN_W+:WIN_W] = WIN_W'(values[5+2*layer]);
    end
    return record;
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
      numbers(line, values);
      case (line[0])
        "C": begin
          config_t config_entry;
          if (values.size() != 3 + N_LAYER) fail($sformatf("bad C line: %s", line));
          config_entry.thresh = int'(values[0]);
          config_entry.ht_kr  = int'(values[1]);
          config_entry.margin = int'(values[2]);
          for (int layer = 0; layer < N_LAYER; layer++)
          config_entry.r_nom[layer] = int'(values[3+layer]);
          configs.push_back(config_entry);
        end
        "E": begin
          event_t entry;
          string name;
          int gap;
          int good;
          if ($sscanf(line, "E %s %d %h", name, gap, good) != 3)
            fail($sformatf("bad E line: %s", line));
          entry.name = name;
          entry.gap = gap;
          entry.good = good;
          entry.config_index = configs.size() - 1;
          entry.new_config = events.size() == 0 ||
              events[events.size()-1].config_index != entry.config_index;
          entry.start = events.size() == 0 ? FIRST_START + gap :
              events[events.size()-1].start + EVENT_PERIOD + gap;
          entry.first_cand = cands.size();
          entry.count = -1;
          entry.lost = 1'b0;
          events.push_back(entry);
        end
        "S": begin
          longint event_index = longint'(events.size()) - 1;
          longint key = (event_index * EVENT_PERIOD + values[0]) * N_LANE + values[1];
          if (values.size() != 10 || values[0] >= longint'(EVENT_PERIOD))
            fail($sformatf("bad S line: %s", line));
          stubs[key] = pack_stub(values);
        end
        "X": begin
          events[events.size()-1].count = int'(values[0]);
          events[events.size()-1].ovf   = values[1] != 0;
        end
        "K": begin
          if (values.size() != 4 + 2 * N_LAYER) fail($sformatf("bad K line: %s", line));
          cands.push_back(pack_cand(values));
        end
        "R": begin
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
  // Inputs are driven and outputs sampled at the falling edge, so cycle c is the interval
  // that ends at the rising edge where the DUT takes the inputs of c.
  int cycle = 0;
  int current = -1;  // event whose stub window holds the cycle
  int next_out = 0;

  task automatic apply_config(int index);
    cfg_ht_thresh = 3'(configs[index].thresh);
    cfg_ht_kr = HT_KR_W'(configs[index].ht_kr);
    cfg_collect_margin = WIN16_W'(configs[index].margin);
    for (int layer = 0; layer < N_LAYER; layer++)
      cfg_r_nom[layer*R_W+:R_W] = R_W'(configs[index].r_nom[layer]);
  endtask

  task automatic drive();
    int offset;
    bit cut;
    s_fs_start = 1'b0;
    s_fs_valid = '0;
    s_fs_stub = '0;
    s_good_valid = 1'b0;
    s_good_tag = '0;
    s_good_mask = '0;
    if (current + 1 < events.size() && events[current+1].start == cycle) current++;
    // A reset ends the inputs of the event in flight, as it does upstream.
    cut = 1'b0;
    if (current >= 0)
      foreach (reset_begin[pulse])
        if (events[current].start < reset_begin[pulse] && cycle >= reset_begin[pulse]) cut = 1'b1;
    if (current >= 0 && !cut) begin
      offset = cycle - events[current].start;
      if (offset == 0) begin
        s_fs_start = 1'b1;
        s_fs_tag   = TAG_W'(current);
      end
      if (offset < EVENT_PERIOD) begin
        for (int lane = 0; lane < N_LANE; lane++) begin
          longint key = (longint'(current) * EVENT_PERIOD + longint'(offset)) * N_LANE +
              longint'(lane);
          if (stubs.exists(key)) begin
            s_fs_valid[lane] = 1'b1;
            s_fs_stub[lane*FSTUB_W+:FSTUB_W] = stubs[key];
          end
        end
      end
      if (offset == T_CLOSE) begin
        s_good_valid = 1'b1;
        s_good_tag   = TAG_W'(current);
        s_good_mask  = N_LANE'(events[current].good);
      end
    end
    // A new configuration is applied after the previous event has left the unit.
    for (int index = 0; index < events.size(); index++) begin
      if (events[index].new_config &&
          cycle == (index == 0 ? 0 : events[index-1].start + T_CAND_READY + 1))
        apply_config(events[index].config_index);
    end
  endtask

  // CHECK
  task automatic check();
    while (next_out < events.size() && events[next_out].lost) begin
      next_out++;
      lost_events++;
    end
    if (!m_cand_valid) return;
    if (next_out >= events.size()) begin
      fail($sformatf("cycle %0d: m_cand_valid with no event left", cycle));
      return;
    end
    begin
      event_t entry = events[next_out];
      string  where = $sformatf("event %0d (%s)", next_out, entry.name);
      if (cycle != entry.start + T_CAND_READY)
        fail($sformatf(
             "%s: m_cand_valid at S_F + %0d, expected S_F + %0d",
             where,
             cycle - entry.start,
             T_CAND_READY
             ));
      if (m_cand_tag != TAG_W'(next_out))
        fail($sformatf("%s: tag %0d, expected %0d", where, m_cand_tag, next_out % (1 << TAG_W)));
      if (m_cand_count != NCAND_W'(entry.count) || m_cand_ovf != entry.ovf)
        fail($sformatf(
             "%s: count %0d ovf %0d, expected count %0d ovf %0d",
             where,
             m_cand_count,
             m_cand_ovf,
             entry.count,
             entry.ovf
             ));
      for (int rank = 0; rank < entry.count; rank++) begin
        logic [CREC_W-1:0] got = m_cand_data[rank*CREC_W+:CREC_W];
        logic [CREC_W-1:0] want = cands[entry.first_cand+rank];
        checked_cands++;
        if (got !== want) begin
          fail($sformatf(
               "%s rank %0d: got col %0d bin %0d count %0d, expected col %0d bin %0d count %0d",
               where,
               rank,
               got[CR_COL_LSB+:COL_W],
               got[CR_BIN_LSB+:BIN_W],
               got[CR_WIN_LSB-1:CR_COUNT_LSB],
               want[CR_COL_LSB+:COL_W],
               want[CR_BIN_LSB+:BIN_W],
               want[CR_WIN_LSB-1:CR_COUNT_LSB]
               ));
          for (int layer = 0; layer < N_LAYER; layer++) begin
            int lo_got = int'($signed(got[CR_WIN_LSB+2*layer*WIN_W+:WIN_W]));
            int hi_got = int'($signed(got[CR_WIN_LSB+(2*layer+1)*WIN_W+:WIN_W]));
            int lo_want = int'($signed(want[CR_WIN_LSB+2*layer*WIN_W+:WIN_W]));
            int hi_want = int'($signed(want[CR_WIN_LSB+(2*layer+1)*WIN_W+:WIN_W]));
            if (lo_got != lo_want || hi_got != hi_want)
              fail($sformatf(
                   "%s rank %0d layer %0d: window %0d..%0d, expected %0d..%0d",
                   where,
                   rank,
                   layer,
                   lo_got,
                   hi_got,
                   lo_want,
                   hi_want
                   ));
          end
        end
      end
      checked_events++;
      next_out++;
    end
  endtask

  // RUN
  initial begin
    string path;
`ifdef MTF_WIDE
    if (!$value$plusargs("vectors=%s", path)) path = "dv/unit/ht/ht_wide_vectors.txt";
`else
    if (!$value$plusargs("vectors=%s", path)) path = "dv/unit/ht/ht_vectors.txt";
`endif
    load(path);
    if (events.size() == 0) fail("no events in the vectors");
    // An event in flight when a reset begins gives no output.
    foreach (events[index]) begin
      foreach (reset_begin[pulse]) begin
        if (events[index].start < reset_begin[pulse] &&
            events[index].start + T_CAND_READY >= reset_begin[pulse])
          events[index].lost = 1'b1;
        if (events[index].start >= reset_begin[pulse] && events[index].start < reset_end[pulse])
          fail($sformatf("event %0d starts inside a reset", index));
      end
    end
    for (int index = 0; index < events.size(); index++)
    if (events[index].count < 0) fail($sformatf("event %0d has no X line", index));

    rst_n = 1'b0;
    s_fs_valid = '0;
    s_fs_stub = '0;
    s_fs_start = 1'b0;
    s_fs_tag = '0;
    s_good_valid = 1'b0;
    s_good_tag = '0;
    s_good_mask = '0;
    apply_config(0);
    for (cycle = 0; cycle < events[events.size()-1].start + T_CAND_READY + DRAIN; cycle++) begin
      @(negedge clk);
      rst_n = cycle >= RESET_CYCLES;
      foreach (reset_begin[index])
      if (cycle >= reset_begin[index] && cycle < reset_end[index]) rst_n = 1'b0;
      check();
      drive();
    end

    if (next_out != events.size())
      fail($sformatf("%0d of %0d events produced candidates", next_out, events.size()));
    $display(
        "%0d events checked, %0d lost to a reset as expected, %0d records compared, %0d errors",
        checked_events, lost_events, checked_cands, errors);
    if (errors == 0) $display("PASS tb_ht");
    else $display("FAIL tb_ht");
    $finish;
  end

endmodule
