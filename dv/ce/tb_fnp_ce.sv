// Drives generated steps into fnp_ce, one line a cycle, and checks every output and its cycle
module tb_fnp_ce;
  import fnp_pkg::*;

  localparam int STIM_FIELDS = 28;
  localparam int EXPECT_FIELDS = 16;

  logic clk;
  logic rst_n;
  logic lanes_valid;
  logic [PE_DIM-1:0][BF16_W-1:0] a;
  logic [PE_DIM-1:0] a_present;
  logic [PE_DIM-1:0][BF16_W-1:0] b;
  logic [PE_DIM-1:0] b_present;
  logic ctl_valid;
  ce_ctl_t ctl;
  logic compute_valid;
  logic load_valid;
  logic out_valid;
  logic [PE_DIM-1:0][FP32_W-1:0] out_sum;
  logic [PE_DIM-1:0] out_present;
  acc_update_t out_update;

  fnp_ce u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_a_valid   (lanes_valid),
      .i_a         (a),
      .i_a_present (a_present),
      .i_b_valid   (lanes_valid),
      .i_b         (b),
      .i_b_present (b_present),
      .i_ctl_valid (compute_valid),
      .i_ctl       (ctl),
      .i_load_valid(load_valid),
      .i_load      (ctl),
      .o_valid     (out_valid),
      .o_sum       (out_sum),
      .o_present   (out_present),
      .o_update    (out_update)
  );

  // Preload lines go to the engine's preload port
  assign compute_valid = ctl_valid && ctl.kind == STEP_COMPUTE;
  assign load_valid = ctl_valid && ctl.kind == STEP_PRELOAD;

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint edges;
  initial edges = 0;
  always @(posedge clk) edges <= edges + 1;

  typedef struct {
    longint cycle;
    logic [PE_DIM-1:0][FP32_W-1:0] lane_sum;
    logic [PE_DIM-1:0] present;
    acc_update_t update;
  } result_t;

  result_t expected[$];
  int errors;
  int checked;
  longint base;

  function automatic acc_update_t make_update(input logic [31:0] field[10]);
    acc_update_t update;
    update.row = acc_row_t'(field[0]);
    update.op = acc_op_e'(field[1][1:0]);
    update.drain = field[2][0];
    update.drain_fp32 = field[3][0];
    update.drain_addr = umem_addr_t'(field[4]);
    update.lane_offset = field[5][ACC_BANK_IDX_W-1:0];
    update.reduce_log2 = field[6][2:0];
    update.out_lanes = field[7][LANE_IDX_W:0];
    update.tag = sb_tag_t'(field[8]);
    update.last = field[9][0];
    return update;
  endfunction

  // Outputs are read at the falling edge, half a cycle after they change
  task automatic check_outputs();
    result_t want;
    if (expected.size() > 0 && edges > base + expected[0].cycle) begin
      want = expected.pop_front();
      errors++;
      $error("output due in cycle %0d is missing", want.cycle);
    end
    if (!out_valid) begin
      return;
    end
    if (expected.size() == 0) begin
      errors++;
      $error("cycle %0d: output with none expected", edges - base);
      return;
    end
    want = expected[0];
    if (edges != base + want.cycle) begin
      errors++;
      $error("cycle %0d: output, the next one is due in cycle %0d", edges - base, want.cycle);
      return;
    end
    void'(expected.pop_front());
    checked++;
    if (out_sum !== want.lane_sum || out_present !== want.present || out_update !== want.update) begin
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: sums %h present %b update %h, expected %h %b %h", want.cycle, out_sum,
               out_present, out_update, want.lane_sum, want.present, want.update);
      end
    end
  endtask

  int stim_file;
  int expect_file;
  int fields;
  int lines;
  logic [31:0] word[STIM_FIELDS];
  logic [31:0] update_field[10];
  result_t item;
  string stim_path;
  string expect_path;

  initial begin
    errors = 0;
    checked = 0;
    lines = 0;
    base = 0;
    rst_n = 1'b0;
    lanes_valid = 1'b0;
    ctl_valid = 1'b0;
    ctl = '0;
    a = '0;
    a_present = '0;
    b = '0;
    b_present = '0;

    if (!$value$plusargs(
            "stimulus=%s", stim_path
        ) || !$value$plusargs(
            "expected=%s", expect_path
        )) begin
      $fatal(1, "TEST FAILED: +stimulus=FILE and +expected=FILE are required");
    end
    stim_file   = $fopen(stim_path, "r");
    expect_file = $fopen(expect_path, "r");
    if (stim_file == 0 || expect_file == 0) begin
      $fatal(1, "TEST FAILED: cannot open %s or %s", stim_path, expect_path);
    end

    forever begin
      fields = $fscanf(
          expect_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          word[0],
          word[1],
          word[2],
          word[3],
          word[4],
          word[5],
          word[6],
          word[7],
          word[8],
          word[9],
          word[10],
          word[11],
          word[12],
          word[13],
          word[14],
          word[15]
      );
      if (fields != EXPECT_FIELDS) begin
        break;
      end
      item.cycle = longint'(word[0]);
      for (int lane = 0; lane < PE_DIM; lane++) begin
        item.lane_sum[lane] = word[1+lane];
      end
      item.present = word[5][PE_DIM-1:0];
      for (int field = 0; field < 10; field++) begin
        update_field[field] = word[6+field];
      end
      item.update = make_update(update_field);
      expected.push_back(item);
    end
    $fclose(expect_file);
    $display("fnp_ce: %0d outputs expected", expected.size());

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    base = edges;

    forever begin
      fields = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          word[0],
          word[1],
          word[2],
          word[3],
          word[4],
          word[5],
          word[6],
          word[7],
          word[8],
          word[9],
          word[10],
          word[11],
          word[12],
          word[13],
          word[14],
          word[15],
          word[16],
          word[17],
          word[18],
          word[19],
          word[20],
          word[21],
          word[22],
          word[23],
          word[24],
          word[25],
          word[26],
          word[27]
      );
      if (fields != STIM_FIELDS) begin
        break;
      end
      rst_n = !word[0][1];
      ctl_valid = word[0][0];
      lanes_valid = word[0][0];
      ctl.mode = mode_e'(word[1][1:0]);
      ctl.kind = step_kind_e'(word[2][0]);
      ctl.slot = word[3][1:0];
      ctl.pe_index = word[4][1:0];
      ctl.first = word[5][0];
      ctl.last = word[6][0];
      for (int field = 0; field < 10; field++) begin
        update_field[field] = word[7+field];
      end
      ctl.update = make_update(update_field);
      ctl.drain_pitch = umem_addr_t'(word[17]);
      for (int lane = 0; lane < PE_DIM; lane++) begin
        a[lane] = word[18+lane][BF16_W-1:0];
        b[lane] = word[23+lane][BF16_W-1:0];
      end
      a_present = word[22][PE_DIM-1:0];
      b_present = word[27][PE_DIM-1:0];
      lines++;
      @(negedge clk);
      check_outputs();
    end

    ctl_valid   = 1'b0;
    lanes_valid = 1'b0;
    repeat (CE_CHAIN_LATENCY + 2) begin
      @(negedge clk);
      check_outputs();
    end
    $fclose(stim_file);
    if (expected.size() != 0) begin
      errors++;
      $error("%0d outputs never arrived", expected.size());
    end
    if (checked < 100) begin
      errors++;
      $error("only %0d outputs checked", checked);
    end
    $display("fnp_ce: %0d cycles driven, %0d outputs checked", lines, checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
