// Request accounting of one unified-memory port
//
// A request is accepted on valid and ready and completes on its data or done
// pulse, oldest first. Completions never outnumber acceptances, and a port
// with requests outstanding completes one within BOUND cycles, so none is
// lost or starved. Each property is one clocked expression.
module fnp_umem_check #(
    parameter int BOUND = 20
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept,
    input logic i_complete
);

  localparam int COUNT_W = 6;
  localparam int WAIT_W = 10;

  logic [COUNT_W-1:0] outstanding_r;
  logic [ WAIT_W-1:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      wait_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + COUNT_W'(i_accept) - COUNT_W'(i_complete);
      if (i_complete || outstanding_r == '0) begin
        wait_r <= '0;
      end else if (wait_r != '1) begin
        wait_r <= wait_r + 1'b1;
      end
    end
  end

  p_no_extra_completion :
  assert property (@(posedge i_clk) !i_rst_n || !i_complete || outstanding_r != '0);

  p_completion_within_bound :
  assert property (@(posedge i_clk) !i_rst_n || int'(wait_r) < BOUND);

endmodule
