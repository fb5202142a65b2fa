// Cover points of every lane error and frame hazard, bound into mtf_link_lane.

module mtf_link_cover_chk (
    input logic clk,
    input logic rst_n,
    input logic hdr_join,
    input logic header_late,
    input logic lane_id_bad,
    input logic in_last,
    input logic frame_open,
    input logic overdue,
    input logic is_stub,
    input logic is_trailer,
    input logic is_invalid,
    input logic stub_limit_reached,
    input logic crc_match,
    input logic count_match,
    input logic close,
    input logic [2:0] status_eval
);

  `include "mtf_defs.vh"

  wire live = frame_open && !overdue;

  // PROTOCOL ERRORS
  c_lane_id_bad :
  cover property (@(posedge clk) disable iff (!rst_n) hdr_join && lane_id_bad);
  c_header_tlast :
  cover property (@(posedge clk) disable iff (!rst_n) hdr_join && in_last);
  c_stub_tlast :
  cover property (@(posedge clk) disable iff (!rst_n) live && is_stub && in_last);
  c_trailer_no_tlast :
  cover property (@(posedge clk) disable iff (!rst_n) live && is_trailer && !in_last);
  c_count_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) live && is_trailer && !count_match);
  c_invalid_beat :
  cover property (@(posedge clk) disable iff (!rst_n) live && is_invalid);

  // FRAME HAZARDS
  c_crc_bad :
  cover property (@(posedge clk) disable iff (!rst_n) live && is_trailer && !crc_match);
  c_stub_over_limit :
  cover property (@(posedge clk) disable iff (!rst_n) live && is_stub && stub_limit_reached);
  c_header_late :
  cover property (@(posedge clk) disable iff (!rst_n) header_late);
  c_frame_overdue :
  cover property (@(posedge clk) disable iff (!rst_n) frame_open && overdue);

  // STATUS AT CLOSE
  c_close_ok :
  cover property (@(posedge clk) disable iff (!rst_n) close && status_eval == LSTAT_OK);
  c_close_missing :
  cover property (@(posedge clk) disable iff (!rst_n) close && status_eval == LSTAT_MISSING);
  c_close_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) close && status_eval == LSTAT_MISMATCH);
  c_close_crc :
  cover property (@(posedge clk) disable iff (!rst_n) close && status_eval == LSTAT_CRC);
  c_close_protocol :
  cover property (@(posedge clk) disable iff (!rst_n) close && status_eval == LSTAT_PROTOCOL);
  c_close_overlong :
  cover property (@(posedge clk) disable iff (!rst_n) close && status_eval == LSTAT_OVERLONG);
  c_close_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) close && status_eval == LSTAT_TRUNCATED);

endmodule

bind mtf_link_lane mtf_link_cover_chk u_mtf_link_cover_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .hdr_join          (hdr_join),
    .header_late       (header_late),
    .lane_id_bad       (lane_id_bad),
    .in_last           (in_last_reg),
    .frame_open        (frame_open),
    .overdue           (overdue_reg),
    .is_stub           (is_stub),
    .is_trailer        (is_trailer),
    .is_invalid        (is_invalid),
    .stub_limit_reached(stub_count_reg >= STUB_LIMIT),
    .crc_match         (crc_match),
    .count_match       (count_match),
    .close             (close),
    .status_eval       (status_eval)
);
