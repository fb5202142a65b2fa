// Bound assertions of mtf_regs: APB4 slave rules, the geometry request handshake and pulses.

module mtf_regs_chk #(
    parameter integer LAYERS = 6,
    parameter integer MS_ENTRY_BITS = 16,
    parameter integer MS_ENTRIES = 384
) (
    input logic clk,
    input logic presetn,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [14:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic cfg_relock,
    input logic [3:0] cfg_vtx_bin_shift,
    input logic [2:0] cfg_vtx_min_layers,
    input logic [12:0] cfg_vtx_min_sum,
    input logic [MS_ENTRIES*MS_ENTRY_BITS-1:0] cfg_ms,
    input logic geo_req,
    input logic geo_we,
    input logic [9:0] geo_addr,
    input logic [95:0] geo_wdata,
    input logic geo_ack,
    // internal
    input logic table_access,
    input logic [31:0] status,
    input logic [31:0] irq_en
);

  wire access = psel && penable;
  wire complete = access && pready;

  // The bus state before the first reset is whatever the flops powered up
  // with, so nothing is checked until presetn has been low once.
  // verilator lint_off PROCASSINIT
  logic reset_seen = 1'b0;
  // verilator lint_on PROCASSINIT
  always_ff @(posedge clk) begin
    if (!presetn) begin
      reset_seen <= 1'b1;
    end
  end
  wire checking = presetn && reset_seen;

  // SLAVE RULES
  // No transfer completes in reset, and only a table access waits.
  always @(posedge clk) begin
    if (!presetn) begin
      a_ready_in_reset : assert (!pready);
    end
  end

  a_no_wait :
  assert property (@(posedge clk) disable iff (!checking) access && !table_access |-> pready);
  a_error_unaligned :
  assert property (@(posedge clk) disable iff (!checking)
    complete && paddr[1:0] != 2'b00 |-> pslverr);
  a_error_strobe :
  assert property (@(posedge clk) disable iff (!checking)
    complete && pwrite && pstrb != 4'hF |-> pslverr);
  a_error_read_only :
  assert property (@(posedge clk) disable iff (!checking)
    complete && pwrite && (paddr == 15'h000 || paddr == 15'h048 ||
      paddr >= 15'h050 && paddr <= 15'h074) |-> pslverr);
  a_table_no_error :
  assert property (@(posedge clk) disable iff (!checking) complete && table_access |-> !pslverr);

  // LEGAL RANGES
  localparam logic [2:0] LAYER_TOP = 3'(LAYERS);
  wire write_done = complete && pwrite;

  a_error_vtx_shift :
  assert property (@(posedge clk) disable iff (!checking)
    write_done && paddr == 15'h300 && (pwdata[3:0] < 4 || pwdata[3:0] > 8) |-> pslverr);
  a_error_vtx_layers :
  assert property (@(posedge clk) disable iff (!checking)
    write_done && paddr == 15'h304 && (pwdata[2:0] < 2 || pwdata[2:0] > LAYER_TOP) |-> pslverr);
  a_error_vtx_sum :
  assert property (@(posedge clk) disable iff (!checking)
    write_done && paddr == 15'h30C && (pwdata[12:0] == 0 || pwdata[12:0] > 6120) |-> pslverr);
  // The wide build refuses a KF_KR above 196,607
`ifdef MTF_WIDE
  a_error_kf_kr :
  assert property (@(posedge clk) disable iff (!checking)
    write_done && paddr == 15'h02C && pwdata[17:0] > 18'd196607 |-> pslverr);
`endif

  // An r-z entry (odd index) reaches the engines with 16 bits in every build
  logic rz_high;
  always_comb begin
    rz_high = 1'b0;
    for (int i = 1; i < MS_ENTRIES; i += 2)
      rz_high |= |(32'(cfg_ms[i*MS_ENTRY_BITS+:MS_ENTRY_BITS]) >> 16);
  end

  a_ms_rz_width :
  assert property (@(posedge clk) disable iff (!checking) !rz_high);

  // The vertex configuration never holds a value outside its range
  a_vtx_legal :
  assert property (@(posedge clk) disable iff (!checking)
    cfg_vtx_bin_shift >= 4 && cfg_vtx_bin_shift <= 8 &&
    cfg_vtx_min_layers >= 2 && cfg_vtx_min_layers <= LAYER_TOP &&
    cfg_vtx_min_sum >= 1 && cfg_vtx_min_sum <= 6120);

  // GEOMETRY REQUEST
  a_req_held :
  assert property (@(posedge clk) disable iff (!checking) geo_req && !geo_ack |=> geo_req);
  a_req_stable :
  assert property (@(posedge clk) disable iff (!checking) geo_req && !geo_ack |=> $stable(
      geo_we
  ) && $stable(
      geo_addr
  ) && $stable(
      geo_wdata
  ));
  a_req_drops :
  assert property (@(posedge clk) disable iff (!checking) geo_ack |=> !geo_req);
  a_req_in_access :
  assert property (@(posedge clk) disable iff (!checking) geo_req |-> access && table_access);

  // PULSES AND INTERRUPT
  a_relock_pulse :
  assert property (@(posedge clk) disable iff (!checking) cfg_relock |=> !cfg_relock);
  a_irq :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> irq == $past(|(status & irq_en)));

endmodule

bind mtf_regs mtf_regs_chk #(
    .LAYERS       (N_LAYER),
    .MS_ENTRY_BITS(MS_ENTRY_W),
    .MS_ENTRIES   (N_MS)
) u_mtf_regs_chk (
    .clk               (clk),
    .presetn           (presetn),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .pslverr           (pslverr),
    .irq               (irq),
    .cfg_relock        (cfg_relock),
    .cfg_vtx_bin_shift (cfg_vtx_bin_shift),
    .cfg_vtx_min_layers(cfg_vtx_min_layers),
    .cfg_vtx_min_sum   (cfg_vtx_min_sum),
    .cfg_ms            (cfg_ms),
    .geo_req           (geo_req),
    .geo_we            (geo_we),
    .geo_addr          (geo_addr),
    .geo_wdata         (geo_wdata),
    .geo_ack           (geo_ack),
    .table_access      (table_reg),
    .status            (status),
    .irq_en            (irq_en_reg)
);
