// Proof top: one bank's arbitration, every contender granted within the
// requester count
module fnp_umem_bank_formal (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [5:0]      i_req,
    input logic [5:0][1:0] i_row,
    input logic [5:0]      i_we,
    input logic [1:0][4:0] i_fetch_age,
    input logic            i_abort
);

  localparam int NUM_PORTS = 6;
  localparam int FETCH_A = 0;
  localparam int FETCH_B = 1;

  logic [NUM_PORTS-1:0] grant;
  logic rdata;

  fnp_umem_bank #(
      .NUM_PORTS (NUM_PORTS),
      .BANK_WORDS(4),
      .DATA_W    (1),
      .AGE_W     (5)
  ) u_bank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_req),
      .i_row      (i_row),
      .i_we       (i_we),
      .i_wdata    ('0),
      .i_fetch_age(i_fetch_age),
      .o_grant    (grant),
      .o_rdata    (rdata),
      .i_abort    (i_abort)
  );

  // Reset in the first cycle
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Contenders as the bank forms them: of two fetch heads the younger waits
  logic both_fetch;
  logic [NUM_PORTS-1:0] contender;

  assign both_fetch = i_req[FETCH_A] && i_req[FETCH_B];

  always_comb begin
    contender = i_req;
    if (both_fetch && i_fetch_age[FETCH_A] < i_fetch_age[FETCH_B]) contender[FETCH_B] = 1'b0;
    if (both_fetch && i_fetch_age[FETCH_B] < i_fetch_age[FETCH_A]) contender[FETCH_A] = 1'b0;
  end

  // Cycles each contender has waited
  logic [NUM_PORTS-1:0][3:0] wait_r;

  always_ff @(posedge i_clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!i_rst_n || !contender[port] || grant[port]) begin
        wait_r[port] <= '0;
      end else if (wait_r[port] != '1) begin
        wait_r[port] <= wait_r[port] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        assert (int'(wait_r[port]) < NUM_PORTS);
        assert (!grant[port] || i_req[port]);
      end
      assert ((grant & (grant - 1'b1)) == '0);
      assert (i_req == '0 || grant != '0);
    end
  end

  logic unused_ok;
  assign unused_ok = rdata;

endmodule
