// Vector unit load side: command walker, read requests and input slots
//
// The walker steps through rows and beats with running row bases and emits
// one read per input of a beat, the scale word first for DEQUANT. A beat's
// first read takes the next input slot of the ring once that slot is free, so
// loads run ahead only as far as slots are free. Slots are freed by number,
// because beats of different operations finish reading at different stages.
// Read data returns in request order and is matched against a tracking FIFO,
// written raw into the input buffer of its operand, and a beat counts as
// loaded when its last read is in. A FIFO entry carries what its landing needs
// of the command, so the walker can start the next command while the returns
// of the last one are still coming.
module fnp_vpu_load
  import fnp_pkg::*;
#(
    parameter int BUFFER_SLOTS = VPU_SLOTS,
    parameter int SLOT_W = $clog2(BUFFER_SLOTS),
    parameter int TRACK_DEPTH = VPU_TRACK_DEPTH,
    parameter int BEAT_W = UMEM_WORD_W * VPU_PORT_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,

    // Command
    input logic                          i_start,
    input vec_op_e                       i_op,
    input logic         [ VEC_DIM_W-1:0] i_rows,
    input logic         [ VEC_DIM_W-1:0] i_cols,
    input vec_operand_t [VEC_INPUTS-1:0] i_operand,

    // Read requests
    output logic                            o_read_valid,
    output umem_addr_t                      o_read_addr,
    output logic       [VPU_PORT_WORDS-1:0] o_read_en,
    input  logic                            i_read_take,

    // Read data, in request order
    input logic                                       i_data_valid,
    input logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_data,

    // Input buffer writes
    output logic [VEC_INPUTS-1:0]             o_buffer_we,
    output logic [    SLOT_W-1:0]             o_buffer_slot,
    output logic [VEC_INPUTS-1:0][BEAT_W-1:0] o_buffer_data,

    // Loaded beats, oldest first
    output logic                    o_loaded,
    output logic [      SLOT_W-1:0] o_enter_slot,
    output logic [             4:0] o_enter_cols_m1,
    output logic [             1:0] o_enter_group,
    output logic                    o_enter_row_last,
    output logic                    o_enter_last,
    input  logic                    i_enter,
    input  logic [BUFFER_SLOTS-1:0] i_free_mask,

    // The walker can take the next command: no walk in progress, and at
    // most the last command still has reads in flight
    output logic o_start_ready
);

  localparam int COUNT_W = SLOT_W + 1;
  localparam int BEAT_INDEX_W = VEC_DIM_W - 5;
  localparam int ROLE_W = 2;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [ROLE_W-1:0] role;
    logic scale;
    logic [1:0] group;
    logic last;
    logic final_read;
    logic quant;
    logic dequant;
  } track_t;

  typedef struct packed {
    logic [4:0] cols_m1;
    logic [1:0] group;
    logic row_last;
    logic last;
  } slot_info_t;

  function automatic logic [VEC_INPUTS-1:0] op_inputs(input vec_op_e op);
    logic [VEC_INPUTS-1:0] used;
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

  // Words of a full beat are 2, 4 or 8, a shift of 1, 2 or 3
  function automatic logic [1:0] beat_shift(input prec_e fmt);
    case (fmt)
      PREC_INT8: return 2'd1;
      PREC_BF16: return 2'd2;
      default:   return 2'd3;
    endcase
  endfunction

  // Command registers
  vec_op_e op_r;
  logic [VEC_DIM_W-1:0] rows_m1_r;
  logic [BEAT_INDEX_W-1:0] beats_m1_r;
  logic [4:0] last_cols_m1_r;
  logic [VEC_INPUTS-1:0] inputs_r;
  prec_e [VEC_INPUTS-1:0] fmt_r;
  umem_addr_t [VEC_INPUTS-1:0] pitch_r;

  // Walker
  logic walking_r;
  logic [VEC_DIM_W-1:0] row_r;
  logic [BEAT_INDEX_W-1:0] beat_r;
  logic [VEC_INPUTS-1:0] pending_r;
  logic first_r;
  umem_addr_t [VEC_INPUTS-1:0] row_base_r;
  logic [SLOT_W-1:0] alloc_ptr_r;
  logic [BUFFER_SLOTS-1:0] busy_r;

  logic dequant;
  logic beat_last;
  logic row_last;
  logic [4:0] cols_m1;
  logic [ROLE_W-1:0] role;
  logic scale_access;
  logic [VEC_INPUTS-1:0] pending_after;
  logic role_last;
  logic [VEC_INPUTS-1:0] next_beat_inputs;
  logic [BEAT_INDEX_W-1:0] next_beat;
  umem_addr_t start_addr;
  logic [2:0] words_m1;
  logic track_ready;
  logic take;

  assign dequant   = op_r == VOP_DEQUANT;
  assign beat_last = beat_r == beats_m1_r;
  assign row_last  = row_r == rows_m1_r;
  assign cols_m1   = beat_last ? last_cols_m1_r : 5'd31;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r <= VOP_COPY;
      rows_m1_r <= '0;
      beats_m1_r <= '0;
      last_cols_m1_r <= '0;
      inputs_r <= '0;
      fmt_r <= '0;
      pitch_r <= '0;
    end else if (i_start) begin
      op_r <= i_op;
      rows_m1_r <= i_rows - VEC_DIM_W'(1);
      beats_m1_r <= BEAT_INDEX_W'((i_cols - VEC_DIM_W'(1)) >> 5);
      last_cols_m1_r <= 5'(i_cols - VEC_DIM_W'(1));
      inputs_r <= op_inputs(i_op);
      for (int operand = 0; operand < VEC_INPUTS; operand++) begin
        fmt_r[operand]   <= i_operand[operand].fmt;
        pitch_r[operand] <= i_operand[operand].pitch;
      end
    end
  end

  // Read order within a beat: the DEQUANT scale word, then X, U and V
  always_comb begin
    if (pending_r[VOPND_Y]) begin
      role = ROLE_W'(VOPND_Y);
    end else if (pending_r[VOPND_X]) begin
      role = ROLE_W'(VOPND_X);
    end else if (pending_r[VOPND_U]) begin
      role = ROLE_W'(VOPND_U);
    end else begin
      role = ROLE_W'(VOPND_V);
    end
  end

  assign scale_access = dequant && role == ROLE_W'(VOPND_Y);
  assign pending_after = pending_r & ~(VEC_INPUTS'(1) << role);
  assign role_last = pending_after == '0;
  assign next_beat = beat_last ? '0 : beat_r + BEAT_INDEX_W'(1);
  assign next_beat_inputs = inputs_r & ~((dequant && next_beat[1:0] != 2'd0) ?
      VEC_INPUTS'(1) << VOPND_Y : '0);

  // Beat address and word enables
  always_comb begin
    if (scale_access) begin
      start_addr = row_base_r[role] + (umem_addr_t'(beat_r) >> 2);
      words_m1   = '0;
    end else begin
      start_addr = row_base_r[role] + (umem_addr_t'(beat_r) << beat_shift(fmt_r[role]));
      case (fmt_r[role])
        PREC_INT8: words_m1 = 3'(cols_m1 >> 4);
        PREC_BF16: words_m1 = 3'(cols_m1 >> 3);
        default:   words_m1 = 3'(cols_m1 >> 2);
      endcase
    end
    for (int word = 0; word < VPU_PORT_WORDS; word++) begin
      o_read_en[word] = word <= int'(words_m1);
    end
  end

  assign o_read_addr = start_addr;
  assign o_read_valid = walking_r && !i_flush && track_ready && (!first_r || !busy_r[alloc_ptr_r]);
  assign take = o_read_valid && i_read_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      walking_r <= 1'b0;
      row_r <= '0;
      beat_r <= '0;
      pending_r <= '0;
      first_r <= 1'b0;
      row_base_r <= '0;
    end else if (i_start) begin
      walking_r <= 1'b1;
      row_r <= '0;
      beat_r <= '0;
      pending_r <= op_inputs(i_op);
      first_r <= 1'b1;
      for (int operand = 0; operand < VEC_INPUTS; operand++) begin
        row_base_r[operand] <= i_operand[operand].base;
      end
    end else if (take) begin
      first_r <= role_last;
      if (!role_last) begin
        pending_r <= pending_after;
      end else begin
        pending_r <= next_beat_inputs;
        beat_r <= next_beat;
        if (beat_last) begin
          row_r <= row_r + VEC_DIM_W'(1);
          for (int operand = 0; operand < VEC_INPUTS; operand++) begin
            row_base_r[operand] <= row_base_r[operand] + pitch_r[operand];
          end
          if (row_last) walking_r <= 1'b0;
        end
      end
    end
  end

  // Input slots
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      alloc_ptr_r <= '0;
      busy_r <= '0;
    end else begin
      if (take && role_last) alloc_ptr_r <= alloc_ptr_r + SLOT_W'(1);
      busy_r <= busy_r & ~i_free_mask;
      if (take && first_r) busy_r[alloc_ptr_r] <= 1'b1;
    end
  end

  slot_info_t slot_info_r[BUFFER_SLOTS];

  always_ff @(posedge i_clk) begin
    if (take && first_r) begin
      slot_info_r[alloc_ptr_r] <= '{
          cols_m1: cols_m1,
          group: beat_r[1:0],
          row_last: beat_last,
          last: beat_last && row_last
      };
    end
  end

  // Reads in flight
  track_t track_in;
  track_t track_head;
  logic track_valid;
  logic track_pop;
  logic track_rst_n;
  logic [$clog2(TRACK_DEPTH+1)-1:0] track_count;

  assign track_in = '{
          slot: alloc_ptr_r,
          role: role,
          scale: scale_access,
          group: beat_r[1:0],
          last: role_last,
          final_read: role_last && beat_last && row_last,
          quant: op_r == VOP_QUANT,
          dequant: dequant
      };
  assign track_pop = i_data_valid && track_valid;

  // Abort drops the reads in flight, and their data is ignored when it comes
  assign track_rst_n = i_rst_n && !i_flush;

  fnp_fifo #(
      .DEPTH(TRACK_DEPTH),
      .WIDTH($bits(track_t))
  ) u_track (
      .i_clk  (i_clk),
      .i_rst_n(track_rst_n),
      .i_valid(take),
      .o_ready(track_ready),
      .i_data (track_in),
      .o_valid(track_valid),
      .i_ready(track_pop),
      .o_data (track_head),
      .o_count(track_count)
  );

  // Read data into the input buffers
  //
  // Reads return in order and every read of a beat carries the same slot, so
  // the slot being filled is a counter that follows the beats' last reads. It
  // replaces the FIFO head's slot field on the buffers' write address, which
  // fans out to every RAM macro.
  logic [SLOT_W-1:0] fill_ptr_r;
  logic [UMEM_WORD_W-1:0] scale_word_r;
  logic [FP32_W-1:0] group_scale;
  logic [BEAT_W-1:0] raw;

  assign raw = BEAT_W'(i_data);
  assign group_scale = scale_word_r[32*track_head.group+:FP32_W];

  always_ff @(posedge i_clk) begin
    if (!track_rst_n) begin
      fill_ptr_r <= '0;
    end else if (track_pop && track_head.last) begin
      fill_ptr_r <= fill_ptr_r + SLOT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (track_pop && track_head.scale) begin
      scale_word_r <= i_data[0];
    end
  end

  always_comb begin
    o_buffer_we   = '0;
    o_buffer_slot = fill_ptr_r;
    for (int operand = 0; operand < VEC_INPUTS; operand++) begin
      o_buffer_data[operand] = raw;
    end
    if (track_pop && !track_head.scale) begin
      o_buffer_we[track_head.role] = 1'b1;
      // QUANT keeps a copy of X in the U buffer for its second read
      if (track_head.quant && track_head.role == ROLE_W'(VOPND_X)) begin
        o_buffer_we[VOPND_U] = 1'b1;
      end
      // DEQUANT sees the beat's scale in every lane of Y
      if (track_head.dequant && track_head.role == ROLE_W'(VOPND_X)) begin
        o_buffer_we[VOPND_Y] = 1'b1;
      end
    end
    if (track_head.dequant) begin
      o_buffer_data[VOPND_Y] = {(BEAT_W / FP32_W) {group_scale}};
    end
  end

  // Loaded beats
  logic [COUNT_W-1:0] loaded_r;
  logic [SLOT_W-1:0] enter_ptr_r;
  slot_info_t enter_info;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      loaded_r <= '0;
      enter_ptr_r <= '0;
    end else begin
      loaded_r <= loaded_r + COUNT_W'(track_pop && track_head.last) - COUNT_W'(i_enter);
      if (i_enter) enter_ptr_r <= enter_ptr_r + SLOT_W'(1);
    end
  end

  assign enter_info = slot_info_r[enter_ptr_r];
  assign o_loaded = loaded_r != '0;
  assign o_enter_slot = enter_ptr_r;
  assign o_enter_cols_m1 = enter_info.cols_m1;
  assign o_enter_group = enter_info.group;
  assign o_enter_row_last = enter_info.row_last;
  assign o_enter_last = enter_info.last;

  // Commands with reads in flight, counted to their final return
  logic [1:0] returning_r;

  always_ff @(posedge i_clk) begin
    if (!track_rst_n) begin
      returning_r <= '0;
    end else begin
      returning_r <= returning_r + 2'(i_start) - 2'(track_pop && track_head.final_read);
    end
  end

  assign o_start_ready = !walking_r && returning_r <= 2'd1;

`ifndef SYNTHESIS
  // Checks
  //
  // A reset of one cycle has ended by the time the properties sample, so the
  // ones that span cycles also wait out the first cycle after a reset
  logic started_r;

  always_ff @(posedge i_clk) begin
    started_r <= i_rst_n;
  end

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !started_r || i_flush)
      o_read_valid && !i_read_take |=> o_read_valid && $stable(
      o_read_addr
  ))
  else $error("fnp_vpu_load: read request changed before it was taken");

  a_enter_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enter |-> o_loaded)
  else $error("fnp_vpu_load: beat entered before it was loaded");

  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) (i_free_mask & ~busy_r) == '0)
  else $error("fnp_vpu_load: free slot freed again");

  a_start_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_start_ready && !i_flush)
  else $error("fnp_vpu_load: command started with the walk busy or two commands returning");

  a_returning_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) returning_r <= 2'd2)
  else $error("fnp_vpu_load: more than two commands with reads in flight");

  a_track_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(track_count) <= TRACK_DEPTH)
  else $error("fnp_vpu_load: tracking FIFO overfull");

  a_fill_slot :
  assert property (@(posedge i_clk) disable iff (!track_rst_n)
      track_valid |-> track_head.slot == fill_ptr_r)
  else
    $error("fnp_vpu_load: return for slot %0d filled into slot %0d", track_head.slot, fill_ptr_r);
`endif

endmodule
