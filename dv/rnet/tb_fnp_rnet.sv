// Streams generated reductions through fnp_rnet and checks every output lane bit for bit
module tb_fnp_rnet;
  import fnp_pkg::*;

  parameter int LANES = 16;

  localparam int LATENCY = rnet_latency(LANES);
  localparam int EDGE_RESET_EVERY = 97;

  logic clk;
  logic rst_n;
  logic abort;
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
      .i_abort  (abort),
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
  int dropped;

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
          $error("reduction %0d (p %0d g %0d pair %b) lane %0d: expected %b:%h, seen %b:%h",
                 expected.index, expected.update.reduce_pos, expected.update.reduce_log2,
                 expected.update.pair, lane, expected.present[lane], expected.lanes[lane],
                 out_present[lane], out_lanes[lane]);
        end
      end
    end
  endtask

  int file;
  int fields;
  int index;
  int group_log2;
  int group_pos;
  int pair;
  int second;
  int halves;
  string word;
  logic [31:0] present_word;
  logic [31:0] value_word;
  string path;
  reduction_t next;
  acc_update_t held_update;

  // Descriptor with random fields around the reduction fields
  function automatic acc_update_t random_update();
    logic [$bits(acc_update_t)-1:0] bits;
    for (int bit_index = 0; bit_index < $bits(acc_update_t); bit_index++) begin
      bits[bit_index] = 1'($urandom_range(1));
    end
    return acc_update_t'(bits);
  endfunction

  // A one-cycle reset that begins and ends at a clock edge, as the top-level
  // testbench drives it, never between the halves of a pair. A reduction is
  // presented at the reset edge, where it is dropped with the ones in flight.
  int   edge_resets;
  int   next_edge_reset;
  logic pair_open;

  task automatic edge_reset();
    in_valid = 1'b0;
    @(posedge clk);
    rst_n <= 1'b0;
    @(negedge clk);
    check_outputs();
    in_valid = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    dropped += pending.size();
    pending.delete();
    edge_resets++;
  endtask

  task automatic idle_and_check(input int cycles);
    in_valid = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check_outputs();
    end
  endtask

  initial begin
    errors = 0;
    checked = 0;
    dropped = 0;
    index = 0;
    halves = 0;
    edge_resets = 0;
    next_edge_reset = EDGE_RESET_EVERY;
    pair_open = 1'b0;
    rst_n = 1'b0;
    abort = 1'b0;
    in_valid = 1'b0;
    in_lanes = '0;
    in_present = '0;
    in_update = '0;
    held_update = '0;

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
      abort = 1'b0;

      // Every seventh reduction follows an idle cycle
      if (index % 7 == 6 && in_valid) begin
        in_valid = 1'b0;
        in_lanes = ~in_lanes;
        continue;
      end
      if (index >= next_edge_reset && !pair_open) begin
        next_edge_reset += EDGE_RESET_EVERY;
        edge_reset();
        continue;
      end

      fields = $fscanf(file, "%s", word);
      if (fields != 1) begin
        break;
      end

      // Abort once the pipeline has emptied, so that a held half is dropped
      if (word == "abort") begin
        idle_and_check(LATENCY + 1);
        abort = 1'b1;
        pair_open = 1'b0;
        continue;
      end
      if (word != "reduce") begin
        $fatal(1, "TEST FAILED: unknown record '%s' in the case file", word);
      end

      fields = $fscanf(file, "%d %d %d %d", group_log2, group_pos, pair, second);
      if (fields != 4) begin
        $fatal(1, "TEST FAILED: case file cut short at reduction %0d", index);
      end
      in_update = random_update();
      in_update.reduce_log2 = LOG2_FIELD_W'(group_log2);
      in_update.reduce_pos = LOG2_FIELD_W'(group_pos);
      in_update.pair = pair[0];
      in_update.pair_second = second[0];
      if (pair != 0 && second != 0) begin
        in_update.row = held_update.row;
        in_update.lane_offset = held_update.lane_offset;
        in_update.tag = held_update.tag;
      end else if (pair != 0) begin
        held_update = in_update;
      end
      next.index = index;
      next.issue_cycle = edges;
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
      if (pair != 0 && second == 0) begin
        halves++;
      end else begin
        pending.push_back(next);
      end
      if (pair != 0) begin
        pair_open = (second == 0);
      end
      in_valid = 1'b1;
      index++;
    end

    idle_and_check(LATENCY + 2);
    $fclose(file);
    if (pending.size() != 0 || checked + dropped + halves != index || checked < 100 || halves < 10
        || edge_resets == 0) begin
      errors++;
      $error(
          "read %0d reductions with %0d first halves, checked %0d, dropped %0d, %0d never returned",
          index, halves, checked, dropped, pending.size());
    end
    $display("fnp_rnet: %0d reductions of %0d lanes checked, beside %0d first halves of pairs",
             checked, LANES, halves);
    $display("fnp_rnet: %0d reductions dropped by %0d resets", dropped, edge_resets);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
