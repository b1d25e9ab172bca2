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

  // Sideband delay
  logic [FADD_LATENCY-1:0] valid_r;
  acc_update_t update_r[FADD_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[FADD_LATENCY-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      update_r[0] <= i_update;
    end
    for (int depth = 1; depth < FADD_LATENCY; depth++) begin
      if (valid_r[depth-1]) begin
        update_r[depth] <= update_r[depth-1];
      end
    end
  end

  assign o_valid  = valid_r[FADD_LATENCY-1];
  assign o_update = update_r[FADD_LATENCY-1];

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

  // Other lanes through registers; a folded upper lane leaves absent
  for (genvar lane = ADDERS; lane < LANES; lane++) begin : g_delay
    logic [FP32_W-1:0] value_r[FADD_LATENCY];
    logic [FADD_LATENCY-1:0] present_r;
    logic present_in;

    assign present_in = i_present[lane] && !(fold && lane < 2 * STRIDE);

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        value_r[0]   <= i_lanes[lane];
        present_r[0] <= present_in;
      end
      for (int depth = 1; depth < FADD_LATENCY; depth++) begin
        if (valid_r[depth-1]) begin
          value_r[depth]   <= value_r[depth-1];
          present_r[depth] <= present_r[depth-1];
        end
      end
    end

    assign o_lanes[lane]   = value_r[FADD_LATENCY-1];
    assign o_present[lane] = present_r[FADD_LATENCY-1];
  end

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
