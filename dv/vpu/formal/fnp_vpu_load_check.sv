// Read-return checker of fnp_vpu_load, bound into every instance by fnp_vpu_bind.sv
//
// We follow the returns of each command beat by beat from its op, rows and
// columns alone, the next command's after the last one's: every beat of every row gets one return per input it reads,
// plus the scale word on every fourth beat of a DEQUANT row, and beats take
// input slots in ring order. Each return must write the slot of its own beat,
// no input of a slot is written twice before the slot is freed, a beat enters
// only with every input written, and no slot is written while its beat is in
// the lanes. Slots are freed by slot number, several a cycle, and only after
// their beat entered. Returns of reads that an abort left behind must write
// nothing.
module fnp_vpu_load_check
  import fnp_pkg::*;
#(
    parameter int BUFFER_SLOTS = VPU_SLOTS,
    parameter int SLOT_W = $clog2(BUFFER_SLOTS),
    parameter int TRACK_DEPTH = VPU_TRACK_DEPTH
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    input logic                    i_start,
    input vec_op_e                 i_op,
    input logic    [VEC_DIM_W-1:0] i_rows,
    input logic    [VEC_DIM_W-1:0] i_cols,

    input logic o_read_valid,
    input logic i_read_take,
    input logic i_data_valid,

    input logic [VEC_INPUTS-1:0] o_buffer_we,
    input logic [    SLOT_W-1:0] o_buffer_slot,

    input logic                    o_loaded,
    input logic [      SLOT_W-1:0] o_enter_slot,
    input logic                    i_enter,
    input logic [BUFFER_SLOTS-1:0] i_free_mask
);

  localparam int BEAT_INDEX_W = VEC_DIM_W - 5;
  localparam int COUNT_W = 8;

  typedef logic [VEC_INPUTS-1:0] inputs_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Inputs a beat reads, and the buffers its returns fill
  function automatic inputs_t reads_of(input vec_op_e op);
    inputs_t used;
    used = '0;
    used[VOPND_X] = 1'b1;
    case (op)
      VOP_ADD, VOP_SUB, VOP_MUL, VOP_MIN, VOP_MAX, VOP_AXPY, VOP_DIV, VOP_DEQUANT:
      used[VOPND_Y] = 1'b1;
      VOP_FMA, VOP_SGD: begin
        used[VOPND_Y] = 1'b1;
        used[VOPND_U] = 1'b1;
      end
      VOP_ADAMW: used = '1;
      default: ;
    endcase
    return used;
  endfunction

  function automatic inputs_t filled_of(input vec_op_e op);
    inputs_t filled;
    filled = reads_of(op);
    if (op == VOP_QUANT) filled[VOPND_U] = 1'b1;
    return filled;
  endfunction

  // Buffer writes of a beat, not counting the DEQUANT scale word
  function automatic logic [2:0] writes_of(input vec_op_e op);
    inputs_t used;
    used = reads_of(op);
    if (op == VOP_DEQUANT) used[VOPND_Y] = 1'b0;
    return 3'(used[0]) + 3'(used[1]) + 3'(used[2]) + 3'(used[3]);
  endfunction

  logic take;
  logic returned;
  assign take = o_read_valid && i_read_take;

  // Command whose returns come now, and the one started after it
  vec_op_e op_r;
  logic [VEC_DIM_W-1:0] rows_m1_r;
  logic [BEAT_INDEX_W-1:0] beats_m1_r;
  inputs_t filled_r;
  logic [2:0] writes_r;
  logic next_valid_r;
  vec_op_e next_op_r;
  logic [VEC_DIM_W-1:0] next_rows_r;
  logic [VEC_DIM_W-1:0] next_cols_r;

  // Reads in flight, and returns an abort left behind
  count_t owed_r;
  count_t stale_r;
  count_t left_behind;

  assign returned = i_data_valid && stale_r == '0 && owed_r != '0;
  assign left_behind = stale_r + owed_r + count_t'(take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r  <= '0;
      stale_r <= '0;
    end else if (i_flush) begin
      owed_r  <= '0;
      stale_r <= left_behind - count_t'(i_data_valid && left_behind != '0);
    end else begin
      owed_r  <= owed_r + count_t'(take) - count_t'(returned);
      stale_r <= stale_r - count_t'(i_data_valid && stale_r != '0);
    end
  end

  // Return walker: beat, row and what the current beat still expects
  logic walking_r;
  logic [VEC_DIM_W-1:0] row_r;
  logic [BEAT_INDEX_W-1:0] beat_r;
  logic [2:0] writes_left_r;
  logic scale_left_r;
  logic [SLOT_W-1:0] slot_r;
  logic write;
  logic beat_done;
  logic [BEAT_INDEX_W-1:0] next_beat;

  assign write = |o_buffer_we;
  assign beat_done = returned &&
      (write ? writes_left_r == 3'd1 && !scale_left_r : writes_left_r == '0);
  assign next_beat = (beat_r == beats_m1_r) ? '0 : beat_r + BEAT_INDEX_W'(1);

  logic finishing;

  assign finishing = beat_done && beat_r == beats_m1_r && row_r == rows_m1_r;

  // The return walker takes a command when it starts with no returns of
  // another to come, or when the one before has its last return
  task automatic follow(input vec_op_e op, input logic [VEC_DIM_W-1:0] rows,
                        input logic [VEC_DIM_W-1:0] cols);
    op_r <= op;
    rows_m1_r <= rows - VEC_DIM_W'(1);
    beats_m1_r <= BEAT_INDEX_W'((cols - VEC_DIM_W'(1)) >> 5);
    filled_r <= filled_of(op);
    writes_r <= writes_of(op);
    row_r <= '0;
    beat_r <= '0;
    writes_left_r <= writes_of(op);
    scale_left_r <= op == VOP_DEQUANT;
  endtask

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      walking_r <= 1'b0;
      next_valid_r <= 1'b0;
      slot_r <= '0;
    end else begin
      if (returned) begin
        if (write) begin
          writes_left_r <= writes_left_r - 3'd1;
        end else begin
          scale_left_r <= 1'b0;
        end
        if (beat_done) begin
          slot_r <= slot_r + SLOT_W'(1);
          beat_r <= next_beat;
          writes_left_r <= writes_r;
          scale_left_r <= op_r == VOP_DEQUANT && next_beat[1:0] == 2'd0;
          if (beat_r == beats_m1_r) row_r <= row_r + VEC_DIM_W'(1);
        end
      end
      if (finishing) begin
        if (next_valid_r) begin
          follow(next_op_r, next_rows_r, next_cols_r);
          next_valid_r <= i_start;
        end else if (i_start) begin
          follow(i_op, i_rows, i_cols);
        end else begin
          walking_r <= 1'b0;
        end
      end else if (i_start) begin
        if (walking_r) begin
          next_valid_r <= 1'b1;
        end else begin
          follow(i_op, i_rows, i_cols);
          walking_r <= 1'b1;
        end
      end
      if (i_start) begin
        next_op_r   <= i_op;
        next_rows_r <= i_rows;
        next_cols_r <= i_cols;
      end
    end
  end

  // Input slots: written inputs, whole beats, and beats in the lanes
  inputs_t [BUFFER_SLOTS-1:0] written_r;
  logic [BUFFER_SLOTS-1:0] whole_r;
  logic [BUFFER_SLOTS-1:0] entered_r;
  logic [SLOT_W-1:0] enter_ptr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      entered_r   <= '0;
      enter_ptr_r <= '0;
      written_r   <= '0;
      whole_r     <= '0;
    end else begin
      if (returned && write) begin
        written_r[o_buffer_slot] <= written_r[o_buffer_slot] | o_buffer_we;
      end
      if (beat_done) begin
        whole_r[slot_r] <= 1'b1;
      end
      if (i_enter) begin
        entered_r[o_enter_slot] <= 1'b1;
        enter_ptr_r <= enter_ptr_r + SLOT_W'(1);
      end
      for (int slot = 0; slot < BUFFER_SLOTS; slot++) begin
        if (i_free_mask[slot]) begin
          entered_r[slot] <= 1'b0;
          written_r[slot] <= '0;
          whole_r[slot]   <= 1'b0;
        end
      end
    end
  end

  // Returns
  a_return_expected :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !returned || walking_r)
  else $error("fnp_vpu_load_check: read data with every read of the command returned");

  a_return_slot :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !(returned && write) ||
      (o_buffer_slot == slot_r && writes_left_r != '0))
  else $error("fnp_vpu_load_check: return for slot %0d written to slot %0d", slot_r, o_buffer_slot);

  a_return_scale :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !(returned && !write) || scale_left_r)
  else $error("fnp_vpu_load_check: return written to no input buffer");

  a_return_once :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !(returned && write) ||
      ((written_r[o_buffer_slot] & o_buffer_we) == '0 && !entered_r[o_buffer_slot]))
  else
    $error(
        "fnp_vpu_load_check: input of slot %0d written twice or while in the lanes", o_buffer_slot
    );

  a_no_stray_write :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !write || returned)
  else $error("fnp_vpu_load_check: input buffer written with no read owed");

  a_owed_bound :
  assert property (@(posedge i_clk) !i_rst_n || int'(owed_r) <= TRACK_DEPTH)
  else $error("fnp_vpu_load_check: %0d reads in flight", owed_r);

  // A beat is whole with every input of its command written, enters in slot
  // order, and is freed only after it entered
  a_beat_whole :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !beat_done ||
      ((written_r[slot_r] | (write ? o_buffer_we : '0)) == filled_r))
  else $error("fnp_vpu_load_check: beat of slot %0d complete with inputs missing", slot_r);

  a_enter_whole :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !i_enter ||
      (o_loaded && o_enter_slot == enter_ptr_r && whole_r[o_enter_slot] &&
       !entered_r[o_enter_slot]))
  else
    $error("fnp_vpu_load_check: beat of slot %0d entered before its inputs were in", o_enter_slot);

  a_free_entered :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || (i_free_mask & ~entered_r) == '0)
  else $error("fnp_vpu_load_check: slot freed before its beat entered");

  // A command starts only with at most one earlier command still returning,
  // and with no return left behind by an abort
  a_start_room :
  assert property (@(posedge i_clk) !i_rst_n || i_flush || !i_start ||
      ((!next_valid_r || finishing) && stale_r == '0))
  else $error("fnp_vpu_load_check: command started with two earlier ones returning");

endmodule
