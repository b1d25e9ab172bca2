// Random traffic through fnp_fifo against a queue model
module tb_fnp_fifo #(
    parameter int DEPTH = 4,
    parameter int WIDTH = 16,
    parameter int CYCLES = 20000,
    parameter int RESET_AT = 7000,
    parameter int MID_RESET_AT = 10000,
    parameter int EDGE_RESET_AT = 13000,
    parameter int BLOCKING_RESET_AT = 16000
);

  localparam int COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int WATCHDOG_CYCLES = CYCLES + 1000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [COUNT_WIDTH-1:0] count;

  fnp_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_count(count)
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
  int pushes;
  int pops;
  int full_cycles;

  always @(posedge clk) begin
    in_taken = in_valid && in_ready;
    if (rst_n) begin
      if (count != COUNT_WIDTH'(expected.size())) begin
        $error("count %0d, model holds %0d", count, expected.size());
        errors++;
      end
      if (in_ready != (expected.size() < DEPTH) || out_valid != (expected.size() > 0)) begin
        $error("ready %b valid %b with %0d held", in_ready, out_valid, expected.size());
        errors++;
      end
      if (expected.size() == DEPTH) begin
        full_cycles++;
      end
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $error("pop from an empty model");
          errors++;
        end else if (out_data !== expected[0]) begin
          $error("popped %h, expected %h", out_data, expected[0]);
          errors++;
          void'(expected.pop_front());
        end else begin
          void'(expected.pop_front());
        end
        pops++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        pushes++;
      end
    end else begin
      expected.delete();
    end
  end

  // Stimulus, with the producer holding a pending transfer
  int   push_percent;
  int   pop_percent;
  logic mid_reset_seen;
  logic edge_reset_seen;
  logic blocking_reset_seen;

  initial begin
    errors = 0;
    pushes = 0;
    pops = 0;
    full_cycles = 0;
    mid_reset_seen = 1'b0;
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

      // A one-cycle reset that starts and ends at a clock edge, with the
      // output held back so that entries are queued when it comes
      if (step == EDGE_RESET_AT) begin
        rst_n <= 1'b0;
      end else if (step == EDGE_RESET_AT + 1) begin
        rst_n <= 1'b1;
      end

      // The same with blocking assignments at the edge, which Verilator's
      // assertions and the flops see at different edges
      if (step == BLOCKING_RESET_AT) begin
        rst_n = 1'b0;
      end else if (step == BLOCKING_RESET_AT + 1) begin
        rst_n = 1'b1;
      end

      #0.5;
      if (step % 1000 == 0) begin
        push_percent = $urandom_range(10, 95);
        pop_percent  = $urandom_range(10, 95);
      end
      if (!in_valid || in_taken) begin
        in_valid = ($urandom_range(99) < push_percent);
        in_data  = WIDTH'($urandom());
      end
      out_ready = ($urandom_range(99) < pop_percent);
      if (step >= EDGE_RESET_AT - 2 * DEPTH - 2 && step <= EDGE_RESET_AT + 1) begin
        in_valid  = 1'b1;
        out_ready = 1'b0;
      end
      if (step == EDGE_RESET_AT) begin
        if (expected.size() == 0) begin
          $error("no entry queued at the one-cycle reset");
          errors++;
        end
        edge_reset_seen = 1'b1;
      end
      if (step >= MID_RESET_AT - 2 * DEPTH - 2 && step <= MID_RESET_AT + 1) begin
        in_valid  = 1'b1;
        out_ready = 1'b0;
      end
      if (step >= BLOCKING_RESET_AT - 2 * DEPTH - 2 && step <= BLOCKING_RESET_AT + 1) begin
        in_valid  = 1'b1;
        out_ready = 1'b0;
      end
      if (step == BLOCKING_RESET_AT - 1) begin
        if (count == '0) begin
          $error("no entry queued at the blocking one-cycle reset");
          errors++;
        end
        blocking_reset_seen = 1'b1;
      end

      // Reset in mid-traffic
      if (step == RESET_AT) begin
        rst_n = 1'b0;
      end else if (step == RESET_AT + 2) begin
        rst_n = 1'b1;
      end

      // A one-cycle reset driven between edges, with entries queued
      if (step == MID_RESET_AT) begin
        if (expected.size() == 0) begin
          $error("no entry queued at the one-cycle reset between edges");
          errors++;
        end
        mid_reset_seen = 1'b1;
        rst_n = 1'b0;
      end else if (step == MID_RESET_AT + 1) begin
        rst_n = 1'b1;
      end
      if (!rst_n) begin
        in_valid = 1'b0;
      end
    end

    @(posedge clk);
    if (!mid_reset_seen || !edge_reset_seen || !blocking_reset_seen) begin
      $error("a one-cycle reset did not take place");
      errors++;
    end
    if (pushes < CYCLES / 10 || pops < CYCLES / 10 || full_cycles == 0) begin
      $error("weak traffic: %0d pushes, %0d pops, %0d full cycles", pushes, pops, full_cycles);
      errors++;
    end
    $display("fnp_fifo DEPTH=%0d: %0d pushes, %0d pops, %0d full cycles", DEPTH, pushes, pops,
             full_cycles);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
