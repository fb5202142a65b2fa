// Unit testbench of mtf_regs: register requests that meet in one cycle, over back-to-back transfers.

module tb_regs;

  import tb_pkg::*;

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
      .cfg_ms              (),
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
      .stat_track_sent     (1'b0)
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

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (presetn && (dut.status_clear & dut.u_stat.status_set_reg & CAND_OVF) != 0) w1c_met++;
    if (presetn && dut.cnt_clr && dut.u_stat.inc_release_reg) clear_met++;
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
      error($sformatf("%s (0x%0h) reads 0x%08h, expected 0x%08h %s", reg_info(addr).name, addr,
                      data, value, what));
  endtask

  initial begin
    cycle = 0;
    error_count = 0;
    first_error = "";
    w1c_met = 0;
    clear_met = 0;
    stat_release = 1'b0;
    stat_cand_ovf = 1'b0;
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

    if (w1c_met != 1) error($sformatf("W1C write met a set in %0d cycles, expected 1", w1c_met));
    if (clear_met != 1)
      error($sformatf("counter clear met an increment in %0d cycles, expected 1", clear_met));
    repeat (2) @(negedge clk);
    if (error_count == 0) $display("PASS regs");
    else $display("FAIL regs (%0d errors, first: %s)", error_count, first_error);
    $finish;
  end

endmodule
