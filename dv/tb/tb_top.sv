// Top-level testbench of mtf_top, one case per run chosen by +case.

module tb_top;

  import tb_pkg::*;
  import mtf_scoreboard_pkg::*;

  localparam integer BENCH_RESET_CYCLES = 4;
  localparam integer POWER_UP_CYCLES = 8;  // both resets low at power-up
  localparam integer RESET_CYCLES = 6;  // reset pulse in mid-traffic
  localparam integer CONFIG_GAP = 4;  // last configuration write to the first slot
  localparam integer DRAIN_CYCLES = 2000;
  localparam integer IRQ_DELAY = 2;  // register write to irq, cycles
  localparam integer RUN_MARGIN = 20000;
  localparam logic [31:0] HELD_CHI2_CUT = 300;  // written across presetn in reset_apb_write

  typedef enum int {
    RESET_DATAPATH,
    RESET_MID_FRAME,
    RESET_REGISTERS,
    RESET_BOTH,
    RESET_OVERLAP,  // presetn falls inside rst_n and rises after it
    RESET_SEQUENCE  // rst_n pulse, then a presetn pulse before any trailer
  } reset_kind_e;

  // CLOCK
  // The bench counts cycles and never reads the time, so the period is left
  // in default time units.
  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic rst_n;
  logic presetn;
  wire [N_LANE*LANE_DATA_W-1:0] s_axis_tdata;
  wire [N_LANE-1:0] s_axis_tvalid;
  wire [N_LANE-1:0] s_axis_tlast;
  wire [N_LANE-1:0] s_axis_tready;
  wire [OUT_DATA_W-1:0] m_axis_tdata;
  wire [OUT_USER_W-1:0] m_axis_tuser;
  wire m_axis_tlast;
  wire m_axis_tvalid;
  wire m_axis_tready;
  wire psel;
  wire penable;
  wire pwrite;
  wire [APB_ADDR_W-1:0] paddr;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  logic bench_reset;  // bench models only, held for the first cycles
  wire checks_off;

  mtf_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .presetn(presetn),
      .s_axis_tdata(s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tlast(s_axis_tlast),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tuser(m_axis_tuser),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // BUS MODELS
  for (genvar lane = 0; lane < N_LANE; lane++) begin : g_lane
    mtf_lane_bfm #(
        .LANE(lane)
    ) bfm (
        .clk(clk),
        .bench_reset(bench_reset),
        .tdata(s_axis_tdata[LANE_DATA_W*lane+:LANE_DATA_W]),
        .tvalid(s_axis_tvalid[lane]),
        .tlast(s_axis_tlast[lane]),
        .tready(s_axis_tready[lane])
    );
  end

  mtf_out_bfm sink (
      .clk(clk),
      .bench_reset(bench_reset),
      .checks_off(checks_off),
      .tdata(m_axis_tdata),
      .tuser(m_axis_tuser),
      .tlast(m_axis_tlast),
      .tvalid(m_axis_tvalid),
      .tready(m_axis_tready)
  );

  mtf_apb_bfm apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // BENCH STATE
  slot_timer timer;
  mtf_scoreboard sb;
  string case_name;
  string stim_path;
  string exp_path;
  string out_path;
  string post_stim_path;
  string post_exp_path;
  string counts_path;
  string post_counts_path;
  string event_counts_path;
  longint unsigned watchdog_limit;
  bit verdict_done;
  logic [31:0] shadow[int unsigned];  // expected read value of each written address
  logic [31:0] geo_stage[2];
  longint unsigned first_slot;
  longint unsigned stall_cycles;  // sink stalls planned by the case
  bit stall_seed_set;
  bit lane_watch;  // look for the first lane transfer from lane_watch_from on
  bit exact_loaded;  // counters that the headers only bound, from the model
  longint unsigned exact_list_full;
  longint unsigned exact_fit_drop;
  bit exact_kf_sat;
  bit cut_loaded;  // model counts of a first stimulus cut by rst_n alone
  longint unsigned cut_list_full_min;  // bounds when rst_n fell
  longint unsigned cut_list_full_max;
  longint unsigned cut_fit_drop_min;
  longint unsigned cut_fit_drop_max;
  bit cut_kf_sat_must;
  bit cut_kf_sat_may;
  longint unsigned lane_watch_from;
  longint unsigned lane_watch_seen;
  logic [31:0] table_data;  // APB read forked from a reset case
  bit table_done;

  // CYCLE COUNT AND RESET HISTORY
  // Bit 0 holds the value sampled at the previous edge. The block is surely
  // in reset when a reset input was low three edges ago, and surely out of
  // reset when both were high at each of the last three edges.
  logic [RESET_SYNC_CYCLES-1:0] both_history;
  logic [RESET_SYNC_CYCLES-1:0] register_history;

  always @(posedge clk) begin
    if (bench_reset) begin
      cycle <= 0;
      both_history <= '0;
      register_history <= '0;
    end else begin
      cycle <= cycle + 1;
      both_history <= {both_history[RESET_SYNC_CYCLES-2:0], rst_n && presetn};
      register_history <= {register_history[RESET_SYNC_CYCLES-2:0], presetn};
    end
  end

  assign checks_off = !(rst_n && presetn) || !(&both_history);

  // RESET BEHAVIOUR AT THE PORTS
  // The synchronizers may assert reset at once, so the ports are held to
  // their reset values only from the third edge after a reset input is
  // sampled low, and to their running values only while both inputs have
  // been high for four edges. Each rule is reported once per episode.
  bit [3:0] port_fault;
  longint unsigned both_high_from;  // edge that first sampled both inputs high
  longint unsigned register_high_from;

  function automatic void port_rule(int index, bit violated, string message);
    if (violated && !port_fault[index]) error(message);
    port_fault[index] = violated;
  endfunction

  always @(posedge clk) begin
    if (bench_reset) begin
      port_fault = '0;
      both_high_from = 0;
      register_high_from = 0;
    end else begin
      if (rst_n && presetn && !both_history[0]) both_high_from = cycle;
      if (presetn && !register_history[0]) register_high_from = cycle;
      port_rule(0, !both_history[RESET_SYNC_CYCLES-1] && m_axis_tvalid,
                "m_axis_tvalid high while the datapath is in reset");
      port_rule(1, !both_history[RESET_SYNC_CYCLES-1] && s_axis_tready != '0,
                $sformatf("s_axis_tready %03h in cycle %0d, reset input first sampled high in %0d",
                          s_axis_tready, cycle, both_high_from));
      port_rule(2, rst_n && presetn && &both_history && s_axis_tready != '1,
                $sformatf("s_axis_tready %03h outside reset", s_axis_tready));
      port_rule(3, !register_history[RESET_SYNC_CYCLES-1] && pready,
                $sformatf("pready high in cycle %0d, presetn first sampled high in %0d", cycle,
                          register_high_from));
    end
  end

  // LOG PROCESSING
  function automatic void drain_logs();
    lane_transfer_t lane_beat;
    while (lane_log.size() != 0) begin
      lane_beat = lane_log.pop_front();
      if (lane_watch && lane_beat.cycle >= lane_watch_from) begin
        lane_watch = 1'b0;
        lane_watch_seen = lane_beat.cycle;
      end
      if (trace)
        $display("TRACE cycle %0d lane %0d accepts %016h", lane_beat.cycle, lane_beat.lane,
                 lane_beat.data);
      if (beat_type(lane_beat.data) == BEAT_HEADER)
        timer.header(lane_beat.cycle, lane_beat.lane, lane_beat.data);
      else timer.trailer(lane_beat.cycle, lane_beat.lane);
    end
    while (out_log.size() != 0) sb.beat(out_log.pop_front());
  endfunction

  always @(negedge clk) if (!bench_reset && sb != null) drain_logs();

  // WATCHDOG
  always @(posedge clk) begin
    if (!bench_reset && !verdict_done && cycle >= watchdog_limit) begin
      error($sformatf("watchdog: case not finished after %0d cycles", watchdog_limit));
      verdict();
    end
  end

  // VERDICT
  function automatic void verdict();
    if (verdict_done) return;
    verdict_done = 1'b1;
    drain_logs();
    sink.close();
    $display("SUMMARY %s: %0d frames, %0d tracks, %0d truncated, %0d dropped, %0d aborts",
             case_name, sb.frames_received, sb.tracks_received, sb.frames_truncated,
             sb.frames_dropped, sb.aborts);
    $display("SUMMARY %s: %0d header timing checks, worst latency %0d cycles (limit %0d)%s",
             case_name, sb.timing_checks, sb.worst_latency, LATENCY_LIMIT,
             choose(sb.latency_seen, "", ", no track measured with tready high"));
    $display("SUMMARY %s: %0d trailer timing checks, %0d trailers with a vertex, %0d cut tracks in a vertex mask",
             case_name, sb.trailer_checks, sb.vertices, sb.cut_mask_bits);
    $display("SUMMARY %s: %s", case_name, sink.stall_figures());
    if (error_count == 0) $display("PASS %s", case_name);
    else $display("FAIL %s (%0d errors, first: %s)", case_name, error_count, first_error);
    $finish;
  endfunction

  // TIME
  // Flow tasks act at falling edges, where cycle is the number of the next
  // rising edge. wait_until returns just before rising edge "at".
  task automatic wait_until(longint unsigned at);
    @(negedge clk);
    while (cycle < at) @(negedge clk);
  endtask

  task automatic wait_frames(int count);
    @(negedge clk);
    while (sb.frames_received < count && !verdict_done) @(negedge clk);
  endtask

  // RESETS
  task automatic power_up();
    rst_n = 1'b0;
    presetn = 1'b0;
    bench_reset = 1'b1;
    repeat (BENCH_RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    bench_reset = 1'b0;
    repeat (POWER_UP_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    presetn = 1'b1;
    wait_until(cycle + RESET_SYNC_CYCLES);
  endtask

  // REGISTER ACCESS WITH A SHADOW MODEL
  task automatic reg_write(int unsigned addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    reg_info_t info;
    bit refused;
    int unsigned entry;
    info = reg_info(addr);
    refused = write_refused(addr, data, strobe);
    apb.write(addr, data, strobe, refused);
    if (refused) return;
    case (info.access)
      ACCESS_RW: shadow[addr] = data & info.read_mask;
      ACCESS_TABLE: begin
        if (addr >= REG_GEO) begin
          entry = (addr - REG_GEO) / 16;
          case ((addr - REG_GEO) / 4 % 4)
            0: geo_stage[0] = data;
            1: geo_stage[1] = data;
            default: begin
              shadow[REG_GEO+16*entry] = geo_stage[0];
              shadow[REG_GEO+16*entry+4] = geo_stage[1] & reg_info(REG_GEO + 4).read_mask;
              shadow[REG_GEO+16*entry+8] = data;
            end
          endcase
        end else shadow[addr] = data & info.read_mask;
      end
      default: ;
    endcase
    if (addr == REG_CTRL && data[CTRL_CNT_CLR_BIT]) counters_cleared();
  endtask

  // The slot timer takes a CTRL write at the edge that completes it, so the
  // write is in place before the lane headers of that edge are drained at
  // the falling edge after it.
  always @(posedge clk) begin
    if (!bench_reset && timer != null && psel && penable && pready && pwrite && !pslverr
        && paddr == APB_ADDR_W'(REG_CTRL)) begin
      timer.set_enable(pwdata[CTRL_EN_BIT], cycle);
      if (pwdata[CTRL_RELOCK_BIT]) timer.relock(cycle);
    end
  end

  function automatic void counters_cleared();
    logic [31:0] must;
    logic [31:0] may;
    must = sb.status_must;
    may = sb.status_may;
    sb.clear_counts();
    sb.status_must = must;
    sb.status_may = may;
    timer.clear_late();
  endfunction

  task automatic reg_expect(int unsigned addr, logic [31:0] value, string what = "");
    logic [31:0] data;
    apb.read(addr, data);
    if (data !== value)
      error($sformatf("%s (0x%0h) reads 0x%08h, expected 0x%08h%s", reg_info(addr).name, addr,
                      data, value, what));
  endtask

  function automatic logic [31:0] expected_value(int unsigned addr);
    reg_info_t info = reg_info(addr);
    if (shadow.exists(addr)) return shadow[addr];
    return info.reset_value & info.read_mask;
  endfunction

  // A register reset clears the registers but never the tables.
  function automatic void forget_registers();
    int unsigned written[$];
    foreach (shadow[addr]) if (addr < REG_MS) written.push_back(addr);
    foreach (written[i]) shadow.delete(written[i]);
  endfunction

  task automatic apply_config(stimulus stim, bit registers_only);
    foreach (stim.write_addr[i]) begin
      if (registers_only && stim.write_addr[i] >= REG_MS) continue;
      reg_write(stim.write_addr[i], stim.write_data[i]);
    end
  endtask

  // Every fixed register reads its last written value or its reset value,
  // and every written table word reads back.
  task automatic check_readback();
    reg_info_t info;
    for (int unsigned addr = 0; addr < REG_MS; addr += 4) begin
      info = reg_info(addr);
      if (info.access == ACCESS_RW) reg_expect(addr, expected_value(addr));
    end
    foreach (shadow[addr]) if (addr >= REG_MS) reg_expect(addr, shadow[addr]);
  endtask

  task automatic check_register_reset();
    reg_info_t info;
    for (int unsigned addr = 0; addr < REG_MS; addr += 4) begin
      info = reg_info(addr);
      if (info.access == ACCESS_RW || info.access == ACCESS_RO)
        reg_expect(addr, info.reset_value & info.read_mask, " after reset");
    end
  endtask

  // COUNTERS, STATUS AND IRQ
  task automatic check_counters();
    logic [31:0] data;
    int late_total;
    late_total = 0;
    for (int lane = 0; lane < N_LANE; lane++) late_total += timer.late[lane];
    foreach (sb.count_min[addr]) begin
      apb.read(addr, data);
      if (addr == REG_LATE_FRAME_CNT) begin
        if (data != late_total)
          error($sformatf("LATE_FRAME_CNT reads %0d, %0d late frames were sent", data, late_total));
      end else if (data < sb.count_min[addr] || data > sb.count_max[addr]) begin
        if (sb.count_min[addr] == sb.count_max[addr])
          error($sformatf("%s reads %0d, expected %0d", counter_name(addr), data,
                          sb.count_min[addr]));
        else
          error($sformatf("%s reads %0d, expected %0d to %0d", counter_name(addr), data,
                          sb.count_min[addr], sb.count_max[addr]));
      end
    end
  endtask

  task automatic check_status(output logic [31:0] status);
    logic [31:0] must;
    logic [31:0] may;
    logic [31:0] enable;
    bit sat_must;
    bit sat_may;
    must = sb.status_must;
    may = sb.status_may;
    for (int lane = 0; lane < N_LANE; lane++)
      if (timer.late[lane] != 0) begin
        must[ST_LANE_ERR_LSB+lane] = 1'b1;
        may[ST_LANE_ERR_LSB+lane] = 1'b1;
      end
    // A fit that was not selected may saturate, so only the model's count of
    // every fit pins KF_SAT. The events that rst_n alone cut may have set it.
    if (exact_loaded) begin
      sat_must = exact_kf_sat || (cut_loaded && cut_kf_sat_must);
      sat_may = exact_kf_sat || (cut_loaded && cut_kf_sat_may);
      if (must[ST_KF_SAT] && !sat_may)
        error("bench: a selected track saturated, but the model's counts give no KF_SAT");
      must[ST_KF_SAT] = sat_must;
      may[ST_KF_SAT] = sat_may;
    end else may[ST_KF_SAT] = 1'b1;
    apb.read(REG_STATUS, status);
    note($sformatf("STATUS reads 0x%08h, bits that must be set 0x%08h, may be set 0x%08h",
                   status, must, may));
    if ((must & ~status) != 0)
      error($sformatf("STATUS 0x%08h lacks bits 0x%08h", status, must & ~status));
    if ((status & ~may) != 0)
      error($sformatf("STATUS 0x%08h has bits 0x%08h without a cause", status, status & ~may));
    apb.read(REG_IRQ_EN, enable);
    wait_until(cycle + IRQ_DELAY);
    if (irq !== |(status & enable))
      error($sformatf("irq %0d with STATUS 0x%08h and IRQ_EN 0x%08h", irq, status, enable));
  endtask

  // The timer is unlocked after four empty slots, and SLOT_STATUS holds the
  // tag of the last released event.
  task automatic check_slot_status();
    logic [31:0] data;
    apb.read(REG_SLOT_STATUS, data);
    if (data[SLOT_LOCKED_BIT]) error("SLOT_STATUS.LOCKED still set after four empty slots");
    if (timer.windows.size() != 0
        && data[SLOT_TAG_LSB+:TAG_W] != TAG_W'(timer.windows.size() - 1))
      error($sformatf("SLOT_STATUS tag %0d, last released event has tag %0d",
                      data[SLOT_TAG_LSB+:TAG_W], (timer.windows.size() - 1) % 16));
  endtask

  task automatic end_checks();
    logic [31:0] status;
    drain_logs();
    check_counters();
    check_status(status);
    check_slot_status();
    check_readback();
  endtask

  // TRAFFIC
  function automatic longint unsigned traffic_end(stimulus stim, longint unsigned first);
    return first + EVENT_PERIOD * (stim.last_slot() + 1) + SLOT_START + D_OUT + N_TRACK + 8
        + stall_cycles;
  endfunction

  task automatic wait_traffic_end(stimulus stim, longint unsigned first);
    longint unsigned limit;
    wait_until(traffic_end(stim, first));
    limit = cycle + DRAIN_CYCLES;
    while ((sb.frame_open || sb.abort_pending || sb.next < sb.expected.size()) && cycle < limit)
      @(negedge clk);
    drain_logs();
  endtask

  function automatic longint unsigned run_length(stimulus stim);
    return RUN_MARGIN + 100 * stim.write_addr.size() + EVENT_PERIOD * (stim.last_slot() + 1)
        + 2 * stall_cycles;
  endfunction

  function automatic bit load_phase(string stim_file, string exp_file, stimulus stim,
                                    ref out_frame frames[$]);
    if (!stim.load(stim_file)) return 1'b0;
    if (!load_frames(exp_file, frames)) return 1'b0;
    note($sformatf("%s: %0d writes, %0d events; %s: %0d frames", stim_file,
                   stim.write_addr.size(), stim.slot.size(), exp_file, frames.size()));
    return 1'b1;
  endfunction

  // EXACT COUNTERS
  // A case may come with the model's values of the counts that the headers
  // only flag, one "<name> <value>" line each.
  function automatic bit load_counts(string path);
    int fd;
    string line;
    string words[$];
    int value;
    bit seen[3];
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    seen = '{default: 1'b0};
    while ($fgets(line, fd) > 0) begin
      split(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 2 || !parse_decimal(words[1], value)) begin
        error($sformatf("%s: bad line %s", path, line));
        continue;
      end
      case (words[0])
        "LIST_FULL_CNT": begin
          exact_list_full = value;
          seen[0] = 1'b1;
        end
        "FIT_DROP_CNT": begin
          exact_fit_drop = value;
          seen[1] = 1'b1;
        end
        "KF_SAT": begin
          exact_kf_sat = value != 0;
          seen[2] = 1'b1;
        end
        default: error($sformatf("%s: unknown count %s", path, words[0]));
      endcase
    end
    $fclose(fd);
    if (!(seen[0] && seen[1] && seen[2])) error($sformatf("%s lacks a count", path));
    note($sformatf("%s: LIST_FULL_CNT %0d, FIT_DROP_CNT %0d, KF_SAT %0d", path, exact_list_full,
                   exact_fit_drop, exact_kf_sat));
    return 1'b1;
  endfunction

  // The model's counts of each event of a first stimulus that rst_n alone
  // cuts, one "EVENT <i> LIST_FULL_CNT <n> FIT_DROP_CNT <n> KF_SAT <0|1>"
  // line per expected frame. Called with the stimulus totals in exact_*.
  function automatic bit load_event_counts(string path, ref out_frame frames[$]);
    int fd;
    string line;
    string words[$];
    int values[4];
    bit bad;
    longint unsigned list_full[$];
    longint unsigned fit_drop[$];
    bit kf_sat[$];
    longint unsigned list_total;
    longint unsigned fit_total;
    bit sat_any;
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    bad = 1'b0;
    while ($fgets(line, fd) > 0) begin
      split(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 8 || words[0] != "EVENT" || words[2] != "LIST_FULL_CNT"
          || words[4] != "FIT_DROP_CNT" || words[6] != "KF_SAT"
          || !parse_decimal(words[1], values[0]) || !parse_decimal(words[3], values[1])
          || !parse_decimal(words[5], values[2]) || !parse_decimal(words[7], values[3])
          || values[0] != list_full.size() || values[3] > 1) begin
        error($sformatf("%s: bad line %s", path, line));
        bad = 1'b1;
        continue;
      end
      list_full.push_back(values[1]);
      fit_drop.push_back(values[2]);
      kf_sat.push_back(values[3] != 0);
    end
    $fclose(fd);
    if (bad) return 1'b0;

    // Agreement with the stimulus totals and the expected headers
    if (list_full.size() != frames.size()) begin
      error($sformatf("bench: %s gives %0d events, the model expects %0d frames", path,
                      list_full.size(), frames.size()));
      return 1'b0;
    end
    list_total = 0;
    fit_total = 0;
    sat_any = 1'b0;
    foreach (frames[i]) begin
      list_total += list_full[i];
      fit_total += fit_drop[i];
      sat_any |= kf_sat[i];
      if (frames[i].header[HEAD_LIST_FULL_BIT] != (list_full[i] != 0)
          || frames[i].header[HEAD_FIT_DROP_BIT] != (fit_drop[i] != 0)
          || (frames[i].header[HEAD_SAT_BIT] && !kf_sat[i])) begin
        error($sformatf("bench: %s disagrees with the flags of expected frame %0d", path, i));
        bad = 1'b1;
      end
    end
    if (list_total != exact_list_full || fit_total != exact_fit_drop
        || sat_any != exact_kf_sat) begin
      error($sformatf("bench: %s sums to %0d, %0d and %0d, the stimulus gives %0d, %0d and %0d",
                      path, list_total, fit_total, sat_any, exact_list_full, exact_fit_drop,
                      exact_kf_sat));
      bad = 1'b1;
    end
    if (bad) return 1'b0;
    sb.event_list_full = list_full;
    sb.event_fit_drop = fit_drop;
    sb.event_kf_sat = kf_sat;
    sb.event_counts = 1'b1;
    note($sformatf("%s: counts of %0d events", path, frames.size()));
    return 1'b1;
  endfunction

  // Bounds of the model's counts once rst_n alone has cut the first stimulus
  function automatic void keep_cut_counts();
    cut_list_full_min = sb.count_min[REG_LIST_FULL_CNT];
    cut_list_full_max = sb.count_max[REG_LIST_FULL_CNT];
    cut_fit_drop_min = sb.count_min[REG_FIT_DROP_CNT];
    cut_fit_drop_max = sb.count_max[REG_FIT_DROP_CNT];
    cut_kf_sat_must = sb.status_must[ST_KF_SAT];
    cut_kf_sat_may = sb.status_may[ST_KF_SAT];
  endfunction

  function automatic void exact_count(int unsigned addr, longint unsigned value);
    if (value < sb.count_min[addr] || value > sb.count_max[addr])
      error($sformatf("bench: model count %0d of %s lies outside %0d to %0d from the headers",
                      value, counter_name(addr), sb.count_min[addr], sb.count_max[addr]));
    sb.count_min[addr] = value;
    sb.count_max[addr] = value;
  endfunction

  // The counts of the first stimulus when rst_n alone cut it, from the
  // model's counts of each event and the reset rules, plus the model's count
  // of the second stimulus.
  function automatic void cut_count(int unsigned addr, longint unsigned cut_min,
                                    longint unsigned cut_max, longint unsigned after);
    if (cut_max < cut_min)
      error($sformatf("bench: model count %0d of %s before the reset lies below %0d",
                      cut_max, counter_name(addr), cut_min));
    if (sb.count_min[addr] - cut_min > after)
      error($sformatf("bench: model count %0d of %s after the reset lies below %0d",
                      after, counter_name(addr), sb.count_min[addr] - cut_min));
    sb.count_min[addr] = cut_min + after;
    sb.count_max[addr] = cut_max + after;
  endfunction

  function automatic void apply_exact_counts();
    if (!exact_loaded) return;
    if (cut_loaded) begin
      cut_count(REG_LIST_FULL_CNT, cut_list_full_min, cut_list_full_max, exact_list_full);
      cut_count(REG_FIT_DROP_CNT, cut_fit_drop_min, cut_fit_drop_max, exact_fit_drop);
    end else begin
      exact_count(REG_LIST_FULL_CNT, exact_list_full);
      exact_count(REG_FIT_DROP_CNT, exact_fit_drop);
    end
  endfunction

  // RELOCK ON A HEADER EDGE
  // The headers of slot RELOCK_EDGE_SLOT are transferred RELOCK_EDGE_OFFSET
  // cycles into the slot, past its window, at the edge that completes a CTRL
  // write with EN and RELOCK. In relock_edge_skew lanes 0 to
  // RELOCK_EDGE_EARLY - 1 send theirs two cycles earlier, under the old lock.
  localparam integer RELOCK_EDGE_SLOT = 6;
  localparam integer RELOCK_EDGE_OFFSET = 18;
  localparam integer RELOCK_EDGE_EARLY = 4;

  function automatic void check_relock_edge();
    longint unsigned edge_cycle;
    int early;
    bit relocked;
    edge_cycle = first_slot + EVENT_PERIOD * RELOCK_EDGE_SLOT + RELOCK_EDGE_OFFSET;
    early = case_name == "relock_edge_skew" ? RELOCK_EDGE_EARLY : 0;
    relocked = 1'b0;
    foreach (timer.windows[i])
      if (timer.windows[i].k == 0 && timer.windows[i].nominal == edge_cycle) relocked = 1'b1;
    if (!relocked) error($sformatf("bench: no header locked the timer in cycle %0d", edge_cycle));
    for (int lane = 0; lane < N_LANE; lane++)
      if (timer.late[lane] != (lane < early ? 1 : 0))
        error($sformatf("bench: %0d late frames on lane %0d, expected %0d", timer.late[lane], lane,
                        lane < early ? 1 : 0));
  endfunction

  // CASE PURPOSE CHECKS
  // Each case checks that its stimulus does what the case is about, so that
  // a generator change cannot turn it into a test of nothing.
  function automatic int count_status(ref out_frame frames[$], input int code,
                                      input int lane = -1);
    int count = 0;
    foreach (frames[i])
      for (int l = 0; l < N_LANE; l++)
        if ((lane < 0 || lane == l) && frames[i].lane_status(l) == code) count++;
    return count;
  endfunction

  function automatic int count_flag(ref out_frame frames[$], input int flag_bit);
    int count = 0;
    foreach (frames[i]) if (frames[i].header[flag_bit]) count++;
    return count;
  endfunction

  function automatic int count_cand(ref out_frame frames[$], input int n_cand);
    int count = 0;
    foreach (frames[i]) if (frames[i].header[HEAD_N_CAND_LSB+:NCAND_W] == n_cand) count++;
    return count;
  endfunction

  // Neighbours in track order with equal |QPT|: 0 same sign, 1 opposite
  // signs with the positive track first, 2 opposite with the negative first.
  function automatic void count_ties(ref out_frame frames[$], output int ties[3]);
    int first;
    int second;
    ties = '{default: 0};
    foreach (frames[i])
      for (int j = 1; j < frames[i].track.size(); j++) begin
        first = signed_field(frames[i].track[j-1], TRK_QPT_LSB, TRK_QPT_W);
        second = signed_field(frames[i].track[j], TRK_QPT_LSB, TRK_QPT_W);
        if (abs_int(first) != abs_int(second)) continue;
        if (frames[i].track[j-1][TRK_FIT_ID_LSB+:FIT_ID_W] >=
            frames[i].track[j][TRK_FIT_ID_LSB+:FIT_ID_W])
          continue;
        if ((first < 0) == (second < 0)) ties[0]++;
        else if (first > 0) ties[1]++;
        else ties[2]++;
      end
  endfunction

  function automatic bit has_slot(stimulus stim, int slot);
    foreach (stim.slot[i]) if (stim.slot[i] == slot) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int count_tracks(ref out_frame frames[$]);
    int count = 0;
    foreach (frames[i]) count += frames[i].n_tracks();
    return count;
  endfunction

  // The model's fit jobs of each released event, one number a line.
  function automatic bit load_fit_jobs(string path, ref int jobs[$]);
    int fd;
    string line;
    string words[$];
    int value;
    jobs.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    while ($fgets(line, fd) > 0) begin
      split(line, words);
      if (words.size() == 0) continue;
      if (words.size() != 1 || !parse_decimal(words[0], value)) begin
        error($sformatf("%s: bad line %s", path, line));
        continue;
      end
      jobs.push_back(value);
    end
    $fclose(fd);
    return 1'b1;
  endfunction

  function automatic int signed_field(logic [OUT_DATA_W-1:0] beat, int lsb, int width);
    logic [31:0] value;
    value = 32'((beat >> lsb) & ((128'd1 << width) - 1));
    if (value[width-1]) value = value - (32'd1 << width);
    return int'(value);
  endfunction

  function automatic int abs_int(int value);
    return value < 0 ? -value : value;
  endfunction

  // Events in which a candidate's list of one layer holds two stubs of one
  // muon from two modules, counted by the case script with the model
  function automatic int overlap_pair_events();
    int fd;
    int value;
    fd = $fopen({without_hex(stim_path), ".pairs"}, "r");
    if (fd == 0) return -1;
    if ($fscanf(fd, "OVERLAP_PAIR_EVENTS %d", value) != 1) value = -1;
    $fclose(fd);
    return value;
  endfunction

  function automatic void require(bit condition, string what);
    if (!condition) error($sformatf("stimulus of %s does not %s", case_name, what));
  endfunction

  function automatic bit exact_case(string name);
    string names[] = '{
        "empty_event",
        "single_muon",
        "multi_muon",
        "full_rate",
        "fit_accuracy",
        "back_to_back",
        "mixed_layers_stall",
        "lane_id_mismatch",
        "skew8",
        "skew9",
        "crc_error",
        "cand_cap",
        "geo_banks",
        "record_fifo_stall",
        "random_init",
        "overlap_stubs",
        "equal_qpt_pair",
        "phi_edge",
        "qpt_edges",
        "missing_lane_phase",
        "late_lane_50",
        "reset_mid_frame",
        "reset_dp",
        "reset_apb",
        "apb_regs",
        "apb_back_to_back",
        "long_stall",
        "overlong_frame",
        "lane_errors",
        "reset_both",
        "reset_apb_edges",
        "reset_apb_write",
        "small_full_load",
        "small_fit_load",
        "qpt_tie",
        "fit_full_load_stall",
        "lane_id_tie",
        "readout_cap_at",
        "readout_cap_over",
        "list_cap_at",
        "list_cap_over",
        "track_cap_at",
        "track_cap_over",
        "fit_full_load",
        "next_event_fits",
        "en_traffic",
        "relock_traffic",
        "kf_sat_unselected",
        "kf_saturation",
        "en_stub_window",
        "fit_load_phases",
        "list_full",
        "kf_sat_phi_edge",
        "kf_sat_cot_edge",
        "reset_dp_edges",
        "reset_apb_mid_frame",
        "reset_both_edges",
        "reset_overlap",
        "reset_dp_then_apb",
        "lane_second_header",
        "lane_reserved_bits",
        "slot_unlock",
        "relock_edge",
        "relock_edge_skew",
        "drop_run_255",
        "drop_run_256"
    };
    if (field_sat_case(name) || vertex_case(name) || bend_win_case(name)) return 1'b1;
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_intent(stimulus stim, ref out_frame frames[$]);
    int count = 0;
    int masks[7];
    bit pair;
    bit low_qpt;
    bit edge_qpt;
    logic [31:0] owners;
    int ties[3];
    int jobs[$];
    int sent[];
    int fit_id;
    int mismatched;
    int agreeing;
    int skewed_past = 0;
    require(frames.size() != 0, "release any event");
    if (exact_case(case_name)) require(exact_loaded, "come with the model's exact counts");
    case (case_name)
      "single_muon", "multi_muon", "fit_accuracy", "phi_edge":
      require(count_tracks(frames) != 0, "give any track");
      "back_to_back": begin
        require(stim.slot.size() >= 40 && stim.slot[$] == stim.slot.size() - 1,
                "hold 40 events in consecutive slots");
        foreach (frames[i]) if (frames[i].n_tracks() == 0) count++;
        require(count == 0, "give tracks in every event");
      end
      "full_rate": begin
        require(stim.slot.size() >= 1000, "hold 1,000 events");
        for (int i = 1; i < stim.slot.size(); i++)
          if (stim.slot[i] != stim.slot[i-1] + 1) count++;
        require(count == 0, "fill consecutive slots");
        count = 0;
        foreach (frames[i])
          if (frames[i].header[HEAD_N_STUBS_LSB+:NSTUBS_W] != N_LANE * N_STUB) count++;
        require(count == 0, "store 384 stubs in every event");
      end
      "small_full_load": begin
        require(stim.slot.size() >= 200, "hold 200 events");
        for (int i = 1; i < stim.slot.size(); i++)
          if (stim.slot[i] != stim.slot[i-1] + 1) count++;
        require(count == 0, "fill consecutive slots");
        count = 0;
        foreach (frames[i])
          if (frames[i].header[HEAD_N_STUBS_LSB+:NSTUBS_W] != N_LANE * N_STUB) count++;
        require(count == 0, "fill every lane in every event");
        require(count_tracks(frames) != 0, "give any track");
      end
      "small_fit_load": begin
        require(exact_loaded, "come with the model's exact counts");
        require(load_fit_jobs({without_hex(stim_path), ".fits"}, jobs),
                "come with the model's fit jobs per event");
        require(jobs.size() == frames.size(), "give one fit count per released event");
        foreach (jobs[i]) if (jobs[i] == 2 * N_CAND) count++;
        note($sformatf("%0d of %0d events with %0d fit jobs", count, jobs.size(), 2 * N_CAND));
        require(count == frames.size(), "give two fit jobs per candidate in every event");
        count = 1;
        while (count < stim.slot.size() && stim.slot[count] == stim.slot[count-1] + 1) count++;
        require(count >= 100, "hold 100 events in consecutive slots");
        count = 0;
        foreach (frames[i])
          if (frames[i].header[HEAD_N_CAND_LSB+:NCAND_W] == N_CAND
              && frames[i].n_tracks() == N_TRACK && frames[i].header[HEAD_TRACK_OVF_BIT]
              && !frames[i].header[HEAD_CAND_OVF_BIT])
            count++;
        require(count == frames.size(),
                "give every event its full candidate set and more passing tracks than it sends");
        sent = new[2 * N_CAND];
        foreach (frames[i])
          foreach (frames[i].track[j]) begin
            fit_id = int'(frames[i].track[j][TRK_FIT_ID_LSB+:FIT_ID_W]);
            if (fit_id < sent.size()) sent[fit_id]++;
          end
        count = 0;
        foreach (sent[id]) if (sent[id] < 20) count++;
        require(count == 0, "send every fit ID of an event in 20 events or more");
      end
      "mixed_layers_stall": begin
        masks = '{default: 0};
        foreach (frames[i])
          foreach (frames[i].track[j]) masks[$countones(frames[i].track[j][TRK_MASK_LSB+:N_LAYER])]++;
        require(masks[4] != 0 && masks[5] != 0 && masks[6] != 0, "give 4-, 5- and 6-layer fits");
      end
      "lane_id_tie": begin
        foreach (frames[i]) begin
          mismatched = 0;
          agreeing = 0;
          for (int lane = 0; lane < N_LANE; lane++) begin
            if (frames[i].lane_status(lane) == LSTAT_MISMATCH) mismatched++;
            if (frames[i].lane_status(lane) == LSTAT_OK) agreeing++;
          end
          if (mismatched == N_LANE / 2 && agreeing == N_LANE / 2) count++;
        end
        require(count >= 2, "tie two groups of six headers in two events");
        require(count_status(frames, LSTAT_MISMATCH, 1) != 0
                && count_status(frames, LSTAT_MISMATCH, 6) != 0
                && count_status(frames, LSTAT_MISMATCH, 0) == 0,
                "give each tie to the group of lane 0, once against the correct IDs");
      end
      "lane_id_mismatch": begin
        require(count_status(frames, LSTAT_MISMATCH, 0) != 0, "mismatch lane 0");
        count = 0;
        for (int lane = 1; lane < N_LANE - 1; lane++)
          count += count_status(frames, LSTAT_MISMATCH, lane);
        require(count != 0, "mismatch a middle lane");
      end
      "crc_error": require(count_status(frames, LSTAT_CRC) != 0, "give a CRC error");
      "overlong_frame":
      require(count_status(frames, LSTAT_OVERLONG) != 0, "send an overlong frame");
      "lane_second_header":
      require(count_status(frames, LSTAT_TRUNCATED) == 5 && count_tracks(frames) != 0,
              "cut five frames by a second header");
      "lane_reserved_bits": require(count_tracks(frames) != 0, "give any track");
      "slot_unlock":
      require(stim.slot.size() == 8 && frames.size() == 7, "leave one of eight events late");
      "relock_edge", "relock_edge_skew":
      require(stim.slot.size() == RELOCK_EDGE_SLOT + 2 && frames.size() == stim.slot.size(),
              "release every event");
      "drop_run_255", "drop_run_256":
      require(stim.slot[$] == stim.slot.size() - 1
              && stim.slot.size() > drop_run_slots() + RECORD_DEPTH,
              "send events in consecutive slots well past the stall");
      "lane_errors":
      for (int code = LSTAT_MISSING; code <= LSTAT_TRUNCATED; code++)
        require(count_status(frames, code) != 0, $sformatf("give lane status %0d", code));
      "missing_lane_phase":
      require(count_status(frames, LSTAT_MISSING) != 0 && frames.size() > 2, "miss a lane");
      "cand_cap": begin
        count = 0;
        foreach (frames[i]) if (frames[i].header[HEAD_N_CAND_LSB+:NCAND_W] != N_CAND) count++;
        require(count == 0, "fill the candidate cap in every event");
        require(stim.slot.size() >= 1000, "hold 1,000 events");
      end
      "geo_banks": begin
        owners = 32'hFFFF_FFFF;
        count = 0;
        foreach (stim.write_addr[i]) begin
          if (stim.write_addr[i] == REG_BANK_OWNER0 || stim.write_addr[i] == REG_BANK_OWNER1)
            for (int bank = 0; bank < 8; bank++)
              if (stim.write_data[i][4*bank+:4] < N_LANE) count++;
        end
        require(count == N_GEO_BANK, "own all 16 geometry banks");
        count = 0;
        foreach (frames[i]) count += frames[i].header[HEAD_N_STUB_DROP_LSB+:CNT8_W];
        require(count != 0, "drop a stub");
      end
      "equal_qpt_pair": begin
        pair = 1'b0;
        foreach (frames[i])
          for (int j = 1; j < frames[i].track.size(); j++)
            for (int k = 0; k < j; k++)
              if (frames[i].track[j][TRK_QPT_LSB+TRK_QPT_W-1] !=
                  frames[i].track[k][TRK_QPT_LSB+TRK_QPT_W-1])
                pair = 1'b1;
        require(pair, "give tracks of both charges in one event");
      end
      "qpt_edges": begin
        low_qpt = 1'b0;
        edge_qpt = 1'b0;
        foreach (frames[i])
          foreach (frames[i].track[j]) begin
            count = abs_int(signed_field(frames[i].track[j], TRK_QPT_LSB, TRK_QPT_W));
            if (count < (1 << TRK_QPT_FRAC)) low_qpt = 1'b1;
            if (count >= (N_COL / 2 - 1) << TRK_QPT_FRAC) edge_qpt = 1'b1;
          end
        require(low_qpt && edge_qpt, "give tracks near q/pT zero and at the array edge");
      end
      "overlap_stubs": begin
        require(count_tracks(frames) != 0, "give any track");
        count = overlap_pair_events();
        require(count >= 0, "come with the model's count of overlap pairs");
        require(count == frames.size(),
                "list two stubs of one muon from two modules of a layer in every event");
      end
      "skew8": begin
        foreach (stim.frames[i]) begin
          if (stim.frames[i].skew == 8) count++;
          if (stim.frames[i].skew > 8) skewed_past++;
        end
        require(count != 0 && skewed_past == 0 && stim.frames[0].lane == 0
                && stim.frames[0].skew == 0, "skew a lane by exactly 8 cycles behind lane 0");
      end
      "record_fifo_stall": require(frames.size() >= 24, "hold 24 events");
      "qpt_tie": begin
        count_ties(frames, ties);
        require(ties[0] >= 6, "tie |QPT| between tracks of one sign");
        require(ties[1] >= 3 && ties[2] >= 3,
                "tie |QPT| between opposite signs with either sign first");
      end
      "readout_cap_at": begin
        require(count_cand(frames, N_CAND) == frames.size(), "fill the candidate cap");
        require(count_flag(frames, HEAD_CAND_OVF_BIT) == 0, "stay at the candidate cap");
      end
      "readout_cap_over": begin
        require(count_cand(frames, N_CAND) == frames.size(), "fill the candidate cap");
        require(count_flag(frames, HEAD_CAND_OVF_BIT) == frames.size(), "pass the candidate cap");
      end
      "list_cap_at": require(count_flag(frames, HEAD_LIST_FULL_BIT) == 0 && exact_list_full == 0,
                             "stay at the list cap");
      "list_cap_over": begin
        require(count_flag(frames, HEAD_LIST_FULL_BIT) == frames.size(), "pass the list cap");
        require(exact_list_full > frames.size(), "refuse more than one match in an event");
      end
      "track_cap_at": begin
        count = 0;
        foreach (frames[i]) if (frames[i].n_tracks() == N_TRACK) count++;
        require(count != 0, "select 24 tracks");
        require(count_flag(frames, HEAD_TRACK_OVF_BIT) == 0, "stay at the track cap");
      end
      "track_cap_over": begin
        count = 0;
        foreach (frames[i]) if (frames[i].n_tracks() == N_TRACK) count++;
        require(count == frames.size() && count_flag(frames, HEAD_TRACK_OVF_BIT) == frames.size(),
                "pass the track cap");
      end
      "fit_full_load": begin
        require(stim.slot.size() >= 1000 && stim.slot[$] == stim.slot.size() - 1,
                "hold 1,000 events in consecutive slots");
        count = 0;
        foreach (frames[i])
          foreach (frames[i].track[j])
            if (frames[i].track[j][TRK_MASK_LSB+:N_LAYER] != '1) count++;
        require(count_cand(frames, N_CAND) == frames.size() && count == 0,
                "give 24 candidates and six-layer tracks in every event");
      end
      "fit_full_load_stall": begin
        require(stim.slot.size() >= 100 && stim.slot[$] == stim.slot.size() - 1,
                "hold 100 events in consecutive slots");
        foreach (frames[i])
          foreach (frames[i].track[j])
            if (frames[i].track[j][TRK_MASK_LSB+:N_LAYER] != '1) count++;
        require(count_cand(frames, N_CAND) == frames.size() && count == 0,
                "give 24 candidates and six-layer tracks in every event");
      end
      "en_traffic": begin
        count = 0;
        for (int slot = 10; slot <= 18; slot += 2) if (has_slot(stim, slot)) count++;
        require(count == 5, "send events in slots 10 to 18");
        require(frames.size() == stim.slot.size() - 3, "leave three events while disabled");
      end
      "relock_traffic": begin
        require(stim.slot.size() > 22 && stim.slot[0] == 0 && stim.slot[$] == stim.slot.size() - 1,
                "send events in consecutive slots up to 22");
        require(frames.size() == stim.slot.size() - 2, "leave two events late");
      end
      "kf_sat_unselected", "kf_sat_phi_edge":
      require(exact_kf_sat && count_flag(frames, HEAD_SAT_BIT) == 0 && count_tracks(frames) != 0,
              "saturate a fit that is not selected");
      "list_full": begin
        require(count_flag(frames, HEAD_LIST_FULL_BIT) == frames.size(),
                "fill a list in every event");
        require(exact_list_full > frames.size() && count_tracks(frames) != 0,
                "refuse more than one match in an event and give tracks");
      end
      "long_stall": require(frames.size() >= 40, "hold 40 events");
      "kf_saturation":
      require(exact_kf_sat && count_flag(frames, HEAD_SAT_BIT) == frames.size(),
              "send a saturated fit in every event");
      "kf_sat_cot_edge": begin
        foreach (frames[i])
          foreach (frames[i].track[j])
            if (frames[i].track[j][TRK_SAT_BIT]
                && abs_int(signed_field(frames[i].track[j], TRK_COT_LSB, TRK_COT_W))
                >= (1 << (TRK_COT_W - 1)) - 1)
              count++;
        require(exact_kf_sat && count_flag(frames, HEAD_SAT_BIT) == frames.size()
                && count >= frames.size(), "send a track with a saturated COT in every event");
      end
      "fit_load_phases": begin
        require(stim.slot.size() == 96 && frames.size() == 96, "hold 96 events");
        foreach (frames[i])
          foreach (frames[i].track[j])
            if (frames[i].track[j][TRK_MASK_LSB+:N_LAYER] != '1) count++;
        require(count_cand(frames, N_CAND) == frames.size() && count == 0,
                "give 24 candidates and six-layer tracks in every event");
      end
      "en_stub_window": begin
        require(stim.slot.size() > 20 && stim.slot[$] == stim.slot.size() - 1,
                "send events in consecutive slots up to 20");
        require(frames.size() == stim.slot.size() - 5, "leave five events while disabled");
        foreach (frames[i])
          if (frames[i].header[HEAD_N_STUBS_LSB+:NSTUBS_W] != N_LANE * N_STUB) count++;
        require(count == 1, "fill every lane in every event but the one that EN cuts");
      end
      "next_event_fits": begin
        foreach (frames[i]) if (frames[i].header[HEAD_N_STUBS_LSB+:NSTUBS_W] == 0) count++;
        require(frames.size() == 96 && count_cand(frames, N_CAND) == 48 && count == 12,
                "give 48 events at the candidate cap and 12 empty events among 96");
      end
      default: ;
    endcase
  endfunction

  // BEND WINDOW CASES
  // small_bend_win_<w> sets BEND_WIN of every layer to w, which may be wider
  // than half the array.
  localparam string BEND_WIN_PREFIX = "small_bend_win_";

  function automatic bit bend_win_case(string name);
    int prefix = BEND_WIN_PREFIX.len();
    return name.len() > prefix && name.substr(0, prefix - 1) == BEND_WIN_PREFIX;
  endfunction

  function automatic void check_bend_win_intent(stimulus stim, ref out_frame frames[$]);
    int window;
    int offset;
    int layer_window[N_LAYER];
    int count = 0;
    if (!bend_win_case(case_name)) return;
    window = case_name.substr(BEND_WIN_PREFIX.len(), case_name.len() - 1).atoi();
    layer_window = '{default: -1};
    foreach (stim.write_addr[i]) begin
      offset = int'(stim.write_addr[i]) - REG_LAYER;
      if (offset >= 0 && offset < N_LAYER * LAYER_STRIDE && offset % LAYER_STRIDE == LAYER_BEND_WIN)
        layer_window[offset / LAYER_STRIDE] = int'(stim.write_data[i]);
    end
    foreach (layer_window[layer]) if (layer_window[layer] != window) count++;
    require(count == 0, $sformatf("set BEND_WIN of every layer to %0d", window));
    count = 0;
    foreach (frames[i]) if (frames[i].n_tracks() == 0) count++;
    require(stim.slot.size() == 15 && frames.size() == stim.slot.size() && count == 0,
            "send a track in each of 15 events");
  endfunction

  // SATURATED TRACK FIELDS
  function automatic bit field_sat_case(string name);
    return name == "kf_sat_qpt" || name == "kf_sat_z0" || name == "kf_sat_gain_shift";
  endfunction

  function automatic int count_field_sat(ref out_frame frames[$], input int lsb, input int width);
    int count = 0;
    foreach (frames[i])
      foreach (frames[i].track[j])
        if (frames[i].track[j][TRK_SAT_BIT]
            && abs_int(signed_field(frames[i].track[j], lsb, width)) >= (1 << (width - 1)) - 1)
          count++;
    return count;
  endfunction

  function automatic void check_field_sat_intent(ref out_frame frames[$]);
    int saturated;
    case (case_name)
      "kf_sat_qpt": begin
        saturated = count_field_sat(frames, TRK_QPT_LSB, TRK_QPT_W);
        require(exact_kf_sat && count_flag(frames, HEAD_SAT_BIT) == frames.size()
                && saturated >= frames.size(), "send a track with a saturated QPT in every event");
        require(count_tracks(frames) > saturated, "send a track with QPT inside its field");
      end
      "kf_sat_z0":
      require(exact_kf_sat && count_flag(frames, HEAD_SAT_BIT) == frames.size()
              && count_field_sat(frames, TRK_Z0_LSB, TRK_Z0_W) >= frames.size(),
              "send a track with a saturated Z0 in every event");
      "kf_sat_gain_shift":
      require(exact_kf_sat && count_flag(frames, HEAD_SAT_BIT) == frames.size()
              && count_field_sat(frames, TRK_QPT_LSB, TRK_QPT_W) >= frames.size(),
              "send a track with a saturated fit in every event");
      default: ;
    endcase
  endfunction

  // The engines must shift the r-phi x1 gain left exactly once with each
  // sign in kf_sat_gain_shift, as its script requires of the model.
  function automatic void check_field_sat_outcome();
    int unsigned up = mtf_kf_shift_pkg::rphi_x1_up;
    int unsigned down = mtf_kf_shift_pkg::rphi_x1_down;
    if (!field_sat_case(case_name)) return;
    note($sformatf("r-phi x1 gains shifted left: %0d above zero, %0d below", up, down));
    if (case_name == "kf_sat_gain_shift" && (up != 1 || down != 1))
      error("r-phi x1 gain not shifted left exactly once with each sign in the engines");
  endfunction

  // Fits reach mtf_track_sel in event order, slot 0 before slot 1. At each
  // change of tag the bench keeps the gap from the last fit of the earlier
  // event to the first fit of the later one, with the earlier event's fit
  // count. A full event takes every start from S_F + 120 to S_F + 155, and
  // the next event can start from S_F + 156. Both edge cycles are open at 7
  // of the 12 phases of the start pattern, so 21 handovers of the case have
  // a gap of 1.
  localparam integer CLOSE_HANDOVERS = 21;

  int handover_gap[$];
  int handover_fits[$];
  int marker_fits[$];  // fits started per event, from the markers
  bit handover_fit_seen;
  logic [TAG_W-1:0] handover_tag;
  longint unsigned handover_cycle;
  int handover_count;

  function automatic void handover_fit(logic [TAG_W-1:0] tag);
    if (handover_fit_seen && tag != handover_tag) begin
      handover_gap.push_back(int'(cycle - handover_cycle));
      handover_fits.push_back(handover_count);
      handover_count = 0;
    end
    handover_fit_seen = 1'b1;
    handover_tag = tag;
    handover_cycle = cycle;
    handover_count++;
  endfunction

  always @(posedge clk) begin
    if (bench_reset || !rst_n || !presetn) begin
      handover_fit_seen = 1'b0;
      handover_count = 0;
    end else begin
      if (dut.u_track_sel.s_kev_valid) marker_fits.push_back(int'(dut.u_track_sel.s_kev_nfit));
      for (int slot = 0; slot < N_COMB; slot++)
        if (dut.u_track_sel.s_res_valid[slot])
          handover_fit(dut.u_track_sel.s_res_tag[slot*TAG_W+:TAG_W]);
    end
  end

  function automatic void check_handover();
    int gaps[int];
    int close = 0;
    int empty_after_full = 0;
    string text = "";
    foreach (handover_gap[i])
      if (handover_fits[i] == N_FIT) begin
        gaps[handover_gap[i]] = gaps.exists(handover_gap[i]) ? gaps[handover_gap[i]] + 1 : 1;
        if (handover_gap[i] == 1) close++;
      end
    foreach (gaps[gap]) text = {text, $sformatf(" %0d:%0d", gap, gaps[gap])};
    for (int i = 1; i < marker_fits.size(); i++)
      if (marker_fits[i] == 0 && marker_fits[i-1] == N_FIT) empty_after_full++;
    note($sformatf("handovers after a full event, gap:count%s; empty events after a full one %0d",
                   text, empty_after_full));
    require(close >= CLOSE_HANDOVERS,
            $sformatf("bring a first fit in the cycle after a full event's last %0d times (%0d)",
                      CLOSE_HANDOVERS, close));
    require(empty_after_full == 12, "follow a full event by an empty one 12 times");
  endfunction

  function automatic void check_outcome();
    int lanes_late;
    int late_total;
    lanes_late = 0;
    late_total = 0;
    for (int lane = 0; lane < N_LANE; lane++) begin
      if (timer.late[lane] != 0) lanes_late++;
      late_total += timer.late[lane];
    end
    if ((case_name == "record_fifo_stall" || case_name == "full_rate" || case_name == "cand_cap"
         || case_name == "fit_full_load" || case_name == "small_full_load")
        && sb.frames_dropped != 0)
      error($sformatf("%0d events dropped", sb.frames_dropped));
    if (case_name == "small_fit_load" && sb.frames_dropped != 0)
      error($sformatf("%0d events dropped", sb.frames_dropped));
    if (case_name == "long_stall" && sb.frames_dropped == 0)
      error("long stall dropped no event");
    if (case_name == "skew8" && late_total != 0) error("a lane skewed by 8 was late");
    if (case_name == "skew9" && late_total == 0) error("no lane was late with a skew of 9");
    if (case_name == "late_lane_50" && lanes_late != 1)
      error($sformatf("%0d lanes sent late frames, expected one", lanes_late));
    if (case_name == "relock_traffic" && late_total != 2 * N_LANE)
      error($sformatf("%0d late frames after two relocks, expected %0d", late_total, 2 * N_LANE));
    if (case_name == "slot_unlock" && late_total != N_LANE)
      error($sformatf("%0d late frames, expected one on every lane", late_total));
    if (case_name == "lane_second_header" && late_total != 5)
      error($sformatf("%0d late frames, expected the five second headers", late_total));
    if (case_name == "en_traffic" && late_total != 0)
      error($sformatf("%0d late frames around a cleared CTRL.EN", late_total));
    if (case_name == "relock_edge" || case_name == "relock_edge_skew") check_relock_edge();
    if (case_name == "drop_run_255" && sb.longest_drop != CNT8_MAX)
      error($sformatf("%0d events dropped in a row, expected %0d", sb.longest_drop, CNT8_MAX));
    if (case_name == "drop_run_256" && sb.longest_drop <= CNT8_MAX)
      error($sformatf("%0d events dropped in a row, expected more than %0d", sb.longest_drop,
                      CNT8_MAX));
    if (case_name == "fit_load_phases" && sb.frames_dropped != 0)
      error($sformatf("%0d events dropped", sb.frames_dropped));
    if (case_name == "fit_full_load_stall") begin
      if (sb.frames_dropped != 0) error($sformatf("%0d events dropped", sb.frames_dropped));
      if (!sink_ever_low || sb.frames_truncated == 0) error("stalls truncated no frame");
    end
    if (sink_mode == SINK_RANDOM && sink.random_stalls == 0) error("random tready never low");
    if (case_name == "en_stub_window" && late_total != 0)
      error($sformatf("%0d late frames around a cleared CTRL.EN", late_total));
    if (case_name == "next_event_fits") check_handover();
    if (sb.timing_checks != sb.frames_received)
      error($sformatf("header timing checked for %0d of %0d frames", sb.timing_checks,
                      sb.frames_received));
  endfunction

  // DROPS IN A ROW
  // tready is low from the start of traffic, so the record FIFO fills and
  // every further event is dropped until the first frame leaves.
  localparam integer DROP_RUN_255_SLOTS = 272;
  localparam integer DROP_RUN_256_SLOTS = 273;

  function automatic int drop_run_slots();
    if (case_name == "drop_run_255") return DROP_RUN_255_SLOTS;
    if (case_name == "drop_run_256") return DROP_RUN_256_SLOTS;
    return 0;
  endfunction

  // CASE ACTIVITY DURING TRAFFIC
  task automatic stall_after(int frames, int cycles);
    wait_frames(frames);
    sink_stall_left = cycles;
    note($sformatf("tready low for %0d cycles", cycles));
  endtask

  // A CTRL write whose access phase completes in cycle "at", where slot k
  // starts in cycle first_slot + 36 k and every lane sends at skew 0.
  task automatic control_write_at(longint unsigned at, logic [31:0] data);
    wait_until(at - 1);
    reg_write(REG_CTRL, data);
    if (apb.done_cycle != at)
      error($sformatf("bench: CTRL write completed in cycle %0d, planned for %0d", apb.done_cycle,
                      at));
  endtask

  task automatic case_activity();
    if (case_name == "en_traffic") begin
      // In the empty slots after the frames of slots 10 and 16 have ended
      control_write_at(first_slot + EVENT_PERIOD * 11 + 10, 32'h0);
      control_write_at(first_slot + EVENT_PERIOD * 17 + 10, 32'h1 << CTRL_EN_BIT);
    end else if (case_name == "en_stub_window") begin
      // In the stub window of slot 11, after 19 stubs of every frame, then in
      // the idle cycles after the frames of slot 16
      control_write_at(first_slot + EVENT_PERIOD * 11 + 20, 32'h0);
      control_write_at(first_slot + EVENT_PERIOD * 16 + 34, 32'h1 << CTRL_EN_BIT);
    end else if (case_name == "relock_traffic") begin
      // Between two windows, then inside a window after its headers
      control_write_at(first_slot + EVENT_PERIOD * 8 + 18,
                       (32'h1 << CTRL_EN_BIT) | (32'h1 << CTRL_RELOCK_BIT));
      control_write_at(first_slot + EVENT_PERIOD * 20 + 4,
                       (32'h1 << CTRL_EN_BIT) | (32'h1 << CTRL_RELOCK_BIT));
    end else if (case_name == "relock_edge" || case_name == "relock_edge_skew") begin
      control_write_at(first_slot + EVENT_PERIOD * RELOCK_EDGE_SLOT + RELOCK_EDGE_OFFSET,
                       (32'h1 << CTRL_EN_BIT) | (32'h1 << CTRL_RELOCK_BIT));
    end else if (case_name == "drop_run_255" || case_name == "drop_run_256") begin
      stall_after(0, drop_run_slots() * EVENT_PERIOD);
    end else if (case_name == "record_fifo_stall") begin
      stall_after(2, 2);
      stall_after(6, EVENT_PERIOD);
      // Seven records are held with tready high, so eight slots of stall fill
      // the record FIFO to fifteen without a drop.
      stall_after(10, 8 * EVENT_PERIOD);
    end else if (case_name == "long_stall") begin
      stall_after(3, 20 * EVENT_PERIOD);
    end else if (case_name == "fit_full_load_stall") begin
      // Longer than the ten idle cycles between full frames, so frames are cut
      stall_after(20, 12);
      stall_after(50, EVENT_PERIOD);
    end else if (case_name == "vtx_trunc") begin
      for (int frame = 2; frame < 20; frame += 3) stall_after(frame, VTX_TRUNC_STALL);
    end else if (case_name == "vtx_stalled") begin
      stall_after(2, VTX_HELD_SLOTS * EVENT_PERIOD);
    end else if (case_name == "vtx_after_drop") begin
      stall_after(3, 20 * EVENT_PERIOD);
    end
  endtask

  function automatic longint unsigned planned_stalls();
    if (case_name == "record_fifo_stall") return 9 * EVENT_PERIOD + 2;
    if (case_name == "long_stall") return 20 * EVENT_PERIOD;
    if (case_name == "fit_full_load_stall") return EVENT_PERIOD + 12;
    if (case_name == "vtx_trunc") return 6 * VTX_TRUNC_STALL;
    if (case_name == "vtx_stalled") return VTX_HELD_SLOTS * EVENT_PERIOD;
    if (case_name == "vtx_after_drop") return 20 * EVENT_PERIOD;
    if (case_name == "drop_run_255" || case_name == "drop_run_256")
      return drop_run_slots() * EVENT_PERIOD;
    return 0;
  endfunction

  // CASE CHECKED AGAINST THE MODEL
  task automatic run_stim_case();
    stimulus stim;
    out_frame frames[$];
    stim = new;
    if (!load_phase(stim_path, exp_path, stim, frames)) return;
    exact_loaded = load_counts(counts_path);
    check_intent(stim, frames);
    check_bend_win_intent(stim, frames);
    check_field_sat_intent(frames);
    check_vertex_intent(frames);
    stall_cycles = planned_stalls();
    watchdog_limit = cycle + run_length(stim);
    if (case_name == "mixed_layers_stall") sink_mode = SINK_RANDOM;
    if (case_name == "fit_full_load_stall") sink_mode = SINK_RANDOM;
    if (sink_mode == SINK_RANDOM) begin
      // A random pattern from a default seed would repeat in every case, so
      // each case names its own.
      if (!stall_seed_set) error($sformatf("case %s needs +stall_seed=<n>", case_name));
      note($sformatf("random tready stalls from seed %0d", sink.seed_value));
    end
    if (case_name == "vtx_regs") vertex_register_checks();
    apply_config(stim, 1'b0);
    sb.start_phase(frames);
    first_slot = cycle + CONFIG_GAP;
    stim.schedule(first_slot);
    fork
      case_activity();
    join_none
    wait_traffic_end(stim, first_slot);
    sb.finish_phase();
    apply_exact_counts();
    check_outcome();
    check_field_sat_outcome();
    check_vertex_outcome();
    end_checks();
  endtask

  // Register read and write inside rst_n, which the register file serves
  // without wait states, back to back into a geometry read whose setup
  // phase is in the first cycle with rst_n high
  task automatic registers_in_datapath_reset(int unsigned table_addr,
                                             longint unsigned release_edge);
    int unsigned gap;
    gap = apb.gap_cycles;
    apb.gap_cycles = 0;
    reg_expect(REG_CHI2_CUT, expected_value(REG_CHI2_CUT), " inside the datapath reset");
    reg_write(REG_CHI2_CUT, expected_value(REG_CHI2_CUT));
    if (apb.done_cycle + 1 != release_edge)
      error($sformatf("bench: write inside rst_n completed in cycle %0d, planned for %0d",
                      apb.done_cycle, release_edge - 1));
    apb.allow_wait = 1'b1;
    apb.read(table_addr, table_data);
    apb.allow_wait = 1'b0;
    apb.gap_cycles = gap;
    table_done = 1'b1;
  endtask

  // RESET IN MID-TRAFFIC
  // The reset comes while a frame is open in the second half of the first
  // stimulus. The second stimulus, run through the model on its own, starts
  // when the reset ends, with its first beat on the port in the first cycle
  // in which the reset input is high.
  task automatic run_reset(reset_kind_e kind);
    stimulus pre;
    stimulus post;
    out_frame pre_frames[$];
    out_frame post_frames[$];
    longint unsigned low_edge;
    longint unsigned first_low;  // rst_n pulse ahead of presetn in RESET_SEQUENCE
    longint unsigned release_edge;
    longint unsigned open_edge;  // E2, first edge with the logic out of reset
    longint unsigned sink_free;  // tready back high from the edge after this one
    longint unsigned offset;
    logic [31:0] data;
    int target;
    int unsigned table_addr;
    int aborts_due;
    bit edges;
    bit held_write;
    bit stall;  // tready low from the trigger, so the reset cuts a frame with tracks
    bit held_beat;  // lane beat presented inside the reset
    bit dp_edges;  // APB transfers inside rst_n and a table read as it ends
    bit registers;  // presetn falls
    bit both_low;  // both inputs sampled low at one edge
    lane_beat_t lone_header;
    lane_beat_t held;
    int unsigned first_read;  // first APB transfer after presetn
    held_write = case_name == "reset_apb_write";
    first_read = case_name == "vtx_reset_apb" ? REG_VTX_BIN_SHIFT : REG_ID;
    edges = case_name == "reset_apb_edges" || held_write;
    dp_edges = case_name == "reset_dp_edges";
    stall = kind == RESET_MID_FRAME || kind == RESET_OVERLAP || kind == RESET_SEQUENCE
        || case_name == "reset_apb_mid_frame" || case_name == "reset_both_edges";
    held_beat = dp_edges || kind == RESET_OVERLAP || kind == RESET_SEQUENCE
        || case_name == "reset_apb_mid_frame" || case_name == "reset_both_edges";
    registers = kind != RESET_DATAPATH && kind != RESET_MID_FRAME;
    both_low = kind == RESET_BOTH || kind == RESET_OVERLAP;
    pre = new;
    post = new;
    if (!load_phase(stim_path, exp_path, pre, pre_frames)) return;
    if (!load_phase(post_stim_path, post_exp_path, post, post_frames)) return;
    require(pre.write_addr == post.write_addr && pre.write_data == post.write_data,
            "use the same configuration before and after the reset");
    require(count_tracks(pre_frames) != 0, "give tracks before the reset");
    if (!registers) cut_loaded = load_counts(counts_path);
    watchdog_limit = cycle + run_length(pre) + run_length(post);
    apply_config(pre, 1'b0);
    sb.start_phase(pre_frames);
    if (cut_loaded)
      require(load_event_counts(event_counts_path, pre_frames),
              "come with the model's counts of each event before the reset");
    first_slot = cycle + CONFIG_GAP;
    pre.schedule(first_slot);

    // Trigger in an open frame
    target = pre_frames.size() / 2;
    if (stall) begin
      while (!verdict_done && cycle < traffic_end(pre, first_slot)
             && !(sb.frame_open && sb.next > target && sb.expected[sb.open_index].n_tracks() >= 2))
        @(negedge clk);
      if (!sb.frame_open) begin
        error("no frame with two tracks in the second half of the first stimulus");
        return;
      end
      sink_hold = 1'b1;
      wait_until(cycle + 3);
    end else begin
      while (!verdict_done && cycle < traffic_end(pre, first_slot)
             && !(sb.frame_open && sb.next > target))
        @(negedge clk);
      if (!sb.frame_open) begin
        error("no frame open in the second half of the first stimulus");
        return;
      end
    end

    // rst_n pulse ahead of presetn, with tready kept low, so that the abort
    // trailer is still owed when presetn falls
    if (kind == RESET_SEQUENCE) begin
      first_low = cycle;
      rst_n = 1'b0;
      lane_flush = '{default: 1'b1};
      note($sformatf("rst_n low from cycle %0d", first_low));
      wait_until(first_low + RESET_SYNC_CYCLES);
      drain_logs();
      sb.datapath_reset(first_low, 1'b0);
      wait_until(first_low + RESET_CYCLES);
      rst_n = 1'b1;
      wait_until(first_low + RESET_CYCLES + RESET_SYNC_CYCLES + 4);
      if (!sb.abort_pending) error("bench: no abort trailer owed after the rst_n pulse");
    end

    // Reset pulse
    low_edge = cycle;
    if (registers && kind != RESET_OVERLAP) presetn = 1'b0;
    if (kind != RESET_REGISTERS && kind != RESET_SEQUENCE) rst_n = 1'b0;
    lane_flush = '{default: 1'b1};
    if (edges) begin
      // Register access whose setup phase is in the first cycle with presetn low
      table_done = 1'b0;
      fork
        begin
          apb.allow_wait = 1'b1;
          if (held_write) apb.write(REG_CHI2_CUT, HELD_CHI2_CUT);
          else apb.read(REG_CHI2_CUT, table_data);
          apb.allow_wait = 1'b0;
          table_done = 1'b1;
        end
      join_none
    end
    note($sformatf("%s low from cycle %0d", kind == RESET_BOTH ? "rst_n and presetn" :
                   choose(registers && kind != RESET_OVERLAP, "presetn", "rst_n"), low_edge));
    wait_until(low_edge + RESET_SYNC_CYCLES);
    if (kind == RESET_OVERLAP) begin
      // presetn falls while rst_n is low and rises after it
      presetn = 1'b0;
      note($sformatf("presetn low from cycle %0d", cycle));
      fork
        begin
          wait_until(low_edge + 2 * RESET_SYNC_CYCLES);
          rst_n = 1'b1;
          note($sformatf("rst_n high from cycle %0d", cycle));
        end
      join_none
    end
    drain_logs();
    sb.datapath_reset(low_edge, both_low);
    sb.start_phase(post_frames);
    if (registers) begin
      sb.register_reset();
      timer.enabled = 1'b0;
      forget_registers();
    end else keep_cut_counts();
    exact_loaded = load_counts(post_counts_path);
    if (exact_case(case_name))
      require(exact_loaded && (cut_loaded || registers),
              "come with the model's counts before and after the reset");
    release_edge = low_edge + RESET_CYCLES + (kind == RESET_OVERLAP ? RESET_SYNC_CYCLES : 0);
    open_edge = release_edge + RESET_SYNC_CYCLES;

    // Output sink: tready high again inside the reset, or only four cycles
    // after the ports open, so that an abort trailer waits on the port
    sink_free = release_edge;
    if (dp_edges || kind == RESET_OVERLAP || case_name == "reset_both_edges")
      sink_free = low_edge + RESET_SYNC_CYCLES + 1;
    if (kind == RESET_SEQUENCE || case_name == "reset_apb_mid_frame") sink_free = open_edge + 4;
    fork
      begin
        wait_until(sink_free);
        sink_hold = 1'b0;
      end
    join_none

    // A trailer beat outside any frame on the last lane, presented from inside
    // the reset, which the lane must take exactly at E2 and discard
    if (held_beat) begin
      held.cycle = low_edge + RESET_SYNC_CYCLES;
      held.data = {BEAT_TRAILER, 62'd0};
      held.last = 1'b1;
      lane_queue[N_LANE-1].push_back(held);
      lane_watch = 1'b1;
      lane_watch_from = low_edge + 1;
    end

    // Register transfers inside rst_n and a geometry read as it ends
    if (dp_edges) begin
      table_addr = 0;
      foreach (shadow[a]) if (a >= REG_GEO && table_addr == 0) table_addr = a;
      require(table_addr != 0, "write the geometry table");
      table_done = table_addr == 0;
      if (table_addr != 0)
        fork
          registers_in_datapath_reset(table_addr, release_edge);
        join_none
    end

    if (edges) begin
      // The access held through the reset, and a lone header on lane 0 in the
      // first cycle with presetn high, which CTRL.EN at 0 discards
      wait_until(release_edge - 1);
      lone_header.cycle = release_edge;
      lone_header.data = {BEAT_HEADER, 4'd0, 22'd0, 12'h123, 24'hABCDE};
      lone_header.last = 1'b0;
      lane_queue[0].push_back(lone_header);
      lane_watch = 1'b1;
      lane_watch_from = release_edge;
      wait_until(release_edge);
      presetn = 1'b1;
      while (!table_done && !verdict_done) @(negedge clk);
      if (!held_write && table_data !== reg_info(REG_CHI2_CUT).reset_value)
        error($sformatf("CHI2_CUT read across presetn returns 0x%08h, expected 0x%08h", table_data,
                        reg_info(REG_CHI2_CUT).reset_value));
      if (apb.done_cycle != open_edge)
        error($sformatf("APB access held through presetn completed in cycle %0d, expected %0d",
                        apb.done_cycle, open_edge));
      note($sformatf("CHI2_CUT %s held through presetn completed in cycle %0d",
                     choose(held_write, "write", "read"), apb.done_cycle));
      wait_until(open_edge + 1);
      drain_logs();
      if (lane_watch || lane_watch_seen != open_edge)
        error($sformatf("lane beat after presetn rose accepted in cycle %0d, expected %0d",
                        lane_watch ? 0 : lane_watch_seen, open_edge));
      lane_watch = 1'b0;
      note($sformatf("lone header after presetn accepted in cycle %0d", lane_watch_seen));
      if (held_write) begin
        // The write lands on the reset registers, so the reset value is put back
        reg_expect(REG_CHI2_CUT, HELD_CHI2_CUT, " after a write held through presetn");
        reg_write(REG_CHI2_CUT, reg_info(REG_CHI2_CUT).reset_value);
      end
      check_register_reset();
      apply_config(pre, 1'b1);
      first_slot = cycle + CONFIG_GAP;
      post.schedule(first_slot);
    end else if (registers) begin
      // APB transfer whose setup phase is in the first cycle with presetn high
      wait_until(release_edge);
      presetn = 1'b1;
      rst_n = 1'b1;
      apb.allow_wait = 1'b1;
      apb.read(first_read, data);
      apb.allow_wait = 1'b0;
      if (data !== (reg_info(first_read).reset_value & reg_info(first_read).read_mask))
        error($sformatf("%s reads 0x%08h after presetn", reg_info(first_read).name, data));
      if (apb.done_cycle != open_edge)
        error($sformatf("APB transfer started as presetn rose completed in cycle %0d, expected %0d",
                        apb.done_cycle, open_edge));
      if (held_beat) begin
        drain_logs();
        if (lane_watch || lane_watch_seen != open_edge)
          error($sformatf("lane beat held through the reset accepted in cycle %0d, expected %0d",
                          lane_watch ? 0 : lane_watch_seen, open_edge));
        lane_watch = 1'b0;
        note($sformatf("lane beat held through the reset accepted in cycle %0d", lane_watch_seen));
      end
      check_register_reset();
      apply_config(pre, 1'b1);
      first_slot = cycle + CONFIG_GAP;
      post.schedule(first_slot);
    end else begin
      // Geometry read issued in the datapath reset, which waits for the table
      // port until the datapath is out of reset
      if (!dp_edges) begin
        table_addr = 0;
        foreach (shadow[a]) if (a >= REG_GEO && table_addr == 0) table_addr = a;
        require(table_addr != 0, "write the geometry table");
        table_done = table_addr == 0;
        if (table_addr != 0)
          fork
            begin
              apb.allow_wait = 1'b1;
              apb.read(table_addr, table_data);
              apb.allow_wait = 1'b0;
              table_done = 1'b1;
            end
          join_none
      end

      // Lane beats on the port from the first cycle with rst_n high
      offset = EVENT_PERIOD;
      foreach (post.frames[i]) begin
        if (post.frames[i].event_index != 0) continue;
        for (int j = 0; j < post.frames[i].idle.size(); j++)
          if (!post.frames[i].idle[j]) begin
            if (post.frames[i].skew + j < offset) offset = post.frames[i].skew + j;
            j = post.frames[i].idle.size();
          end
      end
      first_slot = release_edge - offset;
      wait_until(release_edge - 1);
      post.schedule(first_slot);
      if (!held_beat) begin
        lane_watch = 1'b1;
        lane_watch_from = release_edge;
      end
      wait_until(release_edge);
      rst_n = 1'b1;
      wait_until(open_edge + 1);
      drain_logs();
      if (lane_watch || lane_watch_seen != open_edge)
        error($sformatf("first lane beat after rst_n rose accepted in cycle %0d, expected %0d",
                        lane_watch ? 0 : lane_watch_seen, open_edge));
      lane_watch = 1'b0;

      while (!table_done && !verdict_done) @(negedge clk);
      if (table_addr != 0) begin
        if (table_data !== shadow[table_addr])
          error($sformatf("%s reads 0x%08h across the datapath reset, expected 0x%08h",
                          reg_info(table_addr).name, table_data, shadow[table_addr]));
        if (dp_edges) begin
          note($sformatf("geometry read set up as rst_n rose completed in cycle %0d",
                         apb.done_cycle));
          // It waits for the datapath, then at most one slot for its bank
          if (apb.done_cycle < open_edge || apb.done_cycle > open_edge + EVENT_PERIOD)
            error($sformatf("geometry read set up as rst_n rose ended in cycle %0d, not %0d to %0d",
                            apb.done_cycle, open_edge, open_edge + EVENT_PERIOD));
        end else if (apb.done_cycle <= open_edge)
          error($sformatf("geometry read in the datapath reset completed in cycle %0d, before %0d",
                          apb.done_cycle, open_edge + 1));
      end
    end

    wait_traffic_end(post, first_slot);
    sb.finish_phase();
    apply_exact_counts();
    check_outcome();
    end_checks();

    // Abort trailers: one for a frame that the reset cut, none when both
    // inputs were low together
    if (stall) begin
      aborts_due = both_low ? 0 : 1;
      if (sb.aborts != aborts_due)
        error($sformatf("%0d abort trailers after the reset, expected %0d", sb.aborts, aborts_due));
    end
  endtask

  // REGISTER CASE
  int unsigned unmapped_probe[] = '{
      'h030,
      'h03C,
      'h04C,
      'h078,
      'h07C,
      REG_LANE_ERR_CNT + 4 * N_LANE,
      'h0FC,
      REG_LAYER + 'h14,
      REG_LAYER + 5 * LAYER_STRIDE + 'h1C,
      REG_LAYER + N_LAYER * LAYER_STRIDE,
      REG_INV_DR + 4 * N_PAIR,
      REG_VTX_MIN_SUM + 4,
      REG_VTX_WEIGHT - 4,
      REG_VTX_WEIGHT + 4 * VTX_WEIGHT_WORDS,
      'hFFC,
      REG_MS + 4 * N_MS,
      'h3FFC,
      REG_GEO + 'hC,
      REG_GEO + 16 * (N_GEO - 1) + 'hC
  };

  task automatic run_apb_regs();
    stimulus stim;
    out_frame frames[$];
    logic [31:0] status;
    logic [31:0] data;
    reg_info_t info;
    int lowest;
    int gap;
    longint unsigned window_end;
    stim = new;
    if (!load_phase(stim_path, exp_path, stim, frames)) return;
    exact_loaded = load_counts(counts_path);
    if (exact_case(case_name)) require(exact_loaded, "come with the model's exact counts");
    watchdog_limit = cycle + run_length(stim) + 20000;

    // Reset values, and every other low address refused
    for (int unsigned addr = 0; addr < REG_MS; addr += 4) begin
      info = reg_info(addr);
      if (info.access == ACCESS_NONE) apb.read(addr, data, 1'b1);
      else reg_expect(addr, info.reset_value & info.read_mask);
    end

    // Refused accesses leave the registers unchanged
    reg_write(REG_ID, 32'h0);
    reg_write(REG_SLOT_STATUS, 32'hF1);
    reg_write(REG_EVENT_CNT, 32'h5);
    reg_write(REG_LANE_ERR_CNT + 4 * (N_LANE - 1), 32'h5);
    reg_write(REG_HT_THRESH + 1, 32'h3);
    apb.read(REG_HT_THRESH + 2, data, 1'b1);
    foreach (unmapped_probe[i]) begin
      reg_write(unmapped_probe[i], 32'h1);
      apb.read(unmapped_probe[i], data, 1'b1);
    end
    reg_write(REG_HT_KR, 32'h1234, 4'b0111);
    reg_write(REG_HT_KR, 32'h1234, 4'b1110);
    reg_write(REG_HT_KR, 32'h1234, 4'b0000);
    reg_write(REG_HT_THRESH, 0);
    reg_write(REG_HT_THRESH, N_LAYER + 1);
    reg_write(REG_MIN_LAYERS, 0);
    reg_write(REG_MIN_LAYERS, 1);
    reg_write(REG_MIN_LAYERS, N_LAYER + 1);
    check_readback();
    reg_expect(REG_ID, ID_VALUE);

    // Legal edges and reserved bits
    reg_write(REG_HT_THRESH, 1);
    reg_write(REG_HT_THRESH, N_LAYER);
    reg_write(REG_MIN_LAYERS, 2);
    reg_write(REG_MIN_LAYERS, N_LAYER);
    reg_write(REG_HT_KR, 32'hFFFF_FFFF);
    reg_write(REG_CHI2_CUT, 32'hFFFF_FFFF);
    reg_write(REG_LAYER + 2 * LAYER_STRIDE + LAYER_BEND_WIN, 32'hFFFF_FFFF);
    reg_write(REG_BANK_OWNER1, 32'h0123_4567);
    reg_write(REG_CTRL, ~(32'h1 << CTRL_EN_BIT));
    reg_write(REG_STATUS, 32'hFFFF_FFFF);
    check_readback();
    reg_expect(REG_STATUS, 32'h0);
    reg_write(REG_HT_THRESH, 5);
    reg_write(REG_MIN_LAYERS, 4);
    reserved_bit_writes();

    // Traffic with a relock in a gap of empty slots, which leaves the output
    // as the model gives it
    gap = -1;
    for (int i = 0; i + 1 < stim.slot.size() && gap < 0; i++)
      if (stim.slot[i+1] - stim.slot[i] > 1) gap = i;
    require(gap >= 0, "leave a gap of empty slots");
    apply_config(stim, 1'b0);
    sb.start_phase(frames);
    first_slot = cycle + CONFIG_GAP;
    stim.schedule(first_slot);
    if (gap >= 0) begin
      while (!verdict_done && timer.windows.size() <= gap) @(negedge clk);
      window_end = timer.windows[gap].window_end();
      // The tag is that of the last event whose lane status is final, at
      // S + L_IN + T_CLOSE, and SLOT_STATUS may trail the lanes by 4 cycles.
      wait_until(window_end + 1 + SLOT_STATUS_SETTLE);
      reg_expect(REG_SLOT_STATUS, 32'h1 | (32'(gap) % 16) << SLOT_TAG_LSB, " inside traffic");
      reg_write(REG_CTRL, (32'h1 << CTRL_EN_BIT) | (32'h1 << CTRL_RELOCK_BIT));
      wait_until(cycle + 4);
      reg_expect(REG_SLOT_STATUS, (32'(gap) % 16) << SLOT_TAG_LSB, " after CTRL.RELOCK");
      if (cycle >= window_end + 2 * EVENT_PERIOD)
        error("bench: relock check ran into the next event");
    end
    if (case_name == "apb_back_to_back") mixed_transfers(traffic_end(stim, first_slot));
    wait_traffic_end(stim, first_slot);
    sb.finish_phase();
    apply_exact_counts();
    end_checks();

    // STATUS write-one-to-clear and irq
    apb.read(REG_STATUS, status);
    if (status == 0) begin
      error("stimulus of apb_regs set no STATUS bit");
      return;
    end
    lowest = 0;
    while (!status[lowest]) lowest++;
    reg_write(REG_IRQ_EN, 32'h1 << lowest);
    check_irq(1'b1);
    reg_write(REG_STATUS, 32'h0);
    reg_expect(REG_STATUS, status, " after writing 0");
    reg_write(REG_STATUS, 32'h1 << lowest);
    status[lowest] = 1'b0;
    reg_expect(REG_STATUS, status, " after clearing one bit");
    check_irq(1'b0);
    reg_write(REG_IRQ_EN, STATUS_MASK);
    check_irq(status != 0);
    reg_write(REG_STATUS, 32'hFFFF_FFFF);
    reg_expect(REG_STATUS, 32'h0, " after clearing all bits");
    check_irq(1'b0);
    reg_write(REG_IRQ_EN, 32'h0);

    // Counter clear
    reg_write(REG_CTRL, (32'h1 << CTRL_EN_BIT) | (32'h1 << CTRL_CNT_CLR_BIT));
    reg_expect(REG_CTRL, 32'h1);
    check_counters();
  endtask


  // Reserved bits set in every read-write register, with each ranged field at
  // its highest legal value, and in table words. Geometry entry N_GEO - 2
  // commits the word 1 staged for the entry before it. The registers get
  // their values back afterwards, and the stimulus rewrites both tables.
  task automatic reserved_bit_writes();
    logic [31:0] kept[int unsigned];
    logic [31:0] data;
    reg_info_t info;
    int unsigned last_ms;
    for (int unsigned addr = 0; addr < REG_MS; addr += 4) begin
      info = reg_info(addr);
      if (info.access != ACCESS_RW || addr == REG_CTRL) continue;
      kept[addr] = expected_value(addr);
      data = '1;
      if (info.field_mask != 0) data = ~info.field_mask | (32'(info.legal_high) & info.field_mask);
      reg_write(addr, data);
    end

    // Tables
    last_ms = REG_MS + MS_LAYER_BYTES * (N_LAYER - 1) + 8 * (N_COL - 1);
    reg_write(last_ms, 32'hFFFF_FFFF);
    reg_write(last_ms + 4, 32'hFFFF_FFFF);
    for (int word = 0; word < GEO_WORDS; word++) reg_write(REG_GEO + 4 * word, 32'hFFFF_FFFF);
    reg_write(REG_GEO + 16 * (N_GEO / 2), 32'h0);
    reg_write(REG_GEO + 16 * (N_GEO / 2) + 4, 32'h4000_0000);
    reg_write(REG_GEO + 16 * (N_GEO / 2) + 8, 32'h0);
    reg_write(REG_GEO + 16 * (N_GEO - 3), 32'hFFFF_FFFF);
    reg_write(REG_GEO + 16 * (N_GEO - 3) + 4, 32'hFFFF_FFFF);
    reg_write(REG_GEO + 16 * (N_GEO - 3) + 8, 32'hFFFF_FFFF);
    reg_write(REG_GEO + 16 * (N_GEO - 2), 32'h1234_5678);
    reg_write(REG_GEO + 16 * (N_GEO - 2) + 8, 32'h9ABC_DEF0);
    check_readback();

    foreach (kept[addr]) reg_write(addr, kept[addr]);
  endtask

  // BACK-TO-BACK MIX
  // Reads and rewrites of every region in random order while events flow,
  // each transfer straight after the previous one. A rewrite stores the value
  // already held, so the output stays as the model gives it. Counters and
  // STATUS only grow here, and end_checks compares them with the model.
  task automatic mixed_transfers(longint unsigned end_cycle);
    int unsigned fixed[$];
    int unsigned scatter[$];
    int unsigned entries[$];
    int unsigned counters[$];
    logic [31:0] count_seen[int unsigned];
    logic [31:0] status_seen;
    logic [31:0] data;
    int unsigned addr;
    int unsigned base;
    int kind;
    int done[8];
    int table_waits;
    for (addr = 0; addr < REG_MS; addr += 4) begin
      if (reg_info(addr).access == ACCESS_RW && addr != REG_CTRL) fixed.push_back(addr);
      if (reg_info(addr).access == ACCESS_RO && addr != REG_ID && addr != REG_SLOT_STATUS)
        counters.push_back(addr);
    end
    foreach (shadow[a]) begin
      if (a >= REG_MS && a < REG_GEO) scatter.push_back(a);
      if (a >= REG_GEO && (a - REG_GEO) % 16 == 0) entries.push_back(a);
    end
    require(scatter.size() != 0 && entries.size() != 0, "write both tables");
    if (scatter.size() == 0 || entries.size() == 0) return;
    done = '{default: 0};
    table_waits = 0;
    status_seen = '0;
    while (cycle < end_cycle && !verdict_done) begin
      kind = $urandom_range(0, 7);
      case (kind)
        0: begin
          addr = fixed[$urandom_range(0, fixed.size() - 1)];
          reg_expect(addr, expected_value(addr), " between back-to-back transfers");
        end
        1: begin
          addr = fixed[$urandom_range(0, fixed.size() - 1)];
          reg_write(addr, expected_value(addr));
        end
        2: begin
          addr = scatter[$urandom_range(0, scatter.size() - 1)];
          reg_expect(addr, shadow[addr], " between back-to-back transfers");
        end
        3: begin
          addr = scatter[$urandom_range(0, scatter.size() - 1)];
          reg_write(addr, shadow[addr]);
        end
        4: begin
          addr = entries[$urandom_range(0, entries.size() - 1)] + 4 * $urandom_range(0, 2);
          reg_expect(addr, shadow[addr], " between back-to-back transfers");
          if (apb.waited != 0) table_waits++;
        end
        5: begin
          base = entries[$urandom_range(0, entries.size() - 1)];
          for (int word = 0; word < GEO_WORDS; word++) reg_write(base + 4 * word, shadow[base+4*word]);
          if (apb.waited != 0) table_waits++;
        end
        6: begin
          addr = counters[$urandom_range(0, counters.size() - 1)];
          apb.read(addr, data);
          if (count_seen.exists(addr) && data < count_seen[addr])
            error($sformatf("%s reads %0d after %0d", counter_name(addr), data, count_seen[addr]));
          count_seen[addr] = data;
        end
        default: begin
          case ($urandom_range(0, 3))
            0: apb.read(unmapped_probe[$urandom_range(0, unmapped_probe.size() - 1)], data, 1'b1);
            1: reg_write(REG_ID, 32'h0);
            2: reg_expect(REG_ID, ID_VALUE);
            default: begin
              apb.read(REG_STATUS, data);
              if ((status_seen & ~data) != 0)
                error($sformatf("STATUS reads 0x%08h after 0x%08h", data, status_seen));
              status_seen = data;
            end
          endcase
        end
      endcase
      done[kind]++;
    end
    note($sformatf("back-to-back mix: %0d operations, %0d table accesses waited",
                   done.sum(), table_waits));
    foreach (done[i]) require(done[i] != 0, $sformatf("run back-to-back transfers of kind %0d", i));
    require(table_waits != 0, "make a back-to-back table access wait");
  endtask

  task automatic check_irq(bit value);
    longint unsigned written;
    written = apb.done_cycle;
    wait_until(written + IRQ_DELAY);
    if (irq !== value) error($sformatf("irq %0d two cycles after a register write, expected %0d",
                                       irq, value));
  endtask

  // VERTEX CASES
  localparam integer VTX_TRUNC_STALL = 16;  // tready low inside a frame of many tracks
  localparam integer VTX_HELD_SLOTS = 5;  // slots of tready low behind one frame
  localparam integer VTX_CUT_EVENT = 10;  // event whose open frame the reset cuts
  localparam integer VTX_CUT_FILL = L_IN + T_VTX_EV + 7;  // L0 after S, histogram being filled
  localparam integer VTX_CUT_WAIT = D_VTX - 4;  // L0 after S, trailer waiting for S + D_VTX
  localparam integer VTX_CUT_TRACKS = 2;
  localparam integer VTX_FULL_RATE_EVENTS = 200;

  function automatic bit vertex_stim_case(string name);
    string names[] = '{
        "vtx_lone_bin",
        "vtx_two_bins",
        "vtx_range_ends_4",
        "vtx_range_ends_6",
        "vtx_equal_windows",
        "vtx_sat",
        "vtx_zero_weights",
        "vtx_one_bin_24",
        "vtx_shift_4",
        "vtx_shift_5",
        "vtx_shift_6",
        "vtx_shift_7",
        "vtx_shift_8",
        "vtx_trunc",
        "vtx_stalled",
        "vtx_after_drop",
        "vtx_full_rate",
        "vtx_sample",
        "vtx_regs"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit vertex_reset_case(string name);
    return name == "vtx_reset_fill" || name == "vtx_reset_wait";
  endfunction

  // Cases that come with the model's exact counts
  function automatic bit vertex_case(string name);
    return vertex_stim_case(name) || vertex_reset_case(name) || name == "vtx_reset_apb";
  endfunction

  function automatic int vertex_frames(ref out_frame frames[$], input bit valid,
                                       input int min_tracks = 1);
    int count = 0;
    foreach (frames[i])
      if (frames[i].trailer[TRAIL_VTX_VALID_BIT] == valid && frames[i].n_tracks() >= min_tracks)
        count++;
    return count;
  endfunction

  function automatic int sat_frames(ref out_frame frames[$]);
    int count = 0;
    foreach (frames[i]) if (frames[i].header[HEAD_SAT_BIT]) count++;
    return count;
  endfunction

  function automatic void check_vertex_intent(ref out_frame frames[$]);
    int count = 0;
    if (!vertex_stim_case(case_name)) return;
    case (case_name)
      "vtx_lone_bin": begin
        foreach (frames[i])
          if (frames[i].n_tracks() == 1 && frames[i].trailer[TRAIL_VTX_MASK_LSB]) count++;
        require(count >= 8 && count == vertex_frames(frames, 1'b1),
                "give eight lone tracks, each in its own vertex mask");
      end
      "vtx_two_bins", "vtx_equal_windows":
      require(vertex_frames(frames, 1'b1, 2) == frames.size() && frames.size() >= 6,
              "give a vertex with two or more tracks in every event");
      "vtx_range_ends_4", "vtx_range_ends_6":
      require(vertex_frames(frames, 1'b1) >= 4 && vertex_frames(frames, 1'b0) >= 2,
              "give vertices at the range ends and lone tracks outside it");
      "vtx_sat":
      require(sat_frames(frames) == frames.size() && vertex_frames(frames, 1'b1) == frames.size(),
              "send a saturated track beside a vertex in every event");
      "vtx_zero_weights":
      require(vertex_frames(frames, 1'b0) == frames.size() && count_tracks(frames) != 0,
              "send tracks with no vertex");
      "vtx_one_bin_24": begin
        foreach (frames[i])
          if (frames[i].n_tracks() == N_TRACK
              && frames[i].trailer[TRAIL_VTX_SUM_LSB+:VTX_SUM_W] == VTX_SUM_MAX
              && frames[i].trailer[TRAIL_VTX_MASK_LSB+:OTRL_VTX_MASK_W] == '1)
            count++;
        require(count != 0, "put 24 tracks of weight 255 in one bin");
      end
      "vtx_full_rate", "vtx_sample":
      require(frames.size() >= VTX_FULL_RATE_EVENTS && vertex_frames(frames, 1'b1) != 0,
              "send vertices at full rate");
      default:
      require(vertex_frames(frames, 1'b1) * 2 >= frames.size(), "give a vertex in half the events");
    endcase
  endfunction

  function automatic void check_vertex_outcome();
    if (!vertex_stim_case(case_name)) return;
    if (case_name == "vtx_trunc" && (sb.frames_truncated == 0 || sb.cut_mask_bits == 0))
      error($sformatf("%0d frames truncated, %0d cut tracks in a vertex mask, expected both",
                      sb.frames_truncated, sb.cut_mask_bits));
    if (case_name == "vtx_stalled"
        && (sb.frames_dropped != 0 || sb.worst_trailer_wait < 2 * EVENT_PERIOD))
      error($sformatf("%0d events dropped, longest trailer wait %0d cycles, expected none and two slots",
                      sb.frames_dropped, sb.worst_trailer_wait));
    if (case_name == "vtx_after_drop" && sb.frames_dropped == 0) error("no event dropped whole");
    if ((case_name == "vtx_full_rate" || case_name == "vtx_sample")
        && (sb.frames_dropped != 0 || sb.frames_truncated != 0))
      error($sformatf("%0d events dropped, %0d frames truncated at full rate", sb.frames_dropped,
                      sb.frames_truncated));
    if (sb.trailer_checks != sb.frames_received)
      error($sformatf("trailer timing checked for %0d of %0d frames", sb.trailer_checks,
                      sb.frames_received));
  endfunction

  // Writes outside each legal range are refused and leave the value, then
  // the range ends and reserved bits are written, and the reset values are
  // put back before the case's own configuration.
  task automatic vertex_register_checks();
    int unsigned scalars[] = '{REG_VTX_BIN_SHIFT, REG_VTX_MIN_LAYERS, REG_VTX_WIN, REG_VTX_MIN_SUM};
    reg_write(REG_VTX_BIN_SHIFT, VTX_SHIFT_MIN - 1);
    reg_write(REG_VTX_BIN_SHIFT, VTX_SHIFT_MAX + 1);
    reg_write(REG_VTX_BIN_SHIFT, 32'h0);
    reg_write(REG_VTX_BIN_SHIFT, 32'hF);
    reg_write(REG_VTX_MIN_LAYERS, 32'h0);
    reg_write(REG_VTX_MIN_LAYERS, 32'h1);
    reg_write(REG_VTX_MIN_LAYERS, N_LAYER + 1);
    reg_write(REG_VTX_MIN_SUM, 32'h0);
    reg_write(REG_VTX_MIN_SUM, VTX_SUM_MAX + 1);
    reg_write(REG_VTX_MIN_SUM, (1 << VTX_SUM_W) - 1);
    reg_write(REG_VTX_MIN_SUM, 32'hFFFF_E000);
    reg_write(REG_VTX_CNT, 32'h1);
    reg_write(REG_VTX_WEIGHT + 1, 32'h1);
    reg_write(REG_VTX_WEIGHT, 32'h0101_0101, 4'b0111);
    check_readback();
    reg_write(REG_VTX_BIN_SHIFT, 32'hFFFF_FFF0 | VTX_SHIFT_MIN);
    reg_write(REG_VTX_MIN_LAYERS, 32'h2);
    reg_write(REG_VTX_MIN_SUM, 32'hFFFF_E001);
    reg_write(REG_VTX_WIN, 32'hFFFF_FFFF);
    reg_write(REG_VTX_WEIGHT + 4 * (VTX_WEIGHT_WORDS - 1), 32'hFFFF_FFFF);
    check_readback();
    reg_write(REG_VTX_BIN_SHIFT, VTX_SHIFT_MAX);
    reg_write(REG_VTX_MIN_LAYERS, N_LAYER);
    reg_write(REG_VTX_MIN_SUM, VTX_SUM_MAX);
    reg_write(REG_VTX_WIN, 32'h0);
    check_readback();
    foreach (scalars[i]) reg_write(scalars[i], reg_info(scalars[i]).reset_value);
    for (int j = 0; j < VTX_WEIGHT_WORDS; j++)
      reg_write(REG_VTX_WEIGHT + 4 * j, reg_info(REG_VTX_WEIGHT + 4 * j).reset_value);
    check_readback();
  endtask

  // rst_n leaves the registers and VTX_CNT as they were, from the first
  // transfer after it on
  task automatic vertex_reads_after_rst_n(longint unsigned release_edge);
    logic [31:0] data;
    apb.read(REG_VTX_CNT, data);
    note($sformatf("VTX_CNT read as rst_n rose (cycle %0d): %0d, expected %0d to %0d",
                   release_edge, data, sb.count_min[REG_VTX_CNT], sb.count_max[REG_VTX_CNT]));
    if (data < sb.count_min[REG_VTX_CNT] || data > sb.count_max[REG_VTX_CNT])
      error($sformatf("VTX_CNT reads %0d as rst_n rises, expected %0d to %0d", data,
                      sb.count_min[REG_VTX_CNT], sb.count_max[REG_VTX_CNT]));
    reg_expect(REG_VTX_BIN_SHIFT, expected_value(REG_VTX_BIN_SHIFT), " after rst_n");
    reg_expect(REG_VTX_WEIGHT, expected_value(REG_VTX_WEIGHT), " after rst_n");
  endtask

  // TWO RUNS
  // The first stimulus, then with no event in flight the registers of the
  // second one, which differ in the vertex weights, and its events. The
  // first run holds a multiple of 16 events, so that the tags of the second
  // run start from 0 as in the model's run of it.
  task automatic run_two_runs();
    stimulus first;
    stimulus second;
    out_frame first_frames[$];
    out_frame second_frames[$];
    logic [31:0] status;
    longint unsigned first_list_full;
    longint unsigned first_fit_drop;
    bit first_kf_sat;
    first = new;
    second = new;
    if (!load_phase(stim_path, exp_path, first, first_frames)) return;
    if (!load_phase(post_stim_path, post_exp_path, second, second_frames)) return;
    exact_loaded = load_counts(counts_path);
    require(exact_loaded, "come with the model's counts of the first run");
    require(first_frames.size() % 16 == 0 && first_frames.size() != 0,
            "hold a multiple of 16 events in the first run");
    require(first.write_addr.size() == second.write_addr.size()
            && first.write_data != second.write_data, "change the configuration between runs");
    watchdog_limit = cycle + run_length(first) + run_length(second) + 100 * second.write_addr.size();
    apply_config(first, 1'b0);
    sb.start_phase(first_frames);
    first_slot = cycle + CONFIG_GAP;
    first.schedule(first_slot);
    wait_traffic_end(first, first_slot);
    sb.finish_phase();
    apply_exact_counts();
    check_counters();
    check_status(status);
    check_readback();

    // Second run, the slot timer unlocked by CTRL.EN at 0
    apply_config(second, 1'b1);
    timer.reset();
    sb.start_phase(second_frames);
    first_slot = cycle + CONFIG_GAP;
    second.schedule(first_slot);
    wait_traffic_end(second, first_slot);
    sb.finish_phase();
    if (sb.vertices == 0) error("no vertex in either run");

    // No reset between the runs, so the counters and STATUS hold both
    first_list_full = exact_list_full;
    first_fit_drop = exact_fit_drop;
    first_kf_sat = exact_kf_sat;
    if (exact_loaded) begin
      exact_loaded = load_counts(post_counts_path);
      require(exact_loaded, "come with the model's counts of the second run");
    end
    exact_list_full += first_list_full;
    exact_fit_drop += first_fit_drop;
    exact_kf_sat |= first_kf_sat;
    apply_exact_counts();
    end_checks();
  endtask

  // CASE SELECTION
  function automatic bit stim_case(string name);
    string names[] = '{
        "empty_event",
        "single_muon",
        "multi_muon",
        "full_rate",
        "fit_accuracy",
        "back_to_back",
        "mixed_layers_stall",
        "lane_id_mismatch",
        "lane_id_tie",
        "skew8",
        "skew9",
        "crc_error",
        "cand_cap",
        "geo_banks",
        "record_fifo_stall",
        "random_init",
        "overlap_stubs",
        "equal_qpt_pair",
        "phi_edge",
        "qpt_edges",
        "missing_lane_phase",
        "late_lane_50",
        "long_stall",
        "qpt_tie",
        "readout_cap_at",
        "readout_cap_over",
        "list_cap_at",
        "list_cap_over",
        "track_cap_at",
        "track_cap_over",
        "fit_full_load",
        "fit_full_load_stall",
        "en_traffic",
        "relock_traffic",
        "kf_sat_unselected",
        "overlong_frame",
        "small_full_load",
        "small_fit_load",
        "lane_errors",
        "kf_saturation",
        "en_stub_window",
        "fit_load_phases",
        "next_event_fits",
        "list_full",
        "kf_sat_phi_edge",
        "kf_sat_cot_edge",
        "lane_second_header",
        "lane_reserved_bits",
        "slot_unlock",
        "relock_edge",
        "relock_edge_skew",
        "drop_run_255",
        "drop_run_256"
    };
    if (field_sat_case(name) || vertex_stim_case(name) || bend_win_case(name)) return 1'b1;
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string without_hex(string path);
    if (path.len() > 4 && path.substr(path.len() - 4, path.len() - 1) == ".hex")
      return path.substr(0, path.len() - 5);
    return path;
  endfunction

  task automatic run_case();
    string base;
    if (!$value$plusargs("case=%s", case_name)) begin
      case_name = "unnamed";
      error("no +case=<name> given");
      return;
    end
    if (case_name == "apb_back_to_back") apb.gap_cycles = 0;
    if (case_name == "lane_reserved_bits") apb.vary_prot = 1'b1;
    if (!$value$plusargs("stim=%s", stim_path)) stim_path = "";
    base = without_hex(stim_path);
    if (!$value$plusargs("exp=%s", exp_path)) exp_path = {base, ".exp"};
    if (!$value$plusargs("out=%s", out_path)) out_path = {base, "_tracks.out"};
    if (!$value$plusargs("stim2=%s", post_stim_path)) post_stim_path = {base, "_post.hex"};
    if (!$value$plusargs("exp2=%s", post_exp_path)) post_exp_path = {base, "_post.exp"};
    if (!$value$plusargs("counts=%s", counts_path)) counts_path = {base, ".cnt"};
    if (!$value$plusargs("counts2=%s", post_counts_path)) post_counts_path = {base, "_post.cnt"};
    if (!$value$plusargs("event_counts=%s", event_counts_path))
      event_counts_path = {base, "_events.cnt"};
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 200000;
    if (!stim_case(case_name) && case_name != "apb_regs" && case_name != "apb_back_to_back"
        && case_name != "reset_dp"
        && case_name != "reset_mid_frame" && case_name != "reset_apb"
        && case_name != "reset_apb_edges" && case_name != "reset_apb_write"
        && case_name != "reset_both" && case_name != "reset_dp_edges"
        && case_name != "reset_apb_mid_frame" && case_name != "reset_both_edges"
        && case_name != "reset_overlap" && case_name != "reset_dp_then_apb"
        && case_name != "vtx_reset_apb" && case_name != "vtx_weights_runs"
        && !reset_rule_case(case_name)) begin
      error($sformatf("unknown case %s", case_name));
      return;
    end
    if (stim_path == "") begin
      error($sformatf("case %s needs +stim=<file>", case_name));
      return;
    end
    sink.open(out_path);
    note($sformatf("case %s, stimulus %s, expected %s, received %s", case_name, stim_path,
                   exp_path, out_path));

    power_up();
    if (case_name == "apb_regs" || case_name == "apb_back_to_back") run_apb_regs();
    else if (case_name == "reset_dp") run_reset(RESET_DATAPATH);
    else if (case_name == "reset_mid_frame") run_reset(RESET_MID_FRAME);
    else if (case_name == "reset_apb") run_reset(RESET_REGISTERS);
    else if (case_name == "reset_apb_edges") run_reset(RESET_REGISTERS);
    else if (case_name == "reset_apb_write") run_reset(RESET_REGISTERS);
    else if (case_name == "reset_both") run_reset(RESET_BOTH);
    else if (case_name == "reset_dp_edges") run_reset(RESET_MID_FRAME);
    else if (case_name == "reset_apb_mid_frame") run_reset(RESET_REGISTERS);
    else if (case_name == "reset_both_edges") run_reset(RESET_BOTH);
    else if (case_name == "reset_overlap") run_reset(RESET_OVERLAP);
    else if (case_name == "reset_dp_then_apb") run_reset(RESET_SEQUENCE);
    else if (case_name == "vtx_reset_apb") run_reset(RESET_REGISTERS);
    else if (case_name == "vtx_weights_runs") run_two_runs();
    else if (reset_rule_case(case_name)) run_reset_rules();
    else run_stim_case();
  endtask

  // RESET CLOSE AND ABORT TRAILER
  // L0 is the first edge that samples a reset input low while both were high
  // at the edge before, and E2 the second edge after the first edge that
  // samples both high again. Both streams are closed from L0 to E2, and an
  // abort trailer owed is on the port from E2 + 1.
  localparam integer ABORT_DELAY = 1;  // E2 to the first edge with the abort trailer on the port

  longint unsigned close_edge;  // L0 of the latest reset
  longint unsigned reopen_edge;  // E2 of the latest reset
  bit closing;  // from L0 to E2
  bit abort_checked;
  bit [1:0] close_fault;

  function automatic void close_rule(int index, bit violated, string message);
    if (violated && !close_fault[index]) error(message);
    close_fault[index] = violated;
  endfunction

  always @(posedge clk) begin
    if (bench_reset) begin
      closing = 1'b0;
      close_edge = 0;
      reopen_edge = 0;
      abort_checked = 1'b1;
      close_fault = '0;
    end else begin
      if (!(rst_n && presetn) && both_history[0] && !closing) begin
        closing = 1'b1;
        close_edge = cycle;
      end
      if (closing && rst_n && presetn && both_history[0] && both_history[1]) begin
        closing = 1'b0;
        reopen_edge = cycle;
        abort_checked = 1'b0;
      end
      if (closing) begin
        close_rule(0, s_axis_tready != '0,
                   $sformatf("s_axis_tready %03h at edge L0 + %0d, in reset", s_axis_tready,
                             cycle - close_edge));
        close_rule(1, m_axis_tvalid,
                   $sformatf("m_axis_tvalid high at edge L0 + %0d, in reset", cycle - close_edge));
      end

      if (!closing && !abort_checked && cycle >= reopen_edge + ABORT_DELAY) begin
        abort_checked = 1'b1;
        if (sb.abort_pending
            && !(m_axis_tvalid && m_axis_tuser == OBEAT_TRAILER && m_axis_tlast
                 && m_axis_tdata == OUT_DATA_W'(1) << TRAIL_ABORT_BIT))
          error($sformatf("no abort trailer on m_axis at edge E2 + %0d (%0d)", ABORT_DELAY, cycle));
      end
      if (!closing && !abort_checked && m_axis_tvalid)
        error($sformatf("m_axis_tvalid high at edge E2 + %0d, before the abort trailer is due",
                        cycle - reopen_edge));
    end
  end

  // RESET RULE CASES
  // rst_n alone at an edge placed against the slot start S of one event of
  // the first stimulus, then the second stimulus from the first cycle with
  // rst_n high and tready high from that cycle on. In reset_apb_dropped and
  // reset_both_dropped presetn falls instead, alone or with rst_n, and the
  // second stimulus follows the configuration written after it.
  localparam integer COUNT_EVENT = 12;  // reset_dp_counts*, reset_dp_overflow*,
                                        // reset_dp_track_ovf*, reset_dp_kf_sat* and
                                        // reset_dp_late_drop* cut this event
  localparam integer DROPS_BEFORE = 3;  // events dropped whole before the reset
  localparam integer CLOSE_OFFSET = 0;  // reset_dp_close, edges after S

  function automatic bit reset_rule_case(string name);
    return name == "reset_dp_counts" || name == "reset_dp_counts_before"
        || name == "reset_dp_counts_stubs" || name == "reset_dp_dropped"
        || name == "reset_dp_dropped_before" || name == "reset_dp_close"
        || flag_cut_case(name) || late_drop_case(name) || name == "reset_apb_dropped"
        || name == "reset_both_dropped" || vertex_reset_case(name);
  endfunction

  function automatic bit overflow_case(string name);
    return name == "reset_dp_overflow" || name == "reset_dp_overflow_before"
        || name == "reset_dp_overflow_start";
  endfunction

  function automatic bit track_ovf_case(string name);
    return name == "reset_dp_track_ovf" || name == "reset_dp_track_ovf_before"
        || name == "reset_dp_track_ovf_start";
  endfunction

  function automatic bit kf_sat_case(string name);
    return name == "reset_dp_kf_sat" || name == "reset_dp_kf_sat_before"
        || name == "reset_dp_kf_sat_start";
  endfunction

  // One flagged event cut at S + D_OUT, one edge earlier or at S
  function automatic bit flag_cut_case(string name);
    return overflow_case(name) || track_ovf_case(name) || kf_sat_case(name);
  endfunction

  function automatic bit has_suffix(string name, string suffix);
    return name.len() >= suffix.len()
        && name.substr(name.len() - suffix.len(), name.len() - 1) == suffix;
  endfunction

  function automatic bit late_drop_case(string name);
    return name == "reset_dp_late_drop" || name == "reset_dp_late_drop_before";
  endfunction

  function automatic bit flagged(out_frame frame);
    return frame.header[HEAD_CAND_OVF_BIT] || frame.header[HEAD_LIST_FULL_BIT]
        || frame.header[HEAD_FIT_DROP_BIT];
  endfunction

  task automatic wait_window(int index);
    while (!verdict_done && timer.windows.size() <= index) @(negedge clk);
  endtask

  task automatic run_reset_rules();
    stimulus pre;
    stimulus post;
    out_frame pre_frames[$];
    out_frame post_frames[$];
    longint unsigned low_edge;
    longint unsigned release_edge;
    longint unsigned open_edge;
    longint unsigned offset;
    int cut_event;
    int cut_offset;
    int output_next;
    int dropped_before;
    int frames_before;
    int lanes_bad;
    int drops_due;
    bit dropping;
    bit abort_owed;
    bit open_before;
    bit registers;  // presetn falls
    bit both_low;
    int final_event;  // last event whose lane status is final before presetn
    bit cut_sat[$];  // model's KF_SAT of each event of the first stimulus
    bit saturated;
    bit own_flag;
    bit other_flag;
    registers = case_name == "reset_apb_dropped" || case_name == "reset_both_dropped";
    both_low = case_name == "reset_both_dropped";
    dropping = case_name == "reset_dp_dropped" || case_name == "reset_dp_dropped_before"
        || registers;
    drops_due = case_name == "reset_dp_dropped_before" ? DROPS_BEFORE - 1 : DROPS_BEFORE;
    pre = new;
    post = new;
    if (!load_phase(stim_path, exp_path, pre, pre_frames)) return;
    if (!load_phase(post_stim_path, post_exp_path, post, post_frames)) return;
    require(pre.write_addr == post.write_addr && pre.write_data == post.write_data,
            "use the same configuration before and after the reset");
    if (!registers) begin
      cut_loaded = load_counts(counts_path);
      require(cut_loaded, "come with the model's counts of the first stimulus");
    end
    watchdog_limit = cycle + run_length(pre) + run_length(post);
    apply_config(pre, 1'b0);
    sb.start_phase(pre_frames);
    if (cut_loaded)
      require(load_event_counts(event_counts_path, pre_frames),
              "come with the model's counts of each event before the reset");
    cut_sat = sb.event_kf_sat;
    first_slot = cycle + CONFIG_GAP;
    pre.schedule(first_slot);

    // Reset edge
    cut_event = COUNT_EVENT;
    cut_offset = CUT_LANE;
    if (case_name == "reset_dp_counts_before") cut_offset = CUT_LANE - 1;
    if (case_name == "reset_dp_counts_stubs") cut_offset = CUT_STUB_FULL;
    if (flag_cut_case(case_name)) begin
      cut_offset = D_OUT;
      if (has_suffix(case_name, "_before")) cut_offset = D_OUT - 1;
      if (has_suffix(case_name, "_start")) cut_offset = 0;
    end
    if (late_drop_case(case_name))
      cut_offset = case_name == "reset_dp_late_drop_before" ? CUT_STUB_FULL - 1 : CUT_STUB_FULL;
    if (dropping) begin
      // tready low from the header of frame 1 on, so that 16 records are held
      // when event 17 reaches S + 46 and it is dropped with every later one
      while (!verdict_done && !(sb.frame_open && sb.open_index == 1)) @(negedge clk);
      sink_hold = 1'b1;
      cut_event = 1 + RECORD_DEPTH + DROPS_BEFORE - 1;
      cut_offset = case_name == "reset_dp_dropped_before" ? CUT_DROP - 1 : CUT_DROP;
    end
    if (case_name == "reset_dp_close") begin
      // An output beat held for 3 cycles, and at S a beat on every lane
      while (!verdict_done && cycle < traffic_end(pre, first_slot)
             && !(sb.frame_open && sb.next > pre_frames.size() / 2
                  && sb.expected[sb.open_index].n_tracks() >= 2))
        @(negedge clk);
      sink_hold = 1'b1;
      wait_until(cycle + 3);
      cut_event = 0;
      while (!verdict_done
             && (timer.windows.size() <= cut_event
                 || timer.windows[cut_event].slot_start + CLOSE_OFFSET <= cycle)) begin
        if (timer.windows.size() > cut_event) cut_event++;
        else @(negedge clk);
      end
      cut_offset = CLOSE_OFFSET;
    end
    if (vertex_reset_case(case_name)) begin
      cut_event = VTX_CUT_EVENT;
      cut_offset = case_name == "vtx_reset_fill" ? VTX_CUT_FILL : VTX_CUT_WAIT;
    end
    if ($value$plusargs("cut_event=%d", cut_event)) note($sformatf("cut_event %0d", cut_event));
    if ($value$plusargs("cut_offset=%d", cut_offset)) note($sformatf("cut_offset %0d", cut_offset));
    require(cut_event < pre_frames.size(), "hold the event that the reset cuts");
    if (cut_event >= pre_frames.size()) return;
    wait_window(cut_event);
    low_edge = timer.windows[cut_event].slot_start + cut_offset;
    if (low_edge <= cycle) error("bench: reset edge already passed");
    if (registers) begin
      // The read of SLOT_STATUS after presetn shows a kept tag only if the
      // last event closed before the reset has a tag other than 0
      final_event = -1;
      foreach (timer.windows[i])
        if (timer.windows[i].window_end() + 1 + SLOT_STATUS_SETTLE <= low_edge) final_event = i;
      require(final_event >= 0 && TAG_W'(final_event) != 0 && TAG_W'(final_event + 1) != 0,
              "close an event with a tag other than 0 before presetn");
    end

    // Reset pulse
    wait_until(low_edge);
    if (case_name == "reset_dp_close")
      require(s_axis_tvalid == '1 && m_axis_tvalid && !m_axis_tready,
              "present a beat on every lane and on m_axis at L0");
    if (registers) presetn = 1'b0;
    if (!registers || both_low) rst_n = 1'b0;
    lane_flush = '{default: 1'b1};
    note($sformatf("%s low from cycle %0d, S of event %0d + %0d",
                   both_low ? "rst_n and presetn" : choose(registers, "presetn", "rst_n"),
                   low_edge, cut_event, cut_offset));
    wait_until(low_edge + RESET_SYNC_CYCLES);
    drain_logs();
    output_next = sb.next;
    open_before = sb.frame_open;
    abort_owed = open_before && !both_low;
    dropped_before = sb.frames_dropped;
    sb.datapath_reset(low_edge, both_low);
    dropped_before = sb.frames_dropped - dropped_before;
    frames_before = sb.frames_received;
    sb.start_phase(post_frames);
    if (registers) begin
      sb.register_reset();
      timer.enabled = 1'b0;
      forget_registers();
    end
    if (!registers) keep_cut_counts();
    exact_loaded = load_counts(post_counts_path);
    require(exact_loaded, "come with the model's counts after the reset");
    release_edge = low_edge + RESET_CYCLES;
    open_edge = release_edge + RESET_SYNC_CYCLES;
    fork
      begin
        wait_until(release_edge);
        sink_hold = 1'b0;
      end
    join_none

    // What the case is about
    lanes_bad = 0;
    for (int lane = 0; lane < N_LANE; lane++)
      if (pre_frames[cut_event].lane_status(lane) != LSTAT_OK) lanes_bad++;
    if (vertex_reset_case(case_name))
      require(open_before && output_next == cut_event + 1
              && pre_frames[cut_event].n_tracks() >= VTX_CUT_TRACKS,
              $sformatf("cut the open frame of event %0d with %0d or more tracks", cut_event,
                        VTX_CUT_TRACKS));
    if (!dropping && case_name != "reset_dp_close" && !flag_cut_case(case_name)
        && !late_drop_case(case_name) && !vertex_reset_case(case_name)) begin
      require(output_next <= cut_event - 1 && lanes_bad != 0
              && pre_frames[cut_event].header[HEAD_N_STUB_DROP_LSB+:CNT8_W] != 0
              && pre_frames[cut_event-1].header[HEAD_N_STUB_DROP_LSB+:CNT8_W] != 0,
              "cut two events with lane errors and dropped stubs before their frames");
    end
    if (overflow_case(case_name)) begin
      // The cut event alone carries the flags, so the counts are exact at S + D_OUT and at S
      require((cut_offset == 0 ? output_next < cut_event : output_next == cut_event)
              && pre_frames[cut_event].header[HEAD_CAND_OVF_BIT]
              && pre_frames[cut_event].header[HEAD_LIST_FULL_BIT],
              "cut an event with a candidate overflow and a full list before its header");
      foreach (pre_frames[i])
        if (i != cut_event && flagged(pre_frames[i]))
          error($sformatf("bench: event %0d of the first stimulus has a flag", i));
      foreach (post_frames[i])
        if (flagged(post_frames[i]))
          error($sformatf("bench: event %0d after the reset has a flag", i));
    end
    if (track_ovf_case(case_name) || kf_sat_case(case_name)) begin
      // The cut event sets its own flag and nothing else, and no other event
      // sets a flag, so STATUS is exact at S + D_OUT and at S
      foreach (pre_frames[i]) begin
        saturated = pre_frames[i].header[HEAD_SAT_BIT] || (i < cut_sat.size() && cut_sat[i]);
        own_flag = track_ovf_case(case_name) ? pre_frames[i].header[HEAD_TRACK_OVF_BIT]
                                             : saturated;
        other_flag = flagged(pre_frames[i])
            || (track_ovf_case(case_name) ? saturated : pre_frames[i].header[HEAD_TRACK_OVF_BIT]);
        if (i == cut_event)
          require((cut_offset == 0 ? output_next < cut_event : output_next == cut_event)
                  && own_flag && !other_flag,
                  $sformatf("cut an event with %s alone before its header",
                            choose(track_ovf_case(case_name), "TRACK_OVF", "KF_SAT")));
        else if (own_flag || other_flag)
          error($sformatf("bench: event %0d of the first stimulus has a flag", i));
      end
      foreach (post_frames[i])
        if (flagged(post_frames[i]) || post_frames[i].header[HEAD_TRACK_OVF_BIT]
            || post_frames[i].header[HEAD_SAT_BIT])
          error($sformatf("bench: event %0d after the reset has a flag", i));
      if (exact_kf_sat) error("bench: the model's counts after the reset give KF_SAT");
    end
    if (late_drop_case(case_name)) begin
      require(output_next <= cut_event - 1 && lanes_bad == 0
              && pre_frames[cut_event].header[HEAD_N_STUB_DROP_LSB+:CNT8_W] != 0
              && pre_frames[cut_event+1].header[HEAD_N_STUB_DROP_LSB+:CNT8_W] == 0,
              "cut an event with a late stub drop, followed by one without");
    end
    if (dropping)
      require(dropped_before == drops_due && open_before,
              $sformatf("count %0d events dropped whole before the reset (%0d)", drops_due,
                        dropped_before));
    if (case_name == "reset_dp_close") require(abort_owed, "cut an open frame");

    // After presetn the second stimulus follows the configuration
    if (registers) begin
      wait_until(release_edge);
      presetn = 1'b1;
      rst_n = 1'b1;
      wait_until(open_edge + ABORT_DELAY + 1);
      drain_logs();
      if (abort_owed && (sb.aborts != 1 || sb.abort_cycle != open_edge + ABORT_DELAY))
        error($sformatf("%0d abort trailers, the last taken in cycle %0d, expected one in %0d",
                        sb.aborts, sb.abort_cycle, open_edge + ABORT_DELAY));
      if (!abort_owed && sb.aborts != 0) error("abort trailer after both resets fell together");
      check_register_reset();
      apply_config(pre, 1'b1);
      first_slot = cycle + CONFIG_GAP;
      post.schedule(first_slot);
      wait_frames(frames_before + 1);
      drain_logs();
      if (sb.header_dropped != 0)
        error($sformatf("first header after presetn has DROPPED %0d, expected 0",
                        sb.header_dropped));
      note($sformatf("first header after presetn: DROPPED %0d, %0d events dropped before it",
                     sb.header_dropped, dropped_before));
      wait_traffic_end(post, first_slot);
      sb.finish_phase();
      apply_exact_counts();
      check_outcome();
      end_checks();
      note_counts();
      return;
    end

    // Second stimulus, first lane beat on the port in the first cycle with rst_n high
    offset = EVENT_PERIOD;
    foreach (post.frames[i]) begin
      if (post.frames[i].event_index != 0) continue;
      for (int j = 0; j < post.frames[i].idle.size(); j++)
        if (!post.frames[i].idle[j]) begin
          if (post.frames[i].skew + j < offset) offset = post.frames[i].skew + j;
          j = post.frames[i].idle.size();
        end
    end
    first_slot = release_edge - offset;
    wait_until(release_edge - 1);
    post.schedule(first_slot);
    lane_watch = 1'b1;
    lane_watch_from = release_edge;
    wait_until(release_edge);
    rst_n = 1'b1;
    if (vertex_reset_case(case_name)) vertex_reads_after_rst_n(release_edge);
    wait_until(open_edge + 1);
    drain_logs();
    if (lane_watch || lane_watch_seen != open_edge)
      error($sformatf("first lane beat after rst_n rose accepted in cycle %0d, expected %0d",
                      lane_watch ? 0 : lane_watch_seen, open_edge));
    lane_watch = 1'b0;

    // Abort trailer taken at E2 + 1, tready being high from E0 on
    wait_until(open_edge + ABORT_DELAY + 1);
    drain_logs();
    if (abort_owed && (sb.aborts != 1 || sb.abort_cycle != open_edge + ABORT_DELAY))
      error($sformatf("%0d abort trailers, the last taken in cycle %0d, expected one in %0d",
                      sb.aborts, sb.abort_cycle, open_edge + ABORT_DELAY));
    if (abort_owed) note($sformatf("abort trailer taken in cycle %0d, E2 + %0d", sb.abort_cycle,
                                   sb.abort_cycle - open_edge));

    // DROPPED of the first header after the reset
    if (dropping) begin
      wait_frames(frames_before + 1);
      drain_logs();
      if (sb.header_dropped != 0)
        error($sformatf("first header after the reset has DROPPED %0d, expected 0",
                        sb.header_dropped));
      note($sformatf("first header after the reset: DROPPED %0d, %0d events dropped before it",
                     sb.header_dropped, dropped_before));
    end

    wait_traffic_end(post, first_slot);
    sb.finish_phase();
    apply_exact_counts();
    check_outcome();
    end_checks();
    note_counts();
  endtask

  // The counters that the reset rules fix, as read at the end
  task automatic note_counts();
    int unsigned addresses[$];
    logic [31:0] data;
    addresses = '{REG_EVENT_CNT, REG_STUB_DROP_CNT, REG_EVT_DROP_CNT, REG_CAND_OVF_CNT,
                  REG_LIST_FULL_CNT, REG_FIT_DROP_CNT};
    for (int lane = 0; lane < N_LANE; lane++) addresses.push_back(REG_LANE_ERR_CNT + 4 * lane);
    foreach (addresses[i]) begin
      apb.read(addresses[i], data);
      note($sformatf("%s reads %0d, expected %0d to %0d", counter_name(addresses[i]), data,
                     sb.count_min[addresses[i]], sb.count_max[addresses[i]]));
    end
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    error_count = 0;
    first_error = "";
    verdict_done = 1'b0;
    lane_flush = '{default: 1'b0};
    sink_mode = SINK_READY;
    sink_stall_left = 0;
    sink_hold = 1'b0;
    sink_last_low = 0;
    sink_ever_low = 1'b0;
    stall_cycles = 0;
    lane_watch = 1'b0;
    exact_loaded = 1'b0;
    cut_loaded = 1'b0;
    watchdog_limit = 200000;
    rst_n = 1'b0;
    presetn = 1'b0;
    bench_reset = 1'b1;
    apb.idle();
    // One idle cycle between APB transfers, except in apb_back_to_back, which
    // holds psel from one access phase into the next setup phase.
    if (!$value$plusargs("apb_gap=%d", apb.gap_cycles)) apb.gap_cycles = 1;
    trace = $test$plusargs("trace");
    stall_seed_set = $value$plusargs("stall_seed=%d", seed);
    sink.seed(stall_seed_set ? seed : 1);
    timer = new;
    sb = new(timer);
    run_case();
    verdict();
  end

endmodule
