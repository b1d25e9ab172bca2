// Random requests into fnp_rr_arb against a round-robin reference
//
// Requesters hold a request until it is granted and accepted. The reference
// searches upward from the requester after the last accepted one.
module tb_fnp_rr_arb #(
    parameter int N = 5,
    parameter int CYCLES = 20000,
    parameter int RESET_AT = 11000
);

  localparam int INDEX_WIDTH = (N > 1) ? $clog2(N) : 1;
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  logic clk;
  logic rst_n;
  logic [N-1:0] req;
  logic accept;
  logic [N-1:0] grant;
  logic [INDEX_WIDTH-1:0] index;

  fnp_rr_arb #(
      .N(N)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_req   (req),
      .i_accept(accept),
      .o_grant (grant),
      .o_index (index)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // Watchdog
  int cycle;
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "TEST FAILED: watchdog after %0d cycles", cycle);
    end
  end

  // Reference and scoreboard
  int last_accepted;
  int errors;
  int accepts;
  int longest_wait;
  int waited[N];
  logic [N-1:0] taken;

  function automatic logic [N-1:0] reference_grant(logic [N-1:0] requests, int last);
    for (int offset = 1; offset <= N; offset++) begin
      int candidate = (last + offset) % N;
      if (requests[candidate]) begin
        return N'(1) << candidate;
      end
    end
    return '0;
  endfunction

  always @(posedge clk) begin
    taken = '0;
    if (rst_n) begin
      if (grant !== reference_grant(req, last_accepted)) begin
        $error("grant %b for requests %b after %0d, expected %b", grant, req, last_accepted,
               reference_grant(req, last_accepted));
        errors++;
      end
      if (grant != '0 && (N'(1) << index) != grant) begin
        $error("index %0d does not match grant %b", index, grant);
        errors++;
      end
      for (int requester = 0; requester < N; requester++) begin
        if (req[requester]) begin
          waited[requester]++;
        end
      end
      if (accept && grant != '0) begin
        for (int requester = 0; requester < N; requester++) begin
          if (grant[requester]) begin
            last_accepted = requester;
            if (waited[requester] > longest_wait) begin
              longest_wait = waited[requester];
            end
            waited[requester] = 0;
          end
        end
        taken = grant;
        accepts++;
      end
    end else begin
      last_accepted = N - 1;
      for (int requester = 0; requester < N; requester++) begin
        waited[requester] = 0;
      end
    end
  end

  // Stimulus
  int request_percent;
  int accept_percent;

  initial begin
    errors = 0;
    accepts = 0;
    longest_wait = 0;
    rst_n = 1'b0;
    req = '0;
    accept = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int step = 0; step < CYCLES; step++) begin
      @(posedge clk);
      #0.5;
      if (step % 700 == 0) begin
        request_percent = $urandom_range(5, 100);
        accept_percent  = $urandom_range(30, 100);
      end
      for (int requester = 0; requester < N; requester++) begin
        if (!req[requester] || taken[requester]) begin
          req[requester] = ($urandom_range(99) < request_percent);
        end
      end
      accept = ($urandom_range(99) < accept_percent);

      // Reset in mid-traffic
      rst_n  = !(step >= RESET_AT && step < RESET_AT + 2);
      if (!rst_n) begin
        req = '0;
      end
    end

    @(posedge clk);
    if (accepts < CYCLES / 10) begin
      $error("weak traffic: %0d accepts", accepts);
      errors++;
    end
    $display("fnp_rr_arb N=%0d: %0d accepts, longest wait %0d cycles", N, accepts, longest_wait);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
