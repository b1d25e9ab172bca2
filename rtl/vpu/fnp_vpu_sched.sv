// Vector unit schedule: beat entry, token pipeline and unit controls
//
// A loaded beat enters the lanes on the operation's grid, one beat every II
// cycles, once the store buffer has room for all its records. The beat then
// travels down a token shift register, and every action of the operation's
// program fires when the token reaches its stage. The programs are modulo
// schedules built at elaboration from the FMA and divider latencies, so beats
// II cycles apart never use one unit in the same cycle and nothing after the
// entry point stalls. Unit controls are decoded one stage early and
// registered, so the lanes see flops.
module fnp_vpu_sched
  import fnp_pkg::*;
#(
    parameter int BUFFER_SLOTS = VPU_SLOTS,
    parameter int STORE_SLOTS = VPU_STORE_SLOTS,
    parameter int SLOT_W = $clog2(BUFFER_SLOTS),
    parameter int STORE_COUNT_W = $clog2(STORE_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Command
    input logic    i_start,
    input vec_op_e i_op,

    // Loaded beats from the load side
    input  logic              i_loaded,
    input  logic [SLOT_W-1:0] i_enter_slot,
    input  logic [       4:0] i_enter_cols_m1,
    input  logic [       1:0] i_enter_group,
    input  logic              i_enter_row_last,
    input  logic              i_enter_last,
    output logic              o_enter,
    output logic              o_slot_free,

    // Store buffer occupancy
    input logic [STORE_COUNT_W-1:0] i_store_count,
    input logic                     i_store_push,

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
    input  logic       i_tiny,

    // Result registers
    output logic      [VPU_HOLDS-1:0] o_hold_we,
    output vpu_unit_e [VPU_HOLDS-1:0] o_hold_unit,

    // Stores
    output logic       o_store_fire,
    output logic [2:0] o_store_output,
    output logic [3:0] o_store_hold,
    output logic [1:0] o_store_group,
    output logic       o_store_scale_push,

    // Progress
    output logic o_active,
    output logic o_entered_last
);

  localparam int LF = VPU_FMA_LATENCY;
  localparam int LD = VPU_DIVSQRT_LATENCY;
  localparam int FMA_READY = LF + 2;
  localparam int DIVSQRT_READY = LD + 2;
  localparam int MINMAX_READY = 1;
  localparam int AMAX_READY = 2;
  localparam int FIRST_STAGE = 2;
  localparam int OPS = 16;
  localparam int II_MAX = 8;
  localparam int PROGRAM_W = $bits(vpu_program_t);

  typedef logic [OPS-1:0][PROGRAM_W-1:0] program_table_t;
  typedef logic [II_MAX-1:0] residues_t;

  // Program construction. These functions run only at elaboration and take
  // plain integers, of which they keep the low bits.
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic int op_ii(input vec_op_e op);
    case (op)
      VOP_COPY, VOP_SCALE, VOP_SQRT, VOP_QUANT, VOP_DEQUANT: return 2;
      VOP_FMA: return 4;
      VOP_SGD: return 5;
      VOP_ADAMW: return 7;
      default: return 3;
    endcase
  endfunction

  function automatic int op_records(input vec_op_e op);
    case (op)
      VOP_SGD:   return 2;
      VOP_ADAMW: return 3;
      default:   return 1;
    endcase
  endfunction

  function automatic int ready_after(input vpu_unit_e unit);
    case (unit)
      VUNIT_FMA: return FMA_READY;
      VUNIT_DIVSQRT: return DIVSQRT_READY;
      VUNIT_MINMAX: return MINMAX_READY;
      VUNIT_AMAX: return AMAX_READY;
      default: return 0;
    endcase
  endfunction

  // First stage at or after bound whose residue is free
  function automatic int place_forward(input int bound, input int ii, input residues_t used);
    int   stage;
    logic found;
    stage = bound;
    found = 1'b0;
    for (int step = 0; step < II_MAX; step++) begin
      if (!found && !used[(bound+step)%ii]) begin
        stage = bound + step;
        found = 1'b1;
      end
    end
    return stage;
  endfunction

  // Last stage at or before bound whose residue is free
  function automatic int place_backward(input int bound, input int ii, input residues_t used);
    int   stage;
    logic found;
    stage = bound;
    found = 1'b0;
    for (int step = 0; step < II_MAX; step++) begin
      if (!found && !used[(bound-step)%ii]) begin
        stage = bound - step;
        found = 1'b1;
      end
    end
    return stage;
  endfunction

  function automatic residues_t mark(input residues_t used, input int stage, input int ii);
    residues_t result;
    result = used;
    result[stage%ii] = 1'b1;
    return result;
  endfunction

  function automatic vpu_src_t src(input vpu_src_kind_e kind, input int index);
    vpu_src_t result;
    result.kind  = kind;
    result.index = 4'(index);
    return result;
  endfunction

  function automatic vpu_action_t action(input vpu_unit_e unit, input int stage, input vpu_src_t a,
                                         input vpu_src_t b, input vpu_src_t c, input logic negate_c,
                                         input logic alternate, input int dest);
    vpu_action_t result;
    result.unit = unit;
    result.stage = VPU_STAGE_W'(stage);
    result.capture = VPU_STAGE_W'((ready_after(unit) > 0) ? stage + ready_after(unit) - 1 : stage);
    result.a = a;
    result.b = b;
    result.c = c;
    result.negate_c = negate_c;
    result.alternate = alternate;
    result.dest = 4'(dest);
    return result;
  endfunction

  function automatic vpu_program_t build_program(input vec_op_e op);
    vpu_program_t steps;
    residues_t fma_used;
    residues_t divsqrt_used;
    residues_t store_used;
    vpu_src_t x, y, u, v, one, neg_zero;
    int ii;
    int f0, f1, f2, f3, f4, f5, f6, d0, d1, s0, s1, s2, amax;

    steps = '0;
    fma_used = '0;
    divsqrt_used = '0;
    store_used = '0;
    ii = op_ii(vec_op_e'(op));
    x = src(VSRC_INPUT, VOPND_X);
    y = src(VSRC_INPUT, VOPND_Y);
    u = src(VSRC_INPUT, VOPND_U);
    v = src(VSRC_INPUT, VOPND_V);
    one = src(VSRC_SCALAR, int'(VSCALAR_ONE));
    neg_zero = src(VSRC_SCALAR, int'(VSCALAR_NEG_ZERO));

    case (op)
      VOP_MIN, VOP_MAX: begin
        steps[0] = action(VUNIT_MINMAX, FIRST_STAGE, x, y, neg_zero, 1'b0, op == VOP_MAX, 0);
        s0 = FIRST_STAGE + MINMAX_READY;
        steps[1] =
            action(VUNIT_STORE, s0, src(VSRC_HOLD, 0), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z);
      end

      VOP_DIV, VOP_SQRT: begin
        steps[0] = action(VUNIT_DIVSQRT, FIRST_STAGE, x, y, neg_zero, 1'b0, op == VOP_SQRT, 0);
        s0 = FIRST_STAGE + DIVSQRT_READY;
        steps[1] =
            action(VUNIT_STORE, s0, src(VSRC_HOLD, 0), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z);
      end

      VOP_SGD: begin
        // g1 = lambda * w + g, m' = mu * m + g1, w' = -eta * m' + w
        f0 = place_forward(FIRST_STAGE, ii, fma_used);
        fma_used = mark(fma_used, f0, ii);
        f1 = place_forward(f0 + FMA_READY, ii, fma_used);
        fma_used = mark(fma_used, f1, ii);
        f2 = place_forward(f1 + FMA_READY, ii, fma_used);
        fma_used = mark(fma_used, f2, ii);
        s0 = place_forward(f1 + FMA_READY, ii, store_used);
        store_used = mark(store_used, s0, ii);
        s1 = place_forward(f2 + FMA_READY, ii, store_used);
        steps[0] = action(VUNIT_FMA, f0, src(VSRC_SCALAR, 0), x, y, 1'b0, 1'b0, 0);
        steps[1] = action(VUNIT_FMA, f1, src(VSRC_SCALAR, 1), u, src(VSRC_HOLD, 0), 1'b0, 1'b0, 1);
        steps[2] = action(VUNIT_FMA, f2, src(VSRC_SCALAR, 2), src(VSRC_HOLD, 1), x, 1'b0, 1'b0, 2);
        steps[3] =
            action(VUNIT_STORE, s0, src(VSRC_HOLD, 1), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z2);
        steps[4] =
            action(VUNIT_STORE, s1, src(VSRC_HOLD, 2), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z);
      end

      VOP_ADAMW: begin
        // The chain through v' runs forward. m' is placed backwards from the
        // divide that uses it, so that it waits less than II cycles there.
        f0 = place_forward(FIRST_STAGE, ii, fma_used);
        fma_used = mark(fma_used, f0, ii);
        f3 = place_forward(f0 + FMA_READY, ii, fma_used);
        fma_used = mark(fma_used, f3, ii);
        f4 = place_forward(f3 + FMA_READY, ii, fma_used);
        fma_used = mark(fma_used, f4, ii);
        d0 = place_forward(f4 + FMA_READY, ii, divsqrt_used);
        divsqrt_used = mark(divsqrt_used, d0, ii);
        f5 = place_forward(d0 + DIVSQRT_READY, ii, fma_used);
        fma_used = mark(fma_used, f5, ii);
        d1 = place_forward(f5 + FMA_READY, ii, divsqrt_used);
        divsqrt_used = mark(divsqrt_used, d1, ii);
        f2 = place_backward(d1 - FMA_READY, ii, fma_used);
        fma_used = mark(fma_used, f2, ii);
        f1 = place_backward(f2 - FMA_READY, ii, fma_used);
        fma_used = mark(fma_used, f1, ii);
        f6 = place_forward(d1 + DIVSQRT_READY, ii, fma_used);
        fma_used = mark(fma_used, f6, ii);
        s0 = place_forward(f4 + FMA_READY, ii, store_used);
        store_used = mark(store_used, s0, ii);
        s1 = place_forward(f2 + FMA_READY, ii, store_used);
        store_used = mark(store_used, s1, ii);
        s2 = place_forward(f6 + FMA_READY, ii, store_used);
        // Scalars: beta1, 1 - beta1, beta2, 1 - beta2, rho, e, delta
        steps[0] = action(VUNIT_FMA, f0, y, y, neg_zero, 1'b0, 1'b0, 0);
        steps[1] =
            action(VUNIT_FMA, f3, src(VSRC_SCALAR, 3), src(VSRC_HOLD, 0), neg_zero, 1'b0, 1'b0, 1);
        steps[2] = action(VUNIT_FMA, f4, src(VSRC_SCALAR, 2), v, src(VSRC_HOLD, 1), 1'b0, 1'b0, 2);
        steps[3] = action(VUNIT_DIVSQRT, d0, src(VSRC_HOLD, 2), neg_zero, neg_zero, 1'b0, 1'b1, 3);
        steps[4] = action(
            VUNIT_FMA,
            f5,
            src(
                VSRC_HOLD, 3
            ),
            src(
                VSRC_SCALAR, 4
            ),
            src(
                VSRC_SCALAR, 5
            ),
            1'b0,
            1'b0,
            4
        );
        steps[5] = action(VUNIT_DIVSQRT, d1, src(VSRC_HOLD, 5), src(VSRC_HOLD, 4), neg_zero, 1'b0,
                          1'b0, 6);
        steps[6] = action(VUNIT_FMA, f2, src(VSRC_SCALAR, 0), u, src(VSRC_HOLD, 7), 1'b0, 1'b0, 5);
        steps[7] = action(VUNIT_FMA, f1, src(VSRC_SCALAR, 1), y, neg_zero, 1'b0, 1'b0, 7);
        steps[8] = action(VUNIT_FMA, f6, src(VSRC_SCALAR, 6), x, src(VSRC_HOLD, 6), 1'b1, 1'b0, 8);
        steps[9] =
            action(VUNIT_STORE, s0, src(VSRC_HOLD, 2), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z3);
        steps[10] =
            action(VUNIT_STORE, s1, src(VSRC_HOLD, 5), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z2);
        steps[11] =
            action(VUNIT_STORE, s2, src(VSRC_HOLD, 8), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z);
      end

      VOP_QUANT: begin
        // The group maximum feeds both divides while it is held. X is read
        // a second time from the U buffer, where the load side keeps a copy.
        amax = FIRST_STAGE;
        d0 = place_forward(amax + AMAX_READY, ii, divsqrt_used);
        divsqrt_used = mark(divsqrt_used, d0, ii);
        d1 = place_forward(amax + AMAX_READY, ii, divsqrt_used);
        f1 = place_forward(d1 + DIVSQRT_READY, ii, fma_used);
        fma_used = mark(fma_used, f1, ii);
        f0 = place_backward(f1 - FMA_READY, ii, fma_used);
        s0 = place_forward(f1 + FMA_READY, ii, store_used);
        store_used = mark(store_used, s0, ii);
        s1 = place_forward(d0 + DIVSQRT_READY, ii, store_used);
        steps[0] = action(VUNIT_AMAX, amax, x, neg_zero, neg_zero, 1'b0, 1'b0, 0);
        steps[1] = action(
            VUNIT_DIVSQRT,
            d0,
            src(
                VSRC_SCALAR, int'(VSCALAR_AMAX)
            ),
            src(
                VSRC_SCALAR, int'(VSCALAR_127)
            ),
            neg_zero,
            1'b0,
            1'b0,
            1
        );
        steps[2] = action(
            VUNIT_DIVSQRT,
            d1,
            src(
                VSRC_SCALAR, int'(VSCALAR_QUANT_NUM)
            ),
            src(
                VSRC_SCALAR, int'(VSCALAR_AMAX)
            ),
            neg_zero,
            1'b0,
            1'b0,
            2
        );
        steps[3] = action(VUNIT_FMA, f0, u, src(VSRC_SCALAR, int'(VSCALAR_QUANT_SCALE)), neg_zero,
                          1'b0, 1'b0, 3);
        steps[4] =
            action(VUNIT_FMA, f1, src(VSRC_HOLD, 3), src(VSRC_HOLD, 2), neg_zero, 1'b0, 1'b0, 4);
        steps[5] =
            action(VUNIT_STORE, s0, src(VSRC_HOLD, 4), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z);
        steps[6] =
            action(VUNIT_STORE, s1, src(VSRC_HOLD, 1), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z2);
      end

      default: begin
        // One FMA: COPY x * 1 + (-0), ADD x * 1 + y, SUB x * 1 - y, MUL and
        // DEQUANT x * y + (-0), FMA x * y + u, SCALE p * x + (-0), AXPY p * x + y
        f0 = FIRST_STAGE;
        s0 = f0 + FMA_READY;
        case (op)
          VOP_COPY: steps[0] = action(VUNIT_FMA, f0, x, one, neg_zero, 1'b0, 1'b0, 0);
          VOP_ADD: steps[0] = action(VUNIT_FMA, f0, x, one, y, 1'b0, 1'b0, 0);
          VOP_SUB: steps[0] = action(VUNIT_FMA, f0, x, one, y, 1'b1, 1'b0, 0);
          VOP_FMA: steps[0] = action(VUNIT_FMA, f0, x, y, u, 1'b0, 1'b0, 0);
          VOP_SCALE:
          steps[0] = action(VUNIT_FMA, f0, src(VSRC_SCALAR, 0), x, neg_zero, 1'b0, 1'b0, 0);
          VOP_AXPY: steps[0] = action(VUNIT_FMA, f0, src(VSRC_SCALAR, 0), x, y, 1'b0, 1'b0, 0);
          default: steps[0] = action(VUNIT_FMA, f0, x, y, neg_zero, 1'b0, 1'b0, 0);
        endcase
        steps[1] =
            action(VUNIT_STORE, s0, src(VSRC_HOLD, 0), neg_zero, neg_zero, 1'b0, 1'b0, VOPND_Z);
      end
    endcase
    return steps;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  function automatic program_table_t build_table();
    program_table_t table_value;
    for (int op = 0; op < OPS; op++) begin
      table_value[op] = build_program(vec_op_e'(op));
    end
    return table_value;
  endfunction

  // Program checks

  function automatic logic uses_scalar(input vpu_src_t a, input vpu_src_t b, input vpu_src_t c,
                                       input logic [3:0] index);
    return (a.kind == VSRC_SCALAR && a.index == index) || (b.kind == VSRC_SCALAR && b.index == index)
        || (c.kind == VSRC_SCALAR && c.index == index);
  endfunction

  // A hold operand must be read while its register still holds it
  function automatic logic hold_in_time(input vpu_program_t steps, input int consumer,
                                        input vpu_src_t operand, input int ii);
    logic result;
    int   ready;
    result = 1'b1;
    if (operand.kind == VSRC_HOLD) begin
      result = 1'b0;
      for (int producer = 0; producer < VPU_ACTIONS; producer++) begin
        if (steps[producer].unit != VUNIT_NONE && steps[producer].unit != VUNIT_STORE
            && steps[producer].unit != VUNIT_AMAX && steps[producer].dest == operand.index) begin
          ready = int'(steps[producer].stage) + ready_after(steps[producer].unit);
          result = int'(steps[consumer].stage) >= ready && int'(steps[consumer].stage) < ready + ii;
        end
      end
    end
    return result;
  endfunction

  function automatic logic program_ok(input vec_op_e op);
    vpu_program_t steps;
    logic result;
    int ii;
    int stage_a;
    int stage_b;
    int amax_stage;
    steps = build_program(vec_op_e'(op));
    ii = op_ii(vec_op_e'(op));
    result = 1'b1;
    amax_stage = -1;
    for (int act = 0; act < VPU_ACTIONS; act++) begin
      if (steps[act].unit == VUNIT_AMAX) amax_stage = int'(steps[act].stage);
    end
    for (int act = 0; act < VPU_ACTIONS; act++) begin
      if (steps[act].unit != VUNIT_NONE) begin
        stage_a = int'(steps[act].stage);
        if (stage_a < FIRST_STAGE || int'(steps[act].capture) >= 2 ** VPU_STAGE_W - 1) begin
          result = 1'b0;
        end
        if (!hold_in_time(
                steps, act, steps[act].a, ii
            ) || !hold_in_time(
                steps, act, steps[act].b, ii
            ) || !hold_in_time(
                steps, act, steps[act].c, ii
            )) begin
          result = 1'b0;
        end
        if (uses_scalar(
                steps[act].a, steps[act].b, steps[act].c, VSCALAR_AMAX
            ) || uses_scalar(
                steps[act].a, steps[act].b, steps[act].c, VSCALAR_QUANT_NUM
            )) begin
          if (stage_a < amax_stage + AMAX_READY || stage_a >= amax_stage + AMAX_READY + ii) begin
            result = 1'b0;
          end
        end
        if (uses_scalar(
                steps[act].a, steps[act].b, steps[act].c, VSCALAR_QUANT_SCALE
            ) && stage_a < amax_stage + AMAX_READY + 2) begin
          result = 1'b0;
        end
        for (int other = act + 1; other < VPU_ACTIONS; other++) begin
          stage_b = int'(steps[other].stage);
          if (steps[other].unit == steps[act].unit && stage_a % ii == stage_b % ii) begin
            result = 1'b0;
          end
          for (int operand = 0; operand < VEC_INPUTS; operand++) begin
            if (vpu_reads_input(
                    steps[act].unit, steps[act].a, steps[act].b, steps[act].c, operand
                ) && vpu_reads_input(
                    steps[other].unit, steps[other].a, steps[other].b, steps[other].c, operand
                ) && stage_a % ii == stage_b % ii) begin
              result = 1'b0;
            end
          end
        end
      end
    end
    return result;
  endfunction

  function automatic logic all_programs_ok();
    logic result;
    result = 1'b1;
    for (int op = 0; op < OPS - 1; op++) begin
      if (!program_ok(vec_op_e'(op))) result = 1'b0;
    end
    return result;
  endfunction

  function automatic int last_stage_of(input vec_op_e op);
    vpu_program_t steps;
    int last;
    steps = build_program(vec_op_e'(op));
    last  = 0;
    for (int act = 0; act < VPU_ACTIONS; act++) begin
      if (steps[act].unit != VUNIT_NONE && int'(steps[act].stage) > last) begin
        last = int'(steps[act].stage);
      end
      if (steps[act].unit != VUNIT_NONE && int'(steps[act].capture) > last) begin
        last = int'(steps[act].capture);
      end
    end
    return last;
  endfunction

  // The last stage in which a beat reads its input slot
  function automatic int last_read_of(input vec_op_e op);
    vpu_program_t steps;
    int last;
    steps = build_program(vec_op_e'(op));
    last  = 0;
    for (int act = 0; act < VPU_ACTIONS; act++) begin
      for (int operand = 0; operand < VEC_INPUTS; operand++) begin
        if (vpu_reads_input(
                steps[act].unit, steps[act].a, steps[act].b, steps[act].c, operand
            ) && int'(steps[act].stage) - 1 > last) begin
          last = int'(steps[act].stage) - 1;
        end
      end
    end
    return last;
  endfunction

  function automatic int max_last_stage();
    int last;
    last = 0;
    for (int op = 0; op < OPS - 1; op++) begin
      if (last_stage_of(vec_op_e'(op)) > last) last = last_stage_of(vec_op_e'(op));
    end
    return last;
  endfunction

  function automatic logic [OPS-1:0][VPU_STAGE_W-1:0] build_last_reads();
    logic [OPS-1:0][VPU_STAGE_W-1:0] result;
    for (int op = 0; op < OPS; op++) begin
      result[op] = VPU_STAGE_W'(last_read_of(vec_op_e'(op)));
    end
    return result;
  endfunction

  localparam program_table_t PROGRAMS = build_table();
  localparam logic [OPS-1:0][VPU_STAGE_W-1:0] LAST_READS = build_last_reads();
  localparam int STAGES = max_last_stage() + 1;
  localparam bit PROGRAMS_OK = all_programs_ok();

  if (!PROGRAMS_OK) begin : g_bad_program
    $error("fnp_vpu_sched: a program breaks the modulo or lifetime rules at these latencies");
  end

  // Token pipeline


  vpu_program_t program_r;
  logic [2:0] ii_r;
  logic [2:0] phase_r;
  logic [1:0] records_r;
  logic quant_r;
  logic [VPU_STAGE_W-1:0] last_read_r;
  logic [VPU_STAGE_W-1:0] tiny_stage_r;
  logic busy_r;
  logic entered_last_r;
  logic [STORE_COUNT_W-1:0] reserved_r;
  logic [STORE_COUNT_W-1:0] reserved_nxt;
  logic [STORE_COUNT_W-1:0] need;
  logic enter;
  vpu_token_t token_in;
  vpu_token_t [STAGES-1:0] token_r;
  logic [STAGES-1:0] token_valid;

  // Command registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (entered_last_r && !o_active) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      program_r <= '0;
      ii_r <= 3'd2;
      records_r <= 2'd1;
      quant_r <= 1'b0;
      last_read_r <= '0;
      tiny_stage_r <= '0;
    end else if (i_start) begin
      program_r <= vpu_program_t'(PROGRAMS[i_op]);
      ii_r <= 3'(op_ii(i_op));
      records_r <= 2'(op_records(i_op));
      quant_r <= i_op == VOP_QUANT;
      last_read_r <= LAST_READS[i_op];
      tiny_stage_r <= VPU_STAGE_W'(FIRST_STAGE + AMAX_READY);
    end
  end

  // Entry on the grid, with the beat's records reserved
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      phase_r <= '0;
    end else if (busy_r) begin
      phase_r <= (phase_r == ii_r - 3'd1) ? '0 : phase_r + 3'd1;
    end
  end

  assign need = STORE_COUNT_W'(records_r) + STORE_COUNT_W'(quant_r
      && (i_enter_group == 2'd3 || i_enter_row_last));
  assign enter = busy_r && !i_flush && phase_r == '0 && i_loaded && !entered_last_r
      && (int'(i_store_count) + int'(reserved_r) + int'(need) <= STORE_SLOTS);
  assign o_enter = enter;

  always_comb begin
    reserved_nxt = reserved_r;
    if (enter) reserved_nxt = reserved_nxt + need;
    if (i_store_push) reserved_nxt = reserved_nxt - STORE_COUNT_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reserved_r <= '0;
      entered_last_r <= 1'b0;
    end else begin
      reserved_r <= reserved_nxt;
      if (i_start) begin
        entered_last_r <= 1'b0;
      end else if (enter && i_enter_last) begin
        entered_last_r <= 1'b1;
      end
    end
  end

  assign o_entered_last = entered_last_r;

  always_comb begin
    token_in = '0;
    token_in.valid = enter;
    token_in.slot = i_enter_slot;
    token_in.cols_m1 = i_enter_cols_m1;
    token_in.group = i_enter_group;
    token_in.scale_push = i_enter_group == 2'd3 || i_enter_row_last;
  end

  // The small-group flag of QUANT joins the token once the maximum is known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      token_r <= '0;
    end else begin
      token_r[0] <= token_in;
      for (int stage = 1; stage < STAGES; stage++) begin
        token_r[stage] <= token_r[stage-1];
        if (stage - 1 == int'(tiny_stage_r) && quant_r) begin
          token_r[stage].tiny <= i_tiny;
        end
      end
    end
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_valid
    assign token_valid[stage] = token_r[stage].valid;
  end

  assign o_active = |token_valid;
  always_comb begin
    o_slot_free = 1'b0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (stage == int'(last_read_r)) o_slot_free = token_r[stage].valid;
    end
  end

  // Unit controls
  fnp_vpu_decode #(
      .STAGES(STAGES),
      .SLOT_W(SLOT_W)
  ) u_decode (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_program         (program_r),
      .i_tokens          (token_r),
      .o_read_en         (o_read_en),
      .o_read_slot       (o_read_slot),
      .o_fma_fire        (o_fma_fire),
      .o_fma_a           (o_fma_a),
      .o_fma_b           (o_fma_b),
      .o_fma_c           (o_fma_c),
      .o_fma_negate_c    (o_fma_negate_c),
      .o_fma_tiny        (o_fma_tiny),
      .o_divsqrt_fire    (o_divsqrt_fire),
      .o_divsqrt_a       (o_divsqrt_a),
      .o_divsqrt_b       (o_divsqrt_b),
      .o_divsqrt_sqrt    (o_divsqrt_sqrt),
      .o_minmax_max      (o_minmax_max),
      .o_amax_fire       (o_amax_fire),
      .o_amax_cols_m1    (o_amax_cols_m1),
      .o_hold_we         (o_hold_we),
      .o_hold_unit       (o_hold_unit),
      .o_store_fire      (o_store_fire),
      .o_store_output    (o_store_output),
      .o_store_hold      (o_store_hold),
      .o_store_group     (o_store_group),
      .o_store_scale_push(o_store_scale_push)
  );

`ifndef SYNTHESIS
  // Checks
  a_entry_on_grid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enter |-> phase_r == '0 && i_loaded)
  else $error("fnp_vpu_sched: beat entered off the grid");

  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_store_count) + int'(reserved_r) <= STORE_SLOTS)
  else $error("fnp_vpu_sched: store buffer overbooked");

  a_push_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_store_push |-> reserved_r != '0)
  else $error("fnp_vpu_sched: store record without a reservation");

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r && !o_active)
  else $error("fnp_vpu_sched: command started while busy");
`endif

endmodule
