// Gate-level bench: the stub formatter leaves reset from X and its geometry banks read back.

`timescale 1ns / 10ps

module tb_gate_stub_fmt;

  `include "mtf_defs.vh"

  localparam integer RESET_CYCLES = 20;
  localparam integer CHECK_CYCLES = 50;
  localparam integer OWNER_W = 4;
  localparam integer ENTRY_W = $clog2(GEO_BANK_DEPTH);
  localparam integer N_ENTRY_TEST = 3;
  localparam integer TIMEOUT = 20;

  reg clk;
  reg rst_n;
  reg [N_LANE-1:0] s_raw_valid;
  reg [N_LANE*RAW_STUB_W-1:0] s_raw_stub;
  reg s_raw_start;
  reg [TAG_W-1:0] s_raw_tag;
  reg [N_GEO_BANK*OWNER_W-1:0] cfg_bank_owner;
  reg [N_LAYER*BEND_WIN_W-1:0] cfg_bend_win;
  reg [HT_KR_W-1:0] cfg_ht_kr;
  reg geo_req;
  reg geo_we;
  reg [GEO_ADDR_W-1:0] geo_addr;
  reg [GEO_W-1:0] geo_wdata;
  wire geo_ack;
  wire [GEO_W-1:0] geo_rdata;
  wire [N_LANE-1:0] m_fs_valid;
  wire [N_LANE*FSTUB_W-1:0] m_fs_stub;
  wire m_fs_start;
  wire [TAG_W-1:0] m_fs_tag;
  wire [N_LANE-1:0] m_fs_drop;

  mtf_stub_fmt u_dut (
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

  wire [2*N_LANE+1:0] control = {geo_ack, m_fs_valid, m_fs_start, m_fs_drop};

  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  integer errors;
  integer cycle;
  integer bank;
  integer index;
  integer wait_cycles;
  reg [ENTRY_W-1:0] entries[0:N_ENTRY_TEST-1];

  function [GEO_W-1:0] pattern;
    input integer bank_number;
    input integer entry;
    begin
      pattern[95:64] = 32'h5a000000 | (bank_number << 8) | entry;
      pattern[63:32] = 32'hc3000000 ^ (entry << 12);
      pattern[31:0] = ~(32'h00010000 * (bank_number + 1) + entry);
    end
  endfunction

  // TABLE ACCESS
  // The request is held until its acknowledge, as the register block does.
  task table_access;
    input write;
    input [GEO_ADDR_W-1:0] address;
    input [GEO_W-1:0] data;
    begin
      @(negedge clk);
      geo_req = 1'b1;
      geo_we = write;
      geo_addr = address;
      geo_wdata = data;
      wait_cycles = 0;
      @(posedge clk);
      while (geo_ack !== 1'b1 && wait_cycles < TIMEOUT) begin
        wait_cycles = wait_cycles + 1;
        @(posedge clk);
      end
      if (geo_ack !== 1'b1) begin
        $display("FAIL gate stub_fmt: no acknowledge for address %h", address);
        errors = errors + 1;
      end
      @(negedge clk);
      geo_req = 1'b0;
    end
  endtask

  initial begin
    errors = 0;
    rst_n = 1'b0;
    s_raw_valid = {N_LANE{1'b0}};
    s_raw_stub = {N_LANE * RAW_STUB_W{1'b0}};
    s_raw_start = 1'b0;
    s_raw_tag = {TAG_W{1'b0}};
    cfg_bank_owner = {N_GEO_BANK * OWNER_W{1'b0}};
    cfg_bend_win = {N_LAYER * BEND_WIN_W{1'b0}};
    cfg_ht_kr = {HT_KR_W{1'b0}};
    geo_req = 1'b0;
    geo_we = 1'b0;
    geo_addr = {GEO_ADDR_W{1'b0}};
    geo_wdata = {GEO_W{1'b0}};
    entries[0] = 0;
    entries[1] = 17;
    entries[2] = GEO_BANK_DEPTH - 1;

    // RESET FROM X
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
    end
    #1 rst_n = 1'b1;
    for (cycle = 0; cycle < CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        if (errors < 5) begin
          $display("FAIL gate stub_fmt: control outputs %b unknown %0d cycles after reset", control,
                   cycle);
        end
        errors = errors + 1;
      end
    end

    // GEOMETRY BANKS
    // Every bank is written at three entries and read back, so each macro
    // column takes a write and a read.
    for (bank = 0; bank < N_GEO_BANK; bank = bank + 1) begin
      for (index = 0; index < N_ENTRY_TEST; index = index + 1) begin
        table_access(1'b1, (bank << ENTRY_W) | entries[index], pattern(bank, entries[index]));
      end
    end
    for (bank = 0; bank < N_GEO_BANK; bank = bank + 1) begin
      for (index = 0; index < N_ENTRY_TEST; index = index + 1) begin
        table_access(1'b0, (bank << ENTRY_W) | entries[index], {GEO_W{1'b0}});
        if (geo_rdata !== pattern(bank, entries[index])) begin
          $display("FAIL gate stub_fmt: bank %0d entry %0d read %h, wrote %h", bank,
                   entries[index], geo_rdata, pattern(bank, entries[index]));
          errors = errors + 1;
        end
      end
    end

    if (errors == 0) begin
      $display("PASS gate stub_fmt: control known after reset, %0d table words read back",
               N_GEO_BANK * N_ENTRY_TEST);
    end else begin
      $display("FAIL gate stub_fmt: %0d errors", errors);
    end
    $finish;
  end

endmodule
