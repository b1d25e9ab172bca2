// Proof harness of the vector unit's read path: the load walker into the
// request register, against a free store head and a port that takes a
// request within PORT_WAIT cycles
//
// The load side and the register are connected as in fnp_vpu, and the load
// side starts a command only when it is ready and abort is low, which is how
// fnp_vpu gates the start. Everything else the load side sees is free. The
// store head and the port are those of the arbiter proof (fnp_vpu_port_env).
// A read of the walker then holds until it is taken, and waits less than
// READ_TURN + 1 request slots of PORT_WAIT + 1 cycles.
module fnp_vpu_read_formal
  import fnp_pkg::*;
#(
    parameter int PORT_WAIT = 2,
    parameter int READ_TURN = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic                          i_start,
    input vec_op_e                       i_op,
    input logic         [ VEC_DIM_W-1:0] i_rows,
    input logic         [ VEC_DIM_W-1:0] i_cols,
    input vec_operand_t [VEC_INPUTS-1:0] i_operand,

    input logic                                       i_data_valid,
    input logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_data,
    input logic                                       i_enter,
    input logic [     VPU_SLOTS-1:0]                  i_free_mask,

    input logic                                               i_head_valid,
    input vpu_context_t                                       i_head_context,
    input umem_addr_t                                         i_head_addr,
    input logic         [VPU_PORT_WORDS-1:0]                  i_head_en,
    input logic         [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_head_data,

    input logic i_vp_ready
);

  localparam int SLOT_W = $clog2(VPU_SLOTS);
  localparam int BEAT_W = UMEM_WORD_W * VPU_PORT_WORDS;
  localparam int WAIT_W = 5;
  localparam int READ_WAIT_MAX = (READ_TURN + 1) * (PORT_WAIT + 1) - 1;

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
  logic load_ready;

  fnp_vpu_load u_load (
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
      .i_read_take     (read_take),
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

  // Request register and its environment
  logic head_take;
  logic vp_valid;
  logic vp_write;
  vpu_context_t vp_context;
  umem_addr_t [VPU_PORT_WORDS-1:0] vp_addr;
  logic [VPU_PORT_WORDS-1:0] vp_en;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] vp_data;
  logic started;
  logic read_held;
  umem_addr_t held_read_addr;
  logic [VPU_PORT_WORDS-1:0] held_read_en;
  logic [WAIT_W-1:0] port_wait;
  logic [WAIT_W-1:0] head_wait;
  logic [WAIT_W-1:0] read_wait;

  fnp_vpu_port_env #(
      .PORT_WAIT(PORT_WAIT),
      .READ_TURN(READ_TURN),
      .WAIT_W   (WAIT_W)
  ) u_env (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_head_valid    (i_head_valid),
      .i_head_context  (i_head_context),
      .i_head_addr     (i_head_addr),
      .i_head_en       (i_head_en),
      .i_head_data     (i_head_data),
      .o_head_take     (head_take),
      .i_read_valid    (read_valid),
      .i_read_addr     (read_addr),
      .i_read_en       (read_en),
      .o_read_take     (read_take),
      .o_vp_valid      (vp_valid),
      .o_vp_write      (vp_write),
      .o_vp_context    (vp_context),
      .o_vp_addr       (vp_addr),
      .o_vp_en         (vp_en),
      .o_vp_data       (vp_data),
      .i_vp_ready      (i_vp_ready),
      .o_started       (started),
      .o_read_held     (read_held),
      .o_held_read_addr(held_read_addr),
      .o_held_read_en  (held_read_en),
      .o_port_wait     (port_wait),
      .o_head_wait     (head_wait),
      .o_read_wait     (read_wait)
  );

  // What fnp_vpu promises
  always_comb begin
    if (i_start) begin
      assume (load_ready && !i_abort);
    end
  end

  // Properties. The tracking FIFO's count bound is its own proved invariant,
  // stated here so that induction need not find it.
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      assert (int'(u_load.u_track.count_r) <= VPU_TRACK_DEPTH);
      if (read_held && !i_abort) begin
        assert (read_valid && read_addr == held_read_addr && read_en == held_read_en);
      end
      assert (int'(read_wait) <= READ_WAIT_MAX);

      // The register's turn count and the port's wait, which make the bound
      // inductive: a waiting read has seen one request slot for every write
      // taken ahead of it, and the slot now in the register
      assert (int'(port_wait) <= PORT_WAIT);
      assert (int'(u_env.u_port.writes_in_row_r) <= READ_TURN);
      assert (int'(read_wait) <= int'(u_env.u_port.writes_in_row_r) * (PORT_WAIT + 1) +
              int'(port_wait));
    end
  end

  logic unused_ok;
  assign unused_ok = ^{buffer_we, buffer_slot, buffer_data, loaded, enter_slot, enter_cols_m1,
                       enter_group, enter_row_last, enter_last, vp_write, vp_context, vp_addr,
                       vp_en, vp_data, head_take, vp_valid, head_wait};

endmodule
