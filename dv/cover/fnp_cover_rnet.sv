// Cover points of the reduction network input
module fnp_cover_rnet #(
    parameter int LANES = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_valid,
    input logic [LANES-1:0][31:0] i_lanes,
    input logic [LANES-1:0]       i_present,
    input logic [      2:0]       i_reduce_log2,

    // Engine groups without PAIR when a bind leaves them open
    input logic [2:0] i_reduce_pos = 3'd2,
    input logic       i_pair = 1'b0,
    input logic       i_pair_second = 1'b0,
    input logic       i_abort = 1'b0
);

  localparam int LANE_BITS = $clog2(LANES);
  localparam int EXPONENT_LSB = 23;
  localparam logic [7:0] EXPONENT_MAX = 8'hFF;

  typedef logic [LANE_BITS-1:0] lane_t;

  // Output lane of a partial-sum lane, h * 2^p + l for the lane (h, r, l)
  function automatic lane_t reduced_lane(input lane_t lane, input logic [2:0] pos,
                                         input logic [2:0] group_log2);
    lane_t low_mask;
    low_mask = lane_t'((1 << pos) - 1);
    return ((lane >> (pos + group_log2)) << pos) | (lane & low_mask);
  endfunction

  // A group is the set of lanes that fold into one output lane
  logic [LANES-1:0] group_nan;
  logic [LANES-1:0] group_subnormal;
  logic nan_and_subnormal;

  always_comb begin
    lane_t group;
    logic [7:0] exponent;
    logic [22:0] fraction;
    group_nan = '0;
    group_subnormal = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      group = reduced_lane(lane_t'(lane), i_reduce_pos, i_reduce_log2);
      exponent = i_lanes[lane][30:EXPONENT_LSB];
      fraction = i_lanes[lane][EXPONENT_LSB-1:0];
      if (i_present[lane] && exponent == EXPONENT_MAX && fraction != '0) begin
        group_nan[group] = 1'b1;
      end
      if (i_present[lane] && exponent == '0 && fraction != '0) begin
        group_subnormal[group] = 1'b1;
      end
    end
    nan_and_subnormal = (group_nan & group_subnormal) != '0;
  end

  // Group sizes
  cover_reduce_group_1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_reduce_log2 == 3'd0);

  cover_reduce_group_2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_reduce_log2 == 3'd1);

  cover_reduce_group_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_reduce_log2 == 3'd2);

  cover_reduce_group_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_reduce_log2 == 3'd3);

  cover_reduce_group_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_reduce_log2 == 3'd4);

  cover_reduce_group_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_reduce_log2 == 3'd5);

  // Groups of lanes at each legal position
  for (genvar group_log2 = 1; group_log2 <= LANE_BITS; group_log2++) begin : g_position
    if (group_log2 < LANE_BITS) begin : g_low
      cover_reduce_low :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
          i_valid && i_reduce_log2 == 3'(group_log2) && i_reduce_pos == 3'd0);
    end

    if (group_log2 + 2 < LANE_BITS) begin : g_engine
      cover_reduce_engine :
      cover property (@(posedge i_clk) disable iff (!i_rst_n)
          i_valid && i_reduce_log2 == 3'(group_log2) && i_reduce_pos == 3'd2);
    end

    cover_reduce_top :
    cover property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_reduce_log2 == 3'(group_log2) && i_reduce_pos == 3'(LANE_BITS - group_log2));
  end

  // Special values meeting in one sum
  cover_reduce_nan_and_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && nan_and_subnormal);

  // Pairs, seen at the input
  logic first_half;
  logic second_half;
  logic pair_open_r;

  assign first_half  = i_valid && i_pair && !i_pair_second;
  assign second_half = i_valid && i_pair && i_pair_second;

  int cycles_since_reset;

  fnp_cycles_since_reset u_since_reset (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_cycles(cycles_since_reset)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_open_r <= 1'b0;
    end else if (i_abort || second_half) begin
      pair_open_r <= 1'b0;
    end else if (first_half) begin
      pair_open_r <= 1'b1;
    end
  end

  cover_pair_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      first_half ##1 second_half && cycles_since_reset >= 1);

  cover_pair_unpaired_between :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      pair_open_r && i_valid && !i_pair ##1 pair_open_r && second_half && cycles_since_reset >= 1);

  cover_pair_full_group :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      second_half && i_reduce_log2 == 3'(LANE_BITS));

  cover_pair_aborted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) pair_open_r && i_abort);

endmodule
