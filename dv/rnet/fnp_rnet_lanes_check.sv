// Lane checker of fnp_rnet, the simulation twin of the rnet_lanes proof
//
// Each reduction records which output lanes its present input lanes reach
// and, when exactly one lane is present, that lane's value and target. The
// record rides along for rnet_latency cycles and is compared with the result.
module fnp_rnet_lanes_check
  import fnp_pkg::*;
#(
    parameter int LANES = MAX_LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        [LANES-1:0][FP32_W-1:0] i_lanes,
    input logic        [LANES-1:0]             i_present,
    input acc_update_t                         i_update,

    input logic                                o_valid,
    input logic        [LANES-1:0][FP32_W-1:0] o_lanes,
    input logic        [LANES-1:0]             o_present,
    input acc_update_t                         o_update
);

  localparam int LANE_BITS = $clog2(LANES);
  localparam int LATENCY = rnet_latency(LANES);

  typedef logic [LANE_BITS-1:0] lane_t;

  // Lane x of engine e = 2^g * k + r goes to output lane 4k + (x mod 4)
  function automatic lane_t reduced_lane(input lane_t lane, input logic [2:0] group_log2);
    return LANE_BITS'(((lane >> 2) >> group_log2) << 2) | (lane & LANE_BITS'(3));
  endfunction

  // Record of one reduction
  logic [LANES-1:0] reached;
  logic single;
  lane_t source;

  always_comb begin
    reached = '0;
    source  = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_present[lane]) begin
        reached[reduced_lane(LANE_BITS'(lane), i_update.reduce_log2)] = 1'b1;
        source = LANE_BITS'(lane);
      end
    end
  end

  assign single = $onehot(i_present);

  // Records in flight, the oldest at LATENCY - 1
  logic [LANES-1:0] reached_r[LATENCY];
  logic single_r[LATENCY];
  lane_t target_r[LATENCY];
  logic [FP32_W-1:0] value_r[LATENCY];
  acc_update_t update_r[LATENCY];

  always_ff @(posedge i_clk) begin
    reached_r[0] <= reached;
    single_r[0]  <= single;
    target_r[0]  <= reduced_lane(source, i_update.reduce_log2);
    value_r[0]   <= i_lanes[source];
    update_r[0]  <= i_update;
    for (int depth = 1; depth < LATENCY; depth++) begin
      reached_r[depth] <= reached_r[depth-1];
      single_r[depth]  <= single_r[depth-1];
      target_r[depth]  <= target_r[depth-1];
      value_r[depth]   <= value_r[depth-1];
      update_r[depth]  <= update_r[depth-1];
    end
  end

  // Oldest record, due at the output
  logic [LANES-1:0] due_present;
  logic due_single;
  lane_t due_lane;
  logic [FP32_W-1:0] due_value;
  acc_update_t due_update;

  assign due_present = reached_r[LATENCY-1];
  assign due_single = single_r[LATENCY-1];
  assign due_lane = target_r[LATENCY-1];
  assign due_value = value_r[LATENCY-1];
  assign due_update = update_r[LATENCY-1];

  // Properties of the rnet_lanes proof
  a_presence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_present == due_present)
  else $error("fnp_rnet_lanes_check: present lanes differ from those the inputs reach");

  a_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_update == due_update)
  else $error("fnp_rnet_lanes_check: update descriptor changed on the way");

  a_single_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && due_single |-> o_lanes[due_lane] == due_value)
  else
    $error(
        "fnp_rnet_lanes_check: lone present lane changed on its way to lane %0d", $sampled(due_lane)
    );

endmodule
