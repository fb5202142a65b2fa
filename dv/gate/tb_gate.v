// Gate-level bench: the netlist of mtf_top leaves reset from unknown flop values.

`timescale 1ns / 10ps

module tb_gate;

  `include "mtf_defs.vh"

  localparam integer RESET_CYCLES = 40;
  localparam integer SYNC_CYCLES = 4;  // reset synchronizer and output flops
  localparam integer CHECK_CYCLES = 200;
  localparam integer N_CONTROL = N_LANE + 5;

  reg clk;
  reg rst_n;
  reg presetn;
  reg [N_LANE*LANE_DATA_W-1:0] s_axis_tdata;
  reg [N_LANE-1:0] s_axis_tvalid;
  reg [N_LANE-1:0] s_axis_tlast;
  wire [N_LANE-1:0] s_axis_tready;
  wire [OUT_DATA_W-1:0] m_axis_tdata;
  wire [OUT_USER_W-1:0] m_axis_tuser;
  wire m_axis_tlast;
  wire m_axis_tvalid;
  reg m_axis_tready;
  reg psel;
  reg penable;
  reg pwrite;
  reg [APB_ADDR_W-1:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  mtf_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .presetn      (presetn),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tready(s_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  wire [N_CONTROL-1:0] control = {s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq};

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  // RESET FROM X
  // No flop or RAM word is initialised. The inputs are idle from time zero,
  // both resets are held, and every control output must be known once the
  // synchronizers have released the design and until the end of the run.
  integer cycle;
  integer unknown;
  integer first_unknown;

  initial begin
    rst_n = 1'b0;
    presetn = 1'b0;
    s_axis_tdata = {N_LANE * LANE_DATA_W{1'b0}};
    s_axis_tvalid = {N_LANE{1'b0}};
    s_axis_tlast = {N_LANE{1'b0}};
    m_axis_tready = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = {APB_ADDR_W{1'b0}};
    pwdata = 32'd0;
    pstrb = 4'd0;
    pprot = 3'd0;
    unknown = 0;
    first_unknown = -1;

    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
    end
    #1;
    rst_n = 1'b1;
    presetn = 1'b1;

    for (cycle = 0; cycle < SYNC_CYCLES + CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle >= SYNC_CYCLES && ^control === 1'bx) begin
        unknown = unknown + 1;
        if (first_unknown < 0) begin
          first_unknown = cycle;
          $display("cycle %0d after reset: tready %b tvalid %b tlast %b pready %b pslverr %b irq %b",
                   cycle, s_axis_tready, m_axis_tvalid, m_axis_tlast, pready, pslverr, irq);
        end
      end
    end

    if (unknown == 0) begin
      $display("PASS gate reset: control outputs known for %0d cycles from cycle %0d after reset",
               CHECK_CYCLES, SYNC_CYCLES);
    end else begin
      $display("FAIL gate reset: control outputs unknown in %0d of %0d cycles, first %0d after reset",
               unknown, CHECK_CYCLES, first_unknown);
    end
    $finish;
  end

endmodule
