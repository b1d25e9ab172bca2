// Vector unit: one VECTOR at a time on 32 FP32 lanes
//
// The load side walks the command in beats of up to 32 columns and reads the
// input beats through the vector port, the schedule lets each loaded beat
// into the lanes on its operation's grid and fires the program's actions as
// the beat moves down its token pipeline, and the store side packs and writes
// the output beats. All three run at once, and the port takes a write
// whenever the store buffer has one and a read otherwise. Abort drops
// everything except the count of accesses the port still owes.
module fnp_vpu
  import fnp_pkg::*;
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

  localparam int SLOT_W = $clog2(VPU_SLOTS);
  localparam int STORE_COUNT_W = $clog2(VPU_STORE_SLOTS + 1);
  localparam int BEAT_W = UMEM_WORD_W * VPU_PORT_WORDS;
  localparam int OUTSTANDING_W = 8;

  localparam logic [FP32_W-1:0] FP32_ONE = 32'h3F80_0000;
  localparam logic [FP32_W-1:0] FP32_NEG_ZERO = 32'h8000_0000;
  localparam logic [FP32_W-1:0] FP32_2_POW_64 = 32'h5F80_0000;
  localparam logic [FP32_W-1:0] FP32_127 = 32'h42FE_0000;
  localparam logic [FP32_W-1:0] FP32_127_SMALL = 32'h22FE_0000;

  // Command
  logic start;
  logic busy_r;
  logic finish;
  logic [VEC_PARAMS-1:0][FP32_W-1:0] param_r;
  prec_e [VEC_INPUTS-1:0] read_fmt_r;
  sb_tag_t tag_r;
  logic nan_seen_r;

  // Port
  logic req_valid_r;
  logic req_write_r;
  umem_addr_t req_addr_r;
  logic [VPU_PORT_WORDS-1:0] req_en_r;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] req_data_r;
  logic req_free;
  logic accept;
  logic [OUTSTANDING_W-1:0] reads_out_r;
  logic [OUTSTANDING_W-1:0] writes_out_r;
  logic port_clear;

  // Load side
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
  logic slot_free;

  // Schedule
  logic [VEC_INPUTS-1:0] read_buffer;
  logic [VEC_INPUTS-1:0][SLOT_W-1:0] read_slot;
  logic fma_fire;
  vpu_src_t fma_a;
  vpu_src_t fma_b;
  vpu_src_t fma_c;
  logic fma_negate_c;
  logic fma_tiny;
  logic divsqrt_fire;
  vpu_src_t divsqrt_a;
  vpu_src_t divsqrt_b;
  logic divsqrt_sqrt;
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
  logic sched_active;
  logic entered_last;

  // Datapath
  logic [VEC_INPUTS-1:0][LANES-1:0][FP32_W-1:0] input_lanes;
  logic [LANES-1:0][VPU_HOLDS-1:0][FP32_W-1:0] holds;
  logic [FP32_W-1:0] amax;
  logic tiny;
  logic [2:0][FP32_W-1:0] fma_scalar;
  logic [1:0][FP32_W-1:0] divsqrt_scalar;

  // Store side
  logic [STORE_COUNT_W-1:0] store_count;
  logic store_push;
  logic store_busy;
  logic store_nan;
  logic head_valid;
  umem_addr_t head_addr;
  logic [VPU_PORT_WORDS-1:0] head_en;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] head_data;
  logic head_take;

  // The command index stays with the sequencer, which maps tags back to it
  logic unused_index;
  assign unused_index = ^i_cmd.index;

  // Command acceptance and completion
  assign port_clear = !req_valid_r && reads_out_r == '0 && writes_out_r == '0;
  assign o_cmd_ready = !busy_r && !i_abort && port_clear;
  assign start = i_cmd_valid && o_cmd_ready;
  assign finish = busy_r && entered_last && !sched_active && !store_busy && !req_valid_r
      && writes_out_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r <= 1'b0;
    end else if (start) begin
      busy_r <= 1'b1;
    end else if (finish) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      param_r <= '0;
      read_fmt_r <= '0;
      tag_r <= '0;
    end else if (start) begin
      param_r <= i_cmd.param;
      tag_r   <= i_cmd.tag;
      for (int operand = 0; operand < VEC_INPUTS; operand++) begin
        read_fmt_r[operand] <= i_cmd.operand[operand].fmt;
      end
      // The load side fills Y of DEQUANT with FP32 scales and U of QUANT with X
      if (i_cmd.op == VOP_DEQUANT) read_fmt_r[VOPND_Y] <= PREC_FP32;
      if (i_cmd.op == VOP_QUANT) read_fmt_r[VOPND_U] <= i_cmd.operand[VOPND_X].fmt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      nan_seen_r <= 1'b0;
    end else if (store_nan) begin
      nan_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done <= 1'b0;
      o_nan  <= 1'b0;
    end else begin
      o_done <= finish && !i_abort;
      o_nan  <= finish && !i_abort && nan_seen_r;
    end
  end

  assign o_done_tag = tag_r;
  assign o_nan_tag  = tag_r;

  // Port request register, writes first
  assign req_free  = !req_valid_r || i_vp_ready;
  assign head_take = req_free && !i_abort && head_valid;
  assign read_take = req_free && !i_abort && !head_valid;
  assign accept    = req_valid_r && i_vp_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else if (req_free) begin
      req_valid_r <= !i_abort && (head_valid || read_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_free) begin
      if (head_valid) begin
        req_write_r <= 1'b1;
        req_addr_r  <= head_addr;
        req_en_r    <= head_en;
        req_data_r  <= head_data;
      end else begin
        req_write_r <= 1'b0;
        req_addr_r  <= read_addr;
        req_en_r    <= read_en;
      end
    end
  end

  assign o_vp_valid = req_valid_r;
  assign o_vp_write = req_write_r;
  assign o_vp_en    = req_en_r;
  assign o_vp_data  = req_data_r;

  for (genvar word = 0; word < VPU_PORT_WORDS; word++) begin : g_addr
    assign o_vp_addr[word] = req_addr_r + umem_addr_t'(word);
  end

  // Accesses the port still owes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_out_r  <= '0;
      writes_out_r <= '0;
    end else begin
      reads_out_r <= reads_out_r + OUTSTANDING_W'(accept && !req_write_r)
          - OUTSTANDING_W'(i_vp_data_valid);
      writes_out_r <= writes_out_r + OUTSTANDING_W'(accept && req_write_r)
          - OUTSTANDING_W'(i_vp_done);
    end
  end

  assign o_idle = !busy_r && port_clear;

  // Load side
  fnp_vpu_load u_load (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_abort),
      .i_start         (start),
      .i_op            (i_cmd.op),
      .i_rows          (i_cmd.rows),
      .i_cols          (i_cmd.cols),
      .i_operand       (i_cmd.operand[VEC_INPUTS-1:0]),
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
      .i_slot_free     (slot_free)
  );

  fnp_vpu_inbuf #(
      .LANES(LANES)
  ) u_inbuf (
      .i_clk  (i_clk),
      .i_we   (buffer_we),
      .i_wslot(buffer_slot),
      .i_wdata(buffer_data),
      .i_re   (read_buffer),
      .i_rslot(read_slot),
      .i_fmt  (read_fmt_r),
      .o_lanes(input_lanes)
  );

  // Schedule
  fnp_vpu_sched u_sched (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_abort),
      .i_start           (start),
      .i_op              (i_cmd.op),
      .i_loaded          (loaded),
      .i_enter_slot      (enter_slot),
      .i_enter_cols_m1   (enter_cols_m1),
      .i_enter_group     (enter_group),
      .i_enter_row_last  (enter_row_last),
      .i_enter_last      (enter_last),
      .o_enter           (enter),
      .o_slot_free       (slot_free),
      .i_store_count     (store_count),
      .i_store_push      (store_push),
      .o_read_en         (read_buffer),
      .o_read_slot       (read_slot),
      .o_fma_fire        (fma_fire),
      .o_fma_a           (fma_a),
      .o_fma_b           (fma_b),
      .o_fma_c           (fma_c),
      .o_fma_negate_c    (fma_negate_c),
      .o_fma_tiny        (fma_tiny),
      .o_divsqrt_fire    (divsqrt_fire),
      .o_divsqrt_a       (divsqrt_a),
      .o_divsqrt_b       (divsqrt_b),
      .o_divsqrt_sqrt    (divsqrt_sqrt),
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
      .o_active          (sched_active),
      .o_entered_last    (entered_last)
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

  assign fma_scalar[0] = scalar_value(fma_a.index, param_r, amax, fma_tiny, tiny);
  assign fma_scalar[1] = scalar_value(fma_b.index, param_r, amax, fma_tiny, tiny);
  assign fma_scalar[2] = scalar_value(fma_c.index, param_r, amax, fma_tiny, tiny);
  assign divsqrt_scalar[0] = scalar_value(divsqrt_a.index, param_r, amax, fma_tiny, tiny);
  assign divsqrt_scalar[1] = scalar_value(divsqrt_b.index, param_r, amax, fma_tiny, tiny);

  fnp_vpu_amax #(
      .LANES(LANES)
  ) u_amax (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_fire   (amax_fire),
      .i_cols_m1(amax_cols_m1),
      .i_lanes  (input_lanes[VOPND_X]),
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
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_start     (start),
      .i_quant     (i_cmd.op == VOP_QUANT),
      .i_cols      (i_cmd.cols),
      .i_operand   (i_cmd.operand[VEC_OPERANDS-1:VEC_INPUTS]),
      .i_fire      (store_fire),
      .i_output    (store_output),
      .i_hold      (store_hold),
      .i_group     (store_group),
      .i_scale_push(store_scale_push),
      .i_holds     (holds),
      .o_count     (store_count),
      .o_push      (store_push),
      .o_busy      (store_busy),
      .o_nan       (store_nan),
      .o_head_valid(head_valid),
      .o_head_addr (head_addr),
      .o_head_en   (head_en),
      .o_head_data (head_data),
      .i_head_take (head_take)
  );

`ifndef SYNTHESIS
  // Checks
  a_cmd_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_cmd_valid, i_abort, i_vp_ready, i_vp_data_valid, i_vp_done}
  ))
  else $error("fnp_vpu: unknown handshake input");

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vp_valid && !i_vp_ready |=> o_vp_valid && $stable(
      {o_vp_write, o_vp_addr, o_vp_en, o_vp_data}
  ))
  else $error("fnp_vpu: port request dropped or changed before it was taken");

  a_no_request_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort && !(o_vp_valid && !i_vp_ready) |=> !o_vp_valid)
  else $error("fnp_vpu: new port request during abort");

  a_data_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vp_data_valid |-> reads_out_r != '0)
  else $error("fnp_vpu: read data with no read outstanding");

  a_done_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_vp_done |-> writes_out_r != '0)
  else $error("fnp_vpu: write done with no write outstanding");

  a_done_when_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish |-> !start)
  else $error("fnp_vpu: command accepted while finishing");
`endif

endmodule
