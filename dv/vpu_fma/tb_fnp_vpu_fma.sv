// Streams generated multiply-adds through fnp_vpu_fma and checks every result bit for bit
module tb_fnp_vpu_fma;
  import fnp_pkg::*;
  import fnp_tb_lane_cases_pkg::*;

  // One cycle in GAP_ONE_IN is left idle, with the operands scrambled
  localparam int GAP_ONE_IN = 13;
  localparam int MIN_CASES = 400000;

  // Reset is applied in mid-traffic every RESET_EVERY cases
  localparam int RESET_EVERY = 40000;
  localparam int RESET_CYCLES_MAX = 4;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [FP32_W-1:0] in_a;
  logic [FP32_W-1:0] in_b;
  logic [FP32_W-1:0] in_c;
  logic out_valid;
  logic [FP32_W-1:0] out_result;

  fnp_vpu_fma u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (in_valid),
      .i_a     (in_a),
      .i_b     (in_b),
      .i_c     (in_c),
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
    logic [FP32_W-1:0] a;
    logic [FP32_W-1:0] b;
    logic [FP32_W-1:0] c;
    logic [FP32_W-1:0] result;
  } fma_t;

  fma_t pending [$];
  int   errors;
  int   checked;
  int   dropped;
  int   resets;

  task automatic report(input fma_t op, input string what);
    errors++;
    if (errors <= 20) begin
      $error("case %0d: %s (a %h b %h c %h) expected %h, seen %h", op.index, what, op.a, op.b,
             op.c, op.result, out_result);
    end
  endtask

  // Outputs are sampled at the falling edge
  task automatic check_outputs();
    fma_t op;
    if (!out_valid) begin
      if (pending.size() > 0 && edges >= pending[0].issue_cycle + longint'(VPU_FMA_LATENCY)) begin
        op = pending.pop_front();
        report(op, "no result after VPU_FMA_LATENCY cycles");
      end
      return;
    end
    if (pending.size() == 0) begin
      errors++;
      $error("result %h with no operation in flight", out_result);
      return;
    end
    op = pending.pop_front();
    if (edges != op.issue_cycle + longint'(VPU_FMA_LATENCY)) begin
      report(op, $sformatf("latency %0d", edges - op.issue_cycle));
    end else if (out_result !== op.result) begin
      report(op, "wrong result");
    end
    checked++;
  endtask

  // Operations in flight when reset is asserted are lost, operations offered
  // during reset are ignored, and no result may come out until new operations
  // arrive after it
  task automatic apply_reset();
    int cycles;
    dropped += pending.size();
    pending.delete();
    resets++;
    cycles = $urandom_range(RESET_CYCLES_MAX, 1);
    rst_n  = 1'b0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      in_valid = 1'($urandom_range(1));
      in_a = $urandom();
      in_b = $urandom();
      in_c = $urandom();
      @(negedge clk);
      check_outputs();
    end
    rst_n = 1'b1;
  endtask

  int file;
  int expected_count;
  int index;
  case_t words;
  fma_t next;

  initial begin
    errors = 0;
    checked = 0;
    dropped = 0;
    resets = 0;
    index = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_a = '0;
    in_b = '0;
    in_c = '0;

    file = open_cases(expected_count);

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      check_outputs();

      // The first case after a reset goes in on the first cycle out of it
      if (index > 0 && index % RESET_EVERY == 0 && resets < index / RESET_EVERY) begin
        apply_reset();
      end else if ($urandom_range(GAP_ONE_IN - 1) == 0) begin
        in_valid = 1'b0;
        in_a = $urandom();
        in_b = $urandom();
        in_c = $urandom();
        continue;
      end

      if (!read_case(file, words)) begin
        break;
      end
      next.issue_cycle = edges;
      next.index = index;
      next.a = words[0];
      next.b = words[1];
      next.c = words[2];
      next.result = words[3];
      pending.push_back(next);
      in_valid = 1'b1;
      in_a = next.a;
      in_b = next.b;
      in_c = next.c;
      index++;
    end

    in_valid = 1'b0;
    repeat (VPU_FMA_LATENCY + 2) begin
      @(negedge clk);
      check_outputs();
    end
    $fclose(file);
    if (pending.size() != 0 || checked + dropped != index || index != expected_count ||
        checked < MIN_CASES || resets != index / RESET_EVERY || dropped == 0) begin
      errors++;
      $error("read %0d of %0d cases, checked %0d, %0d lost to %0d resets, %0d never returned",
             index, expected_count, checked, dropped, resets, pending.size());
    end
    $display("fnp_vpu_fma: %0d cases checked, %0d lost to %0d resets in mid-traffic", checked,
             dropped, resets);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
