// Proof harness of fnp_fifo: fill level, flags and a handshake count model
module fnp_fifo_formal #(
    parameter int DEPTH = 3,
    parameter int WIDTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,
    input logic             i_ready
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);

  logic o_ready;
  logic o_valid;
  logic [WIDTH-1:0] o_data;
  logic [COUNT_WIDTH-1:0] o_count;

  fnp_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_data),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(o_count)
  );

  // Start in reset
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Transfers counted from the handshakes alone
  int held_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 0;
    end else begin
      held_r <= held_r + int'(i_valid && o_ready) - int'(o_valid && i_ready);
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert (int'(o_count) == held_r);
      assert (held_r >= 0 && held_r <= DEPTH);
      assert (o_valid == (held_r != 0));
      assert (o_ready == (held_r != DEPTH));
    end
  end

endmodule
