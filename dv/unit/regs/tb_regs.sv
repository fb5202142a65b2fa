// Unit testbench of mtf_regs: meeting requests, vertex registers, VTX_CNT, KF_KR and the MS window.

module tb_regs;

  import tb_pkg::*;

  // SPECIFICATION VALUES
  // Taken from the register table of the interface specification, apart
  // from the sizes of mtf_defs.vh.
  localparam integer VTX_BIN_SHIFT = 'h300;
  localparam integer VTX_MIN_LAYERS = 'h304;
  localparam integer VTX_WIN = 'h308;
  localparam integer VTX_MIN_SUM = 'h30C;
  localparam integer VTX_WEIGHT = 'h340;  // + 4 j
  localparam integer VTX_CNT = 'h074;
  localparam integer WEIGHT_WORDS = 8;
  localparam integer MS_BASE = 'h1000;
`ifdef MTF_WIDE
  localparam logic [31:0] ID_EXPECTED = 32'h4D54_4657;
  localparam integer MS_STRIDE = 64;  // columns per layer
  localparam logic [31:0] MS_RPHI_MASK = 32'h3_FFFF;
`else
  localparam logic [31:0] ID_EXPECTED = 32'h4D54_4631;
  localparam integer MS_STRIDE = 32;
  localparam logic [31:0] MS_RPHI_MASK = 32'hFFFF;
