// Shared sizes, formats and schedule offsets of the Martigny-TF block.

// Included inside every module body. Define MTF_SMALL for the formal
// configuration (2 lanes, 4 x 8 array, 2 engines), and MTF_WIDE for the
// wide array (64 columns, 8 in the small configuration).

// SIZES
`ifdef MTF_SMALL
localparam integer N_LANE = 2;
localparam integer LANES_PER_LAYER = 1;    // lane l is layer l
localparam integer N_STUB = 4;             // stubs per lane per event
`ifdef MTF_WIDE
localparam integer N_COL = 8;              // q/pT columns
`else
localparam integer N_COL = 4;
`endif
localparam integer N_BIN = 8;              // phi0 bins
localparam integer N_CAND = 4;
localparam integer N_ENGINE = 2;
localparam integer N_GEO_BANK = 4;
`else
localparam integer N_LANE = 12;
localparam integer LANES_PER_LAYER = 2;    // lanes 2 l and 2 l + 1 are layer l
localparam integer N_STUB = 32;
`ifdef MTF_WIDE
localparam integer N_COL = 64;
`else
localparam integer N_COL = 32;
`endif
localparam integer N_BIN = 64;
localparam integer N_CAND = 24;
localparam integer N_ENGINE = 8;
localparam integer N_GEO_BANK = 16;
`endif
localparam integer N_LAYER = N_LANE / LANES_PER_LAYER;
localparam integer N_LIST = 4;             // stubs per layer per candidate
localparam integer N_COMB = 2;             // fit jobs per candidate
localparam integer N_FIT = N_CAND * N_COMB;
localparam integer N_TRACK = N_CAND;       // tracks sent per event
localparam integer N_ROUND = 6;            // KF updates per fit
localparam integer KF_RING = 16;           // slots per engine ring
localparam integer GEO_BANK_DEPTH = 64;
localparam integer N_GEO = N_GEO_BANK * GEO_BANK_DEPTH;
localparam integer EVENT_PERIOD = 36;
localparam integer SKEW_MAX = 8;           // header window, inclusive
localparam integer DESKEW_DEPTH = 24;
localparam integer RECORD_DEPTH = 16;
localparam integer PENDING_DEPTH = 16;

// INDEX WIDTHS
localparam integer LANE_W = 4;
localparam integer SLOT_W = $clog2(N_STUB);
localparam integer COUNT_W = SLOT_W + 1;   // 0..N_STUB
localparam integer COL_W = $clog2(N_COL);
localparam integer BIN_W = $clog2(N_BIN);
localparam integer RANK_W = 5;             // candidate rank
localparam integer GEO_ADDR_W = 10;
localparam integer TAG_W = 4;              // event sequence number mod 16
localparam integer FIT_ID_W = RANK_W + 1;  // {rank, combination}

// LANE BEAT (64 bits)
localparam integer LANE_DATA_W = 64;
localparam [1:0] BEAT_HEADER = 2'b01;
localparam [1:0] BEAT_STUB = 2'b10;
localparam [1:0] BEAT_TRAILER = 2'b11;
localparam integer BEAT_TYPE_LSB = 62;
// header
localparam integer HDR_EVENT_LSB = 0;
localparam integer EVENT_ID_W = 24;
localparam integer HDR_BUNCH_LSB = 24;
localparam integer BUNCH_ID_W = 12;
localparam integer HDR_LANE_LSB = 58;
// stub
`ifdef MTF_WIDE
localparam integer STUB_BEND_LSB = 32;
localparam integer BEND_W = 7;             // signed, half-strips
`else
localparam integer STUB_BEND_LSB = 0;
localparam integer BEND_W = 5;
`endif
localparam integer STUB_SEG_LSB = 5;
localparam integer SEG_W = 5;
localparam integer STUB_STRIP_LSB = 10;
localparam integer STRIP_W = 12;           // half-strips
localparam integer STUB_MODULE_LSB = 22;
localparam integer STUB_BEND_END = STUB_BEND_LSB + BEND_W;
localparam integer STUB_MODULE_END = STUB_MODULE_LSB + GEO_ADDR_W;
// stub beat bits that pass link_rx, up to the module ID or the wide bend
localparam integer RAW_STUB_W = (STUB_BEND_END > STUB_MODULE_END) ? STUB_BEND_END : STUB_MODULE_END;
// trailer
localparam integer TRL_CRC_LSB = 0;
localparam integer CRC_W = 16;
localparam integer TRL_COUNT_LSB = 16;
localparam integer TRL_COUNT_W = 6;
localparam [15:0] CRC_POLY = 16'h1021;
localparam [15:0] CRC_INIT = 16'hFFFF;
localparam [15:0] CRC_XOROUT = 16'hFFFF;

