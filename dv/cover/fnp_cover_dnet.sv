// Cover points of a distribution network's steps and outputs
module fnp_cover_dnet #(
    parameter int LANES = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [LANES-1:0] i_present,

    // Idle by default, so that a bind leaving them open still builds and
    // reports the route points as missed
    input logic       i_step_valid = 1'b0,
    input logic [2:0] i_pattern = 3'd0,
    input logic [2:0] i_skip_log2 = 3'd0,
    input logic [2:0] i_transpose_log2 = 3'd0
);

  // Route pattern codes
  localparam logic [2:0] PATTERN_BAND = 3'd4;
  localparam logic [2:0] PATTERN_GRID = 3'd5;

  // Padded operand lanes next to present ones in one step
  cover_padded_operand_lanes :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_present != '0 && i_present != '1);

  // Band and grid steps that skip at least one lane bit
  cover_band_route :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_valid && i_pattern == PATTERN_BAND && i_skip_log2 != '0);

  cover_grid_route :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_valid && i_pattern == PATTERN_GRID && i_skip_log2 != '0);

  cover_band_route_transposed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_valid && i_pattern == PATTERN_BAND && i_skip_log2 != '0 && i_transpose_log2 != '0);

  cover_grid_route_transposed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step_valid && i_pattern == PATTERN_GRID && i_skip_log2 != '0 && i_transpose_log2 != '0);

endmodule
