// Induction invariants of the mtf_ht contract proof: the event marker of the array and the readout sequencer follow the start history.

module mtf_ht_contract_inv (
    clk,
    rst_n,
    started,
    since,
    latest_tag,
    start_hist,
    tag_hist,
    out_started,
    out_tag,
    array_start,
    array_tag,
    wait_active,
    wait_count,
    wait_tag,
    seq_active,
    seq_step,
    seq_tag
);

  `include "mtf_defs.vh"

  localparam integer AGE_W = 8;
  localparam integer HIST = T_CAND_READY;
  localparam integer EVT_AGE = 1;  // start to the array's event marker
  localparam integer WAIT_FIRST = EVT_AGE + 1;
  localparam integer LAUNCH_AGE = T_STUB_CLOSE + 1;
  localparam integer SEQ_FIRST = LAUNCH_AGE + 1;
  localparam integer SEQ_LAST = T_CAND_READY - 1;
  localparam integer FLIGHT_W = 2;

  input logic clk;
  input logic rst_n;
  input logic started;
  input logic [AGE_W-1:0] since;
  input logic [TAG_W-1:0] latest_tag;
  input logic [HIST:1] start_hist;
  input logic [HIST:1][TAG_W-1:0] tag_hist;
  input logic out_started;
  input logic [TAG_W-1:0] out_tag;
  input logic array_start;
  input logic [TAG_W-1:0] array_tag;
  input logic wait_active;
  input logic [5:0] wait_count;
  input logic [TAG_W-1:0] wait_tag;
  input logic seq_active;
  input logic [5:0] seq_step;
  input logic [TAG_W-1:0] seq_tag;

  // STARTS IN FLIGHT
  // At most one start lies in any EVENT_PERIOD ages, so two in the history.
  logic waiting;
  logic reading;
  logic [FLIGHT_W-1:0] in_flight;
  logic [FLIGHT_W-1:0] newer[HIST+2];  // starts younger than each age

  always_comb begin
    waiting = 1'b0;
    reading = 1'b0;
    for (int age = WAIT_FIRST; age <= LAUNCH_AGE; age++) waiting = waiting || start_hist[age];
    for (int age = SEQ_FIRST; age <= SEQ_LAST; age++) reading = reading || start_hist[age];
    newer[1] = '0;
    for (int age = 1; age <= HIST; age++) newer[age+1] = newer[age] + FLIGHT_W'(start_hist[age]);
    in_flight = newer[HIST+1];
  end

  always_comb begin
    if (rst_n) begin
      inv_event : assert (array_start == start_hist[EVT_AGE] && (!started || array_tag == latest_tag));
      inv_waiting : assert (wait_active == waiting);
      inv_reading : assert (seq_active == reading);
      inv_none : assert (started ? since != '0 : start_hist == '0);
      inv_latest : assert (!(started && since <= AGE_W'(HIST)) ||
                           (start_hist[since] && tag_hist[since] == latest_tag));
      inv_order : assert (started ?
          latest_tag == (out_started ? out_tag : '1) + TAG_W'(in_flight) : !out_started);
    end
  end

  for (genvar age = 1; age <= HIST; age++) begin : g_age
    always_comb begin
      if (rst_n) begin
        inv_since : assert (!start_hist[age] || (started && since <= AGE_W'(age)));
        inv_tag : assert (!start_hist[age] || tag_hist[age] == latest_tag - TAG_W'(newer[age]));
      end
    end
    for (genvar later = age + 1; later <= HIST && later < age + EVENT_PERIOD; later++) begin : g_apart
      always_comb begin
        if (rst_n) inv_apart : assert (!(start_hist[age] && start_hist[later]));
      end
    end
    if (age >= WAIT_FIRST && age <= LAUNCH_AGE) begin : g_wait
      always_comb begin
        if (rst_n) begin
          inv_wait : assert (!start_hist[age] ||
                             (wait_count == 6'(age) && wait_tag == tag_hist[age]));
        end
      end
    end
    if (age >= SEQ_FIRST && age <= SEQ_LAST) begin : g_seq
      always_comb begin
        if (rst_n) begin
          inv_seq : assert (!start_hist[age] ||
                            (seq_step == 6'(age - SEQ_FIRST) && seq_tag == tag_hist[age]));
        end
      end
    end
  end

endmodule
