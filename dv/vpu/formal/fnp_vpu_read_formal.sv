// Proof harness of the vector unit's read path: the load walker into the
// request register, against a free store head and a port that takes a
// request within PORT_WAIT cycles
//
// The load side and the register are connected as in fnp_vpu, and the load
// side starts a command only when it is ready and abort is low, which is how
// fnp_vpu gates the start. Everything else the load side sees is free. The
// store head holds until taken unless an abort drops it, as the store
// checker checks in the unit. A read of the walker then holds until it is
// taken, and waits less than READ_TURN + 1 request slots of PORT_WAIT + 1
// cycles.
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

  // Request register
  logic head_take;
  logic vp_valid;
  logic vp_write;
  vpu_context_t vp_context;
  umem_addr_t [VPU_PORT_WORDS-1:0] vp_addr;
  logic [VPU_PORT_WORDS-1:0] vp_en;
  logic [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] vp_data;

  fnp_vpu_port #(
      .READ_TURN(READ_TURN)
  ) u_port (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_head_valid  (i_head_valid),
      .i_head_context(i_head_context),
      .i_head_addr   (i_head_addr),
      .i_head_en     (i_head_en),
      .i_head_data   (i_head_data),
      .o_head_take   (head_take),
      .i_read_valid  (read_valid),
      .i_read_addr   (read_addr),
      .i_read_en     (read_en),
      .o_read_take   (read_take),
      .o_vp_valid    (vp_valid),
      .o_vp_write    (vp_write),
      .o_vp_context  (vp_context),
      .o_vp_addr     (vp_addr),
      .o_vp_en       (vp_en),
      .o_vp_data     (vp_data),
      .i_vp_ready    (i_vp_ready)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Last cycle's offers
  logic head_held_r;
  logic read_held_r;
  vpu_context_t head_context_r;
  umem_addr_t head_addr_r;
  logic [VPU_PORT_WORDS-1:0] head_en_r;
  umem_addr_t read_addr_r;
  logic [VPU_PORT_WORDS-1:0] read_en_r;
  logic [WAIT_W-1:0] port_wait_r;
  logic [WAIT_W-1:0] read_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_held_r <= 1'b0;
      read_held_r <= 1'b0;
    end else begin
      head_held_r <= i_head_valid && !head_take && !i_abort;
      read_held_r <= read_valid && !read_take && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    head_context_r <= i_head_context;
    head_addr_r <= i_head_addr;
    head_en_r <= i_head_en;
    read_addr_r <= read_addr;
    read_en_r <= read_en;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !vp_valid || i_vp_ready) begin
      port_wait_r <= '0;
    end else begin
      port_wait_r <= port_wait_r + 1'b1;
    end
    if (!i_rst_n || i_abort || !read_valid || read_take) begin
      read_wait_r <= '0;
    end else begin
      read_wait_r <= read_wait_r + 1'b1;
    end
  end

  // What fnp_vpu, the store side and the port promise
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    if (i_start) begin
      assume (load_ready && !i_abort);
    end
    if (head_held_r && !i_abort) begin
      assume (i_head_valid && i_head_context == head_context_r && i_head_addr == head_addr_r &&
              i_head_en == head_en_r);
    end
    if (vp_valid && int'(port_wait_r) == PORT_WAIT) begin
      assume (i_vp_ready);
    end
  end

  // Properties. The tracking FIFO's count bound is its own proved invariant,
  // stated here so that induction need not find it.
  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (int'(u_load.u_track.count_r) <= VPU_TRACK_DEPTH);
      if (read_held_r && !i_abort) begin
        assert (read_valid && read_addr == read_addr_r && read_en == read_en_r);
      end
      assert (int'(read_wait_r) <= READ_WAIT_MAX);

      // The register's turn count and the port's wait, which make the bound
      // inductive: a waiting read has seen one request slot for every write
      // taken ahead of it, and the slot now in the register
      assert (int'(port_wait_r) <= PORT_WAIT);
      assert (int'(u_port.writes_in_row_r) <= READ_TURN);
      assert (int'(read_wait_r) <= int'(u_port.writes_in_row_r) * (PORT_WAIT + 1) +
              int'(port_wait_r));
    end
  end

  logic unused_ok;
  assign unused_ok = ^{buffer_we, buffer_slot, buffer_data, loaded, enter_slot, enter_cols_m1,
                       enter_group, enter_row_last, enter_last, vp_write, vp_context, vp_addr,
                       vp_en, vp_data};

endmodule
