// Update sideband and pass-through lanes of a reduction stage, FADD_LATENCY cycles deep
module fnp_rnet_delay
  import fnp_pkg::*;
#(
    parameter int LANES = 64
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

  // Sideband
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

  // Lanes, moved only with a valid update
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [FP32_W-1:0] value_r[FADD_LATENCY];
    logic [FADD_LATENCY-1:0] present_r;

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        value_r[0]   <= i_lanes[lane];
        present_r[0] <= i_present[lane];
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
  initial begin
    if (FADD_LATENCY < 2) begin
      $fatal(1, "fnp_rnet_delay: FADD_LATENCY %0d is below the two stages of the delay",
             FADD_LATENCY);
    end
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("fnp_rnet_delay: i_valid unknown");
`endif

endmodule
