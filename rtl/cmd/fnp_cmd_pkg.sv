// Types shared by the submodules of the command sequencer
package fnp_cmd_pkg;
  import fnp_pkg::*;

  localparam int unsigned GRANULE_W = AXI_ADDR_W - 4;
  localparam int unsigned OUT_LANES_W = LANE_IDX_W + 1;
  localparam int unsigned ENTRY_W = 2;
  localparam int unsigned SLOT_W = 2;

  // Counts of commands between dispatch and their last step. At most
  // SB_ENTRIES commands are in the scoreboard, so a ticket and a count differ
  // by less than half the range.
  localparam int unsigned TICKET_W = 4;
  typedef logic [TICKET_W-1:0] ticket_t;

  // Width of the issue stage's per-step result timers. Every result of a step
  // reaches the reduction network within 2**STEP_TIME_W cycles of its issue.
  localparam int unsigned STEP_TIME_W = 7;

  // Cycles until the last compute step that reads a slot reads PE line 3
  localparam int unsigned READ_TIME_W = $clog2((PE_DIM - 1) * MAC_LATENCY + 1);

  // Region as a closed range of granules, the end one bit wider to hold a carry
  typedef struct packed {
    space_e space;
    logic [GRANULE_W:0] last;
    logic [GRANULE_W:0] first;
  } range_t;

  typedef enum logic [2:0] {
    SB_CONTRACT = 3'd0,
    SB_LOAD     = 3'd1,
    SB_STORE    = 3'd2,
    SB_VECTOR   = 3'd3,
    SB_ILLEGAL  = 3'd4
  } sb_kind_e;

  // Fields that advance by a per-level increment
  typedef struct packed {
    umem_addr_t a_addr;
    umem_addr_t b_addr;
    lane_idx_t a_offset;
    lane_idx_t b_offset;
    logic [ENTRY_W-1:0] a_entry;
    logic [ENTRY_W-1:0] b_entry;
    acc_row_t row;
    logic [ACC_BANK_IDX_W-1:0] lane_offset;
    umem_addr_t drain_addr;
    logic [SLOT_W-1:0] slot;
    logic [1:0] pe_index;
  } step_sum_t;

  // Valid rows, valid columns and output lanes of a step
  typedef struct packed {
    logic [VALID_ROWS_W-1:0] a_rows;
    logic [VALID_COLS_W-1:0] a_cols;
    logic [VALID_ROWS_W-1:0] b_rows;
    logic [VALID_COLS_W-1:0] b_cols;
    logic [OUT_LANES_W-1:0]  out_lanes;
  } step_extent_t;

  typedef struct packed {
    logic [TRIP_W-1:0] last_index;
    logic pe_reduce;
    logic acc_reduce;
    step_sum_t increment;
    step_extent_t tail;
  } loop_level_t;

  // Per-command fields that travel with every step
  typedef struct packed {
    mode_e mode;
    step_kind_e kind;
    logic accumulate;
    logic drain;
    logic drain_fp32;
    logic [LOG2_FIELD_W-1:0] reduce_log2;
    logic [LOG2_FIELD_W-1:0] reduce_pos;
    logic pair;
    logic [LOG2_FIELD_W-1:0] segments_log2;
    umem_addr_t segment_stride;
    logic [ROWS_LOG2_W-1:0] a_rows_log2;
    logic [ROWS_LOG2_W-1:0] b_rows_log2;
    route_t a_route;
    route_t b_route;
    umem_addr_t drain_pitch;
    sb_tag_t tag;
    logic [SLOTS-1:0] slots_read;
    ticket_t preload_ticket;
    ticket_t [SLOTS-1:0] slot_ticket;
  } step_setup_t;

  // A decoded CONTRACT with its own copy of the loop nest
  typedef struct packed {
    step_setup_t setup;
    umem_addr_t a_stride;
    umem_addr_t b_stride;
    step_sum_t base;
    step_extent_t full;
    loop_level_t [LOOP_LEVELS-1:0] levels;
  } contract_t;

  // One step of the loop expander
  typedef struct packed {
    step_setup_t setup;
    step_sum_t fields;
    step_extent_t extent;
    logic pe_first;
    logic pe_last;
    logic acc_first;
    logic acc_last;
    logic pair_second;
    logic first;
    logic last;
    logic install_a;
    logic install_b;
  } step_t;

  // Scoreboard entry as decode hands it over
  typedef struct packed {
    sb_kind_e kind;
    err_code_e err;
    cmd_index_t index;
    range_t [READ_REGIONS-1:0] reads;
    range_t [WRITE_REGIONS-1:0] writes;
  } sb_item_t;

  // Operands and scalars of each vector operation
  typedef logic [VEC_OPERANDS-1:0] vec_mask_t;

  localparam int unsigned VEC_SCALARS_W = 3;
  localparam vec_mask_t VEC_X = vec_mask_t'(1 << VOPND_X);
  localparam vec_mask_t VEC_Y = vec_mask_t'(1 << VOPND_Y);
  localparam vec_mask_t VEC_U = vec_mask_t'(1 << VOPND_U);
  localparam vec_mask_t VEC_V = vec_mask_t'(1 << VOPND_V);
  localparam vec_mask_t VEC_Z = vec_mask_t'(1 << VOPND_Z);
  localparam vec_mask_t VEC_Z2 = vec_mask_t'(1 << VOPND_Z2);
  localparam vec_mask_t VEC_Z3 = vec_mask_t'(1 << VOPND_Z3);
  localparam vec_mask_t VEC_OUTPUTS = VEC_Z | VEC_Z2 | VEC_Z3;

  function automatic vec_mask_t vec_operands(vec_op_e op);
    vec_mask_t used;
    case (op)
      VOP_COPY, VOP_SCALE, VOP_SQRT: used = VEC_X | VEC_Z;
      VOP_ADD, VOP_SUB, VOP_MUL, VOP_MIN, VOP_MAX, VOP_AXPY, VOP_DIV, VOP_DEQUANT:
      used = VEC_X | VEC_Y | VEC_Z;
      VOP_FMA: used = VEC_X | VEC_Y | VEC_U | VEC_Z;
      VOP_QUANT: used = VEC_X | VEC_Z | VEC_Z2;
      VOP_SGD: used = VEC_X | VEC_Y | VEC_U | VEC_Z | VEC_Z2;
      VOP_ADAMW: used = VEC_X | VEC_Y | VEC_U | VEC_V | VEC_Z | VEC_Z2 | VEC_Z3;
      default: used = '0;
    endcase
    return used;
  endfunction

  function automatic logic [VEC_SCALARS_W-1:0] vec_scalars(vec_op_e op);
    logic [VEC_SCALARS_W-1:0] count;
    case (op)
      VOP_SCALE, VOP_AXPY: count = 3'd1;
      VOP_SGD: count = 3'd3;
      VOP_ADAMW: count = 3'd7;
      default: count = 3'd0;
    endcase
    return count;
  endfunction

  // Scale rows of QUANT and DEQUANT, one FP32 value per group of columns
  function automatic logic vec_scale_operand(vec_op_e op, int unsigned role);
    return (op == VOP_QUANT && role == VOPND_Z2) || (op == VOP_DEQUANT && role == VOPND_Y);
  endfunction

  // Formats that an operation takes or writes in each role
  function automatic logic vec_format_ok(vec_op_e op, int unsigned role, prec_e format);
    logic float;
    logic ok;
    float = format == PREC_BF16 || format == PREC_FP32;
    case (op)
      VOP_QUANT: begin
        if (role == VOPND_Z) ok = format == PREC_INT8;
        else if (role == VOPND_Z2) ok = format == PREC_FP32;
        else ok = float;
      end
      VOP_DEQUANT: begin
        if (role == VOPND_X) ok = format == PREC_INT8;
        else if (role == VOPND_Y) ok = format == PREC_FP32;
        else ok = float;
      end
      VOP_SGD, VOP_ADAMW: ok = float;
      default: ok = format != PREC_RESERVED;
    endcase
    return ok;
  endfunction

  // Networks of a step: both in OS, A for WS compute and IS preload, B for IS
  // compute and WS preload
  function automatic logic uses_a(mode_e mode, step_kind_e kind);
    return mode == MODE_OS || ((mode == MODE_WS) == (kind == STEP_COMPUTE));
  endfunction

  function automatic logic uses_b(mode_e mode, step_kind_e kind);
    return mode == MODE_OS || ((mode == MODE_IS) == (kind == STEP_COMPUTE));
  endfunction

  // Network and engine parts of an issued step
  function automatic operand_step_t operand_a(step_t step);
    operand_step_t operand;
    operand.install = step.install_a;
    operand.entry = step.fields.a_entry;
    operand.route = step.setup.a_route;
    operand.route.offset = step.fields.a_offset;
    operand.rows_log2 = step.setup.a_rows_log2;
    operand.rows_valid = step.extent.a_rows;
    operand.cols_valid = step.extent.a_cols;
    return operand;
  endfunction

  function automatic operand_step_t operand_b(step_t step);
    operand_step_t operand;
    operand.install = step.install_b;
    operand.entry = step.fields.b_entry;
    operand.route = step.setup.b_route;
    operand.route.offset = step.fields.b_offset;
    operand.rows_log2 = step.setup.b_rows_log2;
    operand.rows_valid = step.extent.b_rows;
    operand.cols_valid = step.extent.b_cols;
    return operand;
  endfunction

  // A preload gives no update, so its operation is ACC_NONE and it neither
  // drains nor ends a command in the accumulation memory
  function automatic ce_ctl_t engine_control(step_t step);
    ce_ctl_t ctl;
    logic compute;
    compute = step.setup.kind == STEP_COMPUTE;
    ctl.mode = step.setup.mode;
    ctl.kind = step.setup.kind;
    ctl.slot = step.fields.slot;
    ctl.pe_index = step.fields.pe_index;
    ctl.first = step.pe_first;
    ctl.last = step.pe_last;
    ctl.drain_pitch = step.setup.drain_pitch;
    ctl.update.row = step.fields.row;
    if (!compute) begin
      ctl.update.op = ACC_NONE;
    end else if (step.acc_first && !step.setup.accumulate) begin
      ctl.update.op = ACC_OVERWRITE;
    end else begin
      ctl.update.op = ACC_ACCUMULATE;
    end
    ctl.update.drain = step.setup.drain && step.acc_last && compute;
    ctl.update.drain_fp32 = step.setup.drain_fp32;
    ctl.update.drain_addr = step.fields.drain_addr;
    ctl.update.lane_offset = step.fields.lane_offset;
    ctl.update.reduce_log2 = step.setup.reduce_log2;
    ctl.update.reduce_pos = step.setup.reduce_pos;
    ctl.update.pair = step.setup.pair;
    ctl.update.pair_second = step.pair_second;
    ctl.update.segments_log2 = step.setup.segments_log2;
    ctl.update.segment_stride = step.setup.segment_stride;
    ctl.update.out_lanes = step.extent.out_lanes;
    ctl.update.tag = step.setup.tag;
    ctl.update.last = step.last && compute;
    return ctl;
  endfunction

  // True while count has not reached ticket, with both taken modulo 2^TICKET_W
  function automatic logic ticket_waits(ticket_t ticket, ticket_t count);
    ticket_t distance;
    distance = ticket - count;
    return distance != '0 && !distance[TICKET_W-1];
  endfunction

  function automatic logic ranges_overlap(range_t a, range_t b);
    return a.space != SPACE_NONE && a.space == b.space && a.first <= b.last && b.first <= a.last;
  endfunction

endpackage
