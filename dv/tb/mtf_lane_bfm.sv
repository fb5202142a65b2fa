// Input lane master: sends its queued beats of one lane on schedule.

module mtf_lane_bfm #(
    parameter integer LANE = 0
) (
    input wire clk,
    input wire bench_reset,
    output logic [tb_pkg::LANE_DATA_W-1:0] tdata,
    output logic tvalid,
    output logic tlast,
    input wire tready
);

  import tb_pkg::*;

  lane_beat_t current;
  bit holding;  // current beat is on the port and not yet accepted
  int unsigned beats_sent;

  // A beat is presented from its scheduled cycle on and held until it is
  // accepted, so the lane never waits for tready except on the beat it holds.
  always @(posedge clk) begin
    if (bench_reset) begin
      holding = 1'b0;
      beats_sent = 0;
      tvalid <= 1'b0;
      tdata <= '0;
      tlast <= 1'b0;
    end else begin
      // TRANSFER
      if (tvalid && tready) begin
        holding = 1'b0;
        beats_sent++;
        if (beat_type(tdata) == BEAT_HEADER || beat_type(tdata) == BEAT_TRAILER)
          lane_log.push_back('{cycle, LANE, tdata});
      end

      // FLUSH ON RESET
      if (lane_flush[LANE]) begin
        holding = 1'b0;
        lane_queue[LANE].delete();
        lane_flush[LANE] = 1'b0;
      end

      // NEXT BEAT
      if (!holding && lane_queue[LANE].size() != 0 && lane_queue[LANE][0].cycle <= cycle + 1) begin
        current = lane_queue[LANE].pop_front();
        holding = 1'b1;
      end
      tvalid <= holding;
      tdata <= holding ? current.data : '0;
      tlast <= holding && current.last;
    end
  end

endmodule
