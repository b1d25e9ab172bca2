// FP32 fused multiply-add, RN(a * b + c) with one round-to-nearest-even
//
// The first stage builds the product in carry-save form and works out the
// addend's alignment from the exponents alone. The second shifts the addend
// into a 77-bit window beside the product, merges the three rows into two
// and adds their low halves, the third adds the high halves and takes the
// magnitude, the fourth counts leading zeros and normalizes, and the fifth
// rounds and packs. The product sits three bits above the window's sticky
// bit, so a subnormal factor still leaves room for the guard bit whenever
// addend bits fall out of the window. When the addend lies far above the
// product we keep it at the top and leave the product in place, below a
// quarter of the addend's last place, where only whether it is zero can
// change the rounding.
module fnp_vpu_fma
  import fnp_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [FP32_W-1:0] i_a,
    input  logic [FP32_W-1:0] i_b,
    input  logic [FP32_W-1:0] i_c,
    output logic              o_valid,
    output logic [FP32_W-1:0] o_result
);

  // Formats
  localparam int MAN_W = 23;
  localparam int SIG_W = MAN_W + 1;
  localparam int EXP_W = 8;
  localparam int PROD_W = 2 * SIG_W;
  localparam logic [EXP_W-1:0] EXP_ONES = '1;

  // Window. Bit 0 is the addend's sticky bit, the product fills bits
  // [PROD_LSB+PROD_W-1:PROD_LSB], and an unshifted addend has its LSB at
  // ADDEND_LSB, two bits clear of the product's top.
  localparam int PROD_LSB = 3;
  localparam int ADDEND_LSB = PROD_LSB + PROD_W + 2;
  localparam int WINDOW_W = ADDEND_LSB + SIG_W;
  localparam int SUM_W = WINDOW_W + 1;
  localparam int UPPER_W = SUM_W - PROD_LSB - PROD_W;
  localparam int LOW_W = SUM_W / 2;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int ADDEND_FIELD_W = WINDOW_W - 1;
  localparam int SHIFT_W = 7;
  localparam int DROP_W = 5;

  // Exponents. The product's LSB weighs 2^(ea + eb - 2 * (EXP_BIAS + MAN_W))
  // and the addend's 2^(ec - EXP_BIAS - MAN_W), with subnormals at exponent 1.
  // The anchor is the biased exponent of the window's top bit minus one, which
  // is also the longest left shift that keeps the result out of the subnormal
  // range (ec - 1 with the addend at the top, ea + eb - 101 otherwise).
  localparam int EXP_BIAS = 127;
  localparam int ANCHOR_W = 9;
  localparam int DIFF_W = 11;
  localparam logic signed [DIFF_W-1:0] SHIFT_OFFSET =
      DIFF_W'(EXP_BIAS + MAN_W - ADDEND_LSB + PROD_LSB);
  localparam logic [ANCHOR_W-1:0] PROD_ANCHOR_OFFSET =
      ANCHOR_W'(EXP_BIAS + 2 * MAN_W + PROD_LSB - WINDOW_W + 2);

  // Normalization and rounding
  localparam int LZC_IN_W = 128;
  localparam int LZC_W = 7;
  localparam int GUARD_BIT = WINDOW_W - SIG_W - 1;

  // Leading zeros of a power-of-two-wide vector, as a binary tree. An all-zero
  // input gives LZC_IN_W - 1, which the caller avoids with a one at the bottom.
  function automatic logic [LZC_W-1:0] leading_zeros(input logic [LZC_IN_W-1:0] value);
    logic [LZC_IN_W-1:0] any_one;
    logic [LZC_W-1:0] count[LZC_IN_W];
    any_one = value;
    for (int node = 0; node < LZC_IN_W; node++) begin
      count[node] = '0;
    end
    for (int level = 0; level < LZC_W; level++) begin
      for (int node = 0; node < (LZC_IN_W >> (level + 1)); node++) begin
        if (any_one[2*node+1]) begin
          count[node] = count[2*node+1];
        end else begin
          count[node] = count[2*node] | LZC_W'(1 << level);
        end
        any_one[node] = any_one[2*node+1] || any_one[2*node];
      end
    end
    return count[0];
  endfunction

  // -----------------------------------------------------------------------
  // Stage 1: decode, multiply, align the addend

  logic a_sign;
  logic b_sign;
  logic c_sign;
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic [EXP_W-1:0] c_exp;
  logic [MAN_W-1:0] a_man;
  logic [MAN_W-1:0] b_man;
  logic [MAN_W-1:0] c_man;

  assign {a_sign, a_exp, a_man} = i_a;
  assign {b_sign, b_exp, b_man} = i_b;
  assign {c_sign, c_exp, c_man} = i_c;

  // Subnormals and zeros take exponent 1 with a hidden zero
  logic a_normal;
  logic b_normal;
  logic c_normal;
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;
  logic [SIG_W-1:0] c_sig;
  logic [EXP_W-1:0] a_exp_eff;
  logic [EXP_W-1:0] b_exp_eff;
  logic [EXP_W-1:0] c_exp_eff;

  assign a_normal  = a_exp != '0;
  assign b_normal  = b_exp != '0;
  assign c_normal  = c_exp != '0;
  assign a_sig     = {a_normal, a_man};
  assign b_sig     = {b_normal, b_man};
  assign c_sig     = {c_normal, c_man};
  assign a_exp_eff = {a_exp[EXP_W-1:1], a_exp[0] || !a_normal};
  assign b_exp_eff = {b_exp[EXP_W-1:1], b_exp[0] || !b_normal};
  assign c_exp_eff = {c_exp[EXP_W-1:1], c_exp[0] || !c_normal};

  // Special operands
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic c_inf;
  logic a_nan;
  logic b_nan;
  logic c_nan;
  logic prod_sign;
  logic prod_inf;
  logic effective_sub;
  logic force_nan;
  logic force_inf;
  logic inf_sign;

  assign a_zero = !a_normal && (a_man == '0);
  assign b_zero = !b_normal && (b_man == '0);
  assign a_inf = (a_exp == EXP_ONES) && (a_man == '0);
  assign b_inf = (b_exp == EXP_ONES) && (b_man == '0);
  assign c_inf = (c_exp == EXP_ONES) && (c_man == '0);
  assign a_nan = (a_exp == EXP_ONES) && (a_man != '0);
  assign b_nan = (b_exp == EXP_ONES) && (b_man != '0);
  assign c_nan = (c_exp == EXP_ONES) && (c_man != '0);

  assign prod_sign = a_sign ^ b_sign;
  assign prod_inf = a_inf || b_inf;
  assign effective_sub = prod_sign ^ c_sign;
  assign force_nan = a_nan || b_nan || c_nan || (a_inf && b_zero) || (a_zero && b_inf) ||
      (prod_inf && c_inf && effective_sub);
  assign force_inf = prod_inf || c_inf;
  assign inf_sign = prod_inf ? prod_sign : c_sign;

  // Product in carry-save form
  logic [PROD_W-1:0] prod_sum;
  logic [PROD_W-1:0] prod_carry;
  logic prod_overflow;

  fnp_vpu_fma_mul #(
      .SIG_W(SIG_W)
  ) u_mul (
      .i_multiplicand(a_sig),
      .i_multiplier  (b_sig),
      .o_sum         (prod_sum),
      .o_carry       (prod_carry),
      .o_overflow    (prod_overflow)
  );

  // Alignment. The addend moves right from the top of the window by the
  // difference of the exponents, and stays at the top when it is the larger.
  logic signed [DIFF_W-1:0] shift_raw;
  logic [ANCHOR_W-1:0] prod_exp;
  logic prod_zero;
  logic addend_above;
  logic addend_gone;
  logic [ANCHOR_W-1:0] anchor;

  assign prod_exp = ANCHOR_W'(a_exp_eff) + ANCHOR_W'(b_exp_eff);
  assign shift_raw = DIFF_W'(prod_exp) - DIFF_W'(c_exp_eff) - SHIFT_OFFSET;

  // A zero product must not push the addend into the sticky bit
  assign prod_zero = a_zero || b_zero;
  assign addend_above = (shift_raw <= 0) || prod_zero;
  assign addend_gone = shift_raw[DIFF_W-2:SHIFT_W] != '0;
  assign anchor = addend_above ? ANCHOR_W'(c_exp_eff) - 1'b1 : prod_exp - PROD_ANCHOR_OFFSET;

  // Addend bits that fall below window bit 1 only set the sticky bit. They
  // are the lowest (shift_raw - ADDEND_LSB + 1) bits of the significand,
  // which we count from the exponents alone to keep the shifter off this path.
  localparam logic signed [DIFF_W-1:0] DROP_OFFSET = SHIFT_OFFSET + DIFF_W'(ADDEND_LSB - 1);

  logic signed [DIFF_W-1:0] drop_raw;
  logic [DROP_W-1:0] drop_count;

  assign drop_raw = DIFF_W'(prod_exp) - DIFF_W'(c_exp_eff) - DROP_OFFSET;

  always_comb begin
    if (prod_zero || drop_raw <= 0) begin
      drop_count = '0;
    end else if (drop_raw >= DIFF_W'(SIG_W)) begin
      drop_count = DROP_W'(SIG_W);
    end else begin
      drop_count = DROP_W'(drop_raw);
    end
  end

  // The shift itself waits for stage 2, so this stage ends at the
  // multiplier's tree and the exponent adders run beside it.
  logic s1_valid_r;
  logic [PROD_W-1:0] s1_prod_sum_r;
  logic [PROD_W-1:0] s1_prod_carry_r;
  logic s1_prod_overflow_r;
  logic [SIG_W-1:0] s1_c_sig_r;
  logic [SHIFT_W-1:0] s1_shift_r;
  logic s1_addend_above_r;
  logic s1_addend_gone_r;
  logic [DROP_W-1:0] s1_drop_count_r;
  logic [ANCHOR_W-1:0] s1_anchor_r;
  logic s1_prod_sign_r;
  logic s1_sub_r;
  logic s1_nan_r;
  logic s1_inf_r;
  logic s1_inf_sign_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_prod_sum_r      <= prod_sum;
    s1_prod_carry_r    <= prod_carry;
    s1_prod_overflow_r <= prod_overflow;
    s1_c_sig_r         <= c_sig;
    s1_shift_r         <= shift_raw[SHIFT_W-1:0];
    s1_addend_above_r  <= addend_above;
    s1_addend_gone_r   <= addend_gone;
    s1_drop_count_r    <= drop_count;
    s1_anchor_r        <= anchor;
    s1_prod_sign_r     <= prod_sign;
    s1_sub_r           <= effective_sub;
    s1_nan_r           <= force_nan;
    s1_inf_r           <= force_inf;
    s1_inf_sign_r      <= inf_sign;
  end

  // -----------------------------------------------------------------------
  // Stage 2: align the addend, merge the rows, add the low half

  // Shifts of WINDOW_W - 1 up to 2^SHIFT_W - 1 already leave the field
  // empty, and the range flags only select the shifter's output.
  logic [ADDEND_FIELD_W-1:0] addend_top;
  logic [ADDEND_FIELD_W-1:0] addend_shifted;
  logic [ADDEND_FIELD_W-1:0] addend_field;
  logic [WINDOW_W-1:0] addend_window;

  assign addend_top = {s1_c_sig_r, (ADDEND_FIELD_W - SIG_W)'(0)};
  assign addend_shifted = addend_top >> s1_shift_r;

  always_comb begin
    if (s1_addend_above_r) begin
      addend_field = addend_top;
    end else if (s1_addend_gone_r) begin
      addend_field = '0;
    end else begin
      addend_field = addend_shifted;
    end
  end

  logic [SIG_W-1:0] drop_mask;
  logic addend_sticky;

  assign drop_mask = ~({SIG_W{1'b1}} << s1_drop_count_r);
  assign addend_sticky = |(s1_c_sig_r & drop_mask);
  assign addend_window = {addend_field, addend_sticky} ^ {WINDOW_W{s1_sub_r}};

  // The product rows may carry once out of bit PROD_W-1, and the ones above
  // the product cancel that carry modulo 2^SUM_W.
  logic [SUM_W-1:0] prod_row;
  logic [SUM_W-1:0] carry_row;
  logic [SUM_W-1:0] addend_row;
  logic [SUM_W-1:0] merged_sum;
  logic [SUM_W-1:0] merged_carry;

  assign prod_row = {{UPPER_W{s1_prod_overflow_r}}, s1_prod_sum_r, PROD_LSB'(0)};
  assign carry_row = {UPPER_W'(0), s1_prod_carry_r, PROD_LSB'(0)};
  assign addend_row = {s1_sub_r, addend_window};
  assign merged_sum = prod_row ^ carry_row ^ addend_row;
  assign merged_carry = {
    (prod_row[SUM_W-2:0] & carry_row[SUM_W-2:0]) | (prod_row[SUM_W-2:0] & addend_row[SUM_W-2:0]) |
        (carry_row[SUM_W-2:0] & addend_row[SUM_W-2:0]),
    1'b0
  };

  // A subtraction adds the inverted addend, so the difference is the sum plus
  // one. Both sums come from one prefix network as a compound adder, the +1
  // taking the group propagate as its carry. The merged carry row's bit 0 is
  // always clear, so its last bit is left out of the network.
  logic [LOW_W:0] low_plain;
  logic [LOW_W:0] low_plus_one;

  /* verilator lint_off UNUSEDSIGNAL */
  prefix_sums_t low_sums;
  /* verilator lint_on UNUSEDSIGNAL */

  assign low_sums = prefix_compound_add(
      PREFIX_W'(merged_sum[LOW_W-1:0]), PREFIX_W'({merged_carry[LOW_W-1:1], 1'b0})
  );
  assign low_plain = low_sums.plain[LOW_W:0];
  assign low_plus_one = low_sums.plus_one[LOW_W:0];

  logic s2_valid_r;
  logic [LOW_W:0] s2_low_plain_r;
  logic [LOW_W:0] s2_low_plus_one_r;
  logic [HIGH_W-1:0] s2_high_sum_r;
  logic [HIGH_W-1:0] s2_high_carry_r;
  logic [ANCHOR_W-1:0] s2_anchor_r;
  logic s2_prod_sign_r;
  logic s2_sub_r;
  logic s2_nan_r;
  logic s2_inf_r;
  logic s2_inf_sign_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_low_plain_r    <= low_plain;
    s2_low_plus_one_r <= low_plus_one;
    s2_high_sum_r     <= merged_sum[SUM_W-1:LOW_W];
    s2_high_carry_r   <= merged_carry[SUM_W-1:LOW_W];
    s2_anchor_r       <= s1_anchor_r;
    s2_prod_sign_r    <= s1_prod_sign_r;
    s2_sub_r          <= s1_sub_r;
    s2_nan_r          <= s1_nan_r;
    s2_inf_r          <= s1_inf_r;
    s2_inf_sign_r     <= s1_inf_sign_r;
  end

  // -----------------------------------------------------------------------
  // Stage 3: add the high half and take the magnitude

  // The high half is added with a carry-in of 0 and of 1 at once, and the
  // registered carries out of the low half pick the two sums.
  logic [HIGH_W-1:0] high_plain;
  logic [HIGH_W-1:0] high_plus_one;

  /* verilator lint_off UNUSEDSIGNAL */
  prefix_sums_t high_sums;
  /* verilator lint_on UNUSEDSIGNAL */

  assign high_sums = prefix_compound_add(PREFIX_W'(s2_high_sum_r), PREFIX_W'(s2_high_carry_r));
  assign high_plain = high_sums.plain[HIGH_W-1:0];
  assign high_plus_one = high_sums.plus_one[HIGH_W-1:0];

  // When the difference is negative its magnitude is the inverted sum
  logic [SUM_W-1:0] sum_plain;
  logic [SUM_W-1:0] sum_plus_one;
  logic negative;
  logic [WINDOW_W-1:0] magnitude;
  logic result_sign;

  assign sum_plain = {
    s2_low_plain_r[LOW_W] ? high_plus_one : high_plain, s2_low_plain_r[LOW_W-1:0]
  };
  assign sum_plus_one = {
    s2_low_plus_one_r[LOW_W] ? high_plus_one : high_plain, s2_low_plus_one_r[LOW_W-1:0]
  };
  assign negative = s2_sub_r && sum_plus_one[SUM_W-1];
  assign result_sign = s2_prod_sign_r ^ negative;

  always_comb begin
    if (!s2_sub_r) begin
      magnitude = sum_plain[WINDOW_W-1:0];
    end else if (negative) begin
      magnitude = ~sum_plain[WINDOW_W-1:0];
    end else begin
      magnitude = sum_plus_one[WINDOW_W-1:0];
    end
  end

  // x + (-x) is +0, and zeros of one sign keep it
  logic zero_sign;
  logic nonzero_sign;

  assign zero_sign = !s2_sub_r && s2_prod_sign_r;
  assign nonzero_sign = s2_inf_r ? s2_inf_sign_r : result_sign;

  // A marker bit at the anchor stops the leading-zero count of stage 4 where
  // the result turns subnormal, so the count is already the left shift. It
  // only needs the anchor and is placed here, beside the adders.
  logic [WINDOW_W-1:0] limit_marker;

  assign limit_marker = (s2_anchor_r < ANCHOR_W'(WINDOW_W)) ?
      (WINDOW_W'(1) << (WINDOW_W - 1 - int'(s2_anchor_r))) : '0;

  logic s3_valid_r;
  logic [WINDOW_W-1:0] s3_magnitude_r;
  logic [WINDOW_W-1:0] s3_marker_r;
  logic [ANCHOR_W-1:0] s3_anchor_r;
  logic s3_sign_r;
  logic s3_zero_sign_r;
  logic s3_nan_r;
  logic s3_inf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_magnitude_r <= magnitude;
    s3_marker_r    <= limit_marker;
    s3_anchor_r    <= s2_anchor_r;
    s3_sign_r      <= nonzero_sign;
    s3_zero_sign_r <= zero_sign;
    s3_nan_r       <= s2_nan_r;
    s3_inf_r       <= s2_inf_r;
  end

  // -----------------------------------------------------------------------
  // Stage 4: count leading zeros and normalize

  logic [LZC_W-1:0] norm_shift;
  logic exact_zero;

  assign norm_shift = leading_zeros(
      {s3_magnitude_r | s3_marker_r, 1'b1, (LZC_IN_W - WINDOW_W - 1)'(0)}
  );
  assign exact_zero = s3_magnitude_r == '0;

  // Normalize, largest step first. The top bits of the count settle first in
  // the tree, so each step starts as soon as its own bit is known.
  logic [SIG_W:0] normalized;
  logic [ANCHOR_W-1:0] exp_base;
  logic [SIG_W-1:0] sig;
  logic guard;
  logic sticky;

  always_comb begin
    logic [WINDOW_W-1:0] value;
    value = s3_magnitude_r;
    for (int step = LZC_W - 1; step >= 0; step--) begin
      if (norm_shift[step]) begin
        value = value << (1 << step);
      end
    end
    normalized = value[WINDOW_W-1-:SIG_W+1];
  end

  assign exp_base = s3_anchor_r - ANCHOR_W'(norm_shift);
  assign {sig, guard} = normalized;

  // A bit lands below the guard bit when its trailing-zero count plus the
  // shift stays under GUARD_BIT. The trailing zeros are counted beside the
  // leading zeros, so only a short compare follows the count.
  logic [GUARD_BIT-1:0] low_reversed;
  logic [LZC_W-1:0] low_trailing_zeros;

  always_comb begin
    for (int bit_index = 0; bit_index < GUARD_BIT; bit_index++) begin
      low_reversed[bit_index] = s3_magnitude_r[GUARD_BIT-1-bit_index];
    end
  end

  assign low_trailing_zeros = leading_zeros({low_reversed, 1'b1, (LZC_IN_W - GUARD_BIT - 1)'(0)});
  assign sticky = ({1'b0, low_trailing_zeros} + {1'b0, norm_shift}) < (LZC_W + 1)'(GUARD_BIT);

  logic s4_valid_r;
  logic [SIG_W-1:0] s4_sig_r;
  logic s4_guard_r;
  logic s4_sticky_r;
  logic [ANCHOR_W-1:0] s4_exp_base_r;
  logic s4_zero_r;
  logic s4_sign_r;
  logic s4_zero_sign_r;
  logic s4_nan_r;
  logic s4_inf_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_sig_r       <= sig;
    s4_guard_r     <= guard;
    s4_sticky_r    <= sticky;
    s4_exp_base_r  <= exp_base;
    s4_zero_r      <= exact_zero;
    s4_sign_r      <= s3_sign_r;
    s4_zero_sign_r <= s3_zero_sign_r;
    s4_nan_r       <= s3_nan_r;
    s4_inf_r       <= s3_inf_r;
  end

  // -----------------------------------------------------------------------
  // Stage 5: round and pack

  logic round_up;

  assign round_up = s4_guard_r && (s4_sticky_r || s4_sig_r[0]);

  // Compound increment. The significand and its successor are both ready
  // before the rounding decision, which only selects between them.
  logic [SIG_W:0] sig_plus_one;
  logic [SIG_W:0] sig_rounded;

  /* verilator lint_off UNUSEDSIGNAL */
  prefix_t sig_increment;
  /* verilator lint_on UNUSEDSIGNAL */

  assign sig_increment = prefix_add(PREFIX_W'(s4_sig_r), PREFIX_W'(1));
  assign sig_plus_one  = sig_increment[SIG_W:0];
  assign sig_rounded   = round_up ? sig_plus_one : {1'b0, s4_sig_r};

  // The significand's leading one adds one to the exponent field and a carry
  // out of it adds two, so a subnormal that rounds up to 2^-126 and a
  // significand that carries out both land on the right exponent. All three
  // fields and their overflow checks are ready before the selection.
  logic [ANCHOR_W-1:0] exp_plus_one;
  logic [ANCHOR_W-1:0] exp_plus_two;
  logic [ANCHOR_W-1:0] exp_field;
  logic overflow;
  logic [FP32_W-1:0] result;

  assign exp_plus_one = s4_exp_base_r + ANCHOR_W'(1);
  assign exp_plus_two = s4_exp_base_r + ANCHOR_W'(2);

  always_comb begin
    if (sig_rounded[SIG_W]) begin
      exp_field = exp_plus_two;
    end else if (sig_rounded[SIG_W-1]) begin
      exp_field = exp_plus_one;
    end else begin
      exp_field = s4_exp_base_r;
    end
  end

  assign overflow = exp_field >= ANCHOR_W'(EXP_ONES);

  always_comb begin
    if (s4_nan_r) begin
      result = FP32_CANONICAL_NAN;
    end else if (s4_inf_r || overflow) begin
      result = {s4_sign_r, EXP_ONES, MAN_W'(0)};
    end else if (s4_zero_r) begin
      result = {s4_zero_sign_r, (FP32_W - 1)'(0)};
    end else begin
      result = {s4_sign_r, exp_field[EXP_W-1:0], sig_rounded[MAN_W-1:0]};
    end
  end

  logic out_valid_r;
  logic [FP32_W-1:0] out_result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_result_r <= result;
  end

  assign o_valid  = out_valid_r;
  assign o_result = out_result_r;

`ifndef SYNTHESIS
  // Checks
  //
  // A reset of one cycle has ended by the time the properties sample, so the
  // ones that span cycles also wait out the first cycle after a reset
  logic started_r;

  always_ff @(posedge i_clk) begin
    started_r <= i_rst_n;
  end

  localparam int STAGES = 5;

  initial begin
    if (STAGES != VPU_FMA_LATENCY) begin
      $fatal(1, "fnp_vpu_fma: %0d stages, VPU_FMA_LATENCY is %0d", STAGES, VPU_FMA_LATENCY);
    end
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("fnp_vpu_fma: i_valid unknown");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r) i_valid |-> ##VPU_FMA_LATENCY o_valid)
  else $error("fnp_vpu_fma: result missing VPU_FMA_LATENCY cycles after its operands");

  a_no_spurious_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r) !i_valid |-> ##VPU_FMA_LATENCY !o_valid)
  else $error("fnp_vpu_fma: result without an operation");

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r) i_valid && !$isunknown(
      {i_a, i_b, i_c}
  ) |-> ##VPU_FMA_LATENCY !$isunknown(
      o_result
  ))
  else $error("fnp_vpu_fma: result has unknown bits");

  // The carry-save product matches the operands' exact product
  a_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> ({1'b0, prod_sum} + {1'b0, prod_carry}) == {
      prod_overflow, PROD_W'(a_sig) * PROD_W'(b_sig)
  })
  else $error("fnp_vpu_fma: carry-save product differs from the exact product");

  // The two merged rows add up to the three
  a_rows_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> merged_sum + merged_carry == prod_row + carry_row + addend_row)
  else $error("fnp_vpu_fma: merged rows differ from the product and addend rows");

  // The compound adders against plain sums
  a_low_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> low_plain == {1'b0, merged_sum[LOW_W-1:0]} + {1'b0, merged_carry[LOW_W-1:0]}
      && low_plus_one == {1'b0, merged_sum[LOW_W-1:0]} + {1'b0, merged_carry[LOW_W-1:0]} + 1'b1)
  else $error("fnp_vpu_fma: low-half sums differ from the plain sums");

  a_high_sums :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> high_plain == s2_high_sum_r + s2_high_carry_r
      && high_plus_one == s2_high_sum_r + s2_high_carry_r + 1'b1)
  else $error("fnp_vpu_fma: high-half sums differ from the plain sums");

  a_increment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s4_valid_r |-> sig_plus_one == {1'b0, s4_sig_r} + 1'b1)
  else $error("fnp_vpu_fma: significand increment differs from the plain sum");

  a_canonical_nan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && (o_result[FP32_W-2-:EXP_W] == EXP_ONES) && (o_result[MAN_W-1:0] != '0)
      |-> o_result == FP32_CANONICAL_NAN)
  else $error("fnp_vpu_fma: NaN result %h is not canonical", o_result);

  // An exact zero has its anchor below 255 + WINDOW_W, so it cannot look like an overflow
  a_zero_not_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r && s4_zero_r |-> !overflow)
  else $error("fnp_vpu_fma: exact zero with an overflowing exponent");

  a_magnitude_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && !s2_sub_r |-> !sum_plain[SUM_W-1])
  else $error("fnp_vpu_fma: sum of an addition left the window");
`endif

endmodule
