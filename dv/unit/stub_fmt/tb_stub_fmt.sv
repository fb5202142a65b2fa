// Unit testbench of mtf_stub_fmt against vectors written by the Python model.

module tb_stub_fmt;

  `include "mtf_defs.vh"

  localparam integer OWNER_W = 4;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [N_LANE-1:0] s_raw_valid;
  logic [N_LANE*RAW_STUB_W-1:0] s_raw_stub;
  logic s_raw_start;
  logic [TAG_W-1:0] s_raw_tag;
  logic [N_GEO_BANK*OWNER_W-1:0] cfg_bank_owner;
  logic [N_LAYER*BEND_WIN_W-1:0] cfg_bend_win;
  logic [HT_KR_W-1:0] cfg_ht_kr;
  logic geo_req;
  logic geo_we;
  logic [GEO_ADDR_W-1:0] geo_addr;
  logic [GEO_W-1:0] geo_wdata;
  logic geo_ack;
  logic [GEO_W-1:0] geo_rdata;
  logic [N_LANE-1:0] m_fs_valid;
  logic [N_LANE*FSTUB_W-1:0] m_fs_stub;
  logic m_fs_start;
  logic [TAG_W-1:0] m_fs_tag;
  logic [N_LANE-1:0] m_fs_drop;

  mtf_stub_fmt dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_raw_valid   (s_raw_valid),
      .s_raw_stub    (s_raw_stub),
      .s_raw_start   (s_raw_start),
      .s_raw_tag     (s_raw_tag),
      .cfg_bank_owner(cfg_bank_owner),
      .cfg_bend_win  (cfg_bend_win),
      .cfg_ht_kr     (cfg_ht_kr),
      .geo_req       (geo_req),
      .geo_we        (geo_we),
      .geo_addr      (geo_addr),
      .geo_wdata     (geo_wdata),
      .geo_ack       (geo_ack),
      .geo_rdata     (geo_rdata),
      .m_fs_valid    (m_fs_valid),
      .m_fs_stub     (m_fs_stub),
      .m_fs_start    (m_fs_start),
      .m_fs_tag      (m_fs_tag),
      .m_fs_drop     (m_fs_drop)
  );

  always #5 clk = ~clk;

  // VECTORS
  // Keyed by cycle * N_LANE + lane
  logic [RAW_STUB_W-1:0] inputs[int];
  logic [FSTUB_W-1:0] expected[int];
  bit drops[int];
  logic [TAG_W-1:0] starts[int];
  logic [GEO_W-1:0] geo_entry[int];
  int last_cycle;
  int errors;

  function automatic logic [127:0] parse_hex(string text);
    logic [127:0] value = '0;
    for (int i = 0; i < text.len(); i++) begin
      byte c = text[i];
      logic [3:0] nibble;
      if (c >= "0" && c <= "9") nibble = 4'(int'(c) - int'("0"));
      else if (c >= "a" && c <= "f") nibble = 4'(int'(c) - int'("a") + 10);
      else begin
        $display("FAIL bad hex digit in %s", text);
        $finish;
      end
      value = {value[123:0], nibble};
    end
    return value;
  endfunction

  task automatic error(string text);
    errors++;
    if (errors <= 20) $display("ERROR %s", text);
  endtask

  task automatic load(string path);
    int fd;
    string line;
    string kind;
    string text;
    int cycle;
    int lane;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open vector file %s", path);
      $finish;
    end
    last_cycle = -1;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", kind));
      case (kind)
        "OWNER": begin
          void'($sscanf(line, "%s %s", kind, text));
          cfg_bank_owner = $bits(cfg_bank_owner)'(parse_hex(text));
        end
        "BEND": begin
          void'($sscanf(line, "%s %s", kind, text));
          cfg_bend_win = $bits(cfg_bend_win)'(parse_hex(text));
        end
        "KR": begin
          void'($sscanf(line, "%s %s", kind, text));
          cfg_ht_kr = HT_KR_W'(parse_hex(text));
        end
        "GEO": begin
          void'($sscanf(line, "%s %d %s", kind, cycle, text));
          geo_entry[cycle] = GEO_W'(parse_hex(text));
        end
        "START": begin
          void'($sscanf(line, "%s %d %d", kind, cycle, lane));
          starts[cycle] = TAG_W'(lane);
        end
        "IN": begin
          void'($sscanf(line, "%s %d %d %s", kind, cycle, lane, text));
          inputs[cycle*N_LANE+lane] = RAW_STUB_W'(parse_hex(text));
        end
        "OUT": begin
          void'($sscanf(line, "%s %d %d %s", kind, cycle, lane, text));
          expected[cycle*N_LANE+lane] = FSTUB_W'(parse_hex(text));
        end
        "DROP": begin
          void'($sscanf(line, "%s %d %d", kind, cycle, lane));
          drops[cycle*N_LANE+lane] = 1'b1;
        end
        "END": void'($sscanf(line, "%s %d", kind, last_cycle));
        default: begin
          $display("FAIL unknown vector line: %s", line);
          $finish;
        end
      endcase
    end
    $fclose(fd);
    if (last_cycle < 0) begin
      $display("FAIL no END line in %s", path);
      $finish;
    end
  endtask

  // TABLE WRITES
  // One entry at a time through the table port, before any stub.
  task automatic write_table();
    foreach (geo_entry[index]) begin
      @(negedge clk);
      geo_req   = 1'b1;
      geo_we    = 1'b1;
      geo_addr  = GEO_ADDR_W'(index);
      geo_wdata = geo_entry[index];
      do @(negedge clk); while (!geo_ack);
      // the request is held through the acknowledge cycle
      @(negedge clk);
      geo_req = 1'b0;
    end
    // read back the first and the last entry
    foreach (geo_entry[index]) begin
      if (index != 0 && index != N_GEO - 1) continue;
      @(negedge clk);
      geo_req  = 1'b1;
      geo_we   = 1'b0;
      geo_addr = GEO_ADDR_W'(index);
      do @(negedge clk); while (!geo_ack);
      if (geo_rdata !== geo_entry[index])
        error($sformatf("entry %0d reads %h, written %h", index, geo_rdata, geo_entry[index]));
      @(negedge clk);
      geo_req = 1'b0;
    end
  endtask

  // TRAFFIC
  int n_stubs;
  int n_drops;
  int n_starts;

  task automatic drive(int cycle);
    s_raw_start = starts.exists(cycle);
    s_raw_tag   = starts.exists(cycle) ? starts[cycle] : '0;
    for (int lane = 0; lane < N_LANE; lane++) begin
      int key = cycle * N_LANE + lane;
      s_raw_valid[lane] = inputs.exists(key);
      s_raw_stub[lane*RAW_STUB_W+:RAW_STUB_W] = inputs.exists(key) ? inputs[key] : '0;
    end
  endtask

  // The window columns carry no meaning when win_valid is clear.
  function automatic logic [FSTUB_W-1:0] care(logic [FSTUB_W-1:0] stub);
    logic [FSTUB_W-1:0] mask = '1;
    if (!stub[FS_WIN_VALID_BIT]) begin
      mask[FS_COL_LO_LSB+:COL_W] = '0;
      mask[FS_COL_HI_LSB+:COL_W] = '0;
    end
    return mask;
  endfunction

  task automatic check(int cycle);
    if (cycle < 0) begin
      if (m_fs_valid !== '0 || m_fs_drop !== '0 || m_fs_start !== 1'b0)
        error($sformatf("output before the first stub at cycle %0d", cycle));
      return;
    end
    if (m_fs_start !== starts.exists(cycle))
      error($sformatf("start %b at input cycle %0d", m_fs_start, cycle));
    else if (m_fs_start) begin
      n_starts++;
      if (m_fs_tag !== starts[cycle])
        error($sformatf("tag %0d at input cycle %0d", m_fs_tag, cycle));
    end
    for (int lane = 0; lane < N_LANE; lane++) begin
      int key = cycle * N_LANE + lane;
      logic [FSTUB_W-1:0] seen = m_fs_stub[lane*FSTUB_W+:FSTUB_W];
      bit want_valid = expected.exists(key);
      bit want_drop = drops.exists(key);
      if (m_fs_valid[lane] !== want_valid || m_fs_drop[lane] !== want_drop) begin
        error($sformatf(
              "lane %0d input cycle %0d: valid %b drop %b, expected %b %b",
              lane,
              cycle,
              m_fs_valid[lane],
              m_fs_drop[lane],
              want_valid,
              want_drop
              ));
      end else if (m_fs_valid[lane]) begin
        n_stubs++;
        if ((seen & care(expected[key])) !== (expected[key] & care(expected[key])))
          error($sformatf(
                "lane %0d input cycle %0d: stub %h, expected %h", lane, cycle, seen, expected[key]
                ));
      end else if (m_fs_drop[lane]) begin
        n_drops++;
      end
    end
  endtask

  initial begin
    string path;
    string command;
    int status;

    if (!$value$plusargs("vectors=%s", path)) begin
`ifdef MTF_WIDE
`ifdef MTF_SMALL
      path = "build/unit/stub_fmt_wide_small/vectors.txt";
      command = {"MTF_WIDE=1 MTF_SMALL=1 python3 dv/unit/stub_fmt/gen_vectors.py --out ", path};
`else
      path = "build/unit/stub_fmt_wide/vectors.txt";
      command = {"MTF_WIDE=1 python3 dv/unit/stub_fmt/gen_vectors.py --out ", path};
