// Formats and pipeline state of the divide and square-root unit
package fnp_vpu_divsqrt_pkg;

  // FP32 fields
  localparam int unsigned MAN_W = 23;
  localparam int unsigned SIG_W = MAN_W + 1;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned EXP_BIAS = 127;

  // One radix-2 digit per step, down to the round bit of a quotient below 1
  localparam int unsigned DIGITS = SIG_W + 1;

  // Fixed point: bit k + DIGITS weighs 2^k in the residual, the root and the quotient
  localparam int unsigned REM_INT_W = 3;
  localparam int unsigned REM_W = REM_INT_W + DIGITS;
  localparam int unsigned ROOT_W = 1 + DIGITS;

  // Top bits of 2w, in half units, that pick each digit
  localparam int unsigned ESTIMATE_W = 5;

  // Biased result exponent, signed, with room below zero and above 255
  localparam int unsigned WIDE_EXP_W = 10;
  typedef logic signed [WIDE_EXP_W-1:0] wide_exp_t;

  // Results settled by the operand classes alone
  typedef enum logic [1:0] {
    CLASS_FINITE = 2'd0,
    CLASS_ZERO   = 2'd1,
    CLASS_INF    = 2'd2,
    CLASS_NAN    = 2'd3
  } result_class_e;

  // Operation state between recurrence steps
  typedef struct packed {
    logic [REM_W-1:0]      residual_sum;
    logic [REM_W-1:0]      residual_carry;
    logic [ESTIMATE_W-1:0] estimate;
    logic [ROOT_W-1:0]     root;
    logic [ROOT_W-1:0]     root_minus;
    logic [MAN_W-1:0]      divisor;
    logic                  sqrt;
    logic                  sign;
    result_class_e         result_class;
    wide_exp_t             exp;
  } recurrence_t;

  // Estimate of the residual that a carry-save add of x, y and z leaves,
  // from the top ESTIMATE_W + 1 bits of each
  function automatic logic [ESTIMATE_W-1:0] estimate_after(
      input logic [ESTIMATE_W:0] x, input logic [ESTIMATE_W:0] y, input logic [ESTIMATE_W:0] z);
    logic [ESTIMATE_W-1:0] sum_bits;
    logic [ESTIMATE_W-1:0] carry_bits;
    sum_bits = x[ESTIMATE_W:1] ^ y[ESTIMATE_W:1] ^ z[ESTIMATE_W:1];
    carry_bits = (x[ESTIMATE_W-1:0] & y[ESTIMATE_W-1:0]) | (x[ESTIMATE_W-1:0] & z[ESTIMATE_W-1:0])
        | (y[ESTIMATE_W-1:0] & z[ESTIMATE_W-1:0]);
    return sum_bits + carry_bits;
  endfunction

  // One radix-2 SRT step, for digit 1 to DIGITS
  //
  // The residual w stays in carry-save form, and a five-bit estimate of 2w
  // chooses the digit from {-1, 0, 1}. Division then adds or subtracts the
  // divisor, square root the term 2S +/- 2^-digit built from the partial
  // root S. The root is kept as S and S - 2^-(digit-1), so that a negative
  // digit never borrows (on-the-fly conversion). The step is a function
  // rather than a module so that synthesis can restructure the steps of one
  // stage together even where it keeps the divider's modules apart.
  function automatic recurrence_t digit_step(input recurrence_t state, input int unsigned digit);
    logic [REM_W-1:0] one_term;
    logic [REM_W-1:0] three_term;
    logic [ROOT_W-1:0] root_bit;
    logic plus;
    logic minus;
    logic [REM_W-1:0] divisor_term;
    logic [REM_W-1:0] root_term;
    logic [REM_W-1:0] root_minus_term;
    logic [REM_W-1:0] plus_addend;
    logic [REM_W-1:0] minus_addend;
    logic [REM_W-1:0] addend;
    logic [REM_W-1:0] twice_sum;
    logic [REM_W-1:0] twice_carry;
    logic [REM_W-2:0] majority;
    logic [ESTIMATE_W:0] sum_top;
    logic [ESTIMATE_W:0] carry_top;
    logic [ESTIMATE_W-1:0] plus_estimate;
    logic [ESTIMATE_W-1:0] zero_estimate;
    logic [ESTIMATE_W-1:0] minus_estimate;
    recurrence_t next;

    one_term = REM_W'(1) << (DIGITS - digit);
    three_term = REM_W'(3) << (DIGITS - digit);
    root_bit = ROOT_W'(1) << (DIGITS - digit);

    // Digit selection. The estimate reads as five-bit two's complement in
    // half units: zero or more gives +1, -1/2 gives 0, anything lower -1.
    plus = !state.estimate[ESTIMATE_W-1];
    minus = state.estimate[ESTIMATE_W-1] && !(&state.estimate[ESTIMATE_W-2:0]);

    // Terms for +1 and -1. Bits digit and digit + 1 below the point of 2S
    // and 2(S - ulp) are still zero, so the small terms are ORed in.
    divisor_term = {REM_INT_W'(1), state.divisor, (DIGITS - MAN_W)'(0)};
    root_term = {1'b0, state.root, 1'b0} | one_term;
    root_minus_term = {1'b0, state.root_minus, 1'b0} | three_term;
    plus_addend = ~(state.sqrt ? root_term : divisor_term);
    minus_addend = state.sqrt ? root_minus_term : divisor_term;
    addend = ({REM_W{plus}} & plus_addend) | ({REM_W{minus}} & minus_addend);

    // Next residual 2w - q * term, with the +1 of the negation in the free carry bit
    twice_sum = {state.residual_sum[REM_W-2:0], 1'b0};
    twice_carry = {state.residual_carry[REM_W-2:0], 1'b0};
    majority = (twice_sum[REM_W-2:0] & twice_carry[REM_W-2:0])
        | (twice_sum[REM_W-2:0] & addend[REM_W-2:0]) | (twice_carry[REM_W-2:0] & addend[REM_W-2:0]);

    next = state;
    next.residual_sum = twice_sum ^ twice_carry ^ addend;
    next.residual_carry = {majority, plus};

    // The next estimate is formed for all three digits while this digit is
    // still being chosen, and the digit only selects one. This keeps the
    // carry-save add and the estimate adder off the loop from digit to digit.
    sum_top = twice_sum[REM_W-1-:ESTIMATE_W+1];
    carry_top = twice_carry[REM_W-1-:ESTIMATE_W+1];
    plus_estimate = estimate_after(sum_top, carry_top, plus_addend[REM_W-1-:ESTIMATE_W+1]);
    zero_estimate = estimate_after(sum_top, carry_top, '0);
    minus_estimate = estimate_after(sum_top, carry_top, minus_addend[REM_W-1-:ESTIMATE_W+1]);
    if (plus) begin
      next.estimate = plus_estimate;
    end else if (minus) begin
      next.estimate = minus_estimate;
    end else begin
      next.estimate = zero_estimate;
    end

    // On-the-fly conversion
    if (plus) begin
      next.root = state.root | root_bit;
      next.root_minus = state.root;
    end else if (minus) begin
      next.root = state.root_minus | root_bit;
      next.root_minus = state.root_minus;
    end else begin
      next.root = state.root;
      next.root_minus = state.root_minus | root_bit;
    end
    return next;
  endfunction

endpackage
