// Vector unit: up to eight VECTOR commands on LANES FP32 lanes
//
// Each command takes a context that holds its scalars, formats and output
// walkers until it reports done, in the order the commands came. The load
// side walks one command at a time in beats of up to 32 columns, keeping to
// the operation it walked last where that pays and otherwise taking the
// oldest waiting command. The schedule lets each loaded beat into the lanes
// in walk order once its program's resources are free, and the store side
// gathers, packs and writes the output beats. Abort drops everything except
// the count of accesses the port still owes.
module fnp_vpu
  import fnp_pkg::*;
  import fnp_vpu_program_pkg::OPS;
  import fnp_vpu_program_pkg::PASS_W;
  import fnp_vpu_program_pkg::build_keeps_unit_busy;
  import fnp_vpu_program_pkg::build_longer;
#(
    parameter int LANES = VPU_LANES_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // Vector queue
    input  logic     i_cmd_valid,
    input  vpu_cmd_t i_cmd,
    output logic     o_cmd_ready,

    // Completion
    output logic    o_done,
    output sb_tag_t o_done_tag,
    output logic    o_nan,
    output sb_tag_t o_nan_tag,

    // Unified-memory port
    output logic                                             o_vp_valid,
    output logic                                             o_vp_write,
    output umem_addr_t [VPU_PORT_WORDS-1:0]                  o_vp_addr,
    output logic       [VPU_PORT_WORDS-1:0]                  o_vp_en,
    output logic       [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] o_vp_data,
    input  logic                                             i_vp_ready,
    input  logic                                             i_vp_data_valid,
    input  logic       [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_vp_data,
    input  logic                                             i_vp_done,

    input  logic i_abort,
    output logic o_idle
);

  localparam int PASSES = VPU_LANES_MAX / LANES;
  localparam int SLOT_W = $clog2(VPU_SLOTS);
  localparam int STORE_COUNT_W = $clog2(VPU_STORE_SLOTS + 1);
  localparam int BEAT_W = UMEM_WORD_W * VPU_PORT_WORDS;
  localparam int OUTSTANDING_W = 8;
  localparam int RECORDS_W = STORE_COUNT_W + 1;

  // A read that has waited behind this many writes in a row goes next, which
  // bounds its wait while the store buffer drains
  localparam int READ_TURN = 4;

  localparam logic [FP32_W-1:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [FP32_W-1:0] FP32_NEG_ZERO = 32'h8000_0000;
  localparam logic [FP32_W-1:0] FP32_2_POW_64 = 32'h5F80_0000;
  localparam logic [FP32_W-1:0] FP32_127 = 32'h42FE_0000;
  localparam logic [FP32_W-1:0] FP32_127_SMALL = 32'h22FE_0000;

  // Command contexts, taken and reported in ring order
  logic start;
  logic finish;
  vpu_context_t take_r;
  vpu_context_t done_r;
  logic [VPU_CONTEXTS-1:0] held_r;
  logic [VPU_CONTEXTS-1:0] load_wait_r;
  logic [VPU_CONTEXTS-1:0] load_wait_nxt;
  logic [VPU_CONTEXTS-1:0] entered_last_r;
  logic [VPU_CONTEXTS-1:0] nan_r;
  logic [VPU_CONTEXTS-1:0] acking_r;
  logic [VPU_CONTEXTS-1:0][OUTSTANDING_W-1:0] acks_left_r;
  logic [VPU_CONTEXTS-1:0][RECORDS_W-1:0] records_r;
  vec_op_e [VPU_CONTEXTS-1:0] op_r;
  sb_tag_t [VPU_CONTEXTS-1:0] tag_r;
  logic [VPU_CONTEXTS-1:0][VEC_PARAMS-1:0][FP32_W-1:0] param_r;
  prec_e [VPU_CONTEXTS-1:0][VEC_INPUTS-1:0] read_fmt_r;
  logic [VPU_CONTEXTS-1:0][VEC_DIM_W-1:0] rows_r;
  logic [VPU_CONTEXTS-1:0][VEC_DIM_W-1:0] cols_r;
  vec_operand_t [VPU_CONTEXTS-1:0][VEC_INPUTS-1:0] inputs_r;
  sb_tag_t done_tag_r;

  // Port
  vpu_context_t req_context;
  logic accept;
  logic write_accept;
  logic [OUTSTANDING_W-1:0] reads_out_r;
  logic [OUTSTANDING_W-1:0] writes_out_r;
  logic [OUTSTANDING_W-1:0] writes_out_nxt;
  logic port_clear;

  // Load side
  vpu_context_t pick_r;
  logic pick_valid_r;
  logic walk_taken;
  vec_op_e last_op_r;
  logic last_op_valid_r;
  logic load_start;
  logic load_ready;
  logic read_valid;
  umem_addr_t read_addr;
  logic [VPU_PORT_WORDS-1:0] read_en;
  logic read_take;
  logic [VEC_INPUTS-1:0] buffer_we;
  logic [SLOT_W-1:0] buffer_slot;
  logic [VEC_INPUTS-1:0][BEAT_W-1:0] buffer_data;
  logic loaded;
  logic [SLOT_W-1:0] enter_slot;
  logic [4:0] enter_cols_m1;
  logic [1:0] enter_group;
  logic enter_row_last;
  logic enter_last;
  logic enter;
  vpu_context_t enter_context;
  logic [1:0] enter_records;
  logic [VPU_SLOTS-1:0] free_mask;

  // Schedule
  logic [VEC_INPUTS-1:0] read_buffer;
  logic [VEC_INPUTS-1:0][SLOT_W-1:0] read_slot;
  vpu_context_t [VEC_INPUTS-1:0] read_context;
  logic [VEC_INPUTS-1:0][PASS_W-1:0] read_pass;
  prec_e [VEC_INPUTS-1:0] read_fmt;
  logic fma_fire;
  vpu_src_t fma_a;
  vpu_src_t fma_b;
  vpu_src_t fma_c;
  logic fma_negate_c;
  logic fma_tiny;
  vpu_context_t fma_context;
  logic divsqrt_fire;
  vpu_src_t divsqrt_a;
  vpu_src_t divsqrt_b;
  logic divsqrt_sqrt;
  vpu_context_t divsqrt_context;
  logic minmax_max;
  logic amax_fire;
  logic [4:0] amax_cols_m1;
  logic [VPU_HOLDS-1:0] hold_we;
  vpu_unit_e [VPU_HOLDS-1:0] hold_unit;
  logic store_fire;
  logic [2:0] store_output;
  logic [3:0] store_hold;
  logic [1:0] store_group;
  logic store_scale_push;
  vpu_context_t store_context;
  logic [PASS_W-1:0] store_pass;

  // Datapath
  logic [VEC_INPUTS-1:0][LANES-1:0][FP32_W-1:0] input_lanes;
  logic [VPU_LANES_MAX-1:0][FP32_W-1:0] beat_x;
  logic [LANES-1:0][VPU_HOLDS-1:0][FP32_W-1:0] holds;
  logic [FP32_W-1:0] amax;
  logic tiny;
  logic [2:0][FP32_W-1:0] fma_scalar;
  logic [1:0][FP32_W-1:0] divsqrt_scalar;

  // Store side
  logic [STORE_COUNT_W-1:0] store_count;
  logic store_push;
  logic store_nan;
  vpu_context_t store_nan_context;
  logic head_valid;
  vpu_context_t head_context;
  umem_addr_t head_addr;
  logic [VPU_PORT_WORDS-1:0] head_en;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] head_data;
  logic head_take;

  // The command index stays with the sequencer, which maps tags back to it
  logic unused_index;
  assign unused_index = ^i_cmd.index;

  // Command acceptance. With no command held the port must also be clear, so
  // that nothing an abort left behind meets the next command.
  assign port_clear = !o_vp_valid && reads_out_r == '0 && writes_out_r == '0;
  assign o_cmd_ready = !held_r[take_r] && !i_abort && (held_r != '0 || port_clear);
  assign start = i_cmd_valid && o_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      take_r <= '0;
      done_r <= '0;
    end else begin
      if (start) take_r <= take_r + VPU_CONTEXT_W'(1);
      if (finish) done_r <= done_r + VPU_CONTEXT_W'(1);
    end
  end

  always_comb begin
    load_wait_nxt = load_wait_r;
    if (walk_taken) load_wait_nxt[pick_r] = 1'b0;
    if (start) load_wait_nxt[take_r] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < VPU_CONTEXTS; entry++) begin
      if (!i_rst_n || i_abort) begin
        held_r[entry] <= 1'b0;
        load_wait_r[entry] <= 1'b0;
      end else begin
        if (start && int'(take_r) == entry) held_r[entry] <= 1'b1;
        if (finish && int'(done_r) == entry) held_r[entry] <= 1'b0;
        load_wait_r[entry] <= load_wait_nxt[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < VPU_CONTEXTS; entry++) begin
      if (!i_rst_n) begin
        op_r[entry] <= VOP_COPY;
        param_r[entry] <= '0;
        read_fmt_r[entry] <= '0;
        tag_r[entry] <= '0;
        rows_r[entry] <= '0;
        cols_r[entry] <= '0;
        inputs_r[entry] <= '0;
      end else if (start && int'(take_r) == entry) begin
        op_r[entry] <= i_cmd.op;
        param_r[entry] <= i_cmd.param;
        tag_r[entry] <= i_cmd.tag;
        rows_r[entry] <= i_cmd.rows;
        cols_r[entry] <= i_cmd.cols;
        inputs_r[entry] <= i_cmd.operand[VEC_INPUTS-1:0];
        for (int operand = 0; operand < VEC_INPUTS; operand++) begin
          read_fmt_r[entry][operand] <= i_cmd.operand[operand].fmt;
        end
        // The load side fills Y of DEQUANT with FP32 scales and U of QUANT with X
        if (i_cmd.op == VOP_DEQUANT) read_fmt_r[entry][VOPND_Y] <= PREC_FP32;
        if (i_cmd.op == VOP_QUANT) read_fmt_r[entry][VOPND_U] <= i_cmd.operand[VOPND_X].fmt;
      end
    end
  end

  // Walk order
  //
  // The next command to walk is picked a cycle ahead from the state of the
  // next cycle, so that the load side's command registers load from a flop.
  // A context that finishes has been walked, so ring order from done_r stays
  // right for the cycle after it. Abort reaches the pick only through the
  // take, and it clears every register the pick feeds.
  localparam logic [OPS-1:0] KEEPS_UNIT_BUSY = build_keeps_unit_busy(PASSES);
  localparam logic [OPS-1:0][OPS-1:0] LONGER = build_longer(PASSES);

  logic [VPU_CONTEXTS-1:0] same_op_nxt;
  logic [VPU_CONTEXTS-1:0] longer_nxt;
  vec_op_e last_op_nxt;
  logic last_op_valid_nxt;
  vpu_context_t oldest_waiting;
  vpu_context_t oldest_same;
  logic any_waiting;
  logic any_same;
  logic passed_longer;

  assign walk_taken = pick_valid_r && load_ready;
  assign last_op_nxt = walk_taken ? op_r[pick_r] : last_op_r;
  // No operation has been walked last until the first walk after reset or abort
  assign last_op_valid_nxt = walk_taken || last_op_valid_r;

  always_comb begin
    for (int entry = 0; entry < VPU_CONTEXTS; entry++) begin
      if (start && int'(take_r) == entry) begin
        same_op_nxt[entry] = i_cmd.op == last_op_nxt;
        longer_nxt[entry]  = LONGER[i_cmd.op][last_op_nxt];
      end else begin
        same_op_nxt[entry] = op_r[entry] == last_op_nxt;
        longer_nxt[entry]  = LONGER[op_r[entry]][last_op_nxt];
      end
    end
  end

  // Oldest waiting, and oldest of the last operation
  always_comb begin
    oldest_waiting = done_r;
    oldest_same = done_r;
    any_waiting = 1'b0;
    any_same = 1'b0;
    passed_longer = 1'b0;
    for (int age = 0; age < VPU_CONTEXTS; age++) begin
      vpu_context_t entry;
      entry = done_r + VPU_CONTEXT_W'(age);
      if (load_wait_nxt[entry]) begin
        if (!any_waiting) oldest_waiting = entry;
        any_waiting = 1'b1;
        if (same_op_nxt[entry] && !any_same && !passed_longer) begin
          oldest_same = entry;
          any_same = 1'b1;
        end
        if (longer_nxt[entry]) passed_longer = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pick_r <= '0;
      pick_valid_r <= 1'b0;
      last_op_r <= VOP_COPY;
      last_op_valid_r <= 1'b0;
    end else begin
      pick_r <= (any_same && last_op_valid_nxt && KEEPS_UNIT_BUSY[last_op_nxt])
          ? oldest_same : oldest_waiting;
      pick_valid_r <= any_waiting;
      last_op_r <= last_op_nxt;
      last_op_valid_r <= last_op_valid_nxt;
    end
  end

  // The load side walks one command at a time
  assign load_start = walk_taken && !i_abort;

  // Completion. A context has stored everything once its last beat has
  // entered and the port has taken all its records. It then notes the write
  // acknowledgements still owed, which come in write order, and is done when
  // they are in. Contexts report in the order they were taken.
  assign writes_out_nxt = writes_out_r + OUTSTANDING_W'(write_accept) - OUTSTANDING_W'(i_vp_done);

  // An entered beat is counted a cycle later, to keep the entry decision off
  // the count's adders. Its records reach the port many stages later.
  logic entered_r;
  logic entered_final_r;
  vpu_context_t entered_context_r;
  logic [1:0] entered_records_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      entered_r <= 1'b0;
    end else begin
      entered_r <= enter;
    end
  end

  always_ff @(posedge i_clk) begin
    entered_final_r   <= enter_last;
    entered_context_r <= enter_context;
    entered_records_r <= enter_records;
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < VPU_CONTEXTS; entry++) begin
      if (!i_rst_n || i_abort) begin
        entered_last_r[entry] <= 1'b0;
        records_r[entry] <= '0;
        acking_r[entry] <= 1'b0;
        acks_left_r[entry] <= '0;
      end else if (start && int'(take_r) == entry) begin
        entered_last_r[entry] <= 1'b0;
        records_r[entry] <= '0;
        acking_r[entry] <= 1'b0;
      end else begin
        if (entered_r && entered_final_r && int'(entered_context_r) == entry) begin
          entered_last_r[entry] <= 1'b1;
        end
        records_r[entry] <= records_r[entry]
            + RECORDS_W'((entered_r && int'(entered_context_r) == entry) ? entered_records_r : 2'd0)
            - RECORDS_W'(write_accept && int'(req_context) == entry);
        if (acking_r[entry]) begin
          acks_left_r[entry] <= acks_left_r[entry]
              - OUTSTANDING_W'(i_vp_done && acks_left_r[entry] != '0);
        end else if (held_r[entry] && entered_last_r[entry] && records_r[entry] == '0) begin
          acking_r[entry] <= 1'b1;
          acks_left_r[entry] <= writes_out_nxt;
        end
        if (finish && int'(done_r) == entry) acking_r[entry] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < VPU_CONTEXTS; entry++) begin
      if (!i_rst_n || (start && int'(take_r) == entry)) begin
        nan_r[entry] <= 1'b0;
      end else if (store_nan && int'(store_nan_context) == entry) begin
        nan_r[entry] <= 1'b1;
      end
    end
  end

  assign finish = held_r[done_r] && acking_r[done_r] && acks_left_r[done_r] == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
      o_nan  <= 1'b0;
    end else begin
      o_done <= finish && !i_abort;
      o_nan  <= finish && !i_abort && nan_r[done_r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (finish) done_tag_r <= tag_r[done_r];
  end

  assign o_done_tag = done_tag_r;
  assign o_nan_tag  = done_tag_r;

  // Port request register, writes first
  fnp_vpu_port #(
      .READ_TURN(READ_TURN)
  ) u_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_head_valid  (head_valid),
      .i_head_context(head_context),
      .i_head_addr   (head_addr),
      .i_head_en     (head_en),
      .i_head_data   (head_data),
      .o_head_take   (head_take),
      .i_read_valid  (read_valid),
      .i_read_addr   (read_addr),
      .i_read_en     (read_en),
      .o_read_take   (read_take),
      .o_vp_valid    (o_vp_valid),
      .o_vp_write    (o_vp_write),
      .o_vp_context  (req_context),
      .o_vp_addr     (o_vp_addr),
      .o_vp_en       (o_vp_en),
      .o_vp_data     (o_vp_data),
      .i_vp_ready    (i_vp_ready)
  );

  assign accept = o_vp_valid && i_vp_ready;
  assign write_accept = accept && o_vp_write;

  // Accesses the port still owes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_out_r  <= '0;
      writes_out_r <= '0;
    end else begin
      reads_out_r  <= reads_out_r + OUTSTANDING_W'(accept && !o_vp_write)
          - OUTSTANDING_W'(i_vp_data_valid);
      writes_out_r <= writes_out_nxt;
    end
  end

  assign o_idle = held_r == '0 && port_clear;

  // Load side
  fnp_vpu_load u_load (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_abort),
      .i_start         (load_start),
      .i_op            (op_r[pick_r]),
      .i_rows          (rows_r[pick_r]),
      .i_cols          (cols_r[pick_r]),
      .i_operand       (inputs_r[pick_r]),
      .o_read_valid    (read_valid),
      .o_read_addr     (read_addr),
      .o_read_en       (read_en),
      .i_read_take     (read_take),
      .i_data_valid    (i_vp_data_valid),
      .i_data          (i_vp_data),
      .o_buffer_we     (buffer_we),
      .o_buffer_slot   (buffer_slot),
      .o_buffer_data   (buffer_data),
      .o_loaded        (loaded),
      .o_enter_slot    (enter_slot),
      .o_enter_cols_m1 (enter_cols_m1),
      .o_enter_group   (enter_group),
      .o_enter_row_last(enter_row_last),
      .o_enter_last    (enter_last),
      .i_enter         (enter),
      .i_free_mask     (free_mask),
      .o_start_ready   (load_ready)
  );

  fnp_vpu_inbuf #(
      .LANES(LANES)
  ) u_inbuf (
      .i_clk   (i_clk),
      .i_we    (buffer_we),
      .i_wslot (buffer_slot),
      .i_wdata (buffer_data),
      .i_re    (read_buffer),
      .i_rslot (read_slot),
      .i_fmt   (read_fmt),
      .i_pass  (read_pass),
      .o_lanes (input_lanes),
      .o_beat_x(beat_x)
  );

  for (genvar operand = 0; operand < VEC_INPUTS; operand++) begin : g_read_fmt
    assign read_fmt[operand] = read_fmt_r[read_context[operand]][operand];
  end

  // Schedule
  fnp_vpu_sched #(
      .PASSES(PASSES)
  ) u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_abort),
      .i_walk_start      (load_start),
      .i_walk_context    (pick_r),
      .i_walk_op         (op_r[pick_r]),
      .i_loaded          (loaded),
      .i_enter_slot      (enter_slot),
      .i_enter_cols_m1   (enter_cols_m1),
      .i_enter_group     (enter_group),
      .i_enter_row_last  (enter_row_last),
      .i_enter_last      (enter_last),
      .o_enter           (enter),
      .o_enter_context   (enter_context),
      .o_enter_records   (enter_records),
      .o_free_mask       (free_mask),
      .i_store_count     (store_count),
      .i_store_push      (store_push),
      .o_read_en         (read_buffer),
      .o_read_slot       (read_slot),
      .o_read_context    (read_context),
      .o_read_pass       (read_pass),
      .o_fma_fire        (fma_fire),
      .o_fma_a           (fma_a),
      .o_fma_b           (fma_b),
      .o_fma_c           (fma_c),
      .o_fma_negate_c    (fma_negate_c),
      .o_fma_tiny        (fma_tiny),
      .o_fma_context     (fma_context),
      .o_divsqrt_fire    (divsqrt_fire),
      .o_divsqrt_a       (divsqrt_a),
      .o_divsqrt_b       (divsqrt_b),
      .o_divsqrt_sqrt    (divsqrt_sqrt),
      .o_divsqrt_context (divsqrt_context),
      .o_minmax_max      (minmax_max),
      .o_amax_fire       (amax_fire),
      .o_amax_cols_m1    (amax_cols_m1),
      .i_tiny            (tiny),
      .o_hold_we         (hold_we),
      .o_hold_unit       (hold_unit),
      .o_store_fire      (store_fire),
      .o_store_output    (store_output),
      .o_store_hold      (store_hold),
      .o_store_group     (store_group),
      .o_store_scale_push(store_scale_push),
      .o_store_context   (store_context),
      .o_store_pass      (store_pass)
  );


  // Values shared by every lane
  function automatic logic [FP32_W-1:0] scalar_value(
      input logic [3:0] index, input logic [VEC_PARAMS-1:0][FP32_W-1:0] params,
      input logic [FP32_W-1:0] maximum, input logic small_token, input logic small_now);
    logic [FP32_W-1:0] result;
    result = FP32_NEG_ZERO;
    if (int'(index) < VEC_PARAMS) begin
      result = params[index[2:0]];
    end else begin
      case (index)
        VSCALAR_ONE: result = FP32_ONE;
        VSCALAR_QUANT_SCALE: result = small_token ? FP32_2_POW_64 : FP32_ONE;
        VSCALAR_QUANT_NUM: result = small_now ? FP32_127_SMALL : FP32_127;
        VSCALAR_127: result = FP32_127;
        VSCALAR_AMAX: result = maximum;
        default: result = FP32_NEG_ZERO;
      endcase
    end
    return result;
  endfunction

  logic [VEC_PARAMS-1:0][FP32_W-1:0] fma_params;
  logic [VEC_PARAMS-1:0][FP32_W-1:0] divsqrt_params;

  assign fma_params = param_r[fma_context];
  assign divsqrt_params = param_r[divsqrt_context];
  assign fma_scalar[0] = scalar_value(fma_a.index, fma_params, amax, fma_tiny, tiny);
  assign fma_scalar[1] = scalar_value(fma_b.index, fma_params, amax, fma_tiny, tiny);
  assign fma_scalar[2] = scalar_value(fma_c.index, fma_params, amax, fma_tiny, tiny);
  assign divsqrt_scalar[0] = scalar_value(divsqrt_a.index, divsqrt_params, amax, fma_tiny, tiny);
  assign divsqrt_scalar[1] = scalar_value(divsqrt_b.index, divsqrt_params, amax, fma_tiny, tiny);

  // The group maximum spans the whole beat in every pass
  fnp_vpu_amax #(
      .LANES(VPU_LANES_MAX)
  ) u_amax (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_fire   (amax_fire),
      .i_cols_m1(amax_cols_m1),
      .i_lanes  (beat_x),
      .o_amax   (amax),
      .o_tiny   (tiny)
  );

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [VEC_INPUTS-1:0][FP32_W-1:0] lane_inputs;

    for (genvar operand = 0; operand < VEC_INPUTS; operand++) begin : g_input
      assign lane_inputs[operand] = input_lanes[operand][lane];
    end

    fnp_vpu_lane u_lane (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_inputs        (lane_inputs),
        .i_fma_fire      (fma_fire),
        .i_fma_a         (fma_a),
        .i_fma_b         (fma_b),
        .i_fma_c         (fma_c),
        .i_fma_negate_c  (fma_negate_c),
        .i_fma_scalar    (fma_scalar),
        .i_divsqrt_fire  (divsqrt_fire),
        .i_divsqrt_a     (divsqrt_a),
        .i_divsqrt_b     (divsqrt_b),
        .i_divsqrt_sqrt  (divsqrt_sqrt),
        .i_divsqrt_scalar(divsqrt_scalar),
        .i_minmax_max    (minmax_max),
        .i_hold_we       (hold_we),
        .i_hold_unit     (hold_unit),
        .o_hold          (holds[lane])
    );
  end

  // Store side
  fnp_vpu_store #(
      .LANES(LANES)
  ) u_store (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_abort),
      .i_start        (start),
      .i_start_context(take_r),
      .i_quant        (i_cmd.op == VOP_QUANT),
      .i_cols         (i_cmd.cols),
      .i_operand      (i_cmd.operand[VEC_OPERANDS-1:VEC_INPUTS]),
      .i_fire         (store_fire),
      .i_fire_context (store_context),
      .i_output       (store_output),
      .i_hold         (store_hold),
      .i_group        (store_group),
      .i_scale_push   (store_scale_push),
      .i_pass         (store_pass),
      .i_holds        (holds),
      .o_count        (store_count),
      .o_push         (store_push),
      .o_nan          (store_nan),
      .o_nan_context  (store_nan_context),
      .o_head_valid   (head_valid),
      .o_head_context (head_context),
      .o_head_addr    (head_addr),
      .o_head_en      (head_en),
      .o_head_data    (head_data),
      .i_head_take    (head_take)
  );

  // Lane counts other than these would leave columns out or wrap the pass
  // index, and synthesis sees only this check
  if (LANES != 8 && LANES != 16 && LANES != 32) begin : g_bad_lanes
    $error("fnp_vpu: LANES is %0d, and must be 8, 16 or 32", LANES);
  end

