// Distribution network against the routing formulas of the specification
//
// The expected lane o is held lane T(q(o)), computed here from q and T as
// written, with the present bit from the source lane's row and column.
// Model vectors are packed because Verilator loses elements of unpacked
// arrays kept in a queue.
module tb_fnp_dnet #(
    parameter int LANES = 128,
    parameter int RANDOM_STEPS = 20000,
    // Offsets of each band and grid shape at full size, where all would take long
    parameter int SHAPE_OFFSETS = 16
);
  import fnp_pkg::*;

  localparam int LANE_BITS = $clog2(LANES);
  localparam int BLOCK_WORDS_P = LANES / 8;
  localparam int MAX_ROWS_LOG2 = LANE_BITS - 3 < 4 ? LANE_BITS - 3 : 4;

  typedef logic [BF16_W-1:0] lane_t;
  typedef logic [LANES-1:0][BF16_W-1:0] vector_t;

  logic clk;
  logic rst_n;
  logic block_valid;
  logic [BLOCK_WORDS_P-1:0][UMEM_WORD_W-1:0] block;
  logic step_valid;
  operand_step_t step;
  logic invalidate;
  logic abort;
  logic out_valid;
  logic [LANES-1:0][BF16_W-1:0] out_lanes;
  logic [LANES-1:0] out_present;

  fnp_dnet #(
      .LANES(LANES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_block_valid(block_valid),
      .i_block      (block),
      .i_step_valid (step_valid),
      .i_step       (step),
      .i_invalidate (invalidate),
      .i_abort      (abort),
      .o_valid      (out_valid),
      .o_lanes      (out_lanes),
      .o_present    (out_present)
  );

  // The proof's route properties, also checked here
  bind fnp_dnet_route fnp_dnet_route_check #(.LANES(LANES)) u_route_check (.*);

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Model state
  vector_t staged[$];
  vector_t hold[HOLD_ENTRIES];
  bit hold_valid[HOLD_ENTRIES];

  typedef struct {
    longint due;
    vector_t value;
    logic [LANES-1:0] present;
  } expect_t;

  expect_t expected[$];
  int errors;
  int checked;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // q(o) of the six patterns
  function automatic int q_of(int o, route_t route);
    int group;
    int skip;
    int band_mask;
    int top_mask;
    int offset;
    int grid;
    group = 1 << route.group_log2;
    skip = int'(route.skip_log2);
    band_mask = ((1 << skip) - 1) * group;
    top_mask = ((1 << skip) - 1) << (LANE_BITS - skip);
    offset = int'(route.offset) % LANES;
    grid = (offset & top_mask) | ((o >> (int'(route.group_log2) + skip)) * group) |
        (o & (group - 1));
    case (route.pattern)
      ROUTE_IDENTITY: return o;
      ROUTE_BROADCAST: return offset;
      ROUTE_ROW_MCAST: return (offset & ~(group - 1)) | (o & (group - 1));
      ROUTE_COL_MCAST: return (o & ~(group - 1)) | (offset & (group - 1));
      ROUTE_BAND: return (o & ~band_mask) | (offset & band_mask);
      default: return grid;
    endcase
  endfunction

  // A legal route of any pattern. Skip sizes of the first four patterns are ignored.
  function automatic route_t random_route();
    route_t route;
    route.pattern = pattern_e'($urandom_range(int'(ROUTE_GRID)));
    route.group_log2 = 3'($urandom_range(LANE_BITS));
    route.skip_log2 = 3'($urandom_range(7));
    if (route.pattern inside {ROUTE_BAND, ROUTE_GRID}) begin
      route.skip_log2 = 3'($urandom_range(LANE_BITS - int'(route.group_log2)));
    end
    route.transpose_log2 = 3'($urandom_range(LANE_BITS));
    route.offset = lane_idx_t'($urandom());
    return route;
  endfunction

  // T(p): p = c * R + r goes to lane r * C + c
  function automatic int t_of(int p, int transpose_log2);
    int rows;
    int columns;
    if (transpose_log2 == 0) return p;
    rows = 1 << transpose_log2;
    columns = LANES / rows;
    return (p % rows) * columns + p / rows;
  endfunction

  function automatic expect_t route_model(vector_t source, operand_step_t s);
    expect_t result;
    int row_lanes;
    row_lanes = LANES >> s.rows_log2;
    for (int o = 0; o < LANES; o++) begin
      int src;
      bit present;
      src = t_of(q_of(o, s.route), int'(s.route.transpose_log2));
      present = (src / row_lanes < int'(s.rows_valid)) && (src % row_lanes < int'(s.cols_valid));
      result.present[o] = present;
      result.value[o] = present ? source[src] : '0;
    end
    return result;
  endfunction

  // Checker
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        expect_t e;
        if (expected.size() == 0) begin
          fail("output with no step");
        end else begin
          e = expected.pop_front();
          if (e.due != cycle) begin
            fail($sformatf("output at cycle %0d, expected at %0d", cycle, e.due));
          end
          for (int o = 0; o < LANES; o++) begin
            if (out_present[o] !== e.present[o] || out_lanes[o] !== e.value[o]) begin
              fail($sformatf(
                   "lane %0d: %h present %b, expected %h present %b",
                   o,
                   out_lanes[o],
                   out_present[o],
                   e.value[o],
                   e.present[o]
                   ));
            end
          end
          checked++;
        end
      end else if (expected.size() != 0 && expected[0].due <= cycle) begin
        fail("expected output missing");
        void'(expected.pop_front());
      end
    end
  end

  // Stimulus helpers, all applied at the negative edge
  function automatic vector_t random_vector();
    vector_t v;
    for (int lane = 0; lane < LANES; lane++) v[lane] = lane_t'($urandom());
    return v;
  endfunction

  // Lane s is bits [16 s +: 16] of the block, word s / 8 from its low end
  task automatic push_block();
    vector_t v;
    v = random_vector();
    block_valid = 1'b1;
    for (int lane = 0; lane < LANES; lane++) block[lane/8][(lane%8)*16+:16] = v[lane];
    staged.push_back(v);
  endtask

  function automatic operand_step_t random_shape(operand_step_t s);
    int rows;
    s.rows_log2 = ROWS_LOG2_W'($urandom_range(MAX_ROWS_LOG2));
    rows = 1 << s.rows_log2;
    s.rows_valid = VALID_ROWS_W'($urandom_range(1, rows));
    s.cols_valid = VALID_COLS_W'($urandom_range(1, LANES / rows));
    if ($urandom_range(3) == 0) begin
      s.rows_valid = VALID_ROWS_W'(rows);
      s.cols_valid = VALID_COLS_W'(LANES / rows);
    end
    return s;
  endfunction

  // One cycle: optional block, optional step, optional invalidate
  task automatic cycle_drive(bit want_block, bit want_step, operand_step_t s, bit want_invalidate);
    vector_t source;
    @(negedge clk);
    rst_n       = 1'b1;
    block_valid = 1'b0;
    step_valid  = 1'b0;
    abort       = 1'b0;
    invalidate  = want_invalidate;
    if (want_invalidate) begin
      for (int entry = 0; entry < HOLD_ENTRIES; entry++) hold_valid[entry] = 1'b0;
    end
    if (want_step) begin
      if (!s.install && !hold_valid[s.entry]) s.install = 1'b1;
      if (s.install && staged.size() == 0) begin
        want_step = 1'b0;
      end
    end
    if (want_step) begin
      expect_t e;
      if (s.install) begin
        source = staged.pop_front();
        hold[s.entry] = source;
        hold_valid[s.entry] = 1'b1;
      end else begin
        source = hold[s.entry];
      end
      step_valid = 1'b1;
      step = s;
      e = route_model(source, s);
      e.due = cycle + longint'(DNET_LATENCY);
      expected.push_back(e);
    end
    if (want_block && staged.size() < STAGE_DEPTH) begin
      push_block();
    end
  endtask

  // Every pattern, group size, offset and transpose shape
  task automatic exhaustive_routes();
    operand_step_t s;
    for (int pattern = 0; pattern < 4; pattern++) begin
      for (int group_log2 = 0; group_log2 <= LANE_BITS; group_log2++) begin
        for (int transpose_log2 = 0; transpose_log2 <= LANE_BITS; transpose_log2++) begin
          for (int offset = 0; offset < LANES; offset++) begin
            s = random_shape(s);
            s.route.pattern = pattern_e'(pattern);
            s.route.group_log2 = 3'(group_log2);
            s.route.transpose_log2 = 3'(transpose_log2);
            s.route.skip_log2 = 3'($urandom_range(7));
            s.route.offset = lane_idx_t'(offset);
            s.entry = 2'($urandom_range(3));
            s.install = ($urandom_range(7) == 0);
            cycle_drive(staged.size() < STAGE_DEPTH - 1, 1'b1, s, 1'b0);
          end
        end
      end
    end
  endtask

  // Band and grid: every group and skip size with L + S <= log2 LANES, every
  // transpose, and every offset at 16 lanes. At full size the offsets are
  // 0, all ones and random ones.
  task automatic band_grid_routes();
    operand_step_t s;
    int offsets;
    offsets = (LANES <= SHAPE_OFFSETS) ? LANES : SHAPE_OFFSETS;
    for (int pattern = int'(ROUTE_BAND); pattern <= int'(ROUTE_GRID); pattern++) begin
      for (int group_log2 = 0; group_log2 <= LANE_BITS; group_log2++) begin
        for (int skip_log2 = 0; group_log2 + skip_log2 <= LANE_BITS; skip_log2++) begin
          for (int transpose_log2 = 0; transpose_log2 <= LANE_BITS; transpose_log2++) begin
            for (int index = 0; index < offsets; index++) begin
              int offset;
              if (LANES <= SHAPE_OFFSETS) offset = index;
              else if (index == 0) offset = 0;
              else if (index == 1) offset = LANES - 1;
              else offset = $urandom_range(LANES - 1);
              s = random_shape(s);
              s.route.pattern = pattern_e'(pattern);
              s.route.group_log2 = 3'(group_log2);
              s.route.skip_log2 = 3'(skip_log2);
              s.route.transpose_log2 = 3'(transpose_log2);
              s.route.offset = lane_idx_t'(offset);
              s.entry = 2'($urandom_range(3));
              s.install = ($urandom_range(7) == 0);
              cycle_drive(staged.size() < STAGE_DEPTH - 1, 1'b1, s, 1'b0);
            end
          end
        end
      end
    end
  endtask

  // The grid example of the specification, which checks the reference
  // itself: with G = 4 and S = 3, lane 32 r + 4 c + i receives lane 4 r + i
  // (S = 1 at 16 lanes).
  task automatic reference_example();
    route_t route;
    int skip_log2;
    skip_log2 = (LANE_BITS > 5) ? 3 : 1;
    route = '0;
    route.pattern = ROUTE_GRID;
    route.group_log2 = 3'd2;
    route.skip_log2 = 3'(skip_log2);
    for (int r = 0; r < (LANES >> (2 + skip_log2)); r++) begin
      for (int c = 0; c < (1 << skip_log2); c++) begin
        for (int i = 0; i < 4; i++) begin
          int lane;
          int source;
          lane   = (r << (2 + skip_log2)) + 4 * c + i;
          source = q_of(lane, route);
          if (source != 4 * r + i) begin
            fail($sformatf("reference grid: lane %0d from %0d", lane, source));
          end
        end
      end
    end
  endtask

  // Every mask of every block shape, identity route
  task automatic exhaustive_masks();
    operand_step_t s;
    s.route = '0;
    for (int rows_log2 = 0; rows_log2 <= MAX_ROWS_LOG2; rows_log2++) begin
      for (int rows_valid = 1; rows_valid <= (1 << rows_log2); rows_valid++) begin
        for (int cols_valid = 1; cols_valid <= (LANES >> rows_log2); cols_valid++) begin
          s.rows_log2 = ROWS_LOG2_W'(rows_log2);
          s.rows_valid = VALID_ROWS_W'(rows_valid);
          s.cols_valid = VALID_COLS_W'(cols_valid);
          s.route.transpose_log2 = 3'($urandom_range(LANE_BITS));
          s.entry = 2'($urandom_range(3));
          s.install = 1'b0;
          cycle_drive(staged.size() < STAGE_DEPTH - 1, 1'b1, s, 1'b0);
        end
      end
    end
  endtask

  // Install and invalidate sequences with random gaps
  task automatic hold_sequences();
    operand_step_t s;
    for (int index = 0; index < RANDOM_STEPS; index++) begin
      s = random_shape(s);
      s.route = random_route();
      s.entry = 2'($urandom_range(3));
      s.install = ($urandom_range(3) == 0);
      cycle_drive($urandom_range(2) != 0 && staged.size() < STAGE_DEPTH - 1, $urandom_range(3) != 0,
                  s, $urandom_range(63) == 0);
    end
  endtask

  // Aborts of 1 to 6 cycles between steps, with blocks still arriving that
  // must be dropped. Steps already issued still leave on time, and the
  // first steps after an abort must install fresh blocks.
  task automatic abort_cycle(bit want_block);
    vector_t dropped;
    @(negedge clk);
    block_valid = 1'b0;
    step_valid  = 1'b0;
    invalidate  = 1'b0;
    abort       = 1'b1;
    staged.delete();
    for (int entry = 0; entry < HOLD_ENTRIES; entry++) hold_valid[entry] = 1'b0;
    if (want_block) begin
      dropped = random_vector();
      block_valid = 1'b1;
      for (int lane = 0; lane < LANES; lane++) block[lane/8][(lane%8)*16+:16] = dropped[lane];
    end
  endtask

  task automatic abort_sequences();
    operand_step_t s;
    int aborts;
    aborts = 0;
    for (int index = 0; index < RANDOM_STEPS / 4; index++) begin
      if ($urandom_range(39) == 0) begin
        repeat ($urandom_range(1, 6)) abort_cycle($urandom_range(1) == 0);
        aborts++;
      end
      s = random_shape(s);
      s.route = random_route();
      s.entry = 2'($urandom_range(3));
      s.install = ($urandom_range(3) == 0);
      cycle_drive($urandom_range(2) != 0 && staged.size() < STAGE_DEPTH - 1, $urandom_range(3) != 0,
                  s, 1'b0);
    end
    if (aborts == 0) fail("no abort was driven");
    $display("abort sequences: %0d aborts", aborts);
  endtask

  // Resets of 1 to 4 cycles, each after 1 to 2 * DNET_LATENCY + 2 cycles in
  // which a step enters whenever it has a block, so that a reset finds steps
  // at every depth of the pipeline. The reset empties the staging FIFO, the
  // hold entries and the pipeline, so the model forgets them, and steps start
  // again as soon as a block is staged.
  task automatic reset_cycles(int length);
    @(negedge clk);
    rst_n       = 1'b0;
    block_valid = 1'b0;
    step_valid  = 1'b0;
    invalidate  = 1'b0;
    abort       = 1'b0;
    staged.delete();
    expected.delete();
    for (int entry = 0; entry < HOLD_ENTRIES; entry++) hold_valid[entry] = 1'b0;
    repeat (length - 1) @(negedge clk);
  endtask

  task automatic reset_sequences();
    operand_step_t s;
    int resets;
    resets = 0;
    for (int length = 1; length <= 4; length++) begin
      for (int run = 1; run <= 2 * DNET_LATENCY + 2; run++) begin
        for (int index = 0; index < run; index++) begin
          s = random_shape(s);
          s.route = random_route();
          s.entry = 2'($urandom_range(3));
          s.install = ($urandom_range(1) == 0);
          cycle_drive(staged.size() < STAGE_DEPTH - 1, 1'b1, s, 1'b0);
        end
        reset_cycles(length);
        resets++;
      end
    end
    $display("reset sequences: %0d resets", resets);
  endtask

  initial begin
    errors = 0;
    checked = 0;
    block_valid = 1'b0;
    step_valid = 1'b0;
    invalidate = 1'b0;
    abort = 1'b0;
    step = '0;
    block = '0;
    for (int entry = 0; entry < HOLD_ENTRIES; entry++) hold_valid[entry] = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    reference_example();
    exhaustive_routes();
    $display("routes: %0d steps checked", checked);
    band_grid_routes();
    $display("band and grid routes: %0d steps checked", checked);
    exhaustive_masks();
    $display("masks: %0d steps checked", checked);
    hold_sequences();
    $display("hold sequences: %0d steps checked", checked);
    abort_sequences();
    $display("after aborts: %0d steps checked", checked);
    reset_sequences();
    $display("after resets: %0d steps checked", checked);

    @(negedge clk);
    block_valid = 1'b0;
    step_valid  = 1'b0;
    invalidate  = 1'b0;
    repeat (DNET_LATENCY + 4) @(posedge clk);
    if (expected.size() != 0) fail($sformatf("%0d outputs never came", expected.size()));
    $display("%0d steps checked, %0d errors", checked, errors);
    if (errors == 0 && checked > 1000) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
