// One stage of the reduction butterfly, FADD_LATENCY cycles deep
//
// Lane p below STRIDE is paired with lane p + STRIDE. When the update's
// reduce_log2 reaches FOLD_LEVEL the pair is added, lower plus upper, into
// lane p and the upper lane leaves absent. Otherwise the adder sees the upper
// operand as absent and returns the lower lane bit for bit, so both cases
// take the same time. The transpose in front has put the group field on the
// top lane bits, so the stage with stride LANES >> k folds for groups of 2^k
// lanes or more. A stage built with FOLD_LEVEL = 0 never adds.
module fnp_rnet_stage
  import fnp_pkg::*;
#(
    parameter int LANES = 128,
    parameter int STRIDE = 64,
    parameter int FOLD_LEVEL = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                                i_valid,
    input logic        [LANES-1:0][FP32_W-1:0] i_lanes,
    input logic        [LANES-1:0]             i_present,
    input acc_update_t                         i_update,

    output logic                                o_valid,
    output logic        [LANES-1:0][FP32_W-1:0] o_lanes,
    output logic        [LANES-1:0]             o_present,
    output acc_update_t                         o_update
);

  localparam bit CAN_FOLD = FOLD_LEVEL > 0;
  localparam int ADDERS = CAN_FOLD ? STRIDE : 0;

  logic fold;

  assign fold = CAN_FOLD && (int'(i_update.reduce_log2) >= FOLD_LEVEL);

  // Lower lanes through the adders
  for (genvar lane = 0; lane < ADDERS; lane++) begin : g_adder
    logic adder_valid;

    fnp_fp32_add u_add (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_valid    (i_valid),
        .i_a        (i_lanes[lane]),
        .i_a_present(i_present[lane]),
        .i_b        (i_lanes[lane+STRIDE]),
        .i_b_present(i_present[lane+STRIDE] && fold),
        .o_valid    (adder_valid),
        .o_sum      (o_lanes[lane]),
        .o_present  (o_present[lane])
    );

`ifndef SYNTHESIS
    a_adder_in_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) adder_valid == o_valid)
    else $error("fnp_rnet_stage: adder %0d out of step with the sideband", lane);
`endif
  end

  // Other lanes and the sideband through registers, with a folded upper
  // lane marked absent
  localparam int PASSED = LANES - ADDERS;

  logic [PASSED-1:0] passed_present;

  always_comb begin
    for (int lane = ADDERS; lane < LANES; lane++) begin
      passed_present[lane-ADDERS] = i_present[lane] && !(fold && lane < 2 * STRIDE);
    end
  end

  fnp_rnet_delay #(
      .LANES(PASSED)
  ) u_delay (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (i_valid),
      .i_lanes  (i_lanes[LANES-1:ADDERS]),
      .i_present(passed_present),
      .i_update (i_update),
      .o_valid  (o_valid),
      .o_lanes  (o_lanes[LANES-1:ADDERS]),
      .o_present(o_present[LANES-1:ADDERS]),
      .o_update (o_update)
  );

`ifndef SYNTHESIS
  // Checks
  a_fold_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> int'(i_update.reduce_log2) <= $clog2(
      LANES
  ))
  else $error("fnp_rnet_stage: reduce_log2 %0d above log2 of the lane count", i_update.reduce_log2);
`endif

endmodule