// LANE STATUS CODES
localparam integer LSTAT_W = 3;
localparam [2:0] LSTAT_OK = 3'd0;
localparam [2:0] LSTAT_MISSING = 3'd1;     // no header in the window
localparam [2:0] LSTAT_MISMATCH = 3'd2;    // event or bunch ID differs
localparam [2:0] LSTAT_CRC = 3'd3;
localparam [2:0] LSTAT_PROTOCOL = 3'd4;    // bad beat, lane ID, count or tlast
localparam [2:0] LSTAT_OVERLONG = 3'd5;    // more than N_STUB stubs
localparam [2:0] LSTAT_TRUNCATED = 3'd6;   // no trailer by window close

// GLOBAL COORDINATES
localparam integer PHI_W = 20;             // signed, LSB = bin / 4096
localparam integer PHI_BIN_SHIFT = 12;     // phi LSBs per HT bin = 2^12
localparam integer R_W = 16;               // unsigned, LSB = 1/32 mm
localparam integer Z_W = 16;               // signed, LSB = 1/16 mm
localparam integer INC_W = 16;             // HT increment, 1/16 phi LSB
localparam integer SECTOR_BINS = 60;       // owned phi0 range, HT bins

// GEOMETRY ENTRY (96 bits, three 32-bit words)
localparam integer GEO_W = 96;
localparam integer GEO_PHI_REF_LSB = 0;    // word 0 [19:0], signed
localparam integer GEO_DZ_LSB = 20;        // word 0 [31:20], z LSB per segment
localparam integer GEO_DZ_W = 12;
localparam integer GEO_DPHI_LSB = 32;      // word 1 [17:0], 2^-11 phi LSB
localparam integer GEO_DPHI_W = 18;
localparam integer GEO_DPHI_FRAC = 11;
localparam integer GEO_BSCALE_LSB = 50;    // word 1 [27:18], signed, 1/64 col
localparam integer GEO_BSCALE_W = 10;
localparam integer GEO_OVL_LSB = 60;       // word 1 [29:28]
localparam integer GEO_VALID_BIT = 63;     // word 1 [31]
localparam integer GEO_RSVD_BIT = 62;      // word 1 [30], reserved
localparam integer GEO_R_LSB = 64;         // word 2 [15:0]
localparam integer GEO_ZREF_LSB = 80;      // word 2 [31:16], signed
localparam integer BEND_WIN_W = 10;        // 1/64 column
localparam integer HT_KR_W = 18;

// FORMATTED STUB (stub_fmt -> stub_buf, ht_array)
localparam integer FSTUB_W = PHI_W + R_W + Z_W + INC_W + 2 * COL_W + 2;
localparam integer FS_PHI_LSB = 0;
localparam integer FS_R_LSB = FS_PHI_LSB + PHI_W;
localparam integer FS_Z_LSB = FS_R_LSB + R_W;
localparam integer FS_INC_LSB = FS_Z_LSB + Z_W;
localparam integer FS_COL_LO_LSB = FS_INC_LSB + INC_W;
localparam integer FS_COL_HI_LSB = FS_COL_LO_LSB + COL_W;
localparam integer FS_WIN_VALID_BIT = FS_COL_HI_LSB + COL_W;
localparam integer FS_OVL_BIT = FS_WIN_VALID_BIT + 1;

// STUB REFERENCE {lane, slot}
localparam integer REF_W = LANE_W + SLOT_W;

// KALMAN STATE AND TRACK FIELDS
localparam integer QPT_W = 18;             // KF q/pT, LSB = column / 4096
localparam integer COT_W = 16;             // cot(theta), LSB = 2^-12
localparam integer CHI2_W = 8;             // per view, LSB = 1/8, saturating

