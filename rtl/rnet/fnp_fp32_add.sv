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
  localparam int KEPT_W = WORK_W - 1;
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

  // Alignment shift of an exponent difference, saturated
  function automatic logic [SHIFT_W-1:0] saturate_shift(input logic [EXP_W-1:0] diff);
    return (diff > EXP_W'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : diff[SHIFT_W-1:0];
  endfunction

  // Significand moved right by the shift, with the bits that fall below the
  // round bit folded into a sticky bit. Bit i falls there once the shift is
  // at least i + GRS_W.
  function automatic logic [WORK_W-1:0] align(input logic [SIG_W-1:0] sig,
                                              input logic [SHIFT_W-1:0] shift);
    logic [KEPT_W-1:0] kept;
    logic [ SIG_W-1:0] sticky_mask;
    kept = {sig, (KEPT_W - SIG_W)'(0)} >> shift;
    for (int bit_index = 0; bit_index < SIG_W; bit_index++) begin
      sticky_mask[bit_index] = int'(shift) >= bit_index + GRS_W;
    end
    return {kept, |(sig & sticky_mask)};
  endfunction

  // Kogge-Stone carry network over NETWORK_W bits. Bit i of each half is the
  // group generate or propagate of bits [i:0]. Synthesis sized its own
  // adders to a layout estimate that counts wide fan-outs as buffered, and
  // the path reports then missed, so the carries are written out here.
  localparam int NETWORK_W = 32;
  localparam int PREFIX_LEVELS = $clog2(NETWORK_W);

  function automatic logic [2*NETWORK_W-1:0] carry_network(
      input logic [NETWORK_W-1:0] bit_generate, input logic [NETWORK_W-1:0] bit_propagate);
    logic [NETWORK_W-1:0] group_generate;
    logic [NETWORK_W-1:0] group_propagate;
    group_generate  = bit_generate;
    group_propagate = bit_propagate;
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      for (int bit_index = NETWORK_W - 1; bit_index >= (1 << level); bit_index--) begin
        group_generate[bit_index] = group_generate[bit_index]
            | (group_propagate[bit_index] & group_generate[bit_index-(1<<level)]);
        group_propagate[bit_index] = group_propagate[bit_index]
            & group_propagate[bit_index-(1<<level)];
      end
    end
    return {group_generate, group_propagate};
  endfunction

  // -----------------------------------------------------------------------
  // Stage 1: order by exponent, specials, bypass, align

  logic a_bigger;
  logic [FP32_W-1:0] larger;
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic [EXP_W-1:0] larger_exp;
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

  // One network gives a + ~b with a carry-in of 0 and of 1: the second is
  // a - b, its carry out is a >= b, and the inverted first is b - a.
  logic [NETWORK_W-1:0] exp_generate;
  logic [NETWORK_W-1:0] exp_propagate;
  logic [EXP_W-1:0] b_exp_inverted;
  logic [EXP_W-1:0] exp_carry_zero;
  logic [EXP_W-1:0] exp_carry_one;
  logic [EXP_W-1:0] a_minus_b;
  logic [EXP_W-1:0] b_minus_a;

  assign b_exp_inverted = ~b_exp;
  assign {exp_generate, exp_propagate} = carry_network(
      NETWORK_W'(a_exp & b_exp_inverted), NETWORK_W'(a_exp ^ b_exp_inverted)
  );
  assign exp_carry_zero = {exp_generate[EXP_W-2:0], 1'b0};
  assign exp_carry_one = {exp_generate[EXP_W-2:0] | exp_propagate[EXP_W-2:0], 1'b1};
  assign a_minus_b = a_exp ^ b_exp_inverted ^ exp_carry_one;
  assign b_minus_a = ~(a_exp ^ b_exp_inverted ^ exp_carry_zero);
  assign a_bigger = exp_generate[EXP_W-1] || exp_propagate[EXP_W-1];

  assign larger = a_bigger ? i_a : i_b;
  assign larger_exp = a_bigger ? a_exp : b_exp;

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
  // count, the shift and the rounding add together miss the clock. Each
  // operand is aligned as if it were the smaller one, so the order picks
  // between two results instead of holding up the shift. The sticky bit is
  // taken from the significand under a mask of the shift, beside the shifter
  // rather than behind it.
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;
  logic [WORK_W-1:0] a_aligned;
  logic [WORK_W-1:0] b_aligned;
  logic subtract;
  logic [SUM_W-1:0] small_operand;

  assign a_sig = {i_a[MAG_W-1:MAN_W] != '0, i_a[MAN_W-1:0]};
  assign b_sig = {i_b[MAG_W-1:MAN_W] != '0, i_b[MAN_W-1:0]};
  assign a_aligned = align(a_sig, saturate_shift(b_minus_a));
  assign b_aligned = align(b_sig, saturate_shift(a_minus_b));

  // A subtraction takes the complemented operand into stage 2, where
  // big + ~small gives both differences without a wide select in front of
  // the adder
  assign subtract = i_a[MAG_W] != i_b[MAG_W];
  assign small_operand = {SUM_W{subtract}} ^ {1'b0, a_bigger ? b_aligned : a_aligned};

  logic s1_valid_r;
  logic s1_present_r;
  logic s1_bypass_r;
  logic [FP32_W-1:0] s1_bypass_value_r;
  logic s1_subtract_r;
  logic s1_sign_r;
  logic s1_zero_sign_r;
  logic [EXP_W-1:0] s1_exp_r;
  logic [SIG_W-1:0] s1_big_sig_r;
  logic [SUM_W-1:0] s1_small_operand_r;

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
      s1_subtract_r <= subtract;
      s1_sign_r <= larger[MAG_W];
      s1_zero_sign_r <= i_a[MAG_W] && i_b[MAG_W];
      s1_exp_r <= larger_exp;
      s1_big_sig_r <= {larger[MAG_W-1:MAN_W] != '0, larger[MAN_W-1:0]};
      s1_small_operand_r <= small_operand;
    end
  end

  // -----------------------------------------------------------------------
  // Stage 2: add, count leading zeros

  logic [SUM_W-1:0] big_work;
  logic [NETWORK_W-1:0] sum_generate;
  logic [NETWORK_W-1:0] sum_propagate;
  logic [SUM_W-1:0] carry_zero;
  logic [SUM_W-1:0] carry_one;
  logic [SUM_W-1:0] sum_carry_zero;
  logic [SUM_W-1:0] sum_carry_one;
  logic big_not_less;

  assign big_work = {1'b0, s1_big_sig_r, GRS_W'(0)};

  // As in stage 1: big + operand with a carry-in of 0 and of 1 gives the
  // sum, big - small and, inverted, small - big from one network
  assign {sum_generate, sum_propagate} = carry_network(
      NETWORK_W'(big_work & s1_small_operand_r), NETWORK_W'(big_work ^ s1_small_operand_r)
  );
  assign carry_zero = {sum_generate[SUM_W-2:0], 1'b0};
  assign carry_one = {sum_generate[SUM_W-2:0] | sum_propagate[SUM_W-2:0], 1'b1};
  assign sum_carry_zero = big_work ^ s1_small_operand_r ^ carry_zero;
  assign sum_carry_one = big_work ^ s1_small_operand_r ^ carry_one;
  assign big_not_less = sum_generate[SUM_W-1] || sum_propagate[SUM_W-1];

  // The sum or big - small is picked by the registered subtract. Only
  // small - big waits on the carry out, so it gets a count of its own and
  // the late select is left with the count and the register input.
  logic [SUM_W-1:0] forward_sum;
  logic [SUM_W-1:0] reverse_sum;
  logic take_reverse;
  logic [SUM_W-1:0] sum;
  logic sum_sign;

  assign forward_sum = s1_subtract_r ? sum_carry_one : sum_carry_zero;
  assign reverse_sum = ~sum_carry_zero;
  assign take_reverse = s1_subtract_r && !big_not_less;
  assign sum = take_reverse ? reverse_sum : forward_sum;
  assign sum_sign = take_reverse ? !s1_sign_r : s1_sign_r;

  // The left shift stops at exponent 1, which leaves a subnormal. A one at
  // that position, decoded from the registered exponent, ends the count
  // there and keeps a compare off the end of the count.
  logic [NORM_EXP_W-1:0] shift_limit;
  logic [WORK_W-1:0] limit_mark;
  logic [LZC_W-1:0] left_shift;

  assign shift_limit = NORM_EXP_W'(s1_exp_r) - 1'b1;

  always_comb begin
    limit_mark = '0;
    for (int shift = 0; shift < WORK_W; shift++) begin
      if (int'(shift_limit) == shift) begin
        limit_mark[WORK_W-1-shift] = 1'b1;
      end
    end
  end

  assign left_shift = take_reverse ? leading_zeros(
      reverse_sum[WORK_W-1:0] | limit_mark
  ) : leading_zeros(
      forward_sum[WORK_W-1:0] | limit_mark
  );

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

  // A carry out of the mantissa moves the exponent, up to infinity. The
  // increment is formed beside the rounding decision, which only selects.
  logic [MAG_W-1:0] truncated;
  logic [MAG_W-1:0] incremented;
  // The network has one width for every sum, so its top bits go unread
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NETWORK_W-1:0] increment_generate;
  logic [NETWORK_W-1:0] all_ones_below;
  /* verilator lint_on UNUSEDSIGNAL */

  assign truncated = {exp_field, norm[WORK_W-2:GRS_W]};
  assign {increment_generate, all_ones_below} = carry_network('0, NETWORK_W'(truncated));
  assign incremented = truncated ^ {all_ones_below[MAG_W-2:0], 1'b1};
  assign rounded = round_up ? incremented : truncated;
  assign sum_zero = s2_sum_r == '0;
  assign overflow = norm_exp >= NORM_EXP_W'(EXP_ONES);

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
  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid ##FADD_LATENCY cycles_since_reset >= FADD_LATENCY |-> o_valid)
  else $error("fnp_fp32_add: result missing FADD_LATENCY cycles after its operands");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("fnp_fp32_add: i_valid unknown");

  a_nan_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_present && o_sum[MAG_W-1:MAN_W] == EXP_ONES && o_sum[MAN_W-1:0] != '0
      && cycles_since_reset >= FADD_LATENCY && $past(
      both_present, FADD_LATENCY
  ) |-> o_sum == FP32_CANONICAL_NAN)
  else $error("fnp_fp32_add: NaN result %h is not canonical", o_sum);
`endif

endmodule
