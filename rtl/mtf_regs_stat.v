// Event counters, sticky status bits and the slot status of the register file.

module mtf_regs_stat (
    clk,
    presetn,
    cnt_clr,
    status_clear,
    stat_release,
    stat_late,
    slot_locked,
    close_valid,
    close_tag,
    close_status,
    stat_stub_drop,
    stat_cand_ovf,
    stat_list_full_valid,
    stat_list_full_count,
    stat_fit_drop,
    stat_sat,
    stat_track_ovf,
    stat_trunc,
    stat_evt_drop,
    stat_abort,
    stat_track_sent,
    stat_vtx,
    status,
    counters,
    slot_status
);

  `include "mtf_defs.vh"

  localparam integer CNT_W = 32;
  localparam integer N_EVENT_CNT = 10;  // EVENT_CNT to VTX_CNT
  localparam integer N_CNT = N_EVENT_CNT + N_LANE;
  localparam integer LANE_CNT_W = $clog2(N_LANE + 1);
  localparam integer COMB_CNT_W = $clog2(N_COMB + 1);
  localparam integer LIST_CNT_W = 16;
  // STATUS bits
  localparam integer ST_STUB_DROP = 16;
  localparam integer ST_CAND_OVF = 17;
  localparam integer ST_LIST_FULL = 18;
  localparam integer ST_FIT_DROP = 19;
  localparam integer ST_TRACK_OVF = 20;
  localparam integer ST_OUT_TRUNC = 21;
  localparam integer ST_EVT_DROP = 22;
  localparam integer ST_KF_SAT = 23;
  localparam integer ST_OUT_ABORT = 24;
  // Counter index, address 0x050 + 4 n, then LANE_ERR_CNT from N_EVENT_CNT
  localparam integer C_EVENT = 0;
  localparam integer C_TRACK = 1;
  localparam integer C_STUB_DROP = 2;
  localparam integer C_LIST_FULL = 3;
  localparam integer C_FIT_DROP = 4;
  localparam integer C_EVT_DROP = 5;
  localparam integer C_TRUNC = 6;
  localparam integer C_CAND_OVF = 7;
  localparam integer C_LATE = 8;
  localparam integer C_VTX = 9;

  // PORTS
  input wire clk;
  input wire presetn;
  input wire cnt_clr;
  input wire [31:0] status_clear;
  input wire stat_release;
  input wire [N_LANE-1:0] stat_late;
  input wire slot_locked;
  input wire close_valid;
  input wire [TAG_W-1:0] close_tag;
  input wire [N_LANE*LSTAT_W-1:0] close_status;
  input wire [N_LANE-1:0] stat_stub_drop;
  input wire stat_cand_ovf;
  input wire stat_list_full_valid;
  input wire [LIST_CNT_W-1:0] stat_list_full_count;
  input wire [N_COMB-1:0] stat_fit_drop;
  input wire stat_sat;
  input wire stat_track_ovf;
  input wire stat_trunc;
  input wire stat_evt_drop;
  input wire stat_abort;
  input wire stat_track_sent;
  input wire stat_vtx;
  output reg [31:0] status;
  output wire [N_CNT*CNT_W-1:0] counters;
  output wire [31:0] slot_status;

  // INCREMENTS
  // Registered first, so that each counter stage holds one 32-bit add.
  wire [N_LANE-1:0] lane_bad;
  wire [LANE_CNT_W-1:0] stub_drop_sum;
  wire [LANE_CNT_W-1:0] late_sum;
  wire [COMB_CNT_W-1:0] fit_drop_sum;

  genvar gi;
  generate
    for (gi = 0; gi < N_LANE; gi = gi + 1) begin : g_lane
      assign lane_bad[gi] = close_valid && close_status[gi*LSTAT_W+:LSTAT_W] != LSTAT_OK;
    end
  endgenerate

  mtf_track_sel_popcount #(
      .WIDTH(N_LANE)
  ) u_stub_drop_sum (
      .bits (stat_stub_drop),
      .count(stub_drop_sum)
  );

  mtf_track_sel_popcount #(
      .WIDTH(N_LANE)
  ) u_late_sum (
      .bits (stat_late),
      .count(late_sum)
  );

  mtf_track_sel_popcount #(
      .WIDTH(N_COMB)
  ) u_fit_drop_sum (
      .bits (stat_fit_drop),
      .count(fit_drop_sum)
  );

  reg inc_release_reg;
  reg inc_track_reg;
  reg [LANE_CNT_W-1:0] inc_stub_drop_reg;
  reg [LIST_CNT_W-1:0] inc_list_full_reg;
  reg [COMB_CNT_W-1:0] inc_fit_drop_reg;
  reg inc_evt_drop_reg;
  reg inc_trunc_reg;
  reg inc_cand_ovf_reg;
  reg inc_vtx_reg;
  reg [LANE_CNT_W-1:0] inc_late_reg;
  reg [N_LANE-1:0] inc_lane_reg;
  reg [31:0] status_set_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      inc_release_reg <= 1'b0;
      inc_track_reg <= 1'b0;
      inc_stub_drop_reg <= {LANE_CNT_W{1'b0}};
      inc_list_full_reg <= {LIST_CNT_W{1'b0}};
      inc_fit_drop_reg <= {COMB_CNT_W{1'b0}};
      inc_evt_drop_reg <= 1'b0;
      inc_trunc_reg <= 1'b0;
      inc_cand_ovf_reg <= 1'b0;
      inc_vtx_reg <= 1'b0;
      inc_late_reg <= {LANE_CNT_W{1'b0}};
      inc_lane_reg <= {N_LANE{1'b0}};
      status_set_reg <= 32'd0;
    end else begin
      inc_release_reg <= stat_release;
      inc_track_reg <= stat_track_sent;
      inc_stub_drop_reg <= stub_drop_sum;
      inc_list_full_reg <= stat_list_full_valid ? stat_list_full_count : {LIST_CNT_W{1'b0}};
      inc_fit_drop_reg <= fit_drop_sum;
      inc_evt_drop_reg <= stat_evt_drop;
      inc_trunc_reg <= stat_trunc;
      inc_cand_ovf_reg <= stat_cand_ovf;
      inc_vtx_reg <= stat_vtx;
      inc_late_reg <= late_sum;
      inc_lane_reg <= lane_bad;
      status_set_reg <= 32'd0;
      status_set_reg[N_LANE-1:0] <= lane_bad | stat_late;
      status_set_reg[ST_STUB_DROP] <= |stat_stub_drop;
      status_set_reg[ST_CAND_OVF] <= stat_cand_ovf;
      status_set_reg[ST_LIST_FULL] <= stat_list_full_valid &&
          stat_list_full_count != {LIST_CNT_W{1'b0}};
      status_set_reg[ST_FIT_DROP] <= |stat_fit_drop;
      status_set_reg[ST_TRACK_OVF] <= stat_track_ovf;
      status_set_reg[ST_OUT_TRUNC] <= stat_trunc;
      status_set_reg[ST_EVT_DROP] <= stat_evt_drop;
      status_set_reg[ST_KF_SAT] <= stat_sat;
      status_set_reg[ST_OUT_ABORT] <= stat_abort;
    end
  end

  // COUNTERS
  wire [CNT_W-1:0] increment[0:N_CNT-1];

  assign increment[C_EVENT] = {{(CNT_W - 1) {1'b0}}, inc_release_reg};
  assign increment[C_TRACK] = {{(CNT_W - 1) {1'b0}}, inc_track_reg};
  assign increment[C_STUB_DROP] = {{(CNT_W - LANE_CNT_W) {1'b0}}, inc_stub_drop_reg};
  assign increment[C_LIST_FULL] = {{(CNT_W - LIST_CNT_W) {1'b0}}, inc_list_full_reg};
  assign increment[C_FIT_DROP] = {{(CNT_W - COMB_CNT_W) {1'b0}}, inc_fit_drop_reg};
  assign increment[C_EVT_DROP] = {{(CNT_W - 1) {1'b0}}, inc_evt_drop_reg};
  assign increment[C_TRUNC] = {{(CNT_W - 1) {1'b0}}, inc_trunc_reg};
  assign increment[C_CAND_OVF] = {{(CNT_W - 1) {1'b0}}, inc_cand_ovf_reg};
  assign increment[C_LATE] = {{(CNT_W - LANE_CNT_W) {1'b0}}, inc_late_reg};
  assign increment[C_VTX] = {{(CNT_W - 1) {1'b0}}, inc_vtx_reg};

  genvar gc;
  generate
    for (gi = 0; gi < N_LANE; gi = gi + 1) begin : g_lane_inc
      assign increment[N_EVENT_CNT+gi] = {{(CNT_W - 1) {1'b0}}, inc_lane_reg[gi]};
    end

    // Counters wrap, and a clear wins over an increment in the same cycle
    for (gc = 0; gc < N_CNT; gc = gc + 1) begin : g_cnt
      reg [CNT_W-1:0] count_reg;

      always @(posedge clk) begin
        if (!presetn || cnt_clr) begin
          count_reg <= {CNT_W{1'b0}};
        end else begin
          count_reg <= count_reg + increment[gc];
        end
      end

      assign counters[gc*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  // STATUS
  // A bit set by the hardware in the cycle of its W1C write stays set.
  always @(posedge clk) begin
    if (!presetn) begin
      status <= 32'd0;
    end else begin
      status <= (status & ~status_clear) | status_set_reg;
    end
  end

  // SLOT STATUS
  reg [TAG_W-1:0] last_tag_reg;
  reg locked_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      last_tag_reg <= {TAG_W{1'b0}};
      locked_reg   <= 1'b0;
    end else begin
      locked_reg <= slot_locked;
      if (close_valid) begin
        last_tag_reg <= close_tag;
      end
    end
  end

  assign slot_status = {{(32 - 4 - TAG_W) {1'b0}}, last_tag_reg, 3'b000, locked_reg};

endmodule
