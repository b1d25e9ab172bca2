// Proof harness of the vector unit's request register against a free store
// head, a free load walker and a port that takes a request within PORT_WAIT
// cycles
//
// The head and the read hold until taken unless an abort drops them, as the
// store and load sides promise. Write data is left free, since no property
// reads it. A head record then waits less than two request slots of
// PORT_WAIT + 1 cycles and a read less than READ_TURN + 1 of them, and a
// request holds until the port takes it.
module fnp_vpu_port_formal
  import fnp_pkg::*;
#(
    parameter int PORT_WAIT = 2,
    parameter int READ_TURN = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic                                               i_head_valid,
    input vpu_context_t                                       i_head_context,
    input umem_addr_t                                         i_head_addr,
    input logic         [VPU_PORT_WORDS-1:0]                  i_head_en,
    input logic         [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_head_data,

    input logic                            i_read_valid,
    input umem_addr_t                      i_read_addr,
    input logic       [VPU_PORT_WORDS-1:0] i_read_en,

    input logic i_vp_ready
);

  localparam int WAIT_W = 5;
  localparam int HEAD_WAIT_MAX = 2 * (PORT_WAIT + 1) - 1;
  localparam int READ_WAIT_MAX = (READ_TURN + 1) * (PORT_WAIT + 1) - 1;

  // Request register and its environment
  logic head_take;
  logic read_take;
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
      .i_read_valid    (i_read_valid),
      .i_read_addr     (i_read_addr),
      .i_read_en       (i_read_en),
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

  // Last cycle's request
  logic request_held_r;
  logic request_write_r;
  umem_addr_t request_addr_r;
  logic [VPU_PORT_WORDS-1:0] request_en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_held_r <= 1'b0;
    end else begin
      request_held_r <= vp_valid && !i_vp_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    request_write_r <= vp_write;
    request_addr_r <= vp_addr[0];
    request_en_r <= vp_en;
  end

  // What the load side promises
  always_comb begin
    if (read_held && !i_abort) begin
      assume (i_read_valid && i_read_addr == held_read_addr && i_read_en == held_read_en);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (started && i_rst_n) begin
      assert (!(head_take && read_take));
      assert (int'(head_wait) <= HEAD_WAIT_MAX);
      assert (int'(read_wait) <= READ_WAIT_MAX);
      if (request_held_r) begin
        assert (vp_valid && vp_write == request_write_r && vp_addr[0] == request_addr_r &&
                vp_en == request_en_r);
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^{vp_context, vp_addr[VPU_PORT_WORDS-1:1], vp_data, port_wait};

endmodule
