// Random traffic through fnp_skid against an in-order model
module tb_fnp_skid #(
    parameter int WIDTH = 24,
    parameter int CYCLES = 20000,
    parameter int RESET_AT = 9000,
    parameter int EDGE_RESET_AT = 13000,
    parameter int BLOCKING_RESET_AT = 16000
);

  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  fnp_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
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

  // Scoreboard
  logic [WIDTH-1:0] expected[$];
  int errors;
  logic in_taken;
  int transfers;
  int streaming_cycles;
  logic out_ready_seen_r;

  always @(posedge clk) begin
    in_taken = in_valid && in_ready;
    if (rst_n) begin
      // Ready must follow the occupancy of the previous cycle
      if (expected.size() > 2) begin
        $error("%0d transfers held, the buffer has two entries", expected.size());
        errors++;
      end
      if (out_valid != (expected.size() > 0)) begin
        $error("valid %b with %0d held", out_valid, expected.size());
        errors++;
      end
      if (out_valid && out_ready) begin
        if (out_data !== expected[0]) begin
          $error("output %h, expected %h", out_data, expected[0]);
          errors++;
        end
        void'(expected.pop_front());
        transfers++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
      if (in_valid && in_ready && out_valid && out_ready) begin
        streaming_cycles++;
      end
      if (!in_ready && !(out_valid && !out_ready_seen_r)) begin
        $error("ready low without a stall in the cycle before");
        errors++;
      end
      out_ready_seen_r <= out_ready;
    end else begin
      expected.delete();
      out_ready_seen_r <= 1'b1;
    end
  end

  // Stimulus
  int   push_percent;
  int   pop_percent;
  logic edge_reset_seen;
  logic blocking_reset_seen;

  initial begin
    errors = 0;
    transfers = 0;
    streaming_cycles = 0;
    edge_reset_seen = 1'b0;
    blocking_reset_seen = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int step = 0; step < CYCLES; step++) begin
      @(posedge clk);

      // One-cycle resets that start and end at a clock edge, by nonblocking
      // and by blocking assignments, with both entries held when they come
      if (step == EDGE_RESET_AT) begin
        rst_n <= 1'b0;
      end else if (step == EDGE_RESET_AT + 1) begin
        rst_n <= 1'b1;
      end
      if (step == BLOCKING_RESET_AT) begin
        rst_n = 1'b0;
      end else if (step == BLOCKING_RESET_AT + 1) begin
        rst_n = 1'b1;
      end

      #0.5;
      if (step % 500 == 0) begin
        push_percent = $urandom_range(20, 100);
        pop_percent  = $urandom_range(20, 100);
      end
      if (!in_valid || in_taken) begin
        in_valid = ($urandom_range(99) < push_percent);
        in_data  = WIDTH'($urandom());
      end
      out_ready = ($urandom_range(99) < pop_percent);
      if ((step >= EDGE_RESET_AT - 4 && step <= EDGE_RESET_AT + 1)
          || (step >= BLOCKING_RESET_AT - 4 && step <= BLOCKING_RESET_AT + 1)) begin
        in_valid  = 1'b1;
        out_ready = 1'b0;
      end
      if (step == EDGE_RESET_AT) begin
        if (expected.size() != 2) begin
          $error("%0d entries held at the one-cycle reset", expected.size());
          errors++;
        end
        edge_reset_seen = 1'b1;
      end
      if (step == BLOCKING_RESET_AT - 1) begin
        if (expected.size() != 2) begin
          $error("%0d entries held at the blocking one-cycle reset", expected.size());
          errors++;
        end
        blocking_reset_seen = 1'b1;
      end

      // Reset in mid-traffic
      if (step >= RESET_AT && step < RESET_AT + 2) begin
        rst_n = 1'b0;
      end else if (step == RESET_AT + 2) begin
        rst_n = 1'b1;
      end
      if (!rst_n) begin
        in_valid = 1'b0;
      end
    end

    @(posedge clk);
    if (!edge_reset_seen || !blocking_reset_seen) begin
      $error("a one-cycle reset did not take place");
      errors++;
    end
    if (transfers < CYCLES / 10 || streaming_cycles < CYCLES / 100) begin
      $error("weak traffic: %0d transfers, %0d streaming cycles", transfers, streaming_cycles);
      errors++;
    end
    $display("fnp_skid: %0d transfers, %0d streaming cycles", transfers, streaming_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
