// BF16 x BF16 + FP32 multiply-add with a single round-to-nearest-even to FP32
//
// The 16-bit product is exact, so we place it at a fixed spot in a 55-bit
// window and shift only the addend against it. Bits of the addend that fall
// below the window are folded into a sticky bit of their own, which leaves the
// rounding exact. The four stages are operand capture, decode with multiply
// and align, add and count leading zeros, and normalize and round, so a result
// leaves exactly MAC_LATENCY cycles after its operands. The first stage only
// registers the operands, because the engine's operand and mode selects in
// front of it already take most of the cycle.
module fnp_mac
  import fnp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_valid,
    input logic [BF16_W-1:0] i_a,
    input logic              i_a_present,
    input logic [BF16_W-1:0] i_b,
    input logic              i_b_present,
    input logic [FP32_W-1:0] i_c,
    input logic              i_c_present,

    output logic              o_valid,
    output logic [FP32_W-1:0] o_sum,
    output logic              o_present
);

  // Formats
  localparam int BF16_MAN_W = 7;
  localparam int BF16_SIG_W = BF16_MAN_W + 1;
  localparam int FP32_MAN_W = 23;
  localparam int FP32_SIG_W = FP32_MAN_W + 1;
  localparam int EXP_W = 8;
  localparam int PROD_W = 2 * BF16_SIG_W;

  // Window layout. The product sits at bits [PROD_LSB+15:PROD_LSB]; the
  // addend's LSB sits at ADDEND_TOP_LSB when it is the larger operand and
  // moves down by the shift amount, with bit 0 kept for the sticky bit.
  localparam int WINDOW_W = 55;
  localparam int PROD_LSB = 12;
  localparam int ADDEND_TOP_LSB = 30;
  localparam int ADDEND_WIN_W = ADDEND_TOP_LSB + FP32_SIG_W;
  localparam int SHIFT_W = 6;
  localparam int SHIFT_MAX = 55;
  localparam int ALIGN_W = FP32_SIG_W + SHIFT_MAX + 1;
  localparam int ALIGN_DROP_W = ALIGN_W - ADDEND_WIN_W + 1;

  // Exponent arithmetic. Anchor is the window exponent plus 180, which keeps
  // it positive: bit k of the window weighs 2^(anchor - 180 + k).
  localparam int SEXP_W = 11;
  localparam int ANCHOR_W = 9;
  localparam int LZC_W = 6;
  localparam logic signed [SEXP_W-1:0] PROD_BIAS = 11'sd100;
  localparam logic [EXP_W-1:0] EXP_ONE = 8'd127;
  localparam logic [EXP_W-1:0] EXP_ONES = '1;

  // Guard and sticky positions after normalization
  localparam int SIG_LSB = WINDOW_W - FP32_SIG_W;
  localparam int GUARD_BIT = SIG_LSB - 1;

  // -----------------------------------------------------------------------
  // Helpers

  // Subnormal BF16 significands are shifted up to a leading one and their
  // biased exponent goes to zero or below.
  function automatic logic [BF16_SIG_W+SEXP_W-1:0] normalize_bf16(input logic [EXP_W-1:0] exp_in,
                                                                  input logic [BF16_MAN_W-1:0] man);
    logic [BF16_SIG_W-1:0] sig;
    logic signed [SEXP_W-1:0] exp_out;
    sig = {1'b1, man};
    exp_out = SEXP_W'($signed({1'b0, exp_in}));
    if (exp_in == '0) begin
      sig = '0;
      exp_out = '0;
      for (int bit_index = 0; bit_index < BF16_MAN_W; bit_index++) begin
        if (man[bit_index]) begin
          sig = {man, 1'b0} << (BF16_MAN_W - 1 - bit_index);
          exp_out = -SEXP_W'(BF16_MAN_W - 1 - bit_index);
        end
      end
    end
    return {sig, exp_out};
  endfunction

  // Leading zeros of the window, as two levels of 8-bit groups
  function automatic logic [LZC_W-1:0] leading_zeros(input logic [WINDOW_W-1:0] value);
    logic [63:0] padded;
    logic [7:0] group_any;
    logic [2:0] group_zeros[8];
    logic [2:0] group_index;
    logic found;
    padded = {value, {(64 - WINDOW_W) {1'b1}}};
    for (int group = 0; group < 8; group++) begin
      group_any[group]   = |padded[group*8+:8];
      group_zeros[group] = 3'd7;
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (padded[group*8+bit_index]) begin
          group_zeros[group] = 3'(7 - bit_index);
        end
      end
    end
    group_index = '0;
    found = 1'b0;
    for (int group = 7; group >= 0; group--) begin
      if (group_any[group] && !found) begin
        group_index = 3'(7 - group);
        found = 1'b1;
      end
    end
    return {group_index, group_zeros[7-group_index]};
  endfunction

  // -----------------------------------------------------------------------
  // Stage 1: operand capture

  logic s1_valid_r;
  logic [BF16_W-1:0] s1_a_r;
  logic s1_a_present_r;
  logic [BF16_W-1:0] s1_b_r;
  logic s1_b_present_r;
  logic [FP32_W-1:0] s1_c_r;
  logic s1_c_present_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_a_r         <= i_a;
      s1_a_present_r <= i_a_present;
      s1_b_r         <= i_b;
      s1_b_present_r <= i_b_present;
      s1_c_r         <= i_c;
      s1_c_present_r <= i_c_present;
    end
  end

  // -----------------------------------------------------------------------
  // Stage 2: decode, multiply, align

  logic a_sign;
  logic b_sign;
  logic c_sign;
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic [EXP_W-1:0] c_exp;
  logic [BF16_MAN_W-1:0] a_man;
  logic [BF16_MAN_W-1:0] b_man;
  logic [FP32_MAN_W-1:0] c_man;

  assign {a_sign, a_exp, a_man} = s1_a_r;
  assign {b_sign, b_exp, b_man} = s1_b_r;
  assign {c_sign, c_exp, c_man} = s1_c_r;

  logic a_zero;
  logic a_inf;
  logic a_nan;
  logic b_zero;
  logic b_inf;
  logic b_nan;
  logic c_special;
  logic c_inf;
  logic c_nan;

  assign a_zero    = (a_exp == '0) && (a_man == '0);
  assign a_inf     = (a_exp == EXP_ONES) && (a_man == '0);
  assign a_nan     = (a_exp == EXP_ONES) && (a_man != '0);
  assign b_zero    = (b_exp == '0) && (b_man == '0);
  assign b_inf     = (b_exp == EXP_ONES) && (b_man == '0);
  assign b_nan     = (b_exp == EXP_ONES) && (b_man != '0);
  assign c_special = (c_exp == EXP_ONES);
  assign c_inf     = c_special && (c_man == '0);
  assign c_nan     = c_special && (c_man != '0);

  logic [BF16_SIG_W-1:0] a_sig;
  logic [BF16_SIG_W-1:0] b_sig;
  logic signed [SEXP_W-1:0] a_norm_exp;
  logic signed [SEXP_W-1:0] b_norm_exp;

  assign {a_sig, a_norm_exp} = normalize_bf16(a_exp, a_man);
  assign {b_sig, b_norm_exp} = normalize_bf16(b_exp, b_man);

  // Present bits. An absent addend behaves as -0, which leaves every product
  // unchanged, -0 included. An absent product behaves as a zero of the
  // addend's sign, so the addend comes back bit for bit.
  logic prod_present;
  logic sum_present;
  logic prod_zero;
  logic prod_sign;
  logic addend_sign;

  assign prod_present = s1_a_present_r && s1_b_present_r;
  assign sum_present  = prod_present || s1_c_present_r;
  assign prod_zero    = !prod_present || a_zero || b_zero;
  assign addend_sign  = s1_c_present_r ? c_sign : 1'b1;
  assign prod_sign    = prod_present ? (a_sign ^ b_sign) : addend_sign;

  // Inf and NaN addends enter the datapath as 1.man, so that a payload passed
  // through an absent product comes out of the normal rounding path unchanged.
  logic [FP32_SIG_W-1:0] addend_sig;
  logic [EXP_W-1:0] addend_exp;

  always_comb begin
    addend_sig = '0;
    addend_exp = 8'd1;
    if (s1_c_present_r) begin
      addend_sig = {c_exp != '0, c_man};
      addend_exp = (c_exp == '0) ? 8'd1 : c_exp;
      if (c_special) begin
        addend_exp = EXP_ONE;
      end
    end
  end

  logic signed [SEXP_W-1:0] prod_anchor;
  assign prod_anchor = a_norm_exp + b_norm_exp - PROD_BIAS;

  // Special results
  logic prod_inf;
  logic force_nan;
  logic force_inf;
  logic inf_sign;
  logic pass_special;

  assign prod_inf = a_inf || b_inf;
  assign force_nan = prod_present && (a_nan || b_nan || (a_inf && b_zero) || (a_zero && b_inf) ||
                                      (s1_c_present_r && c_nan) ||
                                      (s1_c_present_r && c_inf && prod_inf && (c_sign != prod_sign)));
  assign force_inf = prod_present && (prod_inf || (s1_c_present_r && c_inf));
  assign inf_sign = prod_inf ? prod_sign : c_sign;
  assign pass_special = !prod_present && s1_c_present_r && c_special;

  logic [PROD_W-1:0] product;
  assign product = prod_zero ? '0 : a_sig * b_sig;

  // Both exponents are taken relative to the window anchor
  logic signed [SEXP_W-1:0] addend_anchor;
  logic signed [SEXP_W-1:0] anchor_diff;
  logic addend_larger;
  logic [SHIFT_W-1:0] align_shift;
  logic [ANCHOR_W-1:0] anchor;

  assign addend_anchor = SEXP_W'($signed({1'b0, addend_exp}));
  assign anchor_diff   = prod_anchor - addend_anchor;
  assign addend_larger = prod_zero || anchor_diff[SEXP_W-1];

  always_comb begin
    if (addend_larger) begin
      align_shift = '0;
      anchor = ANCHOR_W'(addend_anchor);
    end else begin
      align_shift = (anchor_diff > SEXP_W'(SHIFT_MAX)) ? SHIFT_W'(SHIFT_MAX) : SHIFT_W'(anchor_diff);
      anchor = ANCHOR_W'(prod_anchor);
    end
  end

  logic [ALIGN_W-1:0] addend_shifted;
  logic [ADDEND_WIN_W-1:0] addend_window;
  logic effective_sub;
  logic [WINDOW_W-1:0] addend_operand;

  assign addend_shifted = {addend_sig, {(ALIGN_W - FP32_SIG_W) {1'b0}}} >> align_shift;
  assign addend_window = {
    addend_shifted[ALIGN_W-1-:ADDEND_WIN_W-1], |addend_shifted[ALIGN_DROP_W-1:0]
  };

  // A subtraction takes the complemented addend into stage 3, where
  // ~addend + product gives both differences without a wide select in front
  // of the adder
  assign effective_sub = prod_sign ^ addend_sign;
  assign addend_operand = effective_sub ? ~WINDOW_W'(addend_window) : WINDOW_W'(addend_window);

  logic s2_valid_r;
  logic s2_present_r;
  logic [PROD_W-1:0] s2_product_r;
  logic [WINDOW_W-1:0] s2_addend_r;
  logic s2_sub_r;
  logic [ANCHOR_W-1:0] s2_anchor_r;
  logic s2_prod_sign_r;
  logic s2_addend_sign_r;
  logic s2_nan_r;
  logic s2_inf_r;
  logic s2_inf_sign_r;
  logic s2_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r   <= 1'b0;
      s2_present_r <= 1'b0;
    end else begin
      s2_valid_r   <= s1_valid_r;
      s2_present_r <= s1_valid_r && sum_present;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_product_r     <= product;
      s2_addend_r      <= addend_operand;
      s2_sub_r         <= effective_sub;
      s2_anchor_r      <= anchor;
      s2_prod_sign_r   <= prod_sign;
      s2_addend_sign_r <= addend_sign;
      s2_nan_r         <= force_nan;
      s2_inf_r         <= force_inf && !force_nan;
      s2_inf_sign_r    <= inf_sign;
      s2_pass_r        <= pass_special;
    end
  end

  // -----------------------------------------------------------------------
  // Stage 3: add, count leading zeros

  logic [WINDOW_W-1:0] prod_window;

  assign prod_window = WINDOW_W'({s2_product_r, {PROD_LSB{1'b0}}});

  // One carry network gives operand + product with a carry-in of 0 and of 1.
  // For a subtraction the operand is ~addend, so the inverted first sum is
  // addend - product, and the second is product - addend when it carries out.
  // The shared network is wider than the window, and its top bits go unread.
  /* verilator lint_off UNUSEDSIGNAL */
  prefix_groups_t sum_groups;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [WINDOW_W-1:0] group_generate;
  logic [WINDOW_W-1:0] group_propagate;
  logic [WINDOW_W-1:0] carry_zero;
  logic [WINDOW_W-1:0] carry_one;
  logic [WINDOW_W-1:0] sum_carry_zero;
  logic [WINDOW_W-1:0] sum_carry_one;
  logic prod_not_less;

  assign sum_groups = prefix_carries(prefix_t'(s2_addend_r), prefix_t'(prod_window));
  assign group_generate = sum_groups.group_generate[WINDOW_W-1:0];
  assign group_propagate = sum_groups.group_propagate[WINDOW_W-1:0];
  assign carry_zero = {group_generate[WINDOW_W-2:0], 1'b0};
  assign carry_one = {group_generate[WINDOW_W-2:0] | group_propagate[WINDOW_W-2:0], 1'b1};
  assign sum_carry_zero = s2_addend_r ^ prod_window ^ carry_zero;
  assign sum_carry_one = s2_addend_r ^ prod_window ^ carry_one;
  assign prod_not_less = group_generate[WINDOW_W-1] || group_propagate[WINDOW_W-1];

  // The sum or addend - product is picked by the registered subtract. Only
  // product - addend waits on the carry out, so it gets a count of its own
  // and the late select is left with the count and the register input.
  logic take_reverse;
  logic [WINDOW_W-1:0] forward_sum;
  logic [WINDOW_W-1:0] magnitude;
  logic magnitude_sign;

  assign forward_sum = s2_sub_r ? ~sum_carry_zero : sum_carry_zero;
  assign take_reverse = s2_sub_r && prod_not_less;
  assign magnitude = take_reverse ? sum_carry_one : forward_sum;
  assign magnitude_sign = take_reverse ? s2_prod_sign_r : s2_addend_sign_r;

  // The left shift stops where the exponent reaches the subnormal range. A
  // one at that position, decoded from the registered anchor, ends the count
  // there and keeps a compare off the end of the count.
  logic [LZC_W-1:0] anchor_limit;
  logic [WINDOW_W-1:0] limit_mark;
  logic [LZC_W-1:0] forward_shift;
  logic [LZC_W-1:0] reverse_shift;
  logic [LZC_W-1:0] norm_shift;
  logic exact_zero;
  logic zero_sign;

  assign anchor_limit = (s2_anchor_r > ANCHOR_W'(WINDOW_W)) ? LZC_W'(WINDOW_W) : LZC_W'(s2_anchor_r);

  always_comb begin
    limit_mark = '0;
    for (int shift = 0; shift < WINDOW_W; shift++) begin
      if (int'(anchor_limit) == shift) begin
        limit_mark[WINDOW_W-1-shift] = 1'b1;
      end
    end
  end

  assign forward_shift = leading_zeros(forward_sum | limit_mark);
  assign reverse_shift = leading_zeros(sum_carry_one | limit_mark);
  assign norm_shift = take_reverse ? reverse_shift : forward_shift;
  assign exact_zero = take_reverse ? (sum_carry_one == '0) : (forward_sum == '0);

  // x + (-x) is +0, and zeros of one sign keep it
  assign zero_sign = !s2_sub_r && magnitude_sign;

  logic s3_valid_r;
  logic s3_present_r;
  logic [WINDOW_W-1:0] s3_magnitude_r;
  logic [LZC_W-1:0] s3_norm_shift_r;
  logic [ANCHOR_W-1:0] s3_anchor_r;
  logic s3_sign_r;
  logic s3_zero_r;
  logic s3_nan_r;
  logic s3_inf_r;
  logic s3_inf_sign_r;
  logic s3_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r   <= 1'b0;
      s3_present_r <= 1'b0;
    end else begin
      s3_valid_r   <= s2_valid_r;
      s3_present_r <= s2_present_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_magnitude_r  <= magnitude;
      s3_norm_shift_r <= norm_shift;
      s3_anchor_r     <= s2_anchor_r;
      s3_sign_r       <= exact_zero ? zero_sign : magnitude_sign;
      s3_zero_r       <= exact_zero;
      s3_nan_r        <= s2_nan_r;
      s3_inf_r        <= s2_inf_r;
      s3_inf_sign_r   <= s2_inf_sign_r;
      s3_pass_r       <= s2_pass_r;
    end
  end

  // -----------------------------------------------------------------------
  // Stage 4: normalize, round and pack

  logic [WINDOW_W-1:0] normalized;
  logic [ANCHOR_W-1:0] exp_base;
  logic [FP32_SIG_W-1:0] rounded_sig;
  logic guard;
  logic sticky;

  assign normalized = s3_magnitude_r << s3_norm_shift_r;
  assign exp_base = s3_anchor_r - ANCHOR_W'(s3_norm_shift_r);
  assign rounded_sig = normalized[WINDOW_W-1-:FP32_SIG_W];
  assign guard = normalized[GUARD_BIT];
  assign sticky = |normalized[GUARD_BIT-1:0];

  // The significand's leading one adds one to the exponent field, so a
  // subnormal that rounds up to 2^-126 and a significand that carries out both
  // land on the right exponent without a separate adjust.
  localparam int PACK_W = ANCHOR_W + FP32_MAN_W;

  logic round_up;
  logic [ANCHOR_W-1:0] exp_field;
  logic [PACK_W-1:0] truncated_sum;
  logic [PACK_W-1:0] incremented_sum;
  logic [PACK_W-1:0] packed_sum;
  logic overflow;
  logic [FP32_W-1:0] result;
  // Only the low propagates of the network are read here
  /* verilator lint_off UNUSEDSIGNAL */
  prefix_groups_t increment_groups;
  /* verilator lint_on UNUSEDSIGNAL */

  // The exponent and both rounding candidates are formed beside the
  // rounding decision, which only selects
  assign round_up = guard && (sticky || rounded_sig[0]);
  assign exp_field = rounded_sig[FP32_SIG_W-1] ? exp_base + 1'b1 : exp_base;
  assign truncated_sum = {exp_field, rounded_sig[FP32_MAN_W-1:0]};
  assign increment_groups = prefix_carries(prefix_t'(truncated_sum), '0);
  assign incremented_sum = truncated_sum ^ {increment_groups.group_propagate[PACK_W-2:0], 1'b1};
  assign packed_sum = round_up ? incremented_sum : truncated_sum;
  assign overflow = (packed_sum[PACK_W-1:FP32_MAN_W] >= ANCHOR_W'(EXP_ONES));

  always_comb begin
    if (!s3_present_r) begin
      result = '0;
    end else if (s3_nan_r) begin
      result = FP32_CANONICAL_NAN;
    end else if (s3_inf_r) begin
      result = {s3_inf_sign_r, EXP_ONES, {FP32_MAN_W{1'b0}}};
    end else if (s3_pass_r) begin
      result = {s3_sign_r, EXP_ONES, packed_sum[FP32_MAN_W-1:0]};
    end else if (s3_zero_r) begin
      result = {s3_sign_r, {(FP32_W - 1) {1'b0}}};
    end else if (overflow) begin
      result = {s3_sign_r, EXP_ONES, {FP32_MAN_W{1'b0}}};
    end else begin
      result = {s3_sign_r, packed_sum[FP32_W-2:0]};
    end
  end

  logic out_valid_r;
  logic out_present_r;
  logic [FP32_W-1:0] out_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r   <= 1'b0;
      out_present_r <= 1'b0;
    end else begin
      out_valid_r   <= s3_valid_r;
      out_present_r <= s3_present_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s3_valid_r) begin
      out_sum_r <= result;
    end
  end

  assign o_valid   = out_valid_r;
  assign o_present = out_present_r;
  assign o_sum     = out_sum_r;

`ifndef SYNTHESIS
  // Checks
  localparam int STAGES = 4;

  initial begin
    if (STAGES != MAC_LATENCY) begin
      $fatal(1, "fnp_mac: %0d stages, MAC_LATENCY is %0d", STAGES, MAC_LATENCY);
    end
  end

  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_valid_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid ##MAC_LATENCY cycles_since_reset >= MAC_LATENCY |-> o_valid)
  else $error("fnp_mac: result missing MAC_LATENCY cycles after an operation");

  a_no_spurious_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_valid ##MAC_LATENCY cycles_since_reset >= MAC_LATENCY |-> !o_valid)
  else $error("fnp_mac: result without an operation");

  a_present_is_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_present |-> o_valid)
  else $error("fnp_mac: present result outside a valid cycle");

  a_absent_is_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !o_present |-> o_sum == '0)
  else $error("fnp_mac: absent result is not zero");

  a_absent_product_passes_addend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !(i_a_present && i_b_present) && i_c_present
      ##MAC_LATENCY cycles_since_reset >= MAC_LATENCY |-> o_present && (o_sum == $past(
      i_c, MAC_LATENCY
  )))
  else $error("fnp_mac: absent product changed the addend");

  a_canonical_nan :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_a_present && i_b_present ##MAC_LATENCY cycles_since_reset >= MAC_LATENCY
      |-> (o_sum[FP32_W-2-:EXP_W] != EXP_ONES) || (o_sum[FP32_MAN_W-1:0] == '0) ||
      (o_sum == FP32_CANONICAL_NAN))
  else $error("fnp_mac: NaN result is not canonical");
`endif

endmodule