`endif
`elsif MTF_SMALL
      path = "build/unit/stub_fmt_small/vectors.txt";
      command = {"MTF_SMALL=1 python3 dv/unit/stub_fmt/gen_vectors.py --out ", path};
`else
      path = "build/unit/stub_fmt/vectors.txt";
      command = {"python3 dv/unit/stub_fmt/gen_vectors.py --out ", path};
`endif
      $display("running %s", command);
      status = $system(command);
      if (status != 0) begin
        $display("FAIL vector generator exited with %0d", status);
        $finish;
      end
    end
    errors = 0;
    n_stubs = 0;
    n_drops = 0;
    n_starts = 0;
    geo_req = 1'b0;
    geo_we = 1'b0;
    geo_addr = '0;
    geo_wdata = '0;
    drive(-1);
    load(path);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    write_table();

    // input cycle c is driven at a falling edge and leaves L_FMT edges later
    for (int cycle = 0; cycle <= last_cycle + L_FMT; cycle++) begin
      @(negedge clk);
      check(cycle - L_FMT);
      drive(cycle);
    end

    if (n_stubs != expected.size())
      error($sformatf("%0d formatted stubs, expected %0d", n_stubs, expected.size()));
    if (n_drops != drops.size()) error($sformatf("%0d drops, expected %0d", n_drops, drops.size()));
    if (n_starts != starts.size())
      error($sformatf("%0d starts, expected %0d", n_starts, starts.size()));
    $display("%0d formatted stubs, %0d drops, %0d starts, %0d table entries", n_stubs, n_drops,
             n_starts, geo_entry.size());
    if (errors == 0) $display("PASS stub_fmt");
    else $display("FAIL stub_fmt (%0d errors)", errors);
    $finish;
  end

endmodule
