// Pipelined FP32 divide and square root with round-to-nearest-even
//
// Both operations run the same radix-2 SRT recurrence on a carry-save
// residual. The first stage settles zeros, infinities and NaNs, normalizes
// subnormal operands and takes the digits left over from whole stages, and
// each later stage takes the same number of digits. The last two stages read
// the sign of the final residual to pick the quotient or root or the value one
// unit below it, and round once at the precision of the result, subnormal or
// normal.
module fnp_vpu_divsqrt
  import fnp_pkg::*;
  import fnp_vpu_divsqrt_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic              i_sqrt,
    input  logic [FP32_W-1:0] i_a,
    input  logic [FP32_W-1:0] i_b,
    output logic              o_valid,
    output logic [FP32_W-1:0] o_result
);

  // Pipeline shape
  //
  // The package latency sets the number of digit stages, and the digits that
  // do not fill a whole stage go into stage 0. Latency 28 gives one step a
  // stage. Two steps a stage (latency 15) met 2.78 ns at the slow corner by
  // only 6 ps with the unit alone and missed it by 129 ps in the full-size run.
  localparam int unsigned LATENCY = VPU_DIVSQRT_LATENCY;
  localparam int unsigned LOOP_STAGES = LATENCY - 3;
  localparam int unsigned STEPS_PER_STAGE = DIGITS / LOOP_STAGES;
  localparam int unsigned HEAD_STEPS = DIGITS - LOOP_STAGES * STEPS_PER_STAGE;
  localparam int unsigned HEAD_STEPS_MAX = 2;

  // Formats
  localparam int unsigned MAG_W = FP32_W - 1;
  localparam int unsigned LZC_W = 5;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned ROUND_W = SIG_W + 1;
  localparam logic [EXP_W-1:0] EXP_ONES = '1;
  localparam wide_exp_t EXP_INF = wide_exp_t'(EXP_ONES);
  localparam wide_exp_t SQRT_EXP_OFFSET = wide_exp_t'(EXP_BIAS + 2);
  localparam wide_exp_t DIV_EXP_OFFSET = wide_exp_t'(EXP_BIAS);
  localparam wide_exp_t TINY_LIMIT = -wide_exp_t'(SIG_W);

  // Leading zeros of a significand, SIG_W when it is zero
  function automatic logic [LZC_W-1:0] leading_zeros(input logic [SIG_W-1:0] value);
    logic [LZC_W-1:0] count;
    count = LZC_W'(SIG_W);
    for (int bit_index = 0; bit_index < SIG_W; bit_index++) begin
      if (value[bit_index]) begin
        count = LZC_W'(SIG_W - 1 - bit_index);
      end
    end
    return count;
  endfunction

  // Whether x + y wraps to zero, without the carry chain
  function automatic logic sum_is_zero(input logic [REM_W-1:0] x, input logic [REM_W-1:0] y);
    return (x ^ y) == {x[REM_W-2:0] | y[REM_W-2:0], 1'b0};
  endfunction

  // Carries of x + y + z, before the shift
  function automatic logic [REM_W-2:0] majority(
      input logic [REM_W-2:0] x, input logic [REM_W-2:0] y, input logic [REM_W-2:0] z);
    return (x & y) | (x & z) | (y & z);
  endfunction

  // Right shift that takes a biased exponent up to 1. Shifts past SIG_W + 1
  // all give zero with the sticky bit set.
  function automatic logic [SHIFT_W-1:0] tiny_shift(input wide_exp_t exp);
    logic [SHIFT_W-1:0] shift;
    if (exp > wide_exp_t'(0)) begin
      shift = '0;
    end else if (exp < TINY_LIMIT) begin
      shift = SHIFT_W'(ROUND_W);
    end else begin
      shift = SHIFT_W'(wide_exp_t'(1) - exp);
    end
    return shift;
  endfunction

  if (LOOP_STAGES < 1 || HEAD_STEPS > HEAD_STEPS_MAX) begin : g_bad_latency
    $error(
        "fnp_vpu_divsqrt: VPU_DIVSQRT_LATENCY %0d leaves %0d digits for stage 0",
        VPU_DIVSQRT_LATENCY,
        HEAD_STEPS
    );
  end

  // -----------------------------------------------------------------------
  // Stage 0: classify, normalize, first residual, leftover digits

  logic a_sign;
  logic b_sign;
  logic [EXP_W-1:0] a_exp;
  logic [EXP_W-1:0] b_exp;
  logic [MAN_W-1:0] a_man;
  logic [MAN_W-1:0] b_man;
  logic a_zero;
  logic b_zero;
  logic a_inf;
  logic b_inf;
  logic a_nan;
  logic b_nan;

  assign a_sign = i_a[FP32_W-1];
  assign b_sign = i_b[FP32_W-1];
  assign a_exp  = i_a[MAG_W-1:MAN_W];
  assign b_exp  = i_b[MAG_W-1:MAN_W];
  assign a_man  = i_a[MAN_W-1:0];
  assign b_man  = i_b[MAN_W-1:0];
  assign a_zero = (a_exp == '0) && (a_man == '0);
  assign b_zero = (b_exp == '0) && (b_man == '0);
  assign a_inf  = (a_exp == EXP_ONES) && (a_man == '0);
  assign b_inf  = (b_exp == EXP_ONES) && (b_man == '0);
  assign a_nan  = (a_exp == EXP_ONES) && (a_man != '0);
  assign b_nan  = (b_exp == EXP_ONES) && (b_man != '0);

  // Subnormals are shifted up to a leading one, and their exponent goes below 1
  logic [SIG_W-1:0] a_sig;
  logic [SIG_W-1:0] b_sig;
  logic [LZC_W-1:0] a_zeros;
  logic [LZC_W-1:0] b_zeros;
  logic [SIG_W-1:0] a_norm;
  logic [SIG_W-1:0] b_norm;
  wide_exp_t a_norm_exp;
  wide_exp_t b_norm_exp;

  assign a_sig = {a_exp != '0, a_man};
  assign b_sig = {b_exp != '0, b_man};
  assign a_zeros = leading_zeros(a_sig);
  assign b_zeros = leading_zeros(b_sig);
  assign a_norm = a_sig << a_zeros;
  assign b_norm = b_sig << b_zeros;
  assign a_norm_exp = wide_exp_t'({1'b0, a_exp | EXP_W'(a_exp == '0)}) - wide_exp_t'(a_zeros);
  assign b_norm_exp = wide_exp_t'({1'b0, b_exp | EXP_W'(b_exp == '0)}) - wide_exp_t'(b_zeros);

  // Results that the classes decide
  result_class_e start_class;
  logic start_sign;

  always_comb begin
    start_class = CLASS_FINITE;
    if (i_sqrt) begin
      start_sign = a_sign;
      if (a_nan || (a_sign && !a_zero)) begin
        start_class = CLASS_NAN;
      end else if (a_zero) begin
        start_class = CLASS_ZERO;
      end else if (a_inf) begin
        start_class = CLASS_INF;
      end
    end else begin
      start_sign = a_sign ^ b_sign;
      if (a_nan || b_nan || (a_inf && b_inf) || (a_zero && b_zero)) begin
        start_class = CLASS_NAN;
      end else if (a_inf || b_zero) begin
        start_class = CLASS_INF;
      end else if (a_zero || b_inf) begin
        start_class = CLASS_ZERO;
      end
    end
  end

  // First residual, in carry-save form
  //
  // Division starts from a - b with quotient 1, the +1 of the negated
  // divisor sitting in the spare low bit of the sum. Square root starts from
  // x - 1 with root 1, where x is the significand over 4 for an even
  // exponent and over 2 for an odd one, so that the root lies in [1/2, 1).
  // An odd unbiased exponent is an even biased one.
  recurrence_t start;

  always_comb begin
    start.root = ROOT_W'(1) << DIGITS;
    start.root_minus = '0;
    start.divisor = b_norm[MAN_W-1:0];
    start.sqrt = i_sqrt;
    start.sign = start_sign;
    start.result_class = start_class;
    if (i_sqrt) begin
      start.residual_sum = a_norm_exp[0] ? REM_W'(a_norm) : REM_W'({a_norm, 1'b0});
      start.residual_carry = {{REM_INT_W{1'b1}}, DIGITS'(0)};
      start.exp = (a_norm_exp + SQRT_EXP_OFFSET) >>> 1;
    end else begin
      start.residual_sum = REM_W'({a_norm, (DIGITS - MAN_W)'(1)});
      start.residual_carry = ~REM_W'({b_norm, (DIGITS - MAN_W)'(0)});
      start.exp = a_norm_exp - b_norm_exp + DIV_EXP_OFFSET;
    end
    start.estimate = start.residual_sum[REM_W-1-:ESTIMATE_W]
        + start.residual_carry[REM_W-1-:ESTIMATE_W];
  end

  // -----------------------------------------------------------------------
  // Stages 1 to LOOP_STAGES: STEPS_PER_STAGE digits each

  recurrence_t head;
  recurrence_t stage_r  [LOOP_STAGES+1];
  recurrence_t stage_nxt[  LOOP_STAGES];

  if (HEAD_STEPS > 0) begin : g_head_steps
    always_comb begin
      head = start;
      for (int unsigned step = 0; step < HEAD_STEPS; step++) begin
        head = digit_step(head, step + 1);
      end
    end
  end else begin : g_no_head_steps
    assign head = start;
  end

  always_ff @(posedge i_clk) begin
    stage_r[0] <= head;
  end

  for (genvar stage = 0; stage < LOOP_STAGES; stage++) begin : g_stage
    always_comb begin
      stage_nxt[stage] = stage_r[stage];
      for (int unsigned step = 0; step < STEPS_PER_STAGE; step++) begin
        stage_nxt[stage] =
            digit_step(stage_nxt[stage], HEAD_STEPS + stage * STEPS_PER_STAGE + step + 1);
      end
    end

    always_ff @(posedge i_clk) begin
      stage_r[stage+1] <= stage_nxt[stage];
    end
  end

  // -----------------------------------------------------------------------
  // Last two stages: residual sign and normalize, then denormalize, round, pack

  // The estimate of the final residual picks no digit
  /* verilator lint_off UNUSEDSIGNAL */
  recurrence_t last;
  /* verilator lint_on UNUSEDSIGNAL */

  assign last = stage_r[LOOP_STAGES];

  // A negative residual means the value lies one unit below the root
  // register, with w + d left over for division. Both zero tests read the
  // carry-save form directly, so only the sign needs a carry chain.
  logic [REM_W-1:0] residual;
  logic residual_negative;
  logic residual_zero;
  logic [REM_W-1:0] divisor_full;
  logic [REM_W-1:0] corrected_sum;
  logic [REM_W-1:0] corrected_carry;
  logic corrected_zero;

  assign residual = last.residual_sum + last.residual_carry;
  assign residual_negative = residual[REM_W-1];
  assign residual_zero = sum_is_zero(last.residual_sum, last.residual_carry);
  assign divisor_full = {REM_INT_W'(1), last.divisor, (DIGITS - MAN_W)'(0)};
  assign corrected_sum = last.residual_sum ^ last.residual_carry ^ divisor_full;
  assign corrected_carry = {
    majority(last.residual_sum[REM_W-2:0], last.residual_carry[REM_W-2:0], divisor_full[REM_W-2:0]),
    1'b0
  };
  assign corrected_zero = sum_is_zero(corrected_sum, corrected_carry);

  // Exponent side, for a leading one in the top bit and one bit lower. It
  // does not wait for the residual sign, which only picks one of the two.
  wide_exp_t high_exp;
  wide_exp_t low_exp;
  logic [SHIFT_W-1:0] high_shift;
  logic [SHIFT_W-1:0] low_shift;

  assign high_exp   = last.exp;
  assign low_exp    = last.exp - wide_exp_t'(1);
  assign high_shift = tiny_shift(high_exp);
  assign low_shift  = tiny_shift(low_exp);

  // Normalize
  logic [ROOT_W-1:0] truncated;
  logic inexact;
  logic [SIG_W-1:0] norm_sig;
  logic norm_round;
  logic norm_sticky;
  wide_exp_t norm_exp;
  logic [SHIFT_W-1:0] norm_shift;

  assign truncated = residual_negative ? last.root_minus : last.root;

  // A square root is never halfway between two FP32 values, so its sticky
  // bit matters only when the round bit is set, and then it is 1 anyway.
  assign inexact   = residual_negative ? (last.sqrt || !corrected_zero) : !residual_zero;

  always_comb begin
    if (truncated[ROOT_W-1]) begin
      norm_sig = truncated[ROOT_W-1-:SIG_W];
      norm_round = truncated[1];
      norm_sticky = inexact || truncated[0];
      norm_exp = high_exp;
      norm_shift = high_shift;
    end else begin
      norm_sig = truncated[ROOT_W-2-:SIG_W];
      norm_round = truncated[0];
      norm_sticky = inexact;
      norm_exp = low_exp;
      norm_shift = low_shift;
    end
  end

  // The residual sign reaches every result bit through the normalize choice,
  // so the shift and the rounding wait for the next stage
  logic [SIG_W-1:0] norm_sig_r;
  logic norm_round_r;
  logic norm_sticky_r;
  wide_exp_t norm_exp_r;
  logic [SHIFT_W-1:0] norm_shift_r;
  logic sign_r;
  result_class_e result_class_r;

  always_ff @(posedge i_clk) begin
    norm_sig_r     <= norm_sig;
    norm_round_r   <= norm_round;
    norm_sticky_r  <= norm_sticky;
    norm_exp_r     <= norm_exp;
    norm_shift_r   <= norm_shift;
    sign_r         <= last.sign;
    result_class_r <= last.result_class;
  end

  // A result below the normal range is shifted right first, so that it is
  // rounded once at the subnormal precision
  logic tiny;
  logic overflow;
  logic [2*ROUND_W-2:0] shifted;
  logic [ROUND_W-2:0] kept;
  logic sticky;
  logic round_up;
  logic [EXP_W-1:0] exp_field;
  logic [MAG_W-1:0] magnitude;
  logic [FP32_W-1:0] result;

  assign tiny = norm_exp_r <= wide_exp_t'(0);
  assign overflow = norm_exp_r >= EXP_INF;
  assign shifted = (2 * ROUND_W - 1)'({norm_sig_r, norm_round_r, ROUND_W'(0)} >> norm_shift_r);
  assign kept = shifted[2*ROUND_W-2-:ROUND_W-1];
  assign sticky = norm_sticky_r || (shifted[ROUND_W-1:0] != '0);
  assign round_up = kept[0] && (sticky || kept[1]);
  assign exp_field = tiny ? '0 : norm_exp_r[EXP_W-1:0];

  // A carry out of the mantissa moves the exponent, from subnormal to normal
  // or from the largest finite value to infinity
  assign magnitude = {exp_field, kept[MAN_W:1]} + MAG_W'(round_up);

  always_comb begin
    case (result_class_r)
      CLASS_NAN:  result = FP32_CANONICAL_NAN;
      CLASS_INF:  result = {sign_r, EXP_ONES, MAN_W'(0)};
      CLASS_ZERO: result = {sign_r, MAG_W'(0)};
      default: begin
        if (overflow) begin
          result = {sign_r, EXP_ONES, MAN_W'(0)};
        end else begin
          result = {sign_r, magnitude};
        end
      end
    endcase
  end

  logic [FP32_W-1:0] result_r;

  always_ff @(posedge i_clk) begin
    result_r <= result;
  end

  // -----------------------------------------------------------------------
  // Valid pipeline

  logic [LATENCY-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], i_valid};
    end
  end

  assign o_valid  = valid_r[LATENCY-1];
  assign o_result = result_r;

`ifndef SYNTHESIS
  // Checks
  //
  // A reset of one cycle has ended by the time the properties sample, so the
  // ones that span cycles also wait out the first cycle after a reset
  logic started_r;

  always_ff @(posedge i_clk) begin
    started_r <= i_rst_n;
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("fnp_vpu_divsqrt: i_valid unknown");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r) i_valid |-> ##LATENCY o_valid)
  else $error("fnp_vpu_divsqrt: result missing VPU_DIVSQRT_LATENCY cycles after its operands");

  a_no_spurious_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r) !i_valid |-> ##LATENCY !o_valid)
  else $error("fnp_vpu_divsqrt: result without an operation");

  a_result_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_result))
  else $error("fnp_vpu_divsqrt: result unknown");

  a_nan_canonical :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && o_result[MAG_W-1:MAN_W] == EXP_ONES && o_result[MAN_W-1:0] != '0
      |-> o_result == FP32_CANONICAL_NAN)
  else $error("fnp_vpu_divsqrt: NaN result %h is not canonical", o_result);

  // The residual stays within (-2, 2), and the two root registers one unit apart
  for (genvar stage = 1; stage <= LOOP_STAGES; stage++) begin : g_stage_checks
    localparam logic [ROOT_W-1:0] UNIT = ROOT_W'(1) << (DIGITS - HEAD_STEPS - stage * STEPS_PER_STAGE);
    logic [REM_W-1:0] stage_residual;
    logic [ESTIMATE_W-1:0] stage_estimate;

    assign stage_residual = stage_r[stage].residual_sum + stage_r[stage].residual_carry;
    assign stage_estimate = stage_r[stage].residual_sum[REM_W-1-:ESTIMATE_W]
        + stage_r[stage].residual_carry[REM_W-1-:ESTIMATE_W];

    a_residual_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[stage] && stage_r[stage].result_class == CLASS_FINITE
        |-> stage_residual[REM_W-1] == stage_residual[REM_W-2])
    else $error("fnp_vpu_divsqrt: residual out of range after stage %0d", stage);

    a_root_pair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[stage] && stage_r[stage].result_class == CLASS_FINITE
        |-> stage_r[stage].root - stage_r[stage].root_minus == UNIT)
    else
      $error("fnp_vpu_divsqrt: root registers apart by other than one unit after stage %0d", stage);

    a_estimate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[stage] |-> stage_r[stage].estimate == stage_estimate)
    else $error("fnp_vpu_divsqrt: estimate does not match the residual after stage %0d", stage);
  end
`endif

endmodule
