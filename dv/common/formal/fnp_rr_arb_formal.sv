// Proof harness of fnp_rr_arb: one-hot grant to a requester, and every held
// request granted within N accepted grants
module fnp_rr_arb_formal #(
    parameter int N = 4
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_accept
);

  localparam int INDEX_WIDTH = $clog2(N);

  logic [N-1:0] o_grant;
  logic [INDEX_WIDTH-1:0] o_index;

  fnp_rr_arb #(
      .N(N)
  ) u_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_req),
      .i_accept(i_accept),
      .o_grant (o_grant),
      .o_index (o_index)
  );

  // Start in reset
  logic started_r = 1'b0;
  always_ff @(posedge i_clk) started_r <= 1'b1;
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Accepted grants that went to others while each request waited
  logic [3:0] passed_over_r[N];
  for (genvar requester = 0; requester < N; requester++) begin : g_wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_req[requester] || (o_grant[requester] && i_accept)) begin
        passed_over_r[requester] <= '0;
      end else if (i_accept && o_grant != '0) begin
        passed_over_r[requester] <= passed_over_r[requester] + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (started_r && i_rst_n) begin
        assert (passed_over_r[requester] < N);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      assert ((o_grant & (o_grant - 1'b1)) == '0);
      assert ((o_grant & ~i_req) == '0);
      assert ((i_req == '0) || (o_grant != '0));
      assert ((o_grant == '0) || (o_grant == (N'(1) << o_index)));
    end
  end

endmodule
