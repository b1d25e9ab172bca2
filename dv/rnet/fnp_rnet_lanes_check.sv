// Lane checker of fnp_rnet, the simulation twin of the rnet_lanes proof
//
// Each reduction records which output lanes its present input lanes reach,
// how many lanes are present and, for a lone one, its value and target. The
// record rides along for rnet_latency cycles and is compared with the result.
// The pair stage is mirrored where the record passes it: a first half is
// held, a second half takes in the held record, and abort drops it.
module fnp_rnet_lanes_check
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

    input logic                                o_valid,
    input logic        [LANES-1:0][FP32_W-1:0] o_lanes,
    input logic        [LANES-1:0]             o_present,
    input acc_update_t                         o_update
);

  localparam int LANE_BITS = $clog2(LANES);
  localparam int LATENCY = rnet_latency(LANES);
  localparam int PAIR_AT = LATENCY - 1 - FADD_LATENCY;

  typedef logic [LANE_BITS-1:0] lane_t;

  // Lane (h, r, l) of the group at [p, p + g) goes to output lane h * 2^p + l
  function automatic lane_t reduced_lane(input lane_t lane, input logic [LOG2_FIELD_W-1:0] pos,
                                         input logic [LOG2_FIELD_W-1:0] group_log2);
    lane_t low_mask;
    low_mask = lane_t'((1 << pos) - 1);
    return lane_t'(((lane >> (pos + group_log2)) << pos) | (lane & low_mask));
  endfunction

  // Record of one reduction; count saturates at 2
  typedef struct packed {
    logic valid;
    logic first;
    logic second;
    logic [LANES-1:0] reached;
    logic [1:0] count;
    lane_t target;
    logic [FP32_W-1:0] value;
    acc_update_t update;
  } record_t;

  function automatic record_t merge(input record_t later, input record_t earlier);
    record_t result;
    result = later;
    result.reached = later.reached | earlier.reached;
    result.count = (int'(later.count) + int'(earlier.count) >= 2) ? 2'd2 : later.count + earlier.count;
    if (later.count == '0) begin
      result.target = earlier.target;
      result.value  = earlier.value;
    end
    return result;
  endfunction

  record_t entry;

  always_comb begin
    entry = '0;
    entry.valid = i_valid;
    entry.first = i_update.pair && !i_update.pair_second;
    entry.second = i_update.pair && i_update.pair_second;
    entry.update = i_update;
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_present[lane]) begin
        entry.reached[reduced_lane(lane_t'(lane), i_update.reduce_pos, i_update.reduce_log2)] =
            1'b1;
        entry.count = (entry.count == '0) ? 2'd1 : 2'd2;
        entry.target = reduced_lane(lane_t'(lane), i_update.reduce_pos, i_update.reduce_log2);
        entry.value = i_lanes[lane];
      end
    end
  end

  // Records in flight, the oldest at LATENCY - 1, and the held first half
  record_t record_r[LATENCY];
  record_t held_r;
  logic held_valid_r;
  logic at_pair_first;
  logic at_pair_second;

  assign at_pair_first  = record_r[PAIR_AT].valid && record_r[PAIR_AT].first;
  assign at_pair_second = record_r[PAIR_AT].valid && record_r[PAIR_AT].second;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_valid_r <= 1'b0;
    end else if (i_abort) begin
      held_valid_r <= 1'b0;
    end else if (at_pair_first) begin
      held_valid_r <= 1'b1;
    end else if (at_pair_second) begin
      held_valid_r <= 1'b0;
    end
    if (at_pair_first) begin
      held_r <= record_r[PAIR_AT];
    end
  end

  always_ff @(posedge i_clk) begin
    record_r[0] <= entry;
    for (int depth = 1; depth < LATENCY; depth++) begin
      record_r[depth] <= record_r[depth-1];
    end
    if (at_pair_first) begin
      record_r[PAIR_AT+1].valid <= 1'b0;
    end
    if (at_pair_second && held_valid_r) begin
      record_r[PAIR_AT+1] <= merge(record_r[PAIR_AT], held_r);
    end
    if (!i_rst_n) begin
      for (int depth = 0; depth < LATENCY; depth++) begin
        record_r[depth].valid <= 1'b0;
      end
    end
  end

  // Oldest record, due at the output
  record_t due;

  assign due = record_r[LATENCY-1];

  // Properties of the rnet_lanes proof
  a_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid == due.valid)
  else $error("fnp_rnet_lanes_check: result valid differs from the reductions and pairs sent");

  a_presence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_present == due.reached)
  else $error("fnp_rnet_lanes_check: present lanes differ from those the inputs reach");

  a_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_update == due.update)
  else $error("fnp_rnet_lanes_check: update descriptor changed on the way");

  a_single_value :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && due.count == 2'd1 |-> o_lanes[due.target] == due.value)
  else
    $error(
        "fnp_rnet_lanes_check: lone present lane changed on its way to lane %0d",
        $sampled(
            due.target
        )
    );

endmodule
