// FP32 add with round-to-nearest-even and present bits
//
// The first stage orders the operands by exponent, settles the special cases
// and aligns the other significand, the second adds and counts leading
// zeros, and the third normalizes and rounds. Specials and absent operands skip the datapath on a
// bypass value, so a result always leaves exactly FADD_LATENCY cycles after
// its operands.
module fnp_fp32_add
  import fnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_valid,
    input logic [FP32_W-1:0] i_a,
    input logic              i_a_present,
    input logic [FP32_W-1:0] i_b,
    input logic              i_b_present,

    output logic              o_valid,
    output logic [FP32_W-1:0] o_sum,
    output logic              o_present
);

  // Formats
  localparam int MAN_W = 23;
  localparam int SIG_W = MAN_W + 1;
  localparam int EXP_W = 8;
  localparam int MAG_W = FP32_W - 1;
  localparam logic [EXP_W-1:0] EXP_ONES = '1;

  // Working significand: SIG_W bits, then guard, round and sticky
  localparam int GRS_W = 3;
  localparam int WORK_W = SIG_W + GRS_W;
  localparam int SUM_W = WORK_W + 1;
  localparam int SHIFT_W = 5;
  localparam int SHIFT_MAX = WORK_W - 1;
  localparam int ALIGN_W = SIG_W + SHIFT_MAX;
  localparam int LZC_W = 5;
  localparam int NORM_EXP_W = EXP_W + 1;

  // Leading zeros of the sum below its carry bit, WORK_W when it is zero
  function automatic logic [LZC_W-1:0] leading_zeros(input logic [WORK_W-1:0] value);
    logic [LZC_W-1:0] count;
    count = LZC_W'(WORK_W);
    for (int bit_index = 0; bit_index < WORK_W; bit_index++) begin
      if (value[bit_index]) begin
        count = LZC_W'(WORK_W - 1 - bit_index);
      end
    end
    return count;
  endfunction

  // Alignment shift from the larger exponent, saturated
  function automatic logic [SHIFT_W-1:0] shift_of(input logic [EXP_W-1:0] from_exp,
                                                  input logic [EXP_W-1:0] to_exp);
    logic [EXP_W-1:0] diff;
    diff = from_exp - to_exp;
    return (diff > EXP_W'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : diff[SHIFT_W-1:0];
  endfunction

  // -----------------------------------------------------------------------
  // Stage 1: order by exponent, specials, bypass, align

  logic a_bigger;
  logic [FP32_W-1:0] larger;
  logic [MAG_W-1:0] smaller;
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic [EXP_W-1:0] larger_exp;
  logic [SHIFT_W-1:0] a_over_b;
  logic [SHIFT_W-1:0] b_over_a;
  logic [SHIFT_W-1:0] align_shift;
  logic a_nan;
  logic b_nan;
  logic a_inf;
  logic b_inf;
  logic both_present;
  logic special;
  logic bypass;
  logic [FP32_W-1:0] bypass_value;

  // Operands are ordered by exponent alone, which keeps a 31-bit compare off
  // the alignment path. With equal exponents the difference can come out
  // negative, and stage 2 then takes the reversed one. Subnormals take
  // exponent 1 with a hidden zero.
  assign a_exp = (i_a[MAG_W-1:MAN_W] == '0) ? EXP_W'(1) : i_a[MAG_W-1:MAN_W];
  assign b_exp = (i_b[MAG_W-1:MAN_W] == '0) ? EXP_W'(1) : i_b[MAG_W-1:MAN_W];
  assign a_bigger = a_exp >= b_exp;
  assign larger = a_bigger ? i_a : i_b;
  assign smaller = a_bigger ? i_b[MAG_W-1:0] : i_a[MAG_W-1:0];
  assign a_over_b = shift_of(a_exp, b_exp);
  assign b_over_a = shift_of(b_exp, a_exp);
  assign larger_exp = a_bigger ? a_exp : b_exp;
  assign align_shift = a_bigger ? a_over_b : b_over_a;

  assign a_nan = (i_a[MAG_W-1:MAN_W] == EXP_ONES) && (i_a[MAN_W-1:0] != '0);
  assign b_nan = (i_b[MAG_W-1:MAN_W] == EXP_ONES) && (i_b[MAN_W-1:0] != '0);
  assign a_inf = (i_a[MAG_W-1:MAN_W] == EXP_ONES) && (i_a[MAN_W-1:0] == '0);
  assign b_inf = (i_b[MAG_W-1:MAN_W] == EXP_ONES) && (i_b[MAN_W-1:0] == '0);
  assign both_present = i_a_present && i_b_present;
  assign special = a_nan || b_nan || a_inf || b_inf;
  assign bypass = !both_present || special;

  always_comb begin
    if (!both_present) begin
      bypass_value = i_a_present ? i_a : i_b;
    end else if (a_nan || b_nan || (a_inf && b_inf && (i_a[MAG_W] != i_b[MAG_W]))) begin
      bypass_value = FP32_CANONICAL_NAN;
    end else begin
      bypass_value = a_inf ? i_a : i_b;
    end
  end

  // Alignment sits here and the leading-zero count in stage 2, because the
  // count, the shift and the rounding add together miss the clock.
  logic [  SIG_W-1:0] small_sig;
  logic [ALIGN_W-1:0] aligned_wide;
  logic [ WORK_W-1:0] aligned;

  assign small_sig = {smaller[MAG_W-1:MAN_W] != '0, smaller[MAN_W-1:0]};
  assign aligned_wide = {small_sig, (ALIGN_W - SIG_W)'(0)} >> align_shift;
  assign aligned = {aligned_wide[ALIGN_W-1-:WORK_W-1], |aligned_wide[ALIGN_W-WORK_W:0]};

  logic s1_valid_r;
  logic s1_present_r;
  logic s1_bypass_r;
  logic [FP32_W-1:0] s1_bypass_value_r;
  logic s1_subtract_r;
  logic s1_sign_r;
  logic s1_zero_sign_r;
  logic [EXP_W-1:0] s1_exp_r;
  logic [SIG_W-1:0] s1_big_sig_r;
  logic [WORK_W-1:0] s1_small_work_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_present_r <= i_a_present || i_b_present;
      s1_bypass_r <= bypass;
      s1_bypass_value_r <= bypass_value;
      s1_subtract_r <= i_a[MAG_W] != i_b[MAG_W];
      s1_sign_r <= larger[MAG_W];
      s1_zero_sign_r <= i_a[MAG_W] && i_b[MAG_W];
      s1_exp_r <= larger_exp;
      s1_big_sig_r <= {larger[MAG_W-1:MAN_W] != '0, larger[MAN_W-1:0]};
      s1_small_work_r <= aligned;
    end
  end

  // -----------------------------------------------------------------------
  // Stage 2: add, count leading zeros

  logic [SUM_W-1:0] big_work;
  logic [SUM_W-1:0] small_work;
  logic [SUM_W-1:0] difference;
  logic [SUM_W-1:0] reversed;
  logic [SUM_W-1:0] sum;
  logic sum_sign;
  logic [LZC_W-1:0] zeros;
  logic [NORM_EXP_W-1:0] shift_limit;
  logic [LZC_W-1:0] left_shift;

  assign big_work   = {1'b0, s1_big_sig_r, GRS_W'(0)};
  assign small_work = {1'b0, s1_small_work_r};
  assign difference = big_work - small_work;
  assign reversed   = small_work - big_work;

  always_comb begin
    sum = big_work + small_work;
    sum_sign = s1_sign_r;
    if (s1_subtract_r && difference[SUM_W-1]) begin
      sum = reversed;
      sum_sign = !s1_sign_r;
    end else if (s1_subtract_r) begin
      sum = difference;
    end
  end

  // The left shift stops at exponent 1, which leaves a subnormal
  assign zeros = leading_zeros(sum[WORK_W-1:0]);
  assign shift_limit = NORM_EXP_W'(s1_exp_r) - 1'b1;
  assign left_shift = (NORM_EXP_W'(zeros) > shift_limit) ? shift_limit[LZC_W-1:0] : zeros;

  logic s2_valid_r;
  logic s2_present_r;
  logic s2_bypass_r;
  logic [FP32_W-1:0] s2_bypass_value_r;
  logic s2_sign_r;
  logic s2_zero_sign_r;
  logic [EXP_W-1:0] s2_exp_r;
  logic [SUM_W-1:0] s2_sum_r;
  logic [LZC_W-1:0] s2_left_shift_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_present_r <= s1_present_r;
      s2_bypass_r <= s1_bypass_r;
      s2_bypass_value_r <= s1_bypass_value_r;
      s2_sign_r <= sum_sign;
      s2_zero_sign_r <= s1_zero_sign_r;
      s2_exp_r <= s1_exp_r;
      s2_sum_r <= sum;
      s2_left_shift_r <= left_shift;
    end
  end

  // -----------------------------------------------------------------------
  // Stage 3: normalize and round

  logic [WORK_W-1:0] norm;
  logic [NORM_EXP_W-1:0] norm_exp;
  logic [EXP_W-1:0] exp_field;
  logic round_up;
  logic [MAG_W-1:0] rounded;
  logic sum_zero;
  logic overflow;
  logic [FP32_W-1:0] result;

  always_comb begin
    if (s2_sum_r[SUM_W-1]) begin
      norm = {s2_sum_r[SUM_W-1:2], |s2_sum_r[1:0]};
      norm_exp = NORM_EXP_W'(s2_exp_r) + 1'b1;
    end else begin
      norm = s2_sum_r[WORK_W-1:0] << s2_left_shift_r;
      norm_exp = NORM_EXP_W'(s2_exp_r) - NORM_EXP_W'(s2_left_shift_r);
    end
  end

  assign exp_field = norm[WORK_W-1] ? norm_exp[EXP_W-1:0] : '0;
  assign round_up  = norm[GRS_W-1] && (norm[GRS_W-2] || norm[0] || norm[GRS_W]);

  // A carry out of the mantissa moves the exponent, up to infinity
  assign rounded   = {exp_field, norm[WORK_W-2:GRS_W]} + MAG_W'(round_up);
  assign sum_zero  = s2_sum_r == '0;
  assign overflow  = norm_exp >= NORM_EXP_W'(EXP_ONES);

  always_comb begin
    if (s2_bypass_r) begin
      result = s2_bypass_value_r;
    end else if (sum_zero) begin
      result = {s2_zero_sign_r, MAG_W'(0)};
    end else if (overflow) begin
      result = {s2_sign_r, EXP_ONES, MAN_W'(0)};
    end else begin
      result = {s2_sign_r, rounded};
    end
  end

  logic out_valid_r;
  logic out_present_r;
  logic [FP32_W-1:0] out_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      out_present_r <= s2_present_r;
      out_sum_r <= s2_present_r ? result : '0;
    end
  end

  assign o_valid = out_valid_r;
  assign o_sum = out_sum_r;
  assign o_present = out_present_r;

`ifndef SYNTHESIS
  // Checks
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##FADD_LATENCY o_valid)
  else $error("fnp_fp32_add: result missing FADD_LATENCY cycles after its operands");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("fnp_fp32_add: i_valid unknown");

  a_nan_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_present && o_sum[MAG_W-1:MAN_W] == EXP_ONES && o_sum[MAN_W-1:0] != '0
      && $past(
      both_present, FADD_LATENCY
  ) |-> o_sum == FP32_CANONICAL_NAN)
  else $error("fnp_fp32_add: NaN result %h is not canonical", o_sum);
`endif

endmodule
