// Output stream sink: tready patterns, beat recording and the received beats file.

module mtf_out_bfm (
    input wire clk,
    input wire bench_reset,
    input wire checks_off,  // datapath in or entering reset
    input wire [tb_pkg::OUT_DATA_W-1:0] tdata,
    input wire [tb_pkg::OUT_USER_W-1:0] tuser,
    input wire tlast,
    input wire tvalid,
    output logic tready
);

  import tb_pkg::*;

  int fd;
  bit pending;  // a beat is on the port and not yet accepted
  longint unsigned first;
  logic [31:0] random_state;
  int unsigned random_left;
  int tracks_left;  // tracks of the open frame still to come, from its header

  // STALL FIGURES
  int unsigned seed_value;
  longint unsigned low_cycles;  // tready low, planned or random
  longint unsigned random_low_cycles;
  int unsigned random_stalls;
  logic [31:0] pattern_sum;  // cycles of the random stalls, folded

  function void open(string path);
    fd = $fopen(path, "w");
    if (fd == 0) error($sformatf("cannot write received beats to %s", path));
  endfunction

  function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction

  function void seed(int unsigned value);
    seed_value = value;
    random_state = value == 0 ? 32'h1 : value;
  endfunction

  function string stall_figures();
    if (random_stalls == 0) return $sformatf("tready low in %0d cycles, none at random", low_cycles);
    return $sformatf(
        "tready low in %0d cycles, %0d of them in %0d random stalls from seed %0d (pattern %08h)",
        low_cycles, random_low_cycles, random_stalls, seed_value, pattern_sum);
  endfunction

  // xorshift32, so that a seed gives the same pattern on every simulator
  function automatic logic [31:0] random_next();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic string kind(logic [OUT_USER_W-1:0] user);
    case (user)
      OBEAT_HEADER: return "H";
      OBEAT_TRACK: return "K";
      OBEAT_TRAILER: return "R";
      default: return "?";
    endcase
  endfunction

  always @(posedge clk) begin
    bit ready;
    bit random_low;
    if (bench_reset) begin
      pending = 1'b0;
      tracks_left = 0;
      random_left = 0;
      low_cycles = 0;
      random_low_cycles = 0;
      random_stalls = 0;
      pattern_sum = '0;
      tready <= 1'b1;
    end else begin
      // RECORD
      if (!tready) begin
        sink_last_low = cycle;
        sink_ever_low = 1'b1;
        low_cycles++;
      end
      if (tvalid && !pending) begin
        pending = 1'b1;
        first = cycle;
      end
      if (!tvalid) pending = 1'b0;
      if (tvalid && tready) begin
        out_log.push_back('{first, cycle, tuser, tdata, tlast});
        if (fd != 0) $fdisplay(fd, "%s %032h", kind(tuser), tdata);
        if (trace)
          $display("TRACE cycle %0d output %s %032h, presented in cycle %0d", cycle, kind(tuser),
                   tdata, first);
        pending = 1'b0;
        if (tuser == OBEAT_HEADER) tracks_left = int'(tdata[HEAD_N_TRACKS_LSB+:NCAND_W]);
        else if (tuser == OBEAT_TRACK && tracks_left > 0) tracks_left--;
      end

      // NEXT TREADY
      ready = 1'b1;
      random_low = 1'b0;
      if (sink_mode == SINK_RANDOM) begin
        if (random_left != 0) begin
          random_low = 1'b1;
          random_left--;
        end else if (random_next() % 16 == 0) begin
          random_low = 1'b1;
          random_left = random_next() % 3;
          random_stalls++;
          pattern_sum = {pattern_sum[30:0], pattern_sum[31]} ^ 32'(cycle);
        end
      end
      if (random_low) begin
        ready = 1'b0;
        random_low_cycles++;
      end
      if (sink_stall_left != 0) begin
        ready = 1'b0;
        sink_stall_left--;
      end
      if (sink_hold) ready = 1'b0;
      tready <= ready;
    end
  end

  // STREAM RULES
  a_hold :
  assert property (@(posedge clk) disable iff (checks_off || bench_reset)
      tvalid && !tready |=> tvalid && $stable(tdata) && $stable(tuser) && $stable(tlast))
  else error("m_axis beat withdrawn or changed before its transfer");

  a_type :
  assert property (@(posedge clk) disable iff (checks_off || bench_reset)
      tvalid |-> tuser != 0 && tlast == (tuser == OBEAT_TRAILER))
  else error($sformatf("m_axis beat with tuser %0d and tlast %0d", tuser, tlast));

  // With tready high the tracks of a frame follow on consecutive cycles. A
  // header sent after its due cycle may have one idle cycle after it, and
  // the trailer waits for S + D_VTX, which the scoreboard checks.
  a_no_gap :
  assert property (@(posedge clk) disable iff (checks_off || bench_reset)
      tvalid && tready && tuser == OBEAT_TRACK && tracks_left > 1 |=> tvalid)
  else error("gap between the tracks of an output frame");

endmodule
