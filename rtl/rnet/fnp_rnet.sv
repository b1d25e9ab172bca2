// Reduction network between the engines and the accumulation memory
//
// A registered transpose layer first moves lane j of engine e = 2^g * k + r
// to lane (r, k, j), with r in the top bits, so that every fold adds engines
// of one group. The log2(LANES) butterfly stages follow with strides LANES/2
// down to 1, folding the upper half onto the lower half, and the group sums
// land on the low LANES >> g lanes. Only the strides above 2 can fold, since
// lower strides would add lanes of one engine, so the stride-2 and stride-1
// stages and the extra stage of the log2(N)+1 network are register delays
// that keep every reduction at rnet_latency(LANES) cycles.
module fnp_rnet
  import fnp_pkg::*;
#(
    parameter int LANES = MAX_LANES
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

  localparam int LANE_BITS = $clog2(LANES);
  localparam int ENGINE_BITS = LANE_BITS - 2;
  localparam int STAGES = LANE_BITS + 1;
  localparam int LATENCY = rnet_latency(LANES);
  localparam int REDUCE_W = $bits(i_update.reduce_log2);

  // Source lane of transposed lane p for a group of 2^g engines
  function automatic int transpose_source(input int p, input int g);
    int lane_in_engine;
    int group_member;
    int group_index;
    lane_in_engine = p % 4;
    group_member = p >> (LANE_BITS - g);
    group_index = (p >> 2) % (1 << (ENGINE_BITS - g));
    return 4 * ((group_index << g) | group_member) + lane_in_engine;
  endfunction

  // -----------------------------------------------------------------------
  // Transpose layer

  logic [REDUCE_W-1:0] group_log2;
  logic [LANES-1:0][FP32_W-1:0] transposed;
  logic [LANES-1:0] transposed_present;

  assign group_log2 = (int'(i_update.reduce_log2) > ENGINE_BITS) ? REDUCE_W'(ENGINE_BITS)
                                                                  : i_update.reduce_log2;

  always_comb begin
    transposed = i_lanes;
    transposed_present = i_present;
    for (int g = 1; g <= ENGINE_BITS; g++) begin
      if (int'(group_log2) == g) begin
        for (int p = 0; p < LANES; p++) begin
          transposed[p] = i_lanes[transpose_source(p, g)];
          transposed_present[p] = i_present[transpose_source(p, g)];
        end
      end
    end
  end

  logic stage_valid[STAGES+1];
  logic [LANES-1:0][FP32_W-1:0] stage_lanes[STAGES+1];
  logic [LANES-1:0] stage_present[STAGES+1];
  acc_update_t stage_update[STAGES+1];
  logic transpose_valid_r;
  logic [LANES-1:0][FP32_W-1:0] transpose_lanes_r;
  logic [LANES-1:0] transpose_present_r;
  acc_update_t transpose_update_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transpose_valid_r <= 1'b0;
    end else begin
      transpose_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      transpose_lanes_r   <= transposed;
      transpose_present_r <= transposed_present;
      transpose_update_r  <= i_update;
    end
  end

  assign stage_valid[0]   = transpose_valid_r;
  assign stage_lanes[0]   = transpose_lanes_r;
  assign stage_present[0] = transpose_present_r;
  assign stage_update[0]  = transpose_update_r;

  // -----------------------------------------------------------------------
  // Butterfly stages, highest stride first

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    localparam int STRIDE = (stage < LANE_BITS) ? (LANES >> (stage + 1)) : 1;
    localparam int FOLD_LEVEL = (stage < ENGINE_BITS) ? stage + 1 : 0;

    fnp_rnet_stage #(
        .LANES     (LANES),
        .STRIDE    (STRIDE),
        .FOLD_LEVEL(FOLD_LEVEL)
    ) u_stage (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (stage_valid[stage]),
        .i_lanes  (stage_lanes[stage]),
        .i_present(stage_present[stage]),
        .i_update (stage_update[stage]),
        .o_valid  (stage_valid[stage+1]),
        .o_lanes  (stage_lanes[stage+1]),
        .o_present(stage_present[stage+1]),
        .o_update (stage_update[stage+1])
    );
  end

  assign o_valid   = stage_valid[STAGES];
  assign o_lanes   = stage_lanes[STAGES];
  assign o_present = stage_present[STAGES];
  assign o_update  = stage_update[STAGES];

`ifndef SYNTHESIS
  // Checks
  initial begin
    if (1 + STAGES * FADD_LATENCY != LATENCY) begin
      $fatal(1, "fnp_rnet: %0d stages do not add up to rnet_latency %0d", STAGES, LATENCY);
    end
  end

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LATENCY o_valid)
  else $error("fnp_rnet: result missing rnet_latency cycles after its partial sums");

  // Descriptor of each reduction in flight, for the sideband check
  logic [LATENCY-1:0] check_valid_r;
  acc_update_t check_update_r[LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else begin
      check_valid_r <= {check_valid_r[LATENCY-2:0], i_valid};
    end
    check_update_r[0] <= i_update;
    for (int depth = 1; depth < LATENCY; depth++) begin
      check_update_r[depth] <= check_update_r[depth-1];
    end
  end

  a_valid_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == check_valid_r[LATENCY-1])
  else $error("fnp_rnet: result valid disagrees with the partial sums rnet_latency cycles earlier");

  a_update_rides_along :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> o_update == check_update_r[LATENCY-1])
  else $error("fnp_rnet: update descriptor changed on the way");

  a_upper_lanes_absent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_present >> (LANES >> o_update.reduce_log2)) == '0)
  else $error("fnp_rnet: a lane above the reduced vector is present");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid))
  else $error("fnp_rnet: i_valid unknown");
`endif

endmodule
