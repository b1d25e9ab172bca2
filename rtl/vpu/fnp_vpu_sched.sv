// Vector unit schedule: beat entry, token pipeline and unit controls
//
// Loaded beats enter the lanes in walk order once the store buffer has room
// for all their records and their operation's reservation mask meets nothing
// that beats already in flight have booked. With fewer than 32 lanes a beat
// then goes through in PASSES passes, II cycles apart and booked together at
// entry. Each pass travels down a token shift register that carries its
// operation and command context, and every action of that operation's
// program fires when the token reaches its stage. Unit controls are decoded
// one stage early and registered, so the lanes see flops.
module fnp_vpu_sched
  import fnp_pkg::*;
  import fnp_vpu_program_pkg::*;
#(
    parameter int PASSES = 1,
    parameter int BUFFER_SLOTS = VPU_SLOTS,
    parameter int STORE_SLOTS = VPU_STORE_SLOTS,
    parameter int SLOT_W = $clog2(BUFFER_SLOTS),
    parameter int STORE_COUNT_W = $clog2(STORE_SLOTS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Commands as the walker starts them
    input logic         i_walk_start,
    input vpu_context_t i_walk_context,
    input vec_op_e      i_walk_op,

    // Loaded beats from the load side, oldest first
    input  logic                      i_loaded,
    input  logic         [SLOT_W-1:0] i_enter_slot,
    input  logic         [       4:0] i_enter_cols_m1,
    input  logic         [       1:0] i_enter_group,
    input  logic                      i_enter_row_last,
    input  logic                      i_enter_last,
    output logic                      o_enter,
    output vpu_context_t              o_enter_context,
    output logic         [       1:0] o_enter_records,

    // Input slots whose last read is done
    output logic [BUFFER_SLOTS-1:0] o_free_mask,

    // Store buffer occupancy
    input logic [STORE_COUNT_W-1:0] i_store_count,
    input logic                     i_store_push,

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
    input  logic       i_tiny,

    // Result registers
    output logic      [VPU_HOLDS-1:0] o_hold_we,
    output vpu_unit_e [VPU_HOLDS-1:0] o_hold_unit,

    // Stores
    output logic                      o_store_fire,
    output logic         [       2:0] o_store_output,
    output logic         [       3:0] o_store_hold,
    output logic         [       1:0] o_store_group,
    output logic                      o_store_scale_push,
    output vpu_context_t              o_store_context,
    output logic         [PASS_W-1:0] o_store_pass
);

  // Programs and their checks
  localparam int STAGES = max_last_stage(PASSES) + 1;
  localparam int DECODES = OPS - 1;
  localparam int TINY_STAGE = FIRST_STAGE + AMAX_READY;
  localparam logic [OPS-1:0][VPU_STAGE_W-1:0] LAST_READS = build_last_reads(PASSES);
  localparam logic [OPS-1:0][2:0] IIS = build_iis(PASSES);
  localparam logic [OPS-1:0][1:0] RECORDS = build_records();
  localparam bit PROGRAMS_OK = all_programs_ok(PASSES);
  localparam bit MASKS_OK = masks_ok(PASSES);
  localparam logic [PASS_W-1:0] LAST_PASS = PASS_W'(PASSES - 1);

  // The reservation table holds the assembly registers only where beats
  // take several passes
  localparam int TABLE_STAGES = table_stages(PASSES);
  localparam int TABLE_RESOURCES = (PASSES > 1) ? BEAT_RESOURCES : RESOURCES;

  typedef logic [TABLE_RESOURCES-1:0][TABLE_STAGES-1:0] table_mask_t;
  typedef table_mask_t [OPS-1:0] mask_table_t;

  function automatic mask_table_t build_masks();
    mask_table_t result;
    beat_mask_t  full;
    for (int op = 0; op < OPS; op++) begin
      full = build_beat_mask(vec_op_e'(op), PASSES);
      for (int resource = 0; resource < TABLE_RESOURCES; resource++) begin
        result[op][resource] = full[resource][TABLE_STAGES-1:0];
      end
    end
    return result;
  endfunction

  localparam mask_table_t MASKS = build_masks();

  // Bookings of every later beat of a command on its grid, at least P * II
  // and a multiple of II cycles after a beat entering now
  function automatic mask_table_t build_grid_masks();
    mask_table_t result;
    for (int op = 0; op < OPS; op++) begin
      result[op] = '0;
      for (int delay = PASSES * int'(IIS[op]); delay < TABLE_STAGES; delay += int'(IIS[op])) begin
        for (int resource = 0; resource < TABLE_RESOURCES; resource++) begin
          result[op][resource] |= MASKS[op][resource] << delay;
        end
      end
    end
    return result;
  endfunction

  localparam mask_table_t GRID_MASKS = build_grid_masks();
  localparam logic [OPS-1:0] KEEPS_UNIT_BUSY = build_keeps_unit_busy(PASSES);

  if (!PROGRAMS_OK || !MASKS_OK) begin : g_bad_program
    $error("fnp_vpu_sched: a program breaks the modulo, lifetime or booking rules");
  end

  // Stages in which some operation frees its input slot
  function automatic logic [STAGES-1:0] free_stages();
    logic [STAGES-1:0] result;
    result = '0;
    for (int op = 0; op < DECODES; op++) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        if (int'(LAST_READS[op]) == stage) result[stage] = 1'b1;
      end
    end
    return result;
  endfunction

  localparam logic [STAGES-1:0] FREE_STAGES = free_stages();

  // Entry
  vpu_context_t enter_context;
  vec_op_e enter_op;
  logic [PASS_W-1:0] pass_r;
  logic pass_issue;
  logic token_valid;
  logic last_pass;
  logic beat_done;
  logic first_r;
  logic [2:0] phase_r;
  logic [OPS-1:0][2:0] grid_phase_r;
  logic [OPS-1:0][$clog2(TABLE_STAGES+1)-1:0] grid_left_r;
  logic on_grid;
  logic grid_collide;
  logic [STORE_COUNT_W-1:0] reserved_r;
  logic [STORE_COUNT_W-1:0] reserved_nxt;
  logic [STORE_COUNT_W-1:0] need;
  logic [STORE_COUNT_W-1:0] need_r;
  logic scale_push;
  logic room_r;
  logic collide;
  logic enter;
  table_mask_t reserve_r;
  table_mask_t enter_mask;

  // Commands whose beats are still to enter, in walk order. Entry 0 is the
  // one whose beats enter now, and its operation comes straight from a flop
  // because it selects the reservation mask on the entry path.
  logic [VPU_CONTEXTS-1:0] order_valid_r;
  vpu_context_t [VPU_CONTEXTS-1:0] order_context_r;
  vec_op_e [VPU_CONTEXTS-1:0] order_op_r;
  logic [VPU_CONTEXTS-1:0] kept_valid;
  vpu_context_t [VPU_CONTEXTS-1:0] kept_context;
  vec_op_e [VPU_CONTEXTS-1:0] kept_op;
  logic [VPU_CONTEXTS-1:0] order_tail;
  logic order_pop;

  assign order_pop = beat_done && i_enter_last;

  always_comb begin
    kept_valid   = order_valid_r;
    kept_context = order_context_r;
    kept_op      = order_op_r;
    if (order_pop) begin
      kept_valid   = order_valid_r >> 1;
      kept_context = order_context_r >> VPU_CONTEXT_W;
      kept_op      = order_op_r >> $bits(vec_op_e);
    end
  end

  // A walked command joins behind the last valid entry
  assign order_tail = ~kept_valid & {kept_valid[VPU_CONTEXTS-2:0], 1'b1};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      order_valid_r <= '0;
      order_context_r <= '0;
      order_op_r <= {VPU_CONTEXTS{VOP_COPY}};
    end else begin
      for (int entry = 0; entry < VPU_CONTEXTS; entry++) begin
        if (i_walk_start && order_tail[entry]) begin
          order_valid_r[entry] <= 1'b1;
          order_context_r[entry] <= i_walk_context;
          order_op_r[entry] <= i_walk_op;
        end else begin
          order_valid_r[entry] <= kept_valid[entry];
          order_context_r[entry] <= kept_context[entry];
          order_op_r[entry] <= kept_op[entry];
        end
      end
    end
  end

  assign enter_context = order_context_r[0];
  assign enter_op = order_op_r[0];
  assign enter_mask = MASKS[enter_op];
  assign scale_push = i_enter_group == 2'd3 || i_enter_row_last;
  assign need = STORE_COUNT_W'(RECORDS[enter_op]) + STORE_COUNT_W'(enter_op == VOP_QUANT
      && scale_push);

  // The room check is registered, so the store count stays off the entry
  // path. It leaves space for two beats of the most records, the one it
  // judges and one that may enter in the cycle it is computed, and it counts
  // the records of a beat that entered but whose reservation is added a cycle
  // later.
  localparam int NEED_MAX = 3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      room_r <= 1'b0;
    end else begin
      room_r <= int'(i_store_count) + int'(reserved_r) + int'(need_r) + 2 * NEED_MAX <= STORE_SLOTS;
    end
  end

  always_comb begin
    grid_collide = 1'b0;
    for (int resource = 0; resource < TABLE_RESOURCES; resource++) begin
      if ((GRID_MASKS[enter_op][resource] & reserve_r[resource]) != '0) grid_collide = 1'b1;
    end
  end

  always_comb begin
    collide = 1'b0;
    for (int resource = 0; resource < TABLE_RESOURCES; resource++) begin
      if ((enter_mask[resource] & reserve_r[resource]) != '0) collide = 1'b1;
    end
  end

  assign on_grid = first_r ? (grid_left_r[enter_op] == '0 || grid_phase_r[enter_op] == '0
      || !KEEPS_UNIT_BUSY[enter_op] || i_enter_last || !grid_collide) : phase_r == '0;
  assign enter = order_valid_r[0] && i_loaded && on_grid && room_r && !collide && !i_flush
      && pass_r == '0;
  assign token_valid = enter || pass_issue;
  assign beat_done = token_valid && last_pass;
  assign o_enter = beat_done;
  assign o_enter_context = enter_context;
  assign o_enter_records = 2'(need);

  // Passes after the first follow on the grid with no further check, since
  // the beat booked them all at entry. The load side keeps the beat at its
  // head until the last pass has gone.
  if (PASSES > 1) begin : g_passes
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_flush) begin
        pass_r <= '0;
      end else if (token_valid) begin
        pass_r <= last_pass ? '0 : pass_r + PASS_W'(1);
      end
    end

    assign pass_issue = pass_r != '0 && phase_r == '0 && !i_flush;
    assign last_pass  = pass_r == LAST_PASS;
  end else begin : g_one_pass
    assign pass_r = '0;
    assign pass_issue = 1'b0;
    assign last_pass = 1'b1;
  end

  // Later beats of a command enter only on its grid, a multiple of II cycles
  // after the one before. Beats of one operation off each other's grid could
  // meet on a unit, and with ADAMW's FMA busy at every residue the table would
  // then hold them back for most of the program. So the first beat of a
  // longer command of such an operation keeps to the grid of the last token of
  // its operation while that token is in the table, unless its later beats
  // would meet no booking off it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      first_r <= 1'b1;
      phase_r <= '0;
    end else begin
      if (beat_done) first_r <= i_enter_last;
      if (token_valid || (!first_r && phase_r == '0)) begin
        phase_r <= IIS[enter_op] - 3'd1;
      end else if (phase_r != '0) begin
        phase_r <= phase_r - 3'd1;
      end
    end
  end

  // Grid of the last token of each operation
  always_ff @(posedge i_clk) begin
    for (int op = 0; op < OPS; op++) begin
      if (!i_rst_n || i_flush) begin
        grid_phase_r[op] <= '0;
        grid_left_r[op]  <= '0;
      end else if (token_valid && int'(enter_op) == op) begin
        grid_phase_r[op] <= IIS[op] - 3'd1;
        grid_left_r[op]  <= ($bits(grid_left_r[op]))'(TABLE_STAGES);
      end else if (grid_left_r[op] != '0) begin
        grid_phase_r[op] <= (grid_phase_r[op] == '0) ? IIS[op] - 3'd1 : grid_phase_r[op] - 3'd1;
        grid_left_r[op]  <= grid_left_r[op] - 1'b1;
      end
    end
  end

  // Bookings shift one stage a cycle, so bit k is the cycle in which a beat
  // entering now reaches stage k
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reserve_r <= '0;
    end else begin
      for (int resource = 0; resource < TABLE_RESOURCES; resource++) begin
        reserve_r[resource] <= (reserve_r[resource] | (enter ? enter_mask[resource] : '0)) >> 1;
      end
    end
  end

  // Store records reserved at entry, added a cycle later. A beat pushes its
  // first record many stages after it entered, so the delay is never seen.
  always_comb begin
    reserved_nxt = reserved_r + need_r;
    if (i_store_push) reserved_nxt = reserved_nxt - STORE_COUNT_W'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      reserved_r <= '0;
      need_r <= '0;
    end else begin
      reserved_r <= reserved_nxt;
      need_r <= enter ? need : '0;
    end
  end

  // Token pipeline
  vpu_token_t token_in;
  vpu_token_t [STAGES-1:0] token_r;
  logic [STAGES-1:0][PASS_W-1:0] token_pass;

  always_comb begin
    token_in = '0;
    token_in.valid = token_valid;
    token_in.op = enter_op;
    token_in.command = enter_context;
    token_in.slot = i_enter_slot;
    token_in.cols_m1 = i_enter_cols_m1;
    token_in.group = i_enter_group;
    token_in.scale_push = scale_push;
  end

  // The small-group flag of QUANT joins the token once the maximum is known
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      token_r <= '0;
    end else begin
      token_r[0] <= token_in;
      for (int stage = 1; stage < STAGES; stage++) begin
        token_r[stage] <= token_r[stage-1];
        if (stage - 1 == TINY_STAGE && token_r[stage-1].op == VOP_QUANT) begin
          token_r[stage].tiny <= i_tiny;
        end
      end
    end
  end

  // The pass of each token, beside the token register
  if (PASSES > 1) begin : g_token_pass
    always_ff @(posedge i_clk) begin
      token_pass[0] <= pass_r;
      for (int stage = 1; stage < STAGES; stage++) token_pass[stage] <= token_pass[stage-1];
    end
  end else begin : g_token_one_pass
    assign token_pass = '0;
  end

  // Slots of beats whose last pass is past its last read
  always_comb begin
    o_free_mask = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      if (FREE_STAGES[stage] && token_r[stage].valid && token_pass[stage] == LAST_PASS
          && int'(LAST_READS[token_r[stage].op]) == stage) begin
        o_free_mask[token_r[stage].slot] = 1'b1;
      end
    end
  end

  // Unit controls, one decode per operation, merged
  logic [DECODES-1:0][VEC_INPUTS-1:0] dec_read_en;
  logic [DECODES-1:0][VEC_INPUTS-1:0][SLOT_W-1:0] dec_read_slot;
  vpu_context_t [DECODES-1:0][VEC_INPUTS-1:0] dec_read_context;
  logic [DECODES-1:0][VEC_INPUTS-1:0][PASS_W-1:0] dec_read_pass;
  logic [DECODES-1:0] dec_fma_fire;
  vpu_src_t [DECODES-1:0] dec_fma_a;
  vpu_src_t [DECODES-1:0] dec_fma_b;
  vpu_src_t [DECODES-1:0] dec_fma_c;
  logic [DECODES-1:0] dec_fma_negate_c;
  logic [DECODES-1:0] dec_fma_tiny;
  vpu_context_t [DECODES-1:0] dec_fma_context;
  logic [DECODES-1:0] dec_divsqrt_fire;
  vpu_src_t [DECODES-1:0] dec_divsqrt_a;
  vpu_src_t [DECODES-1:0] dec_divsqrt_b;
  logic [DECODES-1:0] dec_divsqrt_sqrt;
  vpu_context_t [DECODES-1:0] dec_divsqrt_context;
  logic [DECODES-1:0] dec_minmax_max;
  logic [DECODES-1:0] dec_amax_fire;
  logic [DECODES-1:0][4:0] dec_amax_cols_m1;
  logic [DECODES-1:0][VPU_HOLDS-1:0] dec_hold_we;
  logic [DECODES-1:0][VPU_HOLDS-1:0][2:0] dec_hold_unit;
  logic [DECODES-1:0] dec_store_fire;
  logic [DECODES-1:0][2:0] dec_store_output;
  logic [DECODES-1:0][3:0] dec_store_hold;
  logic [DECODES-1:0][1:0] dec_store_group;
  logic [DECODES-1:0] dec_store_scale_push;
  vpu_context_t [DECODES-1:0] dec_store_context;
  logic [DECODES-1:0][PASS_W-1:0] dec_store_pass;

  for (genvar op = 0; op < DECODES; op++) begin : g_decode
    fnp_vpu_decode #(
        .OP    (vec_op_e'(op)),
        .PASSES(PASSES),
        .STAGES(STAGES),
        .SLOT_W(SLOT_W)
    ) u_decode (
        .i_tokens          (token_r),
        .i_passes          (token_pass),
        .o_read_en         (dec_read_en[op]),
        .o_read_slot       (dec_read_slot[op]),
        .o_read_context    (dec_read_context[op]),
        .o_read_pass       (dec_read_pass[op]),
        .o_fma_fire        (dec_fma_fire[op]),
        .o_fma_a           (dec_fma_a[op]),
        .o_fma_b           (dec_fma_b[op]),
        .o_fma_c           (dec_fma_c[op]),
        .o_fma_negate_c    (dec_fma_negate_c[op]),
        .o_fma_tiny        (dec_fma_tiny[op]),
        .o_fma_context     (dec_fma_context[op]),
        .o_divsqrt_fire    (dec_divsqrt_fire[op]),
        .o_divsqrt_a       (dec_divsqrt_a[op]),
        .o_divsqrt_b       (dec_divsqrt_b[op]),
        .o_divsqrt_sqrt    (dec_divsqrt_sqrt[op]),
        .o_divsqrt_context (dec_divsqrt_context[op]),
        .o_minmax_max      (dec_minmax_max[op]),
        .o_amax_fire       (dec_amax_fire[op]),
        .o_amax_cols_m1    (dec_amax_cols_m1[op]),
        .o_hold_we         (dec_hold_we[op]),
        .o_hold_unit       (dec_hold_unit[op]),
        .o_store_fire      (dec_store_fire[op]),
        .o_store_output    (dec_store_output[op]),
        .o_store_hold      (dec_store_hold[op]),
        .o_store_group     (dec_store_group[op]),
        .o_store_scale_push(dec_store_scale_push[op]),
        .o_store_context   (dec_store_context[op]),
        .o_store_pass      (dec_store_pass[op])
    );
  end

  logic fma_fire_nxt;
  vpu_src_t fma_a_nxt;
  vpu_src_t fma_b_nxt;
  vpu_src_t fma_c_nxt;
  logic fma_negate_nxt;
  logic fma_tiny_nxt;
  vpu_context_t fma_context_nxt;
  logic divsqrt_fire_nxt;
  vpu_src_t divsqrt_a_nxt;
  vpu_src_t divsqrt_b_nxt;
  logic divsqrt_sqrt_nxt;
  vpu_context_t divsqrt_context_nxt;
  logic minmax_max_nxt;
  logic amax_fire_nxt;
  logic [4:0] amax_cols_nxt;
  logic store_fire_nxt;
  logic [2:0] store_output_nxt;
  logic [3:0] store_hold_nxt;
  logic [1:0] store_group_nxt;
  logic store_push_nxt;
  vpu_context_t store_context_nxt;
  logic [VPU_HOLDS-1:0] hold_we_nxt;
  logic [VPU_HOLDS-1:0][2:0] hold_unit_nxt;
  logic [VEC_INPUTS-1:0] read_en_nxt;
  logic [VEC_INPUTS-1:0][SLOT_W-1:0] read_slot_nxt;
  vpu_context_t [VEC_INPUTS-1:0] read_context_nxt;
  logic [VEC_INPUTS-1:0][PASS_W-1:0] read_pass_nxt;
  logic [PASS_W-1:0] store_pass_nxt;

  always_comb begin
    fma_fire_nxt = 1'b0;
    fma_a_nxt = '0;
    fma_b_nxt = '0;
    fma_c_nxt = '0;
    fma_negate_nxt = 1'b0;
    fma_tiny_nxt = 1'b0;
    fma_context_nxt = '0;
    divsqrt_fire_nxt = 1'b0;
    divsqrt_a_nxt = '0;
    divsqrt_b_nxt = '0;
    divsqrt_sqrt_nxt = 1'b0;
    divsqrt_context_nxt = '0;
    minmax_max_nxt = 1'b0;
    amax_fire_nxt = 1'b0;
    amax_cols_nxt = '0;
    store_fire_nxt = 1'b0;
    store_output_nxt = '0;
    store_hold_nxt = '0;
    store_group_nxt = '0;
    store_push_nxt = 1'b0;
    store_context_nxt = '0;
    hold_we_nxt = '0;
    hold_unit_nxt = '0;
    read_en_nxt = '0;
    read_slot_nxt = '0;
    read_context_nxt = '0;
    read_pass_nxt = '0;
    store_pass_nxt = '0;
    for (int op = 0; op < DECODES; op++) begin
      fma_fire_nxt = fma_fire_nxt | dec_fma_fire[op];
      fma_a_nxt = fma_a_nxt | dec_fma_a[op];
      fma_b_nxt = fma_b_nxt | dec_fma_b[op];
      fma_c_nxt = fma_c_nxt | dec_fma_c[op];
      fma_negate_nxt = fma_negate_nxt | dec_fma_negate_c[op];
      fma_tiny_nxt = fma_tiny_nxt | dec_fma_tiny[op];
      fma_context_nxt = fma_context_nxt | dec_fma_context[op];
      divsqrt_fire_nxt = divsqrt_fire_nxt | dec_divsqrt_fire[op];
      divsqrt_a_nxt = divsqrt_a_nxt | dec_divsqrt_a[op];
      divsqrt_b_nxt = divsqrt_b_nxt | dec_divsqrt_b[op];
      divsqrt_sqrt_nxt = divsqrt_sqrt_nxt | dec_divsqrt_sqrt[op];
      divsqrt_context_nxt = divsqrt_context_nxt | dec_divsqrt_context[op];
      minmax_max_nxt = minmax_max_nxt | dec_minmax_max[op];
      amax_fire_nxt = amax_fire_nxt | dec_amax_fire[op];
      amax_cols_nxt = amax_cols_nxt | dec_amax_cols_m1[op];
      store_fire_nxt = store_fire_nxt | dec_store_fire[op];
      store_output_nxt = store_output_nxt | dec_store_output[op];
      store_hold_nxt = store_hold_nxt | dec_store_hold[op];
      store_group_nxt = store_group_nxt | dec_store_group[op];
      store_push_nxt = store_push_nxt | dec_store_scale_push[op];
      store_context_nxt = store_context_nxt | dec_store_context[op];
      hold_we_nxt = hold_we_nxt | dec_hold_we[op];
      hold_unit_nxt = hold_unit_nxt | dec_hold_unit[op];
      read_en_nxt = read_en_nxt | dec_read_en[op];
      read_slot_nxt = read_slot_nxt | dec_read_slot[op];
      read_context_nxt = read_context_nxt | dec_read_context[op];
      read_pass_nxt = read_pass_nxt | dec_read_pass[op];
      store_pass_nxt = store_pass_nxt | dec_store_pass[op];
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
    o_fma_context <= fma_context_nxt;
    o_divsqrt_a <= divsqrt_a_nxt;
    o_divsqrt_b <= divsqrt_b_nxt;
    o_divsqrt_sqrt <= divsqrt_sqrt_nxt;
    o_divsqrt_context <= divsqrt_context_nxt;
    o_minmax_max <= minmax_max_nxt;
    o_amax_cols_m1 <= amax_cols_nxt;
    o_store_output <= store_output_nxt;
    o_store_hold <= store_hold_nxt;
    o_store_group <= store_group_nxt;
    o_store_scale_push <= store_push_nxt;
    o_store_context <= store_context_nxt;
    o_read_slot <= read_slot_nxt;
    o_read_context <= read_context_nxt;
    for (int hold = 0; hold < VPU_HOLDS; hold++) begin
      o_hold_unit[hold] <= vpu_unit_e'(hold_unit_nxt[hold]);
    end
  end

  if (PASSES > 1) begin : g_pass_controls
    always_ff @(posedge i_clk) begin
      o_read_pass  <= read_pass_nxt;
      o_store_pass <= store_pass_nxt;
    end
  end else begin : g_one_pass_controls
    logic unused_passes;
    assign unused_passes = ^{read_pass_nxt, store_pass_nxt};
    assign o_read_pass   = '0;
    assign o_store_pass  = '0;
  end

`ifndef SYNTHESIS
  // Checks
  int fma_fires;
  int divsqrt_fires;
  int amax_fires;
  int store_fires;
  int reads[VEC_INPUTS];
  int captures[VPU_HOLDS];

  always_comb begin
    fma_fires = 0;
    divsqrt_fires = 0;
    amax_fires = 0;
    store_fires = 0;
    for (int operand = 0; operand < VEC_INPUTS; operand++) reads[operand] = 0;
    for (int hold = 0; hold < VPU_HOLDS; hold++) captures[hold] = 0;
    for (int op = 0; op < DECODES; op++) begin
      fma_fires += int'(dec_fma_fire[op]);
      divsqrt_fires += int'(dec_divsqrt_fire[op]);
      amax_fires += int'(dec_amax_fire[op]);
      store_fires += int'(dec_store_fire[op]);
      for (int operand = 0; operand < VEC_INPUTS; operand++) begin
        reads[operand] += int'(dec_read_en[op][operand]);
      end
      for (int hold = 0; hold < VPU_HOLDS; hold++) captures[hold] += int'(dec_hold_we[op][hold]);
    end
  end

  a_one_fma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fma_fires <= 1)
  else $error("fnp_vpu_sched: %0d FMA actions in one cycle", fma_fires);

  a_one_divsqrt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) divsqrt_fires <= 1)
  else $error("fnp_vpu_sched: %0d divider actions in one cycle", divsqrt_fires);

  a_one_amax :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) amax_fires <= 1)
  else $error("fnp_vpu_sched: %0d group maximum actions in one cycle", amax_fires);

  a_one_store :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store_fires <= 1)
  else $error("fnp_vpu_sched: %0d store actions in one cycle", store_fires);

  for (genvar operand = 0; operand < VEC_INPUTS; operand++) begin : g_read_checks
    a_one_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reads[operand] <= 1)
    else
      $error("fnp_vpu_sched: %0d reads of input buffer %0d in one cycle", reads[operand], operand);
  end

  for (genvar hold = 0; hold < VPU_HOLDS; hold++) begin : g_hold_checks
    a_one_capture :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) captures[hold] <= 1)
    else
      $error(
          "fnp_vpu_sched: %0d captures into result register %0d in one cycle", captures[hold], hold
      );
  end

  a_enter_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enter |-> !collide && i_loaded)
  else $error("fnp_vpu_sched: beat entered onto a booked resource");

  a_loaded_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_loaded |-> order_valid_r[0])
  else $error("fnp_vpu_sched: loaded beat of a command the walker did not start");

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_walk_start |-> !order_valid_r[VPU_CONTEXTS-1] || order_pop)
  else $error("fnp_vpu_sched: walk order full when a command started");

  a_order_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (order_valid_r & (order_valid_r + 1'b1)) == '0)
  else $error("fnp_vpu_sched: walk order has a gap");

  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(i_store_count) + int'(reserved_r) + int'(need_r) <= STORE_SLOTS)
  else $error("fnp_vpu_sched: store buffer overbooked");

  a_need_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(need) <= NEED_MAX)
  else $error("fnp_vpu_sched: beat needs %0d records, more than the room check allows", need);

  a_push_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_store_push |-> reserved_r != '0)
  else $error("fnp_vpu_sched: store record without a reservation");

  a_pass_of_loaded_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pass_issue |-> order_valid_r[0] && i_loaded)
  else $error("fnp_vpu_sched: pass of a beat that is no longer at the head");
`endif

endmodule
