// Proof harness of fnp_vpu_load with its read-return checker
//
// The top and the schedule are replaced by what they promise: a command
// starts only when the walker is ready for it and no return is left behind
// by an abort, read data comes only
// for reads owed, a beat enters only when one is loaded, and a slot is freed
// only after its beat entered, several in a cycle. Loaded beats of
// the last command may still wait when the next one starts. Reads are taken
// at will and abort comes at any time.
module fnp_vpu_load_formal
  import fnp_pkg::*;
#(
    parameter int BUFFER_SLOTS = 4,
    parameter int TRACK_DEPTH = 4,
    parameter int SLOT_W = $clog2(BUFFER_SLOTS),
    parameter int BEAT_W = UMEM_WORD_W * VPU_PORT_WORDS
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic                          i_start,
    input vec_op_e                       i_op,
    input logic         [ VEC_DIM_W-1:0] i_rows,
    input logic         [ VEC_DIM_W-1:0] i_cols,
    input vec_operand_t [VEC_INPUTS-1:0] i_operand,

    input logic                                       i_read_take,
    input logic                                       i_data_valid,
    input logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_data,

    input logic                    i_enter,
    input logic [BUFFER_SLOTS-1:0] i_free_mask
);

  // Design under proof
  logic read_valid;
  umem_addr_t read_addr;
  logic [VPU_PORT_WORDS-1:0] read_en;
  logic [VEC_INPUTS-1:0] buffer_we;
  logic [SLOT_W-1:0] buffer_slot;
  logic [VEC_INPUTS-1:0][BEAT_W-1:0] buffer_data;
  logic loaded;
  logic [SLOT_W-1:0] enter_slot;
  logic [4:0] enter_cols_m1;
  logic [1:0] enter_group;
  logic enter_row_last;
  logic enter_last;
  logic load_ready;

  fnp_vpu_load #(
      .BUFFER_SLOTS(BUFFER_SLOTS),
      .TRACK_DEPTH (TRACK_DEPTH)
  ) u_load (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (i_abort),
      .i_start         (i_start),
      .i_op            (i_op),
      .i_rows          (i_rows),
      .i_cols          (i_cols),
      .i_operand       (i_operand),
      .o_read_valid    (read_valid),
      .o_read_addr     (read_addr),
      .o_read_en       (read_en),
      .i_read_take     (i_read_take),
      .i_data_valid    (i_data_valid),
      .i_data          (i_data),
      .o_buffer_we     (buffer_we),
      .o_buffer_slot   (buffer_slot),
      .o_buffer_data   (buffer_data),
      .o_loaded        (loaded),
      .o_enter_slot    (enter_slot),
      .o_enter_cols_m1 (enter_cols_m1),
      .o_enter_group   (enter_group),
      .o_enter_row_last(enter_row_last),
      .o_enter_last    (enter_last),
      .i_enter         (i_enter),
      .i_free_mask     (i_free_mask),
      .o_start_ready   (load_ready)
  );

  fnp_vpu_load_check #(
      .BUFFER_SLOTS(BUFFER_SLOTS),
      .TRACK_DEPTH (TRACK_DEPTH)
  ) u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_abort),
      .i_start      (i_start),
      .i_op         (i_op),
      .i_rows       (i_rows),
      .i_cols       (i_cols),
      .o_read_valid (read_valid),
      .i_read_take  (i_read_take),
      .i_data_valid (i_data_valid),
      .o_buffer_we  (buffer_we),
      .o_buffer_slot(buffer_slot),
      .o_loaded     (loaded),
      .o_enter_slot (enter_slot),
      .i_enter      (i_enter),
      .i_free_mask  (i_free_mask)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // What the top and the schedule promise
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    if (i_start) begin
      assume (!i_abort && load_ready && u_check.stale_r == '0);
      assume (i_op != VOP_RSVD && i_rows != '0 && i_cols != '0);
    end
    if (i_data_valid) begin
      assume (u_check.owed_r != '0 || u_check.stale_r != '0);
    end
    if (i_enter) begin
      assume (loaded && !i_abort);
    end
    if (i_free_mask != '0) begin
      assume ((i_free_mask & ~u_check.entered_r) == '0 && !i_abort);
    end
  end

  logic unused_ok;
  assign unused_ok = ^{read_addr, read_en, buffer_data, enter_cols_m1, enter_group, enter_row_last,
                       enter_last};

endmodule