// KALMAN FORMATS
localparam integer VAR_W = 16;             // VAR_PHI, VAR_Z registers
localparam integer KF_X_W = 24;            // state x1, x2
localparam integer KF_X_FRAC = 4;          // x2 bits below the phi or z LSB
localparam integer KF_COT_FRAC = 7;        // r-z x1 bits below the COT LSB
localparam integer KF_A_SHIFT = 16;        // slope (r - r_ref) / 2^16
localparam integer KF_P_W = 32;            // P11, Q12, P22, unsigned
localparam integer KF_P0_LOG2 = 31;        // seed P11 = P22 = 2^31
localparam integer KF_D0_EXP = 46;         // seed D = 2^16 * 2^46
localparam integer KF_MANT_W = 18;         // signed, 2^16 <= |M| < 2^17
localparam integer KF_FMANT_W = 17;        // float mantissa, unsigned
localparam integer KF_EXP_W = 8;           // float exponent, signed
localparam integer KF_V_W = 28;
localparam integer KF_S_W = 34;
localparam integer KF_RES_W = 26;
localparam integer KF_PH_W = 34;           // v1 = (P h)_1, v2 = (P h)_2
localparam integer KF_RECIP_W = 17;        // y, 1/S = y * 2^-(L+17)
localparam integer KF_RECIP_INDEX_W = 8;
localparam integer KF_RECIP_ONE = 33;      // y0 ~ 2^33 / s
localparam integer KF_NEWTON_SHIFT = 25;
localparam integer KF_VAR_SHIFT_RPHI = 8;
localparam integer KF_VAR_SHIFT_RZ = 11;
localparam integer KF_PROD_SHIFT = 17;     // gain mantissa products
localparam integer KF_CHI2_W = 16;         // LSB 2^-8, saturating
localparam integer KF_CHI2_FRAC = 8;
localparam integer KF_MARGIN_SHIFT = 13;   // covariance margin 2^-13
localparam integer KF_KR_MIN = 4096;
`ifdef MTF_WIDE
localparam integer KF_KR_MAX = 196607;     // seed x2 stays inside KF_X_W
`else
localparam integer KF_KR_MAX = 262143;
`endif

// OUTPUT BEAT (128 bits, tuser gives the beat type)
localparam integer OUT_DATA_W = 128;
localparam integer OUT_USER_W = 2;
localparam [1:0] OBEAT_HEADER = 2'b01;
localparam [1:0] OBEAT_TRACK = 2'b10;
localparam [1:0] OBEAT_TRAILER = 2'b11;
// track beat
localparam integer TRK_QPT_LSB = 0;        // 17 b signed, LSB = column / 2^TRK_QPT_FRAC
localparam integer TRK_QPT_W = 17;
`ifdef MTF_WIDE
localparam integer TRK_QPT_FRAC = 10;
`else
localparam integer TRK_QPT_FRAC = 11;
`endif
localparam integer TRK_PHI0_LSB = 17;      // 18 b signed, phi LSB
localparam integer TRK_PHI0_W = 18;
localparam integer TRK_COT_LSB = 35;       // 14 b signed, LSB = 2^-12
localparam integer TRK_COT_W = 14;
localparam integer TRK_Z0_LSB = 49;        // 14 b signed, LSB = 1/16 mm
localparam integer TRK_Z0_W = 14;
localparam integer TRK_CHI2_RPHI_LSB = 63;
localparam integer TRK_CHI2_RZ_LSB = 71;
localparam integer TRK_MASK_LSB = 79;      // 6 b layer mask
localparam integer TRK_REF_LSB = 85;       // 6 x {lane select, slot}
localparam integer TRK_REF_W = 6;
localparam integer TRK_FIT_ID_LSB = 121;
localparam integer TRK_SAT_BIT = 127;
// header beat
localparam integer OHDR_EVENT_LSB = 0;
localparam integer OHDR_BUNCH_LSB = 24;
localparam integer OHDR_STATUS_LSB = 36;   // lane i at + 3 i
localparam integer OHDR_NTRACKS_LSB = 72;
localparam integer OHDR_NCAND_LSB = 77;
localparam integer OHDR_CAND_OVF_BIT = 82;
localparam integer OHDR_LIST_FULL_BIT = 83;
localparam integer OHDR_FIT_DROP_BIT = 84;
localparam integer OHDR_TRACK_OVF_BIT = 85;
localparam integer OHDR_SAT_BIT = 86;
localparam integer OHDR_TAG_LSB = 87;
localparam integer OHDR_DROPPED_LSB = 91;
localparam integer OHDR_NSTUBS_LSB = 99;
localparam integer OHDR_NDROP_LSB = 108;
localparam integer OHDR_NOVL_LSB = 116;
// trailer beat
localparam integer OTRL_NSENT_LSB = 0;
localparam integer OTRL_NCUT_LSB = 5;
localparam integer OTRL_TRUNC_BIT = 10;
localparam integer OTRL_ABORT_BIT = 11;
localparam integer OTRL_EVENT_LSB = 12;
localparam integer OTRL_TAG_LSB = 36;
localparam integer OTRL_VTX_VALID_BIT = 40;
localparam integer OTRL_VTX_Z0_LSB = 41;
localparam integer OTRL_VTX_SUM_LSB = 57;
localparam integer OTRL_VTX_MASK_LSB = 70;
localparam integer OTRL_VTX_MASK_W = 24;