`endif
  localparam logic [31:0] MS_RZ_MASK = 32'hFFFF;
  localparam integer LAYERS_RESET = N_LAYER < 4 ? N_LAYER : 4;

  // DUT
  logic clk = 1'b0;
  logic presetn;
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
  logic stat_release;
  logic stat_cand_ovf;
  logic stat_track_sent;
  logic stat_vtx;
  wire [N_MS*MS_ENTRY_W-1:0] cfg_ms;
  wire [VTX_SHIFT_W-1:0] cfg_vtx_bin_shift;
  wire [VTX_LAYERS_W-1:0] cfg_vtx_min_layers;
  wire [VTX_WIN_W-1:0] cfg_vtx_win;
  wire [VTX_SUM_W-1:0] cfg_vtx_min_sum;
  wire [VTX_N_WEIGHT*VTX_WEIGHT_W-1:0] cfg_vtx_weight;

  always #5 clk = ~clk;

  mtf_regs dut (
      .clk                 (clk),
      .presetn             (presetn),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (),
      .cfg_en              (),
      .cfg_relock          (),
      .cfg_ht_thresh       (),
      .cfg_min_layers      (),
      .cfg_chi2_cut        (),
      .cfg_z0_win          (),
      .cfg_cot_win         (),
      .cfg_collect_margin  (),
      .cfg_ht_kr           (),
      .cfg_kf_kr           (),
      .cfg_bank_owner      (),
      .cfg_r_nom           (),
      .cfg_bend_win        (),
      .cfg_z_win           (),
      .cfg_var_phi         (),
      .cfg_var_z           (),
      .cfg_inv_dr          (),
      .cfg_ms              (cfg_ms),
      .cfg_vtx_bin_shift   (cfg_vtx_bin_shift),
      .cfg_vtx_min_layers  (cfg_vtx_min_layers),
      .cfg_vtx_win         (cfg_vtx_win),
      .cfg_vtx_min_sum     (cfg_vtx_min_sum),
      .cfg_vtx_weight      (cfg_vtx_weight),
      .geo_req             (),
      .geo_we              (),
      .geo_addr            (),
      .geo_wdata           (),
      .geo_ack             (1'b0),
      .geo_rdata           ('0),
      .stat_release        (stat_release),
      .stat_late           ('0),
      .slot_locked         (1'b0),
      .close_valid         (1'b0),
      .close_tag           ('0),
      .close_status        ('0),
      .stat_stub_drop      ('0),
      .stat_cand_ovf       (stat_cand_ovf),
      .stat_list_full_valid(1'b0),
      .stat_list_full_count('0),
      .stat_fit_drop       ('0),
      .stat_sat            (1'b0),
      .stat_track_ovf      (1'b0),
      .stat_trunc          (1'b0),
      .stat_evt_drop       (1'b0),
      .stat_abort          (1'b0),
      .stat_track_sent     (stat_track_sent),
      .stat_vtx            (stat_vtx)
  );

  mtf_apb_bfm apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // MEETINGS SEEN AT THE CLOCK EDGE
  localparam logic [31:0] CAND_OVF = 32'h1 << ST_CAND_OVF;

  int w1c_met;
  int clear_met;
  int vtx_clear_met;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (presetn && (dut.status_clear & dut.u_stat.status_set_reg & CAND_OVF) != 0) w1c_met++;
    if (presetn && dut.cnt_clr && dut.u_stat.inc_release_reg) clear_met++;
    if (presetn && dut.cnt_clr && dut.u_stat.inc_vtx_reg) vtx_clear_met++;
  end

  // STIMULUS
  // A status set or a counter increment is pulsed one cycle ahead of the
  // cycle it must meet, because the statistics inputs are registered once.
  task automatic pulse(ref logic signal);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  task automatic expect_read(int unsigned addr, logic [31:0] value, string what);
    logic [31:0] data;
    apb.read(addr, data);
    if (data !== value)
      error($sformatf("read of 0x%0h gives 0x%08h, expected 0x%08h %s", addr, data, value, what));
  endtask

  // A refused write leaves the register as it was.
  task automatic expect_refused(int unsigned addr, logic [31:0] data, logic [31:0] held);
    apb.write(addr, data, 4'hF, 1'b1);
    expect_read(addr, held, $sformatf("after the refused write of 0x%08h", data));
  endtask

  task automatic expect_taken(int unsigned addr, logic [31:0] data, logic [31:0] value);
    apb.write(addr, data);
    expect_read(addr, value, $sformatf("after writing 0x%08h", data));
  endtask

  // VERTEX REGISTERS
  function automatic logic [7:0] weight_reset(int i);
    int value;
    value = (2 * 192 + 2 * i + 1) / (2 * (2 * i + 1));  // nearest integer of 192 / (2 i + 1)
    return 8'(value > 100 ? 100 : value);
  endfunction

  function automatic logic [31:0] weight_word_reset(int j);
    logic [31:0] word;
    for (int n = 0; n < 4; n++) word[8*n+:8] = weight_reset(4 * j + n);
    return word;
  endfunction

  logic [7:0] weight_model[VTX_N_WEIGHT];

  task automatic check_weight_port(string what);
    for (int i = 0; i < VTX_N_WEIGHT; i++)
      if (cfg_vtx_weight[8*i+:8] !== weight_model[i])
        error($sformatf("cfg_vtx_weight entry %0d is %0d, expected %0d %s", i,
                        cfg_vtx_weight[8*i+:8], weight_model[i], what));
  endtask

  task automatic check_vtx_ports(logic [31:0] shift, logic [31:0] layers, logic [31:0] win,
                                 logic [31:0] min_sum, string what);
    if (32'(cfg_vtx_bin_shift) !== shift || 32'(cfg_vtx_min_layers) !== layers ||
        32'(cfg_vtx_win) !== win || 32'(cfg_vtx_min_sum) !== min_sum)
      error($sformatf("vertex ports %0d %0d %0d %0d, expected %0d %0d %0d %0d %s",
                      cfg_vtx_bin_shift, cfg_vtx_min_layers, cfg_vtx_win, cfg_vtx_min_sum, shift,
                      layers, win, min_sum, what));
    check_weight_port(what);
  endtask

  task automatic check_vtx_reset(string what);
    for (int i = 0; i < VTX_N_WEIGHT; i++) weight_model[i] = weight_reset(i);
    expect_read(REG_ID, ID_EXPECTED, what);
    expect_read(VTX_BIN_SHIFT, 6, what);
    expect_read(VTX_MIN_LAYERS, LAYERS_RESET, what);
    expect_read(VTX_WIN, 96, what);
    expect_read(VTX_MIN_SUM, 1, what);
    for (int j = 0; j < WEIGHT_WORDS; j++)
      expect_read(VTX_WEIGHT + 4 * j, weight_word_reset(j), what);
    expect_read(VTX_CNT, 0, what);
    check_vtx_ports(6, LAYERS_RESET, 96, 1, what);
  endtask

  int unsigned vtx_holes[] = '{'h310, 'h33C, 'h360, 'h3FC, 'h2FC, 'h400};

  task automatic vertex_ranges();
    logic [31:0] word;
    logic [31:0] held;

    // Bin shift, legal 4 to 8 in [3:0]
    held = 6;
    for (int value = 0; value < 16; value++) begin
      if (value >= 4 && value <= 8) begin
        expect_taken(VTX_BIN_SHIFT, value, value);
        held = value;
      end else expect_refused(VTX_BIN_SHIFT, value, held);
    end
    expect_taken(VTX_BIN_SHIFT, 32'hFFFF_FFF5, 5);
    expect_refused(VTX_BIN_SHIFT, 32'h0000_0010, 5);

    // Layer count, legal 2 to N_LAYER in [2:0]
    held = LAYERS_RESET;
    for (int value = 0; value < 8; value++) begin
      if (value >= 2 && value <= N_LAYER) begin
        expect_taken(VTX_MIN_LAYERS, value, value);
        held = value;
      end else expect_refused(VTX_MIN_LAYERS, value, held);
    end
    expect_taken(VTX_MIN_LAYERS, 32'hFFFF_FFF8 | 2, 2);

    // Window, any value in [15:0]
    expect_taken(VTX_WIN, 32'hFFFF_FFFF, 32'hFFFF);
    expect_taken(VTX_WIN, 0, 0);
    expect_taken(VTX_WIN, 32'h0001_2345, 32'h2345);

    // Least sum, legal 1 to 6,120 in [12:0]
    expect_refused(VTX_MIN_SUM, 0, 1);
    expect_taken(VTX_MIN_SUM, 6120, 6120);
    expect_refused(VTX_MIN_SUM, 6121, 6120);
    expect_refused(VTX_MIN_SUM, 8191, 6120);
    expect_refused(VTX_MIN_SUM, 32'h0000_2000, 6120);
    expect_taken(VTX_MIN_SUM, 32'hFFFF_E000 | 77, 77);
    expect_taken(VTX_MIN_SUM, 1, 1);

    // Partial strobes and the holes of the page
    apb.write(VTX_WIN, 32'h1111, 4'b0011, 1'b1);
    apb.write(VTX_WEIGHT, 32'h1111, 4'b1110, 1'b1);
    foreach (vtx_holes[i]) begin
      apb.write(vtx_holes[i], 32'h1, 4'hF, 1'b1);
      apb.read(vtx_holes[i], word, 1'b1);
    end
    apb.write(VTX_BIN_SHIFT + 2, 32'h6, 4'hF, 1'b1);
    expect_read(VTX_WIN, 32'h2345, "after refused writes");
    check_vtx_ports(5, 2, 32'h2345, 1, "after the range checks");

    // KF_KR, which the wide build limits to 196,607
`ifdef MTF_WIDE
    expect_taken(REG_KF_KR, 196607, 196607);
    expect_refused(REG_KF_KR, 196608, 196607);
    expect_refused(REG_KF_KR, 32'h3_FFFF, 196607);
    expect_taken(REG_KF_KR, 32'hFFFC_0000 | 4096, 4096);
`else
    expect_taken(REG_KF_KR, 32'h3_FFFF, 32'h3_FFFF);
    expect_taken(REG_KF_KR, 32'hFFFC_0000 | 4096, 4096);
`endif

    // Weight table, entry 4 j + n in byte n of word j
    for (int j = 0; j < WEIGHT_WORDS; j++) begin
      word = 32'h9E37_79B9 * (j + 1) ^ 32'h00FF_00FF;
      apb.write(VTX_WEIGHT + 4 * j, word);
      for (int n = 0; n < 4; n++) weight_model[4*j+n] = word[8*n+:8];
    end
    for (int j = 0; j < WEIGHT_WORDS; j++)
      expect_read(VTX_WEIGHT + 4 * j, {weight_model[4*j+3], weight_model[4*j+2],
                                       weight_model[4*j+1], weight_model[4*j]}, "");
    check_weight_port("after the table writes");
    apb.write(VTX_WEIGHT + 4 * 5, 32'h0);
    for (int n = 0; n < 4; n++) weight_model[20+n] = 8'd0;
    expect_read(VTX_WEIGHT + 4 * 5, 32'h0, "after clearing word 5");
    check_weight_port("after clearing word 5");
  endtask

  // VTX_CNT
  // Follows the rules of TRACK_CNT: a read sees the increments before the
  // edge that ends its setup phase, a clear wins over an increment, and
  // presetn clears it.
  task automatic vertex_count();
    for (int i = 0; i < 3; i++) pulse(stat_vtx);
    repeat (2) @(negedge clk);
    expect_read(VTX_CNT, 3, "after three trailers");
    pulse(stat_vtx);
    expect_read(VTX_CNT, 3, "when the increment lands at the end of the setup phase");
    expect_read(VTX_CNT, 4, "in the next transfer");
    expect_refused(VTX_CNT, 32'h0, 4);

    // Beside a sent track, each counts its own input
    fork
      pulse(stat_vtx);
      pulse(stat_track_sent);
    join
    pulse(stat_track_sent);
    repeat (2) @(negedge clk);
    expect_read(VTX_CNT, 5, "beside TRACK_CNT");
    expect_read(REG_TRACK_CNT, 2, "beside VTX_CNT");

    // Clear in the cycle of an increment
    fork
      apb.write(REG_CTRL, 32'h1 << CTRL_CNT_CLR_BIT);
      pulse(stat_vtx);
    join
    expect_read(VTX_CNT, 0, "after CTRL.CNT_CLR in the cycle of an increment");
    expect_read(REG_TRACK_CNT, 0, "after CTRL.CNT_CLR");

    // One trailer every cycle for 40 cycles
    stat_vtx = 1'b1;
    repeat (40) @(negedge clk);
    stat_vtx = 1'b0;
    repeat (2) @(negedge clk);
    expect_read(VTX_CNT, 40, "after 40 trailers in a row");
  endtask

  // MS WINDOW
  // Every mapped entry gets its own value, then every entry is read back and
  // compared with the flat configuration bus at (l * N_COL + c) * 2 + v.
  logic [31:0] ms_model[N_LAYER][N_COL][2];

  function automatic int unsigned ms_addr(int l, int c, int v);
    return MS_BASE + 8 * (MS_STRIDE * l + c) + 4 * v;
  endfunction

  function automatic logic [31:0] ms_value(int l, int c, int v);
    return 32'h6A09_E667 * (2 * (N_COL * l + c) + v + 1) ^ 32'hBB67_AE85;
  endfunction

  task automatic scattering_map();
    logic [31:0] data;
    logic [31:0] value;
    int index;
    for (int l = 0; l < N_LAYER; l++)
      for (int c = 0; c < N_COL; c++)
        for (int v = 0; v < 2; v++) begin
          value = ms_value(l, c, v);
          apb.write(ms_addr(l, c, v), value);
          ms_model[l][c][v] = value & (v == 0 ? MS_RPHI_MASK : MS_RZ_MASK);
        end

    // Refusals and holes, none of which may change an entry
    for (int c = N_COL; c < MS_STRIDE; c++) begin
      apb.write(ms_addr(0, c, 0), 32'h1, 4'hF, 1'b1);
      apb.read(ms_addr(N_LAYER - 1, c, 1), data, 1'b1);
    end
    apb.write(ms_addr(N_LAYER, 0, 0), 32'h1, 4'hF, 1'b1);
    apb.read(ms_addr(N_LAYER, 0, 1), data, 1'b1);
    apb.read('h1FFC, data, 1'b1);
    apb.write(ms_addr(1, 1, 0), 32'h1, 4'b0111, 1'b1);
`ifdef MTF_WIDE
    // Bits 31:16 of an r-z word and 31:18 of an r-phi word are reserved
    apb.write(ms_addr(1, 2, 1), 32'h0003_1234);
    ms_model[1][2][1] = 32'h1234;
    apb.write(ms_addr(N_LAYER - 1, N_COL - 1, 1), 32'hFFFF_FFFF);
    ms_model[N_LAYER-1][N_COL-1][1] = 32'hFFFF;
    apb.write(ms_addr(1, 3, 0), 32'hFFFF_FFFF);
    ms_model[1][3][0] = 32'h3_FFFF;
    apb.write(ms_addr(1, 4, 0), 32'h0002_0001);
    ms_model[1][4][0] = 32'h2_0001;
`else
    // The default entries keep 16 bits, and bits 31:16 are ignored
    apb.write(ms_addr(1, 2, 1), 32'h0003_1234);
    ms_model[1][2][1] = 32'h1234;
    apb.write(ms_addr(1, 3, 0), 32'hFFFF_FFFF);
    ms_model[1][3][0] = 32'hFFFF;
`endif

    for (int l = 0; l < N_LAYER; l++)
      for (int c = 0; c < N_COL; c++)
        for (int v = 0; v < 2; v++) begin
          apb.read(ms_addr(l, c, v), data);
          if (data !== ms_model[l][c][v])
            error($sformatf("MS[%0d][%0d][%0d] at 0x%0h reads 0x%08h, expected 0x%08h", l, c, v,
                            ms_addr(l, c, v), data, ms_model[l][c][v]));
          index = 2 * (N_COL * l + c) + v;
          if (32'(cfg_ms[index*MS_ENTRY_W+:MS_ENTRY_W]) !== ms_model[l][c][v])
            error($sformatf("cfg_ms entry (%0d, %0d, %0d) is 0x%0h, expected 0x%0h", l, c, v,
                            cfg_ms[index*MS_ENTRY_W+:MS_ENTRY_W], ms_model[l][c][v]));
        end
  endtask

  // RESET
  // presetn restores the vertex registers and clears VTX_CNT, while the MS
  // table keeps its contents.
  task automatic register_reset();
    logic [31:0] data;
    pulse(stat_vtx);
    repeat (2) @(negedge clk);
    presetn = 1'b0;
    repeat (3) @(negedge clk);
    presetn = 1'b1;
    @(negedge clk);
    check_vtx_reset("after presetn");
    for (int l = 0; l < N_LAYER; l += N_LAYER - 1) begin
      apb.read(ms_addr(l, N_COL - 1, 0), data);
      if (data !== ms_model[l][N_COL-1][0])
        error($sformatf("MS[%0d][%0d][0] reads 0x%08h after presetn, expected 0x%08h", l,
                        N_COL - 1, data, ms_model[l][N_COL-1][0]));
    end
  endtask

  initial begin
    cycle = 0;
    error_count = 0;
    first_error = "";
    w1c_met = 0;
    clear_met = 0;
    vtx_clear_met = 0;
    stat_release = 1'b0;
    stat_cand_ovf = 1'b0;
    stat_track_sent = 1'b0;
    stat_vtx = 1'b0;
    presetn = 1'b0;
    apb.idle();
    apb.gap_cycles = 0;
    repeat (4) @(negedge clk);
    presetn = 1'b1;
    @(negedge clk);

    // W1C write that meets a set
    pulse(stat_cand_ovf);
    repeat (2) @(negedge clk);
    expect_read(REG_STATUS, CAND_OVF, "after a set");
    apb.write(REG_STATUS, CAND_OVF);
    expect_read(REG_STATUS, 32'h0, "after a W1C write alone");
    fork
      apb.write(REG_STATUS, CAND_OVF);
      pulse(stat_cand_ovf);
    join
    expect_read(REG_STATUS, CAND_OVF, "after a W1C write in the cycle of a set");

    // Counter read that meets an increment
    for (int i = 0; i < 3; i++) pulse(stat_release);
    repeat (2) @(negedge clk);
    expect_read(REG_EVENT_CNT, 32'd3, "after three increments");
    pulse(stat_release);
    expect_read(REG_EVENT_CNT, 32'd3, "when the increment lands at the end of the setup phase");
    expect_read(REG_EVENT_CNT, 32'd4, "in the next transfer");

    // Counter clear that meets an increment
    fork
      apb.write(REG_CTRL, 32'h1 << CTRL_CNT_CLR_BIT);
      pulse(stat_release);
    join
    expect_read(REG_EVENT_CNT, 32'd0, "after CTRL.CNT_CLR in the cycle of an increment");

    // Vertex registers, VTX_CNT and the MS window
    check_vtx_reset("out of reset");
    vertex_ranges();
    vertex_count();
    scattering_map();
    register_reset();

    if (w1c_met != 1) error($sformatf("W1C write met a set in %0d cycles, expected 1", w1c_met));
    if (clear_met != 1)
      error($sformatf("counter clear met an increment in %0d cycles, expected 1", clear_met));
    if (vtx_clear_met != 1)
      error($sformatf("counter clear met a VTX_CNT increment in %0d cycles, expected 1",
                      vtx_clear_met));
    repeat (2) @(negedge clk);
    if (error_count == 0) $display("PASS regs");
    else $display("FAIL regs (%0d errors, first: %s)", error_count, first_error);
    $finish;
  end

endmodule
