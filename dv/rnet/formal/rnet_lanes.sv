// Every partial-sum lane of the 16-lane reduction network reaches exactly one output
module rnet_lanes (
    input logic i_clk,
    input logic i_valid
);
  import fnp_pkg::*;

  localparam int LANES = 16;
  localparam int LANE_BITS = 4;
  localparam int ENGINE_BITS = LANE_BITS - 2;

  // Lane x of engine e = 2^g * k + r goes to output lane 4k + (x mod 4)
  function automatic logic [LANE_BITS-1:0] reduced_lane(input logic [LANE_BITS-1:0] lane,
                                                        input logic [2:0] group_log2);
    return LANE_BITS'(((lane >> 2) >> group_log2) << 2) | (lane & LANE_BITS'(3));
  endfunction

  // Inputs are fixed for the whole trace, the valid pattern is free. A
  // register that only reloads itself starts anywhere and keeps its value.
  logic [LANE_BITS-1:0] source;
  logic [FP32_W-1:0] value;
  logic [LANES-1:0][FP32_W-1:0] other_lanes;
  logic [LANES-1:0] any_present;
  logic single;
  acc_update_t update;

  always_ff @(posedge i_clk) begin
    source <= source;
    value <= value;
    other_lanes <= other_lanes;
    any_present <= any_present;
    single <= single;
    update <= update;
  end

  logic rst_n = 1'b0;
  always_ff @(posedge i_clk) rst_n <= 1'b1;

  logic [LANES-1:0][FP32_W-1:0] lanes;
  logic [LANES-1:0] present;
  logic out_valid;
  logic [LANES-1:0][FP32_W-1:0] out_lanes;
  logic [LANES-1:0] out_present;
  acc_update_t out_update;
  logic [LANE_BITS-1:0] target;
  logic [LANES-1:0] reached;

  always_comb begin
    lanes = other_lanes;
    lanes[source] = value;
    present = single ? LANES'(1) << source : any_present;
  end

  fnp_rnet #(
      .LANES(LANES)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (rst_n),
      .i_valid  (i_valid),
      .i_lanes  (lanes),
      .i_present(present),
      .i_update (update),
      .o_valid  (out_valid),
      .o_lanes  (out_lanes),
      .o_present(out_present),
      .o_update (out_update)
  );

  assign target = reduced_lane(source, update.reduce_log2);

  // Output lanes that some present input lane reaches
  always_comb begin
    reached = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (present[lane]) begin
        reached[reduced_lane(LANE_BITS'(lane), update.reduce_log2)] = 1'b1;
      end
    end
  end

  always_comb begin
    assume (int'(update.reduce_log2) <= ENGINE_BITS);
  end

  always_ff @(posedge i_clk) begin
    if (rst_n && out_valid) begin
      a_presence : assert (out_present == reached);
      a_update : assert (out_update == update);
      if (single) begin
        a_single_value : assert (out_lanes[target] == value);
      end
    end
  end

endmodule
