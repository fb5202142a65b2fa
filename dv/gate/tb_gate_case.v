// Gate-level bench: one stimulus of the model through mtf_top, started from X.

`timescale 1ns / 10ps

module tb_gate_case;

  `include "mtf_defs.vh"

  localparam integer RESET_CYCLES = 20;
  localparam integer SYNC_CYCLES = 8;
  localparam integer CONFIG_GAP = 4;
  localparam integer DRAIN_CYCLES = 2000;
  localparam integer QUIET_CYCLES = 200;  // no beat may follow the last one
  localparam integer APB_TIMEOUT = 100;
  localparam integer MAX_BEATS = 1 << 16;
  localparam integer MAX_EXPECTED = 1 << 14;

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

  initial begin
    clk = 1'b0;
    forever #6.25 clk = ~clk;
  end

  integer cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  integer errors;
  initial errors = 0;

  task error;
    input [8*160-1:0] message;
    begin
      if (errors < 10) begin
        $display("FAIL gate case: %0s", message);
      end
      errors = errors + 1;
    end
  endtask

  // FILES
  // The bench files are written by dv/gate/vectors.py from the stimulus and
  // the model's expected beats.
  reg [APB_ADDR_W-1:0] write_addr[0:MAX_BEATS-1];
  reg [31:0] write_data[0:MAX_BEATS-1];
  integer n_writes;
  integer beat_lane[0:MAX_BEATS-1];
  integer beat_at[0:MAX_BEATS-1];
  reg beat_last[0:MAX_BEATS-1];
  reg [LANE_DATA_W-1:0] beat_data[0:MAX_BEATS-1];
  integer n_beats;
  reg [OUT_USER_W-1:0] expect_user[0:MAX_EXPECTED-1];
  reg expect_last[0:MAX_EXPECTED-1];
  reg [OUT_DATA_W-1:0] expect_data[0:MAX_EXPECTED-1];
  integer n_expected;
  integer last_at;

  reg [8*256-1:0] prefix;
  integer fd;
  integer count;
  integer lane_value;
  integer at_value;
  integer last_value;
  integer user_value;
  reg [LANE_DATA_W-1:0] lane_word;
  reg [OUT_DATA_W-1:0] out_word;
  reg [APB_ADDR_W-1:0] addr_value;
  reg [31:0] data_value;

  task load;
    begin
      if (!$value$plusargs("vectors=%s", prefix)) begin
        $display("FAIL gate case: no +vectors=<prefix>");
        $finish;
      end
      n_writes = 0;
      fd = $fopen({prefix, ".writes"}, "r");
      if (fd == 0) begin
        $display("FAIL gate case: cannot open %0s.writes", prefix);
        $finish;
      end
      while ($fscanf(fd, "%h %h\n", addr_value, data_value) == 2) begin
        write_addr[n_writes] = addr_value;
        write_data[n_writes] = data_value;
        n_writes = n_writes + 1;
      end
      $fclose(fd);

      n_beats = 0;
      last_at = 0;
      fd = $fopen({prefix, ".beats"}, "r");
      if (fd == 0) begin
        $display("FAIL gate case: cannot open %0s.beats", prefix);
        $finish;
      end
      while ($fscanf(fd, "%d %d %d %h\n", lane_value, at_value, last_value, lane_word) == 4) begin
        beat_lane[n_beats] = lane_value;
        beat_at[n_beats] = at_value;
        beat_last[n_beats] = last_value;
        beat_data[n_beats] = lane_word;
        if (at_value > last_at) last_at = at_value;
        n_beats = n_beats + 1;
      end
      $fclose(fd);

      n_expected = 0;
      fd = $fopen({prefix, ".expected"}, "r");
      if (fd == 0) begin
        $display("FAIL gate case: cannot open %0s.expected", prefix);
        $finish;
      end
      while ($fscanf(fd, "%d %d %h\n", user_value, last_value, out_word) == 3) begin
        expect_user[n_expected] = user_value;
        expect_last[n_expected] = last_value;
        expect_data[n_expected] = out_word;
        n_expected = n_expected + 1;
      end
      $fclose(fd);
      $display("%0s: %0d writes, %0d lane beats, %0d expected beats", prefix, n_writes, n_beats,
               n_expected);
      if (n_beats == 0 || n_expected == 0) begin
        $display("FAIL gate case: empty bench files");
        $finish;
      end
    end
  endtask

  // APB WRITE
  integer apb_wait;

  task apb_write;
    input [APB_ADDR_W-1:0] address;
    input [31:0] data;
    begin
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = address;
      pwdata = data;
      pstrb = 4'hf;
      @(negedge clk);
      penable = 1'b1;
      apb_wait = 0;
      @(posedge clk);
      while (pready !== 1'b1 && apb_wait < APB_TIMEOUT) begin
        apb_wait = apb_wait + 1;
        @(posedge clk);
      end
      if (pready !== 1'b1 || pslverr !== 1'b0) begin
        error("APB write not completed without error");
      end
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  // LANES
  // A beat is presented from its scheduled cycle and held until accepted.
  integer first_slot;
  reg traffic;
  integer next_beat[0:N_LANE-1];
  reg holding[0:N_LANE-1];
  integer lane;
  integer search;

  always @(posedge clk) begin
    if (traffic) begin
      for (lane = 0; lane < N_LANE; lane = lane + 1) begin
        if (s_axis_tvalid[lane] && s_axis_tready[lane] === 1'b1) begin
          holding[lane] = 1'b0;
          next_beat[lane] = next_beat[lane] + 1;
        end else if (s_axis_tvalid[lane] && s_axis_tready[lane] !== 1'b0) begin
          error("s_axis_tready unknown while a beat is held");
        end
        search = next_beat[lane];
        while (search < n_beats && beat_lane[search] != lane) begin
          search = search + 1;
        end
        next_beat[lane] = search;
        if (!holding[lane] && search < n_beats && first_slot + beat_at[search] <= cycle + 1) begin
          holding[lane] = 1'b1;
        end
        s_axis_tvalid[lane] <= holding[lane];
        s_axis_tlast[lane] <= holding[lane] && beat_last[search];
        s_axis_tdata[lane*LANE_DATA_W+:LANE_DATA_W] <= holding[lane] ? beat_data[search] :
            {LANE_DATA_W{1'b0}};
      end
    end
  end

  // OUTPUT
  integer received;
  initial received = 0;

  always @(posedge clk) begin
    if (traffic) begin
      if (m_axis_tvalid === 1'bx) begin
        error("m_axis_tvalid unknown");
      end else if (m_axis_tvalid) begin
        if (received >= n_expected) begin
          error("output beat beyond the expected ones");
        end else if (m_axis_tuser !== expect_user[received] ||
                     m_axis_tlast !== expect_last[received] ||
                     m_axis_tdata !== expect_data[received]) begin
          $display("beat %0d: got %0d %b %h, expected %0d %b %h", received, m_axis_tuser,
                   m_axis_tlast, m_axis_tdata, expect_user[received], expect_last[received],
                   expect_data[received]);
          error("output beat differs from the model");
        end
        received = received + 1;
      end
    end
  end

  // SEQUENCE
  integer index;
  integer limit;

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
    traffic = 1'b0;
    first_slot = 0;
    for (lane = 0; lane < N_LANE; lane = lane + 1) begin
      next_beat[lane] = 0;
      holding[lane] = 1'b0;
    end
    load;

    // Both resets from X, then the configuration of the stimulus.
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;
    presetn = 1'b1;
    repeat (SYNC_CYCLES) @(posedge clk);
    for (index = 0; index < n_writes; index = index + 1) begin
      apb_write(write_addr[index], write_data[index]);
    end

    @(negedge clk);
    first_slot = cycle + CONFIG_GAP;
    traffic = 1'b1;
    limit = first_slot + last_at + DRAIN_CYCLES;
    while (received < n_expected && cycle < limit) begin
      @(posedge clk);
    end
    repeat (QUIET_CYCLES) @(posedge clk);

    if (received < n_expected) begin
      error("fewer output beats than expected");
    end
    if (errors == 0) begin
      $display("PASS gate case: %0d output beats equal to the model's, %0d lane beats sent",
               received, n_beats);
    end else begin
      $display("FAIL gate case: %0d errors, %0d of %0d beats received", errors, received,
               n_expected);
    end
    $finish;
  end

endmodule
