// Round-robin arbiter with a one-hot grant
//
// The requesters above the last accepted one go first, then the rest from
// index 0 up. The grant is combinational from i_req and a registered priority
// mask, and the mask moves only when the caller asserts i_accept, so a grant
// that is not taken keeps its turn. With a request held, it is granted within
// N accepted grants.
module fnp_rr_arb #(
    parameter int N = 4,
    parameter int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [          N-1:0] i_req,
    input  logic                   i_accept,
    output logic [          N-1:0] o_grant,
    output logic [INDEX_WIDTH-1:0] o_index
);

  logic [N-1:0] priority_mask_r;
  logic [N-1:0] priority_mask_nxt;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  // Lowest set bit, first among the masked requesters
  assign masked_req = i_req & priority_mask_r;
  assign masked_grant = masked_req & (~masked_req + 1'b1);
  assign plain_grant = i_req & (~i_req + 1'b1);
  assign o_grant = (masked_req != '0) ? masked_grant : plain_grant;

  always_comb begin
    o_index = '0;
    for (int requester = 0; requester < N; requester++) begin
      if (o_grant[requester]) begin
        o_index = o_index | INDEX_WIDTH'(requester);
      end
    end
  end

  // After an accept, every requester above the granted one goes first
  always_comb begin
    priority_mask_nxt = priority_mask_r;
    if (i_accept && o_grant != '0) begin
      priority_mask_nxt = ~(o_grant | (o_grant - 1'b1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      priority_mask_r <= '1;
    end else begin
      priority_mask_r <= priority_mask_nxt;
    end
  end

`ifndef SYNTHESIS
  // Checks
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("fnp_rr_arb: grant %b is not one-hot", o_grant);

  a_grant_to_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0)
  else $error("fnp_rr_arb: grant %b without a request %b", o_grant, i_req);

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req != '0 |-> o_grant != '0)
  else $error("fnp_rr_arb: requests %b with no grant", i_req);

  // Accepted grants that went past each waiting requester
  int passed_over[N];

  always_ff @(posedge i_clk) begin
    for (int requester = 0; requester < N; requester++) begin
      if (!i_rst_n || !i_req[requester] || (o_grant[requester] && i_accept)) begin
        passed_over[requester] <= 0;
      end else if (i_accept && o_grant != '0) begin
        passed_over[requester] <= passed_over[requester] + 1;
      end
    end
  end

  for (genvar requester = 0; requester < N; requester++) begin : g_fairness
    a_granted_within_n :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_over[requester] < N)
    else $error("fnp_rr_arb: requester %0d passed over %0d times", requester, N);
  end
`endif

endmodule
