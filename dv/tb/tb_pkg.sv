// Testbench constants, shared logs, file parsing and slot timer for mtf_top.

package tb_pkg;

  `include "mtf_defs.vh"

  // OUTPUT HEADER FIELDS
  localparam integer HEAD_EVENT_LSB = 0;
  localparam integer HEAD_BUNCH_LSB = 24;
  localparam integer HEAD_STATUS_LSB = 36;  // lane i at + LSTAT_W * i
  localparam integer HEAD_N_TRACKS_LSB = 72;
  localparam integer HEAD_N_CAND_LSB = 77;
  localparam integer HEAD_CAND_OVF_BIT = 82;
  localparam integer HEAD_LIST_FULL_BIT = 83;
  localparam integer HEAD_FIT_DROP_BIT = 84;
  localparam integer HEAD_TRACK_OVF_BIT = 85;
  localparam integer HEAD_SAT_BIT = 86;
  localparam integer HEAD_TAG_LSB = 87;
  localparam integer HEAD_DROPPED_LSB = 91;
  localparam integer HEAD_N_STUBS_LSB = 99;
  localparam integer HEAD_N_STUB_DROP_LSB = 108;
  localparam integer HEAD_N_OVERLAP_LSB = 116;

  // OUTPUT TRAILER FIELDS
  localparam integer TRAIL_N_SENT_LSB = 0;
  localparam integer TRAIL_N_CUT_LSB = 5;
  localparam integer TRAIL_TRUNC_BIT = 10;
  localparam integer TRAIL_ABORT_BIT = 11;
  localparam integer TRAIL_EVENT_LSB = 12;
  localparam integer TRAIL_TAG_LSB = 36;
  localparam integer TRAIL_USED_W = 40;
  localparam integer TRAIL_VTX_VALID_BIT = 40;
  localparam integer TRAIL_VTX_Z0_LSB = 41;
  localparam integer TRAIL_VTX_SUM_LSB = 57;
  localparam integer TRAIL_VTX_MASK_LSB = 70;
  localparam integer TRAIL_VTX_W = 54;  // VTX_VALID to VTX_MASK

  // SCHEDULE FIGURES AT THE PORTS
  localparam integer UNLOCK_SLOTS = 4;
  localparam integer RELOCK_AFTER = EVENT_PERIOD + 1;  // earliest lock after S of the last event
  localparam integer LATENCY_LIMIT = 320;  // last input trailer to track, cycles
  localparam integer RESET_SYNC_CYCLES = 2;  // ports open 2 cycles after release
  localparam integer SLOT_STATUS_SETTLE = L_IN + T_CLOSE + 4;  // window end to final tag

  // REGISTER MAP
  localparam integer REG_ID = 'h000;
  localparam integer REG_CTRL = 'h004;
  localparam integer REG_STATUS = 'h008;
  localparam integer REG_IRQ_EN = 'h00C;
  localparam integer REG_HT_THRESH = 'h010;
  localparam integer REG_MIN_LAYERS = 'h014;
  localparam integer REG_CHI2_CUT = 'h018;
  localparam integer REG_Z0_WIN = 'h01C;
  localparam integer REG_COT_WIN = 'h020;
  localparam integer REG_COLLECT_MARGIN = 'h024;
  localparam integer REG_HT_KR = 'h028;
  localparam integer REG_KF_KR = 'h02C;
  localparam integer REG_BANK_OWNER0 = 'h040;
  localparam integer REG_BANK_OWNER1 = 'h044;
  localparam integer REG_SLOT_STATUS = 'h048;
  localparam integer REG_EVENT_CNT = 'h050;
  localparam integer REG_TRACK_CNT = 'h054;
  localparam integer REG_STUB_DROP_CNT = 'h058;
  localparam integer REG_LIST_FULL_CNT = 'h05C;
  localparam integer REG_FIT_DROP_CNT = 'h060;
  localparam integer REG_EVT_DROP_CNT = 'h064;
  localparam integer REG_TRUNC_CNT = 'h068;
  localparam integer REG_CAND_OVF_CNT = 'h06C;
  localparam integer REG_LATE_FRAME_CNT = 'h070;
  localparam integer REG_VTX_CNT = 'h074;
  localparam integer REG_LANE_ERR_CNT = 'h080;  // + 4 i
  localparam integer REG_LAYER = 'h100;  // + LAYER_STRIDE l
  localparam integer LAYER_STRIDE = 32;
  localparam integer LAYER_R_NOM = 'h00;
  localparam integer LAYER_BEND_WIN = 'h04;
  localparam integer LAYER_Z_WIN = 'h08;
  localparam integer LAYER_VAR_PHI = 'h0C;
  localparam integer LAYER_VAR_Z = 'h10;
  localparam integer REG_INV_DR = 'h200;  // + 4 p
  localparam integer REG_VTX_BIN_SHIFT = 'h300;
  localparam integer REG_VTX_MIN_LAYERS = 'h304;
  localparam integer REG_VTX_WIN = 'h308;
  localparam integer REG_VTX_MIN_SUM = 'h30C;
  localparam integer REG_VTX_WEIGHT = 'h340;  // + 4 j, entries 4 j to 4 j + 3
  localparam integer VTX_WEIGHT_WORDS = 8;
  localparam integer REG_MS = 'h1000;  // + 4 (2 (32 l + c) + v)
  localparam integer MS_LAYER_BYTES = 8 * MS_COL_STRIDE;
  localparam integer REG_GEO = 'h4000;  // + 16 e + 4 w
  localparam integer GEO_WORDS = 3;

`ifdef MTF_WIDE
  localparam logic [31:0] ID_VALUE = 32'h4D54_4657;
