// Hough transform unit: the cell array and its readout.

module mtf_ht (
    clk,
    rst_n,
    s_fs_valid,
    s_fs_stub,
    s_fs_start,
    s_fs_tag,
    s_good_valid,
    s_good_tag,
    s_good_mask,
    cfg_ht_thresh,
    cfg_r_nom,
    cfg_ht_kr,
    cfg_collect_margin,
    m_cand_valid,
    m_cand_tag,
    m_cand_count,
    m_cand_ovf,
    m_cand_data
);

  `include "mtf_defs.vh"

`ifdef MTF_WIDE
  localparam integer STAGE_PAIRS = 2;  // column pairs per wave stage and read
`else
  localparam integer STAGE_PAIRS = 1;
`endif
  localparam integer PAIR_W = COL_W - 1;
  localparam integer STAGE_W = STAGE_PAIRS * N_LANE * N_BIN;

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire [N_LANE-1:0] s_fs_valid;
  input wire [N_LANE*FSTUB_W-1:0] s_fs_stub;
  input wire s_fs_start;
  input wire [TAG_W-1:0] s_fs_tag;
  input wire s_good_valid;
  input wire [TAG_W-1:0] s_good_tag;
  input wire [N_LANE-1:0] s_good_mask;
  input wire [2:0] cfg_ht_thresh;
  input wire [N_LAYER*R_W-1:0] cfg_r_nom;
  input wire [HT_KR_W-1:0] cfg_ht_kr;
  input wire [WIN16_W-1:0] cfg_collect_margin;
  output wire m_cand_valid;
  output wire [TAG_W-1:0] m_cand_tag;
  output wire [NCAND_W-1:0] m_cand_count;
  output wire m_cand_ovf;
  output wire [N_CAND*CREC_W-1:0] m_cand_data;

  // ARRAY
  wire               evt_start;
  wire [  TAG_W-1:0] evt_tag;
  wire               evt_page;
  wire               rd_en;
  wire               rd_page;
  wire [ PAIR_W-1:0] rd_pair;
  wire [STAGE_W-1:0] rd_lower;
  wire [STAGE_W-1:0] rd_upper;

  mtf_ht_array u_array (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_fs_valid (s_fs_valid),
      .s_fs_stub  (s_fs_stub),
      .s_fs_start (s_fs_start),
      .s_fs_tag   (s_fs_tag),
      .rd_en      (rd_en),
      .rd_page    (rd_page),
      .rd_pair    (rd_pair),
      .rd_lower   (rd_lower),
      .rd_upper   (rd_upper),
      .m_evt_start(evt_start),
      .m_evt_tag  (evt_tag),
      .m_evt_page (evt_page)
  );

  // READOUT
  mtf_ht_readout u_readout (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_evt_start       (evt_start),
      .s_evt_tag         (evt_tag),
      .s_evt_page        (evt_page),
      .s_good_valid      (s_good_valid),
      .s_good_tag        (s_good_tag),
      .s_good_mask       (s_good_mask),
      .cfg_ht_thresh     (cfg_ht_thresh),
      .cfg_r_nom         (cfg_r_nom),
      .cfg_ht_kr         (cfg_ht_kr),
      .cfg_collect_margin(cfg_collect_margin),
      .rd_en             (rd_en),
      .rd_page           (rd_page),
      .rd_pair           (rd_pair),
      .rd_lower          (rd_lower),
      .rd_upper          (rd_upper),
      .m_cand_valid      (m_cand_valid),
      .m_cand_tag        (m_cand_tag),
      .m_cand_count      (m_cand_count),
      .m_cand_ovf        (m_cand_ovf),
      .m_cand_data       (m_cand_data)
  );

endmodule
