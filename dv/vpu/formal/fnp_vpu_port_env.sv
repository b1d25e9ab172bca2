// Request register with the environment shared by the vector-unit port
// proofs. The caller decides whether the read offer is assumed or proved.
module fnp_vpu_port_env
  import fnp_pkg::*;
#(
    parameter int PORT_WAIT = 2,
    parameter int READ_TURN = 4,
    parameter int WAIT_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input  logic                                               i_head_valid,
    input  vpu_context_t                                       i_head_context,
    input  umem_addr_t                                         i_head_addr,
    input  logic         [VPU_PORT_WORDS-1:0]                  i_head_en,
    input  logic         [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] i_head_data,
    output logic                                               o_head_take,

    input  logic                            i_read_valid,
    input  umem_addr_t                      i_read_addr,
    input  logic       [VPU_PORT_WORDS-1:0] i_read_en,
    output logic                            o_read_take,

    output logic                                               o_vp_valid,
    output logic                                               o_vp_write,
    output vpu_context_t                                       o_vp_context,
    output umem_addr_t   [VPU_PORT_WORDS-1:0]                  o_vp_addr,
    output logic         [VPU_PORT_WORDS-1:0]                  o_vp_en,
    output logic         [VPU_PORT_WORDS-1:0][UMEM_WORD_W-1:0] o_vp_data,
    input  logic                                               i_vp_ready,

    output logic                            o_started,
    output logic                            o_read_held,
    output umem_addr_t                      o_held_read_addr,
    output logic       [VPU_PORT_WORDS-1:0] o_held_read_en,
    output logic       [        WAIT_W-1:0] o_port_wait,
    output logic       [        WAIT_W-1:0] o_head_wait,
    output logic       [        WAIT_W-1:0] o_read_wait
);

  // Design under proof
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
      .o_head_take   (o_head_take),
      .i_read_valid  (i_read_valid),
      .i_read_addr   (i_read_addr),
      .i_read_en     (i_read_en),
      .o_read_take   (o_read_take),
      .o_vp_valid    (o_vp_valid),
      .o_vp_write    (o_vp_write),
      .o_vp_context  (o_vp_context),
      .o_vp_addr     (o_vp_addr),
      .o_vp_en       (o_vp_en),
      .o_vp_data     (o_vp_data),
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_held_r <= 1'b0;
      read_held_r <= 1'b0;
    end else begin
      head_held_r <= i_head_valid && !o_head_take && !i_abort;
      read_held_r <= i_read_valid && !o_read_take && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    head_context_r <= i_head_context;
    head_addr_r <= i_head_addr;
    head_en_r <= i_head_en;
    read_addr_r <= i_read_addr;
    read_en_r <= i_read_en;
  end

  // Waits
  logic [WAIT_W-1:0] port_wait_r;
  logic [WAIT_W-1:0] head_wait_r;
  logic [WAIT_W-1:0] read_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_vp_valid || i_vp_ready) begin
      port_wait_r <= '0;
    end else begin
      port_wait_r <= port_wait_r + 1'b1;
    end
    if (!i_rst_n || i_abort || !i_head_valid || o_head_take) begin
      head_wait_r <= '0;
    end else begin
      head_wait_r <= head_wait_r + 1'b1;
    end
    if (!i_rst_n || i_abort || !i_read_valid || o_read_take) begin
      read_wait_r <= '0;
    end else begin
      read_wait_r <= read_wait_r + 1'b1;
    end
  end

  // What the store side and the port promise
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    if (head_held_r && !i_abort) begin
      assume (i_head_valid && i_head_context == head_context_r && i_head_addr == head_addr_r &&
              i_head_en == head_en_r);
    end
    if (o_vp_valid && int'(port_wait_r) == PORT_WAIT) begin
      assume (i_vp_ready);
    end
  end

  assign o_started = started_r;
  assign o_read_held = read_held_r;
  assign o_held_read_addr = read_addr_r;
  assign o_held_read_en = read_en_r;
  assign o_port_wait = port_wait_r;
  assign o_head_wait = head_wait_r;
  assign o_read_wait = read_wait_r;

endmodule
