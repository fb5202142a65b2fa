// Unit testbench of mtf_kf against vectors written by the Python model.

module tb_kf;

  `include "mtf_defs.vh"

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N_COMB-1:0] s_job_valid;
  logic [N_COMB*JOB_W-1:0] s_job_data;
  logic [TAG_W-1:0] s_job_tag;
  logic s_jev_valid;
  logic [TAG_W-1:0] s_jev_tag;
  logic [EVF_W-1:0] s_jev_flags;
  logic [HT_KR_W-1:0] cfg_kf_kr;
  logic [N_LAYER*VAR_W-1:0] cfg_var_phi;
  logic [N_LAYER*VAR_W-1:0] cfg_var_z;
  logic [N_MS*MS_ENTRY_W-1:0] cfg_ms;
  logic [N_COMB-1:0] m_res_valid;
  logic [N_COMB*RES_W-1:0] m_res_data;
  logic [N_COMB*TAG_W-1:0] m_res_tag;
  logic m_kev_valid;
  logic [TAG_W-1:0] m_kev_tag;
  logic [EVF_W-1:0] m_kev_flags;
  logic [NFIT_W-1:0] m_kev_nfit;
  logic [N_COMB-1:0] stat_fit_drop;
  logic stat_sat;

  mtf_kf dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_job_valid  (s_job_valid),
      .s_job_data   (s_job_data),
      .s_job_tag    (s_job_tag),
      .s_jev_valid  (s_jev_valid),
      .s_jev_tag    (s_jev_tag),
      .s_jev_flags  (s_jev_flags),
      .cfg_kf_kr    (cfg_kf_kr),
      .cfg_var_phi  (cfg_var_phi),
      .cfg_var_z    (cfg_var_z),
      .cfg_ms       (cfg_ms),
      .m_res_valid  (m_res_valid),
      .m_res_data   (m_res_data),
      .m_res_tag    (m_res_tag),
      .m_kev_valid  (m_kev_valid),
      .m_kev_tag    (m_kev_tag),
      .m_kev_flags  (m_kev_flags),
      .m_kev_nfit   (m_kev_nfit),
      .stat_fit_drop(stat_fit_drop),
      .stat_sat     (stat_sat)
  );

  always #5 clk = ~clk;

  // VECTORS
  typedef struct {
    int cycle;
    logic [TAG_W-1:0] tag;
    logic [EVF_W-1:0] flags;
  } marker_t;

  typedef struct {
    int cycle;
    logic [TAG_W-1:0] tag;
    logic [N_COMB-1:0] valid;
    logic [N_COMB*JOB_W-1:0] data;
  } jobs_t;

  typedef struct {
    int cycle;
    int index;
    logic [TAG_W-1:0] tag;
    logic [RES_W-1:0] beat;
    string name;
    logic last_hit;  // the fit has a stub in its last round
    logic [2*KF_PS_W-1:0] p_state;
    logic [2*KF_XS_W-1:0] x_state;
    logic sat;
  } result_t;

  typedef struct {
    int cycle;
    logic [TAG_W-1:0] tag;
    logic [EVF_W-1:0] flags;
    int nfit;
  } kev_t;

  marker_t markers[$];
  jobs_t jobs[$];
  result_t results[$];
  kev_t kevs[$];
  int drops_expected;
  int last_cycle;
  string segment;

  function automatic logic [1023:0] parse_hex(string text);
    logic [1023:0] value = '0;
    for (int i = 0; i < text.len(); i++) begin
      byte c = text[i];
      logic [3:0] nibble;
      if (c >= "0" && c <= "9") nibble = 4'(int'(c) - int'("0"));
      else if (c >= "a" && c <= "f") nibble = 4'(int'(c) - int'("a") + 10);
      else if (c >= "A" && c <= "F") nibble = 4'(int'(c) - int'("A") + 10);
      else begin
        $display("FAIL bad hex digit in %s", text);
        $finish;
      end
      value = {value[1019:0], nibble};
    end
    return value;
  endfunction

  // Splits a line at spaces into at most 12 words.
  function automatic int split(string line, ref string word[12]);
    int n = 0;
    int first = -1;
    for (int i = 0; i <= line.len(); i++) begin
      byte c = (i < line.len()) ? line[i] : " ";
      if (c == " " || c == "\n" || c == "\t") begin
        if (first >= 0 && n < 12) begin
          word[n] = line.substr(first, i - 1);
          n++;
        end
        first = -1;
      end else if (first < 0) begin
        first = i;
      end
    end
    return n;
  endfunction

  // Reads one segment, up to its END line, and returns 0 at the end of the file.
  task automatic load_segment(input int fd, output int found);
    string line;
    string word[12];
    int count;
    found = 0;
    markers.delete();
    jobs.delete();
    results.delete();
    kevs.delete();
    drops_expected = 0;
    last_cycle = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      count = split(line, word);
      if (count < 2) begin
        $display("FAIL short vector line: %s", line);
        $finish;
      end
      case (word[0])
        "SEG": begin
          segment = word[1];
          cfg_kf_kr = '0;
          cfg_var_phi = '0;
          cfg_var_z = '0;
          // entry by entry, because the wide table passes Verilator's replication limit
          for (int entry = 0; entry < N_MS; entry++) begin
            cfg_ms[entry*MS_ENTRY_W+:MS_ENTRY_W] = '0;
          end
        end
        "KR": cfg_kf_kr = HT_KR_W'(parse_hex(word[1]));
        "VAR": begin
          int layer = word[1].atoi();
          cfg_var_phi[layer*VAR_W+:VAR_W] = VAR_W'(parse_hex(word[2]));
          cfg_var_z[layer*VAR_W+:VAR_W]   = VAR_W'(parse_hex(word[3]));
        end
        "MS": begin
          int index = (word[1].atoi() * N_COL + word[2].atoi()) * 2;
          cfg_ms[index*MS_ENTRY_W+:MS_ENTRY_W] = MS_ENTRY_W'(parse_hex(word[3]));
          cfg_ms[(index+1)*MS_ENTRY_W+:MS_ENTRY_W] = MS_ENTRY_W'(parse_hex(word[4]));
        end
        "EV": begin
          marker_t m;
          m.cycle = word[1].atoi();
          m.tag   = TAG_W'(word[2].atoi());
          m.flags = EVF_W'(parse_hex(word[3]));
          markers.push_back(m);
        end
        "JOB": begin
          jobs_t j;
          j.cycle = word[1].atoi();
          j.tag = TAG_W'(word[2].atoi());
          j.valid = N_COMB'(word[3].atoi());
          j.data[0+:JOB_W] = JOB_W'(parse_hex(word[4]));
          j.data[JOB_W+:JOB_W] = JOB_W'(parse_hex(word[5]));
          jobs.push_back(j);
        end
        "RES": begin
          result_t r;
          r.cycle = word[1].atoi();
          r.index = word[2].atoi();
          r.tag = TAG_W'(word[3].atoi());
          r.beat = RES_W'(parse_hex(word[4]));
          r.name = word[5];
          r.last_hit = word[6].atoi() != 0;
          r.p_state = (2 * KF_PS_W)'(parse_hex(word[7]));
          r.x_state = (2 * KF_XS_W)'(parse_hex(word[8]));
          r.sat = word[9].atoi() != 0;
          results.push_back(r);
        end
        "KEV": begin
          kev_t e;
          e.cycle = word[1].atoi();
          e.tag   = TAG_W'(word[2].atoi());
          e.flags = EVF_W'(parse_hex(word[3]));
          e.nfit  = word[4].atoi();
          kevs.push_back(e);
        end
        "DROPS": drops_expected = word[1].atoi();
        "END": begin
          last_cycle = word[1].atoi();
          found = 1;
          return;
        end
        default: begin
          $display("FAIL unknown vector line: %s", line);
          $finish;
        end
      endcase
    end
  endtask

  // FINAL STATE OF EVERY FIT
  // The last update of a fit leaves the engine FINAL_LEAD cycles before the
  // fit retires; its state is kept per result lane and checked at retire.
  localparam integer FINAL_LEAD = 3;

  typedef struct {
    int cycle;
    logic [2*KF_PS_W-1:0] p_state;
    logic [2*KF_XS_W-1:0] x_state;
    logic sat;
  } final_t;

  final_t finals[N_COMB][$];
  logic [N_ENGINE-1:0] final_valid;
  logic [2*KF_PS_W-1:0] final_p[N_ENGINE];
  logic [2*KF_XS_W-1:0] final_x[N_ENGINE];
  logic [N_ENGINE-1:0] final_sat;

  for (genvar e = 0; e < N_ENGINE; e++) begin : g_probe
    assign final_valid[e] = dut.g_engine[e].u_engine.upd_valid &&
        dut.g_engine[e].u_engine.ent_last[KF_UPD_LAT];
    assign final_p[e] = dut.g_engine[e].u_engine.upd_p;
    assign final_x[e] = dut.g_engine[e].u_engine.upd_x;
    assign final_sat[e] = dut.g_engine[e].u_engine.upd_sat;
  end

  task automatic record_finals();
    for (int e = 0; e < N_ENGINE; e++) begin
      if (final_valid[e]) begin
        final_t f;
        f.cycle = cyc;
        f.p_state = final_p[e];
        f.x_state = final_x[e];
        f.sat = final_sat[e];
        finals[e%N_COMB].push_back(f);
      end
    end
  endtask

  task automatic check_final(result_t r);
    final_t f;
    if (finals[r.index].size() == 0) begin
      error($sformatf("result %s has no final update", r.name));
      return;
    end
    f = finals[r.index].pop_front();
    if (f.cycle != cyc - FINAL_LEAD)
      error($sformatf("result %s final update at cycle %0d", r.name, f.cycle));
    if (f.x_state !== r.x_state || f.sat !== r.sat)
      error($sformatf(
            "result %s final state x %h sat %b, expected %h %b",
            r.name,
            f.x_state,
            f.sat,
            r.x_state,
            r.sat
            ));
    if (r.last_hit && f.p_state !== r.p_state)
      error($sformatf("result %s final covariance %h, expected %h", r.name, f.p_state, r.p_state));
    n_states++;
  endtask

  // STIMULUS AND CHECKS
  int cyc;
  int errors;
  int n_results;
  int n_kev;
  int n_drops;
  int n_sat;
  int n_states;

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cyc, text);
  endtask

  task automatic check_outputs();
    logic sat_expected = 1'b0;
    // results
    for (int i = 0; i < N_COMB; i++) begin
      logic expected = (results.size() != 0) && (results[0].cycle == cyc) &&
          (results[0].index == i);
      if (expected) begin
        result_t r = results.pop_front();
        if (!m_res_valid[i]) begin
          error($sformatf("result %s missing on lane %0d", r.name, i));
        end else begin
          if (m_res_tag[i*TAG_W+:TAG_W] !== r.tag)
            error($sformatf(
                  "result %s tag %0d, expected %0d", r.name, m_res_tag[i*TAG_W+:TAG_W], r.tag));
          if (m_res_data[i*RES_W+:RES_W] !== r.beat)
            error($sformatf(
                  "result %s beat %h, expected %h", r.name, m_res_data[i*RES_W+:RES_W], r.beat));
        end
        sat_expected = sat_expected || r.beat[TRK_SAT_BIT];
        if (r.beat[TRK_SAT_BIT]) n_sat++;
        check_final(r);
        n_results++;
      end else if (m_res_valid[i]) begin
        error($sformatf("unexpected result on lane %0d, tag %0d", i, m_res_tag[i*TAG_W+:TAG_W]));
      end
    end
    if (stat_sat !== sat_expected)
      error($sformatf("stat_sat %b, expected %b", stat_sat, sat_expected));

    // event markers
    if (kevs.size() != 0 && kevs[0].cycle == cyc) begin
      kev_t e = kevs.pop_front();
      if (!m_kev_valid) error($sformatf("event marker tag %0d missing", e.tag));
      else if (m_kev_tag !== e.tag || m_kev_flags !== e.flags || int'(m_kev_nfit) != e.nfit)
        error($sformatf(
              "event marker tag %0d flags %h nfit %0d, expected %0d %h %0d",
              m_kev_tag,
              m_kev_flags,
              m_kev_nfit,
              e.tag,
              e.flags,
              e.nfit
              ));
      n_kev++;
    end else if (m_kev_valid) begin
      error($sformatf("unexpected event marker tag %0d", m_kev_tag));
    end

    n_drops += int'(stat_fit_drop[0]) + int'(stat_fit_drop[1]);
  endtask

  task automatic drive_inputs(int cycle);
    s_jev_valid <= 1'b0;
    s_jev_tag   <= 'x;
    s_jev_flags <= 'x;
    s_job_valid <= '0;
    s_job_tag   <= 'x;
    s_job_data  <= 'x;
    if (markers.size() != 0 && markers[0].cycle == cycle) begin
      marker_t m = markers.pop_front();
      s_jev_valid <= 1'b1;
      s_jev_tag   <= m.tag;
      s_jev_flags <= m.flags;
    end
    if (jobs.size() != 0 && jobs[0].cycle == cycle) begin
      jobs_t j = jobs.pop_front();
      s_job_valid <= j.valid;
      s_job_tag   <= j.tag;
      s_job_data  <= j.data;
    end
  endtask

  initial begin
    string path;
    string command;
    int status;
    int fd;
    int found;
    int n_segments;
    int seg_errors;

    if (!$value$plusargs("vectors=%s", path)) begin
`ifdef MTF_WIDE
`ifdef MTF_SMALL
      path = "build/unit/kf_wide_small/vectors.txt";
      command = {"MTF_WIDE=1 MTF_SMALL=1 python3 dv/unit/kf/gen_vectors.py --out ", path};
`else
      path = "build/unit/kf_wide/vectors.txt";
      command = {"MTF_WIDE=1 python3 dv/unit/kf/gen_vectors.py --out ", path};