`ifndef SYNTHESIS
  // Checks
  //
  // A reset of one cycle has ended by the time the properties sample, so the
  // ones that span cycles also wait out the first cycle after a reset
  logic started_r;

  always_ff @(posedge i_clk) begin
    started_r <= i_rst_n;
  end

  initial begin
    if (LANES != 8 && LANES != 16 && LANES != 32) begin
      $fatal(1, "fnp_vpu: LANES is %0d, and must be 8, 16 or 32", LANES);
    end
  end

  a_cmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_cmd_valid, i_abort, i_vp_ready, i_vp_data_valid, i_vp_done}
  ))
  else $error("fnp_vpu: unknown handshake input");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r)
      o_vp_valid && !i_vp_ready |=> o_vp_valid && $stable(
      {o_vp_write, o_vp_addr, o_vp_en, o_vp_data}
  ))
  else $error("fnp_vpu: port request dropped or changed before it was taken");

  a_no_request_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r)
      i_abort && !(o_vp_valid && !i_vp_ready) |=> !o_vp_valid)
  else $error("fnp_vpu: new port request during abort");

  a_data_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vp_data_valid |-> reads_out_r != '0)
  else $error("fnp_vpu: read data with no read outstanding");

  a_done_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vp_done |-> writes_out_r != '0)
  else $error("fnp_vpu: write done with no write outstanding");

  a_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !held_r[take_r])
  else $error("fnp_vpu: command taken into a context that holds one");

  a_records_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_accept && !i_abort |-> records_r[req_context] != '0)
  else $error("fnp_vpu: write of a context with no record reserved");

  // Walk order, against the rule taken from the current state. Program
  // lengths are compared here, not through LONGER.
  function automatic logic [OPS-1:0][7:0] program_lengths();
    logic [OPS-1:0][7:0] result;
    for (int op = 0; op < OPS; op++) begin
      result[op] = 8'(fnp_vpu_program_pkg::beat_length(vec_op_e'(op), PASSES));
    end
    return result;
  endfunction

  localparam logic [OPS-1:0][7:0] PROGRAM_LENGTHS = program_lengths();

  vpu_context_t rule_pick;
  vec_op_e walked_op;
  bit walked_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      walked_op  <= VOP_COPY;
      walked_any <= 1'b0;
    end else if (load_start) begin
      walked_op  <= op_r[pick_r];
      walked_any <= 1'b1;
    end
  end

  always_comb begin
    vpu_context_t entry;
    vpu_context_t first_waiting;
    vpu_context_t first_same;
    bit have_waiting;
    bit have_same;
    bit have_longer;
    first_waiting = done_r;
    first_same = done_r;
    have_waiting = 1'b0;
    have_same = 1'b0;
    have_longer = 1'b0;
    for (int age = 0; age < VPU_CONTEXTS; age++) begin
      entry = done_r + VPU_CONTEXT_W'(age);
      if (load_wait_r[entry] && !have_waiting) begin
        first_waiting = entry;
        have_waiting  = 1'b1;
      end
      if (load_wait_r[entry] && op_r[entry] == walked_op && !have_same && !have_longer) begin
        first_same = entry;
        have_same  = 1'b1;
      end
      if (load_wait_r[entry] && PROGRAM_LENGTHS[op_r[entry]] > PROGRAM_LENGTHS[walked_op]) begin
        have_longer = 1'b1;
      end
    end
    if (walked_any && have_same && KEEPS_UNIT_BUSY[walked_op]) begin
      rule_pick = first_same;
    end else begin
      rule_pick = first_waiting;
    end
  end

  a_pick_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_valid_r == (load_wait_r != '0))
  else
    $error(
        "fnp_vpu: walker pick valid %0d with waiting %b",
        $sampled(
            pick_valid_r
        ),
        $sampled(
            load_wait_r
        )
    );

  a_walk_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_start |-> load_wait_r[pick_r])
  else $error("fnp_vpu: walker started context %0d, which was not waiting", $sampled(pick_r));

  // A waiting command is passed over only for newer ones, and no context
  // taken after it is freed before it reports, so at most once for each of
  // the other contexts
  int passed[VPU_CONTEXTS];

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < VPU_CONTEXTS; entry++) begin
      if (!i_rst_n || i_abort || (start && int'(take_r) == entry)) begin
        passed[entry] <= 0;
      end else if (load_start && load_wait_r[entry] && vpu_context_t'(pick_r - done_r)
                   > vpu_context_t'(VPU_CONTEXT_W'(entry) - done_r)) begin
        passed[entry] <= passed[entry] + 1;
      end
    end
  end

  a_walk_passed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_start |-> passed[pick_r] < VPU_CONTEXTS)
  else
    $error(
        "fnp_vpu: context %0d passed over %0d times", $sampled(pick_r), $sampled(passed[pick_r])
    );

  // Only a walked command reports, which the walk proof assumes
  a_finish_walked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> !load_wait_r[done_r])
  else $error("fnp_vpu: context %0d reported before it was walked", $sampled(done_r));

  a_walk_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_start |-> pick_r == rule_pick)
  else
    $error(
        "fnp_vpu: walker started context %0d, the rule picks %0d",
        $sampled(
            pick_r
        ),
        $sampled(
            rule_pick
        )
    );

  // Beats enter in walk order: each entered beat belongs to the oldest
  // walked command whose last beat has not entered
  int walks;
  int commands_entered;
  int walk_index[VPU_CONTEXTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      walks <= 0;
      commands_entered <= 0;
    end else begin
      if (load_start) begin
        walk_index[pick_r] <= walks;
        walks <= walks + 1;
      end
      if (enter && enter_last) commands_entered <= commands_entered + 1;
    end
  end

  a_enter_walk_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      enter |-> held_r[enter_context] && !load_wait_r[enter_context]
      && walk_index[enter_context] == commands_entered)
  else
    $error(
        "fnp_vpu: beat of context %0d entered out of walk order (walk %0d, next to enter %0d)",
        enter_context,
        walk_index[enter_context],
        commands_entered
    );

`endif

endmodule
