// Bound assertions for the stub formatter: fixed latency, drop pulses, tags and the table port.

module mtf_stub_fmt_chk (
    clk,
    rst_n,
    s_raw_valid,
    s_raw_start,
    s_raw_tag,
    geo_req,
    geo_we,
    geo_addr,
    geo_wdata,
    geo_ack,
    geo_go,
    geo_bank,
    bank_lookup,
    m_fs_valid,
    m_fs_start,
    m_fs_tag,
    m_fs_drop
);

  `include "mtf_defs.vh"

  localparam integer MODULE_BANK_W = GEO_ADDR_W - $clog2(GEO_BANK_DEPTH);

  // A bank is free at least once per slot while its owner keeps the trailer
  // deadline. A lane that sends stubs after its deadline can keep it busy for
  // two slots at most.
  localparam integer GEO_WAIT_MAX = 2 * EVENT_PERIOD + 2;

  input logic clk;
  input logic rst_n;
  input logic [N_LANE-1:0] s_raw_valid;
  input logic s_raw_start;
  input logic [TAG_W-1:0] s_raw_tag;
  input logic geo_req;
  input logic geo_we;
  input logic [GEO_ADDR_W-1:0] geo_addr;
  input logic [GEO_W-1:0] geo_wdata;
  input logic geo_ack;
  input logic geo_go;
  input logic [MODULE_BANK_W-1:0] geo_bank;
  input logic [N_GEO_BANK-1:0] bank_lookup;
  input logic [N_LANE-1:0] m_fs_valid;
  input logic m_fs_start;
  input logic [TAG_W-1:0] m_fs_tag;
  input logic [N_LANE-1:0] m_fs_drop;

  int geo_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !geo_req || geo_ack) geo_wait <= 0;
    else geo_wait <= geo_wait + 1;
  end

  // LATENCY
  start_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_raw_start |-> ##L_FMT m_fs_start)
  else $error("no formatted start %0d cycles after the raw start", L_FMT);

  start_source :
  assert property (@(posedge clk) disable iff (!rst_n) m_fs_start |-> $past(s_raw_start, L_FMT))
  else $error("formatted start without a raw start");

  tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n) m_fs_start |-> m_fs_tag == $past(
      s_raw_tag, L_FMT
  ))
  else $error("formatted tag %0d differs from the raw tag", m_fs_tag);

  for (genvar lane = 0; lane < N_LANE; lane++) begin : gen_lane
    stub_or_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_raw_valid[lane] |-> ##L_FMT m_fs_valid[lane] != m_fs_drop[lane])
    else $error("lane %0d raw stub neither formatted nor dropped", lane);

    output_source :
    assert property (@(posedge clk) disable iff (!rst_n)
        m_fs_valid[lane] || m_fs_drop[lane] |-> $past(
        s_raw_valid[lane], L_FMT
    ))
    else $error("lane %0d formatted or dropped stub without a raw stub", lane);
  end

  // TABLE PORT
  table_access_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) geo_go |-> !bank_lookup[geo_bank[$clog2(
      N_GEO_BANK
  )-1:0]])
  else $error("table access in a lookup cycle of bank %0d", geo_bank);

  ack_for_request :
  assert property (@(posedge clk) disable iff (!rst_n) geo_ack |-> geo_req)
  else $error("geo_ack without a request");

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n) geo_req && !geo_ack |=> geo_req && $stable(
      geo_we
  ) && $stable(
      geo_addr
  ) && $stable(
      geo_wdata
  ))
  else $error("table request dropped or changed before its acknowledge");

  request_served :
  assert property (@(posedge clk) disable iff (!rst_n) geo_wait <= GEO_WAIT_MAX)
  else $error("table request waiting for %0d cycles", geo_wait);

endmodule

bind mtf_stub_fmt mtf_stub_fmt_chk u_mtf_stub_fmt_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_raw_valid(s_raw_valid),
    .s_raw_start(s_raw_start),
    .s_raw_tag  (s_raw_tag),
    .geo_req    (geo_req),
    .geo_we     (geo_we),
    .geo_addr   (geo_addr),
    .geo_wdata  (geo_wdata),
    .geo_ack    (geo_ack),
    .geo_go     (geo_go),
    .geo_bank   (geo_bank),
    .bank_lookup(bank_lookup),
    .m_fs_valid (m_fs_valid),
    .m_fs_start (m_fs_start),
    .m_fs_tag   (m_fs_tag),
    .m_fs_drop  (m_fs_drop)
);
