// ============================================================================
// ncv_fpu_cvt_slot.sv
// One FP and integer conversion, two stages
// ============================================================================

module ncv_fpu_cvt_slot
  import ncv_pkg::*;
  import ncv_fpu_cvt_pkg::*;
#(
    // 64 takes every format, 32 takes FP32 and integers up to 32 bits
    parameter int unsigned Width = 64
) (
    input logic clk_i,

    // Stage registers load where the bit is set
    input logic [1:0] load_i,

    input cvt_ctrl_t             ctrl_i,
    input logic      [Width-1:0] value_i,

    output logic [Width-1:0] result_o,
    output logic [      4:0] flags_o
);

  localparam int unsigned ExpW = 13;
  localparam int unsigned ShiftW = $clog2(2 * Width + 2);
  localparam int unsigned LzcW = $clog2(Width + 1);
  localparam int unsigned SumW = (Width == 64) ? 63 : 31;

  // Shift that leaves nothing above the sticky bits
  localparam int unsigned MaxShift = Width + 1;

  typedef logic signed [ExpW-1:0] exp_t;

  localparam exp_t Bias32 = exp_t'(127);
  localparam exp_t Bias64 = exp_t'(1023);
  localparam exp_t Emin32 = exp_t'(-126);

  // --------------------------------------------------------------------------
  // Stage 1: unpack and align to the rounding place
  // --------------------------------------------------------------------------

  logic [63:0] source;
  logic        src_double;
  logic        fp_sign;
  logic [10:0] exp_field;
  logic [51:0] mantissa;
  logic        exp_zero;
  logic        exp_ones;
  logic        mantissa_zero;
  logic [63:0] fp_sig;
  exp_t        fp_exp;

  assign source     = 64'(value_i);
  assign src_double = ctrl_i.src_eew == Ew64;

  // FP32 fields sit at the top of the FP64 ones
  always_comb begin
    if (src_double) begin
      fp_sign   = source[63];
      exp_field = source[62:52];
      mantissa  = source[51:0];
      exp_ones  = source[62:52] == '1;
    end else begin
      fp_sign   = source[31];
      exp_field = {3'b0, source[30:23]};
      mantissa  = {source[22:0], 29'b0};
      exp_ones  = source[30:23] == '1;
    end
  end

  assign exp_zero = exp_field == '0;
  assign mantissa_zero = mantissa == '0;
  assign fp_sig = {!exp_zero, mantissa, 11'b0};
  assign fp_exp = (exp_zero ? exp_t'(1) : exp_t'(exp_field)) - (src_double ? Bias64 : Bias32);

  // Integer magnitude
  logic             int_negative;
  logic [Width-1:0] int_value;
  logic [Width-1:0] int_magnitude;

  always_comb begin
    case (ctrl_i.src_eew)
      Ew16: begin
        int_negative = ctrl_i.src_signed && source[15];
        int_value    = Width'({{48{int_negative}}, source[15:0]});
      end
      Ew32: begin
        int_negative = ctrl_i.src_signed && source[31];
        int_value    = Width'({{32{int_negative}}, source[31:0]});
      end
      default: begin
        int_negative = ctrl_i.src_signed && source[63];
        int_value    = Width'(source);
      end
    endcase
  end

  assign int_magnitude = int_negative ? -int_value : int_value;

  // Value is sig * 2**(exp - Width + 1) with the binary point below the msb
  logic             in_sign;
  logic [Width-1:0] in_sig;
  exp_t             in_exp;
  logic             in_nan;
  logic             in_snan;
  logic             in_inf;
  logic             in_zero;
  logic             use_right;
  logic             dst_double;
  logic             below_normal;
  exp_t             int_shift;
  exp_t             fp_shift;
  exp_t             shift;
  exp_t             base;
  logic             too_big;

  assign in_sign      = ctrl_i.src_float ? fp_sign : int_negative;
  assign in_sig       = ctrl_i.src_float ? fp_sig[63-:Width] : int_magnitude;
  assign in_exp       = ctrl_i.src_float ? fp_exp : exp_t'(Width - 1);
  assign in_nan       = ctrl_i.src_float && exp_ones && !mantissa_zero;
  assign in_snan      = in_nan && !mantissa[51];
  assign in_inf       = ctrl_i.src_float && exp_ones && mantissa_zero;
  assign in_zero      = ctrl_i.src_float ? (exp_zero && mantissa_zero) : (int_value == '0);

  // Integer results and FP64 to FP32 shift right, everything else is
  // normalized by a left shift and is exact or rounds at a fixed place.
  assign use_right    = !ctrl_i.dst_float || (ctrl_i.src_float && src_double);
  assign dst_double   = ctrl_i.dst_eew == Ew64;
  assign below_normal = in_exp < Emin32;
  assign int_shift    = exp_t'(Width - 1) - in_exp;
  assign fp_shift     = below_normal ? exp_t'(Width - 24) + Emin32 - in_exp : exp_t'(Width - 24);
  assign shift        = ctrl_i.dst_float ? fp_shift : int_shift;

  // Biased exponent less one, so that the hidden bit of the rounded
  // significand carries it up
  always_comb begin
    if (use_right) begin
      base = below_normal ? '0 : in_exp + Bias32 - exp_t'(1);
    end else begin
      base = in_exp + (dst_double ? Bias64 : Bias32) - exp_t'(1);
    end
  end

  assign too_big = ctrl_i.dst_float ? (in_exp > Bias32) : (in_exp > exp_t'(Width - 1));

  logic [ShiftW-1:0] right_shift;
  logic              tiny;

  // Clamped shift distance
  always_comb begin
    if (shift < 0) begin
      right_shift = '0;
    end else if (shift > exp_t'(MaxShift)) begin
      right_shift = ShiftW'(MaxShift);
    end else begin
      right_shift = ShiftW'(shift);
    end
  end

  // Right shift with the round bit and the sticky bits below it
  logic [2*Width+1:0] right_bits;
  logic [  Width-1:0] right_kept;
  logic               right_round;
  logic               right_sticky;

  assign right_bits   = {in_sig, (Width + 2)'(0)} >> right_shift;
  assign right_kept   = right_bits[2*Width+1-:Width];
  assign right_round  = right_bits[Width+1];
  assign right_sticky = |right_bits[Width:0];

  // Normalizing left shift, rounded at 24 or 53 bits
  logic [ LzcW-1:0] zeros;
  logic [Width-1:0] normalized;
  logic [Width-1:0] left_kept;
  logic             left_round;
  logic             left_sticky;

  ncv_fpu_lzc #(
      .Width(Width)
  ) u_lzc (
      .value_i(in_sig),
      .count_o(zeros)
  );

  assign normalized = in_sig << zeros;

  if (Width == 64) begin : g_double
    always_comb begin
      if (dst_double) begin
        left_kept   = Width'(normalized[63:11]);
        left_round  = normalized[10];
        left_sticky = |normalized[9:0];
      end else begin
        left_kept   = Width'(normalized[63:40]);
        left_round  = normalized[39];
        left_sticky = |normalized[38:0];
      end
    end
  end else begin : g_single
    assign left_kept   = Width'(normalized[Width-1-:24]);
    assign left_round  = normalized[Width-25];
    assign left_sticky = |normalized[Width-26:0];
  end

  // Tininess is detected after rounding. A value one binade below the
  // normal range is still not tiny when rounding at full precision carries
  // it up to the smallest normal.
  logic edge_carry;

  assign edge_carry = (&in_sig[Width-1-:24]) && round_up(
      ctrl_i.rm, in_sign, in_sig[Width-24], in_sig[Width-25], |in_sig[Width-26:0]
  );

  assign tiny = below_normal && !((in_exp == Emin32 - exp_t'(1)) && edge_carry);

  // Stage 1 registers
  cvt_ctrl_t             s1_ctrl;
  logic                  s1_sign;
  logic      [Width-1:0] s1_kept;
  logic                  s1_round;
  logic                  s1_sticky;
  exp_t                  s1_base;
  logic                  s1_nan;
  logic                  s1_snan;
  logic                  s1_inf;
  logic                  s1_zero;
  logic                  s1_too_big;
  logic                  s1_tiny;

  always_ff @(posedge clk_i) begin
    if (load_i[0]) begin
      s1_ctrl    <= ctrl_i;
      s1_sign    <= in_sign;
      s1_kept    <= use_right ? right_kept : left_kept;
      s1_round   <= use_right ? right_round : left_round;
      s1_sticky  <= use_right ? right_sticky : left_sticky;
      s1_base    <= use_right ? base : base - exp_t'(zeros);
      s1_nan     <= in_nan;
      s1_snan    <= in_snan;
      s1_inf     <= in_inf;
      s1_zero    <= in_zero;
      s1_too_big <= too_big;
      s1_tiny    <= tiny;
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: round and pack
  // --------------------------------------------------------------------------

  logic increment;
  logic inexact;

  assign increment = round_up(s1_ctrl.rm, s1_sign, s1_kept[0], s1_round, s1_sticky);
  assign inexact   = s1_round || s1_sticky;

  // Integer: limits of the destination width
  logic [Width:0] at_width;
  logic [Width:0] at_width_less_one;
  logic [Width:0] sign_bit;

  always_comb begin
    case (s1_ctrl.dst_eew)
      Ew16:    sign_bit = (Width + 1)'(1) << 15;
      Ew32:    sign_bit = (Width + 1)'(1) << 31;
      default: sign_bit = (Width + 1)'(1) << (Width - 1);
    endcase
  end

  // Bits at or above the width, and at or above the sign bit
  assign at_width          = ~((sign_bit << 1) - 1'b1);
  assign at_width_less_one = ~(sign_bit - 1'b1);

  logic [  Width:0] rounded;
  logic [Width-1:0] negated;
  logic             int_overflow;
  logic             int_invalid;
  logic [Width-1:0] int_max;
  logic [Width-1:0] int_result;
  logic [      4:0] int_flags;

  assign rounded = {1'b0, s1_kept} + (Width + 1)'(increment);
  assign negated = increment ? ~s1_kept : ~s1_kept + 1'b1;

  always_comb begin
    if (!s1_ctrl.dst_signed) begin
      int_overflow = s1_sign ? (rounded != '0) : (|(rounded & at_width));
      int_max      = Width'(~at_width);
    end else begin
      int_overflow = s1_sign ? ((|(rounded & at_width_less_one)) && (rounded != sign_bit)) :
                               (|(rounded & at_width_less_one));
      int_max = Width'(~at_width_less_one);
    end
  end

  assign int_invalid = s1_nan || s1_inf || s1_too_big || int_overflow;

  always_comb begin
    if (int_invalid) begin
      if (s1_nan || !s1_sign) begin
        int_result = int_max;
      end else begin
        int_result = s1_ctrl.dst_signed ? Width'(sign_bit) : '0;
      end
    end else begin
      int_result = (s1_sign ? negated : rounded[Width-1:0]) & Width'(~at_width);
    end
  end

  always_comb begin
    int_flags         = '0;
    int_flags[FlagNv] = int_invalid;
    int_flags[FlagNx] = !int_invalid && inexact;
  end

  // Float: exponent and fraction sum, so a carry out of the fraction raises
  // the exponent
  logic            fp_increment;
  logic            fp_double;
  logic [SumW-1:0] sum;
  logic            fp_overflow;
  logic [    63:0] fp_result;
  logic [     4:0] fp_flags;

  assign fp_increment = !s1_ctrl.odd && increment;
  assign fp_double    = s1_ctrl.dst_eew == Ew64;

  if (Width == 64) begin : g_sum_double
    assign sum = fp_double ? {s1_base[10:0], 52'b0} + SumW'(s1_kept[52:0]) + SumW'(fp_increment) :
                             SumW'({s1_base[7:0], 23'b0}) + SumW'(s1_kept[23:0]) +
                             SumW'(fp_increment);
  end else begin : g_sum_single
    assign sum = {s1_base[7:0], 23'b0} + SumW'(s1_kept[23:0]) + SumW'(fp_increment);

    // The FP64 fields are never used at this width
    logic unused_double;
    assign unused_double = ^{s1_kept[Width-1:24], fp_double, s1_base[10:8], fp_sig[31:0],
                             fp_result[63:32]};
  end

  // Only FP64 to FP32 can overflow
  assign fp_overflow = !fp_double && (s1_too_big || sum[30:23] == '1);

  always_comb begin
    fp_flags = '0;
    if (fp_double) begin
      fp_result = {s1_sign, 63'(sum)};
      if (s1_nan) fp_result = 64'h7ff8_0000_0000_0000;
      else if (s1_inf) fp_result = {s1_sign, 11'h7ff, 52'b0};
      else if (s1_zero) fp_result = {s1_sign, 63'b0};
    end else begin
      fp_result = {32'b0, s1_sign, sum[30:0]};
      if (s1_nan) begin
        fp_result = 64'h7fc0_0000;
      end else if (s1_inf || (fp_overflow && overflow_to_inf(s1_ctrl.rm, s1_sign))) begin
        fp_result = {32'b0, s1_sign, 8'hff, 23'b0};
      end else if (fp_overflow) begin
        fp_result = {32'b0, s1_sign, 8'hfe, 23'h7f_ffff};
      end else if (s1_zero) begin
        fp_result = {32'b0, s1_sign, 31'b0};
      end else begin
        fp_result[0] = fp_result[0] || (s1_ctrl.odd && inexact);
      end
    end
    if (s1_nan) begin
      fp_flags[FlagNv] = s1_snan;
    end else if (!s1_inf && !s1_zero) begin
      fp_flags[FlagOf] = fp_overflow;
      fp_flags[FlagUf] = s1_tiny && inexact && !fp_overflow;
      fp_flags[FlagNx] = inexact || fp_overflow;
    end
  end

  // Stage 2 registers
  always_ff @(posedge clk_i) begin
    if (load_i[1]) begin
      result_o <= s1_ctrl.dst_float ? Width'(fp_result) : int_result;
      flags_o  <= s1_ctrl.dst_float ? fp_flags : int_flags;
    end
  end

  logic unused_fields;
  assign unused_fields = ^{s1_ctrl.src_float, s1_ctrl.src_signed, s1_ctrl.src_eew, rounded[Width],
                           s1_base[ExpW-1:11]};

endmodule
