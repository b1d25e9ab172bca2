// Loop expander
//
// Each level keeps the running value of every field with the levels below
// it at index 0. A step moves the lowest level that is not at its last index
// one increment on and copies its new value into every level below it, so a
// wrap restores the inner levels without a multiply. One step leaves per
// cycle, and the next command is taken in the cycle of the last step, so its
// first step follows the last one without a gap.
module fnp_cmd_loop
  import fnp_pkg::*;
  import fnp_cmd_pkg::*;
#(
    parameter int NUM_ENGINES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input  logic      i_contract_valid,
    input  contract_t i_contract,
    output logic      o_contract_ready,

    output logic       o_step_valid,
    output step_t      o_step,
    output umem_addr_t o_a_stride,
    output umem_addr_t o_b_stride,
    input  logic       i_step_ready,

    output logic o_busy
);

  localparam int LANES = 4 * NUM_ENGINES;
  localparam lane_idx_t LANE_MASK = lane_idx_t'(LANES - 1);
  localparam logic [ACC_BANK_IDX_W-1:0] BANK_MASK = ACC_BANK_IDX_W'(LANES / 8 - 1);

  step_setup_t setup_r;
  umem_addr_t a_stride_r;
  umem_addr_t b_stride_r;
  step_extent_t full_r;
  loop_level_t [LOOP_LEVELS-1:0] levels_r;
  logic expanding_r;
  logic first_r;
  step_sum_t running_r[LOOP_LEVELS];
  logic [TRIP_W-1:0] index_r[LOOP_LEVELS];
  logic [LOOP_LEVELS-1:0] at_first_r;
  logic [LOOP_LEVELS-1:0] at_last_r;
  step_extent_t tail_r[LOOP_LEVELS];

  logic out_valid_r;
  step_t out_step_r;
  umem_addr_t out_a_stride_r;
  umem_addr_t out_b_stride_r;

  function automatic step_sum_t add_sum(step_sum_t value, step_sum_t increment);
    step_sum_t result;
    result.a_addr = value.a_addr + increment.a_addr;
    result.b_addr = value.b_addr + increment.b_addr;
    result.a_offset = (value.a_offset + increment.a_offset) & LANE_MASK;
    result.b_offset = (value.b_offset + increment.b_offset) & LANE_MASK;
    result.a_entry = value.a_entry + increment.a_entry;
    result.b_entry = value.b_entry + increment.b_entry;
    result.row = value.row + increment.row;
    result.lane_offset = (value.lane_offset + increment.lane_offset) & BANK_MASK;
    result.drain_addr = value.drain_addr + increment.drain_addr;
    result.slot = value.slot + increment.slot;
    result.pe_index = value.pe_index + increment.pe_index;
    return result;
  endfunction

  // A tail field of zero leaves that field alone, so it becomes the largest value
  function automatic step_extent_t tail_limit(step_extent_t tail);
    step_extent_t result;
    result.a_rows = (tail.a_rows == '0) ? '1 : tail.a_rows;
    result.a_cols = (tail.a_cols == '0) ? '1 : tail.a_cols;
    result.b_rows = (tail.b_rows == '0) ? '1 : tail.b_rows;
    result.b_cols = (tail.b_cols == '0) ? '1 : tail.b_cols;
    result.out_lanes = (tail.out_lanes == '0) ? '1 : tail.out_lanes;
    return result;
  endfunction

  function automatic step_extent_t extent_min(step_extent_t left, step_extent_t right);
    step_extent_t result;
    result.a_rows = (right.a_rows < left.a_rows) ? right.a_rows : left.a_rows;
    result.a_cols = (right.a_cols < left.a_cols) ? right.a_cols : left.a_cols;
    result.b_rows = (right.b_rows < left.b_rows) ? right.b_rows : left.b_rows;
    result.b_cols = (right.b_cols < left.b_cols) ? right.b_cols : left.b_cols;
    result.out_lanes = (right.out_lanes < left.out_lanes) ? right.out_lanes : left.out_lanes;
    return result;
  endfunction

  // Taking a command
  logic accept;
  logic advance;
  logic final_step;

  assign advance = expanding_r && (!out_valid_r || i_step_ready);
  assign final_step = at_last_r == '1;
  assign o_contract_ready = (!expanding_r || (advance && final_step)) && !i_clear;
  assign accept = i_contract_valid && o_contract_ready;

  // Level that moves, one-hot
  logic [LOOP_LEVELS-1:0] moving;
  step_sum_t sums[LOOP_LEVELS];

  always_comb begin
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      moving[level] = !at_last_r[level];
      for (int lower = 0; lower < level; lower++) begin
        moving[level] = moving[level] && at_last_r[lower];
      end
      sums[level] = add_sum(running_r[level], levels_r[level].increment);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      setup_r <= i_contract.setup;
      a_stride_r <= i_contract.a_stride;
      b_stride_r <= i_contract.b_stride;
      full_r <= i_contract.full;
      levels_r <= i_contract.levels;
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        tail_r[level] <= tail_limit(i_contract.levels[level].tail);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      expanding_r <= 1'b0;
      first_r <= 1'b0;
      at_first_r <= '1;
      at_last_r <= '1;
    end else if (accept) begin
      expanding_r <= 1'b1;
      first_r <= 1'b1;
      at_first_r <= '1;
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        at_last_r[level] <= i_contract.levels[level].last_index == '0;
      end
    end else begin
      if (advance) begin
        first_r <= 1'b0;
        if (final_step) begin
          expanding_r <= 1'b0;
        end
        for (int level = 0; level < LOOP_LEVELS; level++) begin
          for (int upper = 0; upper < LOOP_LEVELS; upper++) begin
            if (moving[upper] && upper > level) begin
              at_first_r[level] <= 1'b1;
              at_last_r[level]  <= levels_r[level].last_index == '0;
            end
          end
          if (moving[level]) begin
            at_first_r[level] <= 1'b0;
            at_last_r[level]  <= index_r[level] + 1'b1 == levels_r[level].last_index;
          end
        end
      end
    end
  end

  // Running values and indices
  always_ff @(posedge i_clk) begin
    if (accept) begin
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        running_r[level] <= i_contract.base;
        index_r[level]   <= '0;
      end
    end else if (advance) begin
      for (int level = 0; level < LOOP_LEVELS; level++) begin
        for (int upper = 0; upper < LOOP_LEVELS; upper++) begin
          if (moving[upper] && upper >= level) begin
            running_r[level] <= sums[upper];
          end
          if (moving[upper] && upper > level) begin
            index_r[level] <= '0;
          end
        end
        if (moving[level]) begin
          index_r[level] <= index_r[level] + 1'b1;
        end
      end
    end
  end

  // Extent clamp, as a tree of minimums over the full extent and the tails
  // of the levels at their last index
  localparam int CLAMP_LEAVES = 8;

  step_extent_t clamp_leaf[  CLAMP_LEAVES];
  step_extent_t clamp_pair[CLAMP_LEAVES/2];
  step_extent_t clamp_quad[CLAMP_LEAVES/4];
  step_extent_t extent;

  always_comb begin
    for (int leaf = 0; leaf < CLAMP_LEAVES; leaf++) begin
      clamp_leaf[leaf] = '1;
    end
    clamp_leaf[0] = full_r;
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (at_last_r[level]) begin
        clamp_leaf[level+1] = tail_r[level];
      end
    end
    for (int pair = 0; pair < CLAMP_LEAVES / 2; pair++) begin
      clamp_pair[pair] = extent_min(clamp_leaf[2*pair], clamp_leaf[2*pair+1]);
    end
    for (int quad = 0; quad < CLAMP_LEAVES / 4; quad++) begin
      clamp_quad[quad] = extent_min(clamp_pair[2*quad], clamp_pair[2*quad+1]);
    end
    extent = extent_min(clamp_quad[0], clamp_quad[1]);
  end

  // Step fields
  step_t step;

  always_comb begin
    step = '0;
    step.setup = setup_r;
    step.fields = running_r[0];
    step.extent = extent;
    step.pe_first = 1'b1;
    step.pe_last = 1'b1;
    step.acc_first = 1'b1;
    step.acc_last = 1'b1;
    for (int level = 0; level < LOOP_LEVELS; level++) begin
      if (levels_r[level].pe_reduce) begin
        step.pe_first = step.pe_first && at_first_r[level];
        step.pe_last  = step.pe_last && at_last_r[level];
      end
      if (levels_r[level].acc_reduce) begin
        step.acc_first = step.acc_first && at_first_r[level];
        step.acc_last  = step.acc_last && at_last_r[level];
      end
    end
    step.pair_second = setup_r.pair && index_r[0] == TRIP_W'(1);
    step.first = first_r;
    step.last = final_step;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= 1'b1;
    end else if (i_step_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_step_r <= step;
      out_a_stride_r <= a_stride_r;
      out_b_stride_r <= b_stride_r;
    end
  end

  assign o_step_valid = out_valid_r;
  assign o_step = out_step_r;
  assign o_a_stride = out_a_stride_r;
  assign o_b_stride = out_b_stride_r;
  assign o_busy = expanding_r || out_valid_r;

`ifndef SYNTHESIS
  // Checks
  initial begin
    if (LOOP_LEVELS + 1 > CLAMP_LEAVES) begin
      $fatal(1, "fnp_cmd_loop: %0d levels do not fit the clamp tree", LOOP_LEVELS);
    end
  end

  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  a_step_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_step_valid && !i_step_ready ##1 cycles_since_reset >= 1 |-> o_step_valid && $stable(
      o_step
  ))
  else $error("fnp_cmd_loop: step dropped or changed before it was taken");

  a_one_level_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(moving))
  else $error("fnp_cmd_loop: more than one level moves");

  a_moves_unless_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expanding_r |-> final_step || moving != '0)
  else $error("fnp_cmd_loop: no level moves before the last step");

  a_index_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      expanding_r |-> index_r[0] <= levels_r[0].last_index
      && index_r[LOOP_LEVELS-1] <= levels_r[LOOP_LEVELS-1].last_index)
  else $error("fnp_cmd_loop: index past its trip count");
`endif

endmodule
