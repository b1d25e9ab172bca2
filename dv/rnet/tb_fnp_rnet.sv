// Streams generated reductions through fnp_rnet and checks every output lane bit for bit
module tb_fnp_rnet;
  import fnp_pkg::*;

  parameter int LANES = 16;

  localparam int LATENCY = rnet_latency(LANES);

  logic clk;
  logic rst_n;
  logic in_valid;
  logic [LANES-1:0][FP32_W-1:0] in_lanes;
  logic [LANES-1:0] in_present;
  acc_update_t in_update;
  logic out_valid;
  logic [LANES-1:0][FP32_W-1:0] out_lanes;
  logic [LANES-1:0] out_present;
  acc_update_t out_update;

  fnp_rnet #(
      .LANES(LANES)
  ) u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_valid  (in_valid),
      .i_lanes  (in_lanes),
      .i_present(in_present),
      .i_update (in_update),
      .o_valid  (out_valid),
      .o_lanes  (out_lanes),
      .o_present(out_present),
      .o_update (out_update)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint edges;
  initial edges = 0;
  always @(posedge clk) edges <= edges + 1;

  typedef struct {
    longint issue_cycle;
    int index;
    acc_update_t update;
    logic [LANES-1:0][FP32_W-1:0] lanes;
    logic [LANES-1:0] present;
  } reduction_t;

  reduction_t pending[$];
  int errors;
  int checked;

  task automatic check_outputs();
    reduction_t expected;
    if (!out_valid) begin
      if (pending.size() > 0 && edges >= pending[0].issue_cycle + longint'(LATENCY)) begin
        expected = pending.pop_front();
        errors++;
        $error("reduction %0d: no result after %0d cycles", expected.index, LATENCY);
      end
      return;
    end
    if (pending.size() == 0) begin
      errors++;
      $error("result with no reduction in flight");
      return;
    end
    expected = pending.pop_front();
    checked++;
    if (edges != expected.issue_cycle + longint'(LATENCY)) begin
      errors++;
      $error("reduction %0d: latency %0d", expected.index, edges - expected.issue_cycle);
    end
    if (out_update !== expected.update) begin
      errors++;
      $error("reduction %0d: update %h, expected %h", expected.index, out_update, expected.update);
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (out_present[lane] !== expected.present[lane]
          || (expected.present[lane] && out_lanes[lane] !== expected.lanes[lane])) begin
        errors++;
        if (errors <= 20) begin
          $error("reduction %0d (g %0d) lane %0d: expected %b:%h, seen %b:%h", expected.index,
                 expected.update.reduce_log2, lane, expected.present[lane], expected.lanes[lane],
                 out_present[lane], out_lanes[lane]);
        end
      end
    end
  endtask

  // Lane routing, as in the formal harness: an output lane is present exactly
  // when a present partial-sum lane of its group is
  function automatic logic [LANES-1:0] reached(input logic [LANES-1:0] present,
                                               input logic [2:0] group_log2);
    logic [LANES-1:0] result;
    result = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (present[lane]) begin
        result[(((lane>>2)>>group_log2)<<2)|(lane&3)] = 1'b1;
      end
    end
    return result;
  endfunction

  logic [LANES-1:0] sent_present[LATENCY];
  logic [2:0] sent_group[LATENCY];

  always_ff @(posedge clk) begin
    sent_present[0] <= in_present;
    sent_group[0]   <= in_update.reduce_log2;
    for (int depth = 1; depth < LATENCY; depth++) begin
      sent_present[depth] <= sent_present[depth-1];
      sent_group[depth]   <= sent_group[depth-1];
    end
  end

  a_lanes_reach_one_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_present == reached(
      sent_present[LATENCY-1], sent_group[LATENCY-1]
  ))
  else
    $error(
        "output presence %b, the partial-sum lanes reach %b",
        out_present,
        reached(
            sent_present[LATENCY-1], sent_group[LATENCY-1]
        )
    );

  int file;
  int fields;
  int index;
  int group_log2;
  logic [63:0] update_bits;
  logic [31:0] present_word;
  logic [31:0] value_word;
  string path;
  reduction_t next;

  initial begin
    errors = 0;
    checked = 0;
    index = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_lanes = '0;
    in_present = '0;
    in_update = '0;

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

      // Every seventh reduction follows an idle cycle
      if (index % 7 == 6 && in_valid) begin
        in_valid = 1'b0;
        in_lanes = ~in_lanes;
        continue;
      end

      fields = $fscanf(file, "%d %h\n", group_log2, update_bits);
      if (fields != 2) begin
        break;
      end
      next.index = index;
      next.issue_cycle = edges;
      in_update = acc_update_t'(update_bits[$bits(acc_update_t)-1:0]);
      in_update.reduce_log2 = 3'(group_log2);
      next.update = in_update;
      for (int lane = 0; lane < LANES; lane++) begin
        fields = $fscanf(file, "%h %h", present_word, value_word);
        in_present[lane] = present_word[0];
        in_lanes[lane] = value_word;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        fields = $fscanf(file, "%h %h", present_word, value_word);
        if (fields != 2) begin
          $fatal(1, "TEST FAILED: case file cut short at reduction %0d", index);
        end
        next.present[lane] = present_word[0];
        next.lanes[lane]   = value_word;
      end
      pending.push_back(next);
      in_valid = 1'b1;
      index++;
    end

    in_valid = 1'b0;
    repeat (LATENCY + 2) begin
      @(negedge clk);
      check_outputs();
    end
    $fclose(file);
    if (pending.size() != 0 || checked != index || index < 100) begin
      errors++;
      $error("read %0d reductions, checked %0d, %0d never returned", index, checked,
             pending.size());
    end
    $display("fnp_rnet: %0d reductions of %0d lanes checked", checked, LANES);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
