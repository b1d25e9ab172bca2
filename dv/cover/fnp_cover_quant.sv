// Cover points of the quantization groups
module fnp_cover_quant #(
    parameter int LANES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                   i_fire,
    input logic [      4:0]       i_cols_m1,
    input logic [LANES-1:0][31:0] i_lanes
);

  // Magnitudes below 2^-120 make a group small
  localparam logic [30:0] SMALL_LIMIT = 31'h0380_0000;

  logic all_zero;
  logic all_small;

  always_comb begin
    all_zero  = 1'b1;
    all_small = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane <= int'(i_cols_m1)) begin
        all_zero  = all_zero && i_lanes[lane][30:0] == '0;
        all_small = all_small && i_lanes[lane][30:0] < SMALL_LIMIT;
      end
    end
  end

  cover_quant_group_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fire && all_zero);

  cover_quant_group_tiny :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_fire && all_small && !all_zero);

endmodule
