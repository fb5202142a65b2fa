// Float helpers of the Kalman update, included inside each stage module.

// WIDTHS
localparam integer MANT_W = KF_FMANT_W;
localparam integer EXP_W = KF_EXP_W + 2;  // transient exponents, no wrap
localparam integer FLT_W = EXP_W + MANT_W;  // {exponent, mantissa}
localparam integer SH_W = 10;  // signed shift amounts
localparam integer NORM_W = 36;  // widest value normalized
localparam integer WIDE = 64;
localparam signed [EXP_W-1:0] MANT_E = MANT_W[EXP_W-1:0];

// norm of an unsigned value: {k, M} with value ~ M * 2^k, M in [2^16, 2^17) or zero
function automatic [FLT_W-1:0] norm_u;
  input [NORM_W-1:0] value;
  integer i;
  reg [7:0] length;
  reg [NORM_W-MANT_W-1:0] unused_high;
  reg [MANT_W-1:0] mant;
  reg signed [EXP_W-1:0] shift;
  begin
    length = 8'd0;
    for (i = 0; i < NORM_W; i = i + 1) begin
      if (value[i]) begin
        length = i[7:0] + 8'd1;
      end
    end
    shift = $signed({{(EXP_W - 8) {1'b0}}, length}) - MANT_E;
    if (length == 0) begin
      shift = {EXP_W{1'b0}};
      {unused_high, mant} = {NORM_W{1'b0}};
    end else if (!shift[EXP_W-1]) begin
      {unused_high, mant} = value >> shift;
    end else begin
      {unused_high, mant} = value << (MANT_E - $signed({{(EXP_W - 8) {1'b0}}, length}));
    end
    norm_u = {shift, mant};
  end
endfunction

function automatic signed [SH_W-1:0] ext_sh;
  input signed [EXP_W-1:0] value;
  begin
    ext_sh = {{(SH_W - EXP_W) {value[EXP_W-1]}}, value};
  end
endfunction

// fadd alignment: {exponent, larger mantissa, smaller mantissa shifted down}
function automatic [EXP_W+2*MANT_W-1:0] align;
  input [MANT_W-1:0] f_first;
  input signed [EXP_W-1:0] e_first;
  input [MANT_W-1:0] f_second;
  input signed [EXP_W-1:0] e_second;
  reg signed [EXP_W-1:0] diff;
  begin
    if (f_first == 0) begin
      align = {e_second, f_second, {MANT_W{1'b0}}};
    end else if (f_second == 0) begin
      align = {e_first, f_first, {MANT_W{1'b0}}};
    end else if (e_first >= e_second) begin
      diff  = e_first - e_second;
      align = {e_first, f_first, (diff >= MANT_E) ? {MANT_W{1'b0}} : f_second >> diff};
    end else begin
      diff  = e_second - e_first;
      align = {e_second, f_second, (diff >= MANT_E) ? {MANT_W{1'b0}} : f_first >> diff};
    end
  end
endfunction

// value * 2^shift, floor for negative shifts, clamped to out_w signed bits
function automatic [WIDE-1:0] shift_clamp;
  input signed [WIDE-1:0] value;
  input signed [SH_W-1:0] shift;
  input integer out_w;
  reg signed [WIDE-1:0] result;
  reg signed [WIDE-1:0] limit;
  reg signed [31:0] amount;
  begin
    limit  = $signed({{(WIDE - 1) {1'b0}}, 1'b1}) <<< (out_w - 1);
    amount = {{(32 - SH_W) {shift[SH_W-1]}}, shift};
    if (amount >= 0) begin
      if (amount >= out_w) begin
        result = (value > 0) ? limit : (value < 0) ? -limit : {WIDE{1'b0}};
      end else begin
        result = value <<< amount;
        if ((result >>> amount) != value) begin
          result = value[WIDE-1] ? -limit : limit;
        end
      end
    end else if (-amount >= WIDE - 1) begin
      result = value[WIDE-1] ? {WIDE{1'b1}} : {WIDE{1'b0}};
    end else begin
      result = value >>> (-amount);
    end
    if (result >= limit) begin
      result = limit - 1;
    end else if (result < -limit) begin
      result = -limit;
    end
    shift_clamp = result;
  end
endfunction
