// Streams generated divides and square roots through fnp_vpu_divsqrt and checks every result
module tb_fnp_vpu_divsqrt;
  import fnp_pkg::*;
  import fnp_tb_lane_cases_pkg::*;

  localparam int MIN_CASES = 1000;
  localparam int IDLE_ONE_IN = 8;
  localparam int DRAIN_ONE_IN = 4000;
  localparam int RESET_CYCLES = 3;
  localparam int RESET_AT_DEFAULT = 100000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_sqrt;
  logic [FP32_W-1:0] in_a;
  logic [FP32_W-1:0] in_b;
  logic out_valid;
  logic [FP32_W-1:0] out_result;

  fnp_vpu_divsqrt u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid),
      .i_sqrt  (in_sqrt),
      .i_a     (in_a),
      .i_b     (in_b),
      .o_valid (out_valid),
      .o_result(out_result)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint edges;
  initial edges = 0;
  always @(posedge clk) edges <= edges + 1;

  typedef struct {
    longint issue_cycle;
    int index;
    logic sqrt;
    logic [FP32_W-1:0] a;
    logic [FP32_W-1:0] b;
    logic [FP32_W-1:0] result;
  } operation_t;

  operation_t pending[$];
  int errors;
  int checked;
  int dropped;
  int square_roots;

  task automatic report(input operation_t op, input string what);
    errors++;
    if (errors <= 20) begin
      $error("case %0d: %s (%s %h %h) expected %h, seen %h", op.index, what,
             op.sqrt ? "sqrt" : "div", op.a, op.b, op.result, out_result);
    end
  endtask

  // Outputs are sampled at the falling edge
  task automatic check_outputs();
    operation_t op;
    if (!out_valid) begin
      if (pending.size() > 0
          && edges >= pending[0].issue_cycle + longint'(VPU_DIVSQRT_LATENCY)) begin
        op = pending.pop_front();
        report(op, "no result after VPU_DIVSQRT_LATENCY cycles");
      end
      return;
    end
    if (pending.size() == 0) begin
      errors++;
      $error("result %h with no operation in flight", out_result);
      return;
    end
    op = pending.pop_front();
    if (edges != op.issue_cycle + longint'(VPU_DIVSQRT_LATENCY)) begin
      report(op, $sformatf("latency %0d", edges - op.issue_cycle));
    end else if (out_result !== op.result) begin
      report(op, "wrong result");
    end
    checked++;
    square_roots += int'(op.sqrt);
  endtask

  // Idle inputs carry random values, which must not reach any result
  task automatic idle();
    in_valid = 1'b0;
    in_sqrt  = 1'($urandom);
    in_a     = $urandom;
    in_b     = $urandom;
  endtask

  // Operations in flight are lost, and operations offered during reset are refused
  task automatic reset_in_traffic();
    dropped += pending.size();
    pending.delete();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      in_valid = 1'b1;
      in_sqrt  = 1'($urandom);
      in_a     = $urandom;
      in_b     = $urandom;
      @(negedge clk);
      check_outputs();
    end
    rst_n = 1'b1;
  endtask

  int file;
  int index;
  int gap;
  int reset_at;
  int expected_cases;
  logic reset_done;
  case_t words;
  operation_t next;

  initial begin
    errors = 0;
    checked = 0;
    dropped = 0;
    square_roots = 0;
    index = 0;
    gap = 0;
    reset_done = 1'b0;
    rst_n = 1'b0;
    idle();

    if (!$value$plusargs("reset_at=%d", reset_at)) begin
      reset_at = RESET_AT_DEFAULT;
    end
    file = open_cases(expected_cases);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      check_outputs();

      if (index == reset_at && !reset_done) begin
        reset_in_traffic();
        reset_done = 1'b1;
      end else if (gap > 0) begin
        gap--;
        idle();
        continue;
      end else if ($urandom_range(DRAIN_ONE_IN - 1) == 0) begin
        // Now and then the pipeline runs empty
        gap = VPU_DIVSQRT_LATENCY + int'($urandom_range(3));
        idle();
        continue;
      end else if ($urandom_range(IDLE_ONE_IN - 1) == 0) begin
        gap = int'($urandom_range(2));
        idle();
        continue;
      end

      if (!read_case(file, words)) begin
        break;
      end
      next.issue_cycle = edges;
      next.index = index;
      next.sqrt = words[0][0];
      next.a = words[1];
      next.b = words[2];
      next.result = words[3];
      pending.push_back(next);
      in_valid = 1'b1;
      in_sqrt = next.sqrt;
      in_a = next.a;
      in_b = next.b;
      index++;
    end

    idle();
    repeat (VPU_DIVSQRT_LATENCY + 2) begin
      @(negedge clk);
      check_outputs();
    end
    $fclose(file);
    if (pending.size() != 0 || checked + dropped != index || index != expected_cases
        || index < MIN_CASES) begin
      errors++;
      $error("read %0d of %0d cases, checked %0d, dropped %0d, %0d never returned", index,
             expected_cases, checked, dropped, pending.size());
    end
    if (!reset_done) begin
      errors++;
      $error("the case file ended before the reset at case %0d", reset_at);
    end
    $display("fnp_vpu_divsqrt: %0d cases checked (%0d square roots), %0d dropped by a reset",
             checked, square_roots, dropped);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
