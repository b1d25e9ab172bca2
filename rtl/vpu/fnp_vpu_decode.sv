// Vector unit action decode of one operation's program
//
// Each action of the program looks at the token of its own operation one
// stage ahead of its own stage (two ahead for its buffer reads, one ahead of
// its capture), and drives the controls of its unit. Buffer reads and stores
// also carry the token's pass. A control is zero unless
// its action fires, so the schedule ORs the decodes of every operation and
// registers the result. The reservation table keeps beats of different
// operations off one unit in one cycle.
module fnp_vpu_decode
  import fnp_pkg::*;
  import fnp_vpu_program_pkg::*;
#(
    parameter vec_op_e OP = VOP_COPY,
    parameter int PASSES = 1,
    parameter int STAGES = 64,
    parameter int SLOT_W = $clog2(VPU_SLOTS)
) (
    input vpu_token_t [STAGES-1:0]             i_tokens,
    input logic       [STAGES-1:0][PASS_W-1:0] i_passes,

    // Input buffer reads
    output logic         [VEC_INPUTS-1:0]             o_read_en,
    output logic         [VEC_INPUTS-1:0][SLOT_W-1:0] o_read_slot,
    output vpu_context_t [VEC_INPUTS-1:0]             o_read_context,
    output logic         [VEC_INPUTS-1:0][PASS_W-1:0] o_read_pass,

    // FMA
    output logic         o_fma_fire,
    output vpu_src_t     o_fma_a,
    output vpu_src_t     o_fma_b,
    output vpu_src_t     o_fma_c,
    output logic         o_fma_negate_c,
    output logic         o_fma_tiny,
    output vpu_context_t o_fma_context,

    // Divide and square root
    output logic         o_divsqrt_fire,
    output vpu_src_t     o_divsqrt_a,
    output vpu_src_t     o_divsqrt_b,
    output logic         o_divsqrt_sqrt,
    output vpu_context_t o_divsqrt_context,

    // Min and max
    output logic o_minmax_max,

    // Group maximum
    output logic       o_amax_fire,
    output logic [4:0] o_amax_cols_m1,

    // Result registers
    output logic [VPU_HOLDS-1:0]      o_hold_we,
    output logic [VPU_HOLDS-1:0][2:0] o_hold_unit,

    // Stores
    output logic                      o_store_fire,
    output logic         [       2:0] o_store_output,
    output logic         [       3:0] o_store_hold,
    output logic         [       1:0] o_store_group,
    output logic                      o_store_scale_push,
    output vpu_context_t              o_store_context,
    output logic         [PASS_W-1:0] o_store_pass
);

  localparam vpu_program_t PROGRAM = build_program(OP, pass_ii(OP, PASSES));

  // Token of this operation at a stage, empty elsewhere
  function automatic vpu_token_t token_at(input vpu_token_t [STAGES-1:0] tokens, input int stage);
    vpu_token_t result;
    result = '0;
    if (stage >= 0 && stage < STAGES && tokens[stage].op == OP) result = tokens[stage];
    return result;
  endfunction

  function automatic logic [PASS_W-1:0] pass_at(input vpu_token_t [STAGES-1:0] tokens,
                                                input logic [STAGES-1:0][PASS_W-1:0] passes,
                                                input int stage);
    logic [PASS_W-1:0] result;
    result = '0;
    if (stage >= 0 && stage < STAGES && tokens[stage].op == OP) result = passes[stage];
    return result;
  endfunction

  always_comb begin
    o_fma_fire = 1'b0;
    o_fma_a = '0;
    o_fma_b = '0;
    o_fma_c = '0;
    o_fma_negate_c = 1'b0;
    o_fma_tiny = 1'b0;
    o_fma_context = '0;
    o_divsqrt_fire = 1'b0;
    o_divsqrt_a = '0;
    o_divsqrt_b = '0;
    o_divsqrt_sqrt = 1'b0;
    o_divsqrt_context = '0;
    o_minmax_max = 1'b0;
    o_amax_fire = 1'b0;
    o_amax_cols_m1 = '0;
    o_store_fire = 1'b0;
    o_store_output = '0;
    o_store_hold = '0;
    o_store_group = '0;
    o_store_scale_push = 1'b0;
    o_store_context = '0;
    o_store_pass = '0;
    o_hold_we = '0;
    o_hold_unit = '0;
    o_read_en = '0;
    o_read_slot = '0;
    o_read_context = '0;
    o_read_pass = '0;
    for (int act = 0; act < VPU_ACTIONS; act++) begin
      vpu_action_t step;
      // An action reads only some fields of the tokens it looks at
      /* verilator lint_off UNUSEDSIGNAL */
      vpu_token_t  fire_token;
      vpu_token_t  read_token;
      /* verilator lint_on UNUSEDSIGNAL */
      logic        capture_valid;
      step = PROGRAM[act];
      fire_token = token_at(i_tokens, int'(step.stage) - 1);
      read_token = token_at(i_tokens, int'(step.stage) - 2);
      capture_valid = token_at(i_tokens, int'(step.capture) - 1).valid;

      // Firing units
      if (step.unit != VUNIT_NONE && fire_token.valid) begin
        case (step.unit)
          VUNIT_FMA: begin
            o_fma_fire = 1'b1;
            o_fma_a = step.a;
            o_fma_b = step.b;
            o_fma_c = step.c;
            o_fma_negate_c = step.negate_c;
            o_fma_tiny = fire_token.tiny;
            o_fma_context = fire_token.command;
          end
          VUNIT_DIVSQRT: begin
            o_divsqrt_fire = 1'b1;
            o_divsqrt_a = step.a;
            o_divsqrt_b = step.b;
            o_divsqrt_sqrt = step.alternate;
            o_divsqrt_context = fire_token.command;
          end
          VUNIT_MINMAX: begin
            o_minmax_max = step.alternate;
          end
          VUNIT_AMAX: begin
            o_amax_fire = 1'b1;
            o_amax_cols_m1 = fire_token.cols_m1;
          end
          VUNIT_STORE: begin
            o_store_fire = 1'b1;
            o_store_output = step.dest[2:0];
            o_store_hold = step.a.index;
            o_store_group = fire_token.group;
            o_store_scale_push = fire_token.scale_push;
            o_store_context = fire_token.command;
            o_store_pass = pass_at(i_tokens, i_passes, int'(step.stage) - 1);
          end
          default: ;
        endcase
      end

      // Input buffer reads, one stage before the unit
      if (step.unit != VUNIT_NONE && step.unit != VUNIT_STORE && read_token.valid) begin
        for (int operand = 0; operand < VEC_INPUTS; operand++) begin
          if (vpu_reads_input(step.unit, step.a, step.b, step.c, operand)) begin
            o_read_en[operand] = 1'b1;
            o_read_slot[operand] = read_token.slot;
            o_read_context[operand] = read_token.command;
            o_read_pass[operand] = pass_at(i_tokens, i_passes, int'(step.stage) - 2);
          end
        end
      end

      // Result capture
      if (capture_valid && (step.unit == VUNIT_FMA || step.unit == VUNIT_DIVSQRT
          || step.unit == VUNIT_MINMAX)) begin
        o_hold_we[step.dest]   = 1'b1;
        o_hold_unit[step.dest] = step.unit;
      end
    end
  end

endmodule