`endif
`elsif MTF_SMALL
      path = "build/unit/kf_small/vectors.txt";
      command = {"MTF_SMALL=1 python3 dv/unit/kf/gen_vectors.py --out ", path};
`else
      path = "build/unit/kf/vectors.txt";
      command = {"python3 dv/unit/kf/gen_vectors.py --out ", path};
`endif
      $display("running %s", command);
      status = $system(command);
      if (status != 0) begin
        $display("FAIL vector generator exited with %0d", status);
        $finish;
      end
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open vector file %s", path);
      $finish;
    end

    errors = 0;
    n_segments = 0;
    s_jev_valid = 1'b0;
    s_job_valid = '0;
    forever begin
      load_segment(fd, found);
      if (found == 0) break;
      n_segments++;
      seg_errors = errors;
      n_results = 0;
      n_kev = 0;
      n_drops = 0;
      n_sat = 0;
      n_states = 0;
      for (int i = 0; i < N_COMB; i++) finals[i].delete();

      // each segment starts from reset, cycle 0 being the first cycle out of it
      rst_n <= 1'b0;
      drive_inputs(-1);
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
      cyc = 0;
      drive_inputs(0);
      while (cyc <= last_cycle) begin
        @(posedge clk);
        record_finals();
        check_outputs();
        cyc++;
        drive_inputs(cyc);
      end

      if (results.size() != 0) error($sformatf("%0d results never seen", results.size()));
      if (kevs.size() != 0) error($sformatf("%0d event markers never seen", kevs.size()));
      if (n_drops != drops_expected)
        error($sformatf("%0d drop pulses, expected %0d", n_drops, drops_expected));
      $display("%s: %0d results, %0d final states, %0d event markers, %0d drops, %0d saturated",
               segment, n_results, n_states, n_kev, n_drops, n_sat);
      $display("%s: %0d errors", segment, errors - seg_errors);
    end
    $fclose(fd);

    if (n_segments == 0) $display("FAIL kf (no segment in %s)", path);
    else if (errors == 0) $display("PASS kf (%0d segments)", n_segments);
    else $display("FAIL kf (%0d errors)", errors);
    $finish;
  end

endmodule