// VERTEX HISTOGRAM
localparam integer VTX_N_BIN = 128;
localparam integer VTX_BIN_W = 7;
localparam integer VTX_SHIFT_W = 4;        // VTX_BIN_SHIFT, 4 to 8
localparam integer VTX_SHIFT_MIN = 4;
localparam integer VTX_SHIFT_MAX = 8;
localparam integer VTX_N_WEIGHT = 32;
localparam integer VTX_WEIGHT_W = 8;
localparam integer VTX_QPT_SHIFT = TRK_QPT_FRAC - 1;  // weight index, half columns
localparam integer VTX_SUM_W = 13;         // 24 x 255 = 6120
localparam integer VTX_SUM_MAX = 6120;
localparam integer VTX_Z0_W = 16;          // bin centre, z LSB
localparam integer VTX_WIN_W = 16;
localparam integer VTX_LAYERS_W = 3;
// selected track (track_sel -> z0_hist), two per cycle
localparam integer VT_Z0_LSB = 0;          // TRK_Z0_W, signed
localparam integer VT_QPT_LSB = VT_Z0_LSB + TRK_Z0_W;      // |QPT|, TRK_QPT_W, unsigned
localparam integer VT_LAYERS_LSB = VT_QPT_LSB + TRK_QPT_W; // layer count
localparam integer VT_SAT_BIT = VT_LAYERS_LSB + VTX_LAYERS_W;
localparam integer VT_INDEX_LSB = VT_SAT_BIT + 1;          // sent order, NCAND_W
localparam integer VT_W = VT_INDEX_LSB + 5;

