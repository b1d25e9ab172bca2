// Programs of the vector unit's operations, built at elaboration
//
// Each operation is a modulo schedule of unit actions, placed from the FMA and
// divider latencies of the package so that beats II cycles apart never use
// one unit in the same cycle. The schedule fires the actions, and the lanes
// and the store side read here which sources each operand can take, so that
// their selectors only hold the sources some program uses.
package fnp_vpu_program_pkg;
  import fnp_pkg::*;

  localparam int LF = VPU_FMA_LATENCY;
  localparam int LD = VPU_DIVSQRT_LATENCY;
  localparam int FMA_READY = LF + 2;
  localparam int DIVSQRT_READY = LD + 2;
  localparam int MINMAX_READY = 1;
  localparam int AMAX_READY = 2;
  localparam int FIRST_STAGE = 2;
  localparam int OPS = 16;
  localparam int II_MAX = 8;
  localparam int PASSES_MAX = VPU_LANES_MAX / 8;
  localparam int PASS_W = $clog2(PASSES_MAX);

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

  // With fewer than 32 lanes a beat takes several passes, and each pass
  // runs at the lanes' own rate, the uses of the program's busiest unit
  function automatic int pass_ii(input vec_op_e op, input int passes);
    if (passes <= 1) return op_ii(op);
    case (op)
      VOP_QUANT: return 2;
      VOP_SGD:   return 3;
      VOP_ADAMW: return 7;
      default:   return 1;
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

  function automatic vpu_program_t build_program(input vec_op_e op, input int ii);
    vpu_program_t steps;
    residues_t fma_used;
    residues_t divsqrt_used;
    residues_t store_used;
    vpu_src_t x, y, u, v, one, neg_zero;
    int f0, f1, f2, f3, f4, f5, f6, d0, d1, s0, s1, s2, amax;

    steps = '0;
    fma_used = '0;
    divsqrt_used = '0;
    store_used = '0;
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

  function automatic logic program_ok(input vec_op_e op, input int passes);
    vpu_program_t steps;
    logic result;
    int ii;
    int stage_a;
    int stage_b;
    int amax_stage;
    ii = pass_ii(op, passes);
    steps = build_program(op, ii);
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

  function automatic logic all_programs_ok(input int passes);
    logic result;
    result = 1'b1;
    for (int op = 0; op < OPS - 1; op++) begin
      if (!program_ok(vec_op_e'(op), passes)) result = 1'b0;
    end
    return result;
  endfunction

  function automatic int last_stage_of(input vec_op_e op, input int passes);
    vpu_program_t steps;
    int last;
    steps = build_program(op, pass_ii(op, passes));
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
  function automatic int last_read_of(input vec_op_e op, input int passes);
    vpu_program_t steps;
    int last;
    steps = build_program(op, pass_ii(op, passes));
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

  function automatic int max_last_stage(input int passes);
    int last;
    last = 0;
    for (int op = 0; op < OPS - 1; op++) begin
      if (last_stage_of(vec_op_e'(op), passes) > last) last = last_stage_of(vec_op_e'(op), passes);
    end
    return last;
  endfunction

  function automatic logic [OPS-1:0][VPU_STAGE_W-1:0] build_last_reads(input int passes);
    logic [OPS-1:0][VPU_STAGE_W-1:0] result;
    for (int op = 0; op < OPS; op++) begin
      result[op] = VPU_STAGE_W'(last_read_of(vec_op_e'(op), passes));
    end
    return result;
  endfunction

  // Cycles until a beat's bookings have all left the reservation table
  function automatic int beat_length(input vec_op_e op, input int passes);
    return last_stage_of(op, passes) + (passes - 1) * pass_ii(op, passes) + 1;
  endfunction

  function automatic int table_stages(input int passes);
    int stages;
    stages = 0;
    for (int op = 0; op < OPS - 1; op++) begin
      if (beat_length(vec_op_e'(op), passes) > stages) stages = beat_length(vec_op_e'(op), passes);
    end
    return stages;
  endfunction

  // Walk order of held commands
  //
  // A program that uses one unit as often as its interval has cycles leaves
  // no gap for another operation's beats, so only its commands are walked
  // together.
  function automatic logic keeps_unit_busy(input vec_op_e op, input int passes);
    vpu_program_t steps;
    int uses;
    logic result;
    steps  = build_program(op, pass_ii(op, passes));
    result = 1'b0;
    for (int unit = int'(VUNIT_FMA); unit <= int'(VUNIT_STORE); unit++) begin
      uses = 0;
      for (int act = 0; act < VPU_ACTIONS; act++) begin
        if (int'(steps[act].unit) == unit) uses++;
      end
      if (uses >= pass_ii(op, passes)) result = 1'b1;
    end
    return result;
  endfunction

  function automatic logic [OPS-1:0] build_keeps_unit_busy(input int passes);
    logic [OPS-1:0] result;
    for (int op = 0; op < OPS; op++) result[op] = keeps_unit_busy(vec_op_e'(op), passes);
    return result;
  endfunction

  // Bit other of row op is set when op's program is longer than other's
  function automatic logic [OPS-1:0][OPS-1:0] build_longer(input int passes);
    logic [OPS-1:0][OPS-1:0] result;
    for (int op = 0; op < OPS; op++) begin
      for (int other = 0; other < OPS; other++) begin
        result[op][other] = beat_length(vec_op_e'(op), passes) >
            beat_length(vec_op_e'(other), passes);
      end
    end
    return result;
  endfunction

  // Reservation masks
  //
  // A beat books every shared resource for the stages in which it uses it:
  // a unit in the stage its controls reach it, an input buffer's read port in
  // the stage of the read, and a result register or the group maximum from
  // its write until the stage before its last read, so that no other beat
  // writes it in between. A beat of several passes books all of them at
  // entry, each pass shifted by its start, and holds the assembly register of
  // each output it stores from its first pass's store to its last. A beat may
  // enter only when its mask meets nothing booked, which keeps beats of
  // different programs apart.
  localparam int RES_FMA = 0;
  localparam int RES_DIVSQRT = 1;
  localparam int RES_MINMAX = 2;
  localparam int RES_AMAX = 3;
  localparam int RES_STORE = 4;
  localparam int RES_READ = 5;
  localparam int RES_HOLD = RES_READ + VEC_INPUTS;
  localparam int RESOURCES = RES_HOLD + VPU_HOLDS;
  localparam int RES_ASSEMBLY = RESOURCES;
  localparam int ASSEMBLIES = VEC_OPERANDS - VEC_INPUTS;
  localparam int BEAT_RESOURCES = RES_ASSEMBLY + ASSEMBLIES;
  localparam int BEAT_STAGES_MAX = table_stages(PASSES_MAX);

  typedef logic [BEAT_RESOURCES-1:0][BEAT_STAGES_MAX-1:0] beat_mask_t;

  function automatic beat_mask_t book(input beat_mask_t mask, input int resource, input int first,
                                      input int last);
    beat_mask_t result;
    result = mask;
    for (int stage = 0; stage < BEAT_STAGES_MAX; stage++) begin
      if (stage >= first && stage <= last) result[resource][stage] = 1'b1;
    end
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic reads_hold(input vpu_action_t step, input int hold);
    return step.unit != VUNIT_NONE && ((step.a.kind == VSRC_HOLD && int'(step.a.index) == hold)
        || (step.b.kind == VSRC_HOLD && int'(step.b.index) == hold)
        || (step.c.kind == VSRC_HOLD && int'(step.c.index) == hold));
  endfunction

  // Bookings of one pass that starts shift stages after the beat
  function automatic beat_mask_t book_pass(input beat_mask_t mask, input vpu_program_t steps,
                                           input int shift);
    beat_mask_t result;
    int stage;
    int last_use;
    result = mask;
    for (int act = 0; act < VPU_ACTIONS; act++) begin
      stage = int'(steps[act].stage) + shift;
      case (steps[act].unit)
        VUNIT_FMA: result = book(result, RES_FMA, stage, stage);
        VUNIT_DIVSQRT: result = book(result, RES_DIVSQRT, stage, stage);
        VUNIT_MINMAX: result = book(result, RES_MINMAX, stage, stage);
        VUNIT_STORE: result = book(result, RES_STORE, stage, stage);
        VUNIT_AMAX: begin
          last_use = FIRST_STAGE + AMAX_READY;
          for (int other = 0; other < VPU_ACTIONS; other++) begin
            if (steps[other].unit != VUNIT_NONE && (uses_scalar(
                    steps[other].a, steps[other].b, steps[other].c, VSCALAR_AMAX
                ) || uses_scalar(
                    steps[other].a, steps[other].b, steps[other].c, VSCALAR_QUANT_NUM
                )) && int'(steps[other].stage) > last_use) begin
              last_use = int'(steps[other].stage);
            end
          end
          result = book(result, RES_AMAX, stage, last_use + shift - AMAX_READY);
        end
        default: ;
      endcase
      for (int operand = 0; operand < VEC_INPUTS; operand++) begin
        if (vpu_reads_input(
                steps[act].unit, steps[act].a, steps[act].b, steps[act].c, operand
            )) begin
          result = book(result, RES_READ + operand, stage - 1, stage - 1);
        end
      end
      if (steps[act].unit == VUNIT_FMA || steps[act].unit == VUNIT_DIVSQRT
          || steps[act].unit == VUNIT_MINMAX) begin
        last_use = int'(steps[act].capture) + 1;
        for (int other = 0; other < VPU_ACTIONS; other++) begin
          if (reads_hold(
                  steps[other], int'(steps[act].dest)
              ) && int'(steps[other].stage) > last_use) begin
            last_use = int'(steps[other].stage);
          end
        end
        result = book(
            result,
            RES_HOLD + int'(steps[act].dest),
            int'(steps[act].capture) + shift,
            last_use + shift - 1
        );
      end
    end
    return result;
  endfunction

  // An output whose beat is gathered over the passes. The scales of QUANT
  // come from the last pass alone.
  function automatic logic assembled(input vec_op_e op, input vpu_action_t step);
    return step.unit == VUNIT_STORE && !(op == VOP_QUANT && int'(step.dest) == VOPND_Z2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic beat_mask_t build_beat_mask(input vec_op_e op, input int passes);
    vpu_program_t steps;
    beat_mask_t mask;
    int ii;
    int first;
    ii = pass_ii(op, passes);
    steps = build_program(op, ii);
    mask = '0;
    if (op != VOP_RSVD) begin
      for (int pass = 0; pass < passes; pass++) mask = book_pass(mask, steps, pass * ii);
      if (passes > 1) begin
        for (int act = 0; act < VPU_ACTIONS; act++) begin
          if (assembled(op, steps[act])) begin
            first = int'(steps[act].stage);
            mask = book(
                mask,
                RES_ASSEMBLY + int'(steps[act].dest) - VEC_INPUTS,
                first,
                first + (passes - 1) * ii
            );
          end
        end
      end
    end
    return mask;
  endfunction

  // Passes of one beat ii cycles apart, and beats of one command P * ii
  // cycles apart, book nothing twice
  function automatic logic masks_ok(input int passes);
    beat_mask_t pass_mask;
    beat_mask_t beat_mask;
    logic result;
    int ii;
    result = 1'b1;
    for (int op = 0; op < OPS - 1; op++) begin
      ii = pass_ii(vec_op_e'(op), passes);
      pass_mask = book_pass('0, build_program(vec_op_e'(op), ii), 0);
      beat_mask = build_beat_mask(vec_op_e'(op), passes);
      for (int shift = ii; shift < BEAT_STAGES_MAX; shift += ii) begin
        for (int resource = 0; resource < BEAT_RESOURCES; resource++) begin
          if ((pass_mask[resource] & (pass_mask[resource] >> shift)) != '0) result = 1'b0;
        end
      end
      for (int shift = passes * ii; shift < BEAT_STAGES_MAX; shift += passes * ii) begin
        for (int resource = 0; resource < BEAT_RESOURCES; resource++) begin
          if ((beat_mask[resource] & (beat_mask[resource] >> shift)) != '0) result = 1'b0;
        end
      end
    end
    return result;
  endfunction

  // Constants of each operation, for a beat's own op
  function automatic logic [OPS-1:0][2:0] build_iis(input int passes);
    logic [OPS-1:0][2:0] result;
    for (int op = 0; op < OPS; op++) result[op] = 3'(pass_ii(vec_op_e'(op), passes));
    return result;
  endfunction

  function automatic logic [OPS-1:0][1:0] build_records();
    logic [OPS-1:0][1:0] result;
    for (int op = 0; op < OPS; op++) result[op] = 2'(op_records(vec_op_e'(op)));
    return result;
  endfunction

  // Sources of the operands of one unit over every program
  localparam int ROLE_A = 0;
  localparam int ROLE_B = 1;
  localparam int ROLE_C = 2;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic vpu_src_t operand_of(input vpu_action_t step, input int role);
    vpu_src_t result;
    case (role)
      ROLE_A:  result = step.a;
      ROLE_B:  result = step.b;
      default: result = step.c;
    endcase
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [VEC_INPUTS-1:0] inputs_used(input vpu_unit_e unit, input int role);
    vpu_program_t steps;
    vpu_src_t source;
    logic [VEC_INPUTS-1:0] used;
    used = '0;
    for (int op = 0; op < OPS; op++) begin
      steps = build_program(vec_op_e'(op), op_ii(vec_op_e'(op)));
      for (int act = 0; act < VPU_ACTIONS; act++) begin
        source = operand_of(steps[act], role);
        if (steps[act].unit == unit && source.kind == VSRC_INPUT) begin
          used[source.index[1:0]] = 1'b1;
        end
      end
    end
    return used;
  endfunction

  function automatic logic [VPU_HOLDS-1:0] holds_used(input vpu_unit_e unit, input int role);
    vpu_program_t steps;
    vpu_src_t source;
    logic [VPU_HOLDS-1:0] used;
    used = '0;
    for (int op = 0; op < OPS; op++) begin
      steps = build_program(vec_op_e'(op), op_ii(vec_op_e'(op)));
      for (int act = 0; act < VPU_ACTIONS; act++) begin
        source = operand_of(steps[act], role);
        if (steps[act].unit == unit && source.kind == VSRC_HOLD && int'(source.index) < VPU_HOLDS)
        begin
          used[source.index] = 1'b1;
        end
      end
    end
    return used;
  endfunction

endpackage