`else
  localparam logic [31:0] ID_VALUE = 32'h4D54_4631;
`endif
  localparam integer CTRL_EN_BIT = 0;
  localparam integer CTRL_RELOCK_BIT = 1;
  localparam integer CTRL_CNT_CLR_BIT = 2;
  localparam integer SLOT_LOCKED_BIT = 0;
  localparam integer SLOT_TAG_LSB = 4;

  // STATUS BITS
  localparam integer ST_LANE_ERR_LSB = 0;
  localparam integer ST_STUB_DROP = 16;
  localparam integer ST_CAND_OVF = 17;
  localparam integer ST_LIST_FULL = 18;
  localparam integer ST_FIT_DROP = 19;
  localparam integer ST_TRACK_OVF = 20;
  localparam integer ST_OUT_TRUNC = 21;
  localparam integer ST_EVT_DROP = 22;
  localparam integer ST_KF_SAT = 23;
  localparam integer ST_OUT_ABORT = 24;
  localparam logic [31:0] STATUS_MASK = 32'h01FF_0FFF;

  typedef enum int {
    ACCESS_NONE,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1C,
    ACCESS_TABLE
  } access_e;

  typedef struct {
    access_e access;
    string name;
    bit has_reset;
    logic [31:0] reset_value;
    logic [31:0] read_mask;  // bits that hold a value, others read as zero
    logic [31:0] field_mask;  // bits whose value has a legal range
    longint unsigned legal_low;
    longint unsigned legal_high;
  } reg_info_t;

  // Register map of the interface specification, written here independently
  // of the register file.
  function automatic reg_info_t reg_info(int unsigned addr);
    // Kept out of line, since inlining its many calls makes the bench's C++ slow to compile.
    /* verilator no_inline_task */
    reg_info_t info;
    int unsigned offset;
    info.access = ACCESS_NONE;
    info.name = "unmapped";
    info.has_reset = 1'b1;
    info.reset_value = '0;
    info.read_mask = '0;
    info.field_mask = '0;
    info.legal_low = 0;
    info.legal_high = 64'hFFFF_FFFF;
    if (addr[1:0] != 2'd0 || addr >= (1 << APB_ADDR_W)) return info;

    // FIXED REGISTERS
    case (addr)
      REG_ID: begin
        info.access = ACCESS_RO;
        info.name = "ID";
        info.reset_value = ID_VALUE;
        info.read_mask = '1;
      end
      REG_CTRL: begin
        info.access = ACCESS_RW;
        info.name = "CTRL";
        info.read_mask = 32'h1;
      end
      REG_STATUS: begin
        info.access = ACCESS_W1C;
        info.name = "STATUS";
        info.read_mask = STATUS_MASK;
      end
      REG_IRQ_EN: begin
        info.access = ACCESS_RW;
        info.name = "IRQ_EN";
        info.read_mask = STATUS_MASK;
      end
      REG_HT_THRESH: begin
        info.access = ACCESS_RW;
        info.name = "HT_THRESH";
        info.reset_value = (N_LAYER < 5) ? N_LAYER : 5;
        info.read_mask = 32'h7;
        info.field_mask = 32'h7;
        info.legal_low = 1;
        info.legal_high = N_LAYER;
      end
      REG_MIN_LAYERS: begin
        info.access = ACCESS_RW;
        info.name = "MIN_LAYERS";
        info.reset_value = (N_LAYER < 4) ? N_LAYER : 4;
        info.read_mask = 32'h7;
        info.field_mask = 32'h7;
        info.legal_low = 2;
        info.legal_high = N_LAYER;
      end
      REG_CHI2_CUT: begin
        info.access = ACCESS_RW;
        info.name = "CHI2_CUT";
        info.reset_value = 511;
        info.read_mask = (1 << CHI2_CUT_W) - 1;
      end
      REG_Z0_WIN: begin
        info.access = ACCESS_RW;
        info.name = "Z0_WIN";
        info.reset_value = 4800;
        info.read_mask = (1 << WIN16_W) - 1;
      end
      REG_COT_WIN: begin
        info.access = ACCESS_RW;
        info.name = "COT_WIN";
        info.reset_value = 8192;
        info.read_mask = (1 << WIN16_W) - 1;
      end
      REG_COLLECT_MARGIN: begin
        info.access = ACCESS_RW;
        info.name = "COLLECT_MARGIN";
        info.read_mask = (1 << WIN16_W) - 1;
      end
      REG_HT_KR: begin
        info.access = ACCESS_RW;
        info.name = "HT_KR";
        info.read_mask = (1 << HT_KR_W) - 1;
      end
      REG_KF_KR: begin
        info.access = ACCESS_RW;
        info.name = "KF_KR";
        info.read_mask = (1 << HT_KR_W) - 1;
`ifdef MTF_WIDE
        info.field_mask = info.read_mask;
        info.legal_high = KF_KR_MAX;
`endif
      end
      REG_BANK_OWNER0, REG_BANK_OWNER1: begin
        info.access = ACCESS_RW;
        info.name = choose(addr == REG_BANK_OWNER0, "BANK_OWNER0", "BANK_OWNER1");
        info.read_mask = owner_mask(addr == REG_BANK_OWNER1);
        info.reset_value = info.read_mask;
      end
      REG_SLOT_STATUS: begin
        info.access = ACCESS_RO;
        info.name = "SLOT_STATUS";
        info.read_mask = 32'hF1;
      end
      REG_EVENT_CNT, REG_TRACK_CNT, REG_STUB_DROP_CNT, REG_LIST_FULL_CNT, REG_FIT_DROP_CNT,
      REG_EVT_DROP_CNT, REG_TRUNC_CNT, REG_CAND_OVF_CNT, REG_LATE_FRAME_CNT, REG_VTX_CNT: begin
        info.access = ACCESS_RO;
        info.name = counter_name(addr);
        info.read_mask = '1;
      end
      REG_VTX_BIN_SHIFT: begin
        info.access = ACCESS_RW;
        info.name = "VTX_BIN_SHIFT";
        info.reset_value = 6;
        info.read_mask = (1 << VTX_SHIFT_W) - 1;
        info.field_mask = info.read_mask;
        info.legal_low = VTX_SHIFT_MIN;
        info.legal_high = VTX_SHIFT_MAX;
      end
      REG_VTX_MIN_LAYERS: begin
        info.access = ACCESS_RW;
        info.name = "VTX_MIN_LAYERS";
        info.reset_value = (N_LAYER < 4) ? N_LAYER : 4;
        info.read_mask = (1 << VTX_LAYERS_W) - 1;
        info.field_mask = info.read_mask;
        info.legal_low = 2;
        info.legal_high = N_LAYER;
      end
      REG_VTX_WIN: begin
        info.access = ACCESS_RW;
        info.name = "VTX_WIN";
        info.reset_value = 96;
        info.read_mask = (1 << VTX_WIN_W) - 1;
      end
      REG_VTX_MIN_SUM: begin
        info.access = ACCESS_RW;
        info.name = "VTX_MIN_SUM";
        info.reset_value = 1;
        info.read_mask = (1 << VTX_SUM_W) - 1;
        info.field_mask = info.read_mask;
        info.legal_low = 1;
        info.legal_high = VTX_SUM_MAX;
      end
      default: ;
    endcase
    if (info.access != ACCESS_NONE) return info;

    // VERTEX WEIGHTS
    // Entry i is the nearest integer to 192 / (2 i + 1), at most 100.
    if (addr >= REG_VTX_WEIGHT && addr < REG_VTX_WEIGHT + 4 * VTX_WEIGHT_WORDS) begin
      info.access = ACCESS_RW;
      info.name = $sformatf("VTX_WEIGHT[%0d]", (addr - REG_VTX_WEIGHT) / 4);
      info.read_mask = '1;
      for (int n = 0; n < 4; n++)
        info.reset_value[8*n+:8] = 8'(weight_reset(int'(addr - REG_VTX_WEIGHT) + n));
      return info;
    end

    // LANE ERROR COUNTERS
    if (addr >= REG_LANE_ERR_CNT && addr < REG_LANE_ERR_CNT + 4 * N_LANE) begin
      info.access = ACCESS_RO;
      info.name = $sformatf("LANE_ERR_CNT[%0d]", (addr - REG_LANE_ERR_CNT) / 4);
      info.read_mask = '1;
      return info;
    end

    // PER-LAYER REGISTERS
    if (addr >= REG_LAYER && addr < REG_LAYER + LAYER_STRIDE * N_LAYER) begin
      offset = (addr - REG_LAYER) % LAYER_STRIDE;
      info.access = ACCESS_RW;
      case (offset)
        LAYER_R_NOM: begin
          info.name = "R_NOM";
          info.read_mask = (1 << R_W) - 1;
        end
        LAYER_BEND_WIN: begin
          info.name = "BEND_WIN";
          info.reset_value = 64;
          info.read_mask = (1 << BEND_WIN_W) - 1;
        end
        LAYER_Z_WIN: begin
          info.name = "Z_WIN";
          info.reset_value = 160;
          info.read_mask = (1 << WIN16_W) - 1;
        end
        LAYER_VAR_PHI: begin
          info.name = "VAR_PHI";
          info.read_mask = (1 << VAR_W) - 1;
        end
        LAYER_VAR_Z: begin
          info.name = "VAR_Z";
          info.read_mask = (1 << VAR_W) - 1;
        end
        default: info.access = ACCESS_NONE;
      endcase
      if (info.access != ACCESS_NONE)
        info.name = $sformatf("%s[%0d]", info.name, (addr - REG_LAYER) / LAYER_STRIDE);
      else info.name = "unmapped";
      return info;
    end

    // LAYER PAIR REGISTERS
    if (addr >= REG_INV_DR && addr < REG_INV_DR + 4 * N_PAIR) begin
      info.access = ACCESS_RW;
      info.name = $sformatf("INV_DR[%0d]", (addr - REG_INV_DR) / 4);
      info.read_mask = (1 << INV_DR_W) - 1;
      return info;
    end

    // SCATTERING TABLE
    // The layer stride is 32 columns at every size, 64 in the wide build.
    if (addr >= REG_MS && addr < REG_MS + MS_LAYER_BYTES * N_LAYER &&
        (addr - REG_MS) % MS_LAYER_BYTES < 8 * N_COL) begin
      info.access = ACCESS_TABLE;
      info.name = $sformatf("MS[0x%0h]", addr);
      info.has_reset = 1'b0;
      // The wide build widens the r-phi entry only.
      info.read_mask = (addr / 4 % 2 == 0) ? (1 << MS_ENTRY_W) - 1 : (1 << 16) - 1;
      return info;
    end

    // GEOMETRY TABLE
    if (addr >= REG_GEO && addr < REG_GEO + 16 * N_GEO) begin
      offset = (addr - REG_GEO) / 4 % 4;
      if (offset >= GEO_WORDS) return info;
      info.access = ACCESS_TABLE;
      info.name = $sformatf("GEO[%0d][%0d]", (addr - REG_GEO) / 16, offset);
      info.has_reset = 1'b0;
      info.read_mask = offset == 1 ? 32'hBFFF_FFFF : 32'hFFFF_FFFF;
      return info;
    end
    return info;
  endfunction

  function automatic int weight_reset(int entry);
    int value;
    value = (384 + 2 * entry + 1) / (2 * (2 * entry + 1));
    return value > 100 ? 100 : value;
  endfunction

  // bank owner bits in BANK_OWNER0 (word 0) or BANK_OWNER1 (word 1)
  function automatic logic [31:0] owner_mask(bit word);
    int bits;
    bits = 4 * N_GEO_BANK - 32 * word;
    if (bits >= 32) return '1;
    if (bits <= 0) return '0;
    return (32'd1 << bits) - 1;
  endfunction

  function automatic string counter_name(int unsigned addr);
    /* verilator no_inline_task */
    case (addr)
      REG_EVENT_CNT: return "EVENT_CNT";
      REG_TRACK_CNT: return "TRACK_CNT";
      REG_STUB_DROP_CNT: return "STUB_DROP_CNT";
      REG_LIST_FULL_CNT: return "LIST_FULL_CNT";
      REG_FIT_DROP_CNT: return "FIT_DROP_CNT";
      REG_EVT_DROP_CNT: return "EVT_DROP_CNT";
      REG_TRUNC_CNT: return "TRUNC_CNT";
      REG_CAND_OVF_CNT: return "CAND_OVF_CNT";
      REG_LATE_FRAME_CNT: return "LATE_FRAME_CNT";
      REG_VTX_CNT: return "VTX_CNT";
      default: return $sformatf("LANE_ERR_CNT[%0d]", (addr - REG_LANE_ERR_CNT) / 4);
    endcase
  endfunction

  // A write that the slave must refuse with pslverr.
  function automatic bit write_refused(int unsigned addr, logic [31:0] data, logic [3:0] strobe);
    /* verilator no_inline_task */
    reg_info_t info = reg_info(addr);
    longint unsigned value;
    if (info.access == ACCESS_NONE || info.access == ACCESS_RO) return 1'b1;
    if (strobe != 4'hF) return 1'b1;
    if (info.field_mask != 0) begin
      value = longint'(data & info.field_mask);
      if (value < info.legal_low || value > info.legal_high) return 1'b1;
    end
    return 1'b0;
  endfunction

  bit trace;  // print every header, trailer and output beat

  // VERDICT BOOKKEEPING
  localparam integer ERROR_PRINT_LIMIT = 40;
  longint unsigned cycle;  // rising edges since time zero
  int unsigned error_count;
  string first_error;

  function automatic void error(string message);
    error_count++;
    if (error_count == 1) first_error = message;
    if (error_count <= ERROR_PRINT_LIMIT) $display("ERROR cycle %0d: %s", cycle, message);
    else if (error_count == ERROR_PRINT_LIMIT + 1) $display("ERROR further errors not printed");
  endfunction

  // String literals in a conditional operator are padded to one width, so
  // text is chosen through string arguments.
  function automatic string choose(bit condition, string when_true, string when_false);
    return condition ? when_true : when_false;
  endfunction

  function automatic void note(string message);
    $display("NOTE cycle %0d: %s", cycle, message);
  endfunction

  // LANE AND OUTPUT LOGS
  typedef struct {
    longint unsigned cycle;
    logic [LANE_DATA_W-1:0] data;
    bit last;
  } lane_beat_t;

  typedef struct {
    longint unsigned cycle;
    int lane;
    logic [LANE_DATA_W-1:0] data;
  } lane_transfer_t;

  typedef struct {
    longint unsigned first;  // first cycle with this beat on the port
    longint unsigned cycle;  // transfer cycle
    logic [OUT_USER_W-1:0] user;
    logic [OUT_DATA_W-1:0] data;
    bit last;
  } out_beat_t;

  lane_beat_t lane_queue[N_LANE][$];  // beats still to send, by lane
  bit lane_flush[N_LANE];  // drop the beat on the port and the queue
  lane_transfer_t lane_log[$];  // accepted headers and trailers
  out_beat_t out_log[$];  // accepted output beats

  // Output sink control, read by the output BFM every cycle.
  typedef enum int {
    SINK_READY,
    SINK_RANDOM
  } sink_mode_e;
  sink_mode_e sink_mode;
  int unsigned sink_stall_left;  // cycles of tready low still to come
  bit sink_hold;  // tready low until cleared
  longint unsigned sink_last_low;  // last cycle sampled with tready low
  bit sink_ever_low;

  function automatic logic [1:0] beat_type(logic [LANE_DATA_W-1:0] beat);
    return beat[BEAT_TYPE_LSB+:2];
  endfunction

  // TEXT HELPERS
  function automatic void split(string line, ref string words[$]);
    int start;
    byte ch;
    bit space;
    words.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      ch = i < line.len() ? line.getc(i) : 8'h20;
      space = ch == 8'h20 || ch == 8'h09 || ch == 8'h0A || ch == 8'h0D;
      if (!space && start < 0) start = i;
      else if (space && start >= 0) begin
        words.push_back(line.substr(start, i - 1));
        start = -1;
      end
    end
  endfunction

  function automatic bit parse_hex(string text, output logic [OUT_DATA_W-1:0] value);
    /* verilator no_inline_task */
    byte ch;
    logic [3:0] nibble;
    value = '0;
    if (text.len() == 0 || text.len() > OUT_DATA_W / 4) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      ch = text.getc(i);
      if (ch >= "0" && ch <= "9") nibble = 4'(ch - "0");
      else if (ch >= "a" && ch <= "f") nibble = 4'(ch - "a" + 10);
      else if (ch >= "A" && ch <= "F") nibble = 4'(ch - "A" + 10);
      else return 1'b0;
      value = {value[OUT_DATA_W-5:0], nibble};
    end
    return 1'b1;
  endfunction

  function automatic bit parse_decimal(string text, output int value);
    byte ch;
    value = 0;
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      ch = text.getc(i);
      if (ch < "0" || ch > "9") return 1'b0;
      value = value * 10 + int'(ch - "0");
    end
    return 1'b1;
  endfunction

  // STIMULUS FILE
  class lane_frame;
    int event_index;
    int lane;
    int skew;
    logic [LANE_DATA_W-1:0] beat[$];
    bit last[$];
    bit idle[$];
  endclass

  class stimulus;
    string path;
    int unsigned write_addr[$];
    logic [31:0] write_data[$];
    int slot[$];  // per event
    lane_frame frames[$];  // in file order

    function bit load(string file_path);
      int fd;
      string line;
      string words[$];
      int number;
      int value;
      logic [OUT_DATA_W-1:0] wide;
      bit inverted;
      string digits;
      lane_frame frame;
      bit lane_used[N_LANE];
      path = file_path;
      fd = $fopen(file_path, "r");
      if (fd == 0) begin
        error($sformatf("cannot open stimulus %s", file_path));
        return 1'b0;
      end
      number = 0;
      while ($fgets(line, fd) > 0) begin
        number++;
        split(line, words);
        if (words.size() == 0 || words[0].getc(0) == "#") continue;
        if (words[0] == "C") begin
          if (slot.size() != 0 || words.size() != 3 || !parse_hex(words[1], wide)) begin
            error($sformatf("%s:%0d: bad C line", file_path, number));
            return 1'b0;
          end
          write_addr.push_back(int'(wide));
          if (!parse_hex(words[2], wide)) begin
            error($sformatf("%s:%0d: bad C data", file_path, number));
            return 1'b0;
          end
          write_data.push_back(wide[31:0]);
        end else if (words[0] == "E") begin
          if (words.size() != 2 || !parse_decimal(words[1], value)
              || (slot.size() != 0 && value <= slot[$])) begin
            error($sformatf("%s:%0d: bad E line or slots not increasing", file_path, number));
            return 1'b0;
          end
          slot.push_back(value);
          lane_used = '{default: 1'b0};
        end else if (words[0] == "L") begin
          frame = new;
          frame.event_index = slot.size() - 1;
          if (slot.size() == 0 || words.size() < 3 || !parse_decimal(words[1], frame.lane)
              || !parse_decimal(words[2], frame.skew) || frame.lane >= N_LANE
              || lane_used[frame.lane]) begin
            error($sformatf("%s:%0d: bad L line", file_path, number));
            return 1'b0;
          end
          lane_used[frame.lane] = 1'b1;
          for (int i = 3; i < words.size(); i++) begin
            if (words[i] == "-") begin
              frame.beat.push_back('0);
              frame.last.push_back(1'b0);
              frame.idle.push_back(1'b1);
              continue;
            end
            inverted = words[i].getc(words[i].len() - 1) == "!";
            digits = inverted ? words[i].substr(0, words[i].len() - 2) : words[i];
            if (digits.len() != LANE_DATA_W / 4 || !parse_hex(digits, wide)) begin
              error($sformatf("%s:%0d: bad beat %s", file_path, number, words[i]));
              return 1'b0;
            end
            frame.beat.push_back(wide[LANE_DATA_W-1:0]);
            frame.last.push_back((beat_type(wide[LANE_DATA_W-1:0]) == BEAT_TRAILER) ^ inverted);
            frame.idle.push_back(1'b0);
          end
          frames.push_back(frame);
        end else if (words[0] != "T" && words[0] != "U") begin
          error($sformatf("%s:%0d: unknown line kind %s", file_path, number, words[0]));
          return 1'b0;
        end
      end
      $fclose(fd);
      return 1'b1;
    endfunction

    // Queue every beat for its lane. Slot k starts 36 k cycles after
    // first_slot, a frame starts skew cycles after its slot, and a frame
    // that would start before the lane's previous frame has ended starts
    // right after it.
    function void schedule(longint unsigned first_slot);
      longint unsigned free[N_LANE];
      longint unsigned at;
      free = '{default: first_slot};
      foreach (frames[i]) begin
        at = first_slot + EVENT_PERIOD * slot[frames[i].event_index] + frames[i].skew;
        if (at < free[frames[i].lane]) at = free[frames[i].lane];
        foreach (frames[i].beat[j]) begin
          if (!frames[i].idle[j])
            lane_queue[frames[i].lane].push_back('{at, frames[i].beat[j], frames[i].last[j]});
          at++;
        end
        free[frames[i].lane] = at;
      end
    endfunction

    function int last_slot();
      return slot.size() == 0 ? 0 : slot[$];
    endfunction
  endclass

  // OUTPUT BEATS FILE
  class out_frame;
    logic [OUT_DATA_W-1:0] header;
    logic [OUT_DATA_W-1:0] track[$];
    logic [OUT_DATA_W-1:0] trailer;

    function int n_tracks();
      return int'(header[HEAD_N_TRACKS_LSB+:NCAND_W]);
    endfunction
    function int event_id();
      return int'(header[HEAD_EVENT_LSB+:EVENT_ID_W]);
    endfunction
    function int tag();
      return int'(header[HEAD_TAG_LSB+:TAG_W]);
    endfunction
    function int lane_status(int lane);
      return int'(header[HEAD_STATUS_LSB+LSTAT_W*lane+:LSTAT_W]);
    endfunction
  endclass

  function automatic bit load_frames(string file_path, ref out_frame frames[$]);
    int fd;
    string line;
    string words[$];
    int number;
    logic [OUT_DATA_W-1:0] value;
    out_frame frame;
    frames.delete();
    fd = $fopen(file_path, "r");
    if (fd == 0) begin
      error($sformatf("cannot open expected beats %s", file_path));
      return 1'b0;
    end
    number = 0;
    frame = null;
    while ($fgets(line, fd) > 0) begin
      number++;
      split(line, words);
      if (words.size() == 0 || words[0].getc(0) == "#") continue;
      if (words.size() != 2 || words[1].len() != OUT_DATA_W / 4 || !parse_hex(words[1], value))
      begin
        error($sformatf("%s:%0d: not a beat line", file_path, number));
        return 1'b0;
      end
      if (words[0] == "H" && frame == null) begin
        frame = new;
        frame.header = value;
      end else if (words[0] == "K" && frame != null) begin
        frame.track.push_back(value);
      end else if (words[0] == "R" && frame != null) begin
        frame.trailer = value;
        if (frame.track.size() != frame.n_tracks()) begin
          error($sformatf("%s:%0d: frame holds %0d tracks, header says %0d", file_path, number,
                          frame.track.size(), frame.n_tracks()));
          return 1'b0;
        end
        frames.push_back(frame);
        frame = null;
      end else begin
        error($sformatf("%s:%0d: beat %s out of frame order", file_path, number, words[0]));
        return 1'b0;
      end
    end
    $fclose(fd);
    if (frame != null) begin
      error($sformatf("%s: last frame has no trailer", file_path));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // SLOT TIMER
  // An independent reading of "Event slots" in the interface specification,
  // fed with the headers and trailers accepted at the lane ports. It gives
  // every released event its slot start S and its last input trailer, and
  // counts late frames.
  class slot_window;
    int k;
    longint unsigned nominal;  // T + 36 k
    longint unsigned slot_start;  // S
    bit seen[N_LANE];
    logic [EVENT_ID_W-1:0] event_id[N_LANE];
    logic [BUNCH_ID_W-1:0] bunch_id[N_LANE];
    bit has_trailer;
    longint unsigned last_trailer;

    function longint unsigned window_end();
      return nominal + SKEW_MAX;
    endfunction

    // Trailers after the S + 34 deadline play no part in the event.
    function longint unsigned last_input();
      return has_trailer ? last_trailer : slot_start + T_TRAILER_LAST;
    endfunction

    function void reference(output logic [EVENT_ID_W-1:0] ref_event,
                            output logic [BUNCH_ID_W-1:0] ref_bunch);
      int best;
      int votes;
      best = -1;
      ref_event = '0;
      ref_bunch = '0;
      for (int lane = 0; lane < N_LANE; lane++) begin
        if (!seen[lane]) continue;
        votes = 0;
        for (int other = 0; other < N_LANE; other++)
          if (seen[other] && event_id[other] == event_id[lane] && bunch_id[other] == bunch_id[lane])
            votes++;
        if (votes > best) begin
          best = votes;
          ref_event = event_id[lane];
          ref_bunch = bunch_id[lane];
        end
      end
    endfunction
  endclass

  class slot_timer;
    bit enabled;
    bit locked;
    longint unsigned lock_cycle;
    int last_window;  // latest window with a header
    longint unsigned unlock_from;  // first header cycle that sees CTRL.RELOCK
    bit relock_pending;
    slot_window windows[$];  // windows with a header since the last reset
    int open_window[N_LANE];  // window of each lane's open frame, -1 if none
    int late[N_LANE];

    function new();
      enabled = 1'b0;
      late = '{default: 0};
      reset();
    endfunction

    function void reset();
      locked = 1'b0;
      relock_pending = 1'b0;
      windows.delete();
      open_window = '{default: -1};
    endfunction

    function void clear_late();
      late = '{default: 0};
    endfunction

    // CTRL.RELOCK, or CTRL.EN cleared, by a write that completes at edge
    // "at": a header transferred at that edge already sees it, and the timer
    // unlocks at once, or after a window that holds a header then.
    function void relock(longint unsigned at);
      relock_pending = 1'b1;
      unlock_from = at;
      if (locked && windows.size() != 0 && at + SKEW_MAX >= windows[$].nominal
          && at <= windows[$].window_end())
        unlock_from = windows[$].window_end() + 1;
    endfunction

    function void set_enable(bit enable, longint unsigned at);
      if (enabled && !enable) relock(at);
      enabled = enable;
    endfunction

    function void header(longint unsigned at, int lane, logic [LANE_DATA_W-1:0] beat);
      longint offset;
      longint k;
      slot_window window;
      open_window[lane] = -1;
      if (!enabled) return;
      if (relock_pending && at >= unlock_from) begin
        locked = 1'b0;
        relock_pending = 1'b0;
      end
      if (locked && at > lock_cycle + EVENT_PERIOD * (last_window + UNLOCK_SLOTS) + SKEW_MAX)
        locked = 1'b0;
      if (!locked) begin
        // A new lock keeps slot starts at least 36 cycles apart.
        if (windows.size() != 0 && at < windows[$].slot_start + RELOCK_AFTER) begin
          late[lane]++;
          return;
        end
        locked = 1'b1;
        lock_cycle = at;
        last_window = 0;
        k = 0;
      end else begin
        k = (longint'(at - lock_cycle) + EVENT_PERIOD / 2) / EVENT_PERIOD;
        offset = longint'(at - lock_cycle) - EVENT_PERIOD * k;
        if (offset > SKEW_MAX || offset < -SKEW_MAX || (k == 0 && offset < 0)) begin
          late[lane]++;
          return;
        end
      end
      if (windows.size() == 0 || windows[$].k != k || windows[$].nominal < lock_cycle) begin
        window = new;
        window.k = int'(k);
        window.nominal = lock_cycle + EVENT_PERIOD * k;
        window.slot_start = window.nominal + SLOT_START;
        window.seen = '{default: 1'b0};
        window.has_trailer = 1'b0;
        windows.push_back(window);
      end
      window = windows[$];
      // A lane joins a window with its first header only
      if (window.seen[lane]) begin
        late[lane]++;
        return;
      end
      window.seen[lane] = 1'b1;
      window.event_id[lane] = beat[HDR_EVENT_LSB+:EVENT_ID_W];
      window.bunch_id[lane] = beat[HDR_BUNCH_LSB+:BUNCH_ID_W];
      last_window = int'(k);
      open_window[lane] = windows.size() - 1;
    endfunction

    function void trailer(longint unsigned at, int lane);
      slot_window window;
      if (open_window[lane] < 0) return;
      window = windows[open_window[lane]];
      open_window[lane] = -1;
      if (at > window.slot_start + T_TRAILER_LAST) return;
      if (!window.has_trailer || at > window.last_trailer) window.last_trailer = at;
      window.has_trailer = 1'b1;
    endfunction

    // Windows whose release lies before the given cycle.
    function int released_before(longint unsigned at);
      int count = 0;
      foreach (windows[i]) if (windows[i].window_end() < at) count++;
      return count;
    endfunction
  endclass

endpackage
