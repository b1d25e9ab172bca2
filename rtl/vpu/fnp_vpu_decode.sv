// Vector unit action decode: the unit controls of every program step
//
// Each action of the running program looks at the token pipeline one stage
// ahead of its own stage (two ahead for its buffer reads, one ahead of its
// capture), and the controls of the units it drives are registered, so the
// lanes and buffers see flops. The modulo schedule guarantees at most one
// action per unit in a cycle, which the checks below confirm.
module fnp_vpu_decode
  import fnp_pkg::*;
#(
    parameter int STAGES = 64,
    parameter int SLOT_W = $clog2(VPU_SLOTS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input vpu_program_t              i_program,
    input vpu_token_t   [STAGES-1:0] i_tokens,

    // Input buffer reads
    output logic [VEC_INPUTS-1:0]             o_read_en,
    output logic [VEC_INPUTS-1:0][SLOT_W-1:0] o_read_slot,

    // FMA
    output logic     o_fma_fire,
    output vpu_src_t o_fma_a,
    output vpu_src_t o_fma_b,
    output vpu_src_t o_fma_c,
    output logic     o_fma_negate_c,
    output logic     o_fma_tiny,

    // Divide and square root
    output logic     o_divsqrt_fire,
    output vpu_src_t o_divsqrt_a,
    output vpu_src_t o_divsqrt_b,
    output logic     o_divsqrt_sqrt,

    // Min and max
    output logic o_minmax_max,

    // Group maximum
    output logic       o_amax_fire,
    output logic [4:0] o_amax_cols_m1,

    // Result registers
    output logic      [VPU_HOLDS-1:0] o_hold_we,
    output vpu_unit_e [VPU_HOLDS-1:0] o_hold_unit,

    // Stores
    output logic       o_store_fire,
    output logic [2:0] o_store_output,
    output logic [3:0] o_store_hold,
    output logic [1:0] o_store_group,
    output logic       o_store_scale_push
);

  // Token at a stage of a program, empty for an unused action
  function automatic vpu_token_t token_at(input vpu_token_t [STAGES-1:0] tokens, input int stage);
    vpu_token_t result;
    result = '0;
    for (int index = 0; index < STAGES; index++) begin
      if (index == stage) result = tokens[index];
    end
    return result;
  endfunction

  // Unit controls, decoded one stage early
  logic fma_fire_nxt;
  vpu_src_t fma_a_nxt;
  vpu_src_t fma_b_nxt;
  vpu_src_t fma_c_nxt;
  logic fma_negate_nxt;
  logic fma_tiny_nxt;
  logic divsqrt_fire_nxt;
  vpu_src_t divsqrt_a_nxt;
  vpu_src_t divsqrt_b_nxt;
  logic divsqrt_sqrt_nxt;
  logic minmax_max_nxt;
  logic amax_fire_nxt;
  logic [4:0] amax_cols_nxt;
  logic store_fire_nxt;
  logic [2:0] store_output_nxt;
  logic [3:0] store_hold_nxt;
  logic [1:0] store_group_nxt;
  logic store_push_nxt;
  logic [VPU_HOLDS-1:0] hold_we_nxt;
  vpu_unit_e [VPU_HOLDS-1:0] hold_unit_nxt;
  logic [VEC_INPUTS-1:0] read_en_nxt;
  logic [VEC_INPUTS-1:0][SLOT_W-1:0] read_slot_nxt;

  always_comb begin
    fma_fire_nxt = 1'b0;
    fma_a_nxt = '0;
    fma_b_nxt = '0;
    fma_c_nxt = '0;
    fma_negate_nxt = 1'b0;
    fma_tiny_nxt = 1'b0;
    divsqrt_fire_nxt = 1'b0;
    divsqrt_a_nxt = '0;
    divsqrt_b_nxt = '0;
    divsqrt_sqrt_nxt = 1'b0;
    minmax_max_nxt = 1'b0;
    amax_fire_nxt = 1'b0;
    amax_cols_nxt = '0;
    store_fire_nxt = 1'b0;
    store_output_nxt = '0;
    store_hold_nxt = '0;
    store_group_nxt = '0;
    store_push_nxt = 1'b0;
    hold_we_nxt = '0;
    for (int hold = 0; hold < VPU_HOLDS; hold++) hold_unit_nxt[hold] = VUNIT_NONE;
    read_en_nxt   = '0;
    read_slot_nxt = '0;
    for (int act = 0; act < VPU_ACTIONS; act++) begin
      vpu_action_t step;
      int fire_at;
      int read_at;
      int capture_at;
      logic fire_valid;
      logic read_valid;
      logic capture_valid;
      step = i_program[act];
      fire_at = int'(step.stage) - 1;
      read_at = int'(step.stage) - 2;
      capture_at = int'(step.capture) - 1;
      fire_valid = step.unit != VUNIT_NONE && token_at(i_tokens, fire_at).valid;
      read_valid = step.unit != VUNIT_NONE && token_at(i_tokens, read_at).valid;
      capture_valid = step.unit != VUNIT_NONE && token_at(i_tokens, capture_at).valid;

      // Firing units
      if (fire_valid) begin
        case (step.unit)
          VUNIT_FMA: begin
            fma_fire_nxt = 1'b1;
            fma_a_nxt = step.a;
            fma_b_nxt = step.b;
            fma_c_nxt = step.c;
            fma_negate_nxt = step.negate_c;
            fma_tiny_nxt = token_at(i_tokens, fire_at).tiny;
          end
          VUNIT_DIVSQRT: begin
            divsqrt_fire_nxt = 1'b1;
            divsqrt_a_nxt = step.a;
            divsqrt_b_nxt = step.b;
            divsqrt_sqrt_nxt = step.alternate;
          end
          VUNIT_MINMAX: begin
            minmax_max_nxt = step.alternate;
          end
          VUNIT_AMAX: begin
            amax_fire_nxt = 1'b1;
            amax_cols_nxt = token_at(i_tokens, fire_at).cols_m1;
          end
          VUNIT_STORE: begin
            store_fire_nxt   = 1'b1;
            store_output_nxt = step.dest[2:0];
            store_hold_nxt   = step.a.index;
            store_group_nxt  = token_at(i_tokens, fire_at).group;
            store_push_nxt   = token_at(i_tokens, fire_at).scale_push;
          end
          default: ;
        endcase
      end

      // Input buffer reads, one stage before the unit
      if (read_valid && step.unit != VUNIT_STORE) begin
        for (int operand = 0; operand < VEC_INPUTS; operand++) begin
          if (vpu_reads_input(step.unit, step.a, step.b, step.c, operand)) begin
            read_en_nxt[operand]   = 1'b1;
            read_slot_nxt[operand] = token_at(i_tokens, read_at).slot;
          end
        end
      end

      // Result capture
      if (capture_valid && (step.unit == VUNIT_FMA || step.unit == VUNIT_DIVSQRT
          || step.unit == VUNIT_MINMAX)) begin
        hold_we_nxt[step.dest]   = 1'b1;
        hold_unit_nxt[step.dest] = step.unit;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_fma_fire <= 1'b0;
      o_divsqrt_fire <= 1'b0;
      o_amax_fire <= 1'b0;
      o_store_fire <= 1'b0;
      o_hold_we <= '0;
      o_read_en <= '0;
    end else begin
      o_fma_fire <= fma_fire_nxt;
      o_divsqrt_fire <= divsqrt_fire_nxt;
      o_amax_fire <= amax_fire_nxt;
      o_store_fire <= store_fire_nxt;
      o_hold_we <= hold_we_nxt;
      o_read_en <= read_en_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    o_fma_a <= fma_a_nxt;
    o_fma_b <= fma_b_nxt;
    o_fma_c <= fma_c_nxt;
    o_fma_negate_c <= fma_negate_nxt;
    o_fma_tiny <= fma_tiny_nxt;
    o_divsqrt_a <= divsqrt_a_nxt;
    o_divsqrt_b <= divsqrt_b_nxt;
    o_divsqrt_sqrt <= divsqrt_sqrt_nxt;
    o_minmax_max <= minmax_max_nxt;
    o_amax_cols_m1 <= amax_cols_nxt;
    o_store_output <= store_output_nxt;
    o_store_hold <= store_hold_nxt;
    o_store_group <= store_group_nxt;
    o_store_scale_push <= store_push_nxt;
    o_hold_unit <= hold_unit_nxt;
    o_read_slot <= read_slot_nxt;
  end

`ifndef SYNTHESIS
  // Checks
  int fma_fires;
  int divsqrt_fires;
  int store_fires;

  always_comb begin
    fma_fires = 0;
    divsqrt_fires = 0;
    store_fires = 0;
    for (int act = 0; act < VPU_ACTIONS; act++) begin
      if (i_program[act].unit != VUNIT_NONE && token_at(
              i_tokens, int'(i_program[act].stage) - 1
          ).valid) begin
        if (i_program[act].unit == VUNIT_FMA) fma_fires++;
        if (i_program[act].unit == VUNIT_DIVSQRT) divsqrt_fires++;
        if (i_program[act].unit == VUNIT_STORE) store_fires++;
      end
    end
  end

  a_one_fma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fma_fires <= 1)
  else $error("fnp_vpu_sched: %0d FMA actions in one cycle", fma_fires);

  a_one_divsqrt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divsqrt_fires <= 1)
  else $error("fnp_vpu_sched: %0d divider actions in one cycle", divsqrt_fires);

  a_one_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_fires <= 1)
  else $error("fnp_vpu_sched: %0d store actions in one cycle", store_fires);

`endif

endmodule