// KALMAN ENGINE STATE (per view; the x part enters the update KF_X_LATE cycles after P)
`ifdef MTF_WIDE
localparam integer KF_VR_W = VAR_W + 2;    // min(max(VAR + MS, 1), 2^18 - 1)
`else
localparam integer KF_VR_W = VAR_W + 1;    // max(VAR + MS, 1)
`endif
localparam integer KF_PS_P11_LSB = 0;
localparam integer KF_PS_Q12_LSB = KF_P_W;
localparam integer KF_PS_P22_LSB = 2 * KF_P_W;
localparam integer KF_PS_DF_LSB = 3 * KF_P_W;
localparam integer KF_PS_DE_LSB = KF_PS_DF_LSB + KF_FMANT_W;
localparam integer KF_PS_W = KF_PS_DE_LSB + KF_EXP_W;
localparam integer KF_XS_X1_LSB = 0;
localparam integer KF_XS_X2_LSB = KF_X_W;
localparam integer KF_XS_CHI2_LSB = 2 * KF_X_W;
localparam integer KF_XS_W = KF_XS_CHI2_LSB + KF_CHI2_W;
localparam integer KF_X_LATE = 4;
localparam integer KF_UPD_LAT = 13;        // update input to output registers
localparam integer KF_SEED_LAT = 4;        // seed x part, start to its registers
// prepared job: {hit, Vr z, Vr phi, phi, z} for round 0, a in front for later rounds
localparam integer KF_OP0_W = 1 + 2 * KF_VR_W + PHI_W + Z_W;
localparam integer KF_OP_W = KF_OP0_W + R_W;
localparam integer KF_ROW_W = (N_LAYER > 1) ? (N_LAYER - 1) * KF_OP_W : 1;
localparam integer KF_META_W = TAG_W + FIT_ID_W + N_LAYER + N_LAYER * TRK_REF_W + R_W;

// CANDIDATE RECORD (ht_readout -> stub_collect)
localparam integer WIN_W = PHI_W + 5;      // phi window edge, 1/16 phi LSB
localparam integer CREC_W = COL_W + BIN_W + 3 + N_LAYER * 2 * WIN_W;
localparam integer CR_COL_LSB = 0;
localparam integer CR_BIN_LSB = CR_COL_LSB + COL_W;
localparam integer CR_COUNT_LSB = CR_BIN_LSB + BIN_W;
localparam integer CR_WIN_LSB = CR_COUNT_LSB + 3;  // layer l: lo, then hi

// LIST STUB (stub_collect -> rz_filter -> kf)
localparam integer LREF_W = 1 + SLOT_W;    // {lane - 2 * layer, slot}
localparam integer LSTUB_W = LREF_W + PHI_W + R_W + Z_W;
localparam integer LS_REF_LSB = 0;
localparam integer LS_PHI_LSB = LREF_W;
localparam integer LS_R_LSB = LS_PHI_LSB + PHI_W;
localparam integer LS_Z_LSB = LS_R_LSB + R_W;
localparam integer LIST_W = N_LAYER * N_LIST * LSTUB_W;
localparam integer NLIST_W = N_LAYER * 3;  // stubs per layer list, 0..4

// EVENT FLAGS carried with the event marker
localparam integer EVF_NCAND_LSB = 0;
localparam integer EVF_CAND_OVF_BIT = 5;
localparam integer EVF_LIST_FULL_BIT = 6;
localparam integer EVF_FIT_DROP_BIT = 7;
localparam integer EVF_W = 8;

// FIT JOB (rz_filter -> kf)
localparam integer JOB_W = FIT_ID_W + COL_W + BIN_W + COT_W + Z_W + N_LAYER + N_LAYER * LSTUB_W;
localparam integer JB_FIT_ID_LSB = 0;
localparam integer JB_COL_LSB = JB_FIT_ID_LSB + FIT_ID_W;  // seed q/pT: column centre
localparam integer JB_BIN_LSB = JB_COL_LSB + COL_W;        // seed phi0: bin centre
localparam integer JB_COT_LSB = JB_BIN_LSB + BIN_W;
localparam integer JB_Z0_LSB = JB_COT_LSB + COT_W;
localparam integer JB_MASK_LSB = JB_Z0_LSB + Z_W;
localparam integer JB_STUB_LSB = JB_MASK_LSB + N_LAYER;    // layer l at + l * LSTUB_W

// SLOT SCHEDULE
// S is the slot start at the lane ports. Internal steps count from S_F, the
// cycle of the formatted-stub start marker, which is S + L_IN.
localparam integer SLOT_START = 9;         // S = lock cycle + 36 k + 9
localparam integer T_TRAILER_LAST = 34;    // trailer deadline at the port, after S
localparam integer L_IN = 8;               // port slot start to S_F
localparam integer L_FMT = 4;              // stub_fmt latency, raw stub to formatted stub
localparam integer T_STUB_CLOSE = 35;      // last formatted stub cycle
localparam integer T_CLOSE = 30;           // lane status final, good mask
localparam integer T_RECORD = T_STUB_CLOSE + 3;  // stub counts committed, record to out
localparam integer T_CAND_READY = 72;      // ranked store handed to collect
localparam integer T_REPLAY = 73;          // replay of slot 0
localparam integer T_LIST_DONE = 108;      // first candidate streamed to rz
localparam integer T_JEV = 118;            // rz event marker, jobs from T_JEV + 1
localparam integer T_FIT_DEADLINE = 155;   // last dispatch cycle
localparam integer T_SEL_DONE = 262;       // selection result to out
localparam integer T_VTX_EV = T_SEL_DONE;  // vertex event marker, tracks 2 a cycle after it
localparam integer T_VTX_DONE = 290;       // vertex record to out
localparam integer D_OUT_F = 266;          // output header cycle after S_F
localparam integer D_OUT = L_IN + D_OUT_F; // output header cycle after S
localparam integer D_VTX = 304;            // earliest trailer cycle after S

// MISC FIELDS
localparam integer NCAND_W = 5;            // 0..24 candidates or tracks
localparam integer NFIT_W = 6;             // 0..48 fits
localparam integer NSTUBS_W = 9;           // 0..384 stubs per event
localparam integer CNT8_W = 8;             // saturating per-event counts
localparam integer RES_W = OUT_DATA_W;     // fitted track = output track beat
`ifdef MTF_WIDE
localparam integer MS_ENTRY_W = 18;        // r-phi entry, r-z uses the low 16 bits
localparam integer MS_COL_STRIDE = 64;     // columns per layer in the MS window
`else
localparam integer MS_ENTRY_W = 16;
localparam integer MS_COL_STRIDE = 32;
`endif
localparam integer N_MS = N_LAYER * N_COL * 2;  // layer, column, view
localparam integer WIN16_W = 16;           // Z_WIN, Z0_WIN, COT_WIN, margin
localparam integer N_PAIR = N_LAYER * (N_LAYER - 1) / 2;
localparam integer INV_DR_W = 18;
localparam integer CHI2_CUT_W = 9;
localparam integer APB_ADDR_W = 15;
