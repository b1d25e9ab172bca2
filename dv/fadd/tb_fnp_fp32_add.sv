// Streams generated adds through fnp_fp32_add and checks every result bit for bit
module tb_fnp_fp32_add;
  import fnp_pkg::*;

  localparam int IDLE_EVERY = 1009;
  localparam int EDGE_RESET_EVERY = 10007;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [FP32_W-1:0] in_a;
  logic in_a_present;
  logic [FP32_W-1:0] in_b;
  logic in_b_present;
  logic out_valid;
  logic [FP32_W-1:0] out_sum;
  logic out_present;

  fnp_fp32_add u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (in_valid),
      .i_a        (in_a),
      .i_a_present(in_a_present),
      .i_b        (in_b),
      .i_b_present(in_b_present),
      .o_valid    (out_valid),
      .o_sum      (out_sum),
      .o_present  (out_present)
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
    logic a_present;
    logic [FP32_W-1:0] b;
    logic b_present;
    logic present;
    logic [FP32_W-1:0] sum;
  } add_t;

  add_t pending [$];
  int   errors;
  int   checked;
  int   dropped;

  task automatic report(input add_t op, input string what);
    errors++;
    if (errors <= 20) begin
      $error("case %0d: %s (a %b:%h b %b:%h) expected %b:%h, seen %b:%h", op.index, what,
             op.a_present, op.a, op.b_present, op.b, op.present, op.sum, out_present, out_sum);
    end
  endtask

  // Outputs are sampled at the falling edge
  task automatic check_outputs();
    add_t op;
    if (!out_valid) begin
      if (pending.size() > 0 && edges >= pending[0].issue_cycle + longint'(FADD_LATENCY)) begin
        op = pending.pop_front();
        report(op, "no result after FADD_LATENCY cycles");
      end
      return;
    end
    if (pending.size() == 0) begin
      errors++;
      $error("result %h with no add in flight", out_sum);
      return;
    end
    op = pending.pop_front();
    if (edges != op.issue_cycle + longint'(FADD_LATENCY)) begin
      report(op, $sformatf("latency %0d", edges - op.issue_cycle));
    end else if (out_present !== op.present || (op.present && out_sum !== op.sum)) begin
      report(op, "wrong result");
    end
    checked++;
  endtask

  // A one-cycle reset that begins and ends at a clock edge, as the top-level
  // testbench drives it. An add is presented at the reset edge, where it is
  // dropped with the ones in flight.
  int edge_resets;
  int next_edge_reset;

  task automatic edge_reset();
    in_valid = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    check_outputs();
    in_valid = 1'b1;
    in_a_present = 1'b1;
    in_b_present = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    dropped += pending.size();
    pending.delete();
    edge_resets++;
  endtask

  int file;
  int fields;
  int index;
  logic [31:0] word[6];
  string path;
  add_t next;

  initial begin
    errors = 0;
    checked = 0;
    dropped = 0;
    index = 0;
    edge_resets = 0;
    next_edge_reset = EDGE_RESET_EVERY;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_a = '0;
    in_a_present = 1'b0;
    in_b = '0;
    in_b_present = 1'b0;

    if (!$value$plusargs("cases=%s", path)) begin
      $fatal(1, "TEST FAILED: no +cases=FILE given");
    end
    file = $fopen(path, "r");
    if (file == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s", path);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      check_outputs();

      // An idle cycle now and then, with the inputs scrambled
      if (index % IDLE_EVERY == IDLE_EVERY - 1 && in_valid) begin
        in_valid = 1'b0;
        in_a = ~in_a;
        continue;
      end
      if (index == next_edge_reset) begin
        next_edge_reset += EDGE_RESET_EVERY;
        edge_reset();
        continue;
      end

      fields = $fscanf(file, "%h %h %h %h %h %h\n", word[0], word[1], word[2], word[3], word[4],
                       word[5]);
      if (fields != 6) begin
        break;
      end
      next.issue_cycle = edges;
      next.index = index;
      next.a_present = word[0][0];
      next.a = word[1];
      next.b_present = word[2][0];
      next.b = word[3];
      next.present = word[4][0];
      next.sum = word[5];
      pending.push_back(next);
      in_valid = 1'b1;
      in_a = next.a;
      in_a_present = next.a_present;
      in_b = next.b;
      in_b_present = next.b_present;
      index++;
    end

    in_valid = 1'b0;
    repeat (FADD_LATENCY + 2) begin
      @(negedge clk);
      check_outputs();
    end
    $fclose(file);
    if (pending.size() != 0 || checked + dropped != index || index < 1000 || edge_resets == 0) begin
      errors++;
      $error("read %0d cases, checked %0d, dropped %0d, %0d never returned", index, checked,
             dropped, pending.size());
    end
    $display("fnp_fp32_add: %0d cases checked, %0d dropped by %0d resets", checked, dropped,
             edge_resets);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
