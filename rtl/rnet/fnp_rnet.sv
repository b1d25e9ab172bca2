// Reduction network between the engines and the accumulation memory
//
// A registered transpose layer moves the group field, lane bits
// [reduce_pos, reduce_pos + reduce_log2), to the top of the lane index and
// the other bits down in their order. The log2(LANES) fold stages follow with
// strides LANES/2 down to 1, each adding the upper half onto the lower half
// when reduce_log2 reaches its level, so the group sums land on the low
// LANES >> reduce_log2 lanes and the add order depends on reduce_log2 alone.
// The extra stage adds the two halves of a PAIR, and every result leaves
// rnet_latency(LANES) cycles after its partial sums.
module fnp_rnet
  import fnp_pkg::*;
#(
    parameter int LANES = MAX_LANES
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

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
  localparam int FOLD_STAGES = LANE_BITS;
  localparam int STAGES = FOLD_STAGES + 1;
  localparam int LATENCY = rnet_latency(LANES);
  localparam int LOG2_W = $bits(i_update.reduce_log2);

  // Positions that need a transpose. A field that ends at the top bit needs
  // none, so p = 2 is only listed for groups that end below it.
  localparam int POS_LOW = 0;
  localparam int POS_ENGINE = 2;
  localparam int ROUTES = 2 * LANE_BITS;
  localparam int ROUTE_STRAIGHT = 0;

  function automatic int route_pos(input int route);
    return (route < LANE_BITS) ? POS_LOW : POS_ENGINE;
  endfunction

  function automatic int route_group(input int route);
    return (route < LANE_BITS) ? route : route - LANE_BITS;
  endfunction

  function automatic bit route_used(input int route);
    int group_log2;
    group_log2 = route_group(route);
    return group_log2 >= 1 && route_pos(route) + group_log2 < LANE_BITS;
  endfunction

  // Source of transposed lane t: the top g bits of t are the field r, the
  // low p bits the bits l below it and the rest the bits h above it
  function automatic int transpose_source(input int lane, input int pos, input int group_log2);
    int field;
    int rest;
    int below;
    int above;
    field = lane >> (LANE_BITS - group_log2);
    rest  = lane % (1 << (LANE_BITS - group_log2));
    below = rest % (1 << pos);
    above = rest >> pos;
    return (above << (pos + group_log2)) | (field << pos) | below;
  endfunction

  // -----------------------------------------------------------------------
  // Transpose select

  logic [ROUTES-1:0] route_select;

  always_comb begin
    logic group_match;
    logic pos_match;
    route_select = '0;
    for (int route = 1; route < ROUTES; route++) begin
      group_match = i_update.reduce_log2 == LOG2_W'(route_group(route));
      pos_match = i_update.reduce_pos == LOG2_W'(route_pos(route));
      route_select[route] = route_used(route) && group_match && pos_match;
    end
    route_select[ROUTE_STRAIGHT] = route_select[ROUTES-1:1] == '0;
  end

  // Transpose layer, one AND-OR multiplexer per lane
  logic [LANES-1:0][FP32_W-1:0] transposed;
  logic [LANES-1:0] transposed_present;

  always_comb begin
    int source;
    source = 0;
    transposed = '0;
    transposed_present = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (route_select[ROUTE_STRAIGHT]) begin
        transposed[lane] = i_lanes[lane];
        transposed_present[lane] = i_present[lane];
      end
      for (int route = 1; route < ROUTES; route++) begin
        if (route_used(route) && route_select[route]) begin
          source = transpose_source(lane, route_pos(route), route_group(route));
          transposed[lane] = transposed[lane] | i_lanes[source];
          transposed_present[lane] = transposed_present[lane] | i_present[source];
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
  // Fold stages, highest stride first

  for (genvar stage = 0; stage < FOLD_STAGES; stage++) begin : g_stage
    fnp_rnet_stage #(
        .LANES     (LANES),
        .STRIDE    (LANES >> (stage + 1)),
        .FOLD_LEVEL(stage + 1)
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

  // -----------------------------------------------------------------------
  // Pair stage

  fnp_rnet_pair #(
      .LANES(LANES)
  ) u_pair (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_abort  (i_abort),
      .i_valid  (stage_valid[FOLD_STAGES]),
      .i_lanes  (stage_lanes[FOLD_STAGES]),
      .i_present(stage_present[FOLD_STAGES]),
      .i_update (stage_update[FOLD_STAGES]),
      .o_valid  (stage_valid[STAGES]),
      .o_lanes  (stage_lanes[STAGES]),
      .o_present(stage_present[STAGES]),
      .o_update (stage_update[STAGES])
  );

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

  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  // The first half of a pair gives no result of its own
  logic result_due;

  assign result_due = i_valid && !(i_update.pair && !i_update.pair_second);

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_due ##LATENCY cycles_since_reset >= LATENCY |-> o_valid)
  else $error("fnp_rnet: result missing rnet_latency cycles after its partial sums");

  // Descriptor of each reduction in flight, for the sideband check
  logic [LATENCY-1:0] check_valid_r;
  acc_update_t check_update_r[LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= '0;
    end else begin
      check_valid_r <= {check_valid_r[LATENCY-2:0], result_due};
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

  a_group_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> int'(i_update.reduce_log2) + int'(i_update.reduce_pos) <= LANE_BITS
      && (i_update.reduce_log2 == '0 || i_update.reduce_pos == LOG2_W'(POS_LOW)
          || i_update.reduce_pos == LOG2_W'(POS_ENGINE)
          || int'(i_update.reduce_log2) + int'(i_update.reduce_pos) == LANE_BITS))
  else
    $error(
        "fnp_rnet: reduction position %0d and group %0d are not legal",
        i_update.reduce_pos,
        i_update.reduce_log2
    );

  a_route_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> $onehot(route_select))
  else $error("fnp_rnet: transpose select not one-hot");

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_abort}))
  else $error("fnp_rnet: i_valid or i_abort unknown");
`endif

endmodule
