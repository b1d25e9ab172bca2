// One lane of the vector unit: operand selection, FMA, divider, min/max and
// the result registers
//
// Every action of a program picks its operands from the lane's input beats,
// its result registers or a value shared by all lanes. FMA and divider
// operands are registered before the unit. A result is written into its hold
// register when the schedule says it is done.
module fnp_vpu_lane
  import fnp_pkg::*;
  import fnp_vpu_program_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [VEC_INPUTS-1:0][FP32_W-1:0] i_inputs,

    // FMA
    input logic                       i_fma_fire,
    input vpu_src_t                   i_fma_a,
    input vpu_src_t                   i_fma_b,
    input vpu_src_t                   i_fma_c,
    input logic                       i_fma_negate_c,
    input logic     [2:0][FP32_W-1:0] i_fma_scalar,

    // Divide and square root
    input logic                       i_divsqrt_fire,
    input vpu_src_t                   i_divsqrt_a,
    input vpu_src_t                   i_divsqrt_b,
    input logic                       i_divsqrt_sqrt,
    input logic     [1:0][FP32_W-1:0] i_divsqrt_scalar,

    // Min and max
    input logic i_minmax_max,

    // Result registers
    input  logic      [VPU_HOLDS-1:0]             i_hold_we,
    input  vpu_unit_e [VPU_HOLDS-1:0]             i_hold_unit,
    output logic      [VPU_HOLDS-1:0][FP32_W-1:0] o_hold
);

  logic [VPU_HOLDS-1:0][FP32_W-1:0] hold_r;

  // Sources that some program reads into each operand. A selector leaves out
  // the rest, which no action can name.
  localparam logic [VEC_INPUTS-1:0] FMA_A_INPUTS = inputs_used(VUNIT_FMA, ROLE_A);
  localparam logic [VEC_INPUTS-1:0] FMA_B_INPUTS = inputs_used(VUNIT_FMA, ROLE_B);
  localparam logic [VEC_INPUTS-1:0] FMA_C_INPUTS = inputs_used(VUNIT_FMA, ROLE_C);
  localparam logic [VEC_INPUTS-1:0] DIVSQRT_A_INPUTS = inputs_used(VUNIT_DIVSQRT, ROLE_A);
  localparam logic [VEC_INPUTS-1:0] DIVSQRT_B_INPUTS = inputs_used(VUNIT_DIVSQRT, ROLE_B);
  localparam logic [VPU_HOLDS-1:0] FMA_A_HOLDS = holds_used(VUNIT_FMA, ROLE_A);
  localparam logic [VPU_HOLDS-1:0] FMA_B_HOLDS = holds_used(VUNIT_FMA, ROLE_B);
  localparam logic [VPU_HOLDS-1:0] FMA_C_HOLDS = holds_used(VUNIT_FMA, ROLE_C);
  localparam logic [VPU_HOLDS-1:0] DIVSQRT_A_HOLDS = holds_used(VUNIT_DIVSQRT, ROLE_A);
  localparam logic [VPU_HOLDS-1:0] DIVSQRT_B_HOLDS = holds_used(VUNIT_DIVSQRT, ROLE_B);

  function automatic logic [FP32_W-1:0] pick(
      input vpu_src_t source, input logic [VEC_INPUTS-1:0][FP32_W-1:0] inputs,
      input logic [VPU_HOLDS-1:0][FP32_W-1:0] holds, input logic [FP32_W-1:0] scalar,
      input logic [VEC_INPUTS-1:0] inputs_read, input logic [VPU_HOLDS-1:0] holds_read);
    logic [FP32_W-1:0] result;
    result = scalar;
    if (source.kind == VSRC_INPUT) begin
      for (int operand = 0; operand < VEC_INPUTS; operand++) begin
        if (inputs_read[operand] && int'(source.index) == operand) result = inputs[operand];
      end
    end else if (source.kind == VSRC_HOLD) begin
      for (int hold = 0; hold < VPU_HOLDS; hold++) begin
        if (holds_read[hold] && int'(source.index) == hold) result = holds[hold];
      end
    end
    return result;
  endfunction

  function automatic logic is_nan(input logic [FP32_W-2:0] magnitude);
    return magnitude[30:23] == 8'hFF && magnitude[22:0] != '0;
  endfunction

  // Order key with -0 below +0
  function automatic logic [FP32_W-1:0] order_key(input logic [FP32_W-1:0] value);
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  // FMA
  logic fma_valid_r;
  logic [FP32_W-1:0] fma_a_r;
  logic [FP32_W-1:0] fma_b_r;
  logic [FP32_W-1:0] fma_c_r;
  logic [FP32_W-1:0] fma_c;
  logic fma_out_valid;
  logic [FP32_W-1:0] fma_result;

  assign fma_c = pick(
      i_fma_c, i_inputs, hold_r, i_fma_scalar[2], FMA_C_INPUTS, FMA_C_HOLDS
  ) ^ {i_fma_negate_c, 31'd0};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fma_valid_r <= 1'b0;
    end else begin
      fma_valid_r <= i_fma_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fma_fire) begin
      fma_a_r <= pick(i_fma_a, i_inputs, hold_r, i_fma_scalar[0], FMA_A_INPUTS, FMA_A_HOLDS);
      fma_b_r <= pick(i_fma_b, i_inputs, hold_r, i_fma_scalar[1], FMA_B_INPUTS, FMA_B_HOLDS);
      fma_c_r <= fma_c;
    end
  end

  fnp_vpu_fma u_fma (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (fma_valid_r),
      .i_a     (fma_a_r),
      .i_b     (fma_b_r),
      .i_c     (fma_c_r),
      .o_valid (fma_out_valid),
      .o_result(fma_result)
  );

  // Divide and square root
  logic divsqrt_valid_r;
  logic divsqrt_sqrt_r;
  logic [FP32_W-1:0] divsqrt_a_r;
  logic [FP32_W-1:0] divsqrt_b_r;
  logic divsqrt_out_valid;
  logic [FP32_W-1:0] divsqrt_result;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      divsqrt_valid_r <= 1'b0;
    end else begin
      divsqrt_valid_r <= i_divsqrt_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_divsqrt_fire) begin
      divsqrt_a_r <= pick(
          i_divsqrt_a, i_inputs, hold_r, i_divsqrt_scalar[0], DIVSQRT_A_INPUTS, DIVSQRT_A_HOLDS
      );
      divsqrt_b_r <= pick(
          i_divsqrt_b, i_inputs, hold_r, i_divsqrt_scalar[1], DIVSQRT_B_INPUTS, DIVSQRT_B_HOLDS
      );
      divsqrt_sqrt_r <= i_divsqrt_sqrt;
    end
  end

  fnp_vpu_divsqrt u_divsqrt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (divsqrt_valid_r),
      .i_sqrt  (divsqrt_sqrt_r),
      .i_a     (divsqrt_a_r),
      .i_b     (divsqrt_b_r),
      .o_valid (divsqrt_out_valid),
      .o_result(divsqrt_result)
  );

  // Min and max of X and Y, NaN if either is NaN
  logic [FP32_W-1:0] minmax_x;
  logic [FP32_W-1:0] minmax_y;
  logic [FP32_W-1:0] minmax_result;
  logic x_below_y;

  assign minmax_x  = i_inputs[VOPND_X];
  assign minmax_y  = i_inputs[VOPND_Y];
  assign x_below_y = order_key(minmax_x) < order_key(minmax_y);

  always_comb begin
    if (is_nan(minmax_x[FP32_W-2:0]) || is_nan(minmax_y[FP32_W-2:0])) begin
      minmax_result = FP32_CANONICAL_NAN;
    end else if (x_below_y != i_minmax_max) begin
      minmax_result = minmax_x;
    end else begin
      minmax_result = minmax_y;
    end
  end

  // Result registers
  always_ff @(posedge i_clk) begin
    for (int hold = 0; hold < VPU_HOLDS; hold++) begin
      if (i_hold_we[hold]) begin
        case (i_hold_unit[hold])
          VUNIT_FMA: hold_r[hold] <= fma_result;
          VUNIT_DIVSQRT: hold_r[hold] <= divsqrt_result;
          default: hold_r[hold] <= minmax_result;
        endcase
      end
    end
  end

  assign o_hold = hold_r;

`ifndef SYNTHESIS
  // Checks
  logic [VPU_HOLDS-1:0] fma_captures;
  logic [VPU_HOLDS-1:0] divsqrt_captures;

  for (genvar hold = 0; hold < VPU_HOLDS; hold++) begin : g_capture
    assign fma_captures[hold] = i_hold_we[hold] && i_hold_unit[hold] == VUNIT_FMA;
    assign divsqrt_captures[hold] = i_hold_we[hold] && i_hold_unit[hold] == VUNIT_DIVSQRT;
  end

  a_fma_result_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fma_captures != '0 |-> fma_out_valid)
  else $error("fnp_vpu_lane: FMA result captured without o_valid");

  a_divsqrt_result_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      divsqrt_captures != '0 |-> divsqrt_out_valid)
  else $error("fnp_vpu_lane: divider result captured without o_valid");

  a_one_fma_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fma_captures))
  else $error("fnp_vpu_lane: two FMA results captured at once");
`endif

endmodule
