// Cover points of the reduction network input
module fnp_cover_rnet #(
    parameter int LANES = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_valid,
    input logic [LANES-1:0][31:0] i_lanes,
    input logic [LANES-1:0]       i_present,
    input logic [      2:0]       i_reduce_log2
);

  localparam int LANES_PER_ENGINE = 4;
  localparam int GROUP_W = $clog2(LANES);
  localparam int EXPONENT_LSB = 23;
  localparam logic [7:0] EXPONENT_MAX = 8'hFF;

  // A group is the set of engine lanes that fold into one output lane
  logic [LANES-1:0] group_nan;
  logic [LANES-1:0] group_subnormal;
  logic nan_and_subnormal;

  always_comb begin
    int engine;
    logic [GROUP_W-1:0] group;
    logic [7:0] exponent;
    logic [22:0] fraction;
    group_nan = '0;
    group_subnormal = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      engine = lane / LANES_PER_ENGINE;
      group = GROUP_W'((engine >> i_reduce_log2) * LANES_PER_ENGINE + lane % LANES_PER_ENGINE);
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

  // Special values meeting in one sum
  cover_reduce_nan_and_subnormal :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && nan_and_subnormal);

endmodule
