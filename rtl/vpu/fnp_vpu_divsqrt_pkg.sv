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

endpackage
