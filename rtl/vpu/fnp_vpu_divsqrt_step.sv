// One radix-2 SRT step of the shared divide and square-root recurrence
//
// The residual w stays in carry-save form, and a five-bit estimate of 2w
// chooses the digit from {-1, 0, 1}. Division then adds or subtracts the
// divisor, square root the term 2S +/- 2^-DIGIT built from the partial root
// S. The root is kept as S and S - 2^-(DIGIT-1), so that a negative digit
// never borrows (on-the-fly conversion).
module fnp_vpu_divsqrt_step
  import fnp_vpu_divsqrt_pkg::*;
#(
    parameter int unsigned DIGIT = 1
) (
    input  recurrence_t i_state,
    output recurrence_t o_state
);

  localparam int unsigned DIGIT_BIT = DIGITS - DIGIT;
  localparam logic [REM_W-1:0] ONE_TERM = REM_W'(1) << DIGIT_BIT;
  localparam logic [REM_W-1:0] THREE_TERM = REM_W'(3) << DIGIT_BIT;
  localparam logic [ROOT_W-1:0] ROOT_BIT = ROOT_W'(1) << DIGIT_BIT;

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

  // Digit selection
  //
  // The estimate reads as five-bit two's complement in half units: zero or
  // more gives +1, -1/2 gives 0, anything lower -1.
  logic plus;
  logic minus;

  assign plus  = !i_state.estimate[ESTIMATE_W-1];
  assign minus = i_state.estimate[ESTIMATE_W-1] && !(&i_state.estimate[ESTIMATE_W-2:0]);

  // Terms for +1 and -1
  //
  // Bits DIGIT_BIT and DIGIT_BIT + 1 of 2S and 2(S - ulp) are still zero, so
  // the small terms are ORed in.
  logic [REM_W-1:0] divisor_term;
  logic [REM_W-1:0] root_term;
  logic [REM_W-1:0] root_minus_term;
  logic [REM_W-1:0] plus_addend;
  logic [REM_W-1:0] minus_addend;
  logic [REM_W-1:0] addend;

  assign divisor_term = {REM_INT_W'(1), i_state.divisor, (DIGITS - MAN_W)'(0)};
  assign root_term = {1'b0, i_state.root, 1'b0} | ONE_TERM;
  assign root_minus_term = {1'b0, i_state.root_minus, 1'b0} | THREE_TERM;
  assign plus_addend = ~(i_state.sqrt ? root_term : divisor_term);
  assign minus_addend = i_state.sqrt ? root_minus_term : divisor_term;
  assign addend = ({REM_W{plus}} & plus_addend) | ({REM_W{minus}} & minus_addend);

  // Next residual 2w - q * term, with the +1 of the negation in the free carry bit
  logic [REM_W-1:0] twice_sum;
  logic [REM_W-1:0] twice_carry;
  logic [REM_W-2:0] majority;

  assign twice_sum = {i_state.residual_sum[REM_W-2:0], 1'b0};
  assign twice_carry = {i_state.residual_carry[REM_W-2:0], 1'b0};
  assign majority = (twice_sum[REM_W-2:0] & twice_carry[REM_W-2:0])
      | (twice_sum[REM_W-2:0] & addend[REM_W-2:0]) | (twice_carry[REM_W-2:0] & addend[REM_W-2:0]);

  // The next estimate is formed for all three digits while this digit is
  // still being chosen, and the digit only selects one. This keeps the
  // carry-save add and the estimate adder off the loop from digit to digit.
  logic [  ESTIMATE_W:0] sum_top;
  logic [  ESTIMATE_W:0] carry_top;
  logic [ESTIMATE_W-1:0] plus_estimate;
  logic [ESTIMATE_W-1:0] zero_estimate;
  logic [ESTIMATE_W-1:0] minus_estimate;
  logic [ESTIMATE_W-1:0] estimate_next;

  assign sum_top = twice_sum[REM_W-1-:ESTIMATE_W+1];
  assign carry_top = twice_carry[REM_W-1-:ESTIMATE_W+1];
  assign plus_estimate = estimate_after(sum_top, carry_top, plus_addend[REM_W-1-:ESTIMATE_W+1]);
  assign zero_estimate = estimate_after(sum_top, carry_top, '0);
  assign minus_estimate = estimate_after(sum_top, carry_top, minus_addend[REM_W-1-:ESTIMATE_W+1]);

  always_comb begin
    if (plus) begin
      estimate_next = plus_estimate;
    end else if (minus) begin
      estimate_next = minus_estimate;
    end else begin
      estimate_next = zero_estimate;
    end
  end

  // On-the-fly conversion
  logic [ROOT_W-1:0] root_next;
  logic [ROOT_W-1:0] root_minus_next;

  always_comb begin
    if (plus) begin
      root_next = i_state.root | ROOT_BIT;
      root_minus_next = i_state.root;
    end else if (minus) begin
      root_next = i_state.root_minus | ROOT_BIT;
      root_minus_next = i_state.root_minus;
    end else begin
      root_next = i_state.root;
      root_minus_next = i_state.root_minus | ROOT_BIT;
    end
  end

  always_comb begin
    o_state = i_state;
    o_state.residual_sum = twice_sum ^ twice_carry ^ addend;
    o_state.residual_carry = {majority, plus};
    o_state.estimate = estimate_next;
    o_state.root = root_next;
    o_state.root_minus = root_minus_next;
  end

`ifndef SYNTHESIS
  // Checks
  logic [ESTIMATE_W-1:0] estimate_check;

  assign estimate_check = o_state.residual_sum[REM_W-1-:ESTIMATE_W]
      + o_state.residual_carry[REM_W-1-:ESTIMATE_W];

  always_comb begin
    a_estimate_matches :
    assert final ($isunknown(i_state) || estimate_next == estimate_check)
    else $error("fnp_vpu_divsqrt_step: estimate of digit %0d does not match its residual", DIGIT);
  end
`endif

endmodule
