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
  import fnp_vpu_program_pkg::*;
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

  // Programs and their checks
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
